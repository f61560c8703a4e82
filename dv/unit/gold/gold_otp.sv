`timescale 1ps / 1ps

module gold_otp
  import wtn_pkg::*;
  import gold_otp_pkg::*;
(
    input logic clk,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr
);

  localparam int unsigned SETS = 32;
  localparam int unsigned IMAGE_WORDS = SETS * OTP_SET_WORDS;
  localparam int unsigned RECORDS_PER_SET = 2 + MAX_INTERVALS;
  localparam int unsigned RECORDS = SETS * RECORDS_PER_SET;
  localparam int unsigned MAX_ATTEMPTS = 17;

  logic [31:0] image[IMAGE_WORDS];
  logic [31:0] base;
  int unsigned wait_min;
  int unsigned wait_max;
  int unsigned stall_cycles;
  int unsigned cycle;
  int unsigned errors;
  bit verbose;
  bit reset_active;
  // the image and the block use the CFG_TP.TP_ENABLE record layout
  bit tp;

  // per-record fault plan, indexed by attempt
  fail_e plan[RECORDS][MAX_ATTEMPTS];
  int unsigned plan_word[RECORDS][MAX_ATTEMPTS];

  // per-record attempt tracking
  int unsigned attempt[RECORDS];
  logic [15:0] words_read[RECORDS];
  bit attempt_failed[RECORDS];
  bit record_good[RECORDS];

  // transfer log
  int unsigned reads;
  int unsigned last_setup_cycle;
  int unsigned stall_start_cycle;
  int unsigned completed_reads[RECORDS];

  // current access
  logic in_access;
  logic [31:0] access_addr;
  int unsigned wait_left;
  int access_record;
  int unsigned access_attempt;
  bit access_fault;
  logic previous_psel;
  logic previous_penable;
  logic previous_pready;
  logic [31:0] previous_paddr;

  function automatic logic [31:0] crc32(input logic [31:0] words[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (words[n]) begin
      for (int b = 0; b < 32; b++) begin
        if (crc[0] ^ words[n][b]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic int record_words(input int record);
    if (record % RECORDS_PER_SET != 0) return OTP_SIG_WORDS;
    return tp ? OTP_SEED_WORDS + 2 : OTP_SEED_WORDS;
  endfunction

  function automatic int final_start();
    return tp ? OTP_FINAL_WORD + 2 : OTP_FINAL_WORD;
  endfunction

  function automatic int first_word(input int record);
    int kind;
    kind = record % RECORDS_PER_SET;
    if (kind == 0) return OTP_SEED_WORD;
    if (kind == 1) return final_start();
    return OTP_INTERVAL_WORD + 3 * (kind - 2);
  endfunction

  function automatic int seed_record(input int slice);
    return slice * RECORDS_PER_SET;
  endfunction

  function automatic int final_record(input int slice);
    return slice * RECORDS_PER_SET + 1;
  endfunction

  function automatic int interval_record(input int slice, input int interval);
    return slice * RECORDS_PER_SET + 2 + interval;
  endfunction

  // record index of a byte address, -1 outside every record
  function automatic int decode(input logic [31:0] addr, output int word_index);
    logic [31:0] offset;
    int unsigned set;
    int unsigned word;
    offset = addr - base;
    word_index = 0;
    if (offset[1:0] != 2'b00 || offset >= SETS * 1024) return -1;
    set  = offset / 1024;
    word = (offset % 1024) / 4;
    if (word < final_start()) begin
      word_index = word;
      return set * RECORDS_PER_SET;
    end
    if (word < final_start() + OTP_SIG_WORDS) begin
      word_index = word - final_start();
      return set * RECORDS_PER_SET + 1;
    end
    if (word >= OTP_INTERVAL_WORD && word < OTP_INTERVAL_WORD + 3 * MAX_INTERVALS) begin
      word_index = (word - OTP_INTERVAL_WORD) % 3;
      return set * RECORDS_PER_SET + 2 + (word - OTP_INTERVAL_WORD) / 3;
    end
    return -1;
  endfunction

  function automatic logic [31:0] image_word(input int slice, input int word);
    return image[slice*OTP_SET_WORDS+word];
  endfunction

  function automatic logic [63:0] seed_of(input int slice);
    return {image_word(slice, 1), image_word(slice, 0)};
  endfunction

  function automatic logic [159:0] mask_of(input int slice);
    return {
      image_word(slice, 6),
      image_word(slice, 5),
      image_word(slice, 4),
      image_word(slice, 3),
      image_word(slice, 2)
    };
  endfunction

  function automatic logic [63:0] final_of(input int slice);
    return {image_word(slice, final_start() + 1), image_word(slice, final_start())};
  endfunction

  // test-point words of the seed record, 0 and all ones where the layout has none
  function automatic logic [31:0] tp_en_of(input int slice);
    return tp ? image_word(slice, 7) : '0;
  endfunction

  function automatic logic [31:0] obs_mask_of(input int slice);
    return tp ? image_word(slice, 8) : '1;
  endfunction

  function automatic logic [63:0] interval_of(input int slice, input int interval);
    return {image_word(slice, 17 + 3 * interval), image_word(slice, 16 + 3 * interval)};
  endfunction

  // zero-seed record with a valid crc over the same mask
  function automatic logic [31:0] zero_seed_word(input int slice, input int word);
    logic [31:0] words[$];
    int unsigned crc_word;
    crc_word = record_words(seed_record(slice)) - 1;
    if (word < 2) return 32'h0;
    if (word < crc_word) return image_word(slice, word);
    words = {32'h0, 32'h0};
    for (int n = 2; n < crc_word; n++) words.push_back(image_word(slice, n));
    return crc32(words);
  endfunction

  task automatic error(input string text);
    errors++;
    $display("[%0d] otp error: %s", cycle, text);
  endtask

  task automatic clear_plans();
    for (int r = 0; r < RECORDS; r++) begin
      for (int a = 0; a < MAX_ATTEMPTS; a++) begin
        plan[r][a] = FAIL_NONE;
        plan_word[r][a] = 0;
      end
    end
  endtask

  task automatic clear_record(input int record);
    attempt[record] = 0;
    words_read[record] = '0;
    attempt_failed[record] = 0;
    record_good[record] = 0;
  endtask

  task automatic clear_tracking();
    for (int r = 0; r < RECORDS; r++) begin
      clear_record(r);
      completed_reads[r] = 0;
    end
  endtask

  // attempt that a read of this word belongs to
  function automatic int unsigned attempt_of(input int record, input int word_index);
    return attempt[record] + (words_read[record][word_index] ? 1 : 0);
  endfunction

  initial begin
    base = '0;
    wait_min = 0;
    wait_max = 0;
    stall_cycles = 0;
    cycle = 0;
    errors = 0;
    reads = 0;
    verbose = 0;
    reset_active = 0;
    tp = 0;
    in_access = 0;
    pready = 0;
    pslverr = 0;
    prdata = '0;
    previous_psel = 0;
    previous_penable = 0;
    previous_pready = 0;
    previous_paddr = '0;
    clear_plans();
    clear_tracking();
  end

  always @(posedge clk) begin
    int record;
    int word_index;
    int unsigned waits;
    fail_e fault;
    logic [31:0] data;

    cycle <= cycle + 1;

    // protocol
    if (pwrite || pwdata != 0 || pstrb != 0 || pprot != 0)
      error($sformatf(
            "write controls not zero: pwrite %0b pwdata %h pstrb %h pprot %h",
            pwrite,
            pwdata,
            pstrb,
            pprot
            ));
    if (penable && !psel) error("penable without psel");
    if (psel && penable && !(previous_psel && (!previous_penable || !previous_pready)))
      error("access phase without a setup phase");
    if (previous_psel && !previous_penable && !(psel && penable) && !reset_active)
      error("setup phase not followed by an access phase");
    if (previous_psel && previous_penable && !previous_pready && !(psel && penable) && !reset_active)
      error("transfer abandoned while pready low");
    if (previous_psel && !(previous_penable && previous_pready) && psel && paddr != previous_paddr)
      error("paddr changed within a transfer");
    previous_psel <= psel;
    previous_penable <= penable;
    previous_pready <= pready;
    previous_paddr <= paddr;

    if (!psel) begin
      pready <= 0;
      in_access <= 0;
    end else if (!penable) begin

      // setup: decide the response
      record = decode(paddr, word_index);
      last_setup_cycle <= cycle;
      access_addr <= paddr;
      access_record <= record;
      waits = (wait_max > wait_min) ? wait_min + $urandom_range(wait_max - wait_min) : wait_min;
      fault = FAIL_NONE;
      data  = $urandom;
      if (record < 0) begin
        error($sformatf("read outside every record: %h", paddr));
      end else begin
        access_attempt <= attempt_of(record, word_index);
        if (attempt_of(record, word_index) < MAX_ATTEMPTS) begin
          fault = plan[record][attempt_of(record, word_index)];
          if (fault != FAIL_ZERO_SEED && plan_word[record][attempt_of(
                  record, word_index
              )] != word_index)
            fault = FAIL_NONE;
        end
        data = image[(paddr-base)/4];
        case (fault)
          FAIL_CORRUPT: data = data ^ (32'h1 << $urandom_range(31));
          FAIL_ZERO_SEED: data = zero_seed_word(record / RECORDS_PER_SET, word_index);
          FAIL_STALL: waits = stall_cycles;
          default: ;
        endcase
      end
      if (verbose)
        $display(
            "[%0d] otp read %h record %0d word %0d fault %s",
            cycle,
            paddr,
            record,
            word_index,
            fault.name()
        );
      access_fault <= (fault == FAIL_SLVERR || fault == FAIL_CORRUPT || fault == FAIL_ZERO_SEED);
      prdata <= data;
      pslverr <= (fault == FAIL_SLVERR);
      wait_left <= waits;
      pready <= (waits == 0);
      in_access <= 1;
      if (fault == FAIL_STALL) stall_start_cycle <= cycle + 1;
    end else if (!pready) begin
      wait_left <= wait_left - 1;
      if (wait_left == 1) pready <= 1;
    end else begin

      // completion: attempt bookkeeping
      reads <= reads + 1;
      pready <= 0;
      in_access <= 0;
      record = decode(paddr, word_index);
      if (record >= 0) begin
        completed_reads[record]++;
        if (words_read[record][word_index]) begin
          if (!attempt_failed[record] && !record_good[record])
            error($sformatf(
                  "record %0d re-read without a fault in its attempt %0d", record, attempt[record]
                  ));
          else if (record_good[record])
            error($sformatf("record %0d read again after it completed", record));
          attempt[record]++;
          words_read[record] = '0;
          attempt_failed[record] = 0;
        end
        words_read[record][word_index] = 1'b1;
        if (access_fault) attempt_failed[record] = 1;
        if (words_read[record] == (16'hFFFF >> (16 - record_words(record))) && !attempt_failed[record])
          record_good[record] = 1;
      end
    end
  end

endmodule
