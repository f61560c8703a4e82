module wtn_seq_ate
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,

    input cfg_capture_t capture,
    input comp_cfg_t request_cfg,
    input logic accept,
    input logic refuse,
    input logic k_small,
    input logic stop_request,
    input logic jtag_reset,

    input logic session,
    input logic start,
    input logic end_request,
    input logic end_go,
    input logic session_end,
    input logic dom_se,
    output logic stop_now,
    output logic watchdog,
    output logic natural,
    output logic switching,
    output logic x0,
    output logic se_next,
    output logic capture_start,
    output comp_status_t comp_status,

    output logic sel_tst,
    input  logic on_tst,
    input  logic on_sys,

    wtn_ate_if.seq ate
);

  localparam int unsigned STEP_W = 6;
  localparam int unsigned WATCHDOG_W = 8;
  localparam logic [STEP_W-1:0] CAPTURE_START_STEP = STEP_W'(SE_SETTLE);
  localparam logic [WATCHDOG_W-1:0] WATCHDOG_LAST = '1;

  typedef enum logic [2:0] {
    ATE_IDLE,
    ATE_SWITCH,
    ATE_SHIFT,
    ATE_TO_SYS,
    ATE_CAPTURE,
    ATE_TO_TST,
    ATE_END
  } ate_state_e;

  ate_state_e state;
  comp_cfg_t cfg;
  logic select;
  logic entered;
  logic scan_select;
  logic [STEP_W-1:0] step;
  logic [STEP_W-1:0] train_steps;
  logic [STEP_W-1:0] window_last_step;
  logic [WATCHDOG_W-1:0] timer;

  logic requested;
  logic running;
  logic refused;
  logic overrun;
  logic ended;
  logic k_small_seen;

  logic waiting;
  logic switched;
  logic watchdog_fire;
  logic end_now;
  logic capture_take;

  // a switch or a capture in progress, with the completion that stops the watchdog
  assign waiting = (state == ATE_SWITCH) || (state == ATE_TO_SYS) || (state == ATE_CAPTURE)
      || (state == ATE_TO_TST);
  assign switched = ((state == ATE_SWITCH) || (state == ATE_TO_TST)) && on_tst;
  assign watchdog_fire = waiting && (timer == WATCHDOG_LAST) && !switched;

  // causes that end the session through the abort path
  assign stop_now = session && (stop_request || ate.overrun || ate.tst_reset || jtag_reset
      || watchdog_fire);
  assign end_now = stop_now || end_request;
  assign capture_take = (state == ATE_SHIFT) && ate.capture_req && !ate.done;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ATE_IDLE;
      cfg <= '0;
      select <= 1'b0;
      entered <= 1'b0;
      scan_select <= 1'b0;
      natural <= 1'b0;
      step <= '0;
      train_steps <= '0;
      window_last_step <= '0;
      timer <= '0;
    end else begin
      timer <= timer + WATCHDOG_W'(1);
      step  <= step + STEP_W'(1);
      if (accept) begin
        cfg <= request_cfg;
        natural <= 1'b0;
        train_steps <= STEP_W'(train_length(capture));
        window_last_step <= STEP_W'(capture_window(capture)) - STEP_W'(1);
      end

      unique case (state)
        ATE_IDLE: begin
          if (start) begin
            timer <= '0;
            if (end_now) begin
              state <= ATE_END;
            end else begin
              state  <= ATE_SWITCH;
              select <= 1'b1;
            end
          end
        end

        ATE_SWITCH: begin
          if (end_now) begin
            state <= ATE_END;
          end else if (on_tst) begin
            state <= ATE_SHIFT;
            entered <= 1'b1;
            scan_select <= 1'b1;
          end
        end

        ATE_SHIFT: begin
          if (end_now || ate.done) begin
            state   <= ATE_END;
            select  <= 1'b0;
            natural <= !end_now;
          end else if (capture_take) begin
            state  <= ATE_TO_SYS;
            select <= 1'b0;
            timer  <= '0;
          end
        end

        ATE_TO_SYS: begin
          if (end_now) begin
            state <= ATE_END;
          end else if (on_sys) begin
            state <= ATE_CAPTURE;
            step  <= STEP_W'(1);
          end
        end

        ATE_CAPTURE: begin
          if (end_now) begin
            state <= ATE_END;
          end else if (step == window_last_step) begin
            state  <= ATE_TO_TST;
            select <= 1'b1;
          end
        end

        ATE_TO_TST: begin
          if (end_now) begin
            state <= ATE_END;
          end else if (on_tst) begin
            state <= ATE_SHIFT;
          end
        end

        ATE_END: begin
          if (x0) state <= ATE_IDLE;
        end

        default: state <= ATE_IDLE;
      endcase

      // the end starts with the switch back to clk_sys
      if (end_now && (state != ATE_IDLE)) select <= 1'b0;
      if (end_now && (state != ATE_IDLE)) entered <= 1'b0;
      if ((state == ATE_SHIFT) && ate.done) entered <= 1'b0;
      if (x0) scan_select <= 1'b0;
    end
  end

  // clk_tst is dropped in the cycle the end or the capture is seen, one edge
  // ahead of the register, to keep the abort inside its isolation budget
  assign sel_tst = select && !end_now && !capture_take && !((state == ATE_SHIFT) && ate.done);

  assign x0 = (state == ATE_END) && end_go && on_sys && !select;
  assign switching = (state == ATE_SWITCH) || ((state == ATE_END) && requested);

  // capture window, numbered as the lbist window from its first edge a
  always_comb begin
    se_next = 1'b1;
    unique case (state)
      ATE_TO_SYS: se_next = !on_sys;
      ATE_CAPTURE: se_next = step >= (CAPTURE_START_STEP + train_steps);
      ATE_END: se_next = dom_se;
      default: se_next = 1'b1;
    endcase
    if (end_now && (state != ATE_IDLE)) se_next = dom_se;
  end

  assign capture_start = (state == ATE_CAPTURE) && (step == CAPTURE_START_STEP) && !end_now;
  assign watchdog = watchdog_fire && session;

  // compression status
  always_ff @(posedge clk) begin
    if (rst) begin
      requested <= 1'b0;
      running <= 1'b0;
      refused <= 1'b0;
      overrun <= 1'b0;
      ended <= 1'b0;
      k_small_seen <= 1'b0;
    end else begin
      if (accept) begin
        requested <= 1'b1;
        running <= 1'b0;
        refused <= 1'b0;
        overrun <= 1'b0;
        ended <= 1'b0;
        k_small_seen <= 1'b0;
      end
      if (refuse) begin
        refused <= 1'b1;
        k_small_seen <= k_small;
      end
      if (switched && (state == ATE_SWITCH) && !end_now) requested <= 1'b0;
      if (session && ate.running) running <= 1'b1;
      if (session && ate.overrun) overrun <= 1'b1;
      if (session_end) begin
        requested <= 1'b0;
        ended <= 1'b1;
      end
    end
  end

  always_comb begin
    comp_status = '0;
    comp_status.requested = requested;
    comp_status.entered = entered;
    comp_status.running = running;
    comp_status.refused = refused;
    comp_status.overrun = overrun;
    comp_status.ended = ended;
    comp_status.k_small = k_small_seen;
    comp_status.k_min = ate_k_min(capture);
  end

  assign ate.cfg = cfg;
  assign ate.entered = entered;
  assign ate.ended = session_end;
  assign ate.scan_select = scan_select;
  assign ate.capture_ack = (state == ATE_TO_TST) && on_tst && !end_now;

endmodule
