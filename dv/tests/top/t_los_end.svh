  // one LOS slice of 16 patterns, C = 1 for QACTIVE and the system reset. The watchdog
  // needs C = 8, because its shift-counter hold has to fall inside a shift window.
  function automatic session_cfg_t los_end_cfg(int unsigned chain_len, bit wake_abort);
    session_cfg_t cfg;
    cfg = los_abort_cfg(1);
    cfg.chain_len = chain_len;
    cfg.wake_abort = wake_abort;
    return cfg;
  endfunction

  function automatic string los_offset_name(longint offset);
    return $sformatf("a%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  endfunction

  // Edge of the undisturbed timeline that edge e shows when shift window 0 of
  // the slice ran delay edges long. Every edge of window 0 before its launch
  // is the same shift, so edge 6 stands for all of them.
  function automatic longint los_end_map(session_cfg_t cfg, longint e, longint delay);
    if (delay == 0 || e <= K_ENTER) return e;
    if (e < K_ENTER + cfg.chain_len + delay) return K_ENTER + 1;
    return e - delay;
  endfunction

  // ports from edge first to last against the timeline with exit x0, window 0 delayed
  function automatic int los_end_ports(session_cfg_t cfg, longint first, longint last, longint x0, longint delay,
                                       string what);
    int mismatches;
    logic [15:0] word;
    logic [9:0] want;
    longint m;
    mismatches = 0;
    for (longint e = first; e <= last; e++) begin
      word = u_mon.at(longint'(u_mon.edge0) + e);
      m = los_end_map(cfg, e, delay);
      want = u_mon.expected(cfg, 1, m, x0 - delay);
      if (word[9:0] !== want || u_mon.fall_at(longint'(u_mon.edge0) + e) !== 4'h0
          || u_mon.tp_at(longint'(u_mon.edge0) + e) !== '0) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf("%s: edge %0d: ports %b, expected %b (test bypass hold iso rst_n se clk)", what, e,
                         word[9:0], want));
      end
    end
    check_eq(mismatches, 0, {what, ": ports edge by edge"});
    return mismatches;
  endfunction

  // An end through the abort path with abort edge a and exit x0, the session's
  // window 0 delay edges long. Returns the edge of the isolation release. The
  // golden of every synthetic record is 0, so a compared slice fails.
  task automatic los_end_abort_checks(input session_cfg_t cfg, input longint a, input longint x0, input longint delay,
                                      input string what, output longint release_edge);
    logic [31:0] value;
    logic [15:0] word;
    longint reset_edge;
    longint natural;
    natural = K_ENTER + longint'(slice_length(cfg)) + delay;
    release_edge = -1;
    if (x0 >= natural || a < 2) begin
      fail($sformatf("%s: abort at edge %0d, outside the owned slice", what, a));
      return;
    end
    check_cycles(exit_end(cfg, x0), what);
    void'(los_end_ports(cfg, -4, exit_end(cfg, x0) + 4, x0, delay, what));

    // windows and the exit seen at the ports
    u_mon.verify_windows(cfg, what);
    check_eq(u_mon.los_windows, los_windows_before(cfg, 1, x0 - delay), {what, ": LOS capture windows before x0"});
    check_eq(u_mon.los_exits, 1, {what, ": one exit"});
    check_eq(u_mon.los_exit_capture,
             los_windows_before(cfg, 1, x0 - delay + 1) - los_windows_before(cfg, 1, x0 - delay),
             {what, ": exit on a capture edge"});

    // the limit of an abort, from a to the domain reset and the isolation release
    reset_edge = u_mon.find(u_mon.T_RST, 1'b0, u_mon.edge0 + 3) - longint'(u_mon.edge0);
    release_edge = u_mon.find(u_mon.T_ISO, 1'b0, u_mon.edge0 + 3) - longint'(u_mon.edge0);
    check(reset_edge > a && reset_edge - a <= ABORT_LIMIT, {what, ": domain reset within 24 cycles of a"});
    check(release_edge > a && release_edge - a <= ABORT_LIMIT, {what, ": isolation release within 24 cycles of a"});
    for (longint e = reset_edge - 2; e < reset_edge; e++) begin
      word = u_mon.at(u_mon.edge0 + e);
      check(word[u_mon.T_SE] === 1'b0, $sformatf("%s: dom_se low at edge %0d before the domain reset", what, e));
    end

    expect_status((1 << ST_BUSY) | (1 << ST_DONE) | (1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_ABORTED)
                  | (1 << ST_WAKE_SEEN), (1 << ST_DONE) | (1 << ST_ABORTED)
                  | (32'(compared_slices(cfg, 0, 1, x0 - delay) != 0) << ST_FAIL), what);
    reg_read(A_FAIL_MAP, value);
    check_eq(value, compared_slices(cfg, 0, 1, x0 - delay), {what, ": FAIL_MAP of the compared slices"});
  endtask

  // the closing RUN_SLICE against the model
  task automatic los_end_model_run();
    string dir;
    logic [63:0] signature;
    if (!$value$plusargs("case=%s", dir)) begin
      fail("this test needs +case from the reference model");
      return;
    end
    los_case(dir, 1, signature);
    expect_err(ERR_NONE, {case_name(dir), " after the ends"});
  endtask

  function automatic void los_end_summary(string what, longint largest);
    $display("%s: largest cause to isolation release %0d cycles", what, largest);
    check_eq(u_mon.phase_errors, 0, "no dom_clk phase shorter than a clk_sys period");
    check(u_mon.order_errors == 0 && u_mon.iso_falls > 0, "order checks ran without error");
  endfunction

  // QACTIVE first sampled at edge k, so a = k + 1 and x0 = k + 3
  task automatic los_qactive_at(input session_cfg_t cfg, input longint launch, input longint offset,
                                input string what, inout longint largest);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint k;
    longint a;
    longint x0;
    longint release_edge;
    k = launch + offset - 3;
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    check(!error, {what, ": RUN refused"});
    wait_accept(edge0, 10000);
    wait_edge(edge0 + k - 1);
    u_qdev.set_active(1'b1);
    wait_done(longint'(predict(cfg, 1)) + 10000);
    repeat (4) @(posedge clk_sys);
    u_mon.disarm();
    u_qdev.set_active(1'b0);
    check_eq(u_mon.edge0, edge0, {what, ": edge 0 as planned"});
    check(u_mon.seen_active, {what, ": QACTIVE seen"});
    check_eq(longint'(u_mon.active_edge) - longint'(edge0), k, {what, ": QACTIVE first sampled at edge k"});
    a = k + 1;
    x0 = a + 2;
    los_end_abort_checks(cfg, a, x0, 0, what, release_edge);
    $display("%s: QACTIVE sampled at edge %0d, x0 = %s, isolation released %0d cycles after a, %0d after k", what,
             k, los_offset_name(x0 - launch), release_edge - a, release_edge - k);
    if (release_edge - a > largest) largest = release_edge - a;
    expect_err(ERR_NONE, what);
    expect_fault({1'b0, compared_slices(cfg, 0, 1, x0) != 0}, what);
    reg_read(A_IRQ_STATUS, value);
    check_eq(value[1:0], 2'b01, {what, ": IRQ_STATUS DONE without ERR"});
    repeat (4) @(posedge clk_sys);
  endtask

  // QACTIVE with WAKE_ABORT, x0 from a-2 to a+6 of LOS windows 5 and 15 at C = 1
  task automatic t_los_qactive();
    session_cfg_t cfg;
    longint launch;
    longint largest;
    int unsigned windows[2];
    cfg = los_end_cfg(1, 1);
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 131);
    u_qdev.configure(3, 3, 3, 0);
    windows = '{5, 15};
    largest = 0;
    foreach (windows[n]) begin
      launch = los_launch_edge(cfg, 0, windows[n]);
      for (longint offset = -2; offset <= 6; offset++)
        los_qactive_at(cfg, launch, offset, $sformatf("QACTIVE, window %0d x0 = %s", windows[n],
                                                      los_offset_name(offset)), largest);
    end
    los_end_summary("QACTIVE", largest);
    los_end_model_run();
  endtask

  // The watchdog fires at a = PREDICT + 1 of the RUN. The shift counter is held
  // by a testbench force in window 0 for about delay edges, so the session is
  // late by that much and window w is at its launch a + offset when the
  // watchdog's x0 = PREDICT + 3 comes. The delay is measured at the ports from
  // window 0's launch. Returns the offset reached, or a large value if none.
  task automatic los_watchdog_at(input session_cfg_t cfg, input longint launch, input longint hold_length,
                                 input string what, output longint offset, inout longint largest);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint natural_end;
    longint hold;
    longint delay;
    longint a;
    longint x0;
    longint release_edge;
    longint inf_edge;
    natural_end = longint'(predict(cfg, 1));
    a = natural_end + 1;
    x0 = a + 2;
    hold = K_ENTER + cfg.chain_len / 2;
    offset = 1000;
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    check(!error, {what, ": RUN refused"});
    reg_read(A_PREDICT, value);
    check_eq(value, natural_end, {what, ": PREDICT at RUN"});
    wait_accept(edge0, 10000);
    wait_edge(edge0 + hold);
    held_shift_count = 32'(u_dut.u_seq.shift_count);
    force u_dut.u_seq.shift_count = held_shift_count;
    wait_edge(edge0 + hold + hold_length);
    release u_dut.u_seq.shift_count;
    wait_done(natural_end + 10000);
    repeat (4) @(posedge clk_sys);
    u_mon.disarm();
    check_eq(u_mon.edge0, edge0, {what, ": edge 0 as planned"});

    delay = u_mon.find(u_mon.T_SE, 1'b0, edge0 + 4) - longint'(edge0) - (K_ENTER + cfg.chain_len);
    $display("%s: shift counter held for %0d edges, window 0 %0d edges late, x0 = %s", what, hold_length, delay,
             los_offset_name(x0 - delay - launch));
    if (delay <= 0 || x0 - delay < launch - 2) begin
      fail($sformatf("%s: window 0 %0d edges late, no LOS window at x0", what, delay));
      return;
    end
    offset = x0 - delay - launch;
    los_end_abort_checks(cfg, a, x0, delay, what, release_edge);
    $display("%s: watchdog at a = %0d, isolation released %0d cycles after a", what, a, release_edge - a);
    if (release_edge - a > largest) largest = release_edge - a;
    expect_err(ERR_WATCHDOG, what);
    expect_fault({1'b1, compared_slices(cfg, 0, 1, x0 - delay) != 0}, what);
    reg_read(A_IRQ_STATUS, value);
    check_eq(value[1:0], 2'b11, {what, ": IRQ_STATUS DONE and ERR"});
    inf_edge = u_mon.find(u_mon.T_INF, 1'b1, edge0) - longint'(edge0);
    check(inf_edge >= natural_end && inf_edge <= exit_end(cfg, x0), {what, ": fault_inf rises between PREDICT and E"});
  endtask

  // the watchdog with x0 from a-2 to a+6 of LOS windows 5 and 15 at C = 8
  task automatic t_los_watchdog();
    session_cfg_t cfg;
    longint launch;
    longint largest;
    longint hold_length;
    longint reached;
    int unsigned windows[2];
    bit hit[longint];
    string what;
    cfg = los_end_cfg(8, 0);
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 132);
    u_qdev.configure(3, 3, 3, 0);
    windows = '{5, 15};
    largest = 0;
    foreach (windows[n]) begin
      launch = los_launch_edge(cfg, 0, windows[n]);
      hit.delete();
      for (longint offset = -2; offset <= 6; offset++) begin
        hold_length = longint'(predict(cfg, 1)) + 3 - launch - offset;

        // the force takes effect on one side of the edge it follows, so a missed offset is tried again
        for (int attempt = 0; attempt < 3 && !hit.exists(offset); attempt++) begin
          what = $sformatf("watchdog, window %0d x0 = %s", windows[n], los_offset_name(offset));
          los_watchdog_at(cfg, launch, hold_length, what, reached, largest);
          if (reached >= -2 && reached <= 6) hit[reached] = 1;
          if (reached == 1000) break;
          hold_length += reached - offset;
        end
      end
      for (longint offset = -2; offset <= 6; offset++)
        check(hit.exists(offset), $sformatf("watchdog, window %0d: x0 = %s reached", windows[n],
                                            los_offset_name(offset)));
    end
    los_end_summary("watchdog", largest);
    reg_write(A_FAULT, 32'h3);
    los_end_model_run();
  endtask

  // System reset of the given length whose first edge sampling rst_sys_n low
  // is e1 = a + offset. Returns e1 to the isolation release.
  task automatic los_reset_at(input session_cfg_t cfg, input longint launch, input longint offset,
                              input int unsigned cycles, input string what, output longint release_from_e1);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint e1;
    longint r;
    longint rel;
    longint reset_low;
    int mismatches;
    logic [15:0] word;
    logic [15:0] following;
    logic [15:0] want;
    logic [15:0] mask;
    logic [63:0] misr;
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    check(!error, {what, ": RUN refused"});
    wait_accept(edge0, 10000);
    wait_edge(edge0 + launch + offset - 1);
    system_reset(cycles);
    r = longint'(u_mon.edge_count) + 1;
    e1 = r - cycles;
    u_apb.transfer(1'b0, A_STATUS, '0, 4'h0, -2, value, error);
    check(!error && u_apb.done_edge >= r + 2, {what, ": first STATUS read completes from r + 2"});
    check(value[11:8] == 11 && !value[ST_READY], $sformatf("%s: STATUS 0x%08h after the reset, expected LOCKOUT",
                                                           what, value));
    wait_ready(400);
    repeat (8) @(posedge clk_sys);
    u_mon.disarm();
    check_eq(e1 - longint'(edge0), launch + offset, {what, ": first edge sampling the reset"});

    // up to e1 - 2 the undisturbed slice. The sample of e1 - 1 is taken after
    // rst_sys_n fell, so from there on the reset values apply.
    void'(los_end_ports(cfg, -4, e1 - longint'(edge0) - 2, K_ENTER + longint'(slice_length(cfg)), 0,
                        {what, ", before the reset"}));
    mismatches = 0;
    for (longint e = e1 - 1; e <= r + RESET_ISO_OFF + 16 + 4; e++) begin
      word = u_mon.at(e);
      rel = e - e1;
      want = '0;
      mask = '0;
      mask[u_mon.T_QREQ] = 1'b1;
      want[u_mon.T_QREQ] = 1'b1;
      mask[u_mon.T_TEST] = 1'b1;
      mask[u_mon.T_BYPASS] = 1'b1;
      mask[u_mon.T_ISO] = 1'b1;
      mask[u_mon.T_HOLD] = 1'b1;
      want[u_mon.T_TEST] = e < r + RESET_TEST_OFF;
      want[u_mon.T_BYPASS] = e < r + RESET_TEST_OFF;
      want[u_mon.T_ISO] = e < r + RESET_ISO_OFF;
      want[u_mon.T_HOLD] = e < r + RESET_ISO_OFF;
      if (rel >= 2) begin
        mask |= (16'h1 << u_mon.T_SE) | (16'h1 << u_mon.T_RST) | (16'h1 << u_mon.T_DET) | (16'h1 << u_mon.T_INF)
            | (16'h1 << u_mon.T_IRQ);
        want[u_mon.T_RST] = e >= r + RESET_ISO_OFF + 16;
      end
      if (rel >= 3) begin
        mask[3:0] = 4'hF;
        want[3:0] = 4'hF;
      end
      if ((word & mask) !== want || (rel >= 2 && u_mon.tp_at(e) !== '0) || (rel >= 3 && u_mon.fall_at(e) !== 4'h0)) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf("%s: reset edge e1 %s %0d: ports %b, expected %b under %b (irq inf det qreq test bypass hold iso rst_n se clk)",
                         what, rel < 0 ? "-" : "+", rel < 0 ? -rel : rel, word[14:0], want[14:0], mask[14:0]));
      end
    end
    check_eq(mismatches, 0, {what, ": ports from e1 - 1 to r + 31"});
    reset_low = u_mon.find(u_mon.T_RST, 1'b0, e1 - 1) - e1;
    release_from_e1 = u_mon.find(u_mon.T_ISO, 1'b0, e1 - 1) - e1;
    word = u_mon.at(e1);
    following = u_mon.at(e1 + 1);
    $display("%s: se %b rst_n %b clk %b at e1, se %b rst_n %b clk %b at e1 + 1, clk %b at e1 + 2, domain reset from e1 + %0d, isolation released at e1 + %0d",
             what, word[u_mon.T_SE], word[u_mon.T_RST], word[3:0], following[u_mon.T_SE], following[u_mon.T_RST],
             following[3:0], u_mon.clocks_at(e1 + 2), reset_low, release_from_e1);

    // every register at its reset value, the lines low
    reg_read(A_STATUS, value);
    check_eq(value, 32'h0000_0040, {what, ": STATUS after the lockout"});
    reg_read(A_CFG_CAPTURE, value);
    check_eq(value, 32'h0000_2222, {what, ": CFG_CAPTURE back to its reset value"});
    reg_read(A_CFG_SESSION, value);
    check_eq(value, 32'h9604_0010, {what, ": CFG_SESSION back to its reset value"});
    reg_read(A_CFG_QCH, value);
    check_eq(value, 32'h0010_1003, {what, ": CFG_QCH back to its reset value"});
    reg_read(A_PREDICT, value);
    check_eq(value, 0, {what, ": PREDICT"});
    reg_read(A_CYCLES, value);
    check_eq(value, 0, {what, ": CYCLES"});
    reg_read(A_IRQ_STATUS, value);
    check_eq(value, 0, {what, ": IRQ_STATUS"});
    read_misr(misr);
    check_eq(misr, 0, {what, ": MISR"});
    expect_err(ERR_NONE, what);
    expect_fault(2'b00, what);
    check(!irq, {what, ": irq low"});

    apply_cfg(cfg);
    reg_write(A_IRQ_EN, 32'h1);
    u_qdev.configure(3, 3, 3, 0);
  endtask

  // a system reset of +los_reset_cycles at e1 from a-2 to a+6 of LOS windows 5 and 15 at C = 1
  task automatic t_los_sys_reset();
    session_cfg_t cfg;
    longint launch;
    longint largest;
    longint release_from_e1;
    int unsigned cycles;
    int unsigned windows[2];
    cycles = 0;
    void'($value$plusargs("los_reset_cycles=%d", cycles));
    cfg = los_end_cfg(1, 0);
    start_test(cfg);
    if (cycles == 0) begin
      fail("this test needs +los_reset_cycles");
      return;
    end
    otp_synthetic(cfg.otp_base, 133);
    u_qdev.configure(3, 3, 3, 0);
    windows = '{5, 15};
    largest = 0;
    foreach (windows[n]) begin
      launch = los_launch_edge(cfg, 0, windows[n]);
      for (longint offset = -2; offset <= 6; offset++) begin
        los_reset_at(cfg, launch, offset, cycles, $sformatf("reset of %0d, window %0d e1 = %s", cycles, windows[n],
                                                             los_offset_name(offset)), release_from_e1);
        if (release_from_e1 > largest) largest = release_from_e1;
      end
    end
    los_end_summary($sformatf("reset of %0d", cycles), largest);
    los_end_model_run();
  endtask
