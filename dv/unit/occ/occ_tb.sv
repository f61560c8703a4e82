module occ_tb;
  // own unit, so that the delays stay in ps when the rtl is built with another
  timeunit 1ps;
  timeprecision 1ps;
  import wtn_pkg::*;
  import wtn_unit_pkg::train_pulse;

  // clk_sys runs at the top-level bench's 15,624 ps with two equal levels. A test named
  // <test>_64mhz runs <test> at the specified 15,625 ps, high for 7,813 ps and low for 7,812 ps.
  localparam int unsigned SYS_HALF = 7812;
  localparam string CLOCK_SUFFIX = "_64mhz";
  localparam int unsigned TST_HALF = 15625;
  localparam int unsigned SLOW_TST_HALF = 20833;
  localparam int unsigned STOP_CYCLES = 4;
  localparam int unsigned MAX_EDGES = 1 << 20;

  function automatic string test_of(input string name);
    int unsigned base;
    if (name.len() <= CLOCK_SUFFIX.len()) return name;
    base = name.len() - CLOCK_SUFFIX.len();
    if (name.substr(base, name.len() - 1) != CLOCK_SUFFIX) return name;
    return name.substr(0, base - 1);
  endfunction

  function automatic bit specified_clock();
    string name;
    if (!$value$plusargs("test=%s", name)) return 0;
    return test_of(name) != name;
  endfunction

  // set before any process starts, because the clocks and the tester offset read them at time 0
  int unsigned sys_high = specified_clock() ? SYS_HALF + 1 : SYS_HALF;
  int unsigned sys_low = SYS_HALF;
  int unsigned sys_period = specified_clock() ? 2 * SYS_HALF + 1 : 2 * SYS_HALF;

  logic clk_sys;
  logic clk_sys_n;
  logic clk_tst;
  logic rst;
  logic rst_tst_n;
  logic [NUM_GROUPS-1:0] dom_clk;
  logic mux_clk;

  wtn_occ_if occ_if ();
  wtn_ctrl_if ctrl_if ();

  wtn_occ #(
      .STOP_CYCLES(STOP_CYCLES)
  ) dut (
      .clk_sys(clk_sys),
      .clk_sys_n(clk_sys_n),
      .rst(rst),
      .clk_tst(clk_tst),
      .rst_tst_n(rst_tst_n),
      .occ_if(occ_if),
      .ctrl_if(ctrl_if),
      .dom_clk(dom_clk),
      .mux_clk(mux_clk)
  );

  // clocks
  bit tester_running;
  int unsigned tester_offset;
  int unsigned tester_half;
  int unsigned tester_rises;
  realtime last_tester_rise;
  realtime last_tester_fall;

  initial begin
    clk_sys = 0;
    forever begin
      #(sys_low) clk_sys = 1;
      #(sys_high) clk_sys = 0;
    end
  end

  assign clk_sys_n = ~clk_sys;

  // tester edges are kept 150 ps away from clk_sys edges, so that no sample is a tie
  function automatic bit near_sys_edge(input realtime t);
    longint phase;
    phase = (longint'(t) - sys_low) % sys_period;
    if (phase < 0) phase += sys_period;
    return phase < 150 || phase > sys_period - 150 || (phase > sys_high - 150 && phase < sys_high + 150);
  endfunction

  // the tester clock is parked low when stopped and restarts with a high phase
  initial begin
    clk_tst = 0;
    wait (tester_offset != 0);
    #tester_offset;
    forever begin
      if (!tester_running) begin
        wait (tester_running);
        #(1000 + $urandom_range(sys_period));
      end
      while (near_sys_edge($realtime) || near_sys_edge($realtime + tester_half)) #200;
      clk_tst = 1;
      last_tester_rise = $realtime;
      tester_rises++;
      #tester_half clk_tst = 0;
      last_tester_fall = $realtime;
      #tester_half;
    end
  end

  function automatic int edge_of(input realtime t);
    longint offset;
    offset = longint'(t) - sys_low;
    if (offset < 0 || offset % sys_period != 0) return -1;
    return int'(offset / sys_period);
  endfunction

  // a pulse that rises at a falling clk_sys edge belongs to the rising edge that ends it
  function automatic int fall_edge_of(input realtime t);
    longint offset;
    offset = longint'(t) - sys_period;
    if (offset < 0 || offset % sys_period != 0) return -1;
    return int'(offset / sys_period) + 1;
  endfunction

  int unsigned errors;
  string test_name;
  int unsigned edge_count;

  task automatic error(input string text);
    errors++;
    if (errors < 40) $display("[%0d] error: %s", edge_count, text);
  endtask

  // reference schedule: expected[g][n] = group g pulses at edge n, expected_fall[g][n] = group g
  // pulses at the falling edge half a period before edge n
  localparam int unsigned RING = 64;
  bit expected[NUM_GROUPS][RING];
  bit observed[NUM_GROUPS][RING];
  bit expected_fall[NUM_GROUPS][RING];
  bit observed_fall[NUM_GROUPS][RING];
  int unsigned compared_fall_pulses[NUM_GROUPS];
  int unsigned falling_pulses[NUM_GROUPS];
  int unsigned dropped_fall;
  int unsigned dropped_rise;
  int unsigned blocked_fall;
  int train_busy_until;
  bit compare_enable;
  bit verbose;
  bit running_only;
  int unsigned compared_pulses[NUM_GROUPS];
  int unsigned tester_pulses[NUM_GROUPS];
  int unsigned system_pulses[NUM_GROUPS];
  int unsigned last_train_edge;
  bit train_busy_seen;
  int unsigned trains;
  int unsigned trains_busy_seen;

  // capture-train pulses: expected from the train schedule, seen on capture_pulse in the cycle
  // that ends at the edge
  bit expected_capture[NUM_GROUPS][RING];
  bit seen_capture[NUM_GROUPS][RING];
  int unsigned capture_marks;

  // clk_sys pulses per edge, kept for the launch-on-shift tests
  bit log_pulses;
  bit [NUM_GROUPS-1:0] pulse_log[int];
  bit [NUM_GROUPS-1:0] fall_log[int];

  always @(posedge clk_sys) begin
    int n;
    cfg_capture_t capture;
    bit [NUM_GROUPS-1:0] phase;
    n = edge_of($realtime);
    edge_count = n;
    capture = ctrl_if.cfg.capture;
    phase = ctrl_if.cfg.shift.phase;
    if (rst) begin
      train_busy_until = n;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int e = n + 1; e < n + RING / 2; e++) begin
          expected[g][e%RING] = 0;
          expected_fall[g][e%RING] = 0;
        end
        expected[g][(n+1)%RING] = 1;
        for (int e = n + 1; e < n + RING / 2; e++) expected_capture[g][e%RING] = 0;
      end
    end else begin
      if (occ_if.stop) train_busy_until = n;
      if (occ_if.stop) begin
        for (int g = 0; g < NUM_GROUPS; g++)
        for (int e = n + 1; e < n + RING / 2; e++) begin
          expected[g][e%RING] = 0;
          expected_fall[g][e%RING] = 0;
          expected_capture[g][e%RING] = 0;
        end
      end
      if (!occ_if.stop)
        for (int g = 0; g < NUM_GROUPS; g++)
        if (occ_if.func || (occ_if.shift && !phase[g])) expected[g][(n+1)%RING] = 1;
      if (occ_if.capture && !occ_if.stop) begin
        trains++;
        train_busy_seen = 0;
        if (capture.launch) begin
          // launch-on-shift: one pulse on every unmasked group at the next edge
          for (int g = 0; g < NUM_GROUPS; g++)
          if (!capture.group_mask[g]) begin
            expected[g][(n+1)%RING] = 1;
            expected_capture[g][(n+1)%RING] = 1;
          end
          last_train_edge = n + 1;
        end else begin
          for (int t = 0; t < train_length(capture); t++) begin
            for (int g = 0; g < NUM_GROUPS; g++)
            if (train_pulse(capture, g, t)) begin
              expected[g][(n+1+t)%RING] = 1;
              expected_capture[g][(n+1+t)%RING] = 1;
            end
          end
          last_train_edge = n + train_length(capture);
        end
        train_busy_until = last_train_edge;
      end
      if (occ_if.train_busy && !train_busy_seen) begin
        train_busy_seen = 1;
        trains_busy_seen++;
      end

      // A falling-phase shift ends at edge n+1, and none is taken while a capture train runs. Of
      // two pulses of a group that would merge, the later one is dropped: a falling pulse after a
      // rising pulse at edge n, or a rising pulse at n+1 after this falling one.
      if (occ_if.shift && !occ_if.stop && !occ_if.func && n <= train_busy_until && phase != '0)
        blocked_fall++;
      if (occ_if.shift && !occ_if.stop && !occ_if.func && n > train_busy_until) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (!phase[g]) continue;
          if (expected[g][n%RING]) begin
            dropped_fall++;
          end else begin
            expected_fall[g][(n+1)%RING] = 1;
            if (expected[g][(n+1)%RING]) dropped_rise++;
            expected[g][(n+1)%RING] = 0;
            expected_capture[g][(n+1)%RING] = 0;
          end
        end
      end
    end
  end

  // compare once every pulse of edge n has arrived
  always @(negedge clk_sys) begin
    int n;
    n = edge_count;
    if (verbose)
      $display(
          "edge %0d rst %0b func %0b shift %0b capture %0b stop %0b sel %0b on %0b busy %0b exp %0b%0b%0b%0b obs %0b%0b%0b%0b",
          n,
          rst,
          occ_if.func,
          occ_if.shift,
          occ_if.capture,
          occ_if.stop,
          occ_if.ate_sel_tst,
          occ_if.ate_on_tst,
          occ_if.train_busy,
          expected[3][n%RING],
          expected[2][n%RING],
          expected[1][n%RING],
          expected[0][n%RING],
          observed[3][n%RING],
          observed[2][n%RING],
          observed[1][n%RING],
          observed[0][n%RING]
      );
    if (log_pulses) begin
      bit [NUM_GROUPS-1:0] groups;
      bit [NUM_GROUPS-1:0] fall_groups;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        groups[g] = observed[g][n%RING];
        fall_groups[g] = observed_fall[g][n%RING];
      end
      pulse_log[n] = groups;
      fall_log[n]  = fall_groups;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      bit want;
      bit seen;
      want = expected_capture[g][n%RING];
      seen = seen_capture[g][n%RING];
      if (compare_enable && want != seen)
        error($sformatf("group %0d edge %0d: capture_pulse %0b, expected %0b", g, n, seen, want));
      if (compare_enable && seen && !observed[g][n%RING])
        error($sformatf("group %0d edge %0d: capture_pulse without a dom_clk pulse", g, n));
      if (compare_enable && seen) capture_marks++;
      expected_capture[g][n%RING] = 0;
      seen_capture[g][(n+1)%RING] = occ_if.capture_pulse[g];
      want = expected[g][n%RING];
      seen = observed[g][n%RING];
      if (compare_enable && want != seen)
        error($sformatf("group %0d edge %0d: pulse %0b, expected %0b", g, n, seen, want));
      if (compare_enable && seen) compared_pulses[g]++;
      expected[g][n%RING] = 0;
      observed[g][n%RING] = 0;
      want = expected_fall[g][n%RING];
      seen = observed_fall[g][n%RING];
      if (compare_enable && want != seen)
        error($sformatf(
              "group %0d falling edge before edge %0d: pulse %0b, expected %0b", g, n, seen, want));
      if (compare_enable && seen) compared_fall_pulses[g]++;
      expected_fall[g][n%RING] = 0;
      observed_fall[g][n%RING] = 0;
    end
  end

  // pulse source and phase widths
  // The low phase before a pulse is at least the clk_sys low phase between two pulses of the
  // rising edge or the tester, the clk_sys high phase between two falling-edge pulses, and a
  // whole period between pulses of the two kinds.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_monitor
    realtime rise;
    realtime fall;
    bit source_tester;
    bit source_falling;
    bit last_falling;

    initial begin
      rise = -1;
      fall = -1;
      last_falling = 0;
    end

    always @(posedge dom_clk[g]) begin
      int n;
      int n_fall;
      realtime low_min;
      n = edge_of($realtime);
      n_fall = fall_edge_of($realtime);
      rise = $realtime;
      source_tester = 0;
      source_falling = 0;
      if (n >= 0 && clk_sys) begin
        observed[g][n%RING] = 1;
        system_pulses[g]++;
      end else if (n_fall >= 0 && !clk_sys) begin
        observed_fall[g][n_fall%RING] = 1;
        falling_pulses[g]++;
        source_falling = 1;
      end else if (clk_tst && last_tester_rise == $realtime) begin
        tester_pulses[g]++;
        tester_seen[g][tester_rises%RING] = 1;
        source_tester = 1;
      end else begin
        error($sformatf("group %0d rises at %0t, on no clock edge", g, $realtime));
      end
      if (source_falling != last_falling) low_min = sys_period;
      else if (source_falling) low_min = sys_high;
      else low_min = sys_low;
      if (fall >= 0 && $realtime - fall < low_min)
        error($sformatf(
              "group %0d low phase of %0t ps before a %s pulse",
              g,
              $realtime - fall,
              source_falling ? "falling-edge" : "rising-edge"
              ));
      last_falling = source_falling;
    end

    always @(negedge dom_clk[g]) begin
      realtime width;
      width = $realtime - rise;
      fall  = $realtime;
      if (!source_tester && !source_falling && width != sys_high)
        error($sformatf("group %0d system pulse of %0t ps", g, width));
      if (source_falling && width != sys_low)
        error($sformatf("group %0d falling-edge pulse of %0t ps", g, width));
      if (source_tester && width != tester_half)
        error($sformatf("group %0d tester pulse of %0t ps", g, width));
    end
  end

  // the merged clock inside the mux: every high phase is one whole clk_sys or clk_tst high phase
  realtime mux_rise;
  realtime mux_fall;
  initial begin
    mux_rise = -1;
    mux_fall = -1;
  end

  always @(posedge mux_clk) begin
    if (mux_fall >= 0 && $realtime - mux_fall < sys_low)
      error($sformatf("mux output low phase of %0t ps", $realtime - mux_fall));
    mux_rise = $realtime;
  end

  always @(negedge mux_clk) begin
    mux_fall = $realtime;
    if (mux_rise >= 0 && $realtime - mux_rise != sys_high && $realtime - mux_rise != tester_half)
      error($sformatf("mux output high phase of %0t ps", $realtime - mux_rise));
  end

  // tester pulses: tst_shift sampled at tester edge n pulses every group at edge n+1
  bit tester_seen[NUM_GROUPS][RING];
  bit shift_sampled[RING];
  bit steady_sampled[RING];
  bit on_sys_sampled[RING];
  int unsigned shift_mode;
  int unsigned shift_density;
  int unsigned tester_expected;
  int unsigned tester_matched;
  int unsigned tester_late;
  int unsigned tester_reset_age;

  always @(posedge clk_tst) begin
    int n;
    n = tester_rises;
    // the tester reset clears the tester half, which needs a few edges to come back
    if (!rst_tst_n) tester_reset_age = 0;
    else if (tester_reset_age < 8) tester_reset_age++;
    shift_sampled[n%RING]  = occ_if.tst_shift;
    steady_sampled[n%RING] = occ_if.ate_sel_tst && occ_if.ate_on_tst && tester_reset_age >= 4;
    on_sys_sampled[n%RING] = occ_if.on_sys;
    unique case (shift_mode)
      0: occ_if.tst_shift <= 1'b0;
      1: occ_if.tst_shift <= 1'b1;
      default: occ_if.tst_shift <= $urandom_range(99) < shift_density;
    endcase
  end

  // a tester reset shorter than a tester cycle is seen here too
  always @(negedge rst_tst_n) tester_reset_age = 0;

  always @(negedge clk_tst) begin
    int n;
    bit want;
    n = tester_rises;
    want = shift_sampled[(n-1)%RING];
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (tester_seen[g][n%RING] && !want)
        error($sformatf("group %0d tester pulse at tester edge %0d without tst_shift", g, n));
      if (tester_seen[g][n%RING] && on_sys_sampled[n%RING])
        error($sformatf("group %0d tester pulse at tester edge %0d after on_sys", g, n));
      if (steady_sampled[n%RING] && want && !tester_seen[g][n%RING])
        error($sformatf("group %0d: no pulse at tester edge %0d after tst_shift", g, n));
      if (g == 0 && want && steady_sampled[n%RING]) begin
        tester_expected++;
        if (tester_seen[g][n%RING]) tester_matched++;
      end
      if (g == 0 && tester_seen[g][n%RING] && !steady_sampled[n%RING]) tester_late++;
      tester_seen[g][n%RING] = 0;
    end
  end

  // the two gated clocks inside the mux never overlap, and the smallest gap between them is kept
  realtime mux_a_fall;
  realtime mux_b_fall;
  realtime mux_gap_min;
  initial begin
    mux_a_fall  = -1;
    mux_b_fall  = -1;
    mux_gap_min = -1;
  end

  always @(negedge dut.u_mux.clock_a_gated) mux_a_fall = $realtime;
  always @(negedge dut.u_mux.clock_b_gated) mux_b_fall = $realtime;

  always @(posedge dut.u_mux.clock_a_gated) begin
    if (dut.u_mux.clock_b_gated) error("clk_sys and clk_tst gates open together in the mux");
    if (mux_b_fall >= 0 && mux_b_fall > mux_a_fall &&
        (mux_gap_min < 0 || $realtime - mux_b_fall < mux_gap_min))
      mux_gap_min = $realtime - mux_b_fall;
  end

  always @(posedge dut.u_mux.clock_b_gated) begin
    if (dut.u_mux.clock_a_gated) error("clk_sys and clk_tst gates open together in the mux");
    if (mux_a_fall >= 0 && mux_a_fall > mux_b_fall &&
        (mux_gap_min < 0 || $realtime - mux_a_fall < mux_gap_min))
      mux_gap_min = $realtime - mux_a_fall;
  end

  // stimulus
  task automatic tick();
    @(posedge clk_sys);
    #1;
  endtask

  task automatic idle_inputs();
    occ_if.func = 0;
    occ_if.shift = 0;
    occ_if.capture = 0;
    occ_if.stop = 0;
  endtask

  task automatic configure(input cfg_capture_t capture);
    ctrl_if.cfg.capture = capture;
  endtask

  function automatic cfg_capture_t random_capture();
    cfg_capture_t capture;
    capture = '0;
    for (int g = 0; g < NUM_GROUPS; g++) capture.pulses[g] = 4'($urandom_range(1, 4));
    do capture.group_mask = 4'($urandom_range(15)); while (capture.group_mask == 4'hF);
    capture.stagger = 1'($urandom_range(1));
    return capture;
  endfunction

  task automatic shift_burst(input int unsigned count);
    occ_if.shift = 1;
    repeat (count) tick();
    occ_if.shift = 0;
  endtask

  // one capture window as the sequencer issues it: settle, train, settle
  task automatic capture_window();
    int unsigned length;
    length = train_length(ctrl_if.cfg.capture);
    tick();
    occ_if.capture = 1;
    tick();
    occ_if.capture = 0;
    repeat (length + 2) tick();
  endtask

  task automatic run_windows(input int unsigned windows, input int unsigned chain_len);
    for (int w = 0; w < windows; w++) begin
      shift_burst(chain_len);
      capture_window();
    end
    shift_burst(chain_len);
  endtask

  // capture_pulse in every kind of capture window: launch-on-capture together and staggered under
  // every group mask, launch-on-shift, and ate capture windows between tester shifts
  task automatic test_capture_pulse();
    int unsigned marks[3];
    int unsigned start;
    int unsigned latency;
    cfg_capture_t capture;

    start = capture_marks;
    for (int n = 0; n < 60; n++) begin
      capture = random_capture();
      capture.stagger = 1'(n % 2);
      capture.group_mask = 4'(n % 15);
      configure(capture);
      repeat (2) tick();
      run_windows($urandom_range(1, 3), $urandom_range(1, 6));
      repeat (4) tick();
    end
    marks[0] = capture_marks - start;

    start = capture_marks;
    for (int mask = 0; mask < 15; mask++) begin
      capture = random_capture();
      capture.group_mask = 4'(mask);
      capture.launch = 1;
      configure(capture);
      repeat (2) tick();
      run_los_windows($urandom_range(1, 3), $urandom_range(1, 6), LOS_QUIET);
      repeat ($urandom_range(0, 3)) tick();
    end
    marks[1] = capture_marks - start;

    start = capture_marks;
    drifting_tester();
    select_timed(latency, 40);
    running_only = 1;
    for (int n = 0; n < 30; n++) begin
      capture = random_capture();
      capture.group_mask = 4'(n % 15);
      configure(capture);
      shift_mode = 1;
      repeat ($urandom_range(2, 20)) tick();
      end_tester_shift();
      deselect_timed(latency, 40);
      ate_capture_window();
      select_timed(latency, 40);
    end
    leave_tester(40);
    marks[2] = capture_marks - start;

    $display("capture_pulse marks: launch-on-capture %0d, launch-on-shift %0d, ate %0d", marks[0],
             marks[1], marks[2]);
    foreach (marks[kind]) if (marks[kind] == 0) error($sformatf("no capture_pulse of kind %0d", kind));
  endtask

  // launch-on-shift
  localparam int unsigned LOS_QUIET = 2;
  localparam bit [NUM_GROUPS-1:0] ALL_GROUPS = '1;

  int unsigned los_windows;
  int unsigned los_edges_checked;
  int unsigned los_capture_pulses;

  // The capture strobe follows the last shift strobe at once, so it is sampled at the launch edge a
  // and the next shift strobe, after quiet edges without a request, at a + quiet + 1.
  task automatic los_window(output int launch_edge, input int unsigned quiet);
    launch_edge = edge_count + 1;
    occ_if.capture = 1;
    tick();
    occ_if.capture = 0;
    repeat (quiet) tick();
  endtask

  task automatic expect_pulses(input int edge_index, input bit [NUM_GROUPS-1:0] want,
                               input string what);
    if (!pulse_log.exists(edge_index)) begin
      error($sformatf("%s: edge %0d was not observed", what, edge_index));
      return;
    end
    if (pulse_log[edge_index] != want)
      error($sformatf(
            "%s: groups %4b pulse at edge %0d, expected %4b",
            what,
            pulse_log[edge_index],
            edge_index,
            want
            ));
    los_edges_checked++;
  endtask

  // shifts up to the launch edge a, the capture pulse at a+1, then no pulse up to the next shift
  task automatic check_los_window(input int a, input bit [NUM_GROUPS-1:0] unmasked,
                                  input int unsigned shifts_before, input int unsigned quiet,
                                  input int unsigned shifts_after);
    for (int e = a - int'(shifts_before) + 1; e <= a; e++) expect_pulses(e, ALL_GROUPS, "shift");
    expect_pulses(a + 1, unmasked, "launch-on-shift capture");
    for (int e = a + 2; e <= a + int'(quiet) + 1; e++) expect_pulses(e, '0, "after the capture");
    for (int e = a + int'(quiet) + 2; e <= a + int'(quiet) + 1 + int'(shifts_after); e++)
      expect_pulses(e, ALL_GROUPS, "next shift");
    los_windows++;
    los_capture_pulses += $countones(unmasked);
  endtask

  task automatic run_los_windows(input int unsigned windows, input int unsigned chain_len,
                                 input int unsigned quiet);
    int launches[$];
    bit [NUM_GROUPS-1:0] unmasked;
    unmasked   = ~ctrl_if.cfg.capture.group_mask;
    log_pulses = 1;
    for (int w = 0; w < windows; w++) begin
      int a;
      shift_burst(chain_len);
      los_window(a, quiet);
      launches.push_back(a);
    end
    shift_burst(chain_len);
    repeat (3) tick();
    foreach (launches[w]) check_los_window(launches[w], unmasked, chain_len, quiet, chain_len);
    log_pulses = 0;
    pulse_log.delete();
  endtask

  task automatic report_los(input int unsigned min_windows);
    $display("launch-on-shift windows checked %0d, edges %0d, capture pulses %0d", los_windows,
             los_edges_checked, los_capture_pulses);
    if (los_windows < min_windows)
      error($sformatf(
            "%0d launch-on-shift windows checked, expected at least %0d", los_windows, min_windows
            ));
  endtask

  task automatic reset_unit(input int unsigned cycles);
    rst = 1;
    repeat (cycles) tick();
    rst = 0;
  endtask

  task automatic test_functional();
    occ_if.func = 1;
    repeat (40) tick();
    occ_if.func = 0;
    repeat (10) tick();
    for (int n = 0; n < 400; n++) begin
      occ_if.func = 1'($urandom_range(1));
      tick();
    end
    occ_if.func = 1;
    repeat (20) tick();
  endtask

  task automatic test_shift();
    for (int n = 0; n < 40; n++) begin
      shift_burst($urandom_range(1, 20));
      repeat ($urandom_range(0, 5)) tick();
    end
  endtask

  task automatic test_capture(input int stagger);
    for (int n = 0; n < 60; n++) begin
      cfg_capture_t capture;
      capture = random_capture();
      if (stagger >= 0) capture.stagger = 1'(stagger);
      configure(capture);
      repeat (2) tick();
      run_windows($urandom_range(1, 3), $urandom_range(1, 6));
      repeat (4) tick();
    end
  endtask

  task automatic test_capture_sweep();
    cfg_capture_t capture;
    for (int stagger = 0; stagger < 2; stagger++) begin
      for (int mask = 0; mask < 15; mask++) begin
        for (int pulses = 1; pulses <= MAX_PULSES; pulses++) begin
          capture = '0;
          capture.stagger = 1'(stagger);
          capture.group_mask = 4'(mask);
          for (int g = 0; g < NUM_GROUPS; g++)
          capture.pulses[g] = 4'((pulses + g) % MAX_PULSES + 1);
          configure(capture);
          repeat (2) tick();
          run_windows(1, 2);
          repeat (3) tick();
        end
      end
    end
  endtask

  // stop at every cycle of the train, including between launch and capture
  task automatic test_stop();
    for (int n = 0; n < 80; n++) begin
      cfg_capture_t capture;
      int unsigned  length;
      int unsigned  offset;
      capture = random_capture();
      if (n < 8) begin
        capture.pulses  = {4'd2, 4'd2, 4'd2, 4'd2};
        capture.stagger = 0;
      end
      configure(capture);
      length = train_length(capture);
      offset = n < 8 ? 0 : $urandom_range(length + 1);
      repeat (2) tick();
      shift_burst(3);
      tick();
      occ_if.capture = 1;
      tick();
      occ_if.capture = 0;
      repeat (offset) tick();
      occ_if.stop = 1;
      tick();
      occ_if.stop = 0;
      repeat (length + 4) tick();
      shift_burst(2);
      repeat (3) tick();
    end
  endtask

  task automatic test_stop_shift();
    for (int n = 0; n < 30; n++) begin
      occ_if.shift = 1;
      repeat ($urandom_range(1, 8)) tick();
      occ_if.stop  = 1;
      occ_if.shift = 0;
      tick();
      occ_if.stop = 0;
      repeat ($urandom_range(0, 4)) tick();
      occ_if.func = 1;
      repeat ($urandom_range(1, 5)) tick();
      occ_if.func = 0;
      repeat (2) tick();
    end
  endtask

  task automatic test_reset();
    for (int n = 0; n < 30; n++) begin
      configure(random_capture());
      repeat (2) tick();
      fork
        run_windows(2, 4);
        begin
          repeat ($urandom_range(1, 25)) tick();
          reset_unit($urandom_range(1, 6));
        end
      join
      idle_inputs();
      repeat (3) tick();

      // request in the first cycle after reset
      reset_unit(2);
      if ($urandom_range(1)) shift_burst(3);
      else occ_if.func = 1;
      repeat (5) tick();
      idle_inputs();
      repeat (3) tick();
    end
  endtask

  task automatic select_tester(input bit select, input int unsigned limit);
    int unsigned waited;
    occ_if.ate_sel_tst = select;
    waited = 0;
    while (occ_if.ate_on_tst != select && waited < limit) begin
      tick();
      waited++;
    end
    if (occ_if.ate_on_tst != select)
      error($sformatf("ate_on_tst not %0b within %0d cycles of ate_sel_tst", select, limit));
  endtask

  task automatic wait_on_sys(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!occ_if.on_sys && waited < limit) begin
      tick();
      waited++;
    end
    if (!occ_if.on_sys) error($sformatf("on_sys not set within %0d cycles", limit));
  endtask

  // shifts on the tester clock while it is selected, functional clock in between
  task automatic test_mux_switch();
    tester_running = 1;
    repeat (10) tick();
    for (int n = 0; n < 12; n++) begin
      occ_if.func = 0;
      tick();
      shift_mode = 1;
      select_tester(1, 40);
      repeat ($urandom_range(4, 60)) tick();
      shift_mode = 0;
      select_tester(0, 40);
      wait_on_sys(40);
      occ_if.func = 1;
      repeat ($urandom_range(4, 30)) tick();
    end
    $display("tester pulses per group: %0d %0d %0d %0d", tester_pulses[0], tester_pulses[1],
             tester_pulses[2], tester_pulses[3]);
    if (tester_pulses[0] == 0)
      error("no tester pulse reached dom_clk while the tester clock was selected");
  endtask

  // a running 24 MHz tester clock is never taken for a stopped one
  task automatic test_slow_tester();
    localparam int unsigned SHIFT_CYCLES = 48;
    int unsigned switch_limit;
    switch_limit = 40;
    tester_half = SLOW_TST_HALF;
    tester_running = 1;
    repeat (10) tick();
    running_only = 1;
    for (int n = 0; n < 4; n++) begin
      int unsigned rises_before;
      int unsigned rises;
      int unsigned waited;
      int unsigned tester_before[NUM_GROUPS];
      int unsigned system_before[NUM_GROUPS];
      occ_if.func = 0;
      shift_mode  = 1;
      tick();
      select_tester(1, switch_limit);
      system_before = system_pulses;

      // the tester half needs a few tester edges of its own before the first pulse
      rises_before = tester_rises;
      tester_before = tester_pulses;
      waited = 0;
      while (tester_pulses[0] == tester_before[0] && waited < switch_limit) begin
        tick();
        waited++;
      end
      $display("shift %0d: first tester pulse %0d tester cycles after ate_on_tst", n,
               tester_rises - rises_before);

      // every dom_clk pulse of the shift is a tester pulse
      @(negedge clk_tst);
      rises_before  = tester_rises;
      tester_before = tester_pulses;
      while (tester_rises - rises_before < SHIFT_CYCLES + 8 * n) begin
        tick();
        if (!occ_if.ate_on_tst) error("ate_on_tst cleared while the tester clock runs");
      end
      @(negedge clk_tst);
      rises = tester_rises - rises_before;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (system_pulses[g] != system_before[g])
          error($sformatf(
                "group %0d: %0d clk_sys pulses with the tester clock selected",
                g,
                system_pulses[g] - system_before[g]
                ));
        if (tester_pulses[g] - tester_before[g] != rises)
          error($sformatf(
                "group %0d: %0d tester pulses for %0d tester cycles",
                g,
                tester_pulses[g] - tester_before[g],
                rises
                ));
      end
      $display("shift %0d: %0d tester cycles, %0d tester pulses on group 0", n, rises,
               tester_pulses[0] - tester_before[0]);

      // odd rounds end like a session, with stop and the deselect together
      repeat ($urandom_range(0, 2 * SLOW_TST_HALF / sys_period)) tick();
      if (n % 2) begin
        occ_if.stop = 1;
        occ_if.ate_sel_tst = 0;
        tick();
        occ_if.stop = 0;
      end
      select_tester(0, switch_limit);
      wait_on_sys(switch_limit);
      shift_mode  = 0;
      occ_if.func = 1;
      repeat ($urandom_range(4, 30)) tick();
    end
  endtask

  // tester parks clk_tst low in mid-shift, the session ends, then clk_tst restarts
  // the specification declares clk_tst stopped only after STOP_CYCLES clk_sys
  // cycles without a tester edge
  realtime on_tst_fall;
  always @(negedge occ_if.ate_on_tst) on_tst_fall = $realtime;

  task automatic test_tester_park();
    for (int n = 0; n < 8; n++) begin
      int unsigned tester_before;
      realtime parked_rise;
      occ_if.func = 0;
      shift_mode = 1;
      tester_running = 1;
      repeat (4) tick();
      select_tester(1, 40);
      repeat ($urandom_range(6, 40)) tick();
      @(negedge clk_tst);
      tester_running = 0;
      parked_rise = last_tester_rise;
      repeat ($urandom_range(0, 10)) tick();

      // forced deselect, tst_shift still high
      occ_if.stop = 1;
      occ_if.ate_sel_tst = 0;
      tick();
      occ_if.stop = 0;
      select_tester(0, STOP_CYCLES + 40);
      if (on_tst_fall - parked_rise < STOP_CYCLES * sys_period)
        error($sformatf(
              "tester clock declared stopped %0t after its last edge", on_tst_fall - parked_rise));
      wait_on_sys(40);
      occ_if.func   = 1;
      tester_before = tester_pulses[0] + tester_pulses[1] + tester_pulses[2] + tester_pulses[3];
      repeat ($urandom_range(0, 30)) tick();
      tester_running = 1;
      repeat (200) tick();
      if (tester_pulses[0] + tester_pulses[1] + tester_pulses[2] + tester_pulses[3] != tester_before)
        error("tester pulse reached dom_clk after the forced deselect");
      if (occ_if.ate_on_tst) error("ate_on_tst set again after the tester clock restarted");
      shift_mode = 0;
    end
  endtask

  task automatic test_random(input bit with_reset);
    for (int n = 0; n < 40; n++) begin
      configure(random_capture());
      repeat (2) tick();
      case ($urandom_range(
          with_reset ? 4 : 3
      ))
        0: begin
          occ_if.func = 1;
          repeat ($urandom_range(1, 20)) tick();
          occ_if.func = 0;
        end
        1: run_windows($urandom_range(1, 4), $urandom_range(1, 10));
        2: begin
          fork
            run_windows(3, 3);
            begin
              repeat ($urandom_range(1, 30)) tick();
              occ_if.stop = 1;
              tick();
              occ_if.stop = 0;
            end
          join
        end
        3: shift_burst($urandom_range(1, 30));
        default: begin
          fork
            run_windows(2, 5);
            begin
              repeat ($urandom_range(1, 30)) tick();
              reset_unit($urandom_range(1, 3));
            end
          join
        end
      endcase
      idle_inputs();
      repeat ($urandom_range(0, 4)) tick();
    end
  endtask

  // latency figures, in clk_sys edges
  int unsigned stat_min  [string];
  int unsigned stat_max  [string];
  int unsigned stat_count[string];

  task automatic note(input string name, input int unsigned value);
    if (!stat_count.exists(name)) begin
      stat_min[name]   = value;
      stat_max[name]   = value;
      stat_count[name] = 0;
    end
    if (value < stat_min[name]) stat_min[name] = value;
    if (value > stat_max[name]) stat_max[name] = value;
    stat_count[name]++;
  endtask

  // first clk_sys edge after a time
  function automatic int edge_after(input realtime t);
    return int'((longint'(t) - sys_low) / sys_period) + 1;
  endfunction

  // Switch to clk_sys at the end of an ATE session, from the edge a that samples ate_sel_tst low
  // to the edge that samples on_sys high. With clk_tst running at 24 to 32 MHz it takes at most
  // RUN_SWITCH_EDGES. A stopped clk_tst is forced off no later than STOP_SWITCH_EDGES after the
  // first clk_sys edge that follows its last rise, and a clock that stops during the switch leaves
  // it complete by a + ABORT_SWITCH_EDGES. The deselect latency below counts one edge more.
  localparam int unsigned RUN_SWITCH_EDGES = 11;
  localparam int unsigned STOP_SWITCH_EDGES = 8;
  localparam int unsigned ABORT_SWITCH_EDGES = 12;
  localparam int unsigned ABORT_SWITCH_LIMIT = RUN_SWITCH_EDGES + 1;

  // a 32 MHz tester clock whose phase drifts against clk_sys through the test
  task automatic drifting_tester();
    tester_half = TST_HALF - 30 + $urandom_range(60);
    tester_running = 1;
    repeat (10) tick();
  endtask

  // the forced switch never takes a running tester clock for a stopped one
  always @(posedge clk_sys) begin
    if (running_only && dut.force_sys) error("running tester clock taken for a stopped one");
  end

  // clear ate_sel_tst after edge s, return the first edge counted from s that samples on_sys
  task automatic deselect_timed(output int unsigned latency, input int unsigned limit);
    int unsigned start;
    start = edge_count;
    occ_if.ate_sel_tst = 0;
    while (!occ_if.on_sys && edge_count - start < limit) tick();
    latency = edge_count + 1 - start;
    if (!occ_if.on_sys) error($sformatf("on_sys not set within %0d cycles", limit));
  endtask

  task automatic select_timed(output int unsigned latency, input int unsigned limit);
    int unsigned start;
    start = edge_count;
    occ_if.ate_sel_tst = 1;
    while (!occ_if.ate_on_tst && edge_count - start < limit) tick();
    latency = edge_count + 1 - start;
    if (!occ_if.ate_on_tst) error($sformatf("ate_on_tst not set within %0d cycles", limit));
  endtask

  // tst_shift ends on a tester edge, as the framer's does
  task automatic end_tester_shift();
    shift_mode = 0;
    @(posedge clk_tst);
    repeat ($urandom_range(1, 3)) tick();
  endtask

  // the window that the sequencer runs once on_sys is seen: train at a+3, ate_sel_tst after a+W
  task automatic ate_capture_window();
    int unsigned window;
    window = wtn_pkg::capture_window(ctrl_if.cfg.capture);
    tick();
    tick();
    occ_if.capture = 1;
    tick();
    occ_if.capture = 0;
    repeat (window - 2) tick();
  endtask

  task automatic leave_tester(input int unsigned limit);
    int unsigned latency;
    shift_mode = 0;
    deselect_timed(latency, limit);
    tick();
    occ_if.func = 1;
    repeat ($urandom_range(3, 12)) tick();
    occ_if.func = 0;
    tick();
  endtask

  int unsigned stall_check;
  always @(posedge clk_sys) begin
    if (stall_check != 0 && (!occ_if.ate_on_tst || occ_if.on_sys))
      error("the mux left the tester clock while ate_sel_tst was high");
  end

  // tst_shift patterns of every density, the mux switched back and forth
  task automatic test_tst_shift();
    int unsigned latency;
    drifting_tester();
    running_only = 1;
    for (int n = 0; n < 40; n++) begin
      select_timed(latency, 40);
      shift_density = $urandom_range(100);
      shift_mode = n % 4 == 0 ? 1 : 2;
      repeat ($urandom_range(4, 120)) tick();
      if (n % 2) end_tester_shift();
      deselect_timed(latency, 40);
      shift_mode = 0;
      tick();
      occ_if.func = 1;
      repeat ($urandom_range(1, 6)) tick();
      occ_if.func = 0;
      tick();
    end
    $display("tester edges with tst_shift %0d, pulses matched %0d, pulses while switching %0d",
             tester_expected, tester_matched, tester_late);
    if (tester_expected == 0 || tester_matched != tester_expected)
      error("tester pulses do not match tst_shift");
  endtask

  // capture round trip with every CFG_CAPTURE shape
  task automatic test_capture_switch();
    int unsigned  out_latency;
    int unsigned  back_latency;
    cfg_capture_t capture;
    drifting_tester();
    select_timed(out_latency, 40);
    running_only = 1;
    for (int stagger = 0; stagger < 2; stagger++) begin
      for (int mask = 0; mask < 15; mask++) begin
        for (int pulses = 1; pulses <= MAX_PULSES; pulses++) begin
          int unsigned window;
          capture = '0;
          capture.stagger = 1'(stagger);
          capture.group_mask = 4'(mask);
          for (int g = 0; g < NUM_GROUPS; g++)
          capture.pulses[g] = 4'((pulses + g) % MAX_PULSES + 1);
          if ((mask + pulses) % 5 == 0) capture = random_capture();
          configure(capture);
          window = wtn_pkg::capture_window(capture);
          shift_mode = 1;
          repeat ($urandom_range(2, 40)) tick();
          end_tester_shift();
          deselect_timed(out_latency, 40);
          ate_capture_window();
          select_timed(back_latency, 40);
          note("capture switch to clk_sys", out_latency);
          note("capture switch back to clk_tst", back_latency);
          note($sformatf("capture round trip, W = %0d", window),
               out_latency + window + back_latency);
        end
      end
    end
    leave_tester(40);
    if (trains != 120) error($sformatf("%0d capture trains, expected 120", trains));
  endtask

  // the session ends while the tester clock runs, in every tester phase
  task automatic test_abort_running();
    int unsigned latency;
    string name[5] = '{
        "abort in shift",
        "abort in mask load and warm-up",
        "abort in the switch to clk_sys",
        "abort in the switch back to clk_tst",
        "abort right after ate_on_tst"
    };
    drifting_tester();
    running_only = 1;
    for (int n = 0; n < 400; n++) begin
      int unsigned phase;
      int unsigned start;
      phase = n % 5;
      configure(random_capture());
      select_timed(latency, 40);
      shift_density = $urandom_range(100);
      shift_mode = phase == 0 ? 1 : 2;
      repeat ($urandom_range(0, 30)) tick();
      case (phase)
        2: begin
          // the capture deselect is running when the abort arrives
          end_tester_shift();
          occ_if.ate_sel_tst = 0;
          repeat ($urandom_range(0, 10)) tick();
        end
        3, 4: begin
          end_tester_shift();
          deselect_timed(latency, 40);
          ate_capture_window();
          occ_if.ate_sel_tst = 1;
          if (phase == 3) repeat ($urandom_range(0, 9)) tick();
          else while (!occ_if.ate_on_tst) tick();
        end
        default: ;
      endcase
      start = edge_count;
      deselect_timed(latency, 40);
      note(name[phase], latency);
      if (latency > ABORT_SWITCH_LIMIT)
        error($sformatf(
              "%s: on_sys %0d edges after ate_sel_tst fell, limit %0d",
              name[phase],
              latency,
              ABORT_SWITCH_LIMIT
              ));
      shift_mode = 0;
      tick();
      occ_if.func = 1;
      repeat ($urandom_range(3, 12)) tick();
      occ_if.func = 0;
      tick();
    end
  endtask

  // ate_sel_tst falls at every offset of an unfinished switch to the tester clock
  task automatic test_cancel_sweep();
    int unsigned latency;
    drifting_tester();
    running_only = 1;
    for (int n = 0; n < 600; n++) begin
      int unsigned offset;
      offset = n % 12;
      occ_if.func = 1;
      repeat ($urandom_range(2, 5)) tick();
      occ_if.func = 0;
      shift_mode  = n % 2;
      tick();
      occ_if.ate_sel_tst = 1;
      repeat (offset) tick();
      deselect_timed(latency, 40);
      note($sformatf("cancel %0d edges after ate_sel_tst rose", offset), latency);
      if (latency > ABORT_SWITCH_LIMIT)
        error($sformatf(
              "cancel after %0d edges: on_sys %0d edges after ate_sel_tst fell", offset, latency));
    end
    occ_if.func = 1;
    repeat (4) tick();
  endtask

  // a short tester reset in the tester phase, with ate_sel_tst falling around its end
  task automatic test_tester_reset();
    int unsigned latency;
    drifting_tester();
    for (int n = 0; n < 200; n++) begin
      int unsigned hold;
      int unsigned lag;
      select_timed(latency, 40);
      shift_density = $urandom_range(100);
      shift_mode = 2;
      repeat ($urandom_range(2, 20)) tick();
      hold = $urandom_range(1, 8);
      lag  = $urandom_range(0, hold + 4);
      #($urandom_range(sys_period - 2));
      fork
        begin
          rst_tst_n = 0;
          #(hold * sys_period);
          rst_tst_n = 1;
        end
        begin
          tick();
          repeat (lag) tick();
          occ_if.ate_sel_tst = 0;
        end
      join
      wait_on_sys(60);
      shift_mode = 0;
      tick();
      occ_if.func = 1;
      repeat ($urandom_range(4, 12)) tick();
      occ_if.func = 0;
      tick();
    end
  endtask

  // the session ends on a parked tester clock, which restarts afterwards
  task automatic test_abort_parked();
    int unsigned latency;
    string name[4] = '{
        "parked abort in shift",
        "parked abort in the switch back to clk_tst",
        "abort on a clock parked for 40 cycles",
        "abort in shift, clock parked 0 to 4 cycles later"
    };
    drifting_tester();
    for (int n = 0; n < 120; n++) begin
      int unsigned phase;
      int unsigned tester_before;
      phase = n % 4;
      tester_running = 1;
      select_timed(latency, 40);
      shift_mode = 1;
      repeat ($urandom_range(2, 30)) tick();
      if (phase == 1) begin
        end_tester_shift();
        deselect_timed(latency, 40);
        ate_capture_window();
        occ_if.ate_sel_tst = 1;
        repeat ($urandom_range(0, 9)) tick();
      end
      if (phase == 3) begin
        fork
          deselect_timed(latency, 60);
          begin
            repeat ($urandom_range(0, 4)) tick();
            @(negedge clk_tst);
            tester_running = 0;
          end
        join
      end else begin
        @(negedge clk_tst);
        tester_running = 0;
        tick();
        repeat (phase == 2 ? 40 : $urandom_range(0, 4)) tick();
        deselect_timed(latency, 60);
      end
      note(name[phase], latency);
      if (phase != 2)
        note("forced switch, on_sys after the last tester edge", edge_count + 1 - edge_after(
             last_tester_rise));
      repeat (2) tick();
      occ_if.func   = 1;
      tester_before = tester_pulses[0] + tester_pulses[1] + tester_pulses[2] + tester_pulses[3];
      repeat ($urandom_range(0, 20)) tick();
      tester_running = 1;
      repeat (60) tick();
      if (tester_pulses[0] + tester_pulses[1] + tester_pulses[2] + tester_pulses[3] != tester_before)
        error("tester pulse reached dom_clk after the forced deselect");
      if (occ_if.ate_on_tst) error("ate_on_tst set again after the tester clock restarted");
      shift_mode  = 0;
      occ_if.func = 0;
      tick();
    end
  endtask

  // The session ends with clk_tst parked before the end cause or stopping 0 to 20 edges after it,
  // at 32 and 24 MHz, in shift, in a pause between shifts, and in the switch back to clk_tst.
  task automatic test_end_sweep();
    string phase_name[3] = '{"shift", "between shifts", "switch back to clk_tst"};
    for (int n = 0; n < 2 * 22 * 9; n++) begin
      int unsigned half;
      int stop_at;
      int unsigned phase;
      int unsigned a;
      int unsigned sys_edge;
      int unsigned last_edge;
      int unsigned tester_before;
      int unsigned latency;
      bit stopped;
      string name;
      half = n % 2 ? SLOW_TST_HALF : TST_HALF;
      stop_at = (n / 2) % 22 - 1;
      phase = (n / 44) % 3;
      tester_half = half - 30 + $urandom_range(60);
      tester_running = 1;
      occ_if.func = 0;
      repeat (6) tick();
      select_timed(latency, 40);
      shift_density = 60;
      shift_mode = phase == 1 ? 0 : 2;
      repeat ($urandom_range(4, 20)) tick();
      if (phase == 2) begin
        end_tester_shift();
        deselect_timed(latency, 40);
        ate_capture_window();
        occ_if.ate_sel_tst = 1;
        repeat ($urandom_range(0, 8)) tick();
      end

      // parked 1 to 3 edges before a, or stopped at a + stop_at plus a fraction of a cycle
      if (stop_at < 0) begin
        @(negedge clk_tst);
        tester_running = 0;
        #(half + 1);
        repeat ($urandom_range(1, 3)) tick();
      end
      a = edge_count + 1;
      occ_if.ate_sel_tst = 0;
      fork
        begin
          if (stop_at >= 0) begin
            repeat (stop_at) tick();
            #($urandom_range(sys_period - 2));
            tester_running = 0;
          end
        end
        begin
          while (!occ_if.on_sys && edge_count + 1 - a < 40) tick();
          sys_edge = edge_count + 1;
        end
      join

      // the clock stopped in the switch when its last rise comes before sys_edge
      #(4 * tester_half);
      stopped   = last_tester_rise < sys_low + realtime'(sys_edge) * sys_period;
      last_edge = edge_after(last_tester_rise);
      tick();
      name = $sformatf(
          "%s at %0d MHz, %s",
          phase_name[phase],
          half == TST_HALF ? 32 : 24,
          stop_at < 0 ? "parked before a" : stopped ? "stopped in the switch" : "running"
      );
      note({"end in ", name, ", on_sys after a"}, sys_edge - a);
      if (stopped)
        note({"end in ", name, ", on_sys after the last tester edge"}, sys_edge - last_edge);
      if (!occ_if.on_sys) error($sformatf("%s, stop at %0d: on_sys not set", name, stop_at));
      else if (!stopped && sys_edge - a > RUN_SWITCH_EDGES)
        error($sformatf("%s: on_sys at a + %0d, limit %0d", name, sys_edge - a, RUN_SWITCH_EDGES));
      else if (stopped && sys_edge - a > ABORT_SWITCH_EDGES)
        error($sformatf(
              "%s, stop at %0d: on_sys at a + %0d, limit %0d",
              name,
              stop_at,
              sys_edge - a,
              ABORT_SWITCH_EDGES
              ));
      else if (stopped && sys_edge - last_edge > STOP_SWITCH_EDGES)
        error($sformatf(
              "%s, stop at %0d: on_sys %0d edges after the last tester edge, limit %0d",
              name,
              stop_at,
              sys_edge - last_edge,
              STOP_SWITCH_EDGES
              ));

      // functional pulses from the next edge, and nothing from the tester when it restarts
      occ_if.func = 1;
      shift_mode = 0;
      tester_before = tester_pulses[0] + tester_pulses[1] + tester_pulses[2] + tester_pulses[3];
      repeat ($urandom_range(2, 24)) tick();
      tester_running = 1;
      repeat (24) tick();
      if (tester_pulses[0] + tester_pulses[1] + tester_pulses[2] + tester_pulses[3] != tester_before)
        error($sformatf("%s, stop at %0d: tester pulse after on_sys", name, stop_at));
      occ_if.func = 0;
      tick();
    end
  endtask

  // the tester stops clk_tst in mid-shift and resumes: no switch, one pulse per tst_shift
  task automatic test_tester_pause();
    int unsigned latency;
    int unsigned expected_before;
    drifting_tester();
    for (int n = 0; n < 6; n++) begin
      select_timed(latency, 40);
      shift_density = 70;
      shift_mode = n % 2 ? 1 : 2;
      stall_check = 1;
      expected_before = tester_expected;
      for (int k = 0; k < 12; k++) begin
        repeat ($urandom_range(2, 30)) tick();
        @(negedge clk_tst);
        tester_running = 0;
        repeat ($urandom_range(1, 3 * STOP_CYCLES)) tick();
        tester_running = 1;
      end
      repeat (20) tick();
      stall_check = 0;
      if (tester_expected == expected_before) error("no tester pulse around the pauses");
      leave_tester(40);
    end
    $display("tester edges with tst_shift %0d, pulses matched %0d, pulses while switching %0d",
             tester_expected, tester_matched, tester_late);
    if (tester_matched != tester_expected) error("tester pulses do not match tst_shift");
  endtask

  // system reset while the tester clock owns the domain, running or parked
  bit reset_watch;
  bit reset_pulse [int];
  always @(posedge dom_clk[0]) begin
    if (reset_watch && clk_sys && edge_of($realtime) >= 0) reset_pulse[edge_of($realtime)] = 1;
  end

  task automatic test_reset_tester();
    int unsigned latency;
    string name[3] = '{
        "system reset, clk_tst running",
        "system reset, clk_tst parked 0 to 6 cycles before",
        "system reset, clk_tst parked 30 cycles before"
    };
    drifting_tester();
    for (int n = 0; n < 60; n++) begin
      int unsigned phase;
      int unsigned hold;
      int unsigned first_edge;
      int unsigned last_edge;
      int first_pulse;
      phase = n % 3;
      tester_half = ((n / 3) % 2 ? SLOW_TST_HALF : TST_HALF) - 30 + $urandom_range(60);
      tester_running = 1;
      select_timed(latency, 40);
      shift_density = $urandom_range(100);
      shift_mode = 2;
      repeat ($urandom_range(2, 30)) tick();
      if (phase != 0) begin
        @(negedge clk_tst);
        tester_running = 0;
        tick();
        repeat (phase == 2 ? 30 : $urandom_range(0, 6)) tick();
      end

      // rst is sampled first at edge first_edge and last at last_edge
      compare_enable = 0;
      hold = phase == 0 ? $urandom_range(2, 30) : $urandom_range(STOP_CYCLES + 8, 40);
      reset_pulse.delete();
      reset_watch = 1;
      rst = 1;
      occ_if.ate_sel_tst = 0;
      first_edge = edge_count + 1;
      repeat (hold) tick();
      rst = 0;
      occ_if.func = 1;
      last_edge = edge_count;
      repeat (ABORT_SWITCH_LIMIT + 2) tick();
      reset_watch = 0;

      // free-running from the first pulse to the edge after the reset
      first_pulse = -1;
      for (int e = first_edge; e <= last_edge + ABORT_SWITCH_LIMIT + 2; e++)
      if (reset_pulse.exists(e)) begin
        first_pulse = e;
        break;
      end
      if (first_pulse < 0) begin
        error($sformatf("%s: no clk_sys pulse after a reset of %0d cycles", name[phase], hold));
      end else begin
        note(name[phase], first_pulse - first_edge);
        if (phase == 1) begin
          note("system reset, first pulse after the last tester edge", first_pulse - edge_after(
               last_tester_rise));
          if (first_pulse > first_edge + 1 && first_pulse - edge_after(
                  last_tester_rise
              ) > STOP_SWITCH_EDGES)
            error($sformatf(
                  "%s: first pulse %0d edges after the last tester edge",
                  name[phase],
                  first_pulse - edge_after(
                      last_tester_rise
                  )
                  ));
        end
        for (int e = first_pulse; e <= last_edge + ABORT_SWITCH_LIMIT + 2; e++)
        if (!reset_pulse.exists(e))
          error($sformatf(
                "%s: no pulse at edge %0d, reset from edge %0d to %0d, first pulse %0d",
                name[phase],
                e,
                first_edge,
                last_edge,
                first_pulse
                ));
        if (phase == 0 && first_pulse - first_edge > RUN_SWITCH_EDGES)
          error($sformatf(
                "%s: first pulse %0d edges after the reset", name[phase], first_pulse - first_edge
                ));
        if (phase == 2 && first_pulse != first_edge + 1)
          error($sformatf(
                "%s: first pulse %0d edges after the reset", name[phase], first_pulse - first_edge
                ));
      end
      wait_on_sys(40);
      tick();
      compare_enable = 1;
      shift_mode = 0;
      tester_running = 1;
      repeat ($urandom_range(20, 40)) tick();
      occ_if.func = 0;
      tick();
    end
  endtask

  // every group mask, with PULSES and STAGGER drawn at random, since neither shapes the train
  task automatic test_los_mask_sweep();
    for (int mask = 0; mask < 15; mask++) begin
      for (int round = 0; round < 4; round++) begin
        cfg_capture_t capture;
        capture = random_capture();
        capture.group_mask = 4'(mask);
        capture.launch = 1;
        configure(capture);
        repeat (2) tick();
        run_los_windows($urandom_range(1, 3), $urandom_range(1, 6), LOS_QUIET);
        repeat ($urandom_range(0, 3)) tick();
      end
    end
    report_los(15 * 4);
  endtask

  // The stop strobe is sampled at a+offset. At offset 0 (x0 = a) the sequencer drops the capture
  // strobe, and the unit is also given both strobes together.
  task automatic test_los_stop();
    int unsigned cases[4];
    for (int n = 0; n < 160; n++) begin
      cfg_capture_t capture;
      int a;
      int unsigned offset;
      int unsigned chain_len;
      bit with_capture;
      bit [NUM_GROUPS-1:0] unmasked;
      capture = random_capture();
      capture.launch = 1;
      configure(capture);
      unmasked = ~capture.group_mask;
      offset = n % 4;
      with_capture = offset != 0 || (n / 4) % 2 == 1;
      chain_len = $urandom_range(1, 6);
      repeat (2) tick();
      log_pulses = 1;
      shift_burst(chain_len);
      a = edge_count + 1;
      occ_if.capture = with_capture;
      occ_if.stop = offset == 0;
      tick();
      occ_if.capture = 0;
      occ_if.stop = 0;
      if (offset > 0) begin
        repeat (offset - 1) tick();
        occ_if.stop = 1;
        tick();
        occ_if.stop = 0;
      end
      repeat (8) tick();
      for (int e = a - int'(chain_len) + 1; e <= a; e++) expect_pulses(e, ALL_GROUPS, "shift");
      expect_pulses(a + 1, offset == 0 ? '0 : unmasked, $sformatf("stop at a+%0d", offset));
      for (int e = a + 2; e <= a + 6; e++)
      expect_pulses(e, '0, $sformatf("stop at a+%0d, after the capture", offset));
      cases[offset]++;
      log_pulses = 0;
      pulse_log.delete();

      // the next window is whole again
      run_los_windows(1, $urandom_range(1, 4), LOS_QUIET);
      repeat ($urandom_range(0, 3)) tick();
    end
    $display("stop at a, a+1, a+2, a+3: %0d %0d %0d %0d", cases[0], cases[1], cases[2], cases[3]);
    report_los(160);
  endtask

  // the capture strobe right after the last shift strobe and the next shift at the launch-on-shift
  // spacing, one-flop chains included, and every tenth round shifts sooner than the sequencer does
  task automatic test_los_back_to_back();
    for (int n = 0; n < 40; n++) begin
      cfg_capture_t capture;
      capture = random_capture();
      capture.launch = 1;
      configure(capture);
      repeat (2) tick();
      run_los_windows($urandom_range(2, 16), n % 4 == 0 ? 1 : $urandom_range(1, 8),
                      n % 10 == 9 ? $urandom_range(0, 1) : LOS_QUIET);
      repeat ($urandom_range(0, 3)) tick();
    end
    report_los(80);
  endtask

  // LOC and LOS alternate between trains, now and then with a repeat, and the configuration is
  // written at the start of each shift burst
  task automatic test_los_alternate();
    int unsigned loc_trains;
    loc_trains = 0;
    for (int n = 0; n < 40; n++) begin
      int unsigned chain_len;
      int unsigned windows;
      int launches[$];
      bit [NUM_GROUPS-1:0] launch_unmasked[$];
      bit last_launch;
      chain_len = $urandom_range(1, 6);
      windows = $urandom_range(2, 6);
      last_launch = 1'($urandom_range(1));
      log_pulses = 1;
      for (int w = 0; w < windows; w++) begin
        cfg_capture_t capture;
        capture = random_capture();
        capture.launch = w % 3 == 2 && $urandom_range(1) ? last_launch : !last_launch;
        last_launch = capture.launch;
        configure(capture);
        shift_burst(chain_len);
        if (capture.launch) begin
          int a;
          los_window(a, LOS_QUIET);
          launches.push_back(a);
          launch_unmasked.push_back(~capture.group_mask);
        end else begin
          capture_window();
          loc_trains++;
        end
      end
      shift_burst(chain_len);
      repeat (3) tick();
      foreach (launches[w])
      check_los_window(launches[w], launch_unmasked[w], chain_len, LOS_QUIET, 0);
      log_pulses = 0;
      pulse_log.delete();
      repeat ($urandom_range(0, 3)) tick();
    end
    $display("launch-on-capture trains %0d", loc_trains);
    if (loc_trains == 0) error("no launch-on-capture train between the launch-on-shift trains");
    report_los(20);
  endtask


  // staggered shift
  typedef struct packed {
    bit shift;
    bit capture;
  } request_t;

  localparam request_t IDLE = '{shift: 0, capture: 0};
  localparam request_t SHIFT = '{shift: 1, capture: 0};
  localparam request_t CAPTURE = '{shift: 0, capture: 1};
  localparam bit [NUM_GROUPS-1:0] PHASES[5] = '{4'h0, 4'h5, 4'hA, 4'h3, 4'hF};

  int unsigned phase_rounds;

  task automatic configure_phase(input bit [NUM_GROUPS-1:0] phase);
    ctrl_if.cfg.shift.phase = phase;
  endtask

  // Requests as the sequencer gives them, one per cycle, and a request of cycle k pulses at edge
  // k+2. From the last functional request three quiet cycles lead to the first shift. After a
  // window whose last shift is at edge a, train cycle t is at a+3+t and the next shift at a+T+5.
  function automatic void plan_slice(ref request_t plan[$], input int unsigned windows,
                                     input int unsigned chain_len, input int unsigned train);
    plan.delete();
    repeat (3) plan.push_back(IDLE);
    for (int w = 0; w < windows; w++) begin
      repeat (chain_len) plan.push_back(SHIFT);
      repeat (2) plan.push_back(IDLE);
      plan.push_back(CAPTURE);
      repeat (train + 1) plan.push_back(IDLE);
    end
    repeat (chain_len) plan.push_back(SHIFT);
    repeat (3) plan.push_back(IDLE);
  endfunction

  task automatic run_plan(const ref request_t plan[$], input int stop_at = -1);
    foreach (plan[i]) begin
      if (i == stop_at) break;
      occ_if.shift   = plan[i].shift;
      occ_if.capture = plan[i].capture;
      tick();
    end
    occ_if.shift   = 0;
    occ_if.capture = 0;
  endtask

  // the exit as the sequencer starts it: stop for two cycles, then the functional clock
  task automatic exit_session(input int unsigned func_cycles);
    occ_if.shift   = 0;
    occ_if.capture = 0;
    occ_if.stop    = 1;
    repeat (2) tick();
    occ_if.stop = 0;
    occ_if.func = 1;
    repeat (func_cycles) tick();
    occ_if.func = 0;
  endtask

  task automatic functional_gap();
    occ_if.func = 1;
    repeat ($urandom_range(2, 6)) tick();
    occ_if.func = 0;
  endtask

  task automatic clear_logs();
    log_pulses = 0;
    pulse_log.delete();
    fall_log.delete();
  endtask

  // every logged edge from first to last: the groups of rise pulse at the edge, the groups of fall
  // pulse half a period before it
  task automatic expect_kinds(input int first, input int last, input bit [NUM_GROUPS-1:0] rise,
                              input bit [NUM_GROUPS-1:0] fall, input string what);
    for (int e = first; e <= last; e++) begin
      if (!pulse_log.exists(e)) begin
        error($sformatf("%s: edge %0d was not observed", what, e));
      end else if (pulse_log[e] != rise || fall_log[e] != fall) begin
        error($sformatf(
              "%s: edge %0d rising %4b falling %4b, expected %4b and %4b",
              what,
              e,
              pulse_log[e],
              fall_log[e],
              rise,
              fall
              ));
      end
    end
  endtask

  function automatic cfg_capture_t loc_capture();
    cfg_capture_t capture;
    capture = random_capture();
    capture.launch = 0;
    return capture;
  endfunction

  // slices with every PHASE of the test list, shift pulses on the edge kind of each group
  task automatic test_phase_windows();
    for (int n = 0; n < 40; n++) begin
      request_t plan[$];
      bit [NUM_GROUPS-1:0] phase;
      int unsigned chain_len;
      int unsigned windows;
      int start;
      int a;
      phase = PHASES[n%5];
      configure_phase(phase);
      configure(loc_capture());
      chain_len = n < 5 ? 1 : $urandom_range(2, 12);
      windows = $urandom_range(1, 3);
      plan_slice(plan, windows, chain_len, train_length(ctrl_if.cfg.capture));
      log_pulses = 1;
      start = edge_count;
      run_plan(plan);
      functional_gap();
      repeat (3) tick();

      // window 0 from start+5 to a, nothing in the next two edges
      a = start + 4 + int'(chain_len);
      expect_kinds(start + 5, a, ~phase, phase, $sformatf("PHASE %1h window 0", phase));
      expect_kinds(a + 1, a + 2, '0, '0, $sformatf("PHASE %1h after window 0", phase));
      clear_logs();
      phase_rounds++;
    end
    for (int g = 0; g < NUM_GROUPS; g++)
    if (falling_pulses[g] == 0) error($sformatf("group %0d never pulsed on a falling edge", g));
  endtask

  // launch-on-capture trains after falling-phase shift, every capture shape
  task automatic test_phase_capture();
    for (int n = 0; n < 120; n++) begin
      request_t plan[$];
      bit [NUM_GROUPS-1:0] phase;
      cfg_capture_t capture;
      int unsigned chain_len;
      int unsigned train;
      int start;
      int a;
      phase = n < 60 ? 4'h5 : 4'($urandom_range(1, 15));
      capture = loc_capture();
      if (n % 3 == 0) capture.group_mask = ~phase & 4'($urandom_range(15));
      if (capture.group_mask == 4'hF) capture.group_mask = 4'h0;
      configure_phase(phase);
      configure(capture);
      train = train_length(capture);
      chain_len = $urandom_range(1, 8);
      plan_slice(plan, $urandom_range(1, 3), chain_len, train);
      log_pulses = 1;
      start = edge_count;
      run_plan(plan);
      functional_gap();
      repeat (3) tick();

      // the first train: rising pulses only, as the schedule of CFG_CAPTURE gives them
      a = start + 4 + int'(chain_len);
      expect_kinds(start + 5, a, ~phase, phase, $sformatf("PHASE %1h window 0", phase));
      expect_kinds(a + 1, a + 2, '0, '0, $sformatf("PHASE %1h before the train", phase));
      for (int t = 0; t < int'(train); t++) begin
        bit [NUM_GROUPS-1:0] groups;
        for (int g = 0; g < NUM_GROUPS; g++) groups[g] = train_pulse(capture, g, t);
        expect_kinds(a + 3 + t, a + 3 + t, groups, '0,
                     $sformatf("PHASE %1h train cycle %0d", phase, t));
      end
      expect_kinds(a + 3 + int'(train), a + int'(train) + 4, '0, '0,
                   $sformatf("PHASE %1h after the train", phase));
      expect_kinds(a + int'(train) + 5, a + int'(train) + 4 + int'(chain_len), ~phase, phase,
                   $sformatf("PHASE %1h window 1", phase));
      clear_logs();
      phase_rounds++;
    end
  endtask

  // An exit or abort with x0 at every edge of a slice part with PHASE = 0x5: the plan stops at
  // index i, so the stop strobe is sampled first at x0 = start + i + 1.
  task automatic test_phase_stop();
    for (int round = 0; round < 6; round++) begin
      request_t plan[$];
      bit [NUM_GROUPS-1:0] phase;
      int unsigned chain_len;
      phase = 4'h5;
      configure_phase(phase);
      configure(loc_capture());
      chain_len = round < 2 ? round + 1 : $urandom_range(3, 6);
      plan_slice(plan, 2, chain_len, train_length(ctrl_if.cfg.capture));
      for (int i = 3; i < plan.size(); i++) begin
        int start;
        int x0;
        bit due;
        due = plan[i-1].shift;
        log_pulses = 1;
        start = edge_count;
        run_plan(plan, i);
        exit_session(8);
        repeat (2) tick();
        x0 = start + i + 1;

        // a shift due at x0 still pulses, on the falling edge before it for groups 0 and 2
        if (due) expect_kinds(x0, x0, ~phase, phase, $sformatf("x0 at plan step %0d", i));
        expect_kinds(x0 + 1, x0 + 2, '0, '0, $sformatf("after x0 at plan step %0d", i));
        expect_kinds(x0 + 3, x0 + 10, '1, '0, $sformatf("exit clocks at plan step %0d", i));
        clear_logs();
        repeat (3) tick();
        phase_rounds++;
      end
    end
  endtask

  // a system reset of one to four cycles at every edge of the same slice parts, the request of
  // the first reset cycle still given; r is the first edge that samples rst
  task automatic test_phase_reset();
    for (int round = 0; round < 6; round++) begin
      request_t plan[$];
      bit [NUM_GROUPS-1:0] phase;
      int unsigned chain_len;
      phase = round % 2 ? 4'h5 : 4'($urandom_range(1, 15));
      configure_phase(phase);
      configure(loc_capture());
      chain_len = round < 2 ? round + 1 : $urandom_range(3, 6);
      plan_slice(plan, 2, chain_len, train_length(ctrl_if.cfg.capture));
      for (int i = 3; i < plan.size(); i++) begin
        int start;
        int r;
        int last_fall;
        int unsigned hold;
        hold = $urandom_range(1, 4);
        log_pulses = 1;
        start = edge_count;
        run_plan(plan, i);
        occ_if.shift = plan[i].shift;
        occ_if.capture = plan[i].capture;
        rst = 1;
        tick();
        idle_inputs();
        repeat (hold - 1) tick();
        rst = 0;
        occ_if.func = 1;
        repeat (8) tick();
        occ_if.func = 0;
        repeat (2) tick();
        r = start + i + 1;

        // no falling-edge pulse ends after r, and every group runs on rising edges from r+1
        last_fall = -1;
        for (int e = start; e <= r + int'(hold) + 8; e++)
        if (fall_log.exists(e) && fall_log[e] != '0) last_fall = e;
        if (last_fall > r)
          error($sformatf("falling-edge pulse ends at edge %0d after a reset sampled at %0d",
                          last_fall, r));
        if (last_fall >= 0)
          note("system reset at r, edges from the last falling-edge pulse to r", r - last_fall);
        expect_kinds(r + 1, r + int'(hold) + 8, '1, '0, $sformatf("reset at plan step %0d", i));
        clear_logs();
        repeat (3) tick();
        phase_rounds++;
      end
    end
  endtask

  // PHASE written while idle between slices, one to four quiet cycles after the last request
  // and three after a functional clock
  task automatic test_phase_change();
    int starts[$];
    int lengths[$];
    bit [NUM_GROUPS-1:0] phases[$];
    log_pulses = 1;
    for (int n = 0; n < 80; n++) begin
      request_t plan[$];
      bit [NUM_GROUPS-1:0] phase;
      int unsigned chain_len;
      phase = 4'($urandom_range(15));
      configure_phase(phase);
      if (n % 4 == 0) configure(loc_capture());
      chain_len = $urandom_range(1, 6);
      plan_slice(plan, $urandom_range(0, 2), chain_len, train_length(ctrl_if.cfg.capture));
      repeat (3) begin
        void'(plan.pop_front());
        void'(plan.pop_back());
      end
      repeat ($urandom_range(1, 4)) plan.push_back(IDLE);
      starts.push_back(edge_count);
      lengths.push_back(chain_len);
      phases.push_back(phase);
      run_plan(plan);
      if (n % 5 == 4) begin
        functional_gap();
        repeat (3) tick();
      end
      phase_rounds++;
    end
    repeat (3) tick();
    foreach (starts[n])
    expect_kinds(starts[n] + 2, starts[n] + 1 + lengths[n], ~phases[n], phases[n],
                 $sformatf("round %0d, PHASE %1h, first window", n, phases[n]));
    clear_logs();
    if (dropped_fall != 0 || dropped_rise != 0)
      error($sformatf("%0d falling and %0d rising pulses dropped", dropped_fall, dropped_rise));
  endtask

  // Requests and PHASE drawn every cycle, a shift also right after the functional clock or a
  // rising-phase shift, and PHASE changed inside shift bursts. Only the sequencer's rules for
  // capture strobes are kept. The pulses follow the model, and the monitors check every level.
  task automatic test_phase_interlock();
    int unsigned quiet;
    quiet = 0;
    for (int n = 0; n < 6000; n++) begin
      if (quiet == 0 && $urandom_range(7) == 0) configure_phase(4'($urandom_range(15)));
      occ_if.capture = 0;
      if (quiet > 0) begin
        // with every group on the falling edge a shift strobe during the train pulses nothing
        quiet--;
        occ_if.shift = ctrl_if.cfg.shift.phase == 4'hF && $urandom_range(1);
        occ_if.func  = 0;
        occ_if.stop  = $urandom_range(15) == 0;
      end else if (!occ_if.train_busy && $urandom_range(23) == 0) begin
        occ_if.shift = 0;
        occ_if.func = 0;
        occ_if.stop = 0;
        occ_if.capture = 1;
        quiet = train_length(ctrl_if.cfg.capture) + 2;
      end else begin
        occ_if.shift = $urandom_range(2) != 0;
        occ_if.stop  = $urandom_range(15) == 0;
        occ_if.func  = !occ_if.stop && $urandom_range(5) == 0;
      end
      if ($urandom_range(299) == 0) begin
        occ_if.capture = 0;
        reset_unit($urandom_range(1, 3));
        quiet = 0;
      end
      if (!occ_if.capture && !occ_if.train_busy && quiet == 0 && $urandom_range(49) == 0)
        configure(loc_capture());
      tick();
    end
    idle_inputs();
    $display("dropped pulses: %0d falling, %0d rising, falling shifts in a train %0d", dropped_fall,
             dropped_rise, blocked_fall);
    if (dropped_fall == 0) error("the interlock never dropped a falling-edge pulse");
    if (blocked_fall == 0) error("no falling-phase shift strobe during a capture train");
    if (dropped_rise != 0) error("a rising-edge pulse was dropped");
  endtask

  initial begin
    int unsigned seed;
    string base_name;
    errors = 0;
    compare_enable = 0;
    tester_running = 0;
    trains = 0;
    trains_busy_seen = 0;
    capture_marks = 0;
    tester_half = TST_HALF;
    tester_rises = 0;
    shift_mode = 0;
    shift_density = 50;
    occ_if.tst_shift = 0;
    stall_check = 0;
    reset_watch = 0;
    running_only = 0;
    log_pulses = 0;
    los_windows = 0;
    los_edges_checked = 0;
    los_capture_pulses = 0;
    phase_rounds = 0;
    dropped_fall = 0;
    dropped_rise = 0;
    blocked_fall = 0;
    train_busy_until = -1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "functional";
    base_name = test_of(test_name);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    tester_offset = 2000 + $urandom_range(sys_period - 4000) + sys_period * $urandom_range(1);
    ctrl_if.cfg = '0;
    ctrl_if.cfg.session = CFG_SESSION_RESET;
    ctrl_if.cfg.capture = CFG_CAPTURE_RESET;
    ctrl_if.cfg.qch = CFG_QCH_RESET;
    occ_if.ate_sel_tst = 0;
    idle_inputs();
    rst = 1;
    rst_tst_n = 0;
    repeat (3) tick();
    rst_tst_n = 1;
    rst = 0;
    repeat (3) tick();
    compare_enable = 1;

    case (base_name)
      "functional": test_functional();
      "shift": test_shift();
      "capture_together": test_capture(0);
      "capture_stagger": test_capture(1);
      "capture_sweep": test_capture_sweep();
      "stop": test_stop();
      "stop_shift": test_stop_shift();
      "reset": test_reset();
      "mux_switch": test_mux_switch();
      "tester_park": test_tester_park();
      "slow_tester": test_slow_tester();
      "random": test_random(1);
      "random_noreset": test_random(0);
      "tst_shift": test_tst_shift();
      "capture_switch": test_capture_switch();
      "abort_running": test_abort_running();
      "abort_parked": test_abort_parked();
      "cancel_sweep": test_cancel_sweep();
      "tester_reset": test_tester_reset();
      "end_sweep": test_end_sweep();
      "tester_pause": test_tester_pause();
      "reset_tester": test_reset_tester();
      "los_mask_sweep": test_los_mask_sweep();
      "capture_pulse": test_capture_pulse();
      "los_stop": test_los_stop();
      "los_back_to_back": test_los_back_to_back();
      "los_alternate": test_los_alternate();
      "phase_windows": test_phase_windows();
      "phase_capture": test_phase_capture();
      "phase_stop": test_phase_stop();
      "phase_reset": test_phase_reset();
      "phase_change": test_phase_change();
      "phase_interlock": test_phase_interlock();
      default: error($sformatf("unknown test %s", test_name));
    endcase

    idle_inputs();
    repeat (8) tick();
    if (occ_if.train_busy) error("train_busy high while idle");
    if (trains > 0 && trains_busy_seen == 0) error("train_busy never seen during a capture train");
    $display("compared pulses per group: %0d %0d %0d %0d, trains %0d", compared_pulses[0],
             compared_pulses[1], compared_pulses[2], compared_pulses[3], trains);
    if (compared_pulses[0] + compared_pulses[1] + compared_pulses[2] + compared_pulses[3] == 0)
      error("no pulse compared");
    $display("capture_pulse marks compared %0d", capture_marks);
    if (trains > 0 && capture_marks == 0) error("capture trains ran but no capture_pulse was seen");
    if (compared_fall_pulses.sum() > 0)
      $display(
          "falling-edge pulses compared per group: %0d %0d %0d %0d, rounds %0d",
          compared_fall_pulses[0],
          compared_fall_pulses[1],
          compared_fall_pulses[2],
          compared_fall_pulses[3],
          phase_rounds
      );
    if (test_name.substr(0, 5) == "phase_" && base_name != "phase_interlock" && phase_rounds == 0)
      error("no staggered-shift round run");
    $display("clk_sys high for %0d ps and low for %0d ps", sys_high, sys_low);
    if (mux_gap_min >= 0)
      $display("smallest gap between the two clocks in the mux: %0t ps", mux_gap_min);
    if (mux_gap_min >= 0 && mux_gap_min < 2 * sys_period)
      error("less than two clk_sys periods between the two clocks in the mux");
    foreach (stat_count[name])
    $display(
        "%s: min %0d max %0d edges over %0d", name, stat_min[name], stat_max[name], stat_count[name]
    );
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

  initial begin
    #(longint'(sys_period) * 400000);
    $display("error: cycle watchdog");
    $display("FAIL %s (cycle watchdog)", test_name);
    $finish;
  end

endmodule
