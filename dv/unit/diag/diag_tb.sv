// The capture buffer is built on its IHP macro branch here, on the macro model at the end of
// this file, so that the RAM structure synthesis takes is simulated as well.
`define WTN_IHP_MACROS

`timescale 1ps / 1ps

module diag_tb;
  import wtn_pkg::*;

  localparam int unsigned HIGH_TIME = 7812;
  localparam int unsigned LOW_TIME = 7813;
  localparam int unsigned BUFFER_ROWS = 256;
  localparam int unsigned MIN_WINDOW = 5;
  localparam int unsigned MAX_WINDOW = 20;

  logic clk;
  logic rst;

  wtn_diag_if diag_if ();
  wtn_misr_if misr_if ();

  wtn_diag dut (
      .clk(clk),
      .rst(rst),
      .diag_if(diag_if),
      .misr_if(misr_if)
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

  function automatic logic [NUM_CHAINS-1:0] random_chains();
    logic [NUM_CHAINS-1:0] bits;
    for (int n = 0; n < NUM_CHAINS; n += 32) bits[n+:32] = $urandom();
    return bits;
  endfunction

  // misr side: the registered, masked scan-out word one cycle after each unload strobe,
  // and the interval compare three edges after the interval's last unload
  logic [NUM_CHAINS-1:0] so_word;
  logic [NUM_CHAINS-1:0] chain_mask;
  // observation register of the window, taken by the misr with the window's first unload
  logic [NUM_TP-1:0] obs_word;
  bit obs_first;
  bit fail_plan[MAX_INTERVALS];
  int unsigned compare_index;
  bit compare_stage[2];
  bit fail_stage[2];

  always @(posedge clk) begin
    if (rst) begin
      misr_if.capture_valid <= 1'b0;
      misr_if.capture_data <= '0;
      misr_if.obs_data <= '0;
      misr_if.interval_done <= 1'b0;
      misr_if.interval_fail <= 1'b0;
      compare_stage <= '{0, 0};
      fail_stage <= '{0, 0};
      compare_index <= 0;
    end else if (diag_if.session_start) begin
      compare_index <= 0;
    end else begin
      misr_if.capture_valid <= misr_if.unload;
      if (misr_if.unload) misr_if.capture_data <= so_word & ~chain_mask;
      if (misr_if.unload && obs_first) misr_if.obs_data <= obs_word;
      compare_stage[0] <= misr_if.unload && misr_if.interval_last && misr_if.interval_compare;
      fail_stage[0] <= fail_plan[compare_index];
      if (misr_if.unload && misr_if.interval_last && misr_if.interval_compare)
        compare_index <= compare_index + 1;
      compare_stage[1] <= compare_stage[0];
      fail_stage[1] <= fail_stage[0];
      misr_if.interval_done <= compare_stage[1];
      misr_if.interval_fail <= compare_stage[1] && fail_stage[1];
    end
  end

  // reference of the capture buffer and result, from the interface rules
  logic [NUM_CHAINS-1:0] expected_row[BUFFER_ROWS];
  int unsigned expected_rows;
  logic [NUM_TP-1:0] expected_obs;
  int unsigned obs_reads;
  int unsigned obs_reads_nonzero;
  bit located;
  int unsigned located_interval;
  int unsigned intervals_compared;
  int scheduled_slice;
  int unsigned rows_written;

  always @(posedge clk) begin
    if (!rst && misr_if.interval_done) begin
      if (misr_if.interval_fail && !located) begin
        located = 1;
        located_interval = intervals_compared;
      end
      intervals_compared++;
    end
  end

  // ev_diag is sampled at the edge that samples session_end, and at no other edge
  int unsigned ev_diag_count;

  always @(posedge clk) begin
    if (!rst && diag_if.ev_diag) begin
      ev_diag_count++;
      if (!diag_if.session_end) error("ev_diag without session_end");
    end
  end

  // sequencer side, changed just after each rising edge
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic pulse_fail(input int slice);
    diag_if.slice_fail = 1;
    diag_if.fail_slice = 5'(slice);
    tick();
    diag_if.slice_fail = 0;
  endtask

  task automatic pulse_release();
    diag_if.released = 1;
    tick();
    diag_if.released = 0;
  endtask

  task automatic pulse_clear();
    diag_if.clear = 1;
    tick();
    diag_if.clear = 0;
  endtask

  task automatic idle_inputs();
    diag_if.slice_fail = 0;
    diag_if.fail_slice = '0;
    diag_if.released = 0;
    diag_if.clear = 0;
    diag_if.session_start = 0;
    diag_if.session_end = 0;
    diag_if.session_complete = 0;
    diag_if.session_invalid = 0;
    diag_if.read = 0;
    diag_if.read_row = '0;
    diag_if.read_word = '0;
    misr_if.load = 0;
    misr_if.golden = '0;
    misr_if.unload = 0;
    misr_if.pattern_last = 0;
    misr_if.interval_last = 0;
    misr_if.slice_last = 0;
    misr_if.interval_compare = 0;
    misr_if.interval_sig = '0;
    misr_if.interval_unload = 0;
    so_word = '0;
    obs_word = '0;
    obs_first = 0;
    ram_en = 0;
    ram_we = 0;
    ram_addr = '0;
    ram_wdata = '0;
  endtask

  task automatic reset_dut();
    rst = 1;
    idle_inputs();
    repeat (4) tick();
    rst = 0;
    located = 0;
    intervals_compared = 0;
    expected_rows = 0;
    tick();
  endtask

  // schedule checks
  task automatic expect_schedule(input bit pending, input bit request, input string where);
    if (diag_if.pending !== pending)
      error($sformatf("%s: pending %b, expected %b", where, diag_if.pending, pending));
    if (diag_if.request !== request)
      error($sformatf("%s: request %b, expected %b", where, diag_if.request, request));
    if (request && diag_if.slice !== 5'(scheduled_slice))
      error($sformatf("%s: slice %0d, expected %0d", where, diag_if.slice, scheduled_slice));
  endtask

  // failing session: slice_fail, more failures, then its release
  task automatic failing_session(input int slice);
    scheduled_slice = slice;
    repeat ($urandom_range(1, 20)) tick();
    pulse_fail(slice);
    expect_schedule(1, 0, "after slice_fail");
    repeat ($urandom_range(
        3
    )) begin
      repeat ($urandom_range(1, 30)) tick();
      pulse_fail((slice + $urandom_range(1, 31)) % 32);
      expect_schedule(1, 0, "after a later slice_fail");
    end
    repeat ($urandom_range(
        1, 40
    )) begin
      tick();
      expect_schedule(1, 0, "before the release");
    end
    pulse_release();
    expect_schedule(1, 1, "after the release");
    repeat ($urandom_range(
        0, 40
    )) begin
      tick();
      expect_schedule(1, 1, "waiting for session_start");
    end
  endtask

  // one diagnostic session: P patterns of C shifts with a W-cycle gap between windows,
  // ended early after stop_shift shifts when stop_shift is not negative
  task automatic diag_session(input int unsigned pats, input int unsigned length,
                              input int stop_shift);
    int unsigned shift;
    bit stopped;
    diag_t expected;
    located = 0;
    intervals_compared = 0;
    chain_mask = $urandom_range(3) == 0 ? '0 : random_chains() & random_chains();
    diag_if.session_start = 1;
    tick();
    diag_if.session_start = 0;
    ev_diag_count = 0;
    expect_schedule(1, 0, "after session_start");
    expected_rows = 0;
    rows_written  = 0;
    repeat ($urandom_range(2, 30)) tick();

    shift   = 0;
    stopped = 0;
    for (int w = 0; w <= pats && !stopped; w++) begin
      int pattern;
      pattern = w - 1;
      for (int j = 0; j < length; j++) begin
        if (stop_shift >= 0 && shift == stop_shift) begin
          stopped = 1;
          break;
        end
        so_word = random_chains();
        // the register changes only at a window's first unload, and is often 0
        obs_first = j == 0;
        if (j == 0) obs_word = $urandom_range(3) == 0 ? '0 : $urandom();
        misr_if.unload = w > 0;
        misr_if.interval_unload = w > 0 && pattern % INTERVAL_PATS == INTERVAL_PATS - 1;
        misr_if.pattern_last = w > 0 && j == length - 1;
        misr_if.interval_last = misr_if.pattern_last && misr_if.interval_unload;
        misr_if.slice_last = misr_if.pattern_last && pattern == pats - 1;
        misr_if.interval_compare = 1;
        if (misr_if.interval_unload && !located) begin
          expected_row[j] = so_word & ~chain_mask;
          expected_rows   = j + 1;
          expected_obs    = obs_word;
          rows_written++;
        end
        shift++;
        tick();
      end
      misr_if.unload = 0;
      misr_if.interval_unload = 0;
      misr_if.pattern_last = 0;
      misr_if.interval_last = 0;
      misr_if.slice_last = 0;
      obs_first = 0;
      obs_word = $urandom();
      if (!stopped) repeat ($urandom_range(MIN_WINDOW, MAX_WINDOW)) tick();
    end

    // exit: the compare in flight completes before the end strobe
    repeat ($urandom_range(12, 40)) tick();
    misr_if.interval_compare = 0;
    if (ev_diag_count != 0) error("ev_diag before session_end");
    diag_if.session_end = 1;
    diag_if.session_complete = !stopped;
    diag_if.session_invalid = stopped;
    tick();
    if (ev_diag_count != 1) error($sformatf("%0d ev_diag strobes at session_end", ev_diag_count));
    diag_if.session_end = 0;
    diag_if.session_complete = 0;
    diag_if.session_invalid = 0;
    expect_schedule(0, 0, "after session_end");

    expected = '0;
    expected.slice = 5'(scheduled_slice);
    expected.valid = located;
    expected.invalid = stopped;
    expected.no_fail = !located && !stopped;
    if (located) begin
      expected.interval = 6'(located_interval);
      expected.pattern  = 10'(located_interval * INTERVAL_PATS + INTERVAL_PATS - 1);
    end
    tick();
    if (ev_diag_count != 1) error("ev_diag longer than one cycle");
    if (diag_if.result !== expected)
      error($sformatf("DIAG %h, expected %h", diag_if.result, expected));
    $display("P %0d C %0d stop %0d: %0d intervals compared, located %0b at %0d, rows %0d, DIAG %h",
             pats, length, stop_shift, intervals_compared, located, located_interval,
             expected_rows, diag_if.result);
  endtask

  // acc side: read strobe for one cycle, data in the next
  task automatic read_buffer(input int row, input int word, output logic [31:0] data);
    diag_if.read = 1;
    diag_if.read_row = 8'(row);
    diag_if.read_word = 3'(word);
    tick();
    diag_if.read = 0;
    diag_if.read_row = 8'($urandom);
    diag_if.read_word = 3'($urandom);
    data = diag_if.read_data;
  endtask

  // rows of the located pattern, 0 everywhere else; DIAG_OBS at any row
  function automatic logic [31:0] expected_word(input int row, input int word);
    if (!diag_if.result.valid) return '0;
    if (word == int'(DIAG_OBS_WORD)) return expected_obs;
    if (row >= expected_rows || word >= DIAG_DATA_WORDS) return '0;
    return expected_row[row][32*word+:32];
  endfunction

  task automatic check_obs(input string where);
    logic [31:0] data;
    for (int n = 0; n < 3; n++) begin
      int row;
      row = n == 0 ? 0 : $urandom_range(BUFFER_ROWS - 1);
      read_buffer(row, DIAG_OBS_WORD, data);
      obs_reads++;
      if (data != '0) obs_reads_nonzero++;
      if (data !== expected_word(row, DIAG_OBS_WORD))
        error($sformatf("%s: DIAG_OBS at row %0d reads %h, expected %h", where, row, data,
                        expected_word(row, DIAG_OBS_WORD)));
    end
  endtask

  task automatic check_buffer(input bit every_row);
    logic [31:0] data;
    logic [31:0] expected;
    int unsigned reads;
    reads = 0;
    for (int row = 0; row < BUFFER_ROWS; row++) begin
      if (!every_row && row >= DIAG_ROWS && row != 255 && $urandom_range(7) != 0) continue;
      for (int word = 0; word < DIAG_DATA_WORDS; word++) begin
        read_buffer(row, word, data);
        expected = expected_word(row, word);
        reads++;
        if (data !== expected)
          error($sformatf("row %0d word %0d reads %h, expected %h", row, word, data, expected));
        repeat ($urandom_range(1)) tick();
      end
    end
    if (reads < DIAG_ROWS * DIAG_DATA_WORDS) error("buffer not read at every row");
    check_obs("buffer check");
  endtask

  function automatic void plan_fails(input int unsigned intervals, input int first);
    for (int k = 0; k < MAX_INTERVALS; k++) fail_plan[k] = 0;
    if (first < 0) return;
    fail_plan[first] = 1;
    for (int k = first + 1; k < intervals; k++) fail_plan[k] = $urandom_range(1);
  endfunction

  function automatic int unsigned random_pats(input int unsigned most);
    return INTERVAL_PATS * $urandom_range(1, most / INTERVAL_PATS);
  endfunction

  // tests
  task automatic test_schedule();
    // a release without a failure schedules nothing
    pulse_release();
    repeat (5) tick();
    expect_schedule(0, 0, "release without a failure");
    if (diag_if.result !== '0) error("DIAG changed without a session");

    for (int n = 0; n < 4; n++) begin
      plan_fails(1, n % 2 ? 0 : -1);
      failing_session($urandom_range(31));
      // clear is refused while pending, but the unit must not drop the schedule on it
      if (n == 1) begin
        pulse_clear();
        expect_schedule(1, 1, "after a clear");
      end
      diag_session(16, $urandom_range(1, 20), -1);
    end

    // failure and release in one cycle: the release belongs to the failing session
    scheduled_slice = 17;
    diag_if.slice_fail = 1;
    diag_if.fail_slice = 5'd17;
    diag_if.released = 1;
    tick();
    diag_if.slice_fail = 0;
    diag_if.released   = 0;
    expect_schedule(1, 1, "failure and release together");
    plan_fails(1, -1);
    diag_session(16, 3, -1);
  endtask

  task automatic test_first_fail();
    for (int n = 0; n < 4; n++) begin
      int unsigned pats;
      int first;
      pats  = random_pats(n == 0 ? MAX_PATS : 256);
      first = $urandom_range(pats / INTERVAL_PATS - 1);
      plan_fails(pats / INTERVAL_PATS, first);
      failing_session($urandom_range(31));
      diag_session(pats, $urandom_range(1, MAX_CHAIN_LEN), -1);
      if (!located || located_interval != first) error("bench did not locate its planned interval");
      check_buffer(0);
    end
  endtask

  // every interval after the first failure fails too and writes new data, none of which is kept
  task automatic test_rows_frozen();
    for (int n = 0; n < 3; n++) begin
      int unsigned pats;
      int first;
      pats = random_pats(256);
      if (pats < 3 * INTERVAL_PATS) pats = 3 * INTERVAL_PATS;
      first = n == 0 ? 0 : $urandom_range(pats / INTERVAL_PATS - 2);
      plan_fails(pats / INTERVAL_PATS, first);
      for (int k = first; k < MAX_INTERVALS; k++) fail_plan[k] = 1;
      failing_session($urandom_range(31));
      diag_session(pats, n == 0 ? MAX_CHAIN_LEN : $urandom_range(1, MAX_CHAIN_LEN), -1);
      if (rows_written == 0) error("no rows written");
      check_buffer(1);
    end
  endtask

  task automatic test_no_fail();
    for (int n = 0; n < 3; n++) begin
      int unsigned pats;
      pats = random_pats(n == 0 ? MAX_PATS : 128);
      plan_fails(pats / INTERVAL_PATS, -1);
      failing_session($urandom_range(31));
      diag_session(pats, n == 0 ? MAX_CHAIN_LEN : $urandom_range(1, MAX_CHAIN_LEN), -1);
      if (diag_if.result.no_fail !== 1'b1) error("NO_FAIL not set");
      check_buffer(n == 0);
    end
  endtask

  // ended early, also within an interval unload and after a located failure
  task automatic test_invalid(input bit after_fail);
    for (int n = 0; n < 4; n++) begin
      int unsigned pats;
      int unsigned length;
      int unsigned window_shifts;
      int stop;
      pats = random_pats(128);
      if (pats < 2 * INTERVAL_PATS) pats = 2 * INTERVAL_PATS;
      length = $urandom_range(2, 60);
      window_shifts = length;
      if (after_fail) begin
        plan_fails(pats / INTERVAL_PATS, 0);
        // stop after the first compare, in the middle of the second interval's last unload
        stop = (2 * INTERVAL_PATS) * window_shifts + $urandom_range(1, length - 1);
      end else begin
        plan_fails(pats / INTERVAL_PATS, -1);
        case (n)
          0: stop = 0;
          1: stop = INTERVAL_PATS * window_shifts + $urandom_range(1, length - 1);
          default: stop = $urandom_range((pats + 1) * length - 1);
        endcase
      end
      failing_session($urandom_range(31));
      diag_session(pats, length, stop);
      if (diag_if.result.invalid !== 1'b1) error("INVALID not set");
      if (diag_if.result.valid !== after_fail) error("VALID does not follow the located failure");
      check_buffer(0);
    end
  endtask

  task automatic test_clear();
    plan_fails(4, 2);
    failing_session(9);
    diag_session(64, $urandom_range(1, MAX_CHAIN_LEN), -1);
    check_buffer(0);
    repeat ($urandom_range(1, 20)) tick();
    pulse_clear();
    if (diag_if.result !== '0) error($sformatf("DIAG %h after clear", diag_if.result));
    expected_rows = 0;
    check_buffer(1);
    repeat (20) tick();
    if (diag_if.result !== '0 || diag_if.ev_diag) error("DIAG or ev_diag changed after clear");
  endtask

  task automatic test_reads();
    plan_fails(1, 0);
    failing_session(3);
    diag_session(16, MAX_CHAIN_LEN, -1);
    check_buffer(1);
    // back-to-back reads with no idle cycle
    for (int n = 0; n < 200; n++) begin
      logic [31:0] data;
      int row;
      int word;
      row  = $urandom_range(BUFFER_ROWS - 1);
      word = $urandom_range(DIAG_DATA_WORDS - 1);
      read_buffer(row, word, data);
      if (data !== expected_word(row, word))
        error($sformatf("back-to-back read of row %0d word %0d: %h", row, word, data));
    end
  endtask

  // system reset with the schedule in every state, then a clean schedule
  task automatic test_reset_pending();
    for (int n = 0; n < 4; n++) begin
      plan_fails(4, 1);
      // a buffer written before the reset
      if (n == 3) begin
        failing_session($urandom_range(31));
        diag_session(64, 20, -1);
      end
      scheduled_slice = $urandom_range(31);
      pulse_fail(scheduled_slice);
      if (n >= 1) pulse_release();
      if (n >= 2) begin
        diag_if.session_start = 1;
        tick();
        diag_if.session_start = 0;
      end
      repeat ($urandom_range(1, 10)) tick();
      rst = 1;
      tick();
      expect_schedule(0, 0, "in reset");
      repeat ($urandom_range(1, 4)) tick();
      rst = 0;
      tick();
      expect_schedule(0, 0, "after reset");
      if (diag_if.result !== '0) error("DIAG not 0 after reset");
      expected_rows = 0;
      check_buffer(0);
      plan_fails(4, -1);
      failing_session($urandom_range(31));
      diag_session(64, $urandom_range(1, 30), -1);
      check_buffer(0);
    end
  endtask

  task automatic test_random();
    for (int n = 0; n < 8; n++) begin
      int unsigned pats;
      int unsigned length;
      int first;
      pats   = random_pats(256);
      length = $urandom_range(1, MAX_CHAIN_LEN);
      first  = $urandom_range(1) ? -1 : $urandom_range(pats / INTERVAL_PATS - 1);
      plan_fails(pats / INTERVAL_PATS, first);
      failing_session($urandom_range(31));
      diag_session(pats, length, $urandom_range(3) == 0 ? $urandom_range(pats * length) : -1);
      check_buffer(0);
      if ($urandom_range(1)) begin
        pulse_clear();
        expected_rows = 0;
        check_buffer(0);
      end
    end
  endtask

  // DIAG_OBS: the register of the captured interval, frozen with the buffer while later
  // intervals fail with other registers, 0 without VALID, and read among DIAG_DATA reads
  task automatic test_obs();
    for (int n = 0; n < 8; n++) begin
      int unsigned pats;
      int first;
      pats = random_pats(192);
      if (pats < 3 * INTERVAL_PATS) pats = 3 * INTERVAL_PATS;
      first = n % 4 == 3 ? -1 : $urandom_range(pats / INTERVAL_PATS - 2);
      plan_fails(pats / INTERVAL_PATS, first);
      if (first >= 0) for (int k = first; k < MAX_INTERVALS; k++) fail_plan[k] = 1;
      failing_session($urandom_range(31));
      diag_session(pats, $urandom_range(1, 40), n % 4 == 2 ? $urandom_range(pats * 10) : -1);
      check_obs("after the session");
      for (int m = 0; m < 40; m++) begin
        logic [31:0] data;
        int row;
        int word;
        row  = $urandom_range(BUFFER_ROWS - 1);
        word = $urandom_range(3) == 0 ? DIAG_OBS_WORD : $urandom_range(DIAG_DATA_WORDS - 1);
        read_buffer(row, word, data);
        if (data !== expected_word(row, word))
          error($sformatf("mixed read of row %0d word %0d: %h, expected %h", row, word, data,
                          expected_word(row, word)));
      end
      if (n % 2) begin
        pulse_clear();
        check_obs("after a clear");
      end
    end
    rst = 1;
    tick();
    rst = 0;
    tick();
    if (diag_if.result !== '0) error("DIAG not 0 after reset");
    check_obs("after a reset");
    $display("DIAG_OBS reads %0d, %0d of them nonzero", obs_reads, obs_reads_nonzero);
    if (obs_reads_nonzero == 0) error("DIAG_OBS never read other than 0");
  endtask

  // two macro rows of two padded columns each, for the row select of wtn_ram_1p
  localparam int unsigned RAM_WIDTH = 100;
  localparam int unsigned RAM_DEPTH = 512;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_STEPS = 4000;

  logic ram_en;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [RAM_WIDTH-1:0] ram_wdata;
  logic [RAM_WIDTH-1:0] ram_rdata;

  wtn_ram_1p #(
      .WIDTH(RAM_WIDTH),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  function automatic logic [RAM_WIDTH-1:0] random_ram_word();
    return RAM_WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // A read returns the last word written to its address in the next cycle, and rdata holds it
  // through writes and idle cycles at any address until the next read.
  task automatic test_ram_rows();
    logic [RAM_WIDTH-1:0] expected[RAM_DEPTH];
    logic [RAM_WIDTH-1:0] held;
    int unsigned held_address;
    bit held_valid;

    // fill both rows
    for (int address = 0; address < RAM_DEPTH; address++) begin
      expected[address] = random_ram_word();
      ram_en = 1;
      ram_we = 1;
      ram_addr = RAM_ADDR_W'(address);
      ram_wdata = expected[address];
      tick();
    end

    // reads, writes and idle cycles at random addresses
    held = '0;
    held_address = 0;
    held_valid = 0;
    for (int step = 0; step < RAM_STEPS; step++) begin
      int unsigned kind;
      kind = $urandom_range(2);
      ram_en = kind != 2;
      ram_we = kind == 1 || (kind == 2 && $urandom_range(1) == 1);
      ram_addr = RAM_ADDR_W'($urandom_range(RAM_DEPTH - 1));
      ram_wdata = random_ram_word();
      tick();
      if (kind == 0) begin
        held = expected[ram_addr];
        held_address = ram_addr;
        held_valid = 1;
      end else if (kind == 1) begin
        expected[ram_addr] = ram_wdata;
      end
      if (held_valid && ram_rdata !== held)
        error($sformatf(
              "ram step %0d: rdata %h after a read of address %0d, expected %h",
              step,
              ram_rdata,
              held_address,
              held
              ));
    end
    idle_inputs();
    tick();
    if (!held_valid) error("ram: no read");
  endtask

  initial begin
    int unsigned seed;
    cycle  = 0;
    errors = 0;
    obs_reads = 0;
    obs_reads_nonzero = 0;
    expected_obs = '0;
    for (int k = 0; k < MAX_INTERVALS; k++) fail_plan[k] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "schedule";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_dut();
    expect_schedule(0, 0, "after the first reset");
    if (diag_if.result !== '0) error("DIAG not 0 after reset");

    case (test_name)
      "schedule": test_schedule();
      "first_fail": test_first_fail();
      "rows_frozen": test_rows_frozen();
      "no_fail": test_no_fail();
      "invalid": test_invalid(0);
      "invalid_located": test_invalid(1);
      "clear": test_clear();
      "reads": test_reads();
      "reset_pending": test_reset_pending();
      "random": test_random();
      "ram_rows": test_ram_rows();
      "obs": test_obs();
      default: error($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) tick();
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 2000000;
    wait (cycle >= limit);
    $display("[%0d] error: cycle watchdog", cycle);
    $display("FAIL %s (cycle watchdog)", test_name);
    $finish;
  end

endmodule

// IHP RM_IHPSG13_1P_256x64 as wtn_ram_1p uses it: a read loads A_DOUT, which holds otherwise,
// a write with A_REN high passes the written word to A_DOUT, and A_BM masks the written bits.
// The bist port is tied off by wtn_ram_1p and ignored here.
module RM_IHPSG13_1P_256x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  logic [63:0] cells  [256];
  logic [63:0] merged;

  assign merged = (A_DIN & A_BM) | (cells[A_ADDR] & ~A_BM);

  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      cells[A_ADDR] <= merged;
    end
    if (A_MEN && A_REN) begin
      A_DOUT <= A_WEN ? merged : cells[A_ADDR];
    end
  end

endmodule
