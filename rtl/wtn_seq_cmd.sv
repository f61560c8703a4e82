module wtn_seq_cmd
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,

    input  logic cmd_valid,
    input  cmd_t cmd,
    output logic cmd_done,
    output logic cmd_refused,

    input cfg_session_t session,
    input cfg_capture_t capture,
    input cfg_shift_t shift,
    input cfg_qch_t qch_cfg,
    input logic [23:0] qtimeout,
    input cfg_otp_t otp,
    input logic diag_enable,
    input cfg_tp_t tp,
    input cfg_mb_t mbist,

    input logic ate_request,
    // every WARMUP value is valid, so that field stays unread
    /* verilator lint_off UNUSEDSIGNAL */
    input comp_cfg_t ate_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic busy,
    input logic ready,
    input logic lockout,
    input logic otp_open,
    input logic diag_pending,
    input logic diag_request,
    input logic [SLICE_W-1:0] diag_slice,

    output logic run_accept,
    output logic diag_accept,
    output logic cfg_error,
    output logic abort_now,
    output logic clear_now,
    output logic single_slice,
    output logic [SLICE_W-1:0] first_slice,
    output logic [COUNT_W-1:0] run_predict,
    output logic [SLICES_W-1:0] run_slices,
    output logic [SLICE_W-1:0] run_segment,
    output logic [5:0] mbist_segs,

    output logic ate_accept,
    output logic ate_refuse,
    output logic ate_k_small,
    output logic ate_stop
);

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

  cmd_phase_e cmd_phase;
  cmd_action_e cmd_action;
  logic refused;
  logic diag_check;
  logic diag_check_done;

  logic single_now;
  logic [SLICE_W-1:0] slice_now;
  logic run_allowed;
  logic run_check_start;
  logic diag_check_start;
  logic check_start;
  logic check_done;
  logic check_ok;
  logic run_in_flight;

  logic ate_start;
  logic ate_blocked;
  logic ate_fields_bad;
  logic ate_phase_bad;

  wtn_seq_predict u_predict (
      .clk(clk),
      .rst(rst),
      .start(check_start),
      .single_slice(single_now),
      .mbist_check(run_check_start),
      .slice_index(slice_now),
      .session(session),
      .capture(capture),
      .shift(shift),
      .qch_cfg(qch_cfg),
      .qtimeout(qtimeout),
      .otp(otp),
      .diag_enable(diag_enable),
      .tp(tp),
      .mbist(mbist),
      .done(check_done),
      .cfg_ok(check_ok),
      .predict(run_predict),
      .slices(run_slices),
      .segment(run_segment),
      .mbist_segs(mbist_segs)
  );

  // run requests and the diagnostic rerun share the configuration check
  assign run_allowed = !busy && ready && !otp_open && !diag_pending && !diag_check;
  assign run_check_start = (cmd_phase == CMD_WAIT) && cmd_valid
      && ((cmd.op == CMD_RUN) || (cmd.op == CMD_RUN_SLICE)) && run_allowed;
  assign diag_check_start = diag_request && !busy && ready && !otp_open && !diag_check
      && !diag_check_done && (cmd_phase != CMD_CHECK) && !run_check_start;
  assign check_start = run_check_start || diag_check_start;
  assign single_now = diag_check_start || (cmd.op == CMD_RUN_SLICE) || (session.mode != MODE_KEYON);
  assign slice_now = diag_check_start ? diag_slice : (single_now ? cmd.slice : '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_phase <= CMD_WAIT;
      cmd_action <= ACT_NONE;
      refused <= 1'b0;
      single_slice <= 1'b0;
      first_slice <= '0;
      diag_check <= 1'b0;
      diag_check_done <= 1'b0;
    end else begin
      unique case (cmd_phase)
        CMD_WAIT: begin
          if (cmd_valid) begin
            cmd_phase  <= CMD_ANSWER;
            cmd_action <= ACT_NONE;
            refused    <= 1'b1;
            unique case (cmd.op)
              CMD_ABORT: begin
                cmd_action <= ACT_ABORT;
                refused    <= 1'b0;
              end
              CMD_CLEAR: begin
                if (!busy && !lockout && !otp_open && !diag_pending) begin
                  cmd_action <= ACT_CLEAR;
                  refused    <= 1'b0;
                end
              end
              CMD_RUN, CMD_RUN_SLICE: begin
                if (run_allowed) cmd_phase <= CMD_CHECK;
              end
              default: ;
            endcase
          end
        end

        CMD_CHECK: begin
          if (check_done) begin
            cmd_phase  <= CMD_ANSWER;
            cmd_action <= check_ok ? ACT_RUN : ACT_CFG_ERROR;
            refused    <= !check_ok;
          end
        end

        CMD_ANSWER: begin
          cmd_phase  <= CMD_WAIT;
          cmd_action <= ACT_NONE;
          refused    <= 1'b0;
        end

        default: cmd_phase <= CMD_WAIT;
      endcase

      // diagnostic rerun
      diag_check_done <= 1'b0;
      if (diag_check_start) diag_check <= 1'b1;
      if (diag_check && check_done) begin
        diag_check <= 1'b0;
        diag_check_done <= 1'b1;
      end

      if (check_start) begin
        single_slice <= single_now;
        first_slice  <= slice_now;
      end
    end
  end

  assign cmd_done = cmd_phase == CMD_ANSWER;
  assign cmd_refused = (cmd_phase == CMD_ANSWER) && refused;

  assign run_accept = (cmd_phase == CMD_ANSWER) && (cmd_action == ACT_RUN);
  assign cfg_error = (cmd_phase == CMD_ANSWER) && (cmd_action == ACT_CFG_ERROR);
  assign abort_now = (cmd_phase == CMD_ANSWER) && (cmd_action == ACT_ABORT);
  assign clear_now = (cmd_phase == CMD_ANSWER) && (cmd_action == ACT_CLEAR);

  // the failing session passed the same checks and the configuration stays
  // locked while DIAG_PENDING is set, so the rerun's check cannot fail
  assign diag_accept = diag_check_done;

  // an ate update with STOP only stops, and one with START and no STOP starts
  assign run_in_flight = (cmd_phase == CMD_CHECK) || run_accept || run_check_start;
  assign ate_start = ate_request && ate_cfg.start && !ate_cfg.stop;
  assign ate_k_small = {2'b00, ate_cfg.k} < ate_k_min(capture);
  assign ate_blocked = busy || !ready || otp_open || diag_pending || diag_check || diag_check_done
      || run_in_flight;
  assign ate_fields_bad = (ate_cfg.chain_len == '0) || (ate_cfg.chain_len > LEN_W'(MAX_CHAIN_LEN))
      || (ate_cfg.patterns == '0) || ate_k_small || !pulses_valid(
      capture.pulses
  ) || (capture.launch != LAUNCH_LOC);
  // a tester clock parked low would hold the output of an inverted group gate high
  assign ate_phase_bad = shift.phase != '0;
  assign ate_accept = ate_start && !ate_blocked && !ate_fields_bad && !ate_phase_bad;
  assign ate_refuse = ate_start && (ate_blocked || ate_fields_bad || ate_phase_bad);
  assign ate_stop = ate_request && ate_cfg.stop;

endmodule
