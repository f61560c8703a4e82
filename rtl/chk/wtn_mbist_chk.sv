module wtn_mbist_chk
  import wtn_pkg::*;
(
    input logic                                   clk_sys,
    input logic                                   rst,
    input logic             [  MB_MEMORIES-1:0]   dom_mb_sel,
    input logic             [    MB_ADDR_W-1:0]   dom_mb_addr,
    input logic             [    MB_DATA_W-1:0]   dom_mb_wdata,
    input logic                                   dom_mb_we,
    input logic                                   dom_mb_re,
    input mbist_mem_t       [  MB_MEMORIES-1:0]   memories,
    input logic             [   NUM_GROUPS-1:0]   phase,
    input logic                                   dom_test_mode,
    input logic                                   ate_session,
    input logic                                   diag_session,
    input logic                                   start,
    input logic                                   slice_load,
    input logic                                   exit,
    input logic                                   shift,
    input logic             [   NUM_GROUPS-1:0]   rise_pulse,
    input logic             [   NUM_GROUPS-1:0]   fall_pulse,
    input logic             [   NUM_GROUPS-1:0]   capture_pulse,
    input logic             [   NUM_GROUPS-1:0]   capture_early
);

  logic bus_zero;
  logic operation;
  logic shift_now;
  logic exit_late;
  logic x0_now;
  logic armed;
  logic span;
  logic ended;
  logic [MB_MEMORIES-1:0] rise_sampled;
  logic [MB_MEMORIES-1:0] fall_sampled;

  assign bus_zero = dom_mb_sel == '0 && !dom_mb_we && !dom_mb_re && dom_mb_addr == '0 && dom_mb_wdata == '0;
  assign operation = dom_mb_we || dom_mb_re;

  // strobes of the sequencer, aligned to the cycle that ends at their edge
  // shift_now: every group shifts at the edge that ends this cycle. x0_now: that edge is x0.
  always_ff @(posedge clk_sys) begin
    if (rst) begin
      shift_now <= 1'b0;
      exit_late <= 1'b0;
      x0_now <= 1'b0;
    end else begin
      shift_now <= shift;
      exit_late <= exit;
      x0_now <= exit_late;
    end
  end

  // span of the session's slices, from the first slice load of an lbist session to x0
  always_ff @(posedge clk_sys) begin
    if (rst || x0_now) begin
      armed <= 1'b0;
      span  <= 1'b0;
    end else begin
      if (start) armed <= 1'b1;
      if (armed && slice_load) span <= 1'b1;
    end
  end

  // from x0 to the next session start
  always_ff @(posedge clk_sys) begin
    if (rst || start) begin
      ended <= 1'b0;
    end else if (x0_now) begin
      ended <= 1'b1;
    end
  end

  // memories that sample the bus at this edge with their select set
  always_comb begin
    for (int m = 0; m < MB_MEMORIES; m++) begin
      rise_sampled[m] = dom_mb_sel[m] && rise_pulse[memories[m].group];
      fall_sampled[m] = dom_mb_sel[m] && fall_pulse[memories[m].group];
    end
  end

  // bus shape, at both edges
  a_sel_onehot_rise :
  assert property (@(posedge clk_sys) disable iff (rst) $onehot0(dom_mb_sel));

  a_sel_onehot_fall :
  assert property (@(negedge clk_sys) disable iff (rst) $onehot0(dom_mb_sel));

  a_idle_zero_rise :
  assert property (@(posedge clk_sys) disable iff (rst) dom_mb_sel == '0 |-> bus_zero);

  a_idle_zero_fall :
  assert property (@(negedge clk_sys) disable iff (rst) dom_mb_sel == '0 |-> bus_zero);

  a_we_re_rise :
  assert property (@(posedge clk_sys) disable iff (rst) !(dom_mb_we && dom_mb_re));

  a_we_re_fall :
  assert property (@(negedge clk_sys) disable iff (rst) !(dom_mb_we && dom_mb_re));

  // quiet outside lbist sessions
  // The bus is cleared by the edge that follows a sampled reset. Outside the span, and from the
  // falling edge before x0 on, it is 0 at both edges.
  a_reset_zero :
  assert property (@(posedge clk_sys) rst |=> bus_zero);

  a_outside_rise :
  assert property (@(posedge clk_sys) disable iff (rst) (!span || x0_now) |-> bus_zero);

  a_outside_fall :
  assert property (@(negedge clk_sys) disable iff (rst) (!span || x0_now) |-> bus_zero);

  a_functional_zero :
  assert property (@(posedge clk_sys) disable iff (rst) !dom_test_mode |-> bus_zero);

  a_ate_diag_zero :
  assert property (@(posedge clk_sys) disable iff (rst) (ate_session || diag_session) |-> bus_zero);

  // operations only at shift pulses of the selected memory's group
  for (genvar m = 0; m < MB_MEMORIES; m++) begin : g_memory
    a_rise_shift_only :
    assert property (@(posedge clk_sys) disable iff (rst)
      (rise_sampled[m] && operation) |-> (shift_now && !phase[memories[m].group]));

    a_fall_shift_only :
    assert property (@(negedge clk_sys) disable iff (rst)
      (fall_sampled[m] && operation) |-> (shift_now && phase[memories[m].group]));
  end

  // no operation at the pulse of x0 or later, until the next session starts
  a_exit_rise :
  assert property (@(posedge clk_sys) disable iff (rst) (x0_now || ended) |-> !operation);

  a_exit_fall :
  assert property (@(negedge clk_sys) disable iff (rst) (x0_now || ended) |-> !operation);

  // capture_early is capture_pulse one cycle ahead
  a_capture_early :
  assert property (@(posedge clk_sys) disable iff (rst) 1'b1 |=> capture_pulse == $past(capture_early));

endmodule

bind wtn_top wtn_mbist_chk u_mbist_chk (
    .clk_sys      (clk_sys),
    .rst          (rst),
    .dom_mb_sel   (dom_mb_sel),
    .dom_mb_addr  (dom_mb_addr),
    .dom_mb_wdata (dom_mb_wdata),
    .dom_mb_we    (dom_mb_we),
    .dom_mb_re    (dom_mb_re),
    .memories     (ctrl_if.cfg.mbist.mem),
    .phase        (ctrl_if.cfg.shift.phase),
    .dom_test_mode(dom_test_mode),
    .ate_session  (ctrl_if.status.ate),
    .diag_session (ctrl_if.status.diag_session),
    .start        (mbist_if.start),
    .slice_load   (mbist_if.slice_load),
    .exit         (mbist_if.exit),
    .shift        (occ_if.shift),
    .rise_pulse   (u_occ.gate_enable),
    .fall_pulse   (u_occ.fall_enable),
    .capture_pulse(occ_if.capture_pulse),
    .capture_early(occ_if.capture_early)
);
