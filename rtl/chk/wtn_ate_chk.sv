module wtn_ate_chk
  import wtn_pkg::*;
(
    input logic                    clk_sys,
    input logic                    rst,
    input logic                    clk_tst,
    input logic                    tst_clear,
    input logic                    framer_rst,
    input logic                    sys_running,
    input logic                    ended_sys,
    input logic                    ended_sys_n,
    input logic                    rst_tst,
    input logic                    sys_reset_tst,
    input logic                    ended_tst,
    input logic                    entered,
    input logic                    entered_tst,
    input logic [       LEN_W-1:0] chain_len,
    input logic                    in_idle,
    input logic                    in_mask,
    input logic                    in_shift,
    input logic                    in_capture,
    input logic                    in_overrun,
    input logic                    tst_shift,
    input logic                    request_accept,
    input logic                    running_tst,
    input logic [ATE_CHANNELS-1:0] ate_so,
    input logic                    gen_control,
    input logic                    capture_req,
    input logic                    capture_ack,
    input logic                    ended,
    input logic                    done,
    input logic                    overrun,
    input logic                    tst_reset
);

  // starts quiet, because a tester reset already low at time 0 gives tst_clear no edge
  // verilator lint_off PROCASSINIT
  logic tst_quiet = 1'b1;
  // verilator lint_on PROCASSINIT
  logic requested;
  logic [LEN_W-1:0] shift_count;
  logic request_open;

  // an asynchronous tester reset can come and go between two edges, so it is held to the next one
  always_ff @(posedge clk_tst or posedge tst_clear) begin
    if (tst_clear) begin
      tst_quiet <= 1'b1;
    end else begin
      tst_quiet <= framer_rst;
    end
  end

  // tester-side resets
  // Each catch is set by its reset and cleared by the next clk_tst edge, so a reset that came and
  // went while clk_tst was parked is still seen at the first edge after the park.
  // verilator lint_off PROCASSINIT
  logic tst_reset_caught = 1'b0;
  logic sys_reset_caught = 1'b0;
  logic ended_caught = 1'b0;
  logic [1:0] tst_edges = '0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_tst or posedge tst_clear) begin
    if (tst_clear) begin
      tst_reset_caught <= 1'b1;
    end else begin
      tst_reset_caught <= 1'b0;
    end
  end

  // from the inverted copy that the design catches, so the system reset stays a synchronous net
  always_ff @(posedge clk_tst or negedge sys_running) begin
    if (!sys_running) begin
      sys_reset_caught <= 1'b1;
    end else begin
      sys_reset_caught <= 1'b0;
    end
  end

  always_ff @(posedge clk_tst or negedge ended_sys_n) begin
    if (!ended_sys_n) begin
      ended_caught <= 1'b1;
    end else begin
      ended_caught <= 1'b0;
    end
  end

  always_ff @(posedge clk_tst) begin
    if (tst_edges != 2'd3) begin
      tst_edges <= tst_edges + 2'd1;
    end
  end

  // The levels are checked from the second edge, because a reset already asserted at time 0
  // gives the catch flops of the synchronizers no edge in simulation.
  a_tester_reset_taken :
  assert property (@(posedge clk_tst)
      tst_reset_caught || (tst_edges != 2'd0 && tst_clear) |-> rst_tst && framer_rst);

  a_system_reset_taken :
  assert property (@(posedge clk_tst)
      sys_reset_caught || (tst_edges != 2'd0 && rst) |-> sys_reset_tst && framer_rst);

  a_ended_taken :
  assert property (@(posedge clk_tst)
      ended_caught || (tst_edges != 2'd0 && ended_sys) |-> ended_tst && framer_rst);

  a_entered_current :
  assert property (@(posedge clk_tst) tst_edges == 2'd3 |-> entered_tst == $past(entered, 2));

  // the system side clears ENTERED in either reset
  a_entered_low_after_system_reset :
  assert property (@(posedge clk_sys) rst |=> !entered);

  a_entered_low_in_tester_reset :
  assert property (@(posedge clk_sys) disable iff (rst) tst_reset |=> !entered);

  // tester side
  always_ff @(posedge clk_tst) begin
    if (framer_rst || in_mask) begin
      requested   <= 1'b0;
      shift_count <= '0;
    end else begin
      requested <= requested | request_accept;
      if (tst_shift) begin
        shift_count <= shift_count + LEN_W'(1);
      end
    end
  end

  a_shift_only_in_shift :
  assert property (@(posedge clk_tst) disable iff (tst_quiet || framer_rst) tst_shift == in_shift);

  a_shift_count :
  assert property (@(posedge clk_tst) disable iff (tst_quiet || framer_rst) $fell(
      tst_shift
  ) |-> shift_count == chain_len);

  a_so_zero_outside_shift :
  assert property (@(posedge clk_tst) disable iff (tst_quiet || framer_rst) ate_so != '0 |-> $past(
      tst_shift, 2
  ));

  a_one_request_per_period :
  assert property (@(posedge clk_tst) disable iff (tst_quiet || framer_rst)
      request_accept |-> in_capture && !requested);

  a_overrun_holds :
  assert property (@(posedge clk_tst) disable iff (tst_quiet || framer_rst)
      in_overrun |=> in_overrun && !tst_shift && ate_so == '0 && !gen_control);

  a_running_held :
  assert property (@(posedge clk_tst) disable iff (tst_quiet || framer_rst) running_tst |=> running_tst);

  a_idle_quiet :
  assert property (@(posedge clk_tst) disable iff (tst_quiet || framer_rst)
      in_idle |-> !tst_shift && !running_tst);

  // system side
  always_ff @(posedge clk_sys) begin
    if (rst || ended || tst_reset) begin
      request_open <= 1'b0;
    end else if (capture_req) begin
      request_open <= 1'b1;
    end else if (capture_ack) begin
      request_open <= 1'b0;
    end
  end

  a_request_answered :
  assert property (@(posedge clk_sys) disable iff (rst) capture_req |-> !request_open);

  a_request_strobe :
  assert property (@(posedge clk_sys) disable iff (rst) capture_req |=> !capture_req);

  a_done_strobe :
  assert property (@(posedge clk_sys) disable iff (rst) done |=> !done);

  a_overrun_strobe :
  assert property (@(posedge clk_sys) disable iff (rst) overrun |=> !overrun);

  a_quiet_in_tester_reset :
  assert property (@(posedge clk_sys) disable iff (rst)
      tst_reset |-> !capture_req && !done && !overrun);

  c_overrun :
  cover property (@(posedge clk_tst) $rose(in_overrun));

endmodule

bind wtn_ate wtn_ate_chk u_ate_chk (
    .clk_sys       (clk_sys),
    .rst           (rst),
    .clk_tst       (clk_tst),
    .tst_clear     (tst_clear),
    .framer_rst    (framer_rst),
    .sys_running   (sys_running),
    .ended_sys     (ended_sys),
    .ended_sys_n   (ended_sys_n),
    .rst_tst       (rst_tst),
    .sys_reset_tst (sys_reset_tst),
    .ended_tst     (ended_tst),
    .entered       (ate_if.entered),
    .entered_tst   (entered_tst),
    .chain_len     (cfg.chain_len),
    .in_idle       (state == FRAME_IDLE),
    .in_mask       (state == FRAME_MASK),
    .in_shift      (state == FRAME_SHIFT),
    .in_capture    (state == FRAME_CAPTURE),
    .in_overrun    (state == FRAME_OVERRUN),
    .tst_shift     (tst_shift),
    .request_accept(request_valid && request_ready),
    .running_tst   (events_tst.running),
    .ate_so        (ate_so),
    .gen_control   (prpg_if.ate_clear || prpg_if.ate_step),
    .capture_req   (ate_if.capture_req),
    .capture_ack   (ate_if.capture_ack),
    .ended         (ate_if.ended),
    .done          (ate_if.done),
    .overrun       (ate_if.overrun),
    .tst_reset     (ate_if.tst_reset)
);
