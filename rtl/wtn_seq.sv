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

    output logic dom_se
);

  localparam int unsigned STEP_W = 6;
  // edges 0 and 1 are the synchronizer, edge 2 takes the domain, then two settle cycles
  localparam logic [STEP_W-1:0] ENTER_LAST_STEP = STEP_W'(K_ENTER - SYNC_STAGES - 2);
  localparam logic [STEP_W-1:0] BOUNDARY_LAST_STEP = STEP_W'(K_SLICE - 1);
  localparam logic [STEP_W-1:0] CAPTURE_START_STEP = STEP_W'(SE_SETTLE);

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
    SEQ_RELEASE
  } seq_state_e;

  typedef enum logic [1:0] {
    CMD_WAIT,
    CMD_CHECK,
    CMD_ANSWER
  } cmd_phase_e;

  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_RUN,
    ACT_CFG_ERROR,
    ACT_ABORT,
    ACT_CLEAR
  } cmd_action_e;

  // command handshake
  cmd_phase_e cmd_phase;
  cmd_action_e cmd_action;
  logic cmd_refused;
  logic run_single;
  logic run_single_now;
  logic [SLICE_W-1:0] run_first;
  logic check_start;
  logic check_done;
  logic check_ok;
  logic [COUNT_W-1:0] check_predict;
  logic [SLICES_W-1:0] check_slices;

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
  logic func_on;
  logic scan_enable;

  // delayed shift strobes, aligned with the shift pulse edge
  logic shift_pulse;
  logic unload_pulse;
  logic pattern_last_pulse;
  logic interval_last_pulse;
  logic slice_last_pulse;

  // per-cycle decisions
  logic abort_now;
  logic pre_exit;
  logic owned;
  logic record_good;
  logic natural_end;
  logic load_exit;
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
  logic [COUNT_W-1:0] end_predict;
  logic [COUNT_W-1:0] stop_predict;

  wtn_seq_predict u_predict (
      .clk(clk),
      .rst(rst),
      .start(check_start),
      .single_slice(run_single_now),
      .session(ctrl.cfg.session),
      .capture(ctrl.cfg.capture),
      .qch_cfg(ctrl.cfg.qch),
      .qtimeout(ctrl.cfg.qtimeout),
      .otp(ctrl.cfg.otp),
      .diag_enable(ctrl.cfg.diag_enable),
      .done(check_done),
      .cfg_ok(check_ok),
      .predict(check_predict),
      .slices(check_slices)
  );

  // command decode
  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_phase   <= CMD_WAIT;
      cmd_action  <= ACT_NONE;
      cmd_refused <= 1'b0;
      run_single  <= 1'b0;
      run_first   <= '0;
    end else begin
      unique case (cmd_phase)
        CMD_WAIT: begin
          if (ctrl.cmd_valid) begin
            cmd_phase   <= CMD_ANSWER;
            cmd_action  <= ACT_NONE;
            cmd_refused <= 1'b1;
            unique case (ctrl.cmd.op)
              CMD_ABORT: begin
                cmd_action  <= ACT_ABORT;
                cmd_refused <= 1'b0;
              end
              CMD_CLEAR: begin
                if (!busy && !qch.lockout) begin
                  cmd_action  <= ACT_CLEAR;
                  cmd_refused <= 1'b0;
                end
              end
              CMD_RUN, CMD_RUN_SLICE: begin
                if (!busy && qch.ready && !gold.otp_open) begin
                  cmd_phase  <= CMD_CHECK;
                  run_single <= run_single_now;
                  run_first  <= run_single_now ? ctrl.cmd.slice : '0;
                end
              end
              default: ;
            endcase
          end
        end

        CMD_CHECK: begin
          if (check_done) begin
            cmd_phase   <= CMD_ANSWER;
            cmd_action  <= check_ok ? ACT_RUN : ACT_CFG_ERROR;
            cmd_refused <= !check_ok;
          end
        end

        CMD_ANSWER: begin
          cmd_phase   <= CMD_WAIT;
          cmd_action  <= ACT_NONE;
          cmd_refused <= 1'b0;
        end

        default: cmd_phase <= CMD_WAIT;
      endcase
    end
  end

  assign run_single_now = (ctrl.cmd.op == CMD_RUN_SLICE) || (ctrl.cfg.session.mode != MODE_KEYON);
  assign check_start = (cmd_phase == CMD_WAIT) && ctrl.cmd_valid
      && ((ctrl.cmd.op == CMD_RUN) || (ctrl.cmd.op == CMD_RUN_SLICE))
      && !busy && qch.ready && !gold.otp_open;

  assign ctrl.cmd_done = cmd_phase == CMD_ANSWER;
  assign ctrl.cmd_refused = (cmd_phase == CMD_ANSWER) && cmd_refused;

  // phase decisions
  assign abort_now = (cmd_phase == CMD_ANSWER) && (cmd_action == ACT_ABORT);
  assign pre_exit = (state == SEQ_ENTER) || (state == SEQ_LOAD) || (state == SEQ_SHIFT)
      || (state == SEQ_CAPTURE) || (state == SEQ_BOUNDARY);
  assign owned = pre_exit || (state == SEQ_EXIT);
  assign record_good = gold.rec_ready && !gold.rec_error;
  assign natural_end = (state == SEQ_LOAD) && (remaining == '0);
  assign load_exit = (state == SEQ_LOAD) && ((remaining == '0) || stop_pending || !record_good);
  assign x0_now = (pre_exit && abort_go) || load_exit;
  assign otp_stop = load_exit && !natural_end && !stop_pending && !abort_go;
  assign slice_load = (state == SEQ_LOAD) && !x0_now;
  assign shift_now = slice_load || ((state == SEQ_SHIFT) && !x0_now);
  assign last_shift = (state == SEQ_LOAD) ? (ctrl.cfg.session.chain_len == LEN_W'(1))
      : (shift_count == (ctrl.cfg.session.chain_len - LEN_W'(1)));
  assign capture_now = (state == SEQ_CAPTURE) && (step == CAPTURE_START_STEP) && !x0_now;

  // qactive is a level: every owned cycle before the exit sees it
  assign abort_trigger = abort_pending || (qch.wake && ctrl.cfg.qch.wake_abort && pre_exit);
  // the first error after a clear is kept, and a record that fails during a
  // session is reported at once although the session stops at the boundary
  assign err_free = (err.code == ERR_NONE);
  assign otp_error_now = gold.err_now && busy && (state != SEQ_FETCH) && (state != SEQ_IDLE);
  assign fetch_failed = (state == SEQ_FETCH) && ((gold.rec_ready && gold.rec_error) || gold.err_now);
  assign end_unowned = (abort_now && ((state == SEQ_FETCH) || ((state == SEQ_QUIESCE) && qch.deny_wait)))
      || (!abort_now && fetch_failed)
      || ((state == SEQ_QUIESCE) && qch.deny_end);
  assign fail_now = misr.final_done && misr.final_fail && busy;
  assign stop_now = fail_now && ctrl.cfg.session.stop_on_fail && pre_exit && !x0_now;
  assign end_predict = cycles + COUNT_W'(K_EXIT_FIXED + 1) + COUNT_W'(ctrl.cfg.qch.reset_hold);
  assign stop_predict = cycles + COUNT_W'(K_EXIT_FIXED + 2) + COUNT_W'(ctrl.cfg.qch.reset_hold);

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
      keyon_session <= 1'b0;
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
          if ((cmd_phase == CMD_ANSWER) && (cmd_action == ACT_RUN)) begin
            state <= SEQ_FETCH;
            next_slice <= run_first;
            slice_index <= run_first;
            remaining <= check_slices;
            keyon_session <= !run_single;
            train_steps <= STEP_W'(train_length(ctrl.cfg.capture));
            window_last_step <= STEP_W'(capture_window(ctrl.cfg.capture)) - STEP_W'(1);
            completed <= 1'b0;
            stop_pending <= 1'b0;
            abort_go <= 1'b0;
          end
        end

        SEQ_FETCH: begin
          if (end_unowned) begin
            state <= SEQ_IDLE;
          end else if (record_good) begin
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
      if (abort_now && (pre_exit || ((state == SEQ_QUIESCE) && qch.enter))) abort_pending <= 1'b1;
      if (qch.watchdog && pre_exit) abort_pending <= 1'b1;
      if (abort_trigger && pre_exit && !x0_now) abort_go <= 1'b1;
      if (stop_now) stop_pending <= 1'b1;

      // scan enable follows the cycle's phase
      scan_enable <= 1'b0;
      if (!x0_now) begin
        unique case (state)
          SEQ_ENTER, SEQ_LOAD, SEQ_SHIFT, SEQ_BOUNDARY: scan_enable <= 1'b1;
          SEQ_CAPTURE: scan_enable <= step >= (CAPTURE_START_STEP + train_steps);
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
      slice_last_pulse <= 1'b0;
    end else begin
      shift_pulse <= shift_now;
      unload_pulse <= shift_now && (window != '0) && (state != SEQ_LOAD);
      pattern_last_pulse <= shift_now && last_shift && (window != '0) && (state != SEQ_LOAD);
      interval_last_pulse <= shift_now && last_shift && (window != '0) && (state != SEQ_LOAD)
          && (window[$clog2(
          INTERVAL_PATS
      )-1:0] == '0);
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
      if ((cmd_phase == CMD_ANSWER) && (cmd_action == ACT_RUN)) begin
        busy <= 1'b1;
        done <= 1'b0;
        pass <= 1'b0;
        fail <= 1'b0;
        aborted <= 1'b0;
        wake_seen <= 1'b0;
        err <= '{slice: '0, code: ERR_NONE};
        predict <= check_predict;
        cycles <= '0;
        fail_map <= '0;
      end
      if ((cmd_phase == CMD_ANSWER) && (cmd_action == ACT_CLEAR)) begin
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
      if ((cmd_phase == CMD_ANSWER) && (cmd_action == ACT_CFG_ERROR)) begin
        if (err_free) err <= '{slice: '0, code: ERR_CFG};
      end

      // abort before the domain is owned
      if (abort_now && (state == SEQ_QUIESCE) && !qch.enter && !qch.deny_wait) begin
        aborted <= 1'b1;
        predict <= COUNT_W'(SYNC_STAGES);
      end

      // quiesce outcomes
      if ((state == SEQ_QUIESCE) && qch.timeout) begin
        if (err_free) err <= '{slice: '0, code: ERR_QTIMEOUT};
        predict <= COUNT_W'(SYNC_STAGES);
      end
      if ((state == SEQ_QUIESCE) && qch.denied) begin
        if (err_free) err <= '{slice: '0, code: ERR_DENIED};
      end
      if ((state == SEQ_QUIESCE) && (qch.enter || qch.finish)) begin
        cycles <= COUNT_W'(SYNC_STAGES);
      end
      if (fetch_failed && !abort_now) begin
        if (err_free) err <= '{slice: next_slice, code: ERR_OTP};
      end
      if (end_unowned) begin
        busy <= 1'b0;
        done <= 1'b1;
        predict <= '0;
        cycles <= '0;
        if (abort_now) aborted <= 1'b1;
      end

      // owned session
      if (owned) cycles <= cycles + COUNT_W'(1);
      if (abort_trigger && pre_exit) aborted <= 1'b1;
      if (!ctrl.cfg.qch.wake_abort && qch.wake && owned) wake_seen <= 1'b1;
      if (fail_now) begin
        fail <= 1'b1;
        fail_map[slice_index] <= 1'b1;
      end
      if (stop_now) predict <= stop_predict;
      if (x0_now && !natural_end) predict <= end_predict;
      if (otp_error_now && err_free) err <= '{slice: gold.err_slice, code: ERR_OTP};
      if (otp_stop && err_free) err <= '{slice: next_slice, code: ERR_OTP};
      if (qch.watchdog && err_free) err <= '{slice: slice_index, code: ERR_WATCHDOG};
      if ((state == SEQ_EXIT) && qch.finish) begin
        done <= 1'b1;
        pass <= completed && !aborted && !fail && !fail_now && (err.code == ERR_NONE)
            && !qch.watchdog;
      end
      if ((state == SEQ_RELEASE) && qch.timeout && err_free)
        err <= '{slice: slice_index, code: ERR_QTIMEOUT};
      if ((state == SEQ_RELEASE) && qch.released) busy <= 1'b0;
    end
  end

  // events
  always_comb begin
    ctrl.ev_done = end_unowned || (((state == SEQ_QUIESCE) || (state == SEQ_EXIT)) && qch.finish);
    ctrl.ev_err = ((cmd_phase == CMD_ANSWER) && (cmd_action == ACT_CFG_ERROR))
        || (((state == SEQ_QUIESCE) || (state == SEQ_RELEASE)) && qch.timeout)
        || ((state == SEQ_QUIESCE) && qch.denied)
        || (fetch_failed && !abort_now) || otp_error_now || otp_stop || qch.watchdog;
    ctrl.ev_fault_inf = (((state == SEQ_QUIESCE) || (state == SEQ_RELEASE)) && qch.timeout)
        || qch.watchdog
        || (keyon_session && (((state == SEQ_QUIESCE) && qch.denied)
        || (fetch_failed && !abort_now) || otp_stop));
    ctrl.ev_fault_det = fail_now;
  end

  always_comb begin
    ctrl.status = '0;
    ctrl.status.busy = busy;
    ctrl.status.done = done;
    ctrl.status.pass = pass;
    ctrl.status.fail = fail;
    ctrl.status.aborted = aborted;
    ctrl.status.diag_pending = 1'b0;
    ctrl.status.ready = qch.ready && !busy && !gold.otp_open;
    ctrl.status.otp_open = gold.otp_open;
    ctrl.status.slice = slice_index;
    ctrl.status.wake_seen = wake_seen;
    ctrl.status.diag_session = 1'b0;
    ctrl.status.ate = 1'b0;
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
      default: ctrl.status.phase = PHASE_IDLE;
    endcase
  end

  assign ctrl.err = err;
  assign ctrl.predict = predict;
  assign ctrl.cycles = cycles;
  assign ctrl.fail_map = fail_map;

  // record sets
  assign gold.fetch = ((cmd_phase == CMD_ANSWER) && (cmd_action == ACT_RUN))
      || (slice_load && (remaining > SLICES_W'(1)));
  assign gold.fetch_slice = (state == SEQ_IDLE) ? run_first : next_slice + SLICE_W'(1);
  assign gold.consume = slice_load;
  assign gold.cancel = end_unowned || (x0_now && !natural_end)
      || ((state == SEQ_QUIESCE) && qch.finish);
  assign gold.int_start = 1'b0;
  assign gold.int_slice = '0;
  assign gold.int_count = '0;
  assign gold.int_consume = 1'b0;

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
  assign misr.interval_compare = 1'b0;
  assign misr.interval_sig = '0;
  assign xctl.mask_load = slice_load;
  assign xctl.mask = gold.rec_mask;

  // clock controller
  assign occ.func = func_on && !qch.enter;
  assign occ.shift = shift_now;
  assign occ.capture = capture_now;
  assign occ.stop = x0_now || ((state == SEQ_EXIT) && !func_on);
  assign occ.ate_sel_tst = 1'b0;

  // q-channel
  assign qch.request = (state == SEQ_FETCH) && record_good && !end_unowned;
  assign qch.cancel = abort_now && (state == SEQ_QUIESCE) && !qch.enter;
  assign qch.exit = x0_now;
  assign qch.predict = predict;

  assign dom_se = scan_enable;

  // ate and diagnostic sessions: placeholders until they are built
  always_comb begin
    ctrl.comp_status = '0;
    ctrl.comp_status.k_min = ate_k_min(ctrl.cfg.capture);
  end
  assign ctrl.ate_ended = 1'b0;
  assign ate.cfg = '0;
  assign ate.entered = 1'b0;
  assign ate.ended = 1'b0;
  assign ate.capture_ack = 1'b0;
  assign ate.scan_select = 1'b0;
  assign diag.slice_fail = 1'b0;
  assign diag.fail_slice = '0;
  assign diag.released = 1'b0;
  assign diag.clear = 1'b0;
  assign diag.session_start = 1'b0;
  assign diag.session_end = 1'b0;
  assign diag.session_complete = 1'b0;
  assign diag.session_invalid = 1'b0;
  assign misr.interval_unload = 1'b0;

  // inputs read only by the diagnostic and ate sessions, which are not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic hooks_unused;
  assign hooks_unused = ^{gold.rec_slice, gold.busy, gold.int_ready,
      gold.int_error, gold.int_sig, gold.int_primed, ctrl.ate_request, ctrl.ate_cfg, ctrl.jtag_reset,
      ate.running, ate.capture_req, ate.done, ate.overrun, ate.tst_reset, diag.request, diag.slice,
      diag.pending, occ.on_sys, misr.interval_done, misr.interval_fail, occ.ate_on_tst,
      occ.train_busy};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
