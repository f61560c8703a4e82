  // The sequencer's shift counter is held by a testbench force in window 0, so
  // the session cannot reach its exit and only the session watchdog ends it.
  logic [31:0] held_shift_count;

  task automatic t_watchdog();
    session_cfg_t cfg;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint natural_end;
    longint a;
    longint x0;
    longint last;
    longint inf_edge;
    logic [15:0] word;
    logic [9:0] want;
    int mismatches;
    cfg = short_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 30);
    natural_end = longint'(predict(cfg, cfg.slices));
    a = natural_end + 1;
    x0 = a + 2;
    last = exit_end(cfg, x0);

    reg_write(A_FAULT, 32'h3);
    clear_irq();
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    check(!error, "watchdog: RUN refused");
    reg_read(A_PREDICT, value);
    check_eq(value, natural_end, "watchdog: PREDICT at RUN");
    wait_accept(edge0, 10000);
    wait_edge(edge0 + K_ENTER + cfg.chain_len / 2);
    held_shift_count = 32'(u_dut.u_seq.shift_count);
    force u_dut.u_seq.shift_count = held_shift_count;
    $display("watchdog: shift_count held at %0d from edge %0d", held_shift_count, u_mon.edge_count - edge0);

    // past the abort edge the counter is of no further use to the session
    wait_edge(edge0 + x0 + 1);
    release u_dut.u_seq.shift_count;
    wait_done(20000);
    u_mon.disarm();

    check_cycles(last, "watchdog");
    expect_err(ERR_WATCHDOG, "watchdog");
    expect_fault(2'b10, "watchdog");
    expect_status((1 << ST_ABORTED) | (1 << ST_DONE) | (1 << ST_PASS),
                  (1 << ST_ABORTED) | (1 << ST_DONE), "watchdog");
    reg_read(A_IRQ_STATUS, value);
    check_eq(value[1:0], 2'b11, "watchdog: IRQ_STATUS DONE and ERR");

    // shifting up to the abort, then the exit of the abort path
    word = u_mon.at(edge0 + natural_end);
    check(word[u_mon.T_SE] === 1'b1, "watchdog: still shifting at edge PREDICT");
    check(word[u_mon.T_QREQ] === 1'b0, "watchdog: qreq_n low at edge PREDICT");
    word = u_mon.at(edge0 + x0 - 1);
    check(word[u_mon.T_SE] === 1'b1, "watchdog: dom_se high before x0 = PREDICT + 3");
    word = u_mon.at(edge0 + x0);
    check(word[u_mon.T_SE] === 1'b0, "watchdog: dom_se cleared at x0 = PREDICT + 3");
    mismatches = 0;
    for (longint e = x0 + 1; e <= last + 4; e++) begin
      word = u_mon.at(edge0 + e);
      want = u_mon.expected(cfg, cfg.slices, e, x0);
      if (word[9:0] !== want) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf("watchdog: edge %0d: ports %b, expected %b (test bypass hold iso rst_n se clk)", e,
                         word[9:0], want));
      end
    end
    check_eq(mismatches, 0, "watchdog: exit timeline after x0");
    check_eq(u_mon.find(u_mon.T_TEST, 1'b0, edge0 + x0) - longint'(edge0), x0 + EXIT_TEST_OFF,
             "watchdog: test mode cleared at x0 + 10");
    check_eq(u_mon.find(u_mon.T_ISO, 1'b0, edge0 + x0) - longint'(edge0), x0 + EXIT_ISO_OFF,
             "watchdog: isolation released at x0 + 11");
    check_eq(u_mon.find(u_mon.T_RST, 1'b1, edge0 + x0 + 2) - longint'(edge0), last,
             "watchdog: dom_rst_n set at E");
    inf_edge = u_mon.find(u_mon.T_INF, 1'b1, edge0) - longint'(edge0);
    $display("watchdog: fault_inf rose at edge %0d, abort edge %0d, E %0d", inf_edge, a, last);
    check(inf_edge >= natural_end && inf_edge <= last, "watchdog: fault_inf rises between PREDICT and E");

    // the next session runs normally
    reg_write(A_FAULT, 32'h3);
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    clear_irq();
    run_session(cfg, OP_RUN, 0, cfg.slices, "watchdog, next session");
    expect_err(ERR_NONE, "watchdog, next session");
  endtask
