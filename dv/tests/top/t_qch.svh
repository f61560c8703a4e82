  task automatic t_qch_deny_retry();
    session_cfg_t cfg;
    logic [31:0] value;
    cfg = short_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 8);
    for (int denials = 1; denials <= 3; denials++) begin
      u_qdev.configure(2 + denials, 4, 2 * denials, denials);
      clear_irq();
      run_session(cfg, OP_RUN, 0, 2, $sformatf("%0d denials", denials));
      check_eq(u_qdev.requests, denials + 1, $sformatf("%0d denials: requests", denials));
      expect_err(ERR_NONE, $sformatf("%0d denials", denials));
      reg_read(A_FAULT, value);
      check_eq(value[FAULT_INF], 0, $sformatf("%0d denials: FAULT.INF", denials));
    end
  endtask

  task automatic t_qch_deny_all();
    session_cfg_t cfg;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned deny_fall;
    longint unsigned done_seen;
    cfg = short_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 9);
    for (int mode = 0; mode < 2; mode++) begin
      cfg.mode = mode;
      cfg.qch_retries = mode == 0 ? 1 : 3;
      apply_cfg(cfg);
      reg_write(A_FAULT, 32'h3);
      clear_irq();
      u_qdev.configure(3, 3, 20, 100);
      command(OP_RUN, 0, error, done_edge);
      check(!error, "RUN refused");

      // the session ends once the last qdeny has fallen
      while (!(u_qdev.denied == cfg.qch_retries + 1 && !qdeny)) @(posedge clk_sys);
      deny_fall = u_mon.edge_count;
      while (!irq) @(posedge clk_sys);
      done_seen = u_mon.edge_count;
      $display("mode %0d: irq %0d cycles after qdeny fell", mode, done_seen - deny_fall);
      check(done_seen > deny_fall, "session ends after qdeny falls");
      wait_done(1000);
      check_eq(u_qdev.requests, cfg.qch_retries + 1, $sformatf("mode %0d: requests", mode));
      expect_err(ERR_DENIED, $sformatf("mode %0d", mode));
      expect_fault(mode == 1 ? 2'b10 : 2'b00, $sformatf("mode %0d denied", mode));
      reg_read(A_PREDICT, value);
      check_eq(value, 0, "denied: PREDICT");
      reg_read(A_CYCLES, value);
      check_eq(value, 0, "denied: CYCLES");
      expect_status((1 << ST_PASS) | (1 << ST_DONE), 1 << ST_DONE, "denied");
    end
  endtask

  task automatic t_qch_timeouts();
    session_cfg_t cfg;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned fall;
    cfg = short_cfg();
    cfg.qtimeout = 40;
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 10);

    // entry timeout, then accept
    u_qdev.configure(3, 3, 3, 0);
    u_qdev.hold_answer = 1;
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    while (qreq_n) @(posedge clk_sys);
    fall = u_mon.edge_count;
    repeat (60) @(posedge clk_sys);
    expect_err(ERR_QTIMEOUT, "entry timeout");
    expect_fault(2'b10, "entry timeout");
    reg_read(A_PREDICT, value);
    check_eq(value, 2, "entry timeout: PREDICT");
    check(!qreq_n, "entry timeout: qreq_n held low");
    u_qdev.hold_answer = 0;
    wait_done(2000);
    u_mon.disarm();
    check_cycles(2, "entry timeout, accepted");
    check(u_mon.find(u_mon.T_TEST, 1'b1, u_mon.trace_start) < 0, "entry timeout: domain outputs unchanged");

    // entry timeout, then deny: no retry
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    u_qdev.configure(3, 3, 3, 1);
    u_qdev.hold_answer = 1;
    command(OP_RUN, 0, error, done_edge);
    while (qreq_n) @(posedge clk_sys);
    repeat (60) @(posedge clk_sys);
    u_qdev.hold_answer = 0;
    wait_done(2000);
    check_eq(u_qdev.requests, 1, "entry timeout, denied: requests");
    expect_err(ERR_QTIMEOUT, "entry timeout, denied");
    reg_read(A_PREDICT, value);
    $display("entry timeout, denied: PREDICT %0d", value);
    reg_read(A_CYCLES, done_edge);
    check_eq(done_edge, value, "entry timeout, denied: CYCLES vs PREDICT");

    // exit timeout
    reg_write(A_FAULT, 32'h3);
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    clear_irq();
    u_qdev.configure(3, 3, 3, 0);
    u_qdev.hold_exit = 1;
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    while (!irq) @(posedge clk_sys);
    u_mon.disarm();
    expect_status((1 << ST_BUSY) | 32'hF00, (1 << ST_BUSY) | (9 << 8), "exit wait");
    repeat (60) @(posedge clk_sys);
    expect_err(ERR_QTIMEOUT, "exit timeout");
    reg_read(A_FAULT, value);
    check(value[FAULT_INF] && fault_inf, "exit timeout: FAULT.INF and fault_inf");
    expect_status(1 << ST_BUSY, 1 << ST_BUSY, "exit timeout: still busy");
    u_qdev.hold_exit = 0;
    wait_done(1000);
    check_cycles(longint'(predict(cfg, 2)), "exit timeout");
  endtask

  task automatic t_qch_wake();
    session_cfg_t cfg;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint k;
    longint a;
    longint x0;
    cfg = short_cfg();
    cfg.wake_abort = 1;
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 11);
    u_qdev.configure(3, 3, 3, 0);

    // qactive during shift, in capture and with the accept
    for (int variant = 0; variant < 3; variant++) begin
      clear_irq();
      u_mon.arm();
      u_qdev.active_with_accept = variant == 2;
      command(OP_RUN, 0, error, done_edge);
      if (variant < 2) begin
        wait_accept(edge0, 10000);
        wait_edge(edge0 + (variant == 0 ? 40 : K_ENTER + cfg.chain_len + 3));
        u_qdev.set_active(1'b1);
      end
      wait_done(10000);
      u_mon.disarm();
      u_qdev.active_with_accept = 0;
      u_qdev.set_active(1'b0);
      k = longint'(u_mon.active_edge) - longint'(u_mon.edge0);
      a = k + 1 > 2 ? k + 1 : 2;
      x0 = a + 2;
      $display("wake variant %0d: qactive sampled at edge %0d, abort edge %0d", variant, k, a);
      check(u_mon.seen_active, "qactive seen");
      check_cycles(exit_end(cfg, x0), $sformatf("wake variant %0d", variant));
      u_mon.verify_timeline(cfg, 2, x0, $sformatf("wake variant %0d", variant));
      expect_status(1 << ST_ABORTED, 1 << ST_ABORTED, "wake abort");
      repeat (10) @(posedge clk_sys);
    end

    // without wake_abort only WAKE_SEEN
    cfg.wake_abort = 0;
    apply_cfg(cfg);
    clear_irq();
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    wait_accept(edge0, 10000);
    wait_edge(edge0 + 50);
    u_qdev.set_active(1'b1);
    wait_done(10000);
    u_mon.disarm();
    u_qdev.set_active(1'b0);
    check_cycles(longint'(predict(cfg, 2)), "wake seen");
    expect_status((1 << ST_ABORTED) | (1 << ST_WAKE_SEEN), 1 << ST_WAKE_SEEN, "wake seen");
  endtask
