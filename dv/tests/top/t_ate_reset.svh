  // system reset in each phase of an ATE session
  localparam int unsigned IN_START_WAIT = 0;
  localparam int unsigned IN_MASK = 1;
  localparam int unsigned IN_WARMUP = 2;
  localparam int unsigned IN_SHIFT_32 = 3;
  localparam int unsigned IN_SHIFT_24 = 4;
  localparam int unsigned IN_PARKED = 5;
  localparam int unsigned IN_PARKED_LATE = 6;
  localparam int unsigned IN_CAPTURE = 7;
  localparam int unsigned IN_PHASES = 8;

  // RESET_HOLD is back at its reset value 16 after a system reset
  localparam int RESET_RST_ON = RESET_ISO_OFF + 16;
  localparam int RESET_TRACE_END = RESET_RST_ON + 4;
  localparam logic [31:0] QCH_RESET = 32'h0010_1003;
  localparam logic [31:0] CAPTURE_RESET = 32'h0000_2222;
  localparam logic [15:0] COMP_STATUS_RESET = 16'h1700;
  localparam int unsigned SWITCH_ON_TESTER = 14;
  localparam int unsigned SWITCH_ON_SYS = 4;
  localparam int unsigned PARK_LATE = 1;

  // ate_so is 0 from the third tester edge after e1 + 1, or after a restart.
  // No latency is given for READY, so the test takes it within four edges of
  // dom_rst_n rising.
  localparam int unsigned TESTER_SETTLE = 3;
  localparam int READY_MARGIN = 4;

  string reset_phase_names[IN_PHASES] = '{
      "start-code wait",
      "mask load",
      "warm-up",
      "shift at 32 MHz",
      "shift at 24 MHz",
      "shift, clk_tst parked 24 cycles before",
      "shift, clk_tst parked 1 cycle before",
      "capture window between two pulses"
  };

  int unsigned reset_cases = 0;
  int unsigned reset_slowest_switch = 0;

  // first clk_sys edge after time t
  function automatic longint unsigned sys_edge_following(realtime t);
    return longint'($floor((t + real'(SYS_HALF)) / real'(SYS_PERIOD))) + 1;
  endfunction

  // qreq_n changes, to see that it rises once and without a glitch
  int unsigned qreq_changes;

  always @(qreq_n) qreq_changes++;

  // every dom_clk pulse is one whole high phase of clk_sys or of clk_tst
  bit clock_audit;
  int unsigned audit_errors;
  int unsigned audit_pulses[2];
  realtime audit_tester_last = -1.0;
  realtime audit_rise[4];
  realtime audit_fall[4];
  bit audit_from_tester[4];
  bit audit_prior_tester[4];
  bit audit_seen[4];

  function automatic void audit_fail(string message);
    audit_errors++;
    fail(message);
  endfunction

  for (genvar g = 0; g < 4; g++) begin : g_clock_audit
    always @(posedge dom_clk[g]) begin
      realtime now;
      realtime low;
      realtime least;
      bit on_sys;
      now = $realtime;
      audit_rise[g] = now;

      // the tester model stamps edge_time in the step that raises clk_tst
      #1;
      if (clock_audit) begin
        on_sys = longint'(now) % SYS_PERIOD == SYS_HALF;
        audit_prior_tester[g] = audit_from_tester[g];
        audit_from_tester[g] = !on_sys && u_ate.edge_time == now;
        if (!on_sys && !audit_from_tester[g])
          audit_fail($sformatf("dom_clk[%0d] rises at %0t, on no clk_sys or clk_tst edge", g, now));
        if (audit_from_tester[g]) audit_tester_last = now;
        if (audit_seen[g]) begin
          low = now - audit_fall[g];
          least = audit_from_tester[g] && audit_prior_tester[g] ? real'(u_ate.half) : real'(SYS_HALF);
          if (low < least) audit_fail($sformatf("dom_clk[%0d] low phase of %0t before %0t", g, low, now));
        end
      end
    end

    always @(negedge dom_clk[g]) begin
      realtime high;
      audit_fall[g] = $realtime;
      if (clock_audit && audit_rise[g] > 0) begin
        high = audit_fall[g] - audit_rise[g];
        if (high != (audit_from_tester[g] ? real'(u_ate.half) : real'(SYS_HALF)))
          audit_fail($sformatf("dom_clk[%0d] pulse of %0t from %0t, not one %s high phase", g, high, audit_rise[g],
                               audit_from_tester[g] ? "clk_tst" : "clk_sys"));
        else audit_pulses[audit_from_tester[g]]++;
        audit_seen[g] = 1;
      end
    end
  end

  // ate_so as registered at the tester edge before, read in the middle of the cycle
  bit so_watch;
  int unsigned so_busy;
  realtime so_last_busy = -1.0;

  realtime tester_rises[$];

  always @(posedge clk_tst) begin
    tester_rises.push_back($realtime);
    if (tester_rises.size() > 64) void'(tester_rises.pop_front());
  end

  // third tester rise after time t, or -1
  function automatic realtime third_tester_rise(realtime t);
    int unsigned count;
    count = 0;
    foreach (tester_rises[n]) begin
      if (tester_rises[n] > t) count++;
      if (count == 3) return tester_rises[n];
    end
    return -1.0;
  endfunction

  always @(negedge clk_tst) begin
    if (ate_so != 0) begin
      so_last_busy = $realtime;
      if (so_watch) so_busy++;
    end
  end

  // Ports from the edge before the reset to r + 31, each as held a quarter
  // period after its edge. The device is reset with rst_sys_n, so qaccept_n is
  // high from the first edge of the reset. qreq_n is high from the fall of
  // rst_sys_n on, so also after edge e1 - 1 when the reset falls before that
  // sample. From the third edge dom_se is low, dom_rst_n low up to r + 27,
  // test mode and bypass set up to r + 10, isolation and hold up to r + 11, and
  // no fault line or irq is set. dom_clk pulses at every edge from due on.
  function automatic int reset_trace(longint e1, longint r, longint due, bit capture, string what);
    int mismatches;
    logic [15:0] word;
    logic [3:0] clocks;
    realtime sample;
    bit bad;
    mismatches = 0;

    // the session still owned the domain in the cycle before the reset fell
    word = u_mon.at(e1 - 2);
    if (word[u_mon.T_QREQ] !== 1'b0) begin
      mismatches++;
      fail($sformatf("%s: qreq_n %b after edge e1 - 2, the session did not own the domain", what,
                     word[u_mon.T_QREQ]));
    end

    for (longint e = e1 - 1; e <= r + RESET_TRACE_END; e++) begin
      word = u_mon.at(e);
      clocks = u_mon.clocks_at(e);
      bad = 0;
      if (e == e1 - 1) begin
        bad = !word[u_mon.T_RST] || !word[u_mon.T_ISO] || !word[u_mon.T_HOLD] || !word[u_mon.T_TEST]
            || !word[u_mon.T_BYPASS] || word[u_mon.T_QACCEPT] || word[u_mon.T_SE] == capture
            || (capture && clocks != 4'hF);

        // a fall within a picosecond of the sample can be seen either way
        sample = sys_edge_time(e) + real'(SYS_HALF / 2);
        if (u_mon.reset_fall < sample - 1.0) bad |= !word[u_mon.T_QREQ];
        else if (u_mon.reset_fall > sample + 1.0) bad |= word[u_mon.T_QREQ];
      end else if (e < e1 + 2) begin
        bad = !word[u_mon.T_QREQ];
      end else begin
        bad = !word[u_mon.T_QREQ] || word[u_mon.T_SE] || word[u_mon.T_RST] != (e >= r + RESET_RST_ON)
            || word[u_mon.T_ISO] != (e < r + RESET_ISO_OFF) || word[u_mon.T_HOLD] != (e < r + RESET_ISO_OFF)
            || word[u_mon.T_TEST] != (e < r + RESET_TEST_OFF) || word[u_mon.T_BYPASS] != (e < r + RESET_TEST_OFF)
            || word[u_mon.T_DET] || word[u_mon.T_INF] || word[u_mon.T_IRQ] || !word[u_mon.T_QACCEPT];
      end
      if (e == e1 && !word[u_mon.T_QACCEPT]) bad = 1;
      if (e >= due && clocks != 4'hF) bad = 1;
      if (bad) begin
        mismatches++;
        if (mismatches <= 6)
          fail($sformatf("%s: edge e1 %s %0d (r %s %0d): qreq_n %b qaccept_n %b test %b bypass %b hold %b iso %b rst_n %b se %b clk %b det %b inf %b irq %b",
                         what, e >= e1 ? "+" : "-", e >= e1 ? e - e1 : e1 - e, e >= r ? "+" : "-",
                         e >= r ? e - r : r - e, word[u_mon.T_QREQ], word[u_mon.T_QACCEPT], word[u_mon.T_TEST],
                         word[u_mon.T_BYPASS], word[u_mon.T_HOLD], word[u_mon.T_ISO], word[u_mon.T_RST],
                         word[u_mon.T_SE], clocks, word[u_mon.T_DET], word[u_mon.T_INF], word[u_mon.T_IRQ]));
      end
    end
    tb_log::checks++;
    if (mismatches > 6) fail($sformatf("%s: %0d edges off the reset rules in all", what, mismatches));
    return mismatches;
  endfunction

  // first edge from which dom_clk pulses at every edge up to r + 31
  function automatic longint free_running_from(longint e1, longint r);
    longint first;
    first = r + RESET_TRACE_END + 1;
    while (first > e1 && u_mon.clocks_at(first - 1) == 4'hF) first--;
    return first;
  endfunction

  bit reset_case_request;
  session_cfg_t reset_case_cfg;
  ate_frame_t reset_case_frame;
  int unsigned reset_case_phase;
  int unsigned reset_case_length;

  task automatic reset_case(input session_cfg_t cfg, input ate_frame_t frame, input int unsigned phase,
                            input int unsigned length);
    wait (!reset_case_request);
    reset_case_cfg = cfg;
    reset_case_frame = frame;
    reset_case_phase = phase;
    reset_case_length = length;
    reset_case_request = 1;
    wait (!reset_case_request);
  endtask

  initial begin
    forever begin
      wait (reset_case_request);
      reset_case_body(reset_case_cfg, reset_case_frame, reset_case_phase, reset_case_length);
      reset_case_request = 0;
    end
  end

  // one ATE session cut by a system reset of length clk_sys cycles in phase,
  // then a RUN_SLICE of the model case and a new ATE session of the model case
  task automatic reset_case_body(input session_cfg_t cfg, input ate_frame_t frame, input int unsigned phase,
                                 input int unsigned length);
    string what;
    bit entered;
    bit ok;
    bit parked;
    int unsigned target;
    int unsigned line;
    int unsigned requests;
    int unsigned errors_before;
    int unsigned tester_pulses;
    int unsigned changes;
    int unsigned shifts;
    int unsigned stops[$];
    longint unsigned e1;
    longint unsigned r;
    longint unsigned due;
    longint unsigned tester_edge;
    longint ready_edge;
    longint free_from;
    realtime last_tester;
    realtime settled;
    logic [31:0] value;
    logic [15:0] comp;
    logic error;
    logic [11:0] cleared[6];

    what = $sformatf("reset of %0d in the %s", length, reset_phase_names[phase]);
    parked = phase == IN_PARKED || phase == IN_PARKED_LATE;
    errors_before = audit_errors;
    apply_cfg(cfg);
    reg_write(A_IRQ_EN, 32'h1);
    u_ate.half = phase == IN_SHIFT_24 ? TST_HALF_24 : TST_HALF;
    u_ate.start_clock();
    u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 900 + 16 * length + phase);
    ate_begin(frame_word(frame, 1, 0), what, entered);
    if (!entered) return;
    requests = u_qdev.requests;

    // reach the phase
    case (phase)
      IN_START_WAIT: target = 0;
      IN_MASK: target = mask_line(frame, 2, 1);
      IN_WARMUP: target = warmup_line(frame, 2, 1);
      IN_CAPTURE: target = shift_line(frame, 2, frame.chain_len - 1);
      default: target = shift_line(frame, 2, 2);
    endcase
    if (phase == IN_START_WAIT) begin
      repeat (8) @(posedge clk_tst);
    end else begin
      u_ate.send();
      wait (u_ate.position >= target);
    end

    // the reset falls after the launch pulse at a + 3 of the train
    if (phase == IN_CAPTURE) begin
      @(negedge dom_se);
      repeat (3) @(posedge clk_sys);
    end
    if (parked) begin
      u_ate.stop_clock();
      repeat (phase == IN_PARKED ? PARK_BEFORE : PARK_LATE) @(posedge clk_sys);
    end

    // the reset, a STATUS read in its first cycle and a RUN_SLICE in the lockout
    line = u_ate.position;
    tester_pulses = audit_pulses[1];
    changes = qreq_changes;
    fork
      begin
        @(negedge rst_sys_n);
        #1;
        check(qreq_n === 1'b1, {what, ": qreq_n high as soon as rst_sys_n is low"});
      end
    join_none
    system_reset(length);
    r = u_mon.edge_count + 1;
    e1 = r - length;
    last_tester = u_ate.edge_time;
    u_apb.transfer(1'b0, A_STATUS, '0, 4'h0, -2, value, error);
    check(!error && u_apb.done_edge >= r + 2, {what, ": first STATUS read completes from edge r + 2"});
    check(value[11:8] == PHASE_LOCKOUT && !value[ST_READY], $sformatf("%s: STATUS 0x%08h at r + %0d, expected LOCKOUT",
                                                                    what, value, u_apb.done_edge - r));
    u_apb.transfer(1'b1, A_CMD, cmd_word(OP_RUN_SLICE, 7), 4'hF, 0, value, error);
    check(error, {what, ": RUN_SLICE refused in the lockout"});
    ready_edge = -1;
    while (ready_edge < 0 && u_apb.done_edge < r + RESET_RST_ON + 40) begin
      u_apb.transfer(1'b0, A_STATUS, '0, 4'h0, 0, value, error);
      if (!error && value[ST_READY]) ready_edge = u_apb.done_edge;
    end
    check(ready_edge > longint'(r) + RESET_RST_ON, $sformatf("%s: READY at r + %0d, not before dom_rst_n is set at r + %0d", what,
                                                   ready_edge - longint'(r), RESET_RST_ON));
    check(ready_edge >= 0 && ready_edge <= longint'(r) + RESET_RST_ON + READY_MARGIN,
          $sformatf("%s: READY at r + %0d, within %0d edges of dom_rst_n", what, ready_edge - longint'(r),
                    READY_MARGIN));
    wait_edge(r + RESET_TRACE_END + 1);
    check_eq(qreq_changes - changes, 1, {what, ": qreq_n changes from the reset to r + 31"});

    // ate_so from the third tester edge after e1 + 1 while clk_tst runs
    if (!parked) begin
      settled = third_tester_rise(sys_edge_time(e1 + 1));
      check(settled > 0, {what, ": three tester edges after edge e1 + 1"});
      check(so_last_busy < settled, $sformatf("%s: ate_so not 0 at %.1f clk_sys cycles after edge e1, after the third tester edge from e1 + 1",
                                              what, (so_last_busy - sys_edge_time(e1)) / real'(SYS_PERIOD)));
    end

    // dom_clk on clk_sys: the fourth edge with the mux on clk_sys, the
    // fourteenth with clk_tst running, r + 8 of the last tester rise when parked
    if (phase == IN_CAPTURE) begin
      due = e1 + SWITCH_ON_SYS - 1;
    end else if (parked) begin
      tester_edge = sys_edge_following(last_tester);
      due = tester_edge + 8 > e1 + SWITCH_ON_SYS - 1 ? tester_edge + 8 : e1 + SWITCH_ON_SYS - 1;
    end else begin
      due = e1 + SWITCH_ON_TESTER - 1;
    end
    void'(reset_trace(e1, r, due, phase == IN_CAPTURE, what));
    free_from = free_running_from(e1, r);
    tester_pulses = audit_pulses[1] - tester_pulses;
    $display("%s: e1 at edge %0d, stream line %0d, r = e1 + %0d, dom_clk on clk_sys from reset edge %0d (due %0d), %0d tester pulses after the reset, READY at r + %0d",
             what, e1, line, length, free_from - longint'(e1) + 1, due - e1 + 1, tester_pulses, ready_edge - longint'(r));
    if (free_from - longint'(e1) + 1 > reset_slowest_switch) reset_slowest_switch = free_from - longint'(e1) + 1;
    check(audit_tester_last < sys_edge_time(due), {what, ": no tester pulse on dom_clk once due on clk_sys"});

    // the framer: ate_so stays 0 and a start code starts nothing
    if (parked) u_ate.start_clock();
    u_ate.cancel();
    repeat (TESTER_SETTLE) @(posedge clk_tst);
    so_busy = 0;
    so_watch = 1;
    u_ate.random_stream(frame_period(frame) * 2, 950 + phase);
    u_ate.send();
    u_ate.wait_stream_done();
    so_watch = 0;
    shifts = 0;
    foreach (u_ate.pulses[n]) shifts += u_ate.pulses[n] != 0;
    check_eq(so_busy, 0, {what, ": tester edges with ate_so not 0 after the session ended"});
    check_eq(shifts, 0, {what, ": dom_clk pulses at tester edges after a start code"});
    if (so_last_busy > sys_edge_time(e1))
      $display("%s: last ate_so not 0 at %.1f clk_sys cycles after edge e1", what,
               (so_last_busy - sys_edge_time(e1)) / real'(SYS_PERIOD));
    u_ate.cancel();

    // registers at their reset values, COMP_STATUS also through the TAP
    comp_status_tap(comp);
    check_eq(comp, COMP_STATUS_RESET, {what, ": COMP_STATUS through the TAP"});
    comp_status_apb(comp);
    check_eq(comp, COMP_STATUS_RESET, {what, ": COMP_STATUS"});
    reg_read(A_STATUS, value);
    check_eq(value, 32'h0000_0040, {what, ": STATUS after the lockout"});
    cleared = '{A_PREDICT, A_CYCLES, A_FAIL_MAP, A_ERR, A_FAULT, A_IRQ_STATUS};
    foreach (cleared[n]) begin
      reg_read(cleared[n], value);
      check_eq(value, 0, $sformatf("%s: register 0x%03h after the reset", what, cleared[n]));
    end
    reg_read(A_CFG_QCH, value);
    check_eq(value, QCH_RESET, {what, ": CFG_QCH"});
    reg_read(A_CFG_CAPTURE, value);
    check_eq(value, CAPTURE_RESET, {what, ": CFG_CAPTURE"});
    check_eq(u_qdev.requests, requests, {what, ": no quiesce after the reset"});
    ate_clocks_set(0);
    u_mon.disarm();

    // a RUN_SLICE and a new ATE session
    u_ate.half = TST_HALF;
    reg_write(A_IRQ_EN, 32'h1);
    lbist_after({what, ": RUN_SLICE after"});
    ate_case_setup(ok);
    if (ok) ate_case_session(stops, {what, ": ATE session after"});
    check_eq(audit_errors, errors_before, {what, ": dom_clk pulses and low phases"});
    reset_cases++;
  endtask

  // After a failed case a session can still hang in PHASE ATE and the framer
  // keep its state, so the next case starts from an ABORT and a tester reset.
  task automatic reset_case_recover();
    logic [31:0] status;
    logic error;
    longint unsigned done_edge;
    $display("%s: recovering after a failed case", test_name);
    u_ate.cancel();
    u_ate.half = TST_HALF;
    u_ate.start_clock();
    reg_read(A_STATUS, status);
    if (status[ST_BUSY]) begin
      command(OP_ABORT, 0, error, done_edge);
      wait_idle(2000);
    end
    ate_clocks_set(0);
    #(TST_HALF / 2);
    rst_tst_n = 1'b0;
    repeat (4) @(posedge clk_tst);
    rst_tst_n = 1'b1;
    repeat (8) @(posedge clk_tst);
    reg_write(A_FAULT, 32'h3);
    clear_irq();
  endtask

  // every phase for one reset length
  task automatic ate_sys_reset_sweep(input int unsigned length);
    session_cfg_t cfg;
    ate_frame_t frame;
    int unsigned errors;
    cfg = default_cfg();
    cfg.pulses = '{3, 3, 3, 3};
    cfg.reset_hold = 5;
    start_test(cfg);
    u_jtag.idle(2);
    frame = small_frame(cfg);
    @(negedge clk_sys);
    #1;
    clock_audit = 1;
    errors = tb_log::errors;
    for (int unsigned phase = 0; phase < IN_PHASES; phase++) begin
      if (tb_log::errors != errors) reset_case_recover();
      errors = tb_log::errors;
      reset_case(cfg, frame, phase, length);
    end
    $display("%s: %0d cases, dom_clk on clk_sys by reset edge %0d at the latest, %0d clk_sys and %0d clk_tst pulses audited",
             test_name, reset_cases, reset_slowest_switch, audit_pulses[0], audit_pulses[1]);
    $display("%s: order checks: %0d isolation rises, %0d isolation releases, %0d errors", test_name, u_mon.iso_rises,
             u_mon.iso_falls, u_mon.order_errors);
    check_eq(reset_cases, IN_PHASES, {test_name, ": every phase ran"});
    check(audit_pulses[0] > 0 && audit_pulses[1] > 0, {test_name, ": pulses of both clocks audited"});
    check(u_mon.iso_falls >= 3 * IN_PHASES, {test_name, ": order checks ran"});
  endtask

  task automatic t_ate_sys_reset_1();
    ate_sys_reset_sweep(1);
  endtask

  task automatic t_ate_sys_reset_2();
    ate_sys_reset_sweep(2);
  endtask

  task automatic t_ate_sys_reset_20();
    ate_sys_reset_sweep(20);
  endtask
