  // ends of an ATE session measured at the ports
  localparam int unsigned END_ABORT = 0;
  localparam int unsigned END_STOP = 1;
  localparam int unsigned END_WAKE = 2;
  localparam int unsigned END_TST_RESET = 3;
  localparam int unsigned END_JTAG_RESET = 4;

  localparam int unsigned PHASE_START_WAIT = 0;
  localparam int unsigned PHASE_MASK = 1;
  localparam int unsigned PHASE_WARMUP = 2;
  localparam int unsigned PHASE_SHIFT = 3;
  localparam int unsigned PHASE_CAPTURE = 4;

  localparam int unsigned CLOCK_32 = 0;
  localparam int unsigned CLOCK_24 = 1;
  localparam int unsigned CLOCK_PARKED = 2;
  localparam int unsigned CLOCK_STOPS = 3;

  localparam int unsigned TST_HALF_24 = 20833;
  localparam int unsigned PARK_BEFORE = 24;
  localparam int unsigned STOP_LATEST = 20;
  localparam int unsigned ATE_WATCHDOG = 256;
  localparam int SWITCH_LATEST = 12;

  string end_names[5] = '{"ABORT", "STOP", "QACTIVE", "tester reset", "JTAG reset"};
  string phase_names[5] = '{"start-code wait", "mask load", "warm-up", "shift", "capture window"};

  int unsigned end_sessions = 0;
  int unsigned end_worst = 0;

  // a small frame, so that a session reaches every phase within a few hundred cycles
  function automatic ate_frame_t small_frame(session_cfg_t cfg);
    ate_frame_t frame;
    frame.chain_len = 4;
    frame.warmup = 2;
    frame.k = k_min(cfg) + 2;
    frame.patterns = 6;
    return frame;
  endfunction

  function automatic string clock_name(int unsigned clock, int unsigned stop);
    case (clock)
      CLOCK_32: return "clk_tst at 32 MHz";
      CLOCK_24: return "clk_tst at 24 MHz";
      CLOCK_PARKED: return $sformatf("clk_tst parked %0d cycles before", PARK_BEFORE);
      default: return $sformatf("clk_tst stopping %0d cycles after", stop);
    endcase
  endfunction

  // first clk_sys edge that samples a port change made now
  function automatic longint unsigned sampling_edge();
    return longint'($floor(($realtime - real'(SYS_HALF)) / real'(SYS_PERIOD))) + 2;
  endfunction

  // park clk_tst after edge target, without the rest of its current cycle
  task automatic stop_at(input longint unsigned target);
    #1;
    if (u_mon.edge_count < target) wait_edge(target);
    u_ate.running = 1'b0;
  endtask

  // The port checks of every end: the exit timeline from x0 with dom_se low
  // two edges before dom_rst_n, the reset pulses before isolation release,
  // qreq_n with dom_rst_n at E, x0 no earlier than a + 2 and the limit.
  task automatic end_checks(input session_cfg_t cfg, input longint unsigned a, input bit exact, input string what);
    longint x0;
    longint release_cycles;
    u_mon.verify_exit(cfg, a, what, x0);
    if (x0 < 0) return;
    if (exact) check(x0 <= longint'(a) + SWITCH_LATEST, {what, ": dom_clk back on clk_sys by a + 12"});
    release_cycles = x0 + EXIT_ISO_OFF - longint'(a);
    $display("%s: a at edge %0d, x0 = a + %0d, dom_rst_n asserted at a + %0d, isolation released at a + %0d", what, a,
             x0 - longint'(a), x0 + longint'(EXIT_RESET) - longint'(a), release_cycles);
    check(x0 >= longint'(a) + 2, {what, ": x0 no earlier than a + 2"});
    check(release_cycles <= ABORT_LIMIT, $sformatf("%s: isolation released %0d cycles after the end cause (limit %0d)",
                                                   what, release_cycles, ABORT_LIMIT));
    if (release_cycles > end_worst) end_worst = release_cycles;
    end_sessions++;
  endtask

  bit end_one_request;
  session_cfg_t end_one_cfg;
  ate_frame_t end_one_frame;
  int unsigned end_one_cause;
  int unsigned end_one_phase;
  int unsigned end_one_clock;
  int unsigned end_one_stop;

  task automatic end_one(input session_cfg_t cfg, input ate_frame_t frame, input int unsigned cause,
                         input int unsigned phase, input int unsigned clock, input int unsigned stop);
    wait (!end_one_request);
    end_one_cfg = cfg;
    end_one_frame = frame;
    end_one_cause = cause;
    end_one_phase = phase;
    end_one_clock = clock;
    end_one_stop = stop;
    end_one_request = 1;
    wait (!end_one_request);
  endtask

  initial begin
    forever begin
      wait (end_one_request);
      end_one_body(end_one_cfg, end_one_frame, end_one_cause, end_one_phase, end_one_clock, end_one_stop);
      end_one_request = 0;
    end
  end

  // one session ended by cause in phase, with clk_tst as clock says
  task automatic end_one_body(input session_cfg_t cfg, input ate_frame_t frame, input int unsigned cause,
                              input int unsigned phase, input int unsigned clock, input int unsigned stop);
    string what;
    bit entered;
    longint unsigned a;
    int unsigned line;
    int unsigned target;
    realtime last_tester;
    logic [31:0] value;
    what = $sformatf("%s in the %s, %s", end_names[cause], phase_names[phase], clock_name(clock, stop));
    u_ate.half = clock == CLOCK_24 ? TST_HALF_24 : TST_HALF;
    u_ate.start_clock();
    u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 100 * cause + 10 * phase + stop);
    ate_begin(frame_word(frame, 1, 0), what, entered);
    if (!entered) return;
    if (cause == END_STOP) stop_prepare(frame);

    // reach the phase
    case (phase)
      PHASE_MASK: target = mask_line(frame, 2, 1);
      PHASE_WARMUP: target = warmup_line(frame, 2, 1);
      PHASE_SHIFT: target = shift_line(frame, 2, 2);
      PHASE_CAPTURE: target = shift_line(frame, 2, frame.chain_len - 1);
      default: target = 0;
    endcase
    if (phase != PHASE_START_WAIT) begin
      u_ate.send();
      wait (u_ate.position >= target);
      // an ABORT write started here completes between the launch and capture pulses
      if (phase == PHASE_CAPTURE && cause != END_STOP) begin
        @(negedge dom_se);
        if (cause != END_ABORT) @(posedge clk_sys);
      end
    end
    if (clock == CLOCK_PARKED) begin
      u_ate.stop_clock();
      repeat (PARK_BEFORE) @(posedge clk_sys);
    end

    // the end cause and its edge a
    case (cause)
      END_ABORT: abort_fire(a, line);
      END_STOP: begin
        longint unsigned updates;
        updates = u_jtag.update_dr_count;
        fork
          u_jtag.pause_to_idle();
        join_none
        wait (u_jtag.update_dr_count != updates);
        #(2 * TCK_HALF);
        a = sampling_edge();
      end
      END_WAKE: begin
        u_qdev.set_active(1'b1);
        wait (u_mon.seen_active);
        a = u_mon.active_edge + 1;
      end
      END_TST_RESET: begin
        #(SYS_HALF / 3);
        rst_tst_n = 1'b0;
        a = sampling_edge();
        fork
          begin
            repeat (6) @(posedge clk_sys);
            #(SYS_HALF / 3);
            rst_tst_n = 1'b1;
          end
        join_none
      end
      default: begin
        #(SYS_HALF / 3);
        trst_n = 1'b0;
        a = sampling_edge();
        fork
          begin
            #(4 * TCK_HALF);
            trst_n = 1'b1;
          end
        join_none
      end
    endcase
    if (clock == CLOCK_STOPS) stop_at(a + stop);
    wait fork;
    last_tester = u_ate.edge_time;

    ate_end(1, what);
    if (phase == PHASE_CAPTURE) begin
      longint se_fall;
      se_fall = u_mon.find(u_mon.T_SE, 1'b0, a - 40);
      $display("%s: a is %0d edges after dom_se fell for the capture", what, longint'(a) - se_fall);
    end
    if (clock == CLOCK_STOPS)
      $display("%s: last tester edge %0.1f clk_sys cycles after edge a", what,
               (last_tester - (real'(a) - 1.0) * SYS_PERIOD - SYS_HALF) / SYS_PERIOD);
    end_checks(cfg, a, cause == END_ABORT || cause == END_WAKE, what);
    if (cause == END_WAKE) begin
      u_qdev.set_active(1'b0);
      repeat (4) @(posedge clk_sys);
      expect_err(ERR_NONE, what);
    end
    reg_read(A_STATUS, value);
    check(!value[ST_WAKE_SEEN], {what, ": no WAKE_SEEN with WAKE_ABORT set"});
    u_ate.start_clock();
    u_ate.half = TST_HALF;
  endtask

  task automatic ate_end_start(output session_cfg_t cfg, output ate_frame_t frame);
    cfg = default_cfg();
    cfg.wake_abort = 1;
    start_test(cfg);
    u_jtag.idle(2);
    frame = small_frame(cfg);
  endtask

  task automatic ate_end_summary(input string what);
    $display("%s: %0d sessions ended, longest isolation release %0d cycles after the end cause (limit %0d)", what,
             end_sessions, end_worst, ABORT_LIMIT);
    $display("%s: order checks: %0d isolation rises, %0d isolation releases, %0d reset assertions, %0d errors", what,
             u_mon.iso_rises, u_mon.iso_falls, u_mon.reset_asserts, u_mon.order_errors);
    check(u_mon.iso_falls >= end_sessions && end_sessions > 0, {what, ": every end passed the order checks"});
  endtask

  // ABORT or STOP in each phase with each clock condition
  task automatic ate_end_sweep(input int unsigned cause);
    session_cfg_t cfg;
    ate_frame_t frame;
    ate_end_start(cfg, frame);
    for (int unsigned phase = PHASE_START_WAIT; phase <= PHASE_CAPTURE; phase++) begin
      for (int unsigned clock = CLOCK_32; clock <= CLOCK_PARKED; clock++) end_one(cfg, frame, cause, phase, clock, 0);
      for (int unsigned stop = 0; stop <= STOP_LATEST; stop++) end_one(cfg, frame, cause, phase, CLOCK_STOPS, stop);
    end
    ate_end_summary(test_name);
  endtask

  task automatic t_ate_end_abort();
    ate_end_sweep(END_ABORT);
  endtask

  task automatic t_ate_end_stop();
    ate_end_sweep(END_STOP);
  endtask

  // QACTIVE, a tester reset or a JTAG reset in a shift and a capture window
  task automatic ate_end_cause(input int unsigned cause);
    session_cfg_t cfg;
    ate_frame_t frame;
    ate_end_start(cfg, frame);
    for (int unsigned phase = PHASE_SHIFT; phase <= PHASE_CAPTURE; phase++) begin
      end_one(cfg, frame, cause, phase, CLOCK_32, 0);
      for (int unsigned stop = 0; stop <= STOP_LATEST; stop++) end_one(cfg, frame, cause, phase, CLOCK_STOPS, stop);
    end
    ate_end_summary(test_name);
  endtask

  task automatic t_ate_end_wake();
    ate_end_cause(END_WAKE);
  endtask

  task automatic t_ate_end_tst_reset();
    ate_end_cause(END_TST_RESET);
  endtask

  task automatic t_ate_end_jtag_reset();
    ate_end_cause(END_JTAG_RESET);
  endtask

  // a start request without polling for ENTERED, for sessions that never get there
  task automatic ate_request(input logic [35:0] word);
    logic [35:0] captured;
    u_ate.cancel();
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    ate_requests = u_qdev.requests;
    ate_clocks_set(1);
    u_mon.arm();
    comp_scan(word, captured);
  endtask

  task automatic expect_watchdog(input string what);
    logic [31:0] value;
    expect_err(ERR_WATCHDOG, what);
    expect_fault(2'b10, what);
    reg_read(A_IRQ_STATUS, value);
    check_eq(value[1:0], 2'b11, {what, ": IRQ_STATUS DONE and ERR"});
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    reg_write(A_FAULT, 32'h3);
  endtask

  // the ATE watchdog at the enter and in a capture, both held by a parked clk_tst
  task automatic t_ate_watchdog();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit entered;
    longint unsigned a;
    longint unsigned earliest;
    longint x0;
    realtime request_time;
    string what;
    ate_end_start(cfg, frame);

    // parked before the request: the switch to clk_tst never completes
    what = "watchdog at the enter";
    u_ate.stop_clock();
    ate_request(frame_word(frame, 1, 0));
    ate_end(1, what);
    a = u_mon.edge0 + 3 + ATE_WATCHDOG;
    end_checks(cfg, a, 1, what);
    expect_watchdog(what);
    u_ate.start_clock();

    // The capture request leaves the framer at the last shift pulse of
    // period 1, and the edge that samples it is one of the two after it.
    // clk_tst parks once the capture runs on clk_sys, so the switch back
    // never completes.
    what = "watchdog in a capture";
    u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 501);
    ate_begin(frame_word(frame, 1, 0), what, entered);
    if (entered) begin
      u_ate.send();
      wait (u_ate.position >= shift_line(frame, 1, frame.chain_len - 1) + 2);
      request_time = u_ate.edge_time;
      @(negedge dom_se);
      u_ate.running = 1'b0;
      earliest = longint'($floor((request_time - real'(SYS_HALF)) / real'(SYS_PERIOD))) + 2 + ATE_WATCHDOG;
      ate_end(1, what);
      u_mon.verify_exit(cfg, earliest - 40, what, x0);
      $display("%s: a between edge %0d and %0d, x0 at %0d, isolation released at %0d", what, earliest,
               earliest + 1, x0, x0 + EXIT_ISO_OFF);
      check(x0 >= longint'(earliest) + 2, {what, ": x0 no earlier than a + 2"});
      check(x0 <= longint'(earliest) + 1 + SWITCH_LATEST, {what, ": dom_clk back on clk_sys by a + 12"});
      check(x0 + EXIT_ISO_OFF <= longint'(earliest) + 1 + ABORT_LIMIT, {what, ": isolation released within the limit"});
      expect_watchdog(what);
      u_ate.start_clock();
    end
    ate_end_summary(test_name);
  endtask

  // QACTIVE in an ATE session with and without WAKE_ABORT
  task automatic t_ate_qactive();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit entered;
    longint x0;
    logic [31:0] value;
    string what;
    ate_end_start(cfg, frame);

    // rising with the accept: an abort at the first owned edge 2
    what = "QACTIVE with the accept";
    u_qdev.active_with_accept = 1;
    ate_request(frame_word(frame, 1, 0));
    ate_end(1, what);
    u_qdev.active_with_accept = 0;
    u_qdev.set_active(1'b0);
    end_checks(cfg, u_mon.edge0 + 2, 1, what);
    expect_err(ERR_NONE, what);

    // in a shift and in a capture window
    end_one(cfg, frame, END_WAKE, PHASE_SHIFT, CLOCK_32, 0);
    end_one(cfg, frame, END_WAKE, PHASE_CAPTURE, CLOCK_32, 0);

    // WAKE_ABORT clear: WAKE_SEEN, and the session runs to its end
    frame.patterns = 2;
    cfg.wake_abort = 0;
    apply_cfg(cfg);
    what = "QACTIVE without WAKE_ABORT";
    u_ate.random_stream(frame_period(frame) * (frame.patterns + 1) + 1, 502);
    ate_begin(frame_word(frame, 1, 0), what, entered);
    if (entered) begin
      u_ate.send();
      wait (u_ate.position >= shift_line(frame, 1, 1));
      u_qdev.set_active(1'b1);
      u_ate.wait_stream_done();
      ate_end(0, what);
      u_qdev.set_active(1'b0);
      u_mon.verify_exit(cfg, u_mon.edge0 + 4, what, x0);
      reg_read(A_STATUS, value);
      check(value[ST_WAKE_SEEN], {what, ": STATUS.WAKE_SEEN"});
      expect_err(ERR_NONE, what);
      check_shift_pulses(frame, u_ate.pulses.size() - 1, what);
    end
    ate_end_summary(test_name);
  endtask

  // trst_n pulses of 1 ns, 5 ns and half a clk_sys period in a shift
  task automatic t_ate_trst_short();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit entered;
    longint unsigned a;
    int unsigned widths[3];
    logic [1023:0] captured;
    string what;
    ate_end_start(cfg, frame);
    widths = '{1000, 5000, SYS_HALF};
    for (int tck_static = 0; tck_static < 2; tck_static++) begin
      foreach (widths[n]) begin
        what = $sformatf("trst_n pulse of %0d ps, tck running", widths[n]);
        if (tck_static) what = $sformatf("trst_n pulse of %0d ps, tck static", widths[n]);
        u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 600 + n);
        ate_begin(frame_word(frame, 1, 0), what, entered);
        if (!entered) continue;
        u_ate.send();
        wait (u_ate.position >= shift_line(frame, 2, 1));
        if (tck_static) u_jtag.stop_clock();
        #(xorshift(x_state) % SYS_PERIOD);
        trst_n = 1'b0;
        a = sampling_edge();
        #(widths[n]);
        trst_n = 1'b1;
        ate_end(1, what);
        end_checks(cfg, a, 0, what);
        if (tck_static) u_jtag.start_clock();
        u_jtag.idle(2);
        dr_length(32, captured, what);
        check_eq(captured[31:0], IDCODE_VALUE, {what, ": IDCODE selected"});
      end
    end
    ate_end_summary(test_name);
  endtask

  // rst_tst_n pulses of 1 ns, 5 ns and half a clk_sys period in a shift
  task automatic t_ate_tst_short();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit entered;
    longint unsigned a;
    int unsigned widths[3];
    string what;
    ate_end_start(cfg, frame);
    widths = '{1000, 5000, SYS_HALF};
    for (int tst_static = 0; tst_static < 2; tst_static++) begin
      foreach (widths[n]) begin
        what = $sformatf("rst_tst_n pulse of %0d ps, clk_tst running", widths[n]);
        if (tst_static) what = $sformatf("rst_tst_n pulse of %0d ps, clk_tst parked", widths[n]);
        u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 620 + n);
        ate_begin(frame_word(frame, 1, 0), what, entered);
        if (!entered) continue;
        u_ate.send();
        wait (u_ate.position >= shift_line(frame, 2, 1));
        if (tst_static) u_ate.stop_clock();
        #(xorshift(x_state) % SYS_PERIOD);
        rst_tst_n = 1'b0;
        a = sampling_edge();
        #(widths[n]);
        rst_tst_n = 1'b1;
        ate_end(1, what);
        end_checks(cfg, a, 0, what);
        if (tst_static) u_ate.start_clock();
      end
    end
    ate_end_summary(test_name);
  endtask

  // a JTAG reset one tck edge after an Update-DR of COMP_CFG and of a network command
  task automatic t_ate_jtag_torn();
    session_cfg_t cfg;
    session_cfg_t lbist;
    ate_frame_t frame;
    logic [1023:0] unused;
    logic [31:0] value;
    longint unsigned updates;
    int unsigned requests;
    int unsigned delivered;
    string what;
    ate_end_start(cfg, frame);
    delivered = 0;

    // START: the session runs once and ends through the abort path, or not at all
    for (int offset = 0; offset < 4; offset++) begin
      what = $sformatf("trst_n %0d tck half periods after the COMP_CFG update", offset);
      u_ate.cancel();
      reg_write(A_FAULT, 32'h3);
      clear_irq();
      ate_requests = u_qdev.requests;
      ate_clocks_set(1);
      u_mon.arm();
      jtag_ir(IR_COMP_MODE);
      u_jtag.scan_to_pause(1'b0, 1024'(frame_word(frame, 1, 0)), COMP_CFG_BITS, unused);
      updates = u_jtag.update_dr_count;
      fork
        u_jtag.pause_to_idle();
        begin
          wait (u_jtag.update_dr_count != updates);
          #(2 * TCK_HALF + offset * TCK_HALF + 100);
          trst_n = 1'b0;
          #(2 * TCK_HALF);
          trst_n = 1'b1;
        end
      join
      repeat (200) @(posedge clk_sys);
      if (u_qdev.requests != ate_requests) begin
        delivered++;
        $display("%s: the request was delivered", what);
        ate_end(1, what);
      end else begin
        $display("%s: the request was dropped", what);
        repeat (ATE_ABORT_SETTLE) @(posedge clk_sys);
        check_eq(u_qdev.requests, ate_requests, {what, ": no quiesce"});
        ate_clocks_set(0);
        u_mon.disarm();
      end
      reg_read(A_COMP_STATUS, value);
      check(!value[CS_REFUSED] && !value[CS_REQUESTED], {what, ": no refusal, no request left"});
    end

    // RUN_SLICE through SIB0: one lbist session or none
    lbist = cfg;
    lbist.pats = 16;
    lbist.chain_len = 8;
    apply_cfg(lbist);
    otp_synthetic(lbist.otp_base, 77);
    for (int offset = 0; offset < 4; offset++) begin
      what = $sformatf("trst_n %0d tck half periods after a network RUN_SLICE", offset);
      clear_irq();
      requests = u_qdev.requests;
      net_start();
      net_select(0);
      net_in[0] = seg_word(1, A_CMD, cmd_word(OP_RUN_SLICE, 1));
      net_scan(net_open, 1);
      updates = u_jtag.update_dr_count;
      fork
        u_jtag.pause_to_idle();
        begin
          wait (u_jtag.update_dr_count != updates);
          #(2 * TCK_HALF + offset * TCK_HALF + 100);
          trst_n = 1'b0;
          #(2 * TCK_HALF);
          trst_n = 1'b1;
        end
      join
      repeat (300) @(posedge clk_sys);
      if (u_qdev.requests != requests) begin
        $display("%s: the command was delivered", what);
        wait_done(longint'(predict(lbist, 1)) + 2000);
        expect_status((1 << ST_DONE) | (1 << ST_ABORTED) | (1 << ST_ATE), 1 << ST_DONE, what);
      end else begin
        $display("%s: the command was dropped", what);
      end
      repeat (ATE_ABORT_SETTLE) @(posedge clk_sys);
      check(u_qdev.requests - requests <= 1, {what, ": never two sessions"});
      net_after_reset(what);
    end
    $display("jtag torn: %0d of 4 COMP_CFG requests delivered", delivered);
  endtask

  // events in the first destination cycles after a system, tester and JTAG reset
  task automatic t_ate_reset_first();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit entered;
    logic [1023:0] unused;
    logic [35:0] captured;
    logic [15:0] value;
    logic [31:0] word;
    longint unsigned updates;
    longint unsigned r;
    longint unsigned taken;
    longint unsigned a;
    int unsigned requests;
    string what;
    ate_end_start(cfg, frame);

    // START or STOP taken around the end of a system reset: refused or
    // ignored in the lockout, never a quiesce
    for (int index = 0; index < 28; index++) begin
      int offset;
      bit stop;
      offset = -16 + 2 * (index % 14);
      stop = index >= 14;
      what = $sformatf("START %0d clk_sys cycles from the end of a system reset", offset);
      if (stop) what = $sformatf("STOP %0d clk_sys cycles from the end of a system reset", offset);
      requests = u_qdev.requests;
      jtag_ir(IR_COMP_MODE);
      u_jtag.scan_to_pause(1'b0, 1024'(frame_word(frame, !stop, stop)), COMP_CFG_BITS, unused);
      check(!unused[16], $sformatf("%s: the update before, hundreds of tck cycles earlier, was not dropped", what));
      #(SYS_HALF / 3);
      rst_sys_n = 1'b0;
      repeat (4) @(posedge clk_sys);
      updates = u_jtag.update_dr_count;
      fork
        u_jtag.pause_to_idle();
        begin
          wait (u_jtag.update_dr_count != updates);
          #(2 * TCK_HALF);
          taken = sampling_edge();
        end
        begin
          repeat (10 + offset) @(posedge clk_sys);
          #(SYS_HALF / 3);
          rst_sys_n = 1'b1;
          r = sampling_edge();
        end
      join
      $display("%s: update taken at r %s %0d", what, taken >= r ? "+" : "-",
               taken >= r ? taken - r : r - taken);
      wait_ready(400);
      repeat (ATE_ABORT_SETTLE) @(posedge clk_sys);
      check_eq(u_qdev.requests, requests, {what, ": no quiesce"});
      comp_status_apb(value);
      check(!value[CS_REQUESTED] && !value[CS_ENTERED], {what, ": no request pending"});
      $display("%s: REFUSED %b", what, value[CS_REFUSED]);

      // a word taken in the reset waits for its end, so every START reaches the lockout
      if (stop) check(!value[CS_REFUSED], {what, ": STOP with no session ignored"});
      else check(value[CS_REFUSED], {what, ": START refused in the reset lockout"});
    end

    // a start code from the first tester edge after a system reset: the
    // framer is not armed
    system_reset(5);
    u_ate.random_stream(frame_period(frame) * 2, 730);
    u_ate.send();
    wait_ready(400);
    repeat (ATE_ABORT_SETTLE) @(posedge clk_sys);
    comp_status_apb(value);
    check(!value[CS_RUNNING], "start code after a system reset: not RUNNING");
    begin
      int unsigned shifts;
      shifts = 0;
      foreach (u_ate.pulses[n]) shifts += u_ate.pulses[n] != 0;
      check_eq(shifts, 0, "start code after a system reset: no shift pulse");
    end
    u_ate.cancel();

    // a valid START afterwards is taken once
    apply_cfg(cfg);
    reg_write(A_IRQ_EN, 32'h1);
    u_ate.random_stream(100, 7);
    ate_begin(frame_word(frame, 1, 0), "START after the system resets", entered);
    comp_scan(frame_word(frame, 0, 1), captured);
    ate_end(1, "START after the system resets");

    // tester reset in a shift, then a start code from the first tester edge
    // after it: the session ends through the abort path and the code is ignored
    for (int variant = 0; variant < 3; variant++) begin
      string events[3] = '{"a start code", "STOP", "START"};
      what = {"tester reset, then ", events[variant]};
      u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 700 + variant);
      ate_begin(frame_word(frame, 1, 0), what, entered);
      if (!entered) continue;
      u_ate.send();
      wait (u_ate.position >= shift_line(frame, 1, 1));
      if (variant > 0) begin
        jtag_ir(IR_COMP_MODE);
        u_jtag.scan_to_pause(1'b0, 1024'(frame_word(frame, variant == 2, variant == 1)), COMP_CFG_BITS, unused);
      end
      @(negedge clk_tst);
      #(TST_HALF / 2);
      rst_tst_n = 1'b0;
      a = sampling_edge();
      repeat (3) @(posedge clk_tst);
      #(TST_HALF / 2);
      rst_tst_n = 1'b1;
      if (variant == 0) begin
        u_ate.random_stream(frame_period(frame) * 2, 710);
        u_ate.send();
      end else begin
        u_jtag.pause_to_idle();
      end
      ate_end(1, what);
      end_checks(cfg, a, 0, what);
      if (variant == 0) begin
        int unsigned shifts;
        shifts = 0;
        foreach (u_ate.pulses[n]) shifts += u_ate.pulses[n] != 0;
        check_eq(shifts, 0, {what, ": no shift pulse after the tester reset"});
      end
      comp_status_apb(value);
      check_eq(value[CS_REFUSED], variant == 2, {what, ": REFUSED only for the START"});
    end

    // JTAG reset across the capture request of period 2
    what = "JTAG reset ending at the capture request";
    u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 720);
    ate_begin(frame_word(frame, 1, 0), what, entered);
    if (entered) begin
      u_ate.send();
      wait (u_ate.position >= shift_line(frame, 2, 0));
      #(TST_HALF / 2);
      trst_n = 1'b0;
      a = sampling_edge();
      wait (u_ate.position >= shift_line(frame, 2, frame.chain_len - 1) + 1);
      trst_n = 1'b1;
      ate_end(1, what);
      end_checks(cfg, a, 0, what);
    end
    ate_end_summary(test_name);
  endtask
