  // system reset alone, with a STATUS read and a RUN in the first cycle after it
  task automatic reset_and_probe(input session_cfg_t cfg, input string what, input int unsigned cycles = 5);
    logic error;
    logic [31:0] value;
    longint r;
    longint iso_off;
    longint test_off;
    longint rst_off;
    logic [15:0] earlier;
    longint iso_on;
    longint test_on;
    longint e1;
    system_reset(cycles);
    r = longint'(u_mon.edge_count) + 1;
    e1 = r - longint'(cycles);
    earlier = u_mon.at(e1 - 1);
    u_apb.transfer(1'b0, A_STATUS, '0, 4'h0, -2, value, error);
    $display("%s: STATUS 0x%08h read at edge r + %0d", what, value, u_apb.done_edge - r);
    check(!error, {what, ": STATUS read after reset"});
    check(u_apb.done_edge >= r + 2, {what, ": no completion before edge r + 2"});
    check_eq(value[11:8], 11, {what, ": PHASE LOCKOUT"});
    check(!value[ST_READY], {what, ": READY clear"});
    u_apb.transfer(1'b1, A_CMD, cmd_word(OP_RUN_SLICE, 1), 4'hF, 0, value, error);
    check(error, {what, ": RUN refused in the lockout"});
    wait_ready(200);
    u_mon.disarm();
    // the release is searched from edge e1 + 4, by which every output has its reset value
    test_off = u_mon.find(u_mon.T_TEST, 1'b0, e1 + 4);
    iso_off = u_mon.find(u_mon.T_ISO, 1'b0, e1 + 4);
    rst_off = u_mon.find(u_mon.T_RST, 1'b1, e1 + 4);
    check_eq(test_off - r, RESET_TEST_OFF, {what, ": test mode and bypass cleared at edge r + 10"});
    check_eq(u_mon.find(u_mon.T_BYPASS, 1'b0, e1 + 4) - r, RESET_TEST_OFF, {what, ": bypass cleared at edge r + 10"});
    check_eq(iso_off - r, RESET_ISO_OFF, {what, ": isolation cleared at edge r + 11"});
    check_eq(u_mon.find(u_mon.T_HOLD, 1'b0, e1 + 4) - r, RESET_ISO_OFF, {what, ": hold cleared at edge r + 11"});
    check_eq(rst_off - r, RESET_ISO_OFF + 16, {what, ": dom_rst_n set at edge r + 11 + 16"});

    // outputs released before the reset: test mode and bypass one edge after isolation
    if (earlier[u_mon.T_ISO] === 1'b0) begin
      iso_on = u_mon.find(u_mon.T_ISO, 1'b1, e1 - 1) - e1;
      test_on = u_mon.find(u_mon.T_TEST, 1'b1, e1 - 1) - e1;
      $display("%s: isolation set at reset edge %0d, test mode at %0d (first edge sampling low is 0)", what, iso_on,
               test_on);
      check(iso_on >= 0 && iso_on <= 2, {what, ": isolation set by the third edge sampling the reset"});
      check_eq(test_on, iso_on + 1, {what, ": test mode set one edge after isolation"});
      check_eq(u_mon.find(u_mon.T_BYPASS, 1'b1, e1 - 1) - e1, iso_on + 1, {what, ": bypass with test mode"});
    end
    reg_read(A_CFG_QCH, value);
    check_eq(value, 32'h0010_1003, {what, ": CFG_QCH back to its reset value"});
    expect_fault(2'b00, what);
  endtask

  task automatic t_reset_session();
    session_cfg_t cfg;
    logic error;
    longint unsigned done_edge;
    longint unsigned edge0;
    cfg = short_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 18);
    u_qdev.configure(4, 4, 4, 0);

    // in shift, and between launch and capture
    for (int variant = 0; variant < 2; variant++) begin
      apply_cfg(cfg);
      reg_write(A_IRQ_EN, 32'h1);
      u_mon.arm();
      command(OP_RUN, 0, error, done_edge);
      wait_accept(edge0, 10000);
      wait_edge(edge0 + (variant == 0 ? 60 : K_ENTER + cfg.chain_len + 3));
      reset_and_probe(cfg, $sformatf("reset in session variant %0d", variant));
    end

    // idle, with every output released
    u_mon.arm();
    repeat (10) @(posedge clk_sys);
    reset_and_probe(cfg, "reset while idle");
    check(u_mon.order_errors == 0 && u_mon.iso_falls > 0, "order checks ran without error");

    apply_cfg(cfg);
    reg_write(A_IRQ_EN, 32'h7);
    run_session(cfg, OP_RUN, 0, 2, "session after reset");
  endtask

  // resets of one and two cycles while idle, counted from the first edge that samples them
  task automatic t_reset_short();
    session_cfg_t cfg;
    cfg = short_cfg();
    start_test(cfg);
    for (int unsigned cycles = 1; cycles <= 2; cycles++) begin
      u_mon.arm();
      repeat (10) @(posedge clk_sys);
      reset_and_probe(cfg, $sformatf("reset of %0d while idle", cycles), cycles);
    end
    check(u_mon.order_errors == 0 && u_mon.iso_falls > 0, "order checks ran without error");
  endtask

  task automatic t_reset_handshake();
    session_cfg_t cfg;
    logic error;
    longint unsigned done_edge;
    cfg = short_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 19);

    // unanswered request, and the exit before the device releases
    for (int variant = 0; variant < 2; variant++) begin
      apply_cfg(cfg);
      reg_write(A_IRQ_EN, 32'h1);
      u_qdev.configure(4, 4, 4, 0);
      u_qdev.hold_answer = variant == 0;
      u_qdev.hold_exit = variant == 1;
      u_mon.arm();
      command(OP_RUN, 0, error, done_edge);
      if (variant == 0) begin
        while (qreq_n) @(posedge clk_sys);
        repeat (10) @(posedge clk_sys);
      end else begin
        while (!irq) @(posedge clk_sys);
        repeat (3) @(posedge clk_sys);
      end
      reset_and_probe(cfg, $sformatf("reset in handshake variant %0d", variant));
      u_qdev.hold_answer = 0;
      u_qdev.hold_exit = 0;
    end

    apply_cfg(cfg);
    reg_write(A_IRQ_EN, 32'h7);
    run_session(cfg, OP_RUN, 0, 2, "session after reset");
  endtask
