  function automatic session_cfg_t otp_cfg();
    session_cfg_t cfg;
    cfg = short_cfg();
    cfg.slices = 3;
    cfg.chain_len = 16;
    cfg.otp_retries = 2;
    cfg.pready_timeout = 8;
    cfg.otp_base = 32'h0000_2000;
    return cfg;
  endfunction

  function automatic int unsigned otp_word_of(session_cfg_t cfg, int unsigned slice, int unsigned word);
    return cfg.otp_base / 4 + slice * 256 + word;
  endfunction

  // session cut at the load of slice stop_slice by a record error
  task automatic check_cut_session(input session_cfg_t cfg, input int unsigned stop_slice, input string what);
    logic [31:0] value;
    longint x0;
    x0 = K_ENTER + stop_slice * longint'(slice_length(cfg));
    check_cycles(exit_end(cfg, x0), what);
    u_mon.verify_timeline(cfg, cfg.slices, x0, what);
    reg_read(A_ERR, value);
    check_eq(value[3:0], ERR_OTP, {what, ": ERR.CODE"});
    check_eq(value[8:4], stop_slice, {what, ": ERR.SLICE"});
    reg_read(A_FAIL_MAP, value);
    check_eq(value, compared_slices(cfg, 0, cfg.slices, x0), {what, ": FAIL_MAP"});
    expect_fault(2'b11, what);
  endtask

  task automatic run_cut(input session_cfg_t cfg, input int unsigned stop_slice, input string what);
    logic error;
    longint unsigned done_edge;
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    check(!error, {what, ": RUN refused"});
    wait_done(longint'(predict(cfg, cfg.slices)) + 10000);
    u_mon.disarm();
    check_cut_session(cfg, stop_slice, what);
  endtask

  task automatic t_otp_retry();
    session_cfg_t cfg;
    int unsigned seed_word;
    int unsigned final_word;
    logic [31:0] value;
    cfg = otp_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 12);
    u_otp.seed(77, 3);
    seed_word = otp_word_of(cfg, 1, 2);
    final_word = otp_word_of(cfg, 2, 9);
    u_otp.inject(seed_word, 1, u_otp.INJECT_SLVERR);
    u_otp.inject(final_word, 1, u_otp.INJECT_CORRUPT);
    run_session(cfg, OP_RUN, 0, 3, "otp retry");
    check_eq(u_otp.attempts_of(seed_word), 2, "slice 1 seed record read twice");
    check_eq(u_otp.attempts_of(final_word), 2, "slice 2 final record read twice");
    expect_err(ERR_NONE, "otp retry");
    reg_read(A_FAIL_MAP, value);
    check_eq(value, 32'h7, "otp retry: FAIL_MAP with zero goldens");
  endtask

  task automatic t_otp_fatal();
    session_cfg_t cfg;
    logic error;
    logic [31:0] value;
    logic [31:0] data[$];
    longint unsigned done_edge;
    int unsigned requests;
    int unsigned word;
    cfg = otp_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 13);

    // pslverr on every attempt of slice 2's seed record
    word = otp_word_of(cfg, 2, 0);
    for (int n = 1; n <= 3; n++) u_otp.inject(word, u_otp.attempts_of(word) + n, u_otp.INJECT_SLVERR);
    run_cut(cfg, 2, "pslverr on slice 2");

    // zero seed in slice 1, with a good crc
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    otp_record_set(cfg.otp_base, 1, 64'h0, tb_mask[1], tb_golden[1]);
    run_cut(cfg, 1, "zero seed in slice 1");
    otp_record_set(cfg.otp_base, 1, tb_seed[1], tb_mask[1], tb_golden[1]);

    // final record of the only slice corrupt: no quiesce
    cfg.mode = 0;
    apply_cfg(cfg);
    reg_write(A_FAULT, 32'h3);
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    clear_irq();
    word = otp_word_of(cfg, 5, 10);
    for (int n = 1; n <= 3; n++) u_otp.inject(word, u_otp.attempts_of(word) + n, u_otp.INJECT_CORRUPT);
    requests = u_qdev.requests;
    command(OP_RUN_SLICE, 5, error, done_edge);
    check(!error, "RUN_SLICE 5 refused");
    wait_done(5000);
    check_eq(u_qdev.requests, requests, "fetch error: no request");
    reg_read(A_ERR, value);
    check_eq(value[3:0], ERR_OTP, "fetch error: ERR.CODE");
    check_eq(value[8:4], 5, "fetch error: ERR.SLICE");
    reg_read(A_PREDICT, value);
    check_eq(value, 0, "fetch error: PREDICT");
    reg_read(A_CYCLES, value);
    check_eq(value, 0, "fetch error: CYCLES");
    expect_fault(2'b00, "fetch error in SLICE mode");
  endtask

  task automatic t_otp_pready();
    session_cfg_t cfg;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned start;
    int unsigned word;
    int unsigned holds;
    cfg = otp_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 14);

    // held in the first fetch
    word = otp_word_of(cfg, 0, 4);
    u_otp.inject(word, u_otp.attempts_of(word) + 1, u_otp.INJECT_HOLD, 0);
    holds = u_otp.holds_seen;
    command(OP_RUN, 0, error, done_edge);
    check(!error, "RUN refused");
    start = u_mon.edge_count;
    while (u_otp.holds_seen == holds && u_mon.edge_count - start < 5000) @(posedge clk_sys);
    check(u_otp.holds_seen != holds, "held transfer reached");
    repeat (cfg.pready_timeout + 6) @(posedge clk_sys);
    expect_err(ERR_OTP, "held pready in the fetch");
    expect_status((1 << ST_OTP_OPEN) | (1 << ST_READY), 1 << ST_OTP_OPEN, "held pready: OTP_OPEN");
    wait_done(1000);
    check(qreq_n, "held pready in the fetch: no request");
    command(OP_RUN, 0, error, done_edge);
    check(error, "RUN refused while the transfer is open");
    expect_err(ERR_OTP, "refused RUN leaves ERR");
    repeat (40) @(posedge clk_sys);
    u_otp.hold_release = 1;
    repeat (8) @(posedge clk_sys);
    expect_status((1 << ST_OTP_OPEN) | (1 << ST_READY), 1 << ST_READY, "transfer closed");
    clear_irq();
    run_session(cfg, OP_RUN, 0, 3, "after the held transfer");
    expect_err(ERR_NONE, "after the held transfer");

    // held in the prefetch of slice 1
    word = otp_word_of(cfg, 1, 9);
    u_otp.inject(word, u_otp.attempts_of(word) + 1, u_otp.INJECT_HOLD, 0);
    holds = u_otp.holds_seen;
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    start = u_mon.edge_count;
    while (u_otp.holds_seen == holds && u_mon.edge_count - start < 5000) @(posedge clk_sys);
    check(u_otp.holds_seen != holds, "held prefetch reached");
    repeat (cfg.pready_timeout + 6) @(posedge clk_sys);
    expect_status((1 << ST_BUSY) | (1 << ST_OTP_OPEN), (1 << ST_BUSY) | (1 << ST_OTP_OPEN), "held prefetch");
    expect_err(ERR_OTP, "held prefetch: ERR at once");
    wait_done(longint'(predict(cfg, 3)) + 1000);
    u_mon.disarm();
    check_cut_session(cfg, 1, "held prefetch");
    u_otp.hold_release = 1;
    repeat (8) @(posedge clk_sys);
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    run_session(cfg, OP_RUN, 0, 3, "after the held prefetch");
    expect_err(ERR_NONE, "after the held prefetch");
  endtask
