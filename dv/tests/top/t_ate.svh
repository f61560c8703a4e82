  typedef struct {
    int unsigned chain_len;
    int unsigned warmup;
    int unsigned k;
    int unsigned patterns;
  } ate_frame_t;

  localparam int unsigned ATE_ABORT_SETTLE = 600;

  // clk_sys cycles between parking clk_tst and the abort
  int unsigned park_wait = 30;

  // model case of an ATE session
  logic [35:0] ate_case_comp;
  logic [31:0] ate_case_capture;
  logic [31:0] ate_case_mask[5];
  int unsigned ate_case_patterns;

  int unsigned ate_requests;

  function automatic int unsigned frame_period(ate_frame_t frame);
    return 4 + frame.warmup + frame.chain_len + frame.k;
  endfunction

  function automatic ate_frame_t frame_of(logic [35:0] word);
    ate_frame_t frame;
    frame.chain_len = word[8:1];
    frame.warmup = word[12:9];
    frame.k = word[18:13];
    frame.patterns = word[34:19];
    return frame;
  endfunction

  function automatic logic [35:0] frame_word(ate_frame_t frame, bit start, bit stop);
    return comp_word(start, frame.chain_len, frame.warmup, frame.k, frame.patterns, stop);
  endfunction

  // stream line of mask-load cycle m, warm-up cycle t and shift j of period p
  function automatic int unsigned mask_line(ate_frame_t frame, int unsigned p, int unsigned m);
    return 1 + p * frame_period(frame) + m;
  endfunction

  function automatic int unsigned warmup_line(ate_frame_t frame, int unsigned p, int unsigned t);
    return 1 + p * frame_period(frame) + 4 + t;
  endfunction

  function automatic int unsigned shift_line(ate_frame_t frame, int unsigned p, int unsigned j);
    return 1 + p * frame_period(frame) + 4 + frame.warmup + j;
  endfunction

  // the monitor follows the group clocks only while they run on clk_sys
  task automatic ate_clocks_set(input bit value);
    @(negedge clk_sys);
    #1;
    ate_clocks = value;
  endtask

  // test-point registers of the case, written only when it gives them
  bit ate_case_has_tp;
  logic ate_case_tp_enable;
  bit ate_case_has_ate_tp;
  logic [31:0] ate_case_ate_tp;

  task automatic load_ate_case(output bit ok);
    string dir;
    ok = 0;
    if (!$value$plusargs("ate_case=%s", dir)) begin
      fail("this test needs +ate_case=<folder> from the reference model");
      return;
    end
    load_ate_case_dir(dir, ok);
  endtask

  task automatic load_ate_case_dir(input string dir, output bit ok);
    string key;
    logic [63:0] value;
    int file;
    int fields;
    int unsigned seen;
    ok = 0;
    ate_case_has_tp = 0;
    ate_case_has_ate_tp = 0;
    file = $fopen({dir, "/ate_cfg.txt"}, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s/ate_cfg.txt", dir));
      return;
    end
    seen = 0;
    while (!$feof(file)) begin
      fields = $fscanf(file, "%s %h\n", key, value);
      if (fields <= 0) break;
      if (fields != 2) begin
        fail($sformatf("%s/ate_cfg.txt: unparsed line at key '%s'", dir, key));
        $fclose(file);
        return;
      end
      case (key)
        "COMP_CFG": ate_case_comp = value[35:0];
        "CFG_CAPTURE": ate_case_capture = value[31:0];
        "ATE_MASK0": ate_case_mask[0] = value[31:0];
        "ATE_MASK1": ate_case_mask[1] = value[31:0];
        "ATE_MASK2": ate_case_mask[2] = value[31:0];
        "ATE_MASK3": ate_case_mask[3] = value[31:0];
        "ATE_MASK4": ate_case_mask[4] = value[31:0];
        "PATTERNS": ate_case_patterns = value[31:0];
        "CFG_TP": begin
          ate_case_has_tp = 1;
          ate_case_tp_enable = value[0];
          seen--;
        end
        "ATE_TP": begin
          ate_case_has_ate_tp = 1;
          ate_case_ate_tp = value[31:0];
          seen--;
        end
        default: begin
          fail($sformatf("%s/ate_cfg.txt: unknown key '%s'", dir, key));
          $fclose(file);
          return;
        end
      endcase
      seen++;
    end
    $fclose(file);
    if (seen != 8) begin
      fail($sformatf("%s/ate_cfg.txt: %0d of 8 keys", dir, seen));
      return;
    end
    check(ate_case_comp[0], "case COMP_CFG has START set");
    check_eq(ate_case_comp[34:19], ate_case_patterns, "case PATTERNS matches COMP_CFG");
    u_ate.load_stream({dir, "/ate_stream.txt"}, ok);
  endtask

  bit ate_begin_request;
  logic [35:0] ate_begin_word;
  string ate_begin_what;
  bit ate_begin_entered;

  task automatic ate_begin(input logic [35:0] word, input string what, output bit entered);
    wait (!ate_begin_request);
    ate_begin_word = word;
    ate_begin_what = what;
    ate_begin_request = 1;
    wait (!ate_begin_request);
    entered = ate_begin_entered;
  endtask

  initial begin
    forever begin
      wait (ate_begin_request);
      ate_begin_body(ate_begin_word, ate_begin_what, ate_begin_entered);
      ate_begin_request = 0;
    end
  end

  // request through the TAP and poll until ENTERED or REFUSED, as a tester does
  task automatic ate_begin_body(input logic [35:0] word, input string what, output bit entered);
    logic [35:0] captured;
    logic [15:0] value;
    logic [31:0] status;
    entered = 0;
    u_ate.cancel();
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    ate_requests = u_qdev.requests;
    ate_clocks_set(1);
    u_mon.arm();
    comp_scan(word, captured);
    poll_comp_status((1 << CS_ENTERED) | (1 << CS_REFUSED), 40, value);
    if (!value[CS_ENTERED]) begin
      fail($sformatf("%s: not entered, COMP_STATUS 0x%04h", what, value));
      return;
    end
    check(!value[CS_REQUESTED], {what, ": REQUESTED cleared once entered"});
    reg_read(A_STATUS, status);
    check(status[ST_BUSY] && status[ST_ATE], {what, ": STATUS.BUSY and STATUS.ATE"});
    check_eq(status[11:8], PHASE_ATE, {what, ": STATUS.PHASE ATE"});
    reg_read(A_PREDICT, status);
    check_eq(status, 0, {what, ": PREDICT stays 0"});
    entered = 1;
  endtask

  bit ate_end_request;
  bit ate_end_aborted;
  string ate_end_what;

  task automatic ate_end(input bit aborted, input string what);
    wait (!ate_end_request);
    ate_end_aborted = aborted;
    ate_end_what = what;
    ate_end_request = 1;
    wait (!ate_end_request);
  endtask

  initial begin
    forever begin
      wait (ate_end_request);
      ate_end_body(ate_end_aborted, ate_end_what);
      ate_end_request = 0;
    end
  end

  // end of a session, normal or through the abort path
  task automatic ate_end_body(input bit aborted, input string what);
    logic [31:0] status;
    logic [31:0] value;
    longint measured;
    wait_done(20000);
    u_ate.cancel();
    ate_clocks_set(0);
    u_mon.disarm();
    reg_read(A_STATUS, status);
    check(status[ST_DONE] && status[ST_ATE] && !status[ST_BUSY], $sformatf("%s: STATUS 0x%08h, expected DONE and ATE",
                                                                           what, status));
    check(!status[ST_PASS], {what, ": no STATUS.PASS"});
    check_eq(status[ST_ABORTED], aborted, {what, ": STATUS.ABORTED"});
    reg_read(A_COMP_STATUS, value);
    check(value[CS_ENDED], {what, ": COMP_STATUS.ENDED"});
    check(!value[CS_REQUESTED], {what, ": COMP_STATUS.REQUESTED clear"});
    reg_read(A_IRQ_STATUS, value);
    check(value[IRQ_DONE], {what, ": IRQ_STATUS.DONE"});
    reg_read(A_PREDICT, value);
    check_eq(value, 0, {what, ": PREDICT"});
    reg_read(A_CYCLES, value);
    measured = u_mon.measured();
    $display("%s: CYCLES %0d, port count %0d", what, value, measured);
    check_eq(value, measured, {what, ": CYCLES vs port count"});

    // the request is not taken twice
    repeat (ATE_ABORT_SETTLE) @(posedge clk_sys);
    check_eq(u_qdev.requests - ate_requests, 1, {what, ": one quiesce, none after the end"});
    check(qreq_n, {what, ": qreq_n high after the end"});
  endtask

  bit check_shift_pulses_request;
  ate_frame_t check_shift_pulses_frame;
  int unsigned check_shift_pulses_last_line;
  string check_shift_pulses_what;

  task automatic check_shift_pulses(input ate_frame_t frame, input int unsigned last_line, input string what);
    wait (!check_shift_pulses_request);
    check_shift_pulses_frame = frame;
    check_shift_pulses_last_line = last_line;
    check_shift_pulses_what = what;
    check_shift_pulses_request = 1;
    wait (!check_shift_pulses_request);
  endtask

  initial begin
    forever begin
      wait (check_shift_pulses_request);
      check_shift_pulses_body(check_shift_pulses_frame, check_shift_pulses_last_line, check_shift_pulses_what);
      check_shift_pulses_request = 0;
    end
  end

  // group clock pulses at tester edges, against the framing of the specification
  task automatic check_shift_pulses_body(input ate_frame_t frame, input int unsigned last_line, input string what);
    int errors;
    int unsigned shifts;
    int unsigned period;
    bit want;
    errors = 0;
    shifts = 0;
    period = frame_period(frame);
    for (int unsigned n = 0; n < u_ate.pulses.size() && n <= last_line; n++) begin
      want = 0;
      if (n >= 6 + frame.warmup) begin
        want = (n - 6 - frame.warmup) / period <= frame.patterns && (n - 6 - frame.warmup) % period < frame.chain_len;
      end
      shifts += want;
      if (u_ate.pulses[n] != (want ? 4'hF : 4'h0)) begin
        errors++;
        if (errors <= 5)
          fail($sformatf("%s: line %0d: group clocks %b at the tester edge, expected %b", what, n, u_ate.pulses[n],
                         want ? 4'hF : 4'h0));
      end
    end
    tb_log::checks++;
    $display("%s: %0d shift pulses checked at %0d tester edges, %0d errors", what, shifts,
             last_line + 1 < u_ate.pulses.size() ? last_line + 1 : u_ate.pulses.size(), errors);
    if (errors > 5) fail($sformatf("%s: %0d tester edges with wrong group clocks", what, errors));
  endtask

  task automatic ate_case_setup(output bit ok);
    load_ate_case(ok);
    if (!ok) return;
    ate_case_registers();
  endtask

  task automatic ate_case_setup_dir(input string dir, output bit ok);
    load_ate_case_dir(dir, ok);
    if (!ok) return;
    ate_case_registers();
  endtask

  // a case without CFG_TP is one of TP_ENABLE clear
  task automatic ate_case_registers();
    reg_write(A_CFG_CAPTURE, ate_case_capture);
    for (int k = 0; k < 5; k++) reg_write(A_ATE_MASK + 12'(4 * k), ate_case_mask[k]);
    if (ate_case_has_tp) reg_write(A_CFG_TP, 32'(ate_case_tp_enable));
    else if (u_mon.tp_enable) reg_write(A_CFG_TP, 32'h0);
    if (ate_case_has_ate_tp) reg_write(A_ATE_TP, ate_case_ate_tp);
  endtask

  // a full session of the case; the tester stops clk_tst at the given lines
  task automatic ate_case_session(input int unsigned stops[$], input string what);
    ate_frame_t frame;
    bit entered;
    logic [15:0] value;
    logic [31:0] word;
    frame = frame_of(ate_case_comp);
    ate_begin(ate_case_comp, what, entered);
    if (!entered) return;
    repeat (xorshift(x_state) % 20) @(posedge clk_tst);
    u_ate.send();
    do reg_read(A_COMP_STATUS, word); while (!word[CS_RUNNING] && u_ate.position < 40);
    check(word[CS_RUNNING], {what, ": COMP_STATUS.RUNNING after the start code"});
    foreach (stops[n]) begin
      wait (u_ate.position >= stops[n]);
      u_ate.stop_clock();
      repeat (40 + xorshift(x_state) % 60) @(posedge clk_sys);
      #(xorshift(x_state) % SYS_PERIOD);
      u_ate.start_clock();
    end
    u_ate.wait_stream_done();
    ate_end(0, what);
    $display("%s: %0d ate_so bits compared, %0d mismatching lines", what, u_ate.compared, u_ate.mismatches);
    check(u_ate.compared > 0, {what, ": ate_so compared"});
    check_eq(u_ate.mismatches, 0, {what, ": ate_so lines mismatching"});
    check_shift_pulses(frame, u_ate.pulses.size() - 1, what);
    reg_read(A_COMP_STATUS, word);
    check(!word[CS_OVERRUN] && !word[CS_REFUSED], {what, ": no OVERRUN, no REFUSED"});
    comp_status_tap(value);
    check(value[CS_ENDED] && !value[CS_REQUESTED], {what, ": ENDED and no request seen through the TAP"});
  endtask

  // a model LBIST slice straight after, unchanged by the ATE session
  task automatic lbist_after(input string what);
    session_cfg_t cfg;
    bit with_model;
    cfg = default_cfg();
    prepare_records(cfg, with_model);
    clear_irq();
    run_session(cfg, OP_RUN_SLICE, 7, 1, what);
    if (with_model) begin
      check_model_slice(cfg, 7, 1, what);
      expect_status((1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_ATE), 1 << ST_PASS, what);
    end
  endtask

  task automatic t_ate_session();
    session_cfg_t cfg;
    bit ok;
    int unsigned stops[$];
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);
    ate_case_setup(ok);
    if (!ok) return;
    ate_case_session(stops, test_name);
    lbist_after({test_name, ": lbist after"});
  endtask

  // clk_tst parked in a shift, a capture window and a mask load
  task automatic t_ate_clock_stop();
    session_cfg_t cfg;
    bit ok;
    ate_frame_t frame;
    int unsigned stops[$];
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);
    ate_case_setup(ok);
    if (!ok) return;
    frame = frame_of(ate_case_comp);
    stops.push_back(shift_line(frame, 1, frame.chain_len / 2));
    stops.push_back(shift_line(frame, 1, frame.chain_len) + frame.k / 2);
    if (frame.patterns >= 2) stops.push_back(mask_line(frame, 2, 1));
    ate_case_session(stops, "clock stop");
  endtask

  // timing frame for tests that judge control, not data
  function automatic ate_frame_t control_frame(session_cfg_t cfg);
    ate_frame_t frame;
    frame.chain_len = 24;
    frame.warmup = 6;
    frame.k = k_min(cfg) + 4;
    frame.patterns = 12;
    return frame;
  endfunction

  // first clk_sys edge after time t
  function automatic longint unsigned sys_edge_after(realtime t);
    return longint'((t - real'(SYS_HALF)) / real'(SYS_PERIOD)) + 2;
  endfunction

  bit abort_figures_request;
  longint unsigned abort_figures_a;
  string abort_figures_what;
  bit abort_figures_limit_checked;

  task automatic abort_figures(input longint unsigned a, input string what, input bit limit_checked);
    wait (!abort_figures_request);
    abort_figures_a = a;
    abort_figures_what = what;
    abort_figures_limit_checked = limit_checked;
    abort_figures_request = 1;
    wait (!abort_figures_request);
  endtask

  initial begin
    forever begin
      wait (abort_figures_request);
      abort_figures_body(abort_figures_a, abort_figures_what, abort_figures_limit_checked);
      abort_figures_request = 0;
    end
  end

  // ports after an abort at edge a
  task automatic abort_figures_body(input longint unsigned a, input string what, input bit limit_checked);
    longint rst_edge;
    longint iso_edge;
    longint se_edge;
    rst_edge = u_mon.find(u_mon.T_RST, 1'b0, a);
    iso_edge = u_mon.find(u_mon.T_ISO, 1'b0, a);
    se_edge = u_mon.find(u_mon.T_SE, 1'b0, a);
    $display("%s: dom_rst_n asserted after %0d, isolation released after %0d clk_sys cycles (limit %0d)", what,
             rst_edge - longint'(a), iso_edge - longint'(a), ABORT_LIMIT);
    check(rst_edge >= 0 && iso_edge > rst_edge, {what, ": dom_rst_n asserted before isolation is released"});
    check(se_edge >= 0 && se_edge + 2 <= rst_edge, {what, ": dom_se low for two edges before dom_rst_n"});
    if (limit_checked) begin
      check(rst_edge - longint'(a) <= ABORT_LIMIT, {what, ": dom_rst_n within 24 cycles"});
      check(iso_edge - longint'(a) <= ABORT_LIMIT, {what, ": isolation released within 24 cycles"});
    end
  endtask

  // STOP prepared in Pause-DR, so that its update lands at a known time; the
  // update is taken at the rising tck edge that leaves Update-DR
  task automatic stop_prepare(input ate_frame_t frame);
    logic [1023:0] captured;
    jtag_ir(IR_COMP_MODE);
    u_jtag.scan_to_pause(1'b0, 1024'(frame_word(frame, 0, 1)), COMP_CFG_BITS, captured);
  endtask

  task automatic stop_fire(output longint unsigned a, output int unsigned line);
    longint unsigned updates;
    updates = u_jtag.update_dr_count;
    fork
      u_jtag.pause_to_idle();
    join_none
    wait (u_jtag.update_dr_count != updates);
    #(2 * TCK_HALF);
    a = sys_edge_after($realtime);
    line = u_ate.position;
    wait fork;
  endtask

  task automatic abort_fire(output longint unsigned a, output int unsigned line);
    logic error;
    logic [31:0] unused;
    u_apb.transfer(1'b1, A_CMD, cmd_word(OP_ABORT, 0), 4'hF, -2, unused, error);
    check(!error, "ABORT refused");
    a = u_apb.done_edge;
    line = u_ate.position;
  endtask

  bit ate_abort_one_request;
  ate_frame_t ate_abort_one_frame;
  int unsigned ate_abort_one_source;
  int ate_abort_one_target;
  int ate_abort_one_capture_offset;
  bit ate_abort_one_parked;
  string ate_abort_one_what;

  task automatic ate_abort_one(input ate_frame_t frame, input int unsigned source, input int target,
                               input int capture_offset, input bit parked, input string what);
    wait (!ate_abort_one_request);
    ate_abort_one_frame = frame;
    ate_abort_one_source = source;
    ate_abort_one_target = target;
    ate_abort_one_capture_offset = capture_offset;
    ate_abort_one_parked = parked;
    ate_abort_one_what = what;
    ate_abort_one_request = 1;
    wait (!ate_abort_one_request);
  endtask

  initial begin
    forever begin
      wait (ate_abort_one_request);
      ate_abort_one_body(ate_abort_one_frame, ate_abort_one_source, ate_abort_one_target, ate_abort_one_capture_offset, ate_abort_one_parked, ate_abort_one_what);
      ate_abort_one_request = 0;
    end
  end

  // one session ended by ABORT (source 0) or STOP (source 1) at stream line target,
  // or at offset clk_sys edges after dom_se falls in the capture after that line
  task automatic ate_abort_one_body(input ate_frame_t frame, input int unsigned source, input int target,
                               input int capture_offset, input bit parked, input string what);
    bit entered;
    longint unsigned a;
    int unsigned line;
    u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 77 + target);
    ate_begin(frame_word(frame, 1, 0), what, entered);
    if (!entered) return;
    if (source == 1) stop_prepare(frame);
    if (target >= 0) begin
      u_ate.send();
      wait (u_ate.position >= target);
      if (capture_offset >= 0) repeat (capture_offset) @(posedge clk_sys);
    end
    if (parked) begin
      u_ate.stop_clock();
      repeat (park_wait) @(posedge clk_sys);
    end
    if (source == 0) abort_fire(a, line);
    else stop_fire(a, line);
    if (target >= 0)
      $display("%s: %s taken at clk_sys edge %0d, stream line %0d", what, source == 0 ? "ABORT" : "STOP", a, line);
    else $display("%s: %s taken at clk_sys edge %0d", what, source == 0 ? "ABORT" : "STOP", a);
    ate_end(1, what);
    if (capture_offset >= 0) begin
      longint se_fall;
      se_fall = u_mon.find(u_mon.T_SE, 1'b0, a - 40);
      if (se_fall <= longint'(a)) $display("%s: taken %0d edges after dom_se fell for the capture", what, longint'(a) - se_fall);
      else $display("%s: taken before the capture window", what);
    end
    if (parked) u_ate.start_clock();
    abort_figures(a, what, 1);
  endtask

  task automatic ate_abort_phases(input bit parked);
    session_cfg_t cfg;
    ate_frame_t frame;
    string name;
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);
    frame = control_frame(cfg);
    for (int pass = 0; pass < (parked ? 4 : 2); pass++) begin
      int unsigned source;
      source = pass % 2;
      park_wait = pass < 2 ? 1 : 30;
      name = source == 0 ? "ABORT" : "STOP";
      if (parked) name = $sformatf("%s, clk_tst parked %0d cycles before", name, park_wait);
      ate_abort_one(frame, source, -1, -1, parked, {name, " in the start-code wait"});
      ate_abort_one(frame, source, mask_line(frame, 2, 0), -1, parked, {name, " in a mask load"});
      ate_abort_one(frame, source, warmup_line(frame, 2, 1), -1, parked, {name, " in a warm-up"});
      ate_abort_one(frame, source, shift_line(frame, 2, 8), -1, parked, {name, " in a shift"});
    end

    // Every cycle of a capture window, where dom_clk is on clk_sys already. The
    // sweep starts before the window because an ABORT write takes about 4
    // cycles and a STOP update about 14.
    if (!parked) begin
      for (int source = 0; source < 2; source++) begin
        for (int offset = 0; offset < 24; offset++)
          ate_abort_one(frame, source, shift_line(frame, 2, frame.chain_len - (source == 0 ? 1 : 6)), offset, 0,
                        $sformatf("%s in a capture window, offset %0d", source == 0 ? "ABORT" : "STOP", offset));
      end
    end
  endtask

  task automatic t_ate_abort();
    ate_abort_phases(0);
  endtask

  task automatic t_ate_abort_parked();
    ate_abort_phases(1);
  endtask

  // clk_tst at 80 MHz with K = K_MIN: the acknowledgment is late
  task automatic t_ate_overrun();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit entered;
    logic [31:0] value;
    int unsigned shifts;
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);
    frame = control_frame(cfg);
    frame.k = k_min(cfg);
    // The tester clock runs at about 60 MHz, above the specification's range on purpose,
    // because K_MIN holds the capture at every legal rate. Its phases stay longer than a clk_sys
    // half period, so the clock checkers still apply.
    u_ate.half = 8400;
    u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 5);
    ate_begin(frame_word(frame, 1, 0), "overrun", entered);
    if (!entered) return;
    u_ate.send();
    ate_end(1, "overrun");
    reg_read(A_COMP_STATUS, value);
    check(value[CS_OVERRUN], "COMP_STATUS.OVERRUN");
    shifts = 0;
    foreach (u_ate.pulses[n]) shifts += u_ate.pulses[n] == 4'hF;
    $display("overrun: %0d shift pulses in the session", shifts);
    check_eq(shifts, frame.chain_len, "overrun: pattern 0 shifted, no further pattern");
    check_shift_pulses(frame, shift_line(frame, 0, frame.chain_len), "overrun");
    u_ate.half = TST_HALF;
  endtask

  bit refused_request_request;
  logic [35:0] refused_request_word;
  bit refused_request_k_small;
  string refused_request_what;

  task automatic refused_request(input logic [35:0] word, input bit k_small, input string what);
    wait (!refused_request_request);
    refused_request_word = word;
    refused_request_k_small = k_small;
    refused_request_what = what;
    refused_request_request = 1;
    wait (!refused_request_request);
  endtask

  initial begin
    forever begin
      wait (refused_request_request);
      refused_request_body(refused_request_word, refused_request_k_small, refused_request_what);
      refused_request_request = 0;
    end
  end

  // a refused request changes nothing and starts no later session
  task automatic refused_request_body(input logic [35:0] word, input bit k_small, input string what);
    logic [35:0] captured;
    logic [15:0] value;
    logic [31:0] status_before;
    logic [31:0] status_after;
    int unsigned requests;
    requests = u_qdev.requests;
    reg_read(A_STATUS, status_before);
    comp_scan(word, captured);
    poll_comp_status(1 << CS_REFUSED, 10, value);
    check(value[CS_REFUSED], {what, ": REFUSED"});
    check_eq(value[CS_K_SMALL], k_small, {what, ": K_SMALL"});
    check(!value[CS_REQUESTED] && !value[CS_ENTERED], {what, ": no request pending"});
    repeat (ATE_ABORT_SETTLE) @(posedge clk_sys);
    reg_read(A_STATUS, status_after);
    check_eq(status_after, status_before, {what, ": STATUS unchanged"});
    check_eq(u_qdev.requests, requests, {what, ": no quiesce"});
  endtask

  task automatic t_ate_refused();
    session_cfg_t cfg;
    session_cfg_t lbist;
    ate_frame_t frame;
    ate_frame_t bad;
    logic [35:0] captured;
    logic [1023:0] unused;
    logic [31:0] word;
    logic [15:0] value;
    int unsigned requests;
    int unsigned accepted;
    bit entered;
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);
    otp_synthetic(cfg.otp_base, 31);
    frame = control_frame(cfg);

    // during an lbist session, which runs on unchanged
    lbist = cfg;
    lbist.pats = 32;
    apply_cfg(lbist);
    requests = u_qdev.requests;
    accepted = u_qdev.accepted;
    fork
      run_session(lbist, OP_RUN_SLICE, 2, 1, "lbist around a refused start");
    join_none
    wait (u_qdev.accepted > accepted);
    comp_scan(frame_word(frame, 1, 0), captured);
    poll_comp_status(1 << CS_REFUSED, 10, value);
    check(value[CS_REFUSED] && !value[CS_K_SMALL], "start during lbist: REFUSED");
    wait fork;
    expect_status((1 << ST_ATE) | (1 << ST_ABORTED) | (1 << ST_DONE), 1 << ST_DONE, "lbist around a refused start");
    repeat (2000) @(posedge clk_sys);
    check_eq(u_qdev.requests - requests, 1, "start during lbist: no quiesce after the lbist session");

    // invalid fields
    bad = frame;
    bad.k = k_min(cfg) - 1;
    refused_request(frame_word(bad, 1, 0), 1, "K below K_MIN");
    bad = frame;
    bad.chain_len = 0;
    refused_request(frame_word(bad, 1, 0), 0, "CHAIN_LEN 0");
    bad = frame;
    bad.chain_len = 151;
    refused_request(frame_word(bad, 1, 0), 0, "CHAIN_LEN 151");
    bad = frame;
    bad.patterns = 0;
    refused_request(frame_word(bad, 1, 0), 0, "PATTERNS 0");

    // capture trains outside 1 to 4 pulses
    lbist = cfg;
    lbist.pulses = '{2, 0, 2, 2};
    apply_cfg(lbist);
    refused_request(frame_word(frame, 1, 0), 0, "PULSES 0 in group 1");
    lbist.pulses = '{2, 2, 2, 5};
    apply_cfg(lbist);
    refused_request(frame_word(frame, 1, 0), frame.k < k_min(lbist), "PULSES 5 in group 3");
    apply_cfg(cfg);

    // STOP with no session is ignored, START included
    requests = u_qdev.requests;
    comp_scan(frame_word(frame, 1, 1), captured);
    repeat (ATE_ABORT_SETTLE) @(posedge clk_sys);
    compare_comp_status("STOP with no session", value);
    check_eq(u_qdev.requests, requests, "STOP with no session: no quiesce");

    // a valid request is still taken, and STOP ends it
    u_ate.random_stream(100, 3);
    ate_begin(frame_word(frame, 1, 0), "valid request after the refusals", entered);
    comp_scan(frame_word(frame, 0, 1), captured);
    ate_end(1, "valid request after the refusals");
    reg_read(A_COMP_STATUS, word);
    check(!word[CS_REFUSED] && !word[CS_K_SMALL], "accepted request clears REFUSED and K_SMALL");

    // in the reset lockout: the update is released just after the system reset ends
    requests = u_qdev.requests;
    jtag_ir(IR_COMP_MODE);
    u_jtag.scan_to_pause(1'b0, 1024'(frame_word(frame, 1, 0)), COMP_CFG_BITS, unused);
    system_reset(5);
    u_jtag.pause_to_idle();
    repeat (4) @(posedge clk_sys);
    reg_read(A_STATUS, word);
    check_eq(word[11:8], PHASE_LOCKOUT, "update arrived in the lockout");
    wait_ready(400);
    poll_comp_status(1 << CS_REFUSED, 10, value);
    check(value[CS_REFUSED], "start in the reset lockout: REFUSED");
    repeat (ATE_ABORT_SETTLE) @(posedge clk_sys);
    check_eq(u_qdev.requests, requests, "start in the reset lockout: no quiesce");
  endtask

  // a short lbist session with a reset pulse of another domain in its middle
  task automatic lbist_with_reset(input bit jtag, input string what);
    session_cfg_t cfg;
    int unsigned accepted;
    cfg = default_cfg();
    cfg.pats = 32;
    apply_cfg(cfg);
    otp_synthetic(cfg.otp_base, 41);
    accepted = u_qdev.accepted;
    fork
      run_session(cfg, OP_RUN_SLICE, 1, 1, what);
      begin
        wait (u_qdev.accepted > accepted);
        repeat (2000) @(posedge clk_sys);
        #(SYS_HALF / 3);
        if (jtag) trst_n = 1'b0;
        else rst_tst_n = 1'b0;
        repeat (20) @(posedge clk_sys);
        trst_n = 1'b1;
        rst_tst_n = 1'b1;
      end
    join
    expect_status((1 << ST_ATE) | (1 << ST_ABORTED) | (1 << ST_DONE), 1 << ST_DONE, what);
  endtask

  task automatic t_ate_tst_reset();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit entered;
    logic [31:0] word;
    logic [1023:0] unused;
    longint unsigned a;
    longint unsigned logged;
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);
    frame = control_frame(cfg);

    // tester reset in a shift
    u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 9);
    ate_begin(frame_word(frame, 1, 0), "tester reset", entered);
    if (entered) begin
      u_ate.send();
      wait (u_ate.position >= shift_line(frame, 1, 5));
      #(TST_HALF / 2);
      rst_tst_n = 1'b0;
      a = sys_edge_after($realtime);
      repeat (3) @(posedge clk_tst);
      #1;
      check_eq(ate_so, 0, "tester reset: ate_so 0");
      repeat (2) @(posedge clk_tst);
      #(TST_HALF / 2);
      rst_tst_n = 1'b1;
      ate_end(1, "tester reset");
      abort_figures(a, "tester reset", 0);
    end

    // the next session: requested as the tester reset ends, start code at the fifth tester edge after ENTERED
    u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 10);
    u_ate.cancel();
    jtag_ir(IR_COMP_MODE);
    u_jtag.scan_to_pause(1'b0, 1024'(frame_word(frame, 1, 0)), COMP_CFG_BITS, unused);
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    ate_requests = u_qdev.requests;
    ate_clocks_set(1);
    u_mon.arm();
    #(TST_HALF / 2);
    rst_tst_n = 1'b0;
    repeat (4) @(posedge clk_tst);
    #(TST_HALF / 2);
    rst_tst_n = 1'b1;
    u_jtag.pause_to_idle();
    logged = u_mon.edge_count;
    do reg_read(A_COMP_STATUS, word); while (!word[CS_ENTERED] && u_mon.edge_count - logged < 5000);
    check(word[CS_ENTERED], "session after the tester reset: ENTERED");
    repeat (3) @(posedge clk_tst);
    u_ate.send();
    u_ate.wait_stream_done();
    ate_end(0, "session after the tester reset");
    check_shift_pulses(frame, u_ate.pulses.size() - 1, "session after the tester reset");

    lbist_with_reset(0, "lbist with a tester reset");
  endtask

  task automatic t_ate_jtag_reset();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit entered;
    longint unsigned a;
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);
    frame = control_frame(cfg);
    for (int variant = 0; variant < 2; variant++) begin
      string what;
      what = variant == 0 ? "trst_n in a session" : "Test-Logic-Reset in a session";
      u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 20 + variant);
      ate_begin(frame_word(frame, 1, 0), what, entered);
      if (!entered) continue;
      u_ate.send();
      wait (u_ate.position >= shift_line(frame, 1, 5));
      if (variant == 0) begin
        #(TCK_HALF / 3);
        trst_n = 1'b0;
        a = sys_edge_after($realtime);
        #(4 * TCK_HALF);
        trst_n = 1'b1;
      end else begin
        u_jtag.cycles(1'b1, 5);
        a = sys_edge_after($realtime);
        u_jtag.cycle(1'b0);
      end
      ate_end(1, what);
      abort_figures(a, what, 0);
    end
    lbist_with_reset(1, "lbist with a JTAG reset");
  endtask
