  function automatic session_cfg_t short_cfg();
    session_cfg_t cfg;
    cfg = default_cfg();
    cfg.mode = 1;
    cfg.slices = 2;
    cfg.pats = 16;
    cfg.chain_len = 8;
    cfg.otp_retries = 0;
    cfg.pready_timeout = 8;
    return cfg;
  endfunction

  // abort write started so that it completes near edge target of the session
  task automatic abort_at(input session_cfg_t cfg, input longint target, input string what);
    logic error;
    logic [31:0] value;
    logic [31:0] status;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint a;
    longint x0;
    longint natural;
    longint release_edge;
    int unsigned slices;
    int unsigned requests;
    slices = cfg.mode == 1 ? cfg.slices : 1;
    natural = K_ENTER + slices * longint'(slice_length(cfg));
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    expect_tp_slices(cfg, 0, slices);
    u_mon.arm();
    requests = u_qdev.requests;
    command(OP_RUN, 0, error, done_edge);
    check(!error, {what, ": RUN refused"});
    while (u_qdev.requests == requests) @(posedge clk_sys);
    edge0 = u_qdev.request_edge + (u_qdev.accept_delay > 0 ? u_qdev.accept_delay : 1) + 1;
    wait_edge(edge0 + target - 3);
    u_apb.transfer(1'b1, A_CMD, cmd_word(OP_ABORT, 0), 4'hF, 0, value, error);
    done_edge = u_apb.done_edge;
    check(!error, {what, ": ABORT refused"});
    a = longint'(done_edge) - longint'(edge0);
    wait_done(longint'(predict(cfg, slices)) + 10000);
    u_mon.disarm();
    check_eq(u_mon.edge0, edge0, {what, ": edge 0 as planned"});
    reg_read(A_STATUS, status);
    value = status;
    check(status[ST_DONE], {what, ": STATUS.DONE"});
    if (a <= 1) begin
      $display("%s: abort at edge %0d, before the accept was seen", what, a);
      check_cycles(2, what);
      check(u_mon.find(u_mon.T_TEST, 1'b1, u_mon.trace_start) < 0, {what, ": domain outputs unchanged"});
      check(value[ST_ABORTED], {what, ": STATUS.ABORTED"});
    end else if (a + 2 < natural) begin
      x0 = a + 2;
      check_cycles(exit_end(cfg, x0), what);
      u_mon.verify_timeline(cfg, slices, x0, what);
      release_edge = u_mon.find(u_mon.T_ISO, 1'b0, u_mon.edge0 + 3) - longint'(u_mon.edge0);
      $display("%s: abort at edge %0d, isolation released %0d cycles later", what, a, release_edge - a);
      check(release_edge - a <= ABORT_LIMIT, {what, ": isolation release within 24 cycles"});
      check(value[ST_ABORTED], {what, ": STATUS.ABORTED"});
      reg_read(A_FAIL_MAP, value);
      check_eq(value, compared_slices(cfg, 0, slices, x0), {what, ": FAIL_MAP of the compared slices"});
    end else begin
      $display("%s: abort at edge %0d, exit already due at %0d", what, a, natural);
      check_cycles(longint'(predict(cfg, slices)), what);
      u_mon.verify_timeline(cfg, slices, natural, what);
      // taken before the exit started sets ABORTED even when it shortens nothing
      if (a < natural) check(value[ST_ABORTED], {what, ": STATUS.ABORTED"});
      else check(!value[ST_ABORTED], {what, ": STATUS.ABORTED clear"});
    end
  endtask

  task automatic t_abort_phases();
    session_cfg_t cfg;
    longint length;
    longint natural;
    longint targets[$];
    cfg = short_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 5);
    u_qdev.configure(3, 24, 3, 0);
    length = longint'(slice_length(cfg));
    natural = K_ENTER + 2 * length;

    // enter, first shifts, slice end, last slice end, exit, release
    for (longint t = 3; t <= 12; t++) targets.push_back(t);
    for (longint t = K_ENTER + length - 6; t <= K_ENTER + length + 2; t++) targets.push_back(t);
    for (longint t = natural - 6; t <= natural + 12; t++) targets.push_back(t);
    targets.push_back(exit_end(cfg, natural) + 4);
    foreach (targets[n]) abort_at(cfg, targets[n], $sformatf("abort target %0d", targets[n]));
  endtask

  // every cycle of a capture window, together and staggered
  task automatic t_abort_capture();
    session_cfg_t cfg;
    longint first;
    longint last;
    cfg = short_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 6);
    for (int variant = 0; variant < 2; variant++) begin
      if (variant == 1) begin
        cfg.pulses = '{1, 2, 3, 4};
        cfg.stagger = 1;
        cfg.group_mask = 4'b0100;
        apply_cfg(cfg);
      end

      // capture window after window 3 of the first slice
      first = K_ENTER + 3 * (cfg.chain_len + window_length(cfg)) + cfg.chain_len - 2;
      last = first + window_length(cfg) + 3;
      for (longint t = first; t <= last; t++) abort_at(cfg, t, $sformatf("capture variant %0d target %0d", variant, t));
    end
  endtask

  // fetch, quiesce, denial wait and the accept edges
  task automatic t_abort_early();
    session_cfg_t cfg;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    int unsigned requests;
    cfg = short_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 7);

    // fetch: first seed word held for 6 cycles
    u_otp.inject(0, u_otp.attempts_of(0) + 1, u_otp.INJECT_HOLD, 6);
    u_mon.arm();
    requests = u_qdev.requests;
    command(OP_RUN, 0, error, done_edge);
    u_apb.transfer(1'b1, A_CMD, cmd_word(OP_ABORT, 0), 4'hF, 0, value, error);
    check(!error, "fetch: ABORT refused");
    wait_done(2000);
    repeat (20) @(posedge clk_sys);
    u_mon.disarm();
    check_eq(u_qdev.requests, requests, "fetch: no request");
    expect_status((1 << ST_ABORTED) | (1 << ST_DONE) | (1 << ST_BUSY), (1 << ST_ABORTED) | (1 << ST_DONE), "fetch abort");
    reg_read(A_PREDICT, value);
    check_eq(value, 0, "fetch abort: PREDICT");
    reg_read(A_CYCLES, value);
    check_eq(value, 0, "fetch abort: CYCLES");

    // quiesce, then accept
    u_qdev.hold_answer = 1;
    clear_irq();
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    while (qreq_n) @(posedge clk_sys);
    repeat (5) @(posedge clk_sys);
    command(OP_ABORT, 0, error, done_edge);
    reg_read(A_PREDICT, value);
    check_eq(value, 2, "quiesce abort: PREDICT");
    u_qdev.hold_answer = 0;
    wait_done(2000);
    u_mon.disarm();
    check_cycles(2, "quiesce abort, accepted");
    check(u_mon.find(u_mon.T_TEST, 1'b1, u_mon.trace_start) < 0, "quiesce abort: domain outputs unchanged");
    expect_status(1 << ST_ABORTED, 1 << ST_ABORTED, "quiesce abort");

    // quiesce, then deny
    u_qdev.hold_answer = 1;
    u_qdev.configure(3, 3, 3, 1);
    clear_irq();
    command(OP_RUN, 0, error, done_edge);
    while (qreq_n) @(posedge clk_sys);
    repeat (5) @(posedge clk_sys);
    command(OP_ABORT, 0, error, done_edge);
    u_qdev.hold_answer = 0;
    wait_done(2000);
    check_eq(u_qdev.requests, 1, "quiesce abort, denied: one request");
    reg_read(A_PREDICT, value);
    check_eq(value, 0, "quiesce abort, denied: PREDICT");
    reg_read(A_CYCLES, value);
    check_eq(value, 0, "quiesce abort, denied: CYCLES");

    // denial wait
    cfg.retry_wait = 60;
    apply_cfg(cfg);
    u_qdev.configure(3, 3, 3, 1);
    clear_irq();
    command(OP_RUN, 0, error, done_edge);
    while (!qdeny) @(posedge clk_sys);
    repeat (12) @(posedge clk_sys);
    expect_status(32'hF00, 3 << 8, "denial wait: PHASE");
    command(OP_ABORT, 0, error, done_edge);
    check(!error, "denial wait: ABORT refused");
    repeat (2) @(posedge clk_sys);
    expect_status((1 << ST_BUSY) | (1 << ST_ABORTED) | (1 << ST_DONE), (1 << ST_ABORTED) | (1 << ST_DONE),
                  "denial wait abort");
    repeat (100) @(posedge clk_sys);
    check_eq(u_qdev.requests, 1, "denial wait abort: no second request");
    reg_read(A_CYCLES, value);
    check_eq(value, 0, "denial wait abort: CYCLES");

    // around the accept
    cfg.retry_wait = 16;
    apply_cfg(cfg);
    u_qdev.configure(3, 3, 3, 0);
    for (longint t = -1; t <= 4; t++) abort_at(cfg, t, $sformatf("accept target %0d", t));
  endtask
