  // LBIST sessions around ATE sessions, which share the PRPG with them
  localparam int unsigned END_SYS_RESET = 5;
  localparam int unsigned END_PARKED_SHIFT = 6;
  localparam int unsigned PARKED_HOLD = 300;

  int unsigned sys_reset_lengths[3] = '{1, 2, 20};

  // draws of these tests come from +seed alone, apart from the x sources
  logic [31:0] slice_draw_state;

  function automatic void slice_draws_start();
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    slice_draw_state = seed * 32'h2545_F491 + 32'h5A17_0001;
  endfunction

  function automatic int unsigned slice_draw(int unsigned count);
    return xorshift(slice_draw_state) % count;
  endfunction

  // model arrays of an earlier case would mix with those of the slice case
  task automatic slice_after(input string what);
    case_regs.delete();
    model_signature.delete();
    model_predict.delete();
    lbist_after(what);
  endtask

  // one ATE session ended by cause, then RUN_SLICE 7 against the model
  task automatic end_then_slice(input int unsigned cause);
    session_cfg_t cfg;
    ate_frame_t frame;
    int unsigned phase;
    int unsigned clock;
    int unsigned length;
    string what;
    cfg = default_cfg();
    cfg.wake_abort = 1;
    phase = slice_draw(5);
    clock = slice_draw(2) == 0 ? CLOCK_32 : CLOCK_PARKED;

    // a system reset takes the phases and configuration of the reset sweep
    if (cause == END_SYS_RESET) begin
      cfg.wake_abort = 0;
      cfg.pulses = '{3, 3, 3, 3};
      cfg.reset_hold = 5;
      frame = small_frame(cfg);
      phase = slice_draw(IN_PHASES);
      length = sys_reset_lengths[slice_draw(3)];
      what = $sformatf("system reset of %0d cycles in the %s", length, reset_phase_names[phase]);
      $display("%s: %s, then RUN_SLICE 7", test_name, what);
      @(negedge clk_sys);
      #1;
      clock_audit = 1;
      reset_case(cfg, frame, phase, length);
      clock_audit = 0;
      return;
    end

    if (cause == END_PARKED_SHIFT) begin
      cause = END_ABORT;
      phase = PHASE_SHIFT;
      clock = CLOCK_PARKED;
    end
    frame = small_frame(cfg);
    what = $sformatf("%s in the %s, %s", end_names[cause], phase_names[phase], clock_name(clock, 0));
    $display("%s: %s, then RUN_SLICE 7", test_name, what);
    apply_cfg(cfg);
    end_one(cfg, frame, cause, phase, clock, 0);
    slice_after({what, ": RUN_SLICE 7 after"});
  endtask

  task automatic end_then_slice_start();
    start_test(default_cfg());
    u_jtag.idle(2);
    slice_draws_start();
  endtask

  task automatic t_ate_end_slice_host();
    end_then_slice_start();
    end_then_slice(END_ABORT);
    end_then_slice(END_STOP);
    end_then_slice(END_WAKE);
    end_then_slice(END_PARKED_SHIFT);
    ate_end_summary(test_name);
  endtask

  task automatic t_ate_end_slice_reset();
    end_then_slice_start();
    end_then_slice(END_TST_RESET);
    end_then_slice(END_JTAG_RESET);
    end_then_slice(END_SYS_RESET);
    ate_end_summary(test_name);
    check_eq(reset_cases, 1, {test_name, ": system reset case ran"});
  endtask

  // KEYON, an ATE session of the model and RUN_SLICE 7, each against the model
  task automatic t_keyon_ate_slice();
    session_cfg_t cfg;
    string dir;
    string what;
    bit ok;
    int unsigned stops[$];
    logic [31:0] value;
    start_test(default_cfg());
    u_jtag.idle(2);
    if (!$value$plusargs("keyon_case=%s", dir)) begin
      fail("this test needs +keyon_case=<folder> from the reference model");
      return;
    end
    what = case_name(dir);
    open_model_case(dir, ok);
    if (!ok) return;
    case_cfg(cfg, ok);
    if (!ok) return;
    check(cfg.mode == 1 && model_cmd[3:0] == OP_RUN && !model_refused, {what, ": a KEYON RUN the model accepts"});
    apply_case_regs();
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    run_session(cfg, OP_RUN, 0, cfg.slices, what);
    reg_read(A_FAIL_MAP, value);
    check_eq(value, 0, {what, ": FAIL_MAP against the model's goldens"});
    expect_status((1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_ABORTED) | (1 << ST_ATE), 1 << ST_PASS, what);
    check_model_slice(cfg, cfg.slices - 1, cfg.slices, what);
    expect_fault(2'b00, what);

    ate_case_setup(ok);
    if (ok) ate_case_session(stops, {what, ": ATE session after"});
    slice_after({what, ": RUN_SLICE 7 after the ATE session"});
  endtask

  // clk_tst parked in a shift and left parked through the ABORT and a RUN_SLICE,
  // then restarted before a second RUN_SLICE
  task automatic t_ate_parked_slice();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit entered;
    longint unsigned a;
    longint unsigned tester_edges;
    int unsigned line;
    int unsigned period;
    int unsigned shift;
    int unsigned hold;
    int unsigned restart;
    logic [31:0] value;
    string what;
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);
    slice_draws_start();
    frame = control_frame(cfg);
    period = 1 + slice_draw(2);
    shift = 1 + slice_draw(frame.chain_len - 2);
    hold = PARKED_HOLD + slice_draw(100);
    restart = slice_draw(16);
    what = $sformatf("clk_tst parked at shift %0d of period %0d", shift, period);
    $display("%s: %s for %0d cycles, ABORT, RUN_SLICE parked, RUN_SLICE %0d cycles after the restart", test_name,
             what, hold, restart);

    u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), slice_draw(1 << 16));
    ate_begin(frame_word(frame, 1, 0), what, entered);
    if (!entered) return;
    u_ate.send();
    wait (u_ate.position >= shift_line(frame, period, shift));
    u_ate.stop_clock();
    tester_edges = u_ate.edges;

    // no switch or capture is pending, so the ATE watchdog does not end the session
    repeat (hold) @(posedge clk_sys);
    reg_read(A_STATUS, value);
    check(value[ST_BUSY] && value[11:8] == PHASE_ATE, $sformatf("%s: STATUS 0x%08h after %0d parked cycles, expected BUSY in PHASE ATE",
                                                               what, value, hold));
    check(dom_se, {what, ": dom_se high while parked in the shift"});

    abort_fire(a, line);
    ate_end(1, what);
    end_checks(cfg, a, 1, what);
    expect_err(ERR_NONE, what);
    expect_fault(2'b00, what);

    slice_after({what, ": RUN_SLICE 7 with clk_tst parked"});
    check(u_ate.parked && u_ate.edges == tester_edges, {what, ": clk_tst parked through the first RUN_SLICE"});

    u_ate.start_clock();
    repeat (restart) @(posedge clk_sys);
    slice_after({what, ": RUN_SLICE 7 after clk_tst restarts"});
    check(u_ate.edges > tester_edges, {what, ": clk_tst ran for the second RUN_SLICE"});
    ate_end_summary(test_name);
  endtask
