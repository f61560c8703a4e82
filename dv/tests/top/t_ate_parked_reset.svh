  // ATE requests made while clk_tst is parked since a power-up, a tester reset, a system reset or
  // the end of a session, with clk_tst started at points around the switch to clk_tst
  localparam int unsigned PARKED_CASES = 4;
  localparam int unsigned PARKED_ENTER_LIMIT = 800;
  localparam int unsigned PARKED_ARM_EDGES = 4;
  localparam int unsigned PARKED_SETTLE = 24;
  localparam int unsigned PARKED_RESTARTS = 10;

  // Start points in clk_sys cycles after the edge at which the device samples qreq_n low. The
  // negative ones start clk_tst that many cycles before the Update-DR, so also before the request.
  int parked_restarts[PARKED_RESTARTS] = '{-40, -6, 0, 3, 6, 10, 16, 30, 60, 120};
  int unsigned parked_pauses[6] = '{0, 0, 2, 4, 6, 9};
  int unsigned parked_extras[4] = '{0, 0, 1, 6};

  logic [31:0] parked_draw_state;
  int unsigned parked_sessions;
  string parked_case_name;

  function automatic void parked_draws_start();
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    parked_draw_state = seed * 32'h2C1B_3C6D + 32'h9A4E_0001;
  endfunction

  function automatic int unsigned parked_draw(int unsigned count);
    return xorshift(parked_draw_state) % count;
  endfunction

  // ate_so as registered at each tester edge from the restart, read at the falling edge after it,
  // up to the start code
  bit parked_watch;
  longint unsigned parked_start_edges;
  int unsigned parked_watch_edges;
  int unsigned parked_so_errors;
  longint unsigned parked_first_edge;
  logic [7:0] parked_first_value;

  always @(negedge clk_tst) begin
    if (parked_watch && !u_ate.stream_active) begin
      parked_watch_edges++;
      if (ate_so !== 8'h00) begin
        if (parked_so_errors == 0) begin
          parked_first_edge = u_ate.edges - parked_start_edges;
          parked_first_value = ate_so;
        end
        parked_so_errors++;
      end
    end
  end

  task automatic parked_restart();
    parked_start_edges = u_ate.edges;
    parked_watch_edges = 0;
    parked_so_errors = 0;
    parked_watch = 1;
    u_ate.start_clock();
  endtask

  // model case n of +parked_case<n>, and its registers when write is set
  task automatic parked_case(input int unsigned index, input bit write, output ate_frame_t frame, output bit ok);
    string dir;
    bit given;
    ok = 0;
    case (index)
      0: given = $value$plusargs("parked_case0=%s", dir);
      1: given = $value$plusargs("parked_case1=%s", dir);
      2: given = $value$plusargs("parked_case2=%s", dir);
      default: given = $value$plusargs("parked_case3=%s", dir);
    endcase
    if (!given) begin
      fail($sformatf("this test needs +parked_case%0d=<folder> from the reference model", index));
      return;
    end
    load_ate_case_dir(dir, ok);
    if (!ok) return;
    parked_case_name = case_name(dir);
    if (write) ate_case_registers();
    frame = frame_of(ate_case_comp);
  endtask

  // COMP_CFG of the loaded case held in Pause-DR, so that the test places its Update-DR
  task automatic parked_prepare();
    logic [1023:0] unused;
    u_ate.cancel();
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    ate_requests = u_qdev.requests;
    ate_clocks_set(1);
    u_mon.arm();
    jtag_ir(IR_COMP_MODE);
    u_jtag.scan_to_pause(1'b0, 1024'(ate_case_comp), COMP_CFG_BITS, unused);
  endtask

  // A failed session can hang in PHASE ATE with the framer never armed, so the next one starts
  // from an ABORT and a tester reset with clk_tst running.
  task automatic parked_recover(input string what);
    logic [31:0] status;
    logic error;
    longint unsigned done_edge;
    $display("%s: recovering after a failed session", what);
    parked_watch = 0;
    u_ate.cancel();
    u_ate.start_clock();
    reg_read(A_STATUS, status);
    if (status[ST_BUSY]) begin
      command(OP_ABORT, 0, error, done_edge);
      wait_idle(4000);
    end
    ate_clocks_set(0);
    u_mon.disarm();
    #(TST_HALF / 2);
    rst_tst_n = 1'b0;
    repeat (4) @(posedge clk_tst);
    rst_tst_n = 1'b1;
    repeat (8) @(posedge clk_tst);
    reg_write(A_FAULT, 32'h3);
    clear_irq();
  endtask

  // The Update-DR of the prepared request, clk_tst started at restart and, when the draw gives
  // a pause, parked again after that many tester edges for 20 to 49 cycles, then the session of
  // the loaded case against the model. ate_so must be 0 from the first tester edge after the start.
  task automatic parked_run(input ate_frame_t frame, input int restart, input string label);
    string what;
    int unsigned pause;
    int unsigned hold;
    int unsigned extra;
    longint unsigned start;
    longint unsigned request_edge;
    longint started;
    longint unsigned tester_edges;
    logic [31:0] value;
    logic [31:0] status;
    logic [15:0] comp;
    pause = parked_pauses[parked_draw(6)];
    hold = 20 + parked_draw(30);
    extra = parked_extras[parked_draw(4)];
    if (restart < 0) what = $sformatf("%s, %s, clk_tst started %0d cycles before the update", label, parked_case_name, -restart);
    else what = $sformatf("%s, %s, clk_tst started %0d cycles after the request", label, parked_case_name, restart);
    if (pause > 0) what = $sformatf("%s and parked after %0d tester edges for %0d cycles", what, pause, hold);
    check(u_ate.parked, {what, ": clk_tst parked before the request"});
    parked_watch = 0;
    parked_so_errors = 0;
    parked_watch_edges = 0;

    // the update and the start of clk_tst
    started = -1;
    if (restart < 0) begin
      started = longint'(sampling_edge()) - 1;
      parked_restart();
      repeat (-restart) @(posedge clk_sys);
    end
    fork
      u_jtag.pause_to_idle();
    join_none
    start = u_mon.edge_count;
    while (u_qdev.requests == ate_requests && u_mon.edge_count - start < 400) @(posedge clk_sys);
    wait fork;
    if (u_qdev.requests == ate_requests) begin
      fail({what, ": no quiesce request"});
      parked_recover(what);
      return;
    end
    request_edge = u_qdev.request_edge;
    if (restart >= 0) begin
      wait_edge(request_edge + restart);
      started = longint'(sampling_edge()) - 1;
      parked_restart();
    end
    if (pause > 0) begin
      wait (u_ate.edges >= parked_start_edges + pause);
      u_ate.stop_clock();
      repeat (hold) @(posedge clk_sys);
      u_ate.start_clock();
    end

    // ENTERED, with no framer event before the start code
    start = u_mon.edge_count;
    do reg_read(A_COMP_STATUS, value);
    while (!value[CS_ENTERED] && !value[CS_REFUSED] && !value[CS_ENDED] && u_mon.edge_count - start < PARKED_ENTER_LIMIT);
    tester_edges = u_ate.edges;
    $display("%s: clk_tst started at request edge %s %0d, ENTERED read %0d tester edges after the start, COMP_STATUS 0x%04h",
             what, started >= longint'(request_edge) ? "+" : "-",
             started >= longint'(request_edge) ? started - longint'(request_edge) : longint'(request_edge) - started,
             tester_edges - parked_start_edges, value[15:0]);
    if (!value[CS_ENTERED] || value[CS_REFUSED] || value[CS_ENDED]) begin
      fail($sformatf("%s: COMP_STATUS 0x%04h, expected ENTERED and neither REFUSED nor ENDED", what, value[15:0]));
      parked_recover(what);
      return;
    end
    check(!value[CS_RUNNING] && !value[CS_OVERRUN] && !value[CS_REQUESTED],
          $sformatf("%s: COMP_STATUS 0x%04h at ENTERED, expected no RUNNING, OVERRUN or REQUESTED", what, value[15:0]));
    reg_read(A_STATUS, status);
    check(status[ST_BUSY] && status[ST_ATE] && !status[ST_DONE] && status[11:8] == PHASE_ATE,
          $sformatf("%s: STATUS 0x%08h before the start code, expected BUSY, ATE and PHASE ATE", what, status));

    // start code at the fifth to eleventh tester edge after the read
    wait (u_ate.edges >= tester_edges + PARKED_ARM_EDGES + extra);
    u_ate.send();
    parked_watch = 0;
    do reg_read(A_COMP_STATUS, value); while (!value[CS_RUNNING] && u_ate.position < 40);
    tb_log::checks++;
    if (parked_so_errors != 0)
      fail($sformatf("%s: ate_so not 0 at %0d of %0d tester edges before the start code, first 0x%02h after edge %0d of the start",
                     what, parked_so_errors, parked_watch_edges, parked_first_value, parked_first_edge));

    // RUNNING may already be set, so the start is judged by the first shift pulse as well
    wait (u_ate.position > 7 + frame.warmup);
    if (!value[CS_RUNNING] || u_ate.pulses[6+frame.warmup] != 4'hF) begin
      fail($sformatf("%s: start code ignored, COMP_STATUS 0x%04h, group clocks %b at the first shift edge", what,
                     value[15:0], u_ate.pulses[6+frame.warmup]));
      parked_recover(what);
      return;
    end

    // the session against the model and its end
    u_ate.wait_stream_done();
    ate_end(0, what);
    $display("%s: %0d ate_so bits compared, %0d mismatching lines, ate_so 0 at %0d tester edges before the start code",
             what, u_ate.compared, u_ate.mismatches, parked_watch_edges);
    check(u_ate.compared > 0, {what, ": ate_so compared"});
    check_eq(u_ate.mismatches, 0, {what, ": ate_so lines mismatching"});
    check_shift_pulses(frame, u_ate.pulses.size() - 1, what);
    reg_read(A_COMP_STATUS, value);
    check(value[CS_RUNNING] && value[CS_ENDED] && !value[CS_OVERRUN] && !value[CS_REFUSED],
          $sformatf("%s: COMP_STATUS 0x%04h after the end, expected RUNNING and ENDED, no OVERRUN or REFUSED", what,
                    value[15:0]));
    comp_status_tap(comp);
    check(comp[CS_ENDED] && !comp[CS_REQUESTED], {what, ": ENDED and no request seen through the TAP"});
    parked_sessions++;
  endtask

  // a session of the loaded case parked in the middle of a shift of period 1
  task automatic parked_in_shift(input ate_frame_t frame, input string what, output bit entered);
    ate_begin(ate_case_comp, what, entered);
    if (!entered) return;
    u_ate.send();
    wait (u_ate.position >= shift_line(frame, 1, frame.chain_len / 2));
    u_ate.stop_clock();
    repeat (PARKED_SETTLE) @(posedge clk_sys);
  endtask

  // a system reset with clk_tst parked after a session or in a shift, and a request after the lockout
  task automatic parked_system_reset(input ate_frame_t frame, input bit in_session, input int restart);
    bit entered;
    int unsigned width;
    string what;
    what = "system reset with clk_tst parked after a session";
    if (in_session) what = "system reset with clk_tst parked in a shift";
    if (in_session) begin
      parked_in_shift(frame, what, entered);
      if (!entered) return;
    end else begin
      u_ate.stop_clock();
      repeat (PARKED_SETTLE + parked_draw(20)) @(posedge clk_sys);
    end
    width = 1 + parked_draw(20);
    what = $sformatf("%s, rst_sys_n low %0d cycles", what, width);
    system_reset(width);
    wait_ready(400);
    u_ate.cancel();
    ate_clocks_set(0);
    u_mon.disarm();
    reg_write(A_IRQ_EN, 32'h1);
    ate_case_registers();
    parked_prepare();
    parked_run(frame, restart, what);
  endtask

  // An asynchronous reset acts in the simulation only on an event, and the resets are low from
  // time 0, so with clk_tst stopped the flops that rst_tst_n resets asynchronously would keep their
  // random state. The resets are raised for 1 ps at time 0, and their fall resets those flops as the
  // level does in silicon.
  task automatic power_up_edge();
    rst_sys_n = 1'b1;
    rst_tst_n = 1'b1;
    trst_n = 1'b1;
    #1;
    rst_sys_n = 1'b0;
    rst_tst_n = 1'b0;
    trst_n = 1'b0;
  endtask

  // One power-up state per seed. clk_tst is stopped from power-up (+tst_static), then parked
  // through a tester reset, after a session or in a session parked in a shift as the seed gives,
  // and through a system reset after a session. Each request is followed by the start of clk_tst
  // and a session.
  task automatic t_ate_parked_reset();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit ok;
    bit entered;
    bit in_session;
    int unsigned seed;
    int unsigned index;
    int unsigned width;
    longint unsigned a;
    string what;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    parked_draws_start();
    if (u_ate.running) begin
      fail("this test needs +tst_static, so that clk_tst is stopped from power-up");
      return;
    end
    power_up_edge();
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);

    // power-up, the registers at their reset values in case 0
    index = seed % PARKED_CASES;
    parked_case(index, index != 0, frame, ok);
    if (!ok) return;
    if (index == 0) begin
      check_eq(ate_case_capture, CAPTURE_RESET, "case 0 runs with CFG_CAPTURE at its reset value");
      foreach (ate_case_mask[k]) check_eq(ate_case_mask[k], 0, "case 0 runs with ATE_MASK at its reset value");
    end
    check_eq(u_ate.edges, 0, "no tester edge since power-up");
    parked_prepare();
    parked_run(frame, parked_restarts[seed % PARKED_RESTARTS], "power-up with clk_tst stopped");

    // tester reset with clk_tst parked
    in_session = seed % 2;
    index = (seed + 1) % PARKED_CASES;
    parked_case(index, 1, frame, ok);
    if (!ok) return;
    what = "tester reset with clk_tst parked after a session";
    if (in_session) what = "tester reset with clk_tst parked in a shift";
    if (in_session) begin
      parked_in_shift(frame, what, entered);
      if (!entered) return;
    end else begin
      u_ate.stop_clock();
      repeat (PARKED_SETTLE + parked_draw(20)) @(posedge clk_sys);
      parked_prepare();
    end
    width = 4 + parked_draw(20);
    what = $sformatf("%s, rst_tst_n low %0d cycles", what, width);
    #(SYS_HALF / 3);
    rst_tst_n = 1'b0;
    a = sampling_edge();
    repeat (width) @(posedge clk_sys);
    #(SYS_HALF / 3);
    rst_tst_n = 1'b1;
    if (in_session) begin
      ate_end(1, what);
      end_checks(cfg, a, 0, what);
      parked_prepare();
    end
    repeat (8 + parked_draw(20)) @(posedge clk_sys);
    parked_run(frame, parked_restarts[(seed + 3) % PARKED_RESTARTS], what);

    // system reset with clk_tst parked after a session
    parked_case((seed + 2) % PARKED_CASES, 1, frame, ok);
    if (!ok) return;
    parked_system_reset(frame, 0, parked_restarts[(seed + 7) % PARKED_RESTARTS]);

    $display("%s: %0d of 3 sessions ran their patterns", test_name, parked_sessions);
    check_eq(parked_sessions, 3, {test_name, ": sessions run to their end"});
  endtask

  // Sessions ended by ABORT or STOP while clk_tst is parked in a shift, so that the ended event
  // waits for clk_tst. After the end a new request is made and clk_tst started at every start point.
  task automatic t_ate_parked_end();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit ok;
    bit entered;
    bit stop;
    longint unsigned a;
    int unsigned line;
    string what;
    string source;
    stop = test_name == "ate_parked_end_stop";
    source = "an ABORT";
    if (stop) source = "a STOP";
    parked_draws_start();
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);
    for (int unsigned k = 0; k < PARKED_RESTARTS; k++) begin
      parked_case(k % PARKED_CASES, 1, frame, ok);
      if (!ok) return;
      u_ate.start_clock();
      what = {source, " with clk_tst parked in a shift"};
      ate_begin(ate_case_comp, what, entered);
      if (!entered) begin
        parked_recover(what);
        continue;
      end
      if (stop) stop_prepare(frame);
      u_ate.send();
      wait (u_ate.position >= shift_line(frame, 1, frame.chain_len / 2));
      u_ate.stop_clock();
      repeat (PARKED_SETTLE) @(posedge clk_sys);
      if (stop) stop_fire(a, line);
      else abort_fire(a, line);
      ate_end(1, what);
      end_checks(cfg, a, !stop, what);
      repeat (parked_draw(40)) @(posedge clk_sys);
      parked_prepare();
      parked_run(frame, parked_restarts[k], {"new session after ", what});
    end
    $display("%s: %0d of %0d sessions after a parked end ran their patterns", test_name, parked_sessions,
             PARKED_RESTARTS);
    check_eq(parked_sessions, PARKED_RESTARTS, {test_name, ": sessions run to their end"});
  endtask

  // system resets with clk_tst parked in a shift of a session, then a request and clk_tst started
  // at every start point
  task automatic t_ate_parked_sys_shift();
    ate_frame_t frame;
    bit ok;
    parked_draws_start();
    start_test(default_cfg());
    u_jtag.idle(2);
    for (int unsigned k = 0; k < PARKED_RESTARTS; k++) begin
      parked_case(k % PARKED_CASES, 1, frame, ok);
      if (!ok) return;
      u_ate.start_clock();
      parked_system_reset(frame, 1, parked_restarts[k]);
    end
    $display("%s: %0d of %0d sessions after a parked system reset ran their patterns", test_name, parked_sessions,
             PARKED_RESTARTS);
    check_eq(parked_sessions, PARKED_RESTARTS, {test_name, ": sessions run to their end"});
  endtask
