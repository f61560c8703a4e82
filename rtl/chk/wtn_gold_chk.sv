module wtn_gold_chk
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic        otp_psel,
    input logic        otp_penable,
    input logic        otp_pwrite,
    input logic [31:0] otp_paddr,
    input logic [31:0] otp_pwdata,
    input logic [ 3:0] otp_pstrb,
    input logic [ 2:0] otp_pprot,
    input logic        otp_pready,

    input logic fetch,
    input logic consume,
    input logic cancel,
    input logic rec_ready,
    input logic rec_error,
    input logic [SLICE_W-1:0] rec_slice,
    input logic [LFSR_WIDTH-1:0] rec_seed,
    input logic [NUM_CHAINS-1:0] rec_mask,
    input logic [LFSR_WIDTH-1:0] rec_golden,
    input logic [NUM_TP-1:0] rec_tp_en,
    input logic [NUM_TP-1:0] rec_obs_mask,
    input logic int_start,
    input logic [INTERVAL_W:0] int_count,
    input logic int_consume,
    input logic int_primed,
    input logic int_ready,
    input logic int_error,
    input logic [LFSR_WIDTH-1:0] int_sig,
    input logic busy,
    input logic otp_open,
    input logic err_now,

    input logic [1:0] set_valid,
    input logic set_head,
    input logic [1:0] job_record,
    input logic [3:0] word_index,
    input logic word_valid,
    input logic record_good,
    input logic [3:0] otp_retries,
    input logic [7:0] otp_timeout,
    input logic [29:0] otp_base,
    input logic tp_enable
);

  localparam logic [1:0] JOB_SEED = 2'd0;
  localparam logic [1:0] JOB_FINAL = 2'd1;
  localparam int unsigned LATE_CONSUME_CYCLES = 2;
  localparam int unsigned LATE_W = $clog2(LATE_CONSUME_CYCLES + 1);

  logic [31:0] set_words;
  logic [31:0] seed_words;
  logic [31:0] final_word;
  logic [31:0] set_word;

  logic budget_armed;
  logic [31:0] budget_count;
  logic [31:0] budget_limit;
  logic interval_armed;
  logic [31:0] interval_count;
  logic [31:0] interval_limit;
  logic primed_armed;
  logic [31:0] primed_window;
  logic [31:0] interval_window;
  logic primed_after_set;
  logic interval_after_set;
  logic [31:0] primed_count;
  logic [LATE_W-1:0] late_consume_left;

  // apb4 master protocol
  a_penable_in_transfer :
  assert property (@(posedge clk) disable iff (rst) otp_penable |-> otp_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (rst)
      otp_psel && !otp_penable |=> otp_psel && otp_penable && $stable(
      otp_paddr
  ));

  a_wait_holds_transfer :
  assert property (@(posedge clk) disable iff (rst)
      otp_psel && otp_penable && !otp_pready |=> otp_psel && otp_penable && $stable(
      otp_paddr
  ) && $stable(
      otp_pwrite
  ) && $stable(
      otp_pstrb
  ) && $stable(
      otp_pprot
  ) && $stable(
      otp_pwdata
  ));

  a_access_ends :
  assert property (@(posedge clk) disable iff (rst)
      otp_psel && otp_penable && otp_pready |=> !otp_penable);

  a_read_only_master :
  assert property (@(posedge clk) disable iff (rst)
      !otp_pwrite && otp_pstrb == '0 && otp_pprot == '0 && otp_pwdata == '0);

  a_idle_in_reset :
  assert property (@(posedge clk) rst |=> !otp_psel && !otp_penable);

  a_word_aligned :
  assert property (@(posedge clk) disable iff (rst) otp_psel |-> otp_paddr[1:0] == 2'b00);

  a_open_is_transfer :
  assert property (@(posedge clk) disable iff (rst) otp_open |-> otp_psel && otp_penable);

  a_transfer_is_busy :
  assert property (@(posedge clk) disable iff (rst) otp_psel |-> busy);

  // record layout: with CFG_TP.TP_ENABLE the seed record has ten words and the final
  // signature record follows it
  assign seed_words = tp_enable ? OTP_SEED_WORDS_TP : OTP_SEED_WORDS;
  assign final_word = tp_enable ? OTP_FINAL_WORD_TP : OTP_FINAL_WORD;
  assign set_words = tp_enable ? OTP_PREFETCH_WORDS_TP : OTP_PREFETCH_WORDS;
  assign set_word = 32'((otp_paddr - {otp_base, 2'b00}) >> 2) % OTP_SET_WORDS;

  a_seed_record_reads :
  assert property (@(posedge clk) disable iff (rst)
      otp_psel && !otp_penable && job_record == JOB_SEED |-> set_word < seed_words);

  a_final_record_reads :
  assert property (@(posedge clk) disable iff (rst)
      otp_psel && !otp_penable && job_record == JOB_FINAL |-> set_word >= final_word
      && set_word < final_word + OTP_SIG_WORDS);

  a_seed_word_index :
  assert property (@(posedge clk) disable iff (rst)
      word_valid && job_record == JOB_SEED |-> 32'(word_index) < seed_words);

  a_seed_record_whole :
  assert property (@(posedge clk) disable iff (rst)
      record_good && job_record == JOB_SEED |-> 32'(word_index) == seed_words - 1);

  a_tp_words_clear :
  assert property (@(posedge clk) disable iff (rst)
      rec_ready && !tp_enable |-> rec_tp_en == '0 && rec_obs_mask == '1);

  // record-set queue
  a_queue_packed :
  assert property (@(posedge clk) disable iff (rst) set_valid[~set_head] |-> set_valid[set_head]);

  a_fetch_has_room :
  assert property (@(posedge clk) disable iff (rst)
      fetch && !cancel |-> !(&set_valid) || (consume && rec_ready));

  a_consume_when_ready :
  assert property (@(posedge clk) disable iff (rst) consume |-> rec_ready);

  a_head_stable :
  assert property (@(posedge clk) disable iff (rst)
      rec_ready && !consume && !cancel |=> rec_ready && $stable(
      rec_error
  ) && $stable(
      rec_slice
  ) && $stable(
      rec_seed
  ) && $stable(
      rec_mask
  ) && $stable(
      rec_golden
  ) && $stable(
      rec_tp_en
  ) && $stable(
      rec_obs_mask
  ));

  // An x0 one or two edges after the last unload of an interval cancels the records while that
  // interval's compare is still in the misr pipeline, so its consume comes with int_ready low and
  // wtn_gold ignores it. One such consume is allowed in the two cycles after a cancel that found
  // a record ready, and none once a new stream starts.
  always_ff @(posedge clk) begin
    if (rst || int_start) begin
      late_consume_left <= '0;
    end else if (cancel && int_ready && !int_consume) begin
      late_consume_left <= LATE_W'(LATE_CONSUME_CYCLES);
    end else if (int_consume) begin
      late_consume_left <= '0;
    end else if (late_consume_left != '0) begin
      late_consume_left <= late_consume_left - 1'b1;
    end
  end

  // interval buffer
  a_int_consume_when_ready :
  assert property (@(posedge clk) disable iff (rst)
      int_consume |-> int_ready || late_consume_left != '0);

  a_int_head_stable :
  assert property (@(posedge clk) disable iff (rst)
      int_ready && !int_consume && !cancel && !int_start |=> int_ready && $stable(
      int_error
  ) && $stable(
      int_sig
  ));

  a_err_single_cycle :
  assert property (@(posedge clk) disable iff (rst) err_now |=> !err_now);

  // fetch budgets, counted from a request that finds the fetch engine idle
  // a record set requested with the stream start is fetched ahead of it
  assign budget_limit = (32'(otp_retries) + 1) * set_words * (32'(otp_timeout) + 2) + 16;
  assign interval_limit = (32'(otp_retries) + 1) * OTP_SIG_WORDS * (32'(otp_timeout) + 2) + 16;
  assign interval_window = interval_limit + (interval_after_set ? budget_limit : '0);
  assign primed_window = 2 * interval_limit + (primed_after_set ? budget_limit : '0);

  always_ff @(posedge clk) begin
    if (rst || cancel) begin
      budget_armed <= 1'b0;
      budget_count <= '0;
    end else if (fetch && !busy && set_valid == '0) begin
      budget_armed <= 1'b1;
      budget_count <= 32'd1;
    end else if (budget_armed) begin
      budget_armed <= !rec_ready;
      budget_count <= budget_count + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || cancel) begin
      interval_armed <= 1'b0;
      interval_count <= '0;
      interval_after_set <= 1'b0;
    end else if (int_start && !busy) begin
      interval_armed <= int_count != '0;
      interval_count <= 32'd1;
      interval_after_set <= fetch;
    end else if (interval_armed) begin
      interval_armed <= !int_ready;
      interval_count <= interval_count + 1;
    end
  end

  // the first two interval records, from a start that finds the engine idle
  always_ff @(posedge clk) begin
    if (rst || cancel) begin
      primed_armed <= 1'b0;
      primed_count <= '0;
      primed_after_set <= 1'b0;
    end else if (int_start && !busy) begin
      primed_armed <= int_count != '0;
      primed_count <= 32'd1;
      primed_after_set <= fetch;
    end else if (primed_armed) begin
      primed_armed <= !int_primed;
      primed_count <= primed_count + 1;
    end
  end

  a_primed_budget :
  assert property (@(posedge clk) disable iff (rst || cancel || int_start)
      primed_armed |-> int_primed || primed_count < primed_window);

  a_primed_held :
  assert property (@(posedge clk) disable iff (rst)
      int_primed && !int_start && !cancel |=> int_primed);

  a_empty_stream_primed :
  assert property (@(posedge clk) disable iff (rst)
      int_start && int_count == '0 && !cancel |=> int_primed);

  a_record_set_budget :
  assert property (@(posedge clk) disable iff (rst || cancel)
      budget_armed |-> rec_ready || budget_count < budget_limit);

  a_interval_budget :
  assert property (@(posedge clk) disable iff (rst || cancel || int_start)
      interval_armed |-> int_ready || interval_count < interval_window);

  c_retry_success :
  cover property (@(posedge clk) disable iff (rst) rec_ready && !rec_error && $rose(rec_ready));
  c_final_error :
  cover property (@(posedge clk) disable iff (rst) err_now);
  c_open_transfer :
  cover property (@(posedge clk) disable iff (rst) $rose(otp_open));
  c_tp_record :
  cover property (@(posedge clk) disable iff (rst) tp_enable && $rose(rec_ready) && !rec_error);
  c_late_consume :
  cover property (@(posedge clk) disable iff (rst) int_consume && !int_ready);

endmodule

bind wtn_gold wtn_gold_chk u_gold_chk (
    .clk        (clk),
    .rst        (rst || !rst_sys_n),
    .otp_psel   (otp_psel),
    .otp_penable(otp_penable),
    .otp_pwrite (otp_pwrite),
    .otp_paddr  (otp_paddr),
    .otp_pwdata (otp_pwdata),
    .otp_pstrb  (otp_pstrb),
    .otp_pprot  (otp_pprot),
    .otp_pready (otp_pready),
    .fetch      (gold.fetch),
    .consume    (gold.consume),
    .cancel     (gold.cancel),
    .rec_ready  (gold.rec_ready),
    .rec_error  (gold.rec_error),
    .rec_slice  (gold.rec_slice),
    .rec_seed   (gold.rec_seed),
    .rec_mask   (gold.rec_mask),
    .rec_golden (gold.rec_golden),
    .rec_tp_en  (gold.rec_tp_en),
    .rec_obs_mask(gold.rec_obs_mask),
    .int_start  (gold.int_start),
    .int_count  (gold.int_count),
    .int_primed (gold.int_primed),
    .int_consume(gold.int_consume),
    .int_ready  (gold.int_ready),
    .int_error  (gold.int_error),
    .int_sig    (gold.int_sig),
    .busy       (gold.busy),
    .otp_open   (gold.otp_open),
    .err_now    (gold.err_now),
    .set_valid  (set_valid),
    .set_head   (set_head),
    .job_record (job_record),
    .word_index (word_index),
    .word_valid (word_valid),
    .record_good(record_good),
    .otp_retries(ctrl.cfg.otp.retries),
    .otp_timeout(ctrl.cfg.otp.pready_timeout),
    .otp_base   (ctrl.cfg.otp_base),
    .tp_enable  (ctrl.cfg.tp.enable)
);
