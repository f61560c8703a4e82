module wtn_seq
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,

    wtn_ctrl_if.seq ctrl,
    wtn_gold_if.seq gold,
    wtn_prpg_if.seq prpg,
    wtn_misr_if.seq misr,
    wtn_occ_if.seq  occ,
    wtn_qch_if.seq  qch,
    wtn_xctl_if.seq xctl,
    wtn_ate_if.seq  ate,
    wtn_diag_if.seq diag,
    wtn_mbist_if.seq mbist,

    output logic dom_se
);

  localparam int unsigned STEP_W = 6;
  // edges 0 and 1 are the synchronizer, edge 2 takes the domain, then two settle cycles
  localparam logic [STEP_W-1:0] ENTER_LAST_STEP = STEP_W'(K_ENTER - SYNC_STAGES - 2);
  localparam logic [STEP_W-1:0] BOUNDARY_LAST_STEP = STEP_W'(K_SLICE - 1);
  localparam int unsigned INTERVAL_BITS = $clog2(INTERVAL_PATS);

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_FETCH,
    SEQ_QUIESCE,
    SEQ_ENTER,
    SEQ_LOAD,
    SEQ_SHIFT,
    SEQ_CAPTURE,
    SEQ_BOUNDARY,
    SEQ_EXIT,
    SEQ_RELEASE,
    SEQ_ATE
  } seq_state_e;

  // command decisions
  logic run_accept;
  logic diag_accept;
  logic session_accept;
  logic cfg_error;
  logic abort_now;
  logic clear_now;
  logic run_single;
  logic [SLICE_W-1:0] run_first;
  logic [COUNT_W-1:0] check_predict;
  logic [SLICES_W-1:0] check_slices;
  logic [SLICE_W-1:0] check_segment;
  logic ate_accept;
  logic ate_refuse;
  logic ate_k_small;
  logic ate_stop_request;

  // session registers
  seq_state_e state;
  logic busy;
  logic done;
  logic pass;
  logic fail;
  logic aborted;
  logic wake_seen;
  err_t err;
  logic [COUNT_W-1:0] predict;
  logic [COUNT_W-1:0] cycles;
  logic [MAX_SLICES-1:0] fail_map;
  logic keyon_session;
  logic diag_session;
  logic ate_session;
  logic completed;
  logic stop_pending;
  logic abort_pending;
  logic abort_go;

  // engine counters
  logic [STEP_W-1:0] step;
  logic [LEN_W-1:0] shift_count;
  logic [PATS_W-1:0] window;
  logic [SLICE_W-1:0] slice_index;
  logic [SLICE_W-1:0] next_slice;
  logic [SLICES_W-1:0] remaining;
  logic [STEP_W-1:0] train_steps;
  logic [STEP_W-1:0] window_last_step;
  logic [STEP_W-1:0] capture_start_step;
  logic func_on;
  logic scan_enable;

  // delayed shift strobes, aligned with the shift pulse edge
  logic shift_pulse;
  logic unload_pulse;
  logic pattern_last_pulse;
  logic interval_last_pulse;
  logic interval_unload_pulse;
  logic slice_last_pulse;

  // ate session
  logic ate_active;
  logic ate_start;
  logic ate_stop;
  logic ate_watchdog;
  logic ate_natural;
  logic ate_switching;
  logic ate_x0;
  logic ate_se_next;
  logic ate_capture;
  logic ate_sel_tst;
  logic ate_end;
  logic ate_finished;

  // per-cycle decisions
  logic abort_request;
  logic pre_exit;
  logic owned;
  logic record_good;
  logic natural_end;
  logic load_exit;
  logic interval_stop;
  logic x0_now;
  logic slice_load;
  logic shift_now;
  logic last_shift;
  logic capture_now;
  logic abort_trigger;
  logic fetch_failed;
  logic end_unowned;
  logic otp_stop;
  logic otp_error_now;
  logic err_free;
  logic fail_now;
  logic stop_now;
  logic session_done;
  logic busy_falls;
  logic [COUNT_W-1:0] end_predict;
  logic [COUNT_W-1:0] stop_predict;

  // memory bist
  logic mbist_fail_now;
  logic mbist_stop_now;
  logic abort_go_next;
  logic load_exit_ahead;
  logic shift_ahead;
  logic exit_ahead;
  logic exit_given;

  wtn_seq_cmd u_cmd (
      .clk(clk),
      .rst(rst),
      .cmd_valid(ctrl.cmd_valid),
      .cmd(ctrl.cmd),
      .cmd_done(ctrl.cmd_done),
      .cmd_refused(ctrl.cmd_refused),
      .session(ctrl.cfg.session),
      .capture(ctrl.cfg.capture),
      .shift(ctrl.cfg.shift),
      .qch_cfg(ctrl.cfg.qch),
      .qtimeout(ctrl.cfg.qtimeout),
      .otp(ctrl.cfg.otp),
      .diag_enable(ctrl.cfg.diag_enable),
      .tp(ctrl.cfg.tp),
      .mbist(ctrl.cfg.mbist),
      .ate_request(ctrl.ate_request),
      .ate_cfg(ctrl.ate_cfg),
      .busy(busy),
      .ready(qch.ready),
      .lockout(qch.lockout),
      .otp_open(gold.otp_open),
      .diag_pending(diag.pending),
      .diag_request(diag.request),
      .diag_slice(diag.slice),
      .run_accept(run_accept),
      .diag_accept(diag_accept),
      .cfg_error(cfg_error),
      .abort_now(abort_now),
      .clear_now(clear_now),
      .single_slice(run_single),
      .first_slice(run_first),
      .run_predict(check_predict),
      .run_slices(check_slices),
      .run_segment(check_segment),
      .mbist_segs(ctrl.mbist_segs),
      .ate_accept(ate_accept),
      .ate_refuse(ate_refuse),
      .ate_k_small(ate_k_small),
      .ate_stop(ate_stop_request)
  );

  wtn_seq_ate u_ate (
      .clk(clk),
      .rst(rst),
      .capture(ctrl.cfg.capture),
      .request_cfg(ctrl.ate_cfg),
      .accept(ate_accept),
      .refuse(ate_refuse),
      .k_small(ate_k_small),
      .stop_request(ate_stop_request),
      .jtag_reset(ctrl.jtag_reset),
      .session(ate_active),
      .start(ate_start),
      .end_request(abort_request || abort_trigger),
      .end_go(abort_go || ate_natural),
      .session_end(ate_end),
      .dom_se(scan_enable),
      .stop_now(ate_stop),
      .watchdog(ate_watchdog),
      .natural(ate_natural),
      .switching(ate_switching),
      .x0(ate_x0),
      .se_next(ate_se_next),
      .capture_start(ate_capture),
      .comp_status(ctrl.comp_status),
      .sel_tst(ate_sel_tst),
      .on_tst(occ.ate_on_tst),
      .on_sys(occ.on_sys),
      .ate(ate)
  );

  assign session_accept = run_accept || diag_accept;
  assign ate_active = ate_session && busy;
  assign ate_start = ate_session && (state == SEQ_ENTER);
  assign ate_finished = ate_session && ate_natural;

  // phase decisions
  assign abort_request = abort_now || ate_stop;
  assign pre_exit = (state == SEQ_ENTER) || (state == SEQ_LOAD) || (state == SEQ_SHIFT)
      || (state == SEQ_CAPTURE) || (state == SEQ_BOUNDARY) || (state == SEQ_ATE);
  assign owned = pre_exit || (state == SEQ_EXIT);
  assign record_good = gold.rec_ready && !gold.rec_error;
  assign natural_end = (state == SEQ_LOAD) && (remaining == '0);
  assign load_exit = (state == SEQ_LOAD) && ((remaining == '0) || stop_pending || !record_good);
  // a diagnostic session stops where an interval record it needs is late or bad
  assign interval_stop = diag_session && interval_last_pulse && pre_exit && !abort_go
      && (!gold.int_ready || gold.int_error);
  assign x0_now = ate_session ? ate_x0 : ((pre_exit && abort_go) || load_exit || interval_stop);
  assign otp_stop = load_exit && !natural_end && !stop_pending && !abort_go;
  assign slice_load = (state == SEQ_LOAD) && !x0_now;
  assign shift_now = slice_load || ((state == SEQ_SHIFT) && !x0_now);
  assign last_shift = (state == SEQ_LOAD) ? (ctrl.cfg.session.chain_len == LEN_W'(1))
      : (shift_count == (ctrl.cfg.session.chain_len - LEN_W'(1)));
  // A launch-on-shift pulse is requested in the cycle that ends at the launch edge, the last
  // shift, so that it lands one period later. A launch-on-capture train waits SE_SETTLE edges.
  assign capture_now = (state == SEQ_CAPTURE) && (step == capture_start_step) && !x0_now;

  // qactive is a level: every owned cycle before the exit sees it
  assign abort_trigger = abort_pending || (qch.wake && ctrl.cfg.qch.wake_abort && pre_exit);
  // the first error after a clear is kept, and a record that fails during a
  // session is reported at once although the session stops at the boundary
  assign err_free = (err.code == ERR_NONE);
  // an interval record of a diagnostic session can fail while its seed record is fetched
  assign otp_error_now = gold.err_now && busy && (state != SEQ_IDLE)
      && ((state != SEQ_FETCH) || diag_session);
  assign fetch_failed = (state == SEQ_FETCH)
      && ((gold.rec_ready && gold.rec_error) || (gold.err_now && !diag_session));
  assign end_unowned = (abort_request && ((state == SEQ_FETCH) || ((state == SEQ_QUIESCE) && qch.deny_wait)))
      || (!abort_request && fetch_failed)
      || ((state == SEQ_QUIESCE) && qch.deny_end);
  assign fail_now = misr.final_done && misr.final_fail && busy;
  assign stop_now = fail_now && ctrl.cfg.session.stop_on_fail && pre_exit && !x0_now;
  assign mbist_fail_now = mbist.fail && busy;
  // the engine asks only in keyon sessions, and the request ends the slice in whose span it came
  assign mbist_stop_now = mbist.stop_request && keyon_session && pre_exit && !x0_now;
  assign end_predict = cycles + COUNT_W'(K_EXIT_FIXED + 1) + COUNT_W'(ctrl.cfg.qch.reset_hold);
  assign stop_predict = cycles + COUNT_W'(K_EXIT_FIXED + 2) + COUNT_W'(ctrl.cfg.qch.reset_hold);
  assign session_done = end_unowned || (((state == SEQ_QUIESCE) || (state == SEQ_EXIT)) && qch.finish);
  assign busy_falls = end_unowned || ((state == SEQ_RELEASE) && qch.released);
  assign ate_end = ate_session && session_done;

  // session state and counters
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= SEQ_IDLE;
      step <= '0;
      shift_count <= '0;
      window <= '0;
      slice_index <= '0;
      next_slice <= '0;
      remaining <= '0;
      train_steps <= '0;
      window_last_step <= '0;
      capture_start_step <= '0;
      keyon_session <= 1'b0;
      diag_session <= 1'b0;
      ate_session <= 1'b0;
      completed <= 1'b0;
      stop_pending <= 1'b0;
      abort_pending <= 1'b0;
      abort_go <= 1'b0;
      func_on <= 1'b1;
      scan_enable <= 1'b0;
    end else begin
      abort_pending <= 1'b0;
      step <= step + STEP_W'(1);

      unique case (state)
        SEQ_IDLE: begin
          if (session_accept) begin
            state <= SEQ_FETCH;
            next_slice <= run_first;
            slice_index <= run_first;
            remaining <= check_slices;
            keyon_session <= !run_single;
            diag_session <= diag_accept;
            ate_session <= 1'b0;
            train_steps <= STEP_W'(lbist_train_length(ctrl.cfg.capture));
            window_last_step <= STEP_W'(lbist_window(ctrl.cfg.capture)) - STEP_W'(1);
            capture_start_step <= STEP_W'(lbist_train_start(ctrl.cfg.capture));
            completed <= 1'b0;
            stop_pending <= 1'b0;
            abort_go <= 1'b0;
          end else if (ate_accept) begin
            state <= SEQ_QUIESCE;
            remaining <= '0;
            keyon_session <= 1'b0;
            diag_session <= 1'b0;
            ate_session <= 1'b1;
            completed <= 1'b0;
            stop_pending <= 1'b0;
            abort_go <= 1'b0;
          end
        end

        SEQ_FETCH: begin
          if (end_unowned) begin
            state <= SEQ_IDLE;
          end else if (qch.request) begin
            state <= SEQ_QUIESCE;
          end
        end

        SEQ_QUIESCE: begin
          if (qch.enter) begin
            state <= SEQ_ENTER;
            step <= '0;
            func_on <= 1'b0;
          end else if (qch.finish) begin
            state <= SEQ_RELEASE;
          end else if (end_unowned) begin
            state <= SEQ_IDLE;
          end
        end

        SEQ_ENTER: begin
          if (x0_now) begin
            state <= SEQ_EXIT;
            step  <= '0;
          end else if (ate_session) begin
            state <= SEQ_ATE;
          end else if (step == ENTER_LAST_STEP) begin
            state <= SEQ_LOAD;
          end
        end

        SEQ_LOAD: begin
          if (x0_now) begin
            state <= SEQ_EXIT;
            step <= '0;
            completed <= natural_end;
          end else begin
            slice_index <= next_slice;
            next_slice <= next_slice + SLICE_W'(1);
            remaining <= remaining - SLICES_W'(1);
            window <= '0;
            step <= '0;
            if (last_shift) begin
              state <= SEQ_CAPTURE;
            end else begin
              state <= SEQ_SHIFT;
              shift_count <= LEN_W'(1);
            end
          end
        end

        SEQ_SHIFT: begin
          step <= '0;
          if (x0_now) begin
            state <= SEQ_EXIT;
          end else if (last_shift) begin
            state <= (window == ctrl.cfg.session.pats) ? SEQ_BOUNDARY : SEQ_CAPTURE;
          end else begin
            shift_count <= shift_count + LEN_W'(1);
          end
        end

        SEQ_CAPTURE: begin
          if (x0_now) begin
            state <= SEQ_EXIT;
            step  <= '0;
          end else if (step == window_last_step) begin
            state <= SEQ_SHIFT;
            shift_count <= '0;
            window <= window + PATS_W'(1);
          end
        end

        SEQ_BOUNDARY: begin
          if (x0_now) begin
            state <= SEQ_EXIT;
            step  <= '0;
          end else if (step == BOUNDARY_LAST_STEP) begin
            state <= SEQ_LOAD;
          end
        end

        SEQ_ATE: begin
          if (x0_now) begin
            state <= SEQ_EXIT;
            step  <= '0;
          end
        end

        SEQ_EXIT: begin
          if (step == '0) func_on <= 1'b1;
          if (qch.finish) state <= SEQ_RELEASE;
        end

        SEQ_RELEASE: begin
          if (qch.released) state <= SEQ_IDLE;
        end

        default: state <= SEQ_IDLE;
      endcase

      // abort: taken two edges after the write, or on the qactive level
      if (abort_request && (pre_exit || ((state == SEQ_QUIESCE) && qch.enter))) begin
        abort_pending <= 1'b1;
      end
      if (qch.watchdog && pre_exit) abort_pending <= 1'b1;
      if (abort_trigger && pre_exit && !x0_now && !ate_finished) abort_go <= 1'b1;
      if (stop_now || mbist_stop_now) stop_pending <= 1'b1;

      // scan enable follows the cycle's phase
      scan_enable <= 1'b0;
      if (!x0_now) begin
        unique case (state)
          SEQ_ENTER, SEQ_LOAD, SEQ_SHIFT, SEQ_BOUNDARY: scan_enable <= 1'b1;
          SEQ_CAPTURE: scan_enable <= step >= (capture_start_step + train_steps);
          SEQ_ATE: scan_enable <= ate_se_next;
          default: scan_enable <= 1'b0;
        endcase
      end
    end
  end

  // shift pulses land one edge after the request
  always_ff @(posedge clk) begin
    if (rst) begin
      shift_pulse <= 1'b0;
      unload_pulse <= 1'b0;
      pattern_last_pulse <= 1'b0;
      interval_last_pulse <= 1'b0;
      interval_unload_pulse <= 1'b0;
      slice_last_pulse <= 1'b0;
    end else begin
      shift_pulse <= shift_now;
      unload_pulse <= shift_now && (window != '0) && (state != SEQ_LOAD);
      pattern_last_pulse <= shift_now && last_shift && (window != '0) && (state != SEQ_LOAD);
      interval_last_pulse <= shift_now && last_shift && (window != '0) && (state != SEQ_LOAD)
          && (window[INTERVAL_BITS-1:0] == '0);
      interval_unload_pulse <= shift_now && (window != '0) && (state != SEQ_LOAD)
          && (window[INTERVAL_BITS-1:0] == '0);
      slice_last_pulse <= shift_now && last_shift && (state == SEQ_SHIFT)
          && (window == ctrl.cfg.session.pats);
    end
  end

  // status, counts and events
  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= 1'b0;
      done <= 1'b0;
      pass <= 1'b0;
      fail <= 1'b0;
      aborted <= 1'b0;
      wake_seen <= 1'b0;
      err <= '{slice: '0, code: ERR_NONE};
      predict <= '0;
      cycles <= '0;
      fail_map <= '0;
    end else begin
      // commands
      if (run_accept || ate_accept) begin
        busy <= 1'b1;
        done <= 1'b0;
        pass <= 1'b0;
        fail <= 1'b0;
        aborted <= 1'b0;
        wake_seen <= 1'b0;
        err <= '{slice: '0, code: ERR_NONE};
        predict <= ate_accept ? '0 : check_predict;
        cycles <= '0;
        fail_map <= '0;
      end
      // the rerun keeps the results of the session that failed
      if (diag_accept) begin
        busy <= 1'b1;
        done <= 1'b0;
        aborted <= 1'b0;
        wake_seen <= 1'b0;
        predict <= check_predict;
        cycles <= '0;
      end
      if (clear_now) begin
        done <= 1'b0;
        pass <= 1'b0;
        fail <= 1'b0;
        aborted <= 1'b0;
        wake_seen <= 1'b0;
        err <= '{slice: '0, code: ERR_NONE};
        predict <= '0;
        cycles <= '0;
        fail_map <= '0;
      end
      if (cfg_error && err_free) err <= '{slice: '0, code: ERR_CFG};

      // abort before the domain is owned, where an ate session keeps PREDICT at 0
      if (abort_request && (state == SEQ_QUIESCE) && !qch.enter && !qch.deny_wait) begin
        aborted <= 1'b1;
        if (!ate_session) predict <= COUNT_W'(SYNC_STAGES);
      end

      // quiesce outcomes
      if ((state == SEQ_QUIESCE) && qch.timeout) begin
        if (err_free) err <= '{slice: '0, code: ERR_QTIMEOUT};
        if (!ate_session) predict <= COUNT_W'(SYNC_STAGES);
      end
      if ((state == SEQ_QUIESCE) && qch.denied) begin
        if (err_free) err <= '{slice: '0, code: ERR_DENIED};
      end
      if ((state == SEQ_QUIESCE) && (qch.enter || qch.finish)) begin
        cycles <= COUNT_W'(SYNC_STAGES);
      end
      if ((state == SEQ_QUIESCE) && qch.finish) done <= 1'b1;
      if (fetch_failed && !abort_request) begin
        if (err_free) err <= '{slice: next_slice, code: ERR_OTP};
      end
      if (end_unowned) begin
        busy <= 1'b0;
        done <= 1'b1;
        predict <= '0;
        cycles <= '0;
        if (abort_request) aborted <= 1'b1;
      end

      // owned session
      if (owned) cycles <= cycles + COUNT_W'(1);
      if (abort_trigger && pre_exit && !ate_finished) aborted <= 1'b1;
      if (!ctrl.cfg.qch.wake_abort && qch.wake && owned) wake_seen <= 1'b1;
      if (fail_now) begin
        fail <= 1'b1;
        fail_map[slice_index] <= 1'b1;
      end
      if (mbist_fail_now) begin
        fail <= 1'b1;
        fail_map[mbist.fail_slice] <= 1'b1;
      end
      // a memory stop can be pending from any cycle of the slice, so it is applied at the
      // boundary's last step, where a logic stop is taken
      if (stop_now || ((state == SEQ_BOUNDARY) && (step == BOUNDARY_LAST_STEP)
          && (stop_pending || mbist_stop_now) && !x0_now)) begin
        predict <= stop_predict;
      end
      if (x0_now && !natural_end && !ate_session) predict <= end_predict;
      if (otp_error_now && err_free) err <= '{slice: gold.err_slice, code: ERR_OTP};
      if (otp_stop && err_free) err <= '{slice: next_slice, code: ERR_OTP};
      if (interval_stop && err_free) err <= '{slice: slice_index, code: ERR_OTP};
      if (qch.watchdog && err_free) err <= '{slice: slice_index, code: ERR_WATCHDOG};
      if (ate_watchdog && err_free) err <= '{slice: '0, code: ERR_WATCHDOG};
      if ((state == SEQ_EXIT) && qch.finish) begin
        done <= 1'b1;
        if (!diag_session) begin
          pass <= completed && !aborted && !fail && !fail_now && !mbist_fail_now
              && (err.code == ERR_NONE) && !qch.watchdog;
        end
      end
      // every ate end but the framer's own is an abort
      if (ate_end && !ate_finished) aborted <= 1'b1;
      if ((state == SEQ_RELEASE) && qch.timeout && err_free)
        err <= '{slice: slice_index, code: ERR_QTIMEOUT};
      if ((state == SEQ_RELEASE) && qch.released) busy <= 1'b0;
    end
  end

  // events
  always_comb begin
    ctrl.ev_done = session_done;
    ctrl.ev_err = cfg_error
        || (((state == SEQ_QUIESCE) || (state == SEQ_RELEASE)) && qch.timeout)
        || ((state == SEQ_QUIESCE) && qch.denied)
        || (fetch_failed && !abort_request) || otp_error_now || otp_stop || interval_stop
        || qch.watchdog || ate_watchdog;
    ctrl.ev_fault_inf = (((state == SEQ_QUIESCE) || (state == SEQ_RELEASE)) && qch.timeout)
        || qch.watchdog || ate_watchdog
        || (keyon_session && (((state == SEQ_QUIESCE) && qch.denied)
        || (fetch_failed && !abort_request) || otp_stop));
    ctrl.ev_fault_det = fail_now || mbist_fail_now;
  end

  always_comb begin
    ctrl.status = '0;
    ctrl.status.busy = busy;
    ctrl.status.done = done;
    ctrl.status.pass = pass;
    ctrl.status.fail = fail;
    ctrl.status.aborted = aborted;
    ctrl.status.diag_pending = diag.pending;
    ctrl.status.ready = qch.ready && !busy && !gold.otp_open;
    ctrl.status.otp_open = gold.otp_open;
    ctrl.status.slice = slice_index;
    ctrl.status.wake_seen = wake_seen;
    ctrl.status.diag_session = diag_session;
    ctrl.status.ate = ate_session;
    unique case (state)
      SEQ_IDLE: ctrl.status.phase = qch.lockout ? PHASE_LOCKOUT : PHASE_IDLE;
      SEQ_FETCH: ctrl.status.phase = PHASE_FETCH;
      SEQ_QUIESCE: ctrl.status.phase = qch.deny_wait ? PHASE_DENY_WAIT : PHASE_QUIESCE;
      SEQ_ENTER: ctrl.status.phase = PHASE_ENTER;
      SEQ_LOAD, SEQ_SHIFT: ctrl.status.phase = PHASE_SHIFT;
      SEQ_CAPTURE: ctrl.status.phase = PHASE_CAPTURE;
      SEQ_BOUNDARY: ctrl.status.phase = PHASE_SLICE_END;
      SEQ_EXIT: ctrl.status.phase = PHASE_EXIT;
      SEQ_RELEASE: ctrl.status.phase = PHASE_RELEASE;
      SEQ_ATE: ctrl.status.phase = ate_switching ? PHASE_ENTER : PHASE_ATE;
      default: ctrl.status.phase = PHASE_IDLE;
    endcase
  end

  assign ctrl.err = err;
  assign ctrl.predict = predict;
  assign ctrl.cycles = cycles;
  assign ctrl.fail_map = fail_map;

  // record sets
  assign gold.fetch = session_accept || (slice_load && (remaining > SLICES_W'(1)));
  assign gold.fetch_slice = (state == SEQ_IDLE) ? run_first : next_slice + SLICE_W'(1);
  assign gold.consume = slice_load;
  assign gold.cancel = end_unowned || (x0_now && !natural_end)
      || ((state == SEQ_QUIESCE) && qch.finish);

  // interval records, one per 16 patterns, consumed after each compare
  assign gold.int_start = diag_accept;
  assign gold.int_slice = run_first;
  assign gold.int_count = (INTERVAL_W + 1)'(ctrl.cfg.session.pats >> INTERVAL_BITS);
  assign gold.int_consume = diag_session && busy && misr.interval_done;

  // slice load
  assign prpg.load = slice_load;
  assign prpg.seed = gold.rec_seed;
  assign prpg.shift = shift_pulse && !x0_now;
  assign misr.load = slice_load;
  assign misr.golden = gold.rec_golden;
  assign misr.unload = unload_pulse && !x0_now;
  assign misr.pattern_last = pattern_last_pulse && !x0_now;
  assign misr.interval_last = interval_last_pulse && !x0_now;
  assign misr.slice_last = slice_last_pulse && !x0_now;
  assign misr.interval_unload = interval_unload_pulse && !x0_now;
  assign misr.interval_compare = diag_session && busy;
  assign misr.interval_sig = gold.int_sig;
  assign xctl.mask_load = slice_load;
  assign xctl.mask = gold.rec_mask;
  assign xctl.tp_en = gold.rec_tp_en;
  assign xctl.obs_mask = gold.rec_obs_mask;
  assign xctl.tp_clear = x0_now;
  assign xctl.ate = ate_active;

  // clock controller
  assign occ.func = func_on && !qch.enter;
  assign occ.shift = shift_now;
  assign occ.capture = capture_now || (ate_capture && !x0_now);
  assign occ.stop = x0_now || ((state == SEQ_EXIT) && !func_on);
  assign occ.ate_sel_tst = ate_sel_tst;

  // q-channel, held back in a diagnostic session until its first interval records are in
  assign qch.request = ((state == SEQ_FETCH) && record_good && !end_unowned
      && (!diag_session || gold.int_primed)) || ate_accept;
  assign qch.cancel = abort_request && (state == SEQ_QUIESCE) && !qch.enter;
  assign qch.exit = x0_now;
  assign qch.predict = predict;

  assign dom_se = scan_enable;

  // diagnosis
  assign diag.slice_fail = fail_now && ctrl.cfg.diag_enable && !diag_session && !ate_session;
  assign diag.fail_slice = slice_index;
  assign diag.released = busy && busy_falls;
  assign diag.clear = clear_now || run_accept || ate_accept;
  assign diag.session_start = diag_accept;
  assign diag.session_end = diag_session && session_done;
  // an abort taken at the undisturbed x0 still makes the rerun invalid
  assign diag.session_complete = diag_session && session_done && completed && !aborted;
  assign diag.session_invalid = diag_session && session_done && !(completed && !aborted);

  // memory bist
  // The boundary look-ahead takes the record state up to two edges before the load. The
  // prefetch budget has the record in well before that, and the bound checker asserts it.
  assign abort_go_next = abort_go || (abort_trigger && pre_exit && !x0_now && !ate_finished);
  assign load_exit_ahead = (remaining == '0) || stop_pending || stop_now || mbist_stop_now
      || !record_good;

  // occ.shift of the next cycle
  always_comb begin
    shift_ahead = 1'b0;
    if (!x0_now && !abort_go_next && !ate_session) begin
      case (state)
        SEQ_ENTER: shift_ahead = (step == ENTER_LAST_STEP) && !load_exit_ahead;
        SEQ_BOUNDARY: shift_ahead = (step == BOUNDARY_LAST_STEP) && !load_exit_ahead;
        SEQ_LOAD, SEQ_SHIFT: shift_ahead = !last_shift;
        SEQ_CAPTURE: shift_ahead = step == window_last_step;
        default: shift_ahead = 1'b0;
      endcase
    end
  end

  // x0 within two edges of the edge that ends this cycle
  // QACTIVE and the stops decided at a slice boundary are known one edge before x0 only. A
  // session that ends before it owns the domain has no x0 and halts the engine at its end.
  assign exit_ahead = (abort_request && (pre_exit || ((state == SEQ_QUIESCE) && qch.enter)))
      || (qch.watchdog && pre_exit)
      || (qch.wake && ctrl.cfg.qch.wake_abort && pre_exit)
      || ((((state == SEQ_ENTER) && !ate_session)
      || ((state == SEQ_BOUNDARY) && (step >= BOUNDARY_LAST_STEP - STEP_W'(1)))) && load_exit_ahead)
      || x0_now || session_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      exit_given <= 1'b0;
    end else if (session_accept || ate_accept) begin
      exit_given <= 1'b0;
    end else if (mbist.exit) begin
      exit_given <= 1'b1;
    end
  end

  assign mbist.start = run_accept;
  assign mbist.keyon = !run_single;
  assign mbist.segment = check_segment;
  assign mbist.clear = clear_now || run_accept || ate_accept;
  assign mbist.shift = shift_now;
  assign mbist.shift_early = shift_ahead;
  assign mbist.slice_load = slice_load;
  assign mbist.slice_index = next_slice;
  assign mbist.exit = exit_ahead && !exit_given && busy && !ate_session && !diag_session;
  assign mbist.exit_late = mbist.exit && (abort_go_next || x0_now);

  // inputs the sequencer does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic hooks_unused;
  assign hooks_unused = ^{gold.rec_slice, gold.busy, misr.interval_fail, occ.train_busy, mbist.done};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
