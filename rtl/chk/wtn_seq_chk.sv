module wtn_seq_chk
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic cmd_valid,
    input logic cmd_done,
    input logic ev_done,
    input logic busy,
    input logic [COUNT_W-1:0] predict,
    input logic [COUNT_W-1:0] cycles,
    input logic prpg_load,
    input logic prpg_shift,
    input logic misr_load,
    input logic misr_unload,
    input logic pattern_last,
    input logic slice_last,
    input logic occ_shift,
    input logic occ_capture,
    input logic occ_stop,
    input logic occ_func,
    input logic gold_fetch,
    input logic gold_consume,
    input logic gold_cancel,
    input logic rec_ready,
    input logic rec_error,
    input logic dom_se,
    input logic cmd_refused,
    input cmd_op_e cmd_op,
    input logic accept,
    input logic ate_accept,
    input logic ate_session,
    input logic diag_session,
    input logic diag_pending,
    input logic diag_request,
    input logic diag_start,
    input logic diag_end,
    input logic diag_complete,
    input logic diag_invalid,
    input logic exit,
    input logic on_sys,
    input logic on_tst,
    input logic sel_tst,
    input logic entered,
    input logic capture_ack,
    input cfg_capture_t capture,
    input cfg_shift_t shift,
    input logic run_accept,
    input logic ate_start,
    input logic ate_refuse,
    input logic window,
    input logic [5:0] window_step,
    // whole register structs, reserved fields unread
    // verilator lint_off UNUSEDSIGNAL
    input cfg_session_t session,
    input cfg_otp_t otp,
    // verilator lint_on UNUSEDSIGNAL
    input logic tp_enable,
    input logic mask_load,
    input logic [NUM_TP-1:0] xctl_tp_en,
    input logic [NUM_TP-1:0] xctl_obs_mask,
    input logic [NUM_TP-1:0] rec_tp_en,
    input logic [NUM_TP-1:0] rec_obs_mask,
    input logic tp_clear,
    input logic xctl_ate,
    input logic qch_enter,
    input logic exit_phase,
    input logic mbist_start,
    input logic mbist_shift,
    input logic mbist_shift_early,
    input logic mbist_exit,
    input logic mbist_exit_given
);

  localparam int unsigned WAIT_W = $clog2(CMD_MAX_WAIT + 2);
  localparam int unsigned WINDOW_COUNT_W = 7;

  logic [WAIT_W-1:0] cmd_wait;
  logic los;
  logic [WINDOW_COUNT_W-1:0] window_count;
  logic [WINDOW_COUNT_W-1:0] window_limit;
  logic [31:0] slice_length;
  logic [31:0] prefetch_budget;
  logic keyon_run;

  // capture window W of an lbist session: the longest unmasked train, or the sum of the staggered
  // ones, plus four settle cycles in launch-on-capture, and three cycles in launch-on-shift
  function automatic logic [WINDOW_COUNT_W-1:0] window_of(cfg_capture_t setting);
    logic [WINDOW_COUNT_W-1:0] peak;
    logic [WINDOW_COUNT_W-1:0] sum;
    peak = '0;
    sum  = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!setting.group_mask[g]) begin
        sum = sum + WINDOW_COUNT_W'(setting.pulses[g]);
        if (WINDOW_COUNT_W'(setting.pulses[g]) > peak) peak = WINDOW_COUNT_W'(setting.pulses[g]);
      end
    end
    if (setting.launch) return WINDOW_COUNT_W'(3);
    return (setting.stagger ? sum : peak) + WINDOW_COUNT_W'(4);
  endfunction

  assign los = capture.launch && busy && !ate_session;
  assign window_limit = window_of(capture);

  always_ff @(posedge clk) begin
    if (rst || !window) begin
      window_count <= '0;
    end else if (window_count != '1) begin
      window_count <= window_count + WINDOW_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_wait <= '0;
    end else if (!cmd_valid || cmd_done) begin
      cmd_wait <= '0;
    end else if (cmd_wait <= WAIT_W'(CMD_MAX_WAIT)) begin
      cmd_wait <= cmd_wait + WAIT_W'(1);
    end
  end

  // command handshake
  assert property (@(posedge clk) disable iff (rst) cmd_done |-> cmd_valid);

  assert property (@(posedge clk) disable iff (rst) cmd_done |=> !cmd_done);

  assert property (@(posedge clk) disable iff (rst) cmd_wait <= WAIT_W'(CMD_MAX_WAIT));

  // lbist and diagnostic sessions end at their prediction, ate sessions have none
  assert property (@(posedge clk) disable iff (rst) (ev_done && !ate_session) |=> (cycles == predict));

  assert property (@(posedge clk) disable iff (rst) ate_session |-> (predict == '0));

  assert property (@(posedge clk) disable iff (rst) ev_done |=> !ev_done);

  assert property (@(posedge clk) disable iff (rst) (!busy && !accept && !cmd_done) |=> $stable(
      cycles
  ));

  // scan strobes
  assert property (@(posedge clk) disable iff (rst) !(prpg_load && prpg_shift));

  assert property (@(posedge clk) disable iff (rst) prpg_load == misr_load);

  assert property (@(posedge clk) disable iff (rst) misr_unload |-> prpg_shift);

  assert property (@(posedge clk) disable iff (rst) pattern_last |-> misr_unload);

  assert property (@(posedge clk) disable iff (rst) slice_last |-> pattern_last);

  // clock requests
  assert property (@(posedge clk) disable iff (rst) !(occ_shift && occ_capture));

  assert property (@(posedge clk) disable iff (rst) occ_stop |-> !(occ_shift || occ_capture));

  assert property (@(posedge clk) disable iff (rst) occ_func |-> !(occ_shift || occ_capture));

  assert property (@(posedge clk) disable iff (rst) (occ_capture && !los) |-> !dom_se);

  assert property (@(posedge clk) disable iff (rst) occ_shift |-> dom_se);

  // capture windows run exactly W cycles unless the exit starts in them
  a_window_length :
  assert property (@(posedge clk) disable iff (rst) window |-> (window_count < window_limit));

  a_window_full :
  assert property (@(posedge clk) disable iff (rst)
    (window && !exit && (window_count < window_limit - WINDOW_COUNT_W'(1))) |=> window);

  // launch-on-shift: the capture request comes in the cycle that ends at the launch edge a, the
  // last shift, so the pulse lands at a+1
  a_los_capture_step :
  assert property (@(posedge clk) disable iff (rst)
    (los && occ_capture) |-> (window && (window_step == '0) && $past(occ_shift)));

  a_los_capture_due :
  assert property (@(posedge clk) disable iff (rst)
    (los && window && (window_step == '0) && !exit) |-> occ_capture);

  a_los_se_launch :
  assert property (@(posedge clk) disable iff (rst) (los && occ_capture) |-> dom_se);

  a_los_se_fall :
  assert property (@(posedge clk) disable iff (rst) (los && occ_capture) |=> !dom_se);

  a_los_se_rise :
  assert property (@(posedge clk) disable iff (rst) (los && occ_capture) ##1 !exit |=> dom_se);

  a_los_se_edges :
  assert property (@(posedge clk) disable iff (rst)
    (los && $fell(dom_se)) |-> $past(occ_capture || exit));

  a_los_quiet :
  assert property (@(posedge clk) disable iff (rst)
    (los && occ_capture) |=> !(occ_shift || occ_capture) [* 2]);

  a_los_next_shift :
  assert property (@(posedge clk) disable iff (rst)
    (los && occ_capture) ##1 !exit [* 3] |-> occ_shift);

  // staggered shift: neither a launch-on-shift session nor an ate session with a falling-phase
  // group
  a_phase_launch_accept :
  assert property (@(posedge clk) disable iff (rst)
    run_accept |-> !(capture.launch && (shift.phase != '0)));

  a_phase_launch_refused :
  assert property (@(posedge clk) disable iff (rst)
    (cmd_done && (cmd_op inside {CMD_RUN, CMD_RUN_SLICE}) && capture.launch
      && (shift.phase != '0)) |-> cmd_refused);

  a_phase_ate_refused :
  assert property (@(posedge clk) disable iff (rst)
    (ate_start && (shift.phase != '0)) |-> (ate_refuse && !ate_accept));

  // ate sessions start only from an accepted request
  assert property (@(posedge clk) disable iff (rst) (busy && ate_session && !$past(
      busy
  )) |-> $past(
      ate_accept
  ));

  assert property (@(posedge clk) disable iff (rst) (sel_tst || entered) |-> (busy && ate_session));

  // the exit of an ate session starts only on clk_sys
  assert property (@(posedge clk) disable iff (rst) (exit && ate_session) |-> (on_sys && !sel_tst));

  // ate capture window: dom_se low two edges before the train, clock on clk_sys
  assert property (@(posedge clk) disable iff (rst)
    (occ_capture && ate_session) |-> (on_sys && !sel_tst && !dom_se && $past(
      !dom_se
  ) && $past(
      dom_se, 2
  )));

  assert property (@(posedge clk) disable iff (rst) (ate_session && $rose(sel_tst)) |-> dom_se);

  assert property (@(posedge clk) disable iff (rst) capture_ack |-> (on_tst && sel_tst));

  // only ABORT while a diagnostic session is pending
  assert property (@(posedge clk) disable iff (rst)
    (cmd_done && diag_pending && (cmd_op != CMD_ABORT)) |-> cmd_refused);

  assert property (@(posedge clk) disable iff (rst) ate_accept |-> !diag_pending);

  assert property (@(posedge clk) disable iff (rst) diag_start |-> (diag_request && !busy));

  assert property (@(posedge clk) disable iff (rst) diag_end |-> diag_session);

  assert property (@(posedge clk) disable iff (rst) diag_end |-> (diag_complete != diag_invalid));

  // record queue
  assert property (@(posedge clk) disable iff (rst) gold_consume |-> (rec_ready && !rec_error));

  // test points: the slice's words go to xctl with its chain mask, every x0 clears the
  // enables, and the ate level spans the ate session
  a_tp_words_at_load :
  assert property (@(posedge clk) disable iff (rst)
    mask_load |-> prpg_load && xctl_tp_en == rec_tp_en && xctl_obs_mask == rec_obs_mask);

  a_tp_load_lbist :
  assert property (@(posedge clk) disable iff (rst) mask_load |-> !ate_session && !tp_clear);

  a_tp_clear_at_x0 :
  assert property (@(posedge clk) disable iff (rst) tp_clear == exit);

  a_tp_clear_before_exit :
  assert property (@(posedge clk) disable iff (rst) $rose(exit_phase) |-> $past(tp_clear));

  a_tp_ate_level :
  assert property (@(posedge clk) disable iff (rst) xctl_ate == (ate_session && busy));

  a_tp_ate_at_enter :
  assert property (@(posedge clk) disable iff (rst) (qch_enter && ate_session) |=> xctl_ate);

  // prefetch budget of a multi-slice KEYON: R = 11 words, or 13 with TP_ENABLE
  assign slice_length = (32'(session.pats) + 1) * 32'(session.chain_len)
      + 32'(session.pats) * 32'(window_of(capture)) + 32'(K_SLICE);
  assign prefetch_budget = (32'(otp.retries) + 1)
      * (tp_enable ? OTP_PREFETCH_WORDS_TP : OTP_PREFETCH_WORDS)
      * (32'(otp.pready_timeout) + 2) + 16;
  assign keyon_run = (cmd_op == CMD_RUN) && (session.mode == MODE_KEYON) && (session.slices > 1);

  a_budget_accept :
  assert property (@(posedge clk) disable iff (rst)
    (run_accept && keyon_run) |-> (slice_length >= prefetch_budget));

  a_budget_refuse :
  assert property (@(posedge clk) disable iff (rst)
    (cmd_done && keyon_run && (slice_length < prefetch_budget)) |-> cmd_refused);

  assert property (@(posedge clk) disable iff (rst) !(gold_fetch && gold_cancel));

  // memory bist strobes: the early shift is exact, and every x0 of a run is announced to the
  // engine at least one edge ahead
  a_mbist_shift :
  assert property (@(posedge clk) disable iff (rst) mbist_shift == occ_shift);

  a_mbist_shift_early :
  assert property (@(posedge clk) disable iff (rst) ##1 (mbist_shift == $past(mbist_shift_early)));

  a_mbist_exit_ahead :
  assert property (@(posedge clk) disable iff (rst)
    (exit && busy && !ate_session && !diag_session) |-> (mbist_exit_given && !mbist_exit));

  a_mbist_exit_true :
  assert property (@(posedge clk) disable iff (rst) mbist_exit |-> ##[0:2] (exit || ev_done));

  a_mbist_start :
  assert property (@(posedge clk) disable iff (rst) mbist_start == run_accept);

  assert property (@(posedge clk) disable iff (rst) !(gold_consume && gold_cancel));

endmodule

bind wtn_seq wtn_seq_chk u_seq_chk (
    .clk(clk),
    .rst(rst),
    .cmd_valid(ctrl.cmd_valid),
    .cmd_done(ctrl.cmd_done),
    .ev_done(ctrl.ev_done),
    .busy(busy),
    .predict(predict),
    .cycles(cycles),
    .prpg_load(prpg.load),
    .prpg_shift(prpg.shift),
    .misr_load(misr.load),
    .misr_unload(misr.unload),
    .pattern_last(misr.pattern_last),
    .slice_last(misr.slice_last),
    .occ_shift(occ.shift),
    .occ_capture(occ.capture),
    .occ_stop(occ.stop),
    .occ_func(occ.func),
    .gold_fetch(gold.fetch),
    .gold_consume(gold.consume),
    .gold_cancel(gold.cancel),
    .rec_ready(gold.rec_ready),
    .rec_error(gold.rec_error),
    .dom_se(dom_se),
    .cmd_refused(ctrl.cmd_refused),
    .cmd_op(ctrl.cmd.op),
    .accept(session_accept || ate_accept),
    .ate_accept(ate_accept),
    .ate_session(ate_session),
    .diag_session(diag_session),
    .diag_pending(diag.pending),
    .diag_request(diag.request),
    .diag_start(diag.session_start),
    .diag_end(diag.session_end),
    .diag_complete(diag.session_complete),
    .diag_invalid(diag.session_invalid),
    .exit(qch.exit),
    .on_sys(occ.on_sys),
    .on_tst(occ.ate_on_tst),
    .sel_tst(occ.ate_sel_tst),
    .entered(ate.entered),
    .capture_ack(ate.capture_ack),
    .capture(ctrl.cfg.capture),
    .shift(ctrl.cfg.shift),
    .run_accept(run_accept),
    .ate_start(ctrl.ate_request && ctrl.ate_cfg.start && !ctrl.ate_cfg.stop),
    .ate_refuse(ate_refuse),
    .window(state == SEQ_CAPTURE),
    .window_step(step),
    .session(ctrl.cfg.session),
    .otp(ctrl.cfg.otp),
    .tp_enable(ctrl.cfg.tp.enable),
    .mask_load(xctl.mask_load),
    .xctl_tp_en(xctl.tp_en),
    .xctl_obs_mask(xctl.obs_mask),
    .rec_tp_en(gold.rec_tp_en),
    .rec_obs_mask(gold.rec_obs_mask),
    .tp_clear(xctl.tp_clear),
    .xctl_ate(xctl.ate),
    .qch_enter(qch.enter),
    .exit_phase(state == SEQ_EXIT),
    .mbist_start(mbist.start),
    .mbist_shift(mbist.shift),
    .mbist_shift_early(mbist.shift_early),
    .mbist_exit(mbist.exit),
    .mbist_exit_given(exit_given)
);
