// the cover points read only a few fields of each register bundle
// verilator lint_off UNUSEDSIGNAL
module wtn_cover
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,
    input cfg_t cfg,
    input status_t status,
    input logic cmd_valid,
    input cmd_t cmd,
    input logic cmd_done,
    input logic occ_capture,
    input logic cfg_error,
    input logic ate_refuse,
    input logic exit,
    input logic train_busy,
    input logic qch_denied,
    input logic qch_deny_wait,
    input logic qch_enter,
    input logic record_retry,
    input logic record_fail,
    input logic record_timeout,
    input logic diag_pending,
    input logic diag_complete,
    input logic diag_invalid,
    input diag_t diag_result,
    input logic clk_tst,
    input logic rst_tst_n,
    input logic group_clk,
    input logic ate_on_tst,
    input logic seed_record,
    input logic check_fields_ok,
    input logic check_multi_slice,
    input logic [18:0] check_slice_length,
    input logic check_diag,
    input logic [13:0] check_interval_cycles,
    input logic [13:0] check_interval_budget,
    input logic diag_read,
    input logic [DIAG_WORD_W-1:0] diag_read_word,
    input logic net_valid,
    input logic net_ready,
    input logic net_error,
    input apb_addr_t net_addr
);
  // verilator lint_on UNUSEDSIGNAL

  logic abort_taken;
  logic run_taken;
  logic idle_past;
  logic session_start;
  logic prefetch;
  logic denied_seen;
  logic rst_past;
  logic [2:0] rst_recent;
  logic [4:0] train;
  logic los_window;
  logic los_window_past;
  logic [31:0] budget_without_tp;
  logic net_done;

  assign abort_taken = cmd_valid && cmd_done && cmd.op == CMD_ABORT;
  assign run_taken = cmd_valid && (cmd.op == CMD_RUN || cmd.op == CMD_RUN_SLICE);
  assign prefetch = status.busy && status.phase != PHASE_FETCH && status.phase != PHASE_IDLE;
  assign train = train_length(cfg.capture);
  assign los_window = occ_capture && cfg.capture.launch && !status.ate;

  // a denial in the current session
  always_ff @(posedge clk) begin
    if (rst || !status.busy) begin
      denied_seen <= 1'b0;
    end else if (qch_deny_wait) begin
      denied_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    rst_past   <= rst;
    rst_recent <= {rst_recent[1:0], rst};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      idle_past <= 1'b0;
    end else begin
      idle_past <= !status.busy;
    end
  end
  assign session_start = idle_past && status.busy;

  // abort in each phase
  abort_fetch :
  cover property (@(posedge clk) disable iff (rst) abort_taken && status.phase == PHASE_FETCH);
  abort_quiesce :
  cover property (@(posedge clk) disable iff (rst) abort_taken && status.phase == PHASE_QUIESCE);
  abort_enter :
  cover property (@(posedge clk) disable iff (rst) abort_taken && status.phase == PHASE_ENTER);
  abort_shift :
  cover property (@(posedge clk) disable iff (rst) abort_taken && status.phase == PHASE_SHIFT);
  abort_capture :
  cover property (@(posedge clk) disable iff (rst) abort_taken && status.phase == PHASE_CAPTURE);
  abort_capture_train :
  cover property (@(posedge clk) disable iff (rst) abort_taken && train_busy);
  abort_slice_end :
  cover property (@(posedge clk) disable iff (rst) abort_taken && status.phase == PHASE_SLICE_END);

  // capture trains, launch-on-capture unless named
  train_1 :
  cover property (@(posedge clk) disable iff (rst)
      occ_capture && !cfg.capture.launch && train == 5'd1);
  train_2 :
  cover property (@(posedge clk) disable iff (rst)
      occ_capture && !cfg.capture.launch && train == 5'd2);
  train_3 :
  cover property (@(posedge clk) disable iff (rst)
      occ_capture && !cfg.capture.launch && train == 5'd3);
  train_4 :
  cover property (@(posedge clk) disable iff (rst)
      occ_capture && !cfg.capture.launch && train == 5'd4);
  group_mask_0 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd0);
  group_mask_1 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd1);
  group_mask_2 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd2);
  group_mask_3 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd3);
  group_mask_4 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd4);
  group_mask_5 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd5);
  group_mask_6 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd6);
  group_mask_7 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd7);
  group_mask_8 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd8);
  group_mask_9 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd9);
  group_mask_10 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd10);
  group_mask_11 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd11);
  group_mask_12 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd12);
  group_mask_13 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd13);
  group_mask_14 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd14);
  group_mask_15 :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.group_mask == 4'd15);
  capture_together :
  cover property (@(posedge clk) disable iff (rst)
      occ_capture && !cfg.capture.launch && !cfg.capture.stagger);
  capture_staggered :
  cover property (@(posedge clk) disable iff (rst) occ_capture && cfg.capture.stagger);

  // launch-on-shift: a window, an abort answered between the launch edge and the capture pulse,
  // an exit that starts in a window, and the two refusals of LAUNCH
  always_ff @(posedge clk) begin
    los_window_past <= los_window && !rst;
  end

  los_capture :
  cover property (@(posedge clk) disable iff (rst) los_window);
  los_abort_launch :
  cover property (@(posedge clk) disable iff (rst)
      abort_taken && los_window_past && status.phase == PHASE_CAPTURE);
  los_exit_window :
  cover property (@(posedge clk) disable iff (rst)
      exit && cfg.capture.launch && status.phase == PHASE_CAPTURE && !status.ate);
  los_refused_stagger :
  cover property (@(posedge clk) disable iff (rst)
      cfg_error && cfg.capture.launch && cfg.capture.stagger);
  los_refused_ate :
  cover property (@(posedge clk) disable iff (rst) ate_refuse && cfg.capture.launch);

  // staggered shift: a session that shifts with a falling-phase group, an abort in its shift, and
  // the two refusals of PHASE
  phase_session :
  cover property (@(posedge clk) disable iff (rst)
      status.busy && cfg.shift.phase != '0 && status.phase == PHASE_SHIFT);
  phase_abort_shift :
  cover property (@(posedge clk) disable iff (rst)
      abort_taken && cfg.shift.phase != '0 && status.phase == PHASE_SHIFT);
  phase_refused_launch :
  cover property (@(posedge clk) disable iff (rst)
      cfg_error && cfg.capture.launch && cfg.shift.phase != '0);
  phase_refused_ate :
  cover property (@(posedge clk) disable iff (rst) ate_refuse && cfg.shift.phase != '0);

  // tester clock parked in mid-shift
  // The detector flags are sampled by clk_tst without a synchronizer. At the
  // first tester edge after a park, parked_long has been steady for at least
  // PARK_CYCLES clk_sys cycles, and that is the only edge the point uses.
  localparam int unsigned PARK_CYCLES = 16;

  logic tst_toggle;
  logic [2:0] tst_sync;
  logic [4:0] park_count;
  logic parked_long;
  logic resume_seen;
  logic resume_edge;
  logic group_toggle;
  logic group_seen;
  logic [1:0] edge_pulsed;
  logic edge_resumed;

  always_ff @(posedge clk_tst) begin
    tst_toggle  <= !tst_toggle;
    resume_edge <= parked_long && !resume_seen;
    resume_seen <= parked_long;
  end

  always_ff @(posedge group_clk) begin
    group_toggle <= !group_toggle;
  end

  // whether the tester edge before this falling edge carried a group pulse
  always_ff @(negedge clk_tst) begin
    group_seen   <= group_toggle;
    edge_pulsed  <= {edge_pulsed[0], group_toggle != group_seen};
    edge_resumed <= resume_edge;
  end

  always_ff @(posedge clk) begin
    tst_sync <= {tst_sync[1:0], tst_toggle};
    if (tst_sync[2] != tst_sync[1]) begin
      park_count <= '0;
    end else if (park_count != '1) begin
      park_count <= park_count + 1'b1;
    end
  end
  assign parked_long = park_count >= 5'(PARK_CYCLES);

  tester_park_shift :
  cover property (@(negedge clk_tst) disable iff (rst || !rst_tst_n)
      status.phase == PHASE_ATE && ate_on_tst && edge_resumed && edge_pulsed == 2'b11);

  // record errors during the prefetch
  otp_retry_prefetch :
  cover property (@(posedge clk) disable iff (rst) record_retry && prefetch);
  otp_fail_prefetch :
  cover property (@(posedge clk) disable iff (rst) record_fail && prefetch);
  otp_timeout_prefetch :
  cover property (@(posedge clk) disable iff (rst) record_timeout && prefetch);

  // q-channel denial
  qch_deny_accept :
  cover property (@(posedge clk) disable iff (rst) qch_enter && denied_seen);
  qch_deny_all :
  cover property (@(posedge clk) disable iff (rst) qch_denied);

  // session configuration at the start
  chain_len_1 :
  cover property (@(posedge clk) disable iff (rst)
      session_start && cfg.session.chain_len == LEN_W'(1));
  chain_len_150 :
  cover property (@(posedge clk) disable iff (rst)
      session_start && cfg.session.chain_len == LEN_W'(150));
  pats_16 :
  cover property (@(posedge clk) disable iff (rst)
      session_start && cfg.session.pats == PATS_W'(16));
  pats_1024 :
  cover property (@(posedge clk) disable iff (rst)
      session_start && cfg.session.pats == PATS_W'(1024));
  slices_1 :
  cover property (@(posedge clk) disable iff (rst)
      session_start && cfg.session.mode == MODE_KEYON
      && cfg.session.slices == SLICES_W'(1));
  slices_32 :
  cover property (@(posedge clk) disable iff (rst)
      session_start && cfg.session.mode == MODE_KEYON
      && cfg.session.slices == SLICES_W'(32));

  // system reset
  reset_session :
  cover property (@(posedge clk) rst && !rst_past && status.busy);
  reset_handshake :
  cover property (@(posedge clk) rst && !rst_past && status.phase == PHASE_QUIESCE);
  // the run register write reaches the sequencer a few cycles after the bus access
  reset_then_run :
  cover property (@(posedge clk) !rst && rst_recent != '0 && run_taken);

  // diagnostic sessions
  diag_located :
  cover property (@(posedge clk) disable iff (rst) diag_complete && diag_result.valid);
  diag_no_fail :
  cover property (@(posedge clk) disable iff (rst) diag_complete && diag_result.no_fail);
  diag_invalid_record :
  cover property (@(posedge clk) disable iff (rst) diag_invalid);
  diag_abort :
  cover property (@(posedge clk) disable iff (rst) abort_taken && status.diag_session);
  diag_reset_scheduled :
  cover property (@(posedge clk) rst && !rst_past && diag_pending && !status.diag_session);
  diag_reset_running :
  cover property (@(posedge clk) rst && !rst_past && status.diag_session);

  // test points: a session, a KEYON that only the longer prefetch budget refuses, a retried
  // seed record, a DIAG_OBS read and network accesses to CFG_TP and ATE_TP
  assign budget_without_tp = (32'(cfg.otp.retries) + 1) * OTP_PREFETCH_WORDS
      * (32'(cfg.otp.pready_timeout) + 2) + 16;
  assign net_done = net_valid && net_ready && !net_error;

  tp_session :
  cover property (@(posedge clk) disable iff (rst) session_start && cfg.tp.enable);
  tp_budget_refused :
  cover property (@(posedge clk) disable iff (rst)
      cfg_error && cfg.tp.enable && check_fields_ok && check_multi_slice
      && 32'(check_slice_length) >= budget_without_tp
      && (!check_diag || check_interval_cycles >= check_interval_budget));
  tp_seed_retry :
  cover property (@(posedge clk) disable iff (rst) record_retry && seed_record && cfg.tp.enable);
  diag_obs_read :
  cover property (@(posedge clk) disable iff (rst) diag_read && diag_read_word == DIAG_OBS_WORD);
  net_cfg_tp :
  cover property (@(posedge clk) disable iff (rst) net_done && net_addr == ADDR_CFG_TP);
  net_ate_tp :
  cover property (@(posedge clk) disable iff (rst) net_done && net_addr == ADDR_ATE_TP);

endmodule

bind wtn_top wtn_cover u_cover (
    .clk(clk_sys),
    .rst(rst),
    .cfg(ctrl_if.cfg),
    .status(ctrl_if.status),
    .cmd_valid(ctrl_if.cmd_valid),
    .cmd(ctrl_if.cmd),
    .cmd_done(ctrl_if.cmd_done),
    .occ_capture(occ_if.capture),
    .cfg_error(u_seq.cfg_error),
    .ate_refuse(u_seq.ate_refuse),
    .exit(qch_if.exit),
    .train_busy(occ_if.train_busy),
    .qch_denied(qch_if.denied),
    .qch_deny_wait(qch_if.deny_wait),
    .qch_enter(qch_if.enter),
    .record_retry(u_gold.record_retry),
    .record_fail(u_gold.record_fail),
    .record_timeout(u_gold.record_fail && !u_gold.otp_pready && u_gold.wait_count != '0),
    .diag_pending(diag_if.pending),
    .diag_complete(diag_if.session_complete),
    .diag_invalid(diag_if.session_invalid),
    .diag_result(u_diag.result_next),
    .clk_tst(clk_tst),
    .rst_tst_n(rst_tst_n),
    .group_clk(dom_clk[0]),
    .ate_on_tst(occ_if.ate_on_tst),
    .seed_record(u_gold.job_record == 2'd0),
    .check_fields_ok(u_seq.u_cmd.u_predict.fields_ok_4),
    .check_multi_slice(u_seq.u_cmd.u_predict.multi_slice_3),
    .check_slice_length(u_seq.u_cmd.u_predict.slice_length),
    .check_diag(u_seq.u_cmd.u_predict.diag_enable_3),
    .check_interval_cycles(u_seq.u_cmd.u_predict.interval_cycles_3),
    .check_interval_budget(u_seq.u_cmd.u_predict.interval_budget),
    .diag_read(diag_if.read),
    .diag_read_word(diag_if.read_word),
    .net_valid(u_acc.u_regs.net_valid),
    .net_ready(u_acc.u_regs.net_ready),
    .net_error(u_acc.u_regs.net_error),
    .net_addr(u_acc.u_regs.net_addr)
);
