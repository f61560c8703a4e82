  // disturbances of gen_random_case.py, in its order
  localparam int unsigned RANDOM_NONE = 0;
  localparam int unsigned RANDOM_ABORT = 1;
  localparam int unsigned RANDOM_WAKE_ABORT = 2;
  localparam int unsigned RANDOM_WAKE_SEEN = 3;
  localparam int unsigned RANDOM_DENY = 4;
  localparam int unsigned RANDOM_OTP_RETRY = 5;
  localparam int unsigned RANDOM_OTP_FATAL = 6;
  localparam int unsigned RANDOM_RESET = 7;
  localparam int unsigned RANDOM_LOCKED = 8;
  localparam int unsigned RANDOM_DEFECT = 9;
  localparam int unsigned RANDOM_EARLY_ABORT = 10;
  localparam int unsigned RANDOM_PREADY_HOLD = 11;
  localparam int unsigned RANDOM_EXIT_TIMEOUT = 12;
  localparam int unsigned RANDOM_DIAG_ABORT = 13;
  localparam int unsigned RANDOM_DIAG_WAKE = 14;
  localparam int unsigned RANDOM_DIAG_OTP = 15;
  localparam int unsigned RANDOM_DIAG_RESET = 16;

  // where an early abort is placed, and the outcome row of one taken before any accept
  localparam int unsigned EARLY_FETCH = 0;
  localparam int unsigned EARLY_QUIESCE = 1;
  localparam int unsigned EARLY_DENY_WAIT = 2;
  localparam int unsigned EARLY_ACCEPT = 3;
  localparam longint RANDOM_UNOWNED = 'h10000;

  // ATE end causes, and clk_tst around them
  localparam int unsigned ATE_CLOCK_STOP = 0;
  localparam int unsigned ATE_ABORT = 1;
  localparam int unsigned ATE_STOP = 2;
  localparam int unsigned ATE_WAKE = 3;
  localparam int unsigned ATE_TST_RESET = 4;
  localparam int unsigned ATE_JTAG_RESET = 5;
  localparam int unsigned ATE_SYS_RESET = 6;
  localparam int unsigned RANDOM_CLOCK_RUNNING = 0;
  localparam int unsigned RANDOM_CLOCK_PARKED = 1;
  localparam int unsigned RANDOM_CLOCK_STOPPING = 2;

  localparam logic [31:0] RANDOM_STATUS_MASK = (1 << ST_DONE) | (1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_ABORTED)
      | (1 << ST_WAKE_SEEN);
  localparam logic [31:0] RANDOM_RESET_CFG_SESSION = 32'h9604_0010;
  localparam logic [31:0] RANDOM_RESET_CFG_QCH = 32'h0010_1003;
  localparam logic [31:0] RANDOM_RESET_CFG_CAPTURE = 32'h0000_2222;
  localparam int unsigned RANDOM_RESET_STATUS = 32'h0000_0040;
  localparam int unsigned RANDOM_SETTLE = 20000;
  localparam int unsigned RANDOM_QUIET = 1000;
  localparam int unsigned RANDOM_REFUSED_QUIET = 64;

  string ate_end_names[7] = '{"clock stop", "ABORT", "STOP", "QACTIVE", "tester reset", "JTAG reset", "system reset"};
  string random_clock_names[3] = '{"clk_tst running", "clk_tst parked before", "clk_tst stopping after"};

  // random.txt of the case, by "<key> <index>"
  logic [63:0] random_table[string];

  function automatic string random_key(string key, longint index);
    return $sformatf("%s %0d", key, index);
  endfunction

  function automatic bit random_has(string key, longint index);
    return random_table.exists(random_key(key, index));
  endfunction

  function automatic logic [63:0] random_value(string key, longint index = 0);
    if (!random_table.exists(random_key(key, index))) begin
      fail($sformatf("random case has no '%s' at index %0d", key, index));
      return '0;
    end
    return random_table[random_key(key, index)];
  endfunction

  task automatic random_load(input string path, output bit ok);
    int file;
    int fields;
    string key;
    logic [63:0] index;
    logic [63:0] value;
    ok   = 0;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        file
    )) begin
      fields = $fscanf(file, "%s %h %h\n", key, index, value);
      if (fields <= 0) break;
      if (fields != 3) begin
        fail($sformatf("%s: unparsed line at key '%s'", path, key));
        $fclose(file);
        return;
      end
      random_table[random_key(key, longint'(index))] = value[63:0];
    end
    $fclose(file);
    ok = 1;
  endtask

  // session configuration from the case's register words
  function automatic session_cfg_t random_cfg();
    session_cfg_t cfg;
    logic [31:0] word;
    cfg = default_cfg();
    word = case_regs[A_CFG_SESSION];
    cfg.mode = word[1:0];
    cfg.stop_on_fail = word[2];
    cfg.slices = word[9:4];
    cfg.pats = word[20:10];
    cfg.chain_len = word[31:24];
    word = case_regs[A_CFG_CAPTURE];
    for (int g = 0; g < 4; g++) cfg.pulses[g] = word[4*g+:4];
    cfg.group_mask = word[19:16];
    cfg.stagger = word[20];
    cfg.launch = word[21];
    word = case_regs[A_CFG_QCH];
    cfg.qch_retries = word[3:0];
    cfg.retry_wait = word[15:8];
    cfg.reset_hold = word[23:16];
    cfg.wake_abort = word[31];
    cfg.qtimeout = case_regs[A_CFG_QTIMEOUT];
    cfg.otp_base = case_regs[A_CFG_OTP_BASE];
    word = case_regs[A_CFG_OTP];
    cfg.otp_retries = word[3:0];
    cfg.pready_timeout = word[15:8];
    cfg.diag_enable = case_regs[A_CFG_DIAG][0];
    if (case_regs.exists(A_CFG_SHIFT)) cfg.phase = case_regs[A_CFG_SHIFT][3:0];
    if (case_regs.exists(A_CFG_TP)) cfg.tp_enable = case_regs[A_CFG_TP][0];
    if (case_regs.exists(A_ATE_TP)) cfg.ate_tp = case_regs[A_ATE_TP];
    return cfg;
  endfunction

  task automatic random_setup(input session_cfg_t cfg);
    apply_case_regs();
    reg_write(A_IRQ_EN, random_value("irq_en"));
    reg_write(A_FAULT, 32'h3);
    clear_irq();
  endtask

  // RUN with LAUNCH and STAGGER both set: refused with ERR = CFG, no request and no OTP read
  task automatic random_refused(input string what);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    int unsigned requests;
    int unsigned transfers;
    requests  = u_qdev.requests;
    transfers = u_otp.transfers;
    reg_write(A_CFG_CAPTURE, random_value("refuse_capture"));
    command(random_value("op"), random_value("slice"), error, done_edge);
    check(error, $sformatf("%s: command refused with CFG_CAPTURE 0x%08h", what, random_value("refuse_capture")));
    reg_read(A_ERR, value);
    $display("%s: command with CFG_CAPTURE 0x%08h: pslverr %b, ERR 0x%0h", what, random_value("refuse_capture"), error,
             value);
    check_eq(value, random_value("refuse_err"), {what, ": ERR after the refused command"});
    reg_read(A_IRQ_STATUS, value);
    check_eq(value[2:0], random_value("refuse_irq"), {what, ": IRQ_STATUS after the refused command"});
    check_eq(irq, |(value[2:0] & random_value("irq_en")), {what, ": irq after the refused command"});
    reg_read(A_STATUS, value);
    check(!value[ST_BUSY] && value[ST_READY], $sformatf("%s: STATUS 0x%08h after the refused command", what, value));
    repeat (RANDOM_REFUSED_QUIET) @(posedge clk_sys);
    check_eq(u_qdev.requests, requests, {what, ": no request after the refused command"});
    check_eq(u_otp.transfers, transfers, {what, ": no OTP read after the refused command"});
    reg_write(A_CFG_CAPTURE, case_regs[A_CFG_CAPTURE]);
    clear_irq();
  endtask

  // first edge of the session whose accept comes next
  task automatic random_accept(output longint unsigned edge0, input int unsigned prior, input longint unsigned limit);
    longint unsigned start;
    start = u_mon.edge_count;
    while (u_qdev.accepted == prior && u_mon.edge_count - start < limit) @(posedge clk_sys);
    check(u_qdev.accepted != prior, "device accept");
    edge0 = u_qdev.accept_edge + 1;
  endtask

  // qreq_n rising at the ports, or the session ending without one
  task automatic random_wait_end(input longint unsigned limit, input string what);
    logic [31:0] status;
    longint unsigned start;
    start = u_mon.edge_count;
    do begin
      reg_read(A_STATUS, status);
    end while (!u_mon.seen_end && status[ST_BUSY] && u_mon.edge_count - start < limit);
    check(u_mon.seen_end || !status[ST_BUSY], $sformatf("%s: session ended within %0d cycles", what, limit));
  endtask

  task automatic random_defect(input int unsigned kind, input bit value);
    defect_stuck = value && kind == 1;
    defect_slow  = value && kind == 2;
  endtask

  // The testbench defect acts from edge 3 to x0 only. It would otherwise change the domain's state
  // outside the session, which the model takes as the reset state.
  task automatic random_defect_window(input int unsigned kind, input longint unsigned edge0, input longint x0);
    wait_edge(edge0 + 3);
    random_defect(kind, 1);
    wait_edge(edge0 + x0);
    random_defect(kind, 0);
  endtask

  function automatic bit random_diag_kind(int unsigned kind);
    return kind >= RANDOM_DIAG_ABORT && kind <= RANDOM_DIAG_RESET;
  endfunction

  task automatic random_check_registers(input longint a, input bit diag_run, input string what);
    logic [31:0] value;
    reg_read(A_FAIL_MAP, value);
    check_eq(value, random_value("fail_map", a), {what, ": FAIL_MAP vs model"});
    reg_read(A_ERR, value);
    check_eq(value[3:0], random_value("err", a) & 15, {what, ": ERR.CODE"});
    if (value[3:0] == ERR_OTP) check_eq(value[8:4], random_value("err", a) >> 4, {what, ": ERR.SLICE"});
    reg_read(A_IRQ_STATUS, value);
    check_eq(value[2:0], random_value("irq", a), {what, ": IRQ_STATUS"});
    check_eq(irq, |(value[2:0] & random_value("irq_en")), {what, ": irq"});
    expect_fault(2'(random_value("fault", a)), what);
    reg_read(A_DIAG, value);
    check_eq(value, 0, {what, ": DIAG before any diagnostic session"});
    reg_read(A_STATUS, value);
    check_eq(value & random_value("status_mask", a), random_value("status", a), {what, ": STATUS flags"});
    check_eq(value[ST_DIAG_PENDING], diag_run, {what, ": STATUS.DIAG_PENDING"});
  endtask

  // An ABORT before edge 3: in the fetch, the quiesce, the denial wait or around the accept, as
  // planned. Where it lands is judged from the device afterwards.
  task automatic random_early_abort(input longint at, input int unsigned requests, input string what,
                                    output longint unsigned done_edge);
    logic error;
    logic [31:0] value;
    longint unsigned start;
    longint unsigned edge0;
    start = u_mon.edge_count;
    case (random_value("phase"))
      EARLY_FETCH: repeat (at) @(posedge clk_sys);
      EARLY_DENY_WAIT: begin
        while (u_qdev.denied == 0 && u_mon.edge_count - start < 5000) @(posedge clk_sys);
        check(u_qdev.denied != 0, {what, ": denial reached"});
        repeat (at) @(posedge clk_sys);
      end
      EARLY_QUIESCE, EARLY_ACCEPT: begin
        while (u_qdev.requests == requests && u_mon.edge_count - start < 5000) @(posedge clk_sys);
        check(u_qdev.requests != requests, {what, ": request reached"});
        if (random_value("phase") == EARLY_QUIESCE) begin
          repeat (at) @(posedge clk_sys);
        end else begin
          edge0 = u_qdev.request_edge + u_qdev.accept_delay + 1;
          wait_edge(edge0 + at - 3);
        end
      end
      default: fail($sformatf("%s: no early abort placement %0d", what, random_value("phase")));
    endcase
    u_apb.transfer(1'b1, A_CMD, cmd_word(OP_ABORT, 0), 4'hF, -2, value, error);
    check(!error, {what, ": ABORT refused"});
    done_edge = u_apb.done_edge;
  endtask

  // ERR quiet until CFG_QTIMEOUT has passed since E, then QTIMEOUT with the session held in release
  task automatic random_exit_timeout(input string what);
    logic [31:0] value;
    longint unsigned end_edge;
    end_edge = u_mon.edge_end;
    if (u_mon.edge_count + 2 >= end_edge + random_value("exit_quiet")) begin
      fail($sformatf("%s: E + %0d passed before ERR could be read", what, random_value("exit_quiet")));
    end else begin
      wait_edge(end_edge + random_value("exit_quiet"));
      reg_read(A_ERR, value);
      check_eq(value[3:0], random_value("quiet_err") & 15, {what, ": ERR.CODE before the exit timeout"});
      check_eq(fault_inf, random_value("quiet_fault") >> 1, {what, ": fault_inf before the exit timeout"});
    end
    wait_edge(end_edge + random_value("exit_late"));
    reg_read(A_ERR, value);
    check_eq(value[3:0], random_value("err") & 15, {what, ": ERR.CODE after the exit timeout"});
    expect_fault(2'(random_value("fault")), {what, ", exit timeout"});
    reg_read(A_IRQ_STATUS, value);
    check_eq(value[2:0], random_value("irq"), {what, ": IRQ_STATUS after the exit timeout"});
    reg_read(A_STATUS, value);
    check(value[ST_BUSY], {what, ": STATUS.BUSY until qaccept_n rises"});
    check_eq(value[11:8], PHASE_RELEASE, {what, ": STATUS.PHASE after the exit timeout"});
    wait_edge(end_edge + random_value("exit_release"));
  endtask

  // OTP_OPEN and READY while a held transfer stays open, a refused RUN, and both after its release
  task automatic random_open_transfer(input int unsigned holds, input string what);
    logic error;
    logic [31:0] value;
    logic [31:0] err_before;
    longint unsigned done_edge;
    check(u_otp.holds_seen != holds, {what, ": held transfer reached"});
    reg_read(A_STATUS, value);
    check(value[ST_OTP_OPEN] && !value[ST_READY], $sformatf("%s: STATUS 0x%08h, expected OTP_OPEN without READY",
                                                           what, value));
    reg_read(A_ERR, err_before);
    command(random_value("op"), random_value("slice"), error, done_edge);
    check(error, {what, ": RUN refused while the transfer is open"});
    reg_read(A_ERR, value);
    check_eq(value, err_before, {what, ": the refused RUN leaves ERR"});
    reg_read(A_STATUS, value);
    check(value[ST_OTP_OPEN] && !value[ST_BUSY], {what, ": the refused RUN starts nothing"});
    u_otp.hold_release = 1;
    repeat (8) @(posedge clk_sys);
    reg_read(A_STATUS, value);
    check(!value[ST_OTP_OPEN] && value[ST_READY], $sformatf("%s: STATUS 0x%08h after the release, expected READY",
                                                           what, value));
  endtask

  // one session of the case with its disturbance, up to its release
  task automatic random_session(input session_cfg_t cfg, input int unsigned kind, input string what);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned abort_done;
    longint unsigned edge0;
    longint a;
    longint at;
    longint x0;
    longint predict_value;
    longint natural;
    longint iso_edge;
    longint det_edge;
    longint e_last;
    int unsigned prior;
    int unsigned requests;
    int unsigned holds;
    int unsigned slices;
    bit diag_run;
    logic [11:0] addr;
    slices = random_value("slices");
    natural = K_ENTER + slices * longint'(slice_length(cfg));
    at = longint'(int'(random_value("at")));
    a = 0;
    abort_done = 0;
    u_qdev.hold_exit = 1;
    expect_tp_slices(cfg, random_value("op") == OP_RUN && cfg.mode == 1 ? 0 : random_value("slice"), slices);
    u_mon.arm();
    prior = u_qdev.accepted;
    requests = u_qdev.requests;
    holds = u_otp.holds_seen;
    command(random_value("op"), random_value("slice"), error, done_edge);
    check(!error, {what, ": command refused"});

    // an ABORT in the fetch follows the command at once
    if (!(kind == RANDOM_EARLY_ABORT && random_value("phase") == EARLY_FETCH)) begin
      reg_read(A_PREDICT, value);
      if (!model_predict.exists(slices)) fail($sformatf("%s: case has no predict for %0d slices", what, slices));
      else check_eq(value, model_predict[slices], {what, ": PREDICT at the command vs model"});
    end

    case (kind)
      RANDOM_ABORT: begin
        random_accept(edge0, prior, 100000);
        wait_edge(edge0 + at - 3);
        u_apb.transfer(1'b1, A_CMD, cmd_word(OP_ABORT, 0), 4'hF, -2, value, error);
        check(!error, {what, ": ABORT refused"});
        a = longint'(u_apb.done_edge) - longint'(edge0);
      end
      RANDOM_WAKE_ABORT, RANDOM_WAKE_SEEN: begin
        random_accept(edge0, prior, 100000);
        wait_edge(edge0 + at - 1);
        u_qdev.set_active(1'b1);
      end
      RANDOM_LOCKED: begin
        random_accept(edge0, prior, 100000);
        wait_edge(edge0 + at);
        u_apb.write(12'(random_value("locked_addr")), random_value("locked_data"), error);
        check(error, $sformatf("%s: write of 0x%03h while BUSY refused", what, random_value("locked_addr")));
      end
      RANDOM_DEFECT, RANDOM_DIAG_ABORT, RANDOM_DIAG_WAKE, RANDOM_DIAG_OTP, RANDOM_DIAG_RESET: begin
        random_accept(edge0, prior, 100000);
        random_defect_window(random_value("defect"), edge0, random_value("x0"));
      end
      RANDOM_EARLY_ABORT: random_early_abort(at, requests, what, abort_done);
      default: ;
    endcase
    random_wait_end(natural + cfg.reset_hold + RANDOM_SETTLE, what);

    if (kind == RANDOM_EARLY_ABORT) begin
      if (u_qdev.accepted != prior) begin
        a = longint'(abort_done) - longint'(u_qdev.accept_edge + 1);
        $display("%s: ABORT completed at edge %0d of the accepted request", what, a);
        if (a < 0) a = 0;
      end else begin
        $display("%s: ABORT before any accept, %0d requests", what, u_qdev.requests - requests);
        a = RANDOM_UNOWNED;
      end
      if (u_qdev.requests != requests)
        check(u_qdev.request_edge <= abort_done + 1, {what, ": no request after the ABORT completed"});
      if (!random_has("predict", a)) begin
        fail($sformatf("%s: abort edge %0d beyond the model's rows", what, a));
        a = RANDOM_UNOWNED;
      end
    end
    if (kind == RANDOM_EXIT_TIMEOUT) random_exit_timeout(what);
    if (kind == RANDOM_WAKE_ABORT) begin
      a = longint'(u_mon.active_edge) - longint'(u_mon.edge0) + 1;
      if (a < 2) a = 2;
    end
    if (kind == RANDOM_ABORT || kind == RANDOM_WAKE_ABORT) begin
      $display("%s: abort at edge %0d, planned %0d", what, a, at);
      if (!random_has("predict", a)) begin
        fail($sformatf("%s: abort edge %0d outside the model's window around %0d", what, a, at));
        a = at;
      end
    end
    predict_value = random_value("predict", a);
    x0 = random_value("x0", a);
    diag_run = random_value("diag_run") && random_value("fail_map", a) != 0;
    if (kind == RANDOM_EARLY_ABORT && predict_value == 2) begin
      repeat (4) @(posedge clk_sys);
      check_cycles(2, what);
      check(u_mon.find(u_mon.T_ISO, 1'b1, u_mon.trace_start) < 0 && u_mon.find(
            u_mon.T_TEST, 1'b1, u_mon.trace_start) < 0 && u_mon.find(u_mon.T_RST, 1'b0, u_mon.trace_start) < 0, {
            what, ": domain outputs unchanged by the cancelled request"});
      reg_read(A_STATUS, value);
      check(value[ST_BUSY], {what, ": STATUS.BUSY in the held release"});
      check_eq(value[11:8], PHASE_RELEASE, {what, ": STATUS.PHASE in the held release"});
    end else if (predict_value != 0) begin
      repeat (4) @(posedge clk_sys);
      check_cycles(predict_value, what);
      u_mon.verify_timeline(cfg, slices, x0, what);
      u_mon.verify_windows(cfg, what);
      if (random_value("irq_en") & 1 && !(random_value("irq_en") & random_value("irq", a) & 2))
        check_eq(u_mon.find(u_mon.T_IRQ, 1'b1, u_mon.edge0) - u_mon.edge0, predict_value, {what, ": irq at E"});
      if (random_value("first_fail", a) != 0) begin
        e_last   = random_value("first_fail", a);
        det_edge = u_mon.find(u_mon.T_DET, 1'b1, u_mon.edge0) - u_mon.edge0;
        $display("%s: fault_det at e_last + %0d", what, det_edge - e_last);
        check(det_edge > e_last && det_edge <= e_last + FAULT_LIMIT, {what, ": fault_det within 8 cycles"});
      end
      if ((kind == RANDOM_ABORT || kind == RANDOM_WAKE_ABORT || kind == RANDOM_EARLY_ABORT) && a + 2 < natural) begin
        iso_edge = u_mon.find(u_mon.T_ISO, 1'b0, u_mon.edge0 + 3) - longint'(u_mon.edge0);
        $display("%s: isolation released %0d cycles after the abort", what, iso_edge - a);
        check(iso_edge - a <= ABORT_LIMIT, {what, ": isolation released within the specification's 24 cycles"});
      end
      reg_read(A_STATUS, value);
      check(value[ST_BUSY], {what, ": STATUS.BUSY in the held release"});
      check_eq(value[11:8], PHASE_RELEASE, {what, ": STATUS.PHASE in the held release"});
    end else begin
      u_mon.disarm();
      check(!u_mon.seen_accept, {what, ": no session at the ports"});
      reg_read(A_PREDICT, value);
      check_eq(value, 0, {what, ": PREDICT"});
      reg_read(A_CYCLES, value);
      check_eq(value, 0, {what, ": CYCLES"});
    end
    random_check_registers(a, diag_run, what);

    // the last slice's signature stays in the MISR when every slice ran
    if (predict_value > 2 && x0 == natural && (random_value("status", a) & (1 << ST_ABORTED)) == 0) begin
      logic [63:0] misr;
      int unsigned last;
      last = random_value("op") == OP_RUN && cfg.mode == 1 ? slices - 1 : random_value("slice");
      read_misr(misr);
      if (!model_signature.exists(last)) fail($sformatf("%s: case has no signature of slice %0d", what, last));
      else check_eq(misr, model_signature[last], $sformatf("%s: MISR vs model, slice %0d", what, last));
    end

    if (kind == RANDOM_LOCKED) begin
      addr = 12'(random_value("locked_addr"));
      reg_read(addr, value);
      check_eq(value, case_regs.exists(addr) ? case_regs[addr] : 0, {what, ": refused write changed nothing"});
    end
    if (kind == RANDOM_WAKE_ABORT || kind == RANDOM_WAKE_SEEN) u_qdev.set_active(1'b0);

    if (diag_run) begin
      random_diag_session(cfg, kind, what);
    end else begin
      u_qdev.hold_exit = 0;
      wait_idle(RANDOM_SETTLE);
      u_mon.disarm();
      expect_status(random_value("status_mask", a) | (1 << ST_BUSY) | (1 << ST_DIAG_PENDING), random_value(
                    "status", a), what);
      if (kind == RANDOM_PREADY_HOLD) random_open_transfer(holds, what);
    end
  endtask

  // the registers after a system reset that has just ended at edge r
  task automatic random_reset_values(input longint r, input string what);
    logic [31:0] value;
    logic [11:0] cleared[7];
    cleared = '{A_PREDICT, A_CYCLES, A_FAIL_MAP, A_ERR, A_FAULT, A_IRQ_STATUS, A_DIAG};
    check_eq(u_mon.find(u_mon.T_BYPASS, 1'b0, r - 1) - r, random_value("reset_bypass"), {what, ": bypass off"});
    check_eq(u_mon.find(u_mon.T_TEST, 1'b0, r - 1) - r, random_value("reset_bypass"), {what, ": test mode off"});
    check_eq(u_mon.find(u_mon.T_ISO, 1'b0, r - 1) - r, random_value("reset_iso"), {what, ": isolation off"});
    check_eq(u_mon.find(u_mon.T_HOLD, 1'b0, r - 1) - r, random_value("reset_iso"), {what, ": hold off"});
    check_eq(u_mon.find(u_mon.T_RST, 1'b1, r - 1) - r, random_value("reset_rst"), {what, ": dom_rst_n set"});
    reg_read(A_STATUS, value);
    check_eq(value, RANDOM_RESET_STATUS, {what, ": STATUS after the reset"});
    reg_read(A_CFG_SESSION, value);
    check_eq(value, RANDOM_RESET_CFG_SESSION, {what, ": CFG_SESSION after the reset"});
    reg_read(A_CFG_QCH, value);
    check_eq(value, RANDOM_RESET_CFG_QCH, {what, ": CFG_QCH after the reset"});
    if (case_regs.exists(A_CFG_SHIFT)) begin
      reg_read(A_CFG_SHIFT, value);
      check_eq(value, 0, {what, ": CFG_SHIFT after the reset"});
    end
    foreach (cleared[n]) begin
      reg_read(cleared[n], value);
      check_eq(value, 0, $sformatf("%s: register 0x%03h after the reset", what, cleared[n]));
    end
    expect_fault(2'b00, what);
  endtask

  // system reset now, then its release edges and registers
  task automatic random_reset_now(input string what);
    longint r;
    system_reset(5);
    u_qdev.hold_exit = 0;
    r = longint'(u_mon.edge_count) + 1;
    wait_ready(400);
    u_mon.disarm();
    random_reset_values(r, what);
  endtask

  // system reset at the planned edge: reset values and the release edges after it
  task automatic random_reset(input session_cfg_t cfg, input string what);
    logic error;
    longint unsigned done_edge;
    longint unsigned edge0;
    int unsigned prior;
    u_qdev.hold_exit = 1;
    u_mon.arm();
    prior = u_qdev.accepted;
    command(random_value("op"), random_value("slice"), error, done_edge);
    check(!error, {what, ": command refused"});
    random_accept(edge0, prior, 100000);
    wait_edge(edge0 + random_value("at"));
    $display("%s: system reset at edge %0d of the session", what, random_value("at"));
    random_reset_now(what);
  endtask

  // A diagnostic session dropped by a system reset: no quiesce and no OTP read follow, and the
  // buffer reads its reset value.
  task automatic random_diag_dropped(input string what);
    int unsigned requests;
    int unsigned transfers;
    requests  = u_qdev.requests;
    transfers = u_otp.transfers;
    repeat (RANDOM_QUIET) @(posedge clk_sys);
    check_eq(u_qdev.requests, requests, {what, ": no quiesce after the reset"});
    check_eq(u_otp.transfers, transfers, {what, ": no OTP read after the reset"});
    model_diag = '0;
    model_diag_row.delete();
    check_buffer(DIAG_ROWS, DIAG_ROWS, {what, ": buffer after the reset"});
  endtask

  // the rerun of the first failing slice after the release, with the diagnostic disturbance
  task automatic random_diag_session(input session_cfg_t cfg, input int unsigned kind, input string what);
    logic error;
    logic [31:0] value;
    longint unsigned edge0;
    longint unsigned start;
    longint unsigned limit;
    longint a;
    longint at;
    longint x0;
    longint natural;
    longint iso_edge;
    int unsigned prior;
    int unsigned holds;
    int unsigned attempts;
    int unsigned word;
    string name;
    name = {what, ", diagnostic session"};
    natural = K_ENTER + longint'(slice_length(cfg));
    at = longint'(int'(random_value("diag_at")));
    a = 0;
    prior = u_qdev.accepted;
    holds = u_otp.holds_seen;
    word = random_value("diag_word_addr");
    attempts = u_otp.attempts_of(word);
    if (kind == RANDOM_DIAG_OTP) begin
      if (random_value("diag_hold")) begin
        u_otp.inject(word, attempts + 1, u_otp.INJECT_HOLD, 0);
      end else begin
        for (int unsigned n = 1; n <= random_value("diag_count"); n++)
        u_otp.inject(word, attempts + n, random_value("diag_inject") == 0 ? u_otp.INJECT_SLVERR : u_otp.INJECT_CORRUPT);
      end
      if (random_value("diag_hold")) $display("%s: OTP word 0x%0h of interval record %0d held", name, word,
                                              random_value("diag_interval"));
      else $display("%s: OTP word 0x%0h of interval record %0d bad on every attempt", name, word,
                    random_value("diag_interval"));
    end
    if (kind == RANDOM_DIAG_RESET && at < 0) begin
      $display("%s: system reset with the rerun scheduled", name);
      u_mon.arm();
      random_reset_now({name, ", reset while scheduled"});
      random_diag_dropped({name, ", reset while scheduled"});
      return;
    end

    expect_tp_slices(cfg, model_diag[7:3], 1);
    u_mon.arm();
    u_qdev.hold_exit = 0;
    random_accept(edge0, prior, RANDOM_SETTLE);
    if (random_value("defect") != 0) begin
      fork
        begin
          wait_edge(edge0 + 3);
          random_defect(random_value("defect"), 1);
          wait_edge(edge0 + natural);
          random_defect(random_value("defect"), 0);
        end
      join_none
    end
    reg_read(A_STATUS, value);
    check(value[ST_BUSY] && value[ST_DIAG_PENDING] && value[ST_DIAG_SESSION], $sformatf(
          "%s: STATUS 0x%08h, expected BUSY, DIAG_PENDING, DIAG_SESSION", name, value));
    reg_read(A_PREDICT, value);
    check_eq(value, random_value("diag_predict_start"), {name, ": PREDICT vs model"});

    case (kind)
      RANDOM_DIAG_ABORT: begin
        wait_edge(edge0 + at - 3);
        u_apb.transfer(1'b1, A_CMD, cmd_word(OP_ABORT, 0), 4'hF, -2, value, error);
        check(!error, {name, ": ABORT refused"});
        a = longint'(u_apb.done_edge) - longint'(edge0);
      end
      RANDOM_DIAG_WAKE: begin
        wait_edge(edge0 + at - 1);
        u_qdev.set_active(1'b1);
        start = u_mon.edge_count;
        while (!u_mon.seen_active && u_mon.edge_count - start < 100) @(posedge clk_sys);
        check(u_mon.seen_active, {name, ": QACTIVE sampled"});
        a = longint'(u_mon.active_edge) - longint'(edge0) + 1;
        if (a < 2) a = 2;
      end
      RANDOM_DIAG_RESET: begin
        wait_edge(edge0 + at);
        disable fork;
        random_defect(random_value("defect"), 0);
        $display("%s: system reset at edge %0d", name, at);
        random_reset_now({name, ", reset"});
        random_diag_dropped({name, ", reset"});
        return;
      end
      default: ;
    endcase
    if (kind == RANDOM_DIAG_ABORT || kind == RANDOM_DIAG_WAKE) begin
      $display("%s: abort at edge %0d, planned %0d", name, a, at);
      if (!random_has("diag_predict", a)) begin
        fail($sformatf("%s: abort edge %0d outside the model's window around %0d", name, a, at));
        a = at;
      end
    end
    x0 = random_value("diag_x0", a);
    if (x0 < natural) begin
      wait_edge(edge0 + x0);
      random_defect(random_value("defect"), 0);
    end

    limit = random_value("diag_predict_start") + RANDOM_SETTLE;
    start = u_mon.edge_count;
    do begin
      reg_read(A_STATUS, value);
    end while ((value[ST_BUSY] || value[ST_DIAG_PENDING]) && u_mon.edge_count - start < limit);
    u_mon.disarm();
    wait fork;
    if (kind == RANDOM_DIAG_WAKE) u_qdev.set_active(1'b0);
    check(!value[ST_BUSY] && !value[ST_DIAG_PENDING], $sformatf("%s: STATUS 0x%08h after the release", name, value));
    check_eq(value & (RANDOM_STATUS_MASK | (1 << ST_DIAG_SESSION)), random_value("diag_status", a), {
             name, ": STATUS"});
    check_cycles(random_value("diag_predict", a), name);
    u_mon.verify_timeline(cfg, 1, x0, name);
    if ((kind == RANDOM_DIAG_ABORT || kind == RANDOM_DIAG_WAKE) && a + 2 < natural) begin
      iso_edge = u_mon.find(u_mon.T_ISO, 1'b0, u_mon.edge0 + 3) - longint'(u_mon.edge0);
      $display("%s: isolation released %0d cycles after the abort", name, iso_edge - a);
      check(iso_edge - a <= ABORT_LIMIT, {name, ": isolation released within the specification's 24 cycles"});
    end
    reg_read(A_DIAG, value);
    $display("%s: DIAG 0x%08h, expected 0x%08h, undisturbed model 0x%08h", name, value, random_value("diag_word", a),
             model_diag);
    check_eq(value, random_value("diag_word", a), {name, ": DIAG vs model"});
    if (random_has("diag_obs", a)) begin
      reg_read(A_DIAG_OBS, value);
      $display("%s: DIAG_OBS 0x%08h, expected 0x%08h", name, value, random_value("diag_obs", a));
      check_eq(value, random_value("diag_obs", a), {name, ": DIAG_OBS vs model"});
    end
    reg_read(A_ERR, value);
    check_eq(value[3:0], random_value("diag_err", a) & 15, {name, ": ERR.CODE"});
    if (value[3:0] == ERR_OTP) check_eq(value[8:4], random_value("diag_err", a) >> 4, {name, ": ERR.SLICE"});
    reg_read(A_IRQ_STATUS, value);
    check_eq(value[2:0], random_value("diag_irq", a), {name, ": IRQ_STATUS"});
    check_eq(irq, |(value[2:0] & random_value("irq_en")), {name, ": irq"});
    expect_fault(2'(random_value("diag_fault", a)), name);
    if (kind == RANDOM_DIAG_OTP && random_value("diag_hold")) begin
      random_open_transfer(holds, name);
    end else if (kind == RANDOM_DIAG_OTP) begin
      check_eq(u_otp.attempts_of(word) - attempts, random_value("diag_count"), {
               name, ": bad record read RETRIES + 1 times"});
    end

    // without VALID the buffer reads 0
    model_diag = random_value("diag_word", a);
    if (!random_value("diag_valid", a)) model_diag_row.delete();
    check_buffer(DIAG_ROWS, cfg.chain_len, name);
  endtask

  task automatic t_random_lbist();
    string dir;
    session_cfg_t cfg;
    bit ok;
    int unsigned kind;
    int unsigned seed;
    int unsigned word;
    if (!$value$plusargs("case=%s", dir)) begin
      fail("this test needs +case=<folder> from gen_random_case.py");
      return;
    end
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    power_on();
    wait_ready(200);
    load_case(dir);
    load_diag_model(dir);
    random_load({dir, "/random.txt"}, ok);
    if (!ok || !case_loaded || !diag_model_loaded) return;
    cfg  = random_cfg();
    kind = random_value("kind");
    $display("%s: CMD 0x%03h, %0d slices, disturbance %0d at edge %0d", test_name, cmd_word(
             random_value("op"), random_value("slice")), random_value("slices"), kind, int'(random_value("at")));
    foreach (case_regs[address]) $display("%s: register 0x%03h = 0x%08h", test_name, address, case_regs[address]);
    u_otp.seed(seed * 13 + 5, random_value("otp_wait"));
    u_qdev.configure(random_value("accept_delay"), random_value("exit_delay"), random_value("deny_release"),
                     random_value("denials"));
    word = random_value("inject_word");
    if (kind == RANDOM_OTP_RETRY) begin
      for (int unsigned n = 1; n <= random_value("inject_count"); n++)
      u_otp.inject(word, n, random_value("inject_kind") == 0 ? u_otp.INJECT_SLVERR : u_otp.INJECT_CORRUPT);
    end
    if (kind == RANDOM_PREADY_HOLD) begin
      u_otp.inject(random_value("hold_word"), 1, u_otp.INJECT_HOLD, 0);
      $display("%s: OTP word 0x%0h held", test_name, random_value("hold_word"));
    end
    random_setup(cfg);
    if (random_has("refuse", 0) && random_value("refuse")) random_refused(test_name);
    if (kind == RANDOM_RESET) begin
      random_reset(cfg, {test_name, ", reset"});
      random_setup(cfg);
      random_session(cfg, RANDOM_NONE, {test_name, ", after the reset"});
    end else begin
      random_session(cfg, kind, test_name);
    end
    if (kind == RANDOM_OTP_RETRY)
      check_eq(u_otp.attempts_of(word), random_value("inject_count") + 1, $sformatf(
               "%s: OTP word 0x%0h read once more than it failed", test_name, word));
  endtask

  // Outputs in a system reset that came during an ATE session, per edge from the trace: the reset
  // values from the third edge sampling rst_sys_n low (test mode and bypass from the fourth), and
  // dom_clk back on clk_sys from the edge the specification gives for the state of clk_tst.
  task automatic random_ate_reset_outputs(input longint low, input longint r, input longint clocks_from,
                                          input string what);
    logic [15:0] word;
    logic [3:0] clocks;
    int errors;
    errors = 0;
    for (longint e = low + 2; e <= r + 9; e++) begin
      word = u_mon.at(e);
      clocks = u_mon.clocks_at(e);
      if ($isunknown(word) || $isunknown(clocks)) begin
        fail($sformatf("%s: edge %0d not recorded", what, e));
        return;
      end
      if (e < r && (word[u_mon.T_RST] || word[u_mon.T_SE] || !word[u_mon.T_ISO] || !word[u_mon.T_HOLD]
          || !word[u_mon.T_QREQ] || word[u_mon.T_DET] || word[u_mon.T_INF] || word[u_mon.T_IRQ]
          || (e >= low + 3 && !(word[u_mon.T_TEST] && word[u_mon.T_BYPASS])))
          || (e >= clocks_from && clocks != 4'hF)) begin
        errors++;
        if (errors <= 6)
          fail($sformatf("%s: reset edge %0d: clk %b rst_n %b se %b iso %b hold %b bypass %b test %b qreq_n %b", what,
                         e - low + 1, clocks, word[u_mon.T_RST], word[u_mon.T_SE], word[u_mon.T_ISO],
                         word[u_mon.T_HOLD], word[u_mon.T_BYPASS], word[u_mon.T_TEST], word[u_mon.T_QREQ]));
      end
    end
    tb_log::checks++;
    $display("%s: outputs checked from reset edge 3 to r + 9, dom_clk on clk_sys from reset edge %0d, %0d errors",
             what, clocks_from - low + 1, errors);
  endtask

  // A system reset ends the ATE session at once. The port rules are paused around it, because the
  // mux may stay on clk_tst for up to fourteen reset edges, and the outputs are judged from the
  // trace instead.
  task automatic random_ate_system_reset(input int unsigned clock, input string what);
    longint low;
    longint r;
    longint tester_edge;
    longint clocks_from;
    logic [15:0] value;
    logic [31:0] word;
    logic [11:0] cleared[7];
    cleared = '{A_PREDICT, A_CYCLES, A_FAIL_MAP, A_ERR, A_FAULT, A_IRQ_STATUS, A_DIAG};
    u_ate.cancel();
    @(posedge clk_sys);
    armed = 0;
    #(SYS_HALF / 3);
    rst_sys_n = 1'b0;
    low = sampling_edge();
    if (clock == RANDOM_CLOCK_STOPPING) begin
      fork
        stop_at(low + random_value("stop_after"));
      join_none
    end
    repeat (random_value("width") + 24) @(posedge clk_sys);
    #(SYS_HALF / 3);
    rst_sys_n = 1'b1;
    r = longint'(u_mon.edge_count) + 1;
    wait fork;
    wait_ready(400);
    tester_edge = longint'($floor((u_ate.edge_time - real'(SYS_HALF)) / real'(SYS_PERIOD))) + 2;
    clocks_from = tester_edge + 8 > low + 3 ? tester_edge + 8 : low + 3;
    if (clock == RANDOM_CLOCK_RUNNING) clocks_from = low + 13;
    else if (clock == RANDOM_CLOCK_STOPPING && clocks_from < low + 13) clocks_from = low + 13;
    if (u_mon.edge_count < r + 12) wait_edge(r + 12);
    ate_clocks_set(0);
    armed = 1;
    u_mon.disarm();
    random_ate_reset_outputs(low, r, clocks_from, what);
    random_reset_values(r, what);
    compare_comp_status(what, value);
    check_eq(value, random_value("reset_comp_status"), {what, ": COMP_STATUS after the reset"});
    reg_read(A_CFG_CAPTURE, word);
    check_eq(word, RANDOM_RESET_CFG_CAPTURE, {what, ": CFG_CAPTURE after the reset"});
    for (int k = 0; k < 5; k++) begin
      reg_read(A_ATE_MASK + 12'(4 * k), word);
      check_eq(word, 0, $sformatf("%s: ATE_MASK%0d after the reset", what, k));
    end
    repeat (ATE_ABORT_SETTLE) @(posedge clk_sys);
    check_eq(u_qdev.requests - ate_requests, 1, {what, ": one quiesce, none after the reset"});
    check(qreq_n, {what, ": qreq_n high after the reset"});
  endtask

  // one ATE session of the case ended by the drawn cause in the drawn phase
  task automatic random_ate_end(input session_cfg_t cfg, input int unsigned kind, input string what);
    ate_frame_t frame;
    bit entered;
    longint unsigned a;
    longint unsigned updates;
    int unsigned line;
    int unsigned phase;
    int unsigned clock;
    logic [15:0] value;
    logic [31:0] word;
    frame = frame_of(ate_case_comp);
    phase = random_value("phase");
    clock = random_value("clock");
    what  = $sformatf("%s, %s in the %s at line %0d, %s", what, ate_end_names[kind], phase_names[phase],
                      random_value("line"), random_clock_names[clock]);
    ate_begin(ate_case_comp, what, entered);
    if (!entered) return;
    if (kind == ATE_STOP) stop_prepare(frame);
    if (phase == PHASE_START_WAIT) begin
      repeat (random_value("wait")) @(posedge clk_sys);
    end else begin
      repeat (xorshift(x_state) % 20) @(posedge clk_tst);
      u_ate.send();
      wait (u_ate.position >= random_value("line"));
    end
    if (clock == RANDOM_CLOCK_PARKED) begin
      u_ate.stop_clock();
      repeat (PARK_BEFORE) @(posedge clk_sys);
    end

    // ate_so is compared up to the end cause
    case (kind)
      ATE_ABORT: begin
        u_ate.cancel();
        abort_fire(a, line);
      end
      ATE_STOP: begin
        updates = u_jtag.update_dr_count;
        fork
          u_jtag.pause_to_idle();
        join_none
        wait (u_jtag.update_dr_count != updates);
        u_ate.cancel();
        #(2 * TCK_HALF);
        a = sampling_edge();
      end
      ATE_WAKE: begin
        u_ate.cancel();
        u_qdev.set_active(1'b1);
        wait (u_mon.seen_active);
        a = u_mon.active_edge + 1;
      end
      ATE_TST_RESET: begin
        u_ate.cancel();
        #(SYS_HALF / 3);
        rst_tst_n = 1'b0;
        a = sampling_edge();
        fork
          if (clock == RANDOM_CLOCK_RUNNING) begin
            repeat (3) @(posedge clk_tst);
            #1;
            check_eq(ate_so, 0, {what, ": ate_so 0 from the third tester edge in reset"});
          end
          begin
            repeat (random_value("width")) @(posedge clk_sys);
            #(SYS_HALF / 3);
            rst_tst_n = 1'b1;
          end
        join_none
      end
      ATE_JTAG_RESET: begin
        u_ate.cancel();
        #(SYS_HALF / 3);
        trst_n = 1'b0;
        a = sampling_edge();
        fork
          begin
            repeat (random_value("width")) @(posedge clk_sys);
            #(SYS_HALF / 3);
            trst_n = 1'b1;
          end
        join_none
      end
      default: begin
        $display("%s: %0d ate_so bits compared before the reset, %0d mismatching lines", what, u_ate.compared,
                 u_ate.mismatches);
        check_eq(u_ate.mismatches, 0, {what, ": ate_so lines mismatching before the end cause"});
        random_ate_system_reset(clock, what);
        u_ate.start_clock();
        return;
      end
    endcase
    if (clock == RANDOM_CLOCK_STOPPING) stop_at(a + random_value("stop_after"));
    wait fork;
    $display("%s: %0d ate_so bits compared before the end cause, %0d mismatching lines", what, u_ate.compared,
             u_ate.mismatches);
    check_eq(u_ate.mismatches, 0, {what, ": ate_so lines mismatching before the end cause"});

    ate_end(1, what);
    end_checks(cfg, a, random_value("exact"), what);
    reg_read(A_STATUS, word);
    check_eq(word & (RANDOM_STATUS_MASK | (1 << ST_ATE) | (1 << ST_BUSY)), random_value("status"), {what, ": STATUS"});
    comp_status_apb(value);
    check_eq(value & random_value("comp_status_mask"), random_value("comp_status"), {what, ": COMP_STATUS"});
    expect_err(ERR_NONE, what);
    expect_fault(2'b00, what);
    if (kind == ATE_WAKE) u_qdev.set_active(1'b0);
    u_ate.start_clock();
  endtask

  task automatic t_random_ate();
    string dir;
    session_cfg_t cfg;
    bit ok;
    int unsigned kind;
    int unsigned stops[$];
    if (!$value$plusargs("ate_case=%s", dir)) begin
      fail("this test needs +ate_case=<folder> from gen_random_case.py");
      return;
    end
    random_load({dir, "/random_ate.txt"}, ok);
    if (!ok) return;
    kind = random_value("kind");
    cfg  = default_cfg();
    cfg.wake_abort = kind == ATE_WAKE;
    start_test(cfg);
    u_jtag.idle(2);
    u_ate.half = random_value("tst_half");
    ate_case_setup(ok);
    if (!ok) return;
    $display("%s: COMP_CFG 0x%09h CFG_CAPTURE 0x%08h clk_tst half period %0d ps, end cause %s", test_name,
             ate_case_comp, ate_case_capture, u_ate.half, ate_end_names[kind]);
    check_eq(ate_case_comp[18:13] >= random_value("k_min"), 1, "case K at or above the model's K_MIN");
    if (kind == ATE_CLOCK_STOP) begin
      $display("%s: clk_tst parked at line %0d", test_name, random_value("stop"));
      stops.push_back(random_value("stop"));
      ate_case_session(stops, test_name);
      return;
    end

    // the disturbed session, then the whole session again against the model
    random_ate_end(cfg, kind, test_name);
    if (kind == ATE_SYS_RESET) begin
      apply_cfg(cfg);
      reg_write(A_IRQ_EN, 32'h1);
    end
    ate_case_setup(ok);
    if (!ok) return;
    ate_case_session(stops, {test_name, ", session again"});
  endtask
