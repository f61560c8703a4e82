module wtn_seq_predict
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic start,
    input logic single_slice,
    // whole register structs are passed, reserved and unchecked fields stay unread
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_session_t session,
    input cfg_capture_t capture,
    input cfg_shift_t shift,
    input cfg_qch_t qch_cfg,
    input logic [23:0] qtimeout,
    input cfg_otp_t otp,
    input logic diag_enable,
    input cfg_tp_t tp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic done,
    output logic cfg_ok,
    output logic [COUNT_W-1:0] predict,
    output logic [SLICES_W-1:0] slices
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned WINDOW_W = 6;
  localparam int unsigned BUDGET_W = 14;
  localparam int unsigned SLICE_LEN_W = 19;
  localparam int unsigned SESSION_W = 25;
  localparam int unsigned PREFETCH_WORDS_W = $clog2(OTP_PREFETCH_WORDS_TP + 1);
  localparam int unsigned RECORD_WORDS_INTERVAL = OTP_SIG_WORDS;
  localparam int unsigned FETCH_MARGIN = 16;
  localparam int unsigned PREDICT_FIXED = K_ENTER + K_EXIT_FIXED;

  logic [STAGES-1:0] valid;

  // stage 1: operands and field checks
  logic [PATS_W-1:0] pats;
  logic [LEN_W-1:0] chain_len;
  logic [WINDOW_W-1:0] window;
  logic [SLICES_W-1:0] slice_count;
  logic [7:0] reset_hold;
  logic [4:0] otp_attempts;
  logic [8:0] otp_access;
  logic [PREFETCH_WORDS_W-1:0] prefetch_words;
  logic multi_slice;
  logic diag_check;
  logic fields_ok;
  logic fields_ok_next;

  always_comb begin
    fields_ok_next = 1'b1;
    if ((session.mode != MODE_SLICE) && (session.mode != MODE_KEYON)) fields_ok_next = 1'b0;
    if (!single_slice && (session.mode == MODE_KEYON)
        && ((session.slices == '0) || (session.slices > SLICES_W'(MAX_SLICES)))) begin
      fields_ok_next = 1'b0;
    end
    if ((session.pats < PATS_W'(MIN_PATS)) || (session.pats > PATS_W'(MAX_PATS))
        || (session.pats[3:0] != '0)) begin
      fields_ok_next = 1'b0;
    end
    if ((session.chain_len == '0) || (session.chain_len > LEN_W'(MAX_CHAIN_LEN))) begin
      fields_ok_next = 1'b0;
    end
    if (!pulses_valid(capture.pulses)) fields_ok_next = 1'b0;
    if (capture.group_mask == '1) fields_ok_next = 1'b0;
    // staggered groups cannot all launch on the one last shift edge
    if (capture.launch && capture.stagger) fields_ok_next = 1'b0;
    // a falling-phase group's last shift comes half a period before the launch edge
    if (capture.launch && (shift.phase != '0)) fields_ok_next = 1'b0;
    if (qch_cfg.reset_hold == '0) fields_ok_next = 1'b0;
    if (qtimeout == '0) fields_ok_next = 1'b0;
    if (otp.pready_timeout == '0) fields_ok_next = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      pats <= session.pats;
      chain_len <= session.chain_len;
      window <= lbist_window(capture);
      slice_count <= (single_slice || (session.mode != MODE_KEYON)) ? SLICES_W'(1) : session.slices;
      reset_hold <= qch_cfg.reset_hold;
      otp_attempts <= 5'(otp.retries) + 5'd1;
      otp_access <= 9'(otp.pready_timeout) + 9'd2;
      // a slice's seed and final signature records, two words longer with test points
      prefetch_words <= PREFETCH_WORDS_W'(tp.enable ? OTP_PREFETCH_WORDS_TP : OTP_PREFETCH_WORDS);
      multi_slice <= !single_slice && (session.mode == MODE_KEYON) && (session.slices > 1);
      diag_check <= diag_enable;
      fields_ok <= fields_ok_next;
    end
  end

  // stage 2: products
  logic [SLICE_LEN_W-1:0] shift_cycles;
  logic [SLICE_LEN_W-1:0] capture_cycles;
  logic [BUDGET_W-1:0] otp_record_time;
  logic [BUDGET_W-1:0] interval_cycles;
  logic [PREFETCH_WORDS_W-1:0] prefetch_words_2;
  logic [7:0] reset_hold_2;
  logic [SLICES_W-1:0] slice_count_2;
  logic multi_slice_2;
  logic diag_enable_2;
  logic fields_ok_2;

  always_ff @(posedge clk) begin
    shift_cycles <= (SLICE_LEN_W'(pats) + SLICE_LEN_W'(1)) * SLICE_LEN_W'(chain_len);
    capture_cycles <= SLICE_LEN_W'(pats * window);
    otp_record_time <= BUDGET_W'(otp_attempts * otp_access);
    interval_cycles <= BUDGET_W'((BUDGET_W'(chain_len) + BUDGET_W'(window)) << $clog2(
        INTERVAL_PATS
    ));
    prefetch_words_2 <= prefetch_words;
    reset_hold_2 <= reset_hold;
    slice_count_2 <= slice_count;
    multi_slice_2 <= multi_slice;
    diag_enable_2 <= diag_check;
    fields_ok_2 <= fields_ok;
  end

  // stage 3: slice length and fetch budgets
  logic [SLICE_LEN_W-1:0] slice_length;
  logic [SLICE_LEN_W-1:0] slice_budget;
  logic [BUDGET_W-1:0] interval_budget;
  logic [BUDGET_W-1:0] interval_cycles_3;
  logic [7:0] reset_hold_3;
  logic [SLICES_W-1:0] slice_count_3;
  logic multi_slice_3;
  logic diag_enable_3;
  logic fields_ok_3;

  always_ff @(posedge clk) begin
    slice_length <= shift_cycles + capture_cycles + SLICE_LEN_W'(K_SLICE);
    slice_budget <= SLICE_LEN_W'(otp_record_time) * SLICE_LEN_W'(prefetch_words_2)
        + SLICE_LEN_W'(FETCH_MARGIN);
    interval_budget <= BUDGET_W'(otp_record_time * RECORD_WORDS_INTERVAL) + BUDGET_W'(FETCH_MARGIN);
    interval_cycles_3 <= interval_cycles;
    reset_hold_3 <= reset_hold_2;
    slice_count_3 <= slice_count_2;
    multi_slice_3 <= multi_slice_2;
    diag_enable_3 <= diag_enable_2;
    fields_ok_3 <= fields_ok_2;
  end

  // stage 4: session length and budget checks
  logic [SESSION_W-1:0] session_length;
  logic [7:0] reset_hold_4;
  logic [SLICES_W-1:0] slice_count_4;
  logic budget_ok_4;
  logic fields_ok_4;

  always_ff @(posedge clk) begin
    session_length <= SESSION_W'(slice_count_3 * slice_length);
    reset_hold_4 <= reset_hold_3;
    slice_count_4 <= slice_count_3;
    budget_ok_4 <= (!multi_slice_3 || (slice_length >= slice_budget))
        && (!diag_enable_3 || (interval_cycles_3 >= interval_budget));
    fields_ok_4 <= fields_ok_3;
  end

  // stage 5: prediction
  always_ff @(posedge clk) begin
    predict <= COUNT_W'(session_length) + COUNT_W'(PREDICT_FIXED) + COUNT_W'(reset_hold_4);
    slices  <= slice_count_4;
    cfg_ok  <= fields_ok_4 && budget_ok_4;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], start};
    end
  end

  assign done = valid[STAGES-1];

endmodule
