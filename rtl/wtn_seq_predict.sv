module wtn_seq_predict
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic start,
    input logic single_slice,
    input logic mbist_check,
    input logic [SLICE_W-1:0] slice_index,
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
    input cfg_mb_t mbist,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic done,
    output logic cfg_ok,
    output logic [COUNT_W-1:0] predict,
    output logic [SLICES_W-1:0] slices,
    output logic [SLICE_W-1:0] segment,
    output logic [5:0] mbist_segs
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
  localparam int unsigned OPS_TOTAL_W = 6;
  localparam int unsigned ITEM_W = MB_WORDS_W + OPS_TOTAL_W;
  localparam int unsigned NEED_W = ITEM_W + 2;
  localparam int unsigned WORDS_SUM_W = MB_WORDS_W + 2;
  localparam int unsigned FIXED_W = 9;
  localparam int unsigned SEGS_W = MB_WORDS_W + 2;
  localparam logic [5:0] SEGS_SATURATED = 6'd63;

  logic [STAGES-1:0] valid;

  // position of the highest set bit, the exponent of a power of two
  function automatic logic [3:0] highest_bit(input logic [MB_WORDS_W-1:0] value);
    highest_bit = '0;
    for (int b = 0; b < MB_WORDS_W; b++) begin
      if (value[b]) highest_bit = 4'(b);
    end
  endfunction

  function automatic logic seg_words_valid(input logic [MB_WORDS_W-1:0] words);
    return (words != '0) && (words <= MB_WORDS_W'(1 << MB_ADDR_W))
        && ((words & (words - MB_WORDS_W'(1))) == '0);
  endfunction

  // STATUS.MBIST_SEGS
  // Segment counts come from the WORDS fields of the enabled memories, valid or not, so that a
  // WORDS of 0 adds no segment. The register feeds the segment check at stage 2.
  logic [3:0] seg_shift;
  logic [SEGS_W-1:0] seg_total;
  logic [5:0] segs_next;

  always_comb begin
    seg_shift = highest_bit(mbist.cfg.seg_words);
    seg_total = '0;
    for (int m = 0; m < MB_MEMORIES; m++) begin
      if (mbist.cfg.enable[m]) begin
        seg_total = seg_total + SEGS_W'((SEGS_W'(mbist.mem[m].words)
            + SEGS_W'(mbist.cfg.seg_words) - SEGS_W'(1)) >> seg_shift);
      end
    end
    if (mbist.cfg.enable == '0) segs_next = '0;
    else if (!seg_words_valid(mbist.cfg.seg_words)) segs_next = SEGS_SATURATED;
    else if (seg_total > SEGS_W'(SEGS_SATURATED)) segs_next = SEGS_SATURATED;
    else segs_next = 6'(seg_total);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mbist_segs <= '0;
    end else begin
      mbist_segs <= segs_next;
    end
  end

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

  // stage 1: memory bist fields and the read rule
  logic [MB_MEMORIES-1:0] mb_enable_next;
  logic mb_fields_ok_next;
  logic mb_read_ok_next;
  logic [OPS_TOTAL_W-1:0] ops_total_next;
  logic [MB_MEMORIES-1:0][MB_WORDS_W-1:0] item_words_next;

  logic [MB_MEMORIES-1:0] mb_enable;
  logic mb_keyon;
  logic mb_fields_ok;
  logic mb_read_ok;
  logic [OPS_TOTAL_W-1:0] ops_total;
  logic [MB_MEMORIES-1:0][MB_WORDS_W-1:0] item_words;
  logic [MB_MEMORIES-1:0][1:0] latency;
  logic [MB_MEMORIES-1:0][3:0] address_width;
  logic [SLICE_W-1:0] slice_first;

  assign mb_enable_next = mbist_check ? mbist.cfg.enable : '0;

  always_comb begin
    mb_fields_ok_next = seg_words_valid(mbist.cfg.seg_words);
    for (int m = 0; m < MB_MEMORIES; m++) begin
      if (mb_enable_next[m]) begin
        if ((mbist.mem[m].words == '0) || (mbist.mem[m].words > MB_WORDS_W'(1 << MB_ADDR_W))) begin
          mb_fields_ok_next = 1'b0;
        end
        if ((mbist.mem[m].width == '0) || (mbist.mem[m].width > 6'(MB_DATA_W))) begin
          mb_fields_ok_next = 1'b0;
        end
        if ((mbist.mem[m].latency == 2'd0) || (mbist.mem[m].latency == 2'd3)) begin
          mb_fields_ok_next = 1'b0;
        end
      end
      // a keyon item covers the memory, a one-slice march the longest segment
      item_words_next[m] = (single_slice && (mbist.cfg.seg_words < mbist.mem[m].words))
          ? mbist.cfg.seg_words : mbist.mem[m].words;
    end
    if ((mbist.march.elements == '0) || (mbist.march.elements > 4'(MB_ELEMENTS))) begin
      mb_fields_ok_next = 1'b0;
    end
    for (int k = 0; k < MB_ELEMENTS; k++) begin
      if ((4'(k) < mbist.march.elements)
          && ((mbist.elem[k].ops == '0) || (mbist.elem[k].ops > 3'(MB_OPS)))) begin
        mb_fields_ok_next = 1'b0;
      end
    end
  end

  // Every read of the flattened program must expect the last value written before it.
  always_comb begin
    logic written;
    logic value;
    written = 1'b0;
    value = 1'b0;
    mb_read_ok_next = 1'b1;
    ops_total_next = '0;
    for (int k = 0; k < MB_ELEMENTS; k++) begin
      if (4'(k) < mbist.march.elements) begin
        ops_total_next = ops_total_next + OPS_TOTAL_W'(mbist.elem[k].ops);
        for (int i = 0; i < MB_OPS; i++) begin
          if (3'(i) < mbist.elem[k].ops) begin
            if (mbist.elem[k].codes[i][1]) begin
              written = 1'b1;
              value = mbist.elem[k].codes[i][0];
            end else if (!written || (value != mbist.elem[k].codes[i][0])) begin
              mb_read_ok_next = 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      mb_enable <= mb_enable_next;
      mb_keyon <= !single_slice;
      mb_fields_ok <= mb_fields_ok_next;
      mb_read_ok <= mb_read_ok_next;
      ops_total <= ops_total_next;
      item_words <= item_words_next;
      for (int m = 0; m < MB_MEMORIES; m++) begin
        latency[m] <= mbist.mem[m].latency;
        address_width[m] <= mb_address_bits(mbist.mem[m].words);
      end
      slice_first <= slice_index;
    end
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

  // stage 2: memory bist words and fixed edges of the items
  // Every item runs the same operations per word, so one product at stage 3 serves the sum
  // of a KEYON session and the longest segment item of a one-slice session. With valid
  // fields the longest item is the one of most words, the larger latency breaking a tie, and
  // with invalid fields the verdict is a refusal whatever the product.
  logic [WORDS_SUM_W-1:0] mb_words_2;
  logic [FIXED_W-1:0] mb_fixed_2;
  logic [OPS_TOTAL_W-1:0] ops_total_2;
  logic [5:0] segs_2;
  logic [SLICE_W-1:0] slice_first_2;
  logic mb_on_2;
  logic mb_keyon_2;
  logic mb_ok_2;

  always_ff @(posedge clk) begin
    logic [7:0] address_items;
    logic [WORDS_SUM_W-1:0] words_sum;
    logic [FIXED_W-1:0] fixed_sum;
    logic [MB_WORDS_W-1:0] longest_words;
    logic [2:0] longest_fixed;
    logic [2:0] item_fixed;
    address_items = '0;
    words_sum = '0;
    fixed_sum = '0;
    longest_words = '0;
    longest_fixed = '0;
    for (int m = 0; m < MB_MEMORIES; m++) begin
      item_fixed = 3'd1 + 3'(latency[m]);
      if (mb_enable[m]) begin
        address_items = address_items + 8'd1 + 8'({address_width[m], 2'b00}) + 8'(latency[m]);
        words_sum = words_sum + WORDS_SUM_W'(item_words[m]);
        fixed_sum = fixed_sum + FIXED_W'(item_fixed);
        if ({item_words[m], item_fixed} > {longest_words, longest_fixed}) begin
          longest_words = item_words[m];
          longest_fixed = item_fixed;
        end
      end
    end
    if (mb_keyon) begin
      mb_words_2 <= words_sum;
      mb_fixed_2 <= fixed_sum;
    end else begin
      mb_words_2 <= WORDS_SUM_W'(longest_words);
      mb_fixed_2 <= FIXED_W'(address_items) + FIXED_W'(longest_fixed);
    end
    ops_total_2 <= ops_total;
    segs_2 <= mbist_segs;
    slice_first_2 <= slice_first;
    mb_on_2 <= mb_enable != '0;
    mb_keyon_2 <= mb_keyon;
    mb_ok_2 <= mb_fields_ok && mb_read_ok;
  end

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

  // stage 3: memory bist need and the operation edges of the session, segment index
  logic [NEED_W-1:0] mb_need;
  logic [SESSION_W-1:0] mb_have;
  logic [SLICE_W-1:0] segment_3;
  logic mb_on_3;
  logic mb_ok_3;

  always_ff @(posedge clk) begin
    logic [SLICE_W:0] rest;
    mb_need <= NEED_W'(mb_words_2 * ops_total_2) + NEED_W'(mb_fixed_2);

    // n = i mod NSEG for i below 32, by subtracting 16, 8, 4, 2 and 1 times NSEG
    rest = {1'b0, slice_first_2};
    for (int k = 4; k >= 0; k--) begin
      if (11'(rest) >= (11'(segs_2) << k)) rest = rest - (SLICE_W + 1)'(11'(segs_2) << k);
    end
    segment_3 <= SLICE_W'(rest);

    mb_on_3 <= mb_on_2;
    mb_ok_3 <= mb_ok_2 && (mb_keyon_2 || (segs_2 <= 6'(MB_MAX_SEGMENTS)));
  end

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
  logic mb_ok_4;
  logic [SLICE_W-1:0] segment_4;

  // slice products
  // N x (P+1) x C for the memory bist fit is taken at stage 3 and N x the slice length at
  // stage 4, so one multiplier serves both in turn. slice_count_2 holds through both stages.
  logic [SLICE_LEN_W-1:0] slice_factor;
  logic [SESSION_W-1:0] slice_product;

  assign slice_factor = valid[1] ? shift_cycles : slice_length;
  assign slice_product = SESSION_W'(slice_count_2 * slice_factor);

  always_ff @(posedge clk) begin
    if (valid[1]) mb_have <= slice_product;
    if (valid[2]) session_length <= slice_product;
  end

  always_ff @(posedge clk) begin
    mb_ok_4 <= !mb_on_3 || (mb_ok_3 && (SESSION_W'(mb_need) <= mb_have));
    segment_4 <= segment_3;
  end

  always_ff @(posedge clk) begin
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
    segment <= segment_4;
    cfg_ok  <= fields_ok_4 && budget_ok_4 && mb_ok_4;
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
