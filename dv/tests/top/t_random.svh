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

  localparam logic [31:0] RANDOM_STATUS_MASK = (1 << ST_DONE) | (1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_ABORTED)
      | (1 << ST_WAKE_SEEN);
  localparam logic [31:0] RANDOM_RESET_CFG_SESSION = 32'h9604_0010;
  localparam logic [31:0] RANDOM_RESET_CFG_QCH = 32'h0010_1003;
  localparam int unsigned RANDOM_RESET_STATUS = 32'h0000_0040;
  localparam int unsigned RANDOM_SETTLE = 20000;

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
    return cfg;
  endfunction

  task automatic random_setup(input session_cfg_t cfg);
    apply_case_regs();
    reg_write(A_IRQ_EN, random_value("irq_en"));
    reg_write(A_FAULT, 32'h3);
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
    check_eq(value & RANDOM_STATUS_MASK, random_value("status", a), {what, ": STATUS flags"});
    check_eq(value[ST_DIAG_PENDING], diag_run, {what, ": STATUS.DIAG_PENDING"});
  endtask

  // one session of the case with its disturbance, up to its release
  task automatic random_session(input session_cfg_t cfg, input int unsigned kind, input string what);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint a;
    longint x0;
    longint predict_value;
    longint natural;
    longint iso_edge;
    longint det_edge;
    longint e_last;
    int unsigned prior;
    int unsigned slices;
    bit diag_run;
    logic [11:0] addr;
    slices = random_value("slices");
    natural = K_ENTER + slices * longint'(slice_length(cfg));
    a = 0;
    u_qdev.hold_exit = 1;
    u_mon.arm();
    prior = u_qdev.accepted;
    command(random_value("op"), random_value("slice"), error, done_edge);
    check(!error, {what, ": command refused"});
    reg_read(A_PREDICT, value);
    if (!model_predict.exists(slices)) fail($sformatf("%s: case has no predict for %0d slices", what, slices));
    else check_eq(value, model_predict[slices], {what, ": PREDICT at the command vs model"});

    case (kind)
      RANDOM_ABORT: begin
        random_accept(edge0, prior, 100000);
        wait_edge(edge0 + random_value("at") - 3);
        u_apb.transfer(1'b1, A_CMD, cmd_word(OP_ABORT, 0), 4'hF, -2, value, error);
        check(!error, {what, ": ABORT refused"});
        a = longint'(u_apb.done_edge) - longint'(edge0);
      end
      RANDOM_WAKE_ABORT, RANDOM_WAKE_SEEN: begin
        random_accept(edge0, prior, 100000);
        wait_edge(edge0 + random_value("at") - 1);
        u_qdev.set_active(1'b1);
      end
      RANDOM_LOCKED: begin
        random_accept(edge0, prior, 100000);
        wait_edge(edge0 + random_value("at"));
        u_apb.write(12'(random_value("locked_addr")), random_value("locked_data"), error);
        check(error, $sformatf("%s: write of 0x%03h while BUSY refused", what, random_value("locked_addr")));
      end
      RANDOM_DEFECT: begin
        random_accept(edge0, prior, 100000);
        random_defect_window(random_value("defect"), edge0, random_value("x0"));
      end
      default: ;
    endcase
    random_wait_end(natural + cfg.reset_hold + RANDOM_SETTLE, what);

    if (kind == RANDOM_WAKE_ABORT) begin
      a = longint'(u_mon.active_edge) - longint'(u_mon.edge0) + 1;
      if (a < 2) a = 2;
    end
    if (kind == RANDOM_ABORT || kind == RANDOM_WAKE_ABORT) begin
      $display("%s: abort at edge %0d, planned %0d", what, a, random_value("at"));
      if (!random_has("predict", a)) begin
        fail($sformatf("%s: abort edge %0d outside the model's window around %0d", what, a, random_value("at")));
        a = random_value("at");
      end
    end
    predict_value = random_value("predict", a);
    x0 = random_value("x0", a);
    diag_run = random_value("diag_run") && random_value("fail_map", a) != 0;
    if (predict_value != 0) begin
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
      if ((kind == RANDOM_ABORT || kind == RANDOM_WAKE_ABORT) && a + 2 < natural) begin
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
    if (predict_value != 0 && x0 == natural && (random_value("status", a) & (1 << ST_ABORTED)) == 0) begin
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
      expect_status(RANDOM_STATUS_MASK | (1 << ST_BUSY) | (1 << ST_DIAG_PENDING), random_value("status", a), what);
    end
  endtask

  // the rerun of the first failing slice after the release
  task automatic random_diag_session(input session_cfg_t cfg, input int unsigned kind, input string what);
    logic [31:0] value;
    longint unsigned edge0;
    longint unsigned start;
    longint unsigned limit;
    int unsigned prior;
    string name;
    name  = {what, ", diagnostic session"};
    prior = u_qdev.accepted;
    u_mon.arm();
    u_qdev.hold_exit = 0;
    random_accept(edge0, prior, RANDOM_SETTLE);
    if (kind == RANDOM_DEFECT) begin
      wait_edge(edge0 + 3);
      random_defect(random_value("defect"), 1);
    end
    reg_read(A_STATUS, value);
    check(value[ST_BUSY] && value[ST_DIAG_PENDING] && value[ST_DIAG_SESSION], $sformatf(
          "%s: STATUS 0x%08h, expected BUSY, DIAG_PENDING, DIAG_SESSION", name, value));
    reg_read(A_PREDICT, value);
    check_eq(value, random_value("diag_predict"), {name, ": PREDICT vs model"});
    if (kind == RANDOM_DEFECT) begin
      wait_edge(edge0 + random_value("diag_x0"));
      random_defect(random_value("defect"), 0);
    end
    limit = random_value("diag_predict") + RANDOM_SETTLE;
    start = u_mon.edge_count;
    do begin
      reg_read(A_STATUS, value);
    end while ((value[ST_BUSY] || value[ST_DIAG_PENDING]) && u_mon.edge_count - start < limit);
    u_mon.disarm();
    check(!value[ST_BUSY] && !value[ST_DIAG_PENDING], $sformatf("%s: STATUS 0x%08h after the release", name, value));
    check_eq(value & (RANDOM_STATUS_MASK | (1 << ST_DIAG_SESSION)), random_value("diag_status"), {name, ": STATUS"});
    check_cycles(random_value("diag_predict"), name);
    u_mon.verify_timeline(cfg, 1, random_value("diag_x0"), name);
    reg_read(A_DIAG, value);
    $display("%s: DIAG 0x%08h, model 0x%08h", name, value, model_diag);
    check_eq(value, random_value("diag", 0), {name, ": DIAG vs model"});
    reg_read(A_IRQ_STATUS, value);
    check_eq(value[2:0], random_value("diag_irq"), {name, ": IRQ_STATUS"});
    check_eq(irq, |(value[2:0] & random_value("irq_en")), {name, ": irq"});
    expect_fault(2'(random_value("diag_fault")), name);
    check_buffer(DIAG_ROWS, cfg.chain_len, name);
  endtask

  // system reset at the planned edge: reset values and the release edges after it
  task automatic random_reset(input session_cfg_t cfg, input string what);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint r;
    int unsigned prior;
    logic [11:0] cleared[7];
    cleared = '{A_PREDICT, A_CYCLES, A_FAIL_MAP, A_ERR, A_FAULT, A_IRQ_STATUS, A_DIAG};
    u_qdev.hold_exit = 1;
    u_mon.arm();
    prior = u_qdev.accepted;
    command(random_value("op"), random_value("slice"), error, done_edge);
    check(!error, {what, ": command refused"});
    random_accept(edge0, prior, 100000);
    wait_edge(edge0 + random_value("at"));
    $display("%s: system reset at edge %0d of the session", what, random_value("at"));
    system_reset(5);
    u_qdev.hold_exit = 0;
    r = longint'(u_mon.edge_count) + 1;
    wait_ready(400);
    u_mon.disarm();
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
    foreach (cleared[n]) begin
      reg_read(cleared[n], value);
      check_eq(value, 0, $sformatf("%s: register 0x%03h after the reset", what, cleared[n]));
    end
    expect_fault(2'b00, what);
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
             random_value("op"), random_value("slice")), random_value("slices"), kind, random_value("at"));
    foreach (case_regs[address]) $display("%s: register 0x%03h = 0x%08h", test_name, address, case_regs[address]);
    u_otp.seed(seed * 13 + 5, random_value("otp_wait"));
    u_qdev.configure(random_value("accept_delay"), random_value("exit_delay"), random_value("deny_release"),
                     random_value("denials"));
    word = random_value("inject_word");
    if (kind == RANDOM_OTP_RETRY) begin
      for (int unsigned n = 1; n <= random_value("inject_count"); n++)
      u_otp.inject(word, n, random_value("inject_kind") == 0 ? u_otp.INJECT_SLVERR : u_otp.INJECT_CORRUPT);
    end
    random_setup(cfg);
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

  task automatic t_random_ate();
    string dir;
    session_cfg_t cfg;
    bit ok;
    int unsigned stops[$];
    if (!$value$plusargs("ate_case=%s", dir)) begin
      fail("this test needs +ate_case=<folder> from gen_random_case.py");
      return;
    end
    random_load({dir, "/random_ate.txt"}, ok);
    if (!ok) return;
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);
    u_ate.half = random_value("tst_half");
    ate_case_setup(ok);
    if (!ok) return;
    $display("%s: COMP_CFG 0x%09h CFG_CAPTURE 0x%08h clk_tst half period %0d ps, parked at line %0d", test_name,
             ate_case_comp, ate_case_capture, u_ate.half, random_value("stop"));
    stops.push_back(random_value("stop"));
    ate_case_session(stops, test_name);
  endtask
