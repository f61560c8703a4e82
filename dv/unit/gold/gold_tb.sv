`timescale 1ps / 1ps

module gold_tb;
  import wtn_pkg::*;
  import gold_otp_pkg::*;

  localparam int unsigned HIGH_TIME = 7812;
  localparam int unsigned LOW_TIME = 7813;
  localparam int unsigned RECORDS_PER_SET = 2 + MAX_INTERVALS;

  logic clk;
  logic rst;

  logic otp_psel;
  logic otp_penable;
  logic otp_pwrite;
  logic [31:0] otp_paddr;
  logic [31:0] otp_pwdata;
  logic [3:0] otp_pstrb;
  logic [2:0] otp_pprot;
  logic [31:0] otp_prdata;
  logic otp_pready;
  logic otp_pslverr;

  wtn_ctrl_if ctrl_if ();
  wtn_gold_if gold_if ();

  wtn_gold dut (
      .clk(clk),
      .rst(rst),
      .rst_sys_n(!rst),
      .gold(gold_if),
      .ctrl(ctrl_if),
      .otp_psel(otp_psel),
      .otp_penable(otp_penable),
      .otp_pwrite(otp_pwrite),
      .otp_paddr(otp_paddr),
      .otp_pwdata(otp_pwdata),
      .otp_pstrb(otp_pstrb),
      .otp_pprot(otp_pprot),
      .otp_prdata(otp_prdata),
      .otp_pready(otp_pready),
      .otp_pslverr(otp_pslverr)
  );

  gold_otp otp (
      .clk(clk),
      .psel(otp_psel),
      .penable(otp_penable),
      .pwrite(otp_pwrite),
      .paddr(otp_paddr),
      .pwdata(otp_pwdata),
      .pstrb(otp_pstrb),
      .pprot(otp_pprot),
      .prdata(otp_prdata),
      .pready(otp_pready),
      .pslverr(otp_pslverr)
  );

  initial begin
    clk = 0;
    forever begin
      #LOW_TIME clk = 1;
      #HIGH_TIME clk = 0;
    end
  end

  int unsigned cycle;
  int unsigned errors;
  string test_name;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic error(input string text);
    errors++;
    if (errors < 30) $display("[%0d] error: %s", cycle, text);
  endtask

  // configuration
  int unsigned retries;
  int unsigned pready_timeout;
  // CFG_TP.TP_ENABLE, for the tests named tp_*
  bit tp_mode;
  logic [31:0] tp_image[32*OTP_SET_WORDS];

  function automatic int unsigned set_budget();
    return (retries + 1) * (tp_mode ? 13 : 11) * (pready_timeout + 2) + 16;
  endfunction

  function automatic int unsigned interval_budget();
    return (retries + 1) * 3 * (pready_timeout + 2) + 16;
  endfunction

  task automatic configure(input int unsigned new_retries, input int unsigned new_timeout,
                           input logic [31:0] base);
    retries = new_retries;
    pready_timeout = new_timeout;
    ctrl_if.cfg = '0;
    ctrl_if.cfg.session = CFG_SESSION_RESET;
    ctrl_if.cfg.capture = CFG_CAPTURE_RESET;
    ctrl_if.cfg.qch = CFG_QCH_RESET;
    ctrl_if.cfg.qtimeout = CFG_QTIMEOUT_RESET;
    ctrl_if.cfg.otp_base = base[31:2];
    ctrl_if.cfg.otp.retries = 4'(new_retries);
    ctrl_if.cfg.otp.pready_timeout = 8'(new_timeout);
    ctrl_if.cfg.tp.enable = tp_mode;
    otp.base = base;
    otp.tp = tp_mode;
  endtask

  // record-set scoreboard
  typedef struct {
    int slice;
    bit good;
    int unsigned fetch_cycle;
    int unsigned deadline;
    bit seen;
    logic [LFSR_WIDTH-1:0] seed;
    logic [NUM_CHAINS-1:0] mask;
    logic [LFSR_WIDTH-1:0] golden;
    logic [NUM_TP-1:0] tp_en;
    logic [NUM_TP-1:0] obs_mask;
    bit error_seen;
  } set_t;

  set_t pending[$];
  bit expect_good[32];
  int fetch_order[$];
  int order_position;
  int unsigned sets_delivered;
  int unsigned sets_failed;
  int unsigned err_now_count[32];
  int unsigned last_ready_cycle;
  int unsigned last_consume_cycle;
  bit check_deadlines;
  bit deadline_reported;
  bit cancelled_slice[32];

  // interval scoreboard
  bit stream_active;
  int stream_slice;
  int unsigned stream_count;
  int unsigned stream_next;
  int unsigned stream_start_cycle;
  int unsigned stream_ready_cycle[MAX_INTERVALS];
  int unsigned stream_consume_cycle[MAX_INTERVALS];
  bit stream_seen;
  bit interval_bad[MAX_INTERVALS];
  int unsigned stream_deadline;
  bit stream_deadline_reported;
  int unsigned intervals_delivered;
  int unsigned interval_errors_seen;
  int unsigned max_interval_read;
  bit any_interval_read;

  // consumer policy
  bit auto_consume;
  int unsigned consume_delay_max;
  bit auto_int_consume;
  int unsigned int_consume_delay_max;

  // timeout tracking
  int unsigned low_access_cycles;
  bit timed_out_open;
  bit cancelled_open;
  int unsigned cancel_cycle;
  int unsigned open_end_cycle;
  bit expect_open_allowed;

  function automatic int unsigned max2(input int unsigned a, input int unsigned b);
    return a > b ? a : b;
  endfunction

  function automatic int unsigned interval_deadline(input int unsigned m);
    int unsigned slot_free;
    int unsigned limit;
    if (m == 0) slot_free = stream_start_cycle;
    else if (m == 1) slot_free = max2(stream_start_cycle, stream_ready_cycle[0]);
    else slot_free = max2(stream_consume_cycle[m-2], stream_ready_cycle[m-1]);
    limit = slot_free + interval_budget();
    if (m > 0) limit = max2(limit, stream_consume_cycle[m-1] + 2);
    return limit;
  endfunction

  always @(posedge clk) begin
    int record;
    int word_index;
    int slice;
    int position;

    if (!rst) begin

      // fetch requests
      if (gold_if.fetch) begin
        set_t entry;
        entry.slice = gold_if.fetch_slice;
        entry.good = expect_good[gold_if.fetch_slice];
        entry.fetch_cycle = cycle;
        entry.seen = 0;
        entry.error_seen = 0;
        entry.deadline = pending.size() == 0 ? cycle + set_budget() : 0;
        if (pending.size() >= 2) error("fetch with a full queue");
        pending.push_back(entry);
        fetch_order.push_back(gold_if.fetch_slice);
        cancelled_slice[gold_if.fetch_slice] = 0;
        otp.clear_record(otp.seed_record(gold_if.fetch_slice));
        otp.clear_record(otp.final_record(gold_if.fetch_slice));
      end

      if (gold_if.cancel) begin
        foreach (pending[n]) cancelled_slice[pending[n].slice] = 1;
        pending.delete();
        fetch_order.delete();
        order_position = 0;
        stream_active  = 0;
      end

      // record-set head
      if (gold_if.rec_ready) begin
        if (pending.size() == 0 || gold_if.cancel) begin
          if (!gold_if.cancel) error("rec_ready with no record set fetched");
        end else if (!pending[0].seen) begin
          pending[0].seen = 1;
          pending[0].seed = gold_if.rec_seed;
          pending[0].mask = gold_if.rec_mask;
          pending[0].golden = gold_if.rec_golden;
          pending[0].tp_en = gold_if.rec_tp_en;
          pending[0].obs_mask = gold_if.rec_obs_mask;
          last_ready_cycle = cycle;
          slice = pending[0].slice;
          if (gold_if.rec_slice != 5'(slice))
            error($sformatf("rec_slice %0d, expected %0d", gold_if.rec_slice, slice));
          if (gold_if.rec_error != !pending[0].good)
            error(
                $sformatf(
                "slice %0d rec_error %0b, expected %0b", slice, gold_if.rec_error, !pending[0].good
                ));
          if (pending[0].good && !gold_if.rec_error) begin
            if (gold_if.rec_seed != otp.seed_of(slice))
              error($sformatf(
                    "slice %0d seed %h, expected %h", slice, gold_if.rec_seed, otp.seed_of(slice)));
            if (gold_if.rec_mask != otp.mask_of(slice))
              error($sformatf(
                    "slice %0d mask %h, expected %h", slice, gold_if.rec_mask, otp.mask_of(slice)));
            if (gold_if.rec_golden != otp.final_of(slice))
              error(
                  $sformatf(
                  "slice %0d golden %h, expected %h", slice, gold_if.rec_golden, otp.final_of(slice)
                  ));
            if (gold_if.rec_tp_en != otp.tp_en_of(slice) ||
                gold_if.rec_obs_mask != otp.obs_mask_of(slice))
              error($sformatf("slice %0d tp_en %h obs_mask %h, expected %h %h", slice,
                              gold_if.rec_tp_en, gold_if.rec_obs_mask, otp.tp_en_of(slice),
                              otp.obs_mask_of(slice)));
          end
          if (check_deadlines && pending[0].deadline != 0 && cycle > pending[0].deadline)
            error(
                $sformatf(
                "slice %0d ready %0d cycles after its deadline", slice, cycle - pending[0].deadline
                ));
        end else begin
          if (gold_if.rec_seed != pending[0].seed || gold_if.rec_mask != pending[0].mask ||
              gold_if.rec_golden != pending[0].golden || gold_if.rec_slice != 5'(pending[0].slice) ||
              gold_if.rec_tp_en != pending[0].tp_en || gold_if.rec_obs_mask != pending[0].obs_mask)
            error("record-set head changed while rec_ready");
        end
      end else if (pending.size() > 0 && pending[0].seen && !gold_if.cancel) begin
        error($sformatf("rec_ready fell before consume for slice %0d", pending[0].slice));
      end

      // late head
      if (check_deadlines && pending.size() > 0 && !pending[0].seen && pending[0].deadline != 0 &&
          cycle > pending[0].deadline && !deadline_reported) begin
        deadline_reported = 1;
        error($sformatf(
              "slice %0d not ready at its deadline %0d (fetch %0d, budget %0d)",
              pending[0].slice,
              pending[0].deadline,
              pending[0].fetch_cycle,
              set_budget()
              ));
      end

      if (gold_if.consume) begin
        if (!gold_if.rec_ready || pending.size() == 0) begin
          error("consume without rec_ready");
        end else begin
          if (pending[0].good) sets_delivered++;
          else sets_failed++;
          last_consume_cycle = cycle;
          pending.pop_front();
          if (pending.size() > 0)
            pending[0].deadline = max2(
              max2(pending[0].fetch_cycle, last_ready_cycle) + set_budget(), cycle + 2
            );
        end
      end

      // final error strobe
      if (gold_if.err_now) begin
        slice = gold_if.err_slice;
        err_now_count[slice]++;
        if (expect_good[slice] && !(stream_active && stream_slice == slice))
          error($sformatf("err_now for slice %0d, whose records are good", slice));
      end

      // interval stream
      if (gold_if.int_start) begin
        stream_active = 1;
        stream_slice = gold_if.int_slice;
        stream_count = gold_if.int_count;
        stream_next = 0;
        stream_start_cycle = cycle;
        stream_seen = 0;
        stream_deadline_reported = 0;
        any_interval_read = 0;
        max_interval_read = 0;
        for (int k = 0; k < MAX_INTERVALS; k++)
        otp.clear_record(otp.interval_record(gold_if.int_slice, k));
      end

      if (stream_active && !gold_if.int_start) begin
        if (gold_if.int_ready) begin
          if (stream_next >= stream_count) begin
            error("int_ready after the last interval record");
          end else if (!stream_seen) begin
            stream_seen = 1;
            stream_ready_cycle[stream_next] = cycle;
            if (gold_if.int_error != interval_bad[stream_next])
              error($sformatf(
                    "interval %0d int_error %0b, expected %0b",
                    stream_next,
                    gold_if.int_error,
                    interval_bad[stream_next]
                    ));
            if (!interval_bad[stream_next] && gold_if.int_sig != otp.interval_of(
                    stream_slice, stream_next
                ))
              error($sformatf(
                    "interval %0d sig %h, expected %h",
                    stream_next,
                    gold_if.int_sig,
                    otp.interval_of(
                        stream_slice, stream_next
                    )
                    ));
            if (gold_if.int_error) interval_errors_seen++;
            if (check_deadlines && cycle > interval_deadline(stream_next))
              error($sformatf(
                    "interval %0d ready at %0d, deadline %0d",
                    stream_next,
                    cycle,
                    interval_deadline(
                        stream_next
                    )
                    ));
          end
        end else if (check_deadlines && stream_next < stream_count && !stream_deadline_reported &&
                     cycle > interval_deadline(
                stream_next
            )) begin
          stream_deadline_reported = 1;
          error($sformatf(
                "interval %0d not ready at its deadline %0d",
                stream_next,
                interval_deadline(
                    stream_next
                )
                ));
        end
        if (gold_if.int_consume) begin
          if (!gold_if.int_ready) begin
            error("int_consume without int_ready");
          end else begin
            stream_consume_cycle[stream_next] = cycle;
            stream_next++;
            stream_seen = 0;
            intervals_delivered++;
          end
        end
      end

      // otp read order
      if (otp_psel && !otp_penable) begin
        record = otp.decode(otp_paddr, word_index);
        if (record >= 0) begin
          slice = record / RECORDS_PER_SET;
          if (record % RECORDS_PER_SET < 2) begin
            position = -1;
            for (int n = order_position; n < fetch_order.size(); n++) begin
              if (fetch_order[n] == slice) begin
                position = n;
                break;
              end
            end
            if (position < 0)
              error($sformatf("read of slice %0d records out of fetch order", slice));
            else order_position = position;
          end else begin
            int interval;
            interval = record % RECORDS_PER_SET - 2;
            if (!stream_active || slice != stream_slice || interval >= stream_count)
              error($sformatf(
                    "read of interval record %0d of slice %0d outside the stream", interval, slice
                    ));
            else if (any_interval_read && (interval < max_interval_read || interval > max_interval_read + 1))
              error($sformatf("interval record %0d read after %0d", interval, max_interval_read));
            any_interval_read = 1;
            if (interval > max_interval_read) max_interval_read = interval;
          end
        end
        if (record >= 0 && record % RECORDS_PER_SET < 2 && !gold_if.busy && !expect_open_allowed)
          error("record-set read issued while busy is low");
      end

      // open transfers: timed out, or left to complete after a cancel
      if (gold_if.cancel && otp_psel && !(otp_penable && otp_pready)) begin
        cancelled_open = 1;
        cancel_cycle   = cycle;
      end
      if (otp_psel && otp_penable && !otp_pready) begin
        low_access_cycles++;
        if (low_access_cycles == pready_timeout) timed_out_open = 1;
      end else begin
        if (otp_psel && otp_penable && otp_pready && (timed_out_open || cancelled_open))
          open_end_cycle = cycle;
        if (otp_psel && otp_penable && otp_pready) begin
          timed_out_open = 0;
          cancelled_open = 0;
        end
        low_access_cycles = 0;
      end
      if (gold_if.otp_open && !timed_out_open && !cancelled_open && cycle > open_end_cycle + 2)
        error("otp_open high without an open timed-out or cancelled transfer");
      if (!gold_if.otp_open && timed_out_open && low_access_cycles > pready_timeout + 2)
        error("otp_open low while a timed-out transfer is open");
      if (!gold_if.otp_open && cancelled_open && cycle > cancel_cycle + 2)
        error("otp_open low while a cancelled transfer completes");
    end
  end

  // consumers
  always begin
    @(posedge clk);
    if (auto_consume && gold_if.rec_ready && !gold_if.consume && !rst) begin
      repeat ($urandom_range(consume_delay_max)) @(posedge clk);
      gold_if.consume <= 1;
      @(posedge clk);
      gold_if.consume <= 0;
    end
  end

  always begin
    @(posedge clk);
    if (auto_int_consume && gold_if.int_ready && !gold_if.int_consume && !rst) begin
      repeat ($urandom_range(int_consume_delay_max)) @(posedge clk);
      gold_if.int_consume <= 1;
      @(posedge clk);
      gold_if.int_consume <= 0;
    end
  end

  // stimulus
  // test code steps just after the edge, so the monitors have already sampled it
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic fetch(input int slice);
    gold_if.fetch = 1;
    gold_if.fetch_slice = 5'(slice);
    tick();
    gold_if.fetch = 0;
  endtask

  task automatic cancel();
    gold_if.cancel = 1;
    tick();
    gold_if.cancel = 0;
  endtask

  task automatic start_stream(input int slice, input int count);
    gold_if.int_start = 1;
    gold_if.int_slice = 5'(slice);
    gold_if.int_count = 7'(count);
    tick();
    gold_if.int_start = 0;
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned start;
    start = cycle;
    while (pending.size() != 0 && cycle - start < limit) tick();
    if (pending.size() != 0)
      error($sformatf("%0d record sets still pending after %0d cycles", pending.size(), limit));
  endtask

  task automatic wait_stream(input int unsigned limit);
    int unsigned start;
    start = cycle;
    while (stream_next < stream_count && cycle - start < limit) tick();
    if (stream_next < stream_count)
      error($sformatf("interval stream stopped at %0d of %0d", stream_next, stream_count));
  endtask

  task automatic reset_dut();
    rst = 1;
    gold_if.fetch = 0;
    gold_if.fetch_slice = '0;
    gold_if.consume = 0;
    gold_if.cancel = 0;
    gold_if.int_start = 0;
    gold_if.int_slice = '0;
    gold_if.int_count = '0;
    gold_if.int_consume = 0;
    repeat (4) tick();
    rst = 0;
    tick();
  endtask

  task automatic plan_record(input int record, input int unsigned failures, input int kind);
    for (int a = 0; a < failures; a++) begin
      int fault_kind;
      fault_kind = kind;
      if (kind < 0)
        fault_kind = record % RECORDS_PER_SET == 0 ? $urandom_range(1, 3) : $urandom_range(1, 2);
      otp.plan[record][a] = fail_e'(fault_kind);
      otp.plan_word[record][a] = $urandom_range(otp.record_words(record) - 1);
    end
  endtask

  // every attempt reads every word, so the planned fault is always reached
  task automatic plan_worst(input int record, input int unsigned failures);
    for (int a = 0; a < failures; a++) begin
      otp.plan[record][a] = FAIL_SLVERR;
      otp.plan_word[record][a] = otp.record_words(record) - 1;
    end
  endtask

  task automatic check_attempts(input int record, input int unsigned expected);
    if (otp.attempt[record] != expected)
      error($sformatf(
            "record %0d read in %0d attempts, expected %0d",
            record,
            otp.attempt[record] + 1,
            expected + 1
            ));
  endtask

  function automatic logic [31:0] random_base();
    return {$urandom_range(32'h0003_FFFF), 14'h0} | ($urandom_range(255) << 2);
  endfunction

  // tests
  task automatic test_crc_vector();
    logic [31:0] words [$];
    logic [31:0] check;
    check = 32'hFFFF_FFFF;
    for (int n = 0; n < 9; n++) begin
      for (int b = 0; b < 8; b++) begin
        if (check[0] ^ (8'h31 + n) >> b & 1) check = (check >> 1) ^ 32'hEDB8_8320;
        else check = check >> 1;
      end
    end
    if (~check != 32'hCBF4_3926) error($sformatf("crc of 123456789 is %h", ~check));
    for (int s = 0; s < 32; s++) begin
      words = {};
      for (int n = 0; n < 7; n++) words.push_back(otp.image_word(s, n));
      if (otp.crc32(words) != otp.image_word(s, 7))
        error($sformatf("seed record crc of set %0d", s));
      words = {otp.image_word(s, 8), otp.image_word(s, 9)};
      if (otp.crc32(words) != otp.image_word(s, 10))
        error($sformatf("final record crc of set %0d", s));
      for (int k = 0; k < MAX_INTERVALS; k++) begin
        words = {otp.image_word(s, 16 + 3 * k), otp.image_word(s, 17 + 3 * k)};
        if (otp.crc32(words) != otp.image_word(s, 18 + 3 * k))
          error($sformatf("interval %0d crc of set %0d", k, s));
      end

      // the test-point image: nine data words in the seed record, the final record at word 10
      words = {};
      for (int n = 0; n < 9; n++) words.push_back(tp_image[s*OTP_SET_WORDS+n]);
      if (otp.crc32(words) != tp_image[s*OTP_SET_WORDS+9])
        error($sformatf("test-point seed record crc of set %0d", s));
      words = {tp_image[s*OTP_SET_WORDS+10], tp_image[s*OTP_SET_WORDS+11]};
      if (otp.crc32(words) != tp_image[s*OTP_SET_WORDS+12])
        error($sformatf("test-point final record crc of set %0d", s));
    end
  endtask

  task automatic test_fetch_basic();
    configure(2, 16, random_base());
    auto_consume = 1;
    consume_delay_max = 3;
    check_deadlines = 1;
    for (int n = 0; n < 8; n++) begin
      int slice;
      slice = $urandom_range(31);
      fetch(slice);
      wait_idle(2000);
    end
    if (sets_delivered != 8)
      error($sformatf("%0d record sets delivered, expected 8", sets_delivered));
  endtask

  task automatic test_prefetch_order();
    configure($urandom_range(3), $urandom_range(1, 20), random_base());
    otp.wait_max = pready_timeout - 1;
    auto_consume = 0;
    check_deadlines = 1;
    for (int n = 0; n < 16; n += 2) begin
      fetch(n);
      fetch(n + 1);
      repeat ($urandom_range(2 * set_budget())) tick();
      while (pending.size() > 0) begin
        while (!gold_if.rec_ready && pending.size() > 0) tick();
        repeat ($urandom_range(20)) tick();
        gold_if.consume = 1;
        tick();
        gold_if.consume = 0;
        tick();
      end
    end
    if (sets_delivered != 16)
      error($sformatf("%0d record sets delivered, expected 16", sets_delivered));
  endtask

  task automatic test_retry(input int kind);
    configure($urandom_range(1, 4), 16, random_base());
    otp.wait_max = 3;
    auto_consume = 1;
    consume_delay_max = 5;
    check_deadlines = 1;
    for (int n = 0; n < 8; n++) begin
      int unsigned seed_failures;
      int unsigned final_failures;
      int slice;
      slice = n * 4 + $urandom_range(3);
      seed_failures = $urandom_range(retries);
      final_failures = $urandom_range(retries);
      if (kind == FAIL_ZERO_SEED) final_failures = 0;
      plan_record(otp.seed_record(slice), seed_failures, kind);
      plan_record(otp.final_record(slice), final_failures, kind == FAIL_ZERO_SEED ? -1 : kind);
      fetch(slice);
      wait_idle(4000);
      check_attempts(otp.seed_record(slice), seed_failures);
      check_attempts(otp.final_record(slice), final_failures);
    end
    if (sets_delivered != 8)
      error($sformatf("%0d record sets delivered, expected 8", sets_delivered));
  endtask

  task automatic test_retry_exhausted(input int unsigned retry_setting);
    configure(retry_setting, 16, random_base());
    otp.wait_max = 2;
    auto_consume = 1;
    consume_delay_max = 5;
    check_deadlines = 1;
    for (int n = 0; n < 6; n++) begin
      int slice;
      bit seed_side;
      slice = 5 * n + $urandom_range(4);
      seed_side = (n % 2 == 0);
      expect_good[slice] = 0;
      if (seed_side) plan_record(otp.seed_record(slice), retries + 1, n == 4 ? FAIL_ZERO_SEED : -1);
      else plan_record(otp.final_record(slice), retries + 1, -1);
      fetch(slice);
      wait_idle(4000);
      repeat (20) tick();
      check_attempts(seed_side ? otp.seed_record(slice) : otp.final_record(slice), retries);
      if (err_now_count[slice] != 1)
        error($sformatf("slice %0d: %0d err_now strobes, expected 1", slice, err_now_count[slice]));
      cancel();
      repeat (4) tick();
      expect_good[slice] = 1;
    end
    if (sets_failed != 6) error($sformatf("%0d failed record sets seen, expected 6", sets_failed));
  endtask

  task automatic test_pready_boundary();
    configure($urandom_range(3), $urandom_range(1, 12), random_base());
    otp.wait_min = pready_timeout - 1;
    otp.wait_max = pready_timeout - 1;
    auto_consume = 1;
    consume_delay_max = 3;
    check_deadlines = 1;
    for (int n = 0; n < 4; n++) begin
      fetch(n * 7);
      wait_idle(4000);
    end
    foreach (err_now_count[s])
      if (err_now_count[s] != 0) error($sformatf("err_now for slice %0d", s));
    if (sets_delivered != 4)
      error($sformatf("%0d record sets delivered, expected 4", sets_delivered));
  endtask

  task automatic test_pready_timeout();
    int slice;
    int record;
    int unsigned reads_before;
    configure($urandom_range(3), $urandom_range(1, 12), random_base());
    otp.wait_max = pready_timeout - 1;
    otp.stall_cycles = pready_timeout + 40;
    auto_consume = 0;
    check_deadlines = 0;
    slice = $urandom_range(31);
    record = $urandom_range(1) ? otp.seed_record(slice) : otp.final_record(slice);
    otp.plan[record][0] = FAIL_STALL;
    otp.plan_word[record][0] = $urandom_range(otp.record_words(record) - 1);
    expect_good[slice] = 0;
    fetch(slice);
    while (!timed_out_open && cycle < 2000) tick();
    repeat (3) tick();
    if (err_now_count[slice] != 1)
      error($sformatf("%0d err_now strobes within 3 cycles of the timeout", err_now_count[slice]));
    if (!gold_if.otp_open) error("otp_open low 3 cycles after the timeout");
    if (!otp_psel || !otp_penable) error("timed-out transfer not left open");
    while (!gold_if.rec_ready && cycle < 4000) tick();
    if (!gold_if.rec_ready) error("no rec_ready for the timed-out record set");
    else if (!gold_if.rec_error) error("timed-out record set reported good");
    while (timed_out_open && cycle < 4000) tick();
    repeat (3) tick();
    if (gold_if.otp_open) error("otp_open still high 3 cycles after the transfer completed");
    reads_before = otp.completed_reads[record];
    repeat (100) tick();
    if (otp.completed_reads[record] != reads_before) error("timed-out record read again");
    if (otp.attempt[record] != 0) error("timed-out record retried");
    if (err_now_count[slice] != 1)
      error($sformatf("%0d err_now strobes for the timed-out slice", err_now_count[slice]));
    gold_if.consume = 1;
    tick();
    gold_if.consume = 0;
    tick();
    cancel();
    expect_good[slice] = 1;

    // the block fetches normally afterwards
    auto_consume = 1;
    check_deadlines = 1;
    otp.clear_plans();
    fetch((slice + 1) % 32);
    wait_idle(4000);
    if (sets_delivered != 1) error("no record set delivered after the timeout");
  endtask

  // a corrupt or refused test-point word or crc is retried from word 0, and one in every
  // attempt fails the set
  task automatic test_tp_words();
    configure($urandom_range(1, 4), $urandom_range(2, 16), random_base());
    otp.wait_max = pready_timeout - 1;
    auto_consume = 1;
    consume_delay_max = 5;
    check_deadlines = 1;
    for (int n = 0; n < 12; n++) begin
      int slice;
      int record;
      int unsigned failures;
      bit exhaust;
      slice = n * 2 + $urandom_range(1);
      record = otp.seed_record(slice);
      exhaust = n % 4 == 3;
      failures = exhaust ? retries + 1 : $urandom_range(1, retries);
      for (int a = 0; a < failures; a++) begin
        otp.plan[record][a] = (n + a) % 2 ? FAIL_SLVERR : FAIL_CORRUPT;
        otp.plan_word[record][a] = 7 + (n + a) % 3;
      end
      // a retried final record, read from word 10 on
      if (n % 3 == 1) plan_record(otp.final_record(slice), $urandom_range(1, retries), -1);
      expect_good[slice] = !exhaust;
      fetch(slice);
      wait_idle(4 * set_budget());
      repeat (20) tick();
      check_attempts(record, failures - exhaust);
      if (err_now_count[slice] != exhaust)
        error($sformatf("slice %0d: %0d err_now strobes, expected %0d", slice, err_now_count[slice],
                        exhaust));
      if (exhaust) begin
        cancel();
        repeat (4) tick();
      end
      expect_good[slice] = 1;
    end
    if (sets_delivered != 9) error($sformatf("%0d record sets delivered, expected 9", sets_delivered));
    if (sets_failed != 3) error($sformatf("%0d failed record sets seen, expected 3", sets_failed));
  endtask

  task automatic test_budget_worst();
    configure($urandom_range(4), $urandom_range(1, 24), random_base());
    otp.wait_min = pready_timeout - 1;
    otp.wait_max = pready_timeout - 1;
    auto_consume = 0;
    check_deadlines = 1;
    for (int n = 0; n < 6; n++) begin
      plan_worst(otp.seed_record(n), retries);
      plan_worst(otp.final_record(n), retries);
    end
    $display("retries %0d pready_timeout %0d budget %0d", retries, pready_timeout, set_budget());
    fetch(0);
    fetch(1);
    for (int n = 2; n < 6; n++) begin
      while (!gold_if.rec_ready) tick();
      $display("[%0d] slice %0d ready", cycle, pending[0].slice);
      repeat ($urandom_range(10)) tick();
      gold_if.consume = 1;
      tick();
      gold_if.consume = 0;
      fetch(n);
    end
    auto_consume = 1;
    consume_delay_max = 0;
    wait_idle(10 * set_budget());
    for (int n = 0; n < 6; n++) begin
      check_attempts(otp.seed_record(n), retries);
      check_attempts(otp.final_record(n), retries);
    end
    if (sets_delivered != 6)
      error($sformatf("%0d record sets delivered, expected 6", sets_delivered));
  endtask

  task automatic test_cancel();
    configure(2, 30, random_base());
    otp.wait_min = 10;
    otp.wait_max = 20;
    auto_consume = 0;
    check_deadlines = 0;
    fetch(3);
    fetch(4);
    repeat ($urandom_range(5, 150)) tick();
    expect_open_allowed = 1;
    cancel();
    while (otp_psel) tick();
    repeat (100) tick();
    if (otp_psel) error("read issued after cancel");
    if (gold_if.rec_ready) error("rec_ready after cancel");
    if (gold_if.busy) error("busy after cancel and the open transfer");
    expect_open_allowed = 0;
    auto_consume = 1;
    check_deadlines = 1;
    otp.wait_min = 0;
    otp.wait_max = 5;
    fetch(4);
    fetch(9);
    wait_idle(4000);
    if (sets_delivered != 2)
      error($sformatf("%0d record sets delivered after cancel, expected 2", sets_delivered));
  endtask

  task automatic test_cancel_open();
    int record;
    configure(1, 8, random_base());
    otp.stall_cycles = 60;
    record = otp.seed_record(6);
    otp.plan[record][0] = FAIL_STALL;
    otp.plan_word[record][0] = 3;
    expect_good[6] = 0;
    auto_consume = 0;
    check_deadlines = 0;
    fetch(6);
    while (!timed_out_open) tick();
    repeat (5) tick();
    cancel();
    if (!otp_psel) error("timed-out transfer dropped at cancel");
    while (timed_out_open) tick();
    repeat (4) tick();
    if (gold_if.otp_open) error("otp_open high after the transfer completed");
    repeat (50) tick();
    if (gold_if.rec_ready) error("rec_ready after cancel");
    expect_good[6] = 1;
    otp.clear_plans();
    auto_consume = 1;
    check_deadlines = 1;
    fetch(6);
    wait_idle(4000);
    if (sets_delivered != 1) error("no record set delivered after cancel of an open transfer");
  endtask

  task automatic test_reset_mid_fetch();
    int unsigned delivered;
    configure(2, 16, random_base());
    otp.wait_max = 6;
    auto_consume = 1;
    consume_delay_max = 2;
    check_deadlines = 1;
    for (int n = 0; n < 6; n++) begin
      fetch(n);
      fetch(n + 10);
      repeat ($urandom_range(1, 60)) tick();
      otp.reset_active = 1;
      rst = 1;
      gold_if.fetch = 0;
      gold_if.consume = 0;
      tick();
      pending.delete();
      fetch_order.delete();
      order_position = 0;
      repeat ($urandom_range(
          1, 4
      )) begin
        tick();
        if (otp_psel) error("otp_psel high during reset");
        if (gold_if.rec_ready) error("rec_ready high during reset");
      end
      otp.clear_tracking();

      // fetch in the first cycle after reset
      rst = 0;
      delivered = sets_delivered;
      fetch(n + 20);
      otp.reset_active = 0;
      wait_idle(2000);
      if (sets_delivered != delivered + 1)
        error($sformatf("%0d record sets delivered after reset, expected 1", sets_delivered - delivered));
    end
  endtask

  task automatic test_interval_stream(input bit with_faults);
    configure($urandom_range(1, 3), $urandom_range(2, 16), random_base());
    otp.wait_max = pready_timeout - 1;
    auto_int_consume = 1;
    int_consume_delay_max = 30;
    check_deadlines = 1;
    for (int run = 0; run < 3; run++) begin
      int slice;
      int count;
      slice = $urandom_range(31);
      count = run == 0 ? MAX_INTERVALS : $urandom_range(1, MAX_INTERVALS);
      for (int k = 0; k < MAX_INTERVALS; k++) interval_bad[k] = 0;
      if (with_faults) begin
        for (int k = 0; k < count; k++) begin
          if ($urandom_range(3) == 0)
            plan_record(otp.interval_record(slice, k), $urandom_range(retries), -1);
        end
      end
      start_stream(slice, count);
      wait_stream(count * 4 * interval_budget());
      repeat (50) tick();
      if (gold_if.int_ready) error("int_ready after the stream ended");
      for (int k = 0; k < count; k++) begin
        if (otp.attempt[otp.interval_record(slice, k)] > retries)
          error($sformatf("interval %0d read in more than RETRIES+1 attempts", k));
      end
      otp.clear_plans();
    end
  endtask

  task automatic test_interval_error();
    int slice;
    int bad;
    configure($urandom_range(0, 2), 10, random_base());
    otp.wait_max = 4;
    auto_int_consume = 1;
    int_consume_delay_max = 10;
    check_deadlines = 1;
    slice = $urandom_range(31);
    bad = $urandom_range(1, 10);
    for (int k = 0; k < MAX_INTERVALS; k++) interval_bad[k] = 0;
    interval_bad[bad] = 1;
    plan_record(otp.interval_record(slice, bad), retries + 1, -1);
    start_stream(slice, 16);
    while (stream_next <= bad && cycle < 20000) tick();
    if (interval_errors_seen != 1)
      error($sformatf("%0d interval errors seen, expected 1", interval_errors_seen));
    check_attempts(otp.interval_record(slice, bad), retries);
  endtask

  task automatic int_consume_once();
    gold_if.int_consume = 1;
    tick();
    gold_if.int_consume = 0;
  endtask

  task automatic test_interval_primed();
    configure($urandom_range(0, 3), $urandom_range(2, 16), random_base());
    otp.wait_max = pready_timeout - 1;
    auto_int_consume = 0;
    check_deadlines = 1;
    for (int run = 0; run < 6; run++) begin
      int slice;
      int count;
      int last;
      int unsigned finished;
      int unsigned start;
      slice = $urandom_range(31);
      count = run < 2 ? run + 1 : $urandom_range(3, MAX_INTERVALS);
      last = (count < 2 ? count : 2) - 1;
      for (int k = 0; k < MAX_INTERVALS; k++) interval_bad[k] = 0;
      // retried faults delay the priming records but do not fail them
      for (int k = 0; k <= last; k++)
      plan_record(otp.interval_record(slice, k), $urandom_range(retries), -1);
      start_stream(slice, count);
      if (gold_if.int_primed) error("int_primed right after int_start");
      finished = 0;
      start = cycle;
      while (cycle - start < 4 * interval_budget()) begin
        if (finished == 0 && otp.record_good[otp.interval_record(slice, last)]) finished = cycle;
        if (gold_if.int_primed && finished == 0)
          error($sformatf("int_primed before interval record %0d finished", last));
        if (finished != 0 && cycle > finished + 3) break;
        tick();
      end
      if (finished == 0) error($sformatf("interval record %0d never finished", last));
      else if (!gold_if.int_primed) error("int_primed low 3 cycles after the priming records");
      repeat ($urandom_range(2 * interval_budget())) begin
        tick();
        if (!gold_if.int_primed) error("int_primed fell before the next int_start");
      end
      if (count > 2 && otp.completed_reads[otp.interval_record(slice, 2)] != 0)
        error("third interval record read while the two-entry buffer was full");
      auto_int_consume = 1;
      int_consume_delay_max = 20;
      wait_stream(count * 4 * interval_budget());
      if (!gold_if.int_primed) error("int_primed fell during the stream");
      auto_int_consume = 0;
      repeat (20) tick();
      otp.clear_plans();
    end

    // an empty stream is primed at once and reads nothing
    start_stream($urandom_range(31), 0);
    if (!gold_if.int_primed) error("empty stream not primed after int_start");
    repeat (50) tick();
    if (gold_if.busy || gold_if.int_ready) error("empty stream fetched a record");
  endtask

  // the consumer compares faster than the otp delivers; a late record still comes, in order
  task automatic test_interval_late();
    int slice;
    int count;
    int unsigned period;
    int unsigned late;
    int unsigned reads_after;
    configure($urandom_range(0, 2), $urandom_range(4, 12), random_base());
    otp.wait_min = pready_timeout - 1;
    otp.wait_max = pready_timeout - 1;
    auto_int_consume = 0;
    check_deadlines = 1;
    slice = $urandom_range(31);
    count = 16;
    for (int k = 0; k < MAX_INTERVALS; k++) interval_bad[k] = 0;
    period = $urandom_range(2, 2 * pready_timeout);
    start_stream(slice, count);
    while (!gold_if.int_primed && cycle < 20000) tick();
    late = 0;
    for (int k = 0; k < count; k++) begin
      repeat (period) tick();
      if (!gold_if.int_ready) begin
        late++;
        while (!gold_if.int_ready && cycle < 40000) tick();
      end
      int_consume_once();
    end
    $display("period %0d, %0d of %0d records late", period, late, count);
    if (late == 0) error("no interval record was late");
    if (intervals_delivered != count)
      error($sformatf("%0d interval records delivered, expected %0d", intervals_delivered, count));
    if (err_now_count[slice] != 0) error("err_now for a late but good record");

    // the session ends at a late record: the stream stops and the block stays usable
    start_stream(slice, count);
    while (!gold_if.int_primed && cycle < 60000) tick();
    for (int k = 0; k < count; k++) begin
      repeat (period) tick();
      if (!gold_if.int_ready) break;
      int_consume_once();
    end
    cancel();
    while (otp_psel) tick();
    reads_after = otp.reads;
    repeat (100) tick();
    if (otp.reads != reads_after) error("interval record read after cancel");
    if (gold_if.busy || gold_if.int_ready || gold_if.otp_open)
      error("block not idle after cancel of a late stream");
    otp.wait_min = 0;
    otp.wait_max = 3;
    auto_int_consume = 1;
    int_consume_delay_max = 10;
    start_stream(slice, count);
    wait_stream(count * 4 * interval_budget());
  endtask

  task automatic test_interval_bad_crc();
    configure($urandom_range(0, 3), $urandom_range(2, 12), random_base());
    otp.wait_max = pready_timeout - 1;
    auto_int_consume = 1;
    int_consume_delay_max = 20;
    for (int run = 0; run < 3; run++) begin
      int slice;
      int count;
      int bad;
      int record;
      int unsigned errors_before;
      int unsigned err_before;
      slice = $urandom_range(31);
      count = $urandom_range(4, 40);
      bad = run < 2 ? run : $urandom_range(2, count - 1);
      record = otp.interval_record(slice, bad);
      for (int k = 0; k < MAX_INTERVALS; k++) interval_bad[k] = k == bad;
      for (int a = 0; a <= retries; a++) begin
        otp.plan[record][a] = FAIL_CORRUPT;
        otp.plan_word[record][a] = $urandom_range(OTP_SIG_WORDS - 1);
      end
      errors_before = interval_errors_seen;
      err_before = err_now_count[slice];
      check_deadlines = 1;
      start_stream(slice, count);
      while (stream_next <= bad && cycle < 100000) tick();
      // the stream ends at the bad record, so later records have no deadline
      check_deadlines = 0;
      repeat (50) tick();
      if (interval_errors_seen != errors_before + 1)
        error($sformatf("%0d interval errors seen, expected 1", interval_errors_seen - errors_before));
      if (err_now_count[slice] != err_before + 1)
        error($sformatf("%0d err_now strobes for the bad record", err_now_count[slice] - err_before));
      check_attempts(record, retries);
      for (int k = bad + 1; k < count; k++)
      if (otp.completed_reads[otp.interval_record(slice, k)] != 0)
        error($sformatf("interval record %0d read after the bad record %0d", k, bad));
      if (!gold_if.int_primed) error("stream with a bad record not primed");
      if (gold_if.int_ready || gold_if.busy) error("stream went on after the bad record");
      cancel();
      otp.clear_plans();
    end
  endtask

  task automatic test_interval_timeout();
    int slice;
    int count;
    int bad;
    int record;
    int unsigned reads_before;
    configure($urandom_range(0, 3), $urandom_range(2, 12), random_base());
    otp.wait_max = pready_timeout - 1;
    otp.stall_cycles = pready_timeout + 40;
    auto_int_consume = 1;
    int_consume_delay_max = 5;
    check_deadlines = 0;
    slice = $urandom_range(31);
    count = $urandom_range(3, 20);
    bad = $urandom_range(0, 2);
    record = otp.interval_record(slice, bad);
    for (int k = 0; k < MAX_INTERVALS; k++) interval_bad[k] = k == bad;
    otp.plan[record][0] = FAIL_STALL;
    otp.plan_word[record][0] = $urandom_range(OTP_SIG_WORDS - 1);
    start_stream(slice, count);
    while (!timed_out_open && cycle < 20000) tick();
    repeat (3) tick();
    if (err_now_count[slice] != 1)
      error($sformatf("%0d err_now strobes within 3 cycles of the timeout", err_now_count[slice]));
    if (!gold_if.otp_open) error("otp_open low 3 cycles after the timeout");
    if (!otp_psel || !otp_penable) error("timed-out transfer not left open");
    if (!gold_if.int_primed) error("int_primed low after the timeout");
    while (stream_next <= bad && cycle < 20000) tick();
    if (stream_next <= bad) error("timed-out record never reached the head");
    while (timed_out_open && cycle < 20000) tick();
    repeat (3) tick();
    if (gold_if.otp_open) error("otp_open high after the transfer completed");
    reads_before = otp.completed_reads[record];
    repeat (100) tick();
    if (otp.completed_reads[record] != reads_before || otp.attempt[record] != 0)
      error("timed-out interval record retried");
    for (int k = bad + 1; k < count; k++)
    if (otp.completed_reads[otp.interval_record(slice, k)] != 0)
      error($sformatf("interval record %0d read after the timeout", k));
    if (gold_if.busy || gold_if.int_ready) error("stream went on after the timeout");
    if (err_now_count[slice] != 1) error("more than one err_now for the timed-out record");
    cancel();

    // the block streams normally afterwards
    otp.clear_plans();
    for (int k = 0; k < MAX_INTERVALS; k++) interval_bad[k] = 0;
    check_deadlines = 1;
    start_stream(slice, count);
    wait_stream(count * 4 * interval_budget());
  endtask

  task automatic test_diag_mix();
    int slice;
    configure(2, 12, random_base());
    otp.wait_max = 6;
    auto_consume = 1;
    consume_delay_max = 40;
    auto_int_consume = 1;
    int_consume_delay_max = 40;
    check_deadlines = 0;
    slice = $urandom_range(31);
    for (int k = 0; k < MAX_INTERVALS; k++) interval_bad[k] = 0;
    plan_record(otp.seed_record(slice), 1, -1);
    fetch(slice);
    start_stream(slice, 24);
    wait_idle(20000);
    wait_stream(40000);
  endtask

  task automatic test_base_high();
    configure(1, 8, 32'hFFFF_8000);
    auto_consume = 1;
    consume_delay_max = 4;
    check_deadlines = 1;
    fetch(31);
    fetch(0);
    wait_idle(4000);
    fetch(17);
    wait_idle(4000);
    if (sets_delivered != 3)
      error($sformatf("%0d record sets delivered, expected 3", sets_delivered));
  endtask

  task automatic test_random();
    configure($urandom_range(4), $urandom_range(1, 30), random_base());
    otp.wait_max = $urandom_range(pready_timeout - 1);
    auto_consume = 1;
    consume_delay_max = 200;
    check_deadlines = 1;
    for (int n = 0; n < 24; n++) begin
      int slice;
      slice = $urandom_range(31);
      while (pending.size() >= 2 || (pending.size() == 1 && pending[0].slice == slice)) tick();
      otp.clear_record(otp.seed_record(slice));
      for (int a = 0; a < 17; a++) begin
        otp.plan[otp.seed_record(slice)][a]  = FAIL_NONE;
        otp.plan[otp.final_record(slice)][a] = FAIL_NONE;
      end
      plan_record(otp.seed_record(slice), $urandom_range(retries), -1);
      plan_record(otp.final_record(slice), $urandom_range(retries), -1);
      fetch(slice);
      repeat ($urandom_range(100)) tick();
    end
    wait_idle(100000);
    if (sets_delivered != 24)
      error($sformatf("%0d record sets delivered, expected 24", sets_delivered));
  endtask

  initial begin
    string image_file;
    int unsigned seed;
    int unsigned limit;

    rst = 1;
    cycle = 0;
    errors = 0;
    auto_consume = 0;
    auto_int_consume = 0;
    check_deadlines = 0;
    expect_open_allowed = 0;
    open_end_cycle = 0;
    for (int s = 0; s < 32; s++) expect_good[s] = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fetch_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("image=%s", image_file)) $fatal(1, "no +image");
    if ($test$plusargs("verbose")) otp.verbose = 1;
    void'($urandom(seed));
    // tests named tp_<test> run <test> with CFG_TP.TP_ENABLE set on the test-point image
    tp_mode = test_name.len() > 3 && test_name.substr(0, 2) == "tp_";
    $readmemh({image_file.substr(0, image_file.len() - 5), "_tp.hex"}, tp_image);
    $readmemh(image_file, otp.image);
    if (tp_mode) otp.image = tp_image;
    configure(2, 16, '0);
    reset_dut();

    case (tp_mode ? test_name.substr(3, test_name.len() - 1) : test_name)
      "crc_vector": test_crc_vector();
      "words": if (tp_mode) test_tp_words(); else error("words runs as tp_words");
      "fetch_basic": test_fetch_basic();
      "prefetch_order": test_prefetch_order();
      "retry_slverr": test_retry(FAIL_SLVERR);
      "retry_crc": test_retry(FAIL_CORRUPT);
      "retry_zero_seed": test_retry(FAIL_ZERO_SEED);
      "retry_exhausted": test_retry_exhausted($urandom_range(1, 3));
      "retry_none": test_retry_exhausted(0);
      "pready_boundary": test_pready_boundary();
      "pready_timeout": test_pready_timeout();
      "budget_worst": test_budget_worst();
      "cancel": test_cancel();
      "cancel_open": test_cancel_open();
      "reset_mid_fetch": test_reset_mid_fetch();
      "interval_stream": test_interval_stream(0);
      "interval_retry": test_interval_stream(1);
      "interval_error": test_interval_error();
      "interval_primed": test_interval_primed();
      "interval_late": test_interval_late();
      "interval_bad_crc": test_interval_bad_crc();
      "interval_timeout": test_interval_timeout();
      "diag_mix": test_diag_mix();
      "base_high": test_base_high();
      "random": test_random();
      default: error($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) tick();
    errors += otp.errors;
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 400000;
    wait (cycle >= limit);
    $display("[%0d] error: cycle watchdog", cycle);
    $display("FAIL %s (cycle watchdog)", test_name);
    $finish;
  end

endmodule
