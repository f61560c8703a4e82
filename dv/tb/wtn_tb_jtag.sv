module wtn_tb_jtag
  import wtn_tb_pkg::*;
  import wtn_tb_jtag_pkg::*;
(
    output logic tck,
    input  logic trst_n,
    output logic tms,
    output logic tdi,
    input  logic tdo,
    input  logic tdo_en
);

  // tck runs while running is set and parks low otherwise
  bit running = 1'b1;
  bit parked = 1'b0;
  int unsigned half = TCK_HALF;

  // tap state as the driver expects it, known after trst_n or five tms ones
  tap_state_e state = TLR;
  bit state_known = 1'b0;
  int unsigned ones = 0;

  longint unsigned tck_edges = 0;
  realtime update_dr_time = 0;
  longint unsigned update_dr_count = 0;
  int unsigned tdo_en_errors = 0;
  int unsigned tdo_en_checks = 0;

  initial begin
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
  end

  initial begin
    if ($test$plusargs("tck_static")) running = 1'b0;
    forever begin
      if (!running) begin
        parked = 1'b1;
        wait (running);
        parked = 1'b0;
      end
      #(half);
      tck = 1'b1;
      #(half);
      tck = 1'b0;
    end
  end

  // state tracking and the tdo_en rule at every rising edge
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state <= TLR;
      state_known <= 1'b1;
      ones <= 0;
    end else begin
      tck_edges <= tck_edges + 1;
      if (state_known && wtn_tb_pkg::armed) begin
        tdo_en_checks <= tdo_en_checks + 1;
        if (tdo_en !== (state == SHIFT_DR || state == SHIFT_IR)) begin
          tdo_en_errors <= tdo_en_errors + 1;
          fail($sformatf("jtag: tdo_en %b in state %s", tdo_en, state.name()));
        end
      end
      if (next_state(state, tms) == UPD_DR) begin
        update_dr_time  <= $realtime;
        update_dr_count <= update_dr_count + 1;
      end
      ones <= tms ? ones + 1 : 0;
      if (tms && ones >= 4) state_known <= 1'b1;
      state <= next_state(state, tms);
    end
  end

  // tdo_en changes only with tck low or in reset
  always @(tdo_en) begin
    if (wtn_tb_pkg::armed && tck && trst_n)
      fail($sformatf("jtag: tdo_en changed to %b while tck is high", tdo_en));
  end

  // One process runs every tck sequence and callers post requests to it, so the
  // sequences exist once in the generated code.
  typedef enum int {
    OP_SCAN,
    OP_RELEASE,
    OP_CYCLES
  } op_e;
  bit request = 1'b0;
  op_e request_op;
  bit request_instruction;
  logic [1023:0] request_data;
  int unsigned request_length;
  logic request_mode;
  int unsigned request_count;
  logic [1023:0] answer_data;

  task automatic post(input op_e op, input bit instruction, input logic [1023:0] data,
                      input int unsigned length, input logic mode, input int unsigned count,
                      output logic [1023:0] answer);
    wait (!request);
    request_op = op;
    request_instruction = instruction;
    request_data = data;
    request_length = length;
    request_mode = mode;
    request_count = count;
    request = 1'b1;
    wait (!request);
    answer = answer_data;
  endtask

  initial begin
    forever begin
      wait (request);
      case (request_op)
        OP_SCAN: run_scan(request_instruction, request_data, request_length, answer_data);
        OP_RELEASE: begin
          run_cycle(1'b1);
          run_cycle(1'b1);
          run_cycle(1'b0);
        end
        default: repeat (request_count) run_cycle(request_mode);
      endcase
      request = 1'b0;
    end
  end

  // one tck cycle: tms and tdi change at the falling edge, tdo is sampled at the next rising edge
  task automatic run_clock(input logic mode, input logic data, output logic sampled);
    @(negedge tck);
    tms = mode;
    tdi = data;
    @(posedge tck);
    sampled = tdo;
    #1;
  endtask

  task automatic run_cycle(input logic mode);
    logic unused;
    run_clock(mode, 1'b0, unused);
  endtask

  // from Run-Test/Idle through Capture and Shift to Pause, where a scan can wait
  // so that its update lands at a chosen time
  task automatic run_scan(input bit instruction, input logic [1023:0] data_in,
                          input int unsigned length, output logic [1023:0] data_out);
    logic sampled;
    data_out = '0;
    if (state == TLR) run_cycle(1'b0);
    if (state != RTI) fail($sformatf("jtag: scan started in state %s", state.name()));
    run_cycle(1'b1);
    if (instruction) run_cycle(1'b1);
    run_cycle(1'b0);
    run_cycle(1'b0);
    for (int unsigned n = 0; n < length; n++) begin
      run_clock(n == length - 1, data_in[n], sampled);
      data_out[n] = sampled;
    end
    run_cycle(1'b0);
  endtask

  task automatic cycles(input logic mode, input int unsigned count);
    logic [1023:0] unused;
    post(OP_CYCLES, 1'b0, '0, 0, mode, count, unused);
  endtask

  task automatic cycle(input logic mode);
    cycles(mode, 1);
  endtask

  task automatic idle(input int unsigned count);
    cycles(1'b0, count);
  endtask

  task automatic reset_tms();
    cycles(1'b1, 5);
    cycles(1'b0, 1);
  endtask

  task automatic scan_to_pause(input bit instruction, input logic [1023:0] data_in,
                               input int unsigned length, output logic [1023:0] data_out);
    post(OP_SCAN, instruction, data_in, length, 1'b0, 0, data_out);
  endtask

  // Exit2, Update and Run-Test/Idle
  task automatic pause_to_idle();
    logic [1023:0] unused;
    post(OP_RELEASE, 1'b0, '0, 0, 1'b0, 0, unused);
  endtask

  task automatic scan(input bit instruction, input logic [1023:0] data_in,
                      input int unsigned length, output logic [1023:0] data_out);
    scan_to_pause(instruction, data_in, length, data_out);
    pause_to_idle();
  endtask

  task automatic ir_scan(input logic [3:0] code, output logic [3:0] captured);
    logic [1023:0] data_out;
    scan(1'b1, 1024'(code), 4, data_out);
    captured = data_out[3:0];
  endtask

  task automatic dr_scan(input logic [1023:0] data_in, input int unsigned length,
                         output logic [1023:0] data_out);
    scan(1'b0, data_in, length, data_out);
  endtask

  // park tck low after the current cycle, and restart it
  task automatic stop_clock();
    running = 1'b0;
    wait (parked);
  endtask

  task automatic start_clock();
    running = 1'b1;
  endtask

endmodule
