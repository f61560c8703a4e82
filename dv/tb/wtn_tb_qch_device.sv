module wtn_tb_qch_device (
    input  logic clk,
    input  logic rst_n,
    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive
);

  // answer timing in clk_sys cycles after the request or release is seen
  int unsigned accept_delay = 3;
  int unsigned exit_delay = 3;
  int unsigned deny_release_delay = 3;
  // requests denied before one is accepted
  int unsigned denials = 0;
  // hold the answer or the exit back until cleared
  bit hold_answer;
  bit hold_exit;
  // raise qactive together with the accept
  bit active_with_accept;
  logic [31:0] offset_state = 32'h1234_5;

  typedef enum int {
    Q_RUN,
    Q_REQUEST,
    Q_STOPPED,
    Q_EXIT,
    Q_DENIED,
    Q_CONTINUE
  } state_e;
  state_e state = Q_RUN;
  int unsigned count;
  int unsigned generation;

  int unsigned requests;
  int unsigned denied;
  int unsigned accepted;
  longint unsigned edge_count = 0;
  longint unsigned accept_edge;
  longint unsigned request_edge;
  longint unsigned deny_edge;

  initial begin
    qaccept_n = 1'b1;
    qdeny = 1'b0;
    qactive = 1'b0;
  end

  always @(posedge clk) edge_count <= edge_count + 1;

  function automatic void configure(int unsigned accept, int unsigned exit_cycles, int unsigned deny_release,
                                    int unsigned deny_first);
    accept_delay = accept;
    exit_delay = exit_cycles;
    deny_release_delay = deny_release;
    denials = deny_first;
    requests = 0;
    denied = 0;
    accepted = 0;
  endfunction

  function automatic int unsigned offset();
    return 200 + wtn_tb_pkg::xorshift(offset_state) % (wtn_tb_pkg::SYS_PERIOD - 400);
  endfunction

  // port changes land between clk_sys edges, as from an unrelated clock
  task automatic drive(input logic accept_value, input logic deny_value, input bit with_active);
    int unsigned delay;
    int unsigned tag;
    delay = offset();
    tag = generation;
    fork
      begin
        #(delay);
        if (tag == generation && rst_n) begin
          qaccept_n = accept_value;
          qdeny = deny_value;
          if (with_active) qactive = 1'b1;
        end
      end
    join_none
  endtask

  task automatic set_active(input logic value);
    int unsigned delay;
    delay = offset();
    fork
      begin
        #(delay);
        qactive = value;
      end
    join_none
  endtask

  // the device interface is reset with rst_sys_n
  always @(negedge rst_n) begin
    generation++;
    qaccept_n = 1'b1;
    qdeny = 1'b0;
    state = Q_RUN;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      case (state)
        Q_RUN: begin
          if (!qreq_n) begin
            requests++;
            request_edge = edge_count + 1;
            count = accept_delay;
            state = Q_REQUEST;
          end
        end
        Q_REQUEST: begin
          if (!hold_answer) begin
            if (count > 0) count--;
            if (count == 0) begin
              if (denied < denials) begin
                denied++;
                deny_edge = edge_count + 1;
                drive(1'b1, 1'b1, 1'b0);
                state = Q_DENIED;
              end else begin
                accepted++;
                accept_edge = edge_count + 1;
                drive(1'b0, 1'b0, active_with_accept);
                state = Q_STOPPED;
              end
            end
          end
        end
        Q_STOPPED: begin
          if (qreq_n) begin
            count = exit_delay;
            state = Q_EXIT;
          end
        end
        Q_EXIT: begin
          if (!hold_exit) begin
            if (count > 0) count--;
            if (count == 0) begin
              drive(1'b1, 1'b0, 1'b0);
              state = Q_RUN;
            end
          end
        end
        Q_DENIED: begin
          if (qreq_n) begin
            count = deny_release_delay;
            state = Q_CONTINUE;
          end
        end
        default: begin
          if (count > 0) count--;
          if (count == 0) begin
            drive(1'b1, 1'b0, 1'b0);
            state = Q_RUN;
          end
        end
      endcase
    end
  end

endmodule
