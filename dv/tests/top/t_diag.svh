  localparam int unsigned ST_DIAG_SESSION = 18;
  localparam int unsigned PHASE_RELEASE = 9;
  localparam int unsigned DIAG_ROWS = 150;

  // diagnosis expectations from model.txt of a case
  logic [31:0] model_diag;
  longint unsigned model_diag_predict;
  logic [31:0] model_fail_map;
  logic [159:0] model_diag_row[int unsigned];
  logic [31:0] model_diag_obs;
  bit model_diag_obs_seen;
  bit diag_model_loaded;

  task automatic load_diag_model(input string dir);
    int file;
    int fields;
    string key;
    logic [63:0] index;
    logic [159:0] value;
    diag_model_loaded = 0;
    model_diag = '0;
    model_diag_predict = 0;
    model_fail_map = '0;
    model_diag_row.delete();
    model_diag_obs = '0;
    model_diag_obs_seen = 0;
    file = $fopen({dir, "/model.txt"}, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s/model.txt", dir));
      return;
    end
    while (!$feof(file)) begin
      fields = $fscanf(file, "%s %h %h\n", key, index, value);
      if (fields <= 0) break;
      if (fields != 3) begin
        fail($sformatf("%s/model.txt: unparsed line at key '%s'", dir, key));
        $fclose(file);
        return;
      end
      case (key)
        "diag": model_diag = value[31:0];
        "diag_predict": model_diag_predict = value[63:0];
        "fail_map": model_fail_map = value[31:0];
        "diag_row": model_diag_row[int'(index)] = value;
        "diag_obs": begin
          model_diag_obs = value[31:0];
          model_diag_obs_seen = 1;
        end
        default: ;
      endcase
    end
    $fclose(file);
    diag_model_loaded = 1;
  endtask

  function automatic logic [31:0] cfg_register(session_cfg_t cfg, logic [11:0] addr);
    case (addr)
      A_CFG_SESSION: return session_word(cfg);
      A_CFG_CAPTURE: return capture_word(cfg);
      A_CFG_QCH: return qch_word(cfg);
      A_CFG_QTIMEOUT: return cfg.qtimeout;
      A_CFG_OTP_BASE: return cfg.otp_base;
      A_CFG_OTP: return otp_word(cfg);
      A_CFG_DIAG: return 32'(cfg.diag_enable);
      A_CFG_SHIFT: return 32'(cfg.phase);
      A_CFG_TP: return 32'(cfg.tp_enable);
      A_ATE_TP: return cfg.ate_tp;
      default: return 32'hDEAD_0000 | 32'(addr);
    endcase
  endfunction

  // OTP image and expectations of the case named by plusarg; the case must match cfg
  task automatic diag_case(input string plusarg, input session_cfg_t cfg, output bit ok);
    string dir;
    ok = 0;
    if (!$value$plusargs({plusarg, "=%s"}, dir)) begin
      fail($sformatf("this test needs +%s=<folder> from the reference model", plusarg));
      return;
    end
    u_otp.clear();
    case_regs.delete();
    model_predict.delete();
    model_signature.delete();
    case_loaded = 0;
    load_case(dir);
    load_diag_model(dir);
    foreach (case_regs[addr])
      check_eq(case_regs[addr], cfg_register(cfg, addr), $sformatf("%s: case register 0x%03h", plusarg, addr));
    apply_cfg(cfg);
    ok = case_loaded && diag_model_loaded;
  endtask

  task automatic wait_port_end(input longint unsigned limit, input string what);
    longint unsigned start;
    start = u_mon.edge_count;
    while (!u_mon.seen_end && u_mon.edge_count - start < limit) @(posedge clk_sys);
    check(u_mon.seen_end, {what, ": qreq_n rose at the end"});
  endtask

  task automatic wait_port_accept(input longint unsigned limit, input string what);
    longint unsigned start;
    start = u_mon.edge_count;
    while (!u_mon.seen_accept && u_mon.edge_count - start < limit) @(posedge clk_sys);
    check(u_mon.seen_accept, {what, ": accepted at the ports"});
  endtask

  // the failing session, held in its release by the device so that its own
  // PREDICT and CYCLES can be read before the diagnostic session starts
  task automatic failing_session(input session_cfg_t cfg, input int unsigned op, input int unsigned slice,
                                 input int unsigned slices, input string what);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint measured;
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    reg_write(A_IRQ_EN, 32'h1 << IRQ_DONE);
    u_qdev.hold_exit = 1;
    expect_tp_slices(cfg, op == OP_RUN && cfg.mode == 1 ? 0 : slice, slices);
    u_mon.arm();
    command(op, slice, error, done_edge);
    check(!error, {what, ": command refused"});
    reg_read(A_PREDICT, value);
    check_eq(value, predict(cfg, slices), {what, ": PREDICT at the command vs formula"});
    if (!model_predict.exists(slices)) fail($sformatf("%s: case has no predict for %0d slices", what, slices));
    else check_eq(value, model_predict[slices], {what, ": PREDICT at the command vs model"});
    wait_port_end(longint'(predict(cfg, slices)) + 20000, what);
    repeat (4) @(posedge clk_sys);
    check_eq(u_mon.find(u_mon.T_IRQ, 1'b1, u_mon.edge0) - longint'(u_mon.edge0), u_mon.measured(),
             {what, ": IRQ_STATUS.DONE raised at edge E"});

    check_cycles(longint'(predict(cfg, slices)), what);
    measured = u_mon.measured();
    $display("%s: %0d cycles from qaccept_n to qreq_n", what, measured);

    // the limits hold for 256 patterns of 150 shifts, one slice or 32
    if (cfg.pats == 256 && cfg.chain_len == 150 && (slices == 1 || slices == 32))
      check(measured > 0 && measured <= (slices == 1 ? SLICE_LIMIT : KEYON_LIMIT),
            $sformatf("%s: within the specification's limit of %0d", what, slices == 1 ? SLICE_LIMIT : KEYON_LIMIT));
    reg_read(A_STATUS, value);
    check(value[ST_BUSY] && value[ST_DONE] && value[ST_FAIL] && !value[ST_PASS] && value[ST_DIAG_PENDING],
          $sformatf("%s: STATUS 0x%08h in the release, expected BUSY, DONE, FAIL and DIAG_PENDING", what, value));
    check(!value[ST_DIAG_SESSION], {what, ": DIAG_SESSION clear in the failing session"});
    check_eq(value[11:8], PHASE_RELEASE, {what, ": PHASE in the held release"});
    reg_read(A_FAIL_MAP, value);
    check_eq(value, model_fail_map, {what, ": FAIL_MAP vs model"});
    reg_read(A_IRQ_STATUS, value);
    check_eq(value[2:0], 3'b001, {what, ": IRQ_STATUS after the failing session"});
    expect_fault(2'b01, what);
    u_mon.verify_timeline(cfg, slices, K_ENTER + slices * longint'(slice_length(cfg)), what);
    clear_irq();
    reg_write(A_IRQ_EN, 32'h1 << IRQ_DIAG);
  endtask

  // let the failing session release; the monitor then measures the diagnostic session
  task automatic release_failing();
    u_mon.arm();
    u_qdev.hold_exit = 0;
  endtask

  // diagnostic session up to its accept, with the state seen while it runs
  task automatic diag_running(input session_cfg_t cfg, input int unsigned slice, input string what);
    logic error;
    logic [31:0] value;
    wait_port_accept(20000, what);
    reg_read(A_STATUS, value);
    check(value[ST_BUSY] && value[ST_DIAG_PENDING] && value[ST_DIAG_SESSION],
          $sformatf("%s: STATUS 0x%08h in the diagnostic session, expected BUSY, DIAG_PENDING, DIAG_SESSION", what,
                    value));
    check_eq(value[16:12], slice, {what, ": STATUS.SLICE"});
    reg_read(A_PREDICT, value);
    check_eq(value, predict(cfg, 1), {what, ": PREDICT of the diagnostic session vs formula"});
    check_eq(value, model_diag_predict, {what, ": PREDICT of the diagnostic session vs model"});
    reg_read(A_DIAG, value);
    check_eq(value, 0, {what, ": DIAG while the diagnostic session runs"});
  endtask

  // the end of an undisturbed or shortened diagnostic session, x0 from its edge 0
  task automatic diag_ended(input session_cfg_t cfg, input longint x0, input string what);
    logic [31:0] value;
    longint unsigned start;
    longint irq_edge;
    wait_port_end(longint'(predict(cfg, 1)) + 20000, what);
    repeat (4) @(posedge clk_sys);
    irq_edge = u_mon.find(u_mon.T_IRQ, 1'b1, u_mon.edge0);
    check_eq(irq_edge - longint'(u_mon.edge0), u_mon.measured(), {what, ": IRQ_STATUS.DIAG raised at edge E"});
    start = u_mon.edge_count;
    do begin
      reg_read(A_STATUS, value);
    end while ((value[ST_BUSY] || value[ST_DIAG_PENDING]) && u_mon.edge_count - start < 20000);
    check(!value[ST_BUSY] && !value[ST_DIAG_PENDING], $sformatf("%s: STATUS 0x%08h after the release", what, value));
    check(value[ST_DONE] && value[ST_DIAG_SESSION], {what, ": DONE and DIAG_SESSION after the diagnostic session"});
    u_mon.disarm();
    check_cycles(exit_end(cfg, x0), what);
    u_mon.verify_timeline(cfg, 1, x0, what);
    reg_read(A_IRQ_STATUS, value);
    check(value[IRQ_DONE] && value[IRQ_DIAG], $sformatf("%s: IRQ_STATUS 0x%08h, expected DONE and DIAG", what, value));
  endtask

  // every written row of the capture buffer against the model's unload
  task automatic check_buffer(input int unsigned rows, input int unsigned written, input string what);
    logic [31:0] value;
    logic [159:0] expected;
    logic error;
    int mismatches;
    mismatches = 0;
    for (int unsigned row = 0; row < rows; row++) begin
      reg_write(A_DIAG_ROW, row);
      expected = model_diag_row.exists(row) && row < written ? model_diag_row[row] : '0;
      if (!model_diag_row.exists(row) && model_diag[0] && row < written)
        fail($sformatf("%s: model has no row %0d", what, row));
      for (int unsigned k = 0; k < 5; k++) begin
        u_apb.read(A_DIAG_DATA + 12'(4 * k), value, error);
        check(!error, $sformatf("%s: DIAG_DATA%0d read refused at row %0d", what, k, row));
        if (row == 0 && k == 0)
          check_eq(u_apb.done_edge - u_apb.setup_edge, 2, {what, ": DIAG_DATA read with one wait state"});
        tb_log::checks++;
        if (value != expected[32*k+:32]) begin
          mismatches++;
          if (mismatches <= 8)
            fail($sformatf("%s: row %0d DIAG_DATA%0d 0x%08h, model 0x%08h", what, row, k, value,
                           expected[32*k+:32]));
        end
      end
    end
    if (mismatches > 8) fail($sformatf("%s: %0d buffer words differ from the model", what, mismatches));
    $display("%s: %0d rows of the capture buffer read, %0d words differ", what, rows, mismatches);
  endtask

  task automatic expect_irq_err(input bit value, input string what);
    logic [31:0] irq_status;
    reg_read(A_IRQ_STATUS, irq_status);
    check_eq(irq_status[IRQ_ERR], value, {what, ": IRQ_STATUS.ERR"});
  endtask

  task automatic expect_diag_model(input string what);
    logic [31:0] value;
    reg_read(A_DIAG, value);
    $display("%s: DIAG 0x%08h, model 0x%08h", what, value, model_diag);
    check_eq(value, model_diag, {what, ": DIAG vs model"});
  endtask

  // failing session, diagnostic session and buffer, everything from the model
  task automatic diag_cycle(input session_cfg_t cfg, input int unsigned op, input int unsigned slice,
                            input int unsigned slices, input int unsigned failing, input string what);
    failing_session(cfg, op, slice, slices, {what, ", failing session"});
    release_failing();
    diag_running(cfg, failing, {what, ", diagnostic session"});
    expect_tp_slices(cfg, failing, 1);
    diag_ended(cfg, K_ENTER + longint'(slice_length(cfg)), {what, ", diagnostic session"});
    expect_diag_model(what);
    expect_err(ERR_NONE, what);
    expect_irq_err(0, what);
    check_buffer(DIAG_ROWS, cfg.chain_len, what);
  endtask

  function automatic session_cfg_t diag_cfg();
    session_cfg_t cfg;
    cfg = default_cfg();
    cfg.diag_enable = 1;
    return cfg;
  endfunction

  // a stuck-at and a slow-to-rise defect in slice 7, each present in both sessions
  task automatic t_diag_defects();
    session_cfg_t cfg;
    bit ok;
    string what;
    cfg = diag_cfg();
    start_test(cfg);
    for (int kind = 0; kind < 2; kind++) begin
      what = kind == 0 ? "stuck-at" : "slow-to-rise";
      diag_case(kind == 0 ? "case" : "case2", cfg, ok);
      if (!ok) continue;
      defect_hits = 0;
      defect_stuck = kind == 0;
      defect_slow = kind == 1;
      diag_cycle(cfg, OP_RUN_SLICE, 7, 1, 7, what);
      defect_stuck = 0;
      defect_slow = 0;
      $display("%s: defect changed %0d captured values", what, defect_hits);
      check(defect_hits > 0, {what, ": defect excited"});
      check(model_diag[0], {what, ": the model locates the defect"});
      reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    end
  endtask

  // one failing slice in a key-on session of 32
  task automatic t_diag_keyon();
    session_cfg_t cfg;
    bit ok;
    cfg = diag_cfg();
    cfg.mode = 1;
    cfg.slices = 32;
    start_test(cfg);
    diag_case("case", cfg, ok);
    if (!ok) return;
    u_otp.seed(29, 3);
    check_eq(model_fail_map, 32'h2000, "model fails slice 13 alone");
    diag_cycle(cfg, OP_RUN, 0, 32, 13, "keyon 32");
  endtask

  // defect gone before the diagnostic session
  task automatic t_diag_no_fail();
    session_cfg_t cfg;
    bit ok;
    logic [31:0] value;
    cfg = diag_cfg();
    start_test(cfg);
    diag_case("case", cfg, ok);
    if (!ok) return;
    check(model_diag[1], "model reports NO_FAIL");
    defect_hits = 0;
    defect_stuck = 1;
    failing_session(cfg, OP_RUN_SLICE, 7, 1, "no_fail, failing session");
    defect_stuck = 0;
    check(defect_hits > 0, "no_fail: defect excited");
    release_failing();
    diag_running(cfg, 7, "no_fail, diagnostic session");
    diag_ended(cfg, K_ENTER + longint'(slice_length(cfg)), "no_fail, diagnostic session");
    expect_diag_model("no_fail");
    reg_read(A_DIAG, value);
    check_eq(value[2:0], 3'b010, "no_fail: DIAG NO_FAIL alone");
    check_buffer(DIAG_ROWS, DIAG_ROWS, "no_fail: buffer reads 0 without VALID");
  endtask

  // a failure first seen past pattern 256 of 1024, then chain length 1 with 16 patterns
  task automatic t_diag_long();
    session_cfg_t cfg;
    bit ok;
    cfg = diag_cfg();
    cfg.pats = 1024;
    start_test(cfg);
    diag_case("case", cfg, ok);
    if (ok) begin
      check(model_diag[23:14] > 256, "model failure past pattern 256");
      diag_cycle(cfg, OP_RUN_SLICE, 31, 1, 31, "1024 patterns");
    end

    cfg.pats = 16;
    cfg.chain_len = 1;
    cfg.otp_retries = 0;
    cfg.pready_timeout = 8;
    diag_case("case2", cfg, ok);
    if (!ok) return;
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    diag_cycle(cfg, OP_RUN_SLICE, 0, 1, 0, "chain_len 1");
  endtask

  function automatic int unsigned interval_word(session_cfg_t cfg, int unsigned slice, int unsigned interval,
                                                int unsigned word);
    return cfg.otp_base / 4 + slice * 256 + 16 + 3 * interval + word;
  endfunction

  // last shift edge of interval k's unload window in a slice loaded at edge 5
  function automatic longint interval_end(session_cfg_t cfg, int unsigned interval);
    return K_ENTER + longint'(16 * interval + 16) * (cfg.chain_len + window_length(cfg)) + cfg.chain_len;
  endfunction

  task automatic check_invalid_end(input session_cfg_t cfg, input int unsigned slice, input longint x0,
                                   input bit aborted, input string what);
    logic [31:0] value;
    diag_ended(cfg, x0, what);
    reg_read(A_DIAG, value);
    $display("%s: DIAG 0x%08h", what, value);
    check_eq(value, 32'h4 | (32'(slice) << 3), {what, ": DIAG INVALID and SLICE alone"});
    reg_read(A_STATUS, value);
    check_eq(value[ST_ABORTED], aborted, {what, ": STATUS.ABORTED"});
  endtask

  // a bad CRC and a held PREADY on interval records fetched in mid-session
  task automatic t_diag_otp();
    session_cfg_t cfg;
    bit ok;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned start;
    int unsigned word;
    int unsigned holds;
    cfg = diag_cfg();
    cfg.pats = 128;
    start_test(cfg);
    diag_case("case", cfg, ok);
    if (!ok) return;
    check(model_diag[1], "model: the rerun of a bad final golden finds no failing interval");

    // crc of interval record 3 bad on every attempt
    failing_session(cfg, OP_RUN_SLICE, 3, 1, "bad crc, failing session");
    word = interval_word(cfg, 3, 3, 2);
    for (int n = 1; n <= int'(cfg.otp_retries) + 1; n++)
      u_otp.inject(word, u_otp.attempts_of(word) + n, u_otp.INJECT_CORRUPT);
    release_failing();
    diag_running(cfg, 3, "bad crc, diagnostic session");
    check_invalid_end(cfg, 3, interval_end(cfg, 3), 0, "bad crc on interval record 3");
    check_eq(u_otp.attempts_of(word), cfg.otp_retries + 1, "bad crc: record read RETRIES + 1 times");
    reg_read(A_ERR, value);
    check_eq(value[3:0], ERR_OTP, "bad crc: ERR.CODE");
    check_eq(value[8:4], 3, "bad crc: ERR.SLICE");
    expect_irq_err(1, "bad crc");
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));

    // interval record 4 held
    failing_session(cfg, OP_RUN_SLICE, 3, 1, "held pready, failing session");
    word = interval_word(cfg, 3, 4, 0);
    u_otp.inject(word, u_otp.attempts_of(word) + 1, u_otp.INJECT_HOLD, 0);
    holds = u_otp.holds_seen;
    release_failing();
    diag_running(cfg, 3, "held pready, diagnostic session");
    start = u_mon.edge_count;
    while (u_otp.holds_seen == holds && u_mon.edge_count - start < 20000) @(posedge clk_sys);
    check(u_otp.holds_seen != holds, "held pready: transfer reached");
    repeat (cfg.pready_timeout + 6) @(posedge clk_sys);
    expect_err(ERR_OTP, "held pready: ERR at once");
    expect_status((1 << ST_BUSY) | (1 << ST_OTP_OPEN), (1 << ST_BUSY) | (1 << ST_OTP_OPEN),
                  "held pready: session runs on with OTP_OPEN");
    check_invalid_end(cfg, 3, interval_end(cfg, 4), 0, "held pready on interval record 4");
    expect_irq_err(1, "held pready");
    expect_status(1 << ST_OTP_OPEN, 1 << ST_OTP_OPEN, "held pready: transfer still open");
    command(OP_RUN_SLICE, 3, error, done_edge);
    check(error, "held pready: RUN_SLICE refused while the transfer is open");
    u_otp.hold_release = 1;
    repeat (8) @(posedge clk_sys);
    expect_status((1 << ST_OTP_OPEN) | (1 << ST_READY), 1 << ST_READY, "held pready: transfer closed");
  endtask

  task automatic expect_refused(input int unsigned op, input string what);
    logic error;
    longint unsigned done_edge;
    command(op, 0, error, done_edge);
    check(error, $sformatf("%s: command %0d refused", what, op));
  endtask

  task automatic refusals(input session_cfg_t cfg, input string what);
    logic error;
    expect_refused(OP_RUN, what);
    expect_refused(OP_RUN_SLICE, what);
    expect_refused(OP_CLEAR, what);
    u_apb.write(A_CFG_SESSION, session_word(cfg), error);
    check(error, {what, ": CFG_SESSION write refused"});
    u_apb.write(A_CFG_DIAG, 32'h0, error);
    check(error, {what, ": CFG_DIAG write refused"});
  endtask

  // reset with DIAG_PENDING set, DIAG_DATA read in the first cycle after it
  task automatic reset_pending(input session_cfg_t cfg, input string what);
    logic error;
    logic [31:0] value;
    longint r;
    int unsigned requests;
    int unsigned transfers;
    expect_status(1 << ST_DIAG_PENDING, 1 << ST_DIAG_PENDING, {what, ": DIAG_PENDING before the reset"});
    system_reset(5);
    u_qdev.hold_exit = 0;
    r = longint'(u_mon.edge_count) + 1;
    u_apb.transfer(1'b0, A_DIAG_DATA, '0, 4'h0, -2, value, error);
    $display("%s: DIAG_DATA0 0x%08h pslverr %0b at edge r + %0d", what, value, error, u_apb.done_edge - r);
    check(u_apb.done_edge >= r + 2, {what, ": no completion before edge r + 2"});
    check(!error, {what, ": DIAG_DATA0 read after the reset completes without PSLVERR"});
    check_eq(value, 0, {what, ": DIAG_DATA0 reads its reset value"});
    wait_ready(200);
    reg_read(A_STATUS, value);
    check(!value[ST_DIAG_PENDING] && !value[ST_BUSY], $sformatf("%s: STATUS 0x%08h after the reset", what, value));
    reg_read(A_DIAG, value);
    check_eq(value, 0, {what, ": DIAG after the reset"});
    requests = u_qdev.requests;
    transfers = u_otp.transfers;
    repeat (3000) @(posedge clk_sys);
    check_eq(u_qdev.requests, requests, {what, ": no diagnostic session after the reset"});
    check_eq(u_otp.transfers, transfers, {what, ": no OTP read after the reset"});
    apply_cfg(cfg);
  endtask

  // abort, refused commands and system resets around the diagnostic session
  task automatic t_diag_control();
    session_cfg_t cfg;
    bit ok;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint a;
    cfg = diag_cfg();
    cfg.pats = 64;
    start_test(cfg);
    diag_case("case", cfg, ok);
    if (!ok) return;

    // commands while the rerun is scheduled and while it runs
    failing_session(cfg, OP_RUN_SLICE, 2, 1, "abort, failing session");
    refusals(cfg, "rerun scheduled");
    release_failing();
    diag_running(cfg, 2, "abort, diagnostic session");
    refusals(cfg, "rerun running");
    wait_edge(u_mon.edge0 + 2000);
    command(OP_ABORT, 0, error, done_edge);
    check(!error, "ABORT accepted in the diagnostic session");
    a = longint'(done_edge) - longint'(u_mon.edge0);
    check_invalid_end(cfg, 2, a + 2, 1, "abort in the diagnostic session");
    expect_err(ERR_NONE, "abort in the diagnostic session");
    expect_irq_err(0, "abort in the diagnostic session");
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));

    // system reset in the held release of the failing session
    failing_session(cfg, OP_RUN_SLICE, 2, 1, "reset while scheduled, failing session");
    reset_pending(cfg, "reset while scheduled");

    // system reset in the diagnostic session
    failing_session(cfg, OP_RUN_SLICE, 2, 1, "reset while running, failing session");
    release_failing();
    diag_running(cfg, 2, "reset while running, diagnostic session");
    wait_edge(u_mon.edge0 + 500);
    reset_pending(cfg, "reset while running");

    // a session after both resets
    diag_cycle(cfg, OP_RUN_SLICE, 2, 1, 2, "after the resets");
  endtask

  // the buffer at every row, beyond the last row and while a session runs
  task automatic t_diag_buffer();
    session_cfg_t cfg;
    bit ok;
    logic error;
    logic [31:0] value;
    int unsigned rows[2];
    cfg = diag_cfg();
    cfg.pats = 64;
    start_test(cfg);
    diag_case("case", cfg, ok);
    if (!ok) return;
    check(model_diag[0], "model locates a failing interval");

    failing_session(cfg, OP_RUN_SLICE, 2, 1, "buffer, failing session");
    u_apb.read(A_DIAG_DATA, value, error);
    check(error, "DIAG_DATA0 read refused in the release");
    release_failing();
    diag_running(cfg, 2, "buffer, diagnostic session");
    for (int unsigned k = 0; k < 5; k++) begin
      u_apb.read(A_DIAG_DATA + 12'(4 * k), value, error);
      check(error, $sformatf("DIAG_DATA%0d read refused in the diagnostic session", k));
    end
    diag_ended(cfg, K_ENTER + longint'(slice_length(cfg)), "buffer, diagnostic session");
    expect_diag_model("buffer");
    check_buffer(DIAG_ROWS, DIAG_ROWS, "buffer");

    // rows past the buffer read 0
    rows = '{DIAG_ROWS, 255};
    foreach (rows[n]) begin
      reg_write(A_DIAG_ROW, rows[n]);
      reg_read(A_DIAG_ROW, value);
      check_eq(value, rows[n], $sformatf("DIAG_ROW reads back %0d", rows[n]));
      for (int unsigned k = 0; k < 5; k++) begin
        u_apb.read(A_DIAG_DATA + 12'(4 * k), value, error);
        check(!error, $sformatf("row %0d: DIAG_DATA%0d read completes", rows[n], k));
        check_eq(value, 0, $sformatf("row %0d: DIAG_DATA%0d", rows[n], k));
      end
    end

    // and every row after a CLEAR
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    reg_read(A_DIAG, value);
    check_eq(value, 0, "DIAG after CLEAR");
    model_diag_row.delete();
    model_diag = '0;
    check_buffer(DIAG_ROWS, DIAG_ROWS, "buffer after CLEAR");
  endtask

  // VALID, INTERVAL and PATTERN of DIAG
  localparam logic [31:0] DIAG_LOCATED = 32'h00FF_FF01;

  // an ABORT of the diagnostic session of slice 5 that completes at edge target of it
  task automatic diag_abort_at(input session_cfg_t cfg, input longint target, input string what);
    logic error;
    logic [31:0] value;
    logic [31:0] expected;
    longint a;
    longint x0;
    longint release_edge;
    failing_session(cfg, OP_RUN_SLICE, 5, 1, {what, ", failing session"});
    release_failing();
    diag_running(cfg, 5, {what, ", diagnostic session"});
    wait_edge(u_mon.edge0 + target - 4);
    u_apb.transfer(1'b1, A_CMD, cmd_word(OP_ABORT, 0), 4'hF, 0, value, error);
    check(!error, {what, ": ABORT refused"});
    a = longint'(u_apb.done_edge) - longint'(u_mon.edge0);
    check_eq(a, target, {what, ": ABORT write completes at the planned edge"});
    x0 = a + 2;

    // exit, release and the abort limit
    diag_ended(cfg, x0, what);
    release_edge = u_mon.find(u_mon.T_ISO, 1'b0, u_mon.edge0 + 3) - longint'(u_mon.edge0);
    $display("%s: x0 %0d, isolation released %0d cycles after the write", what, x0, release_edge - a);
    check(release_edge - a <= ABORT_LIMIT, {what, ": isolation release within 24 cycles"});

    // an interval whose last unload came before x0 counts as compared
    expected = 32'h4 | (32'(5) << 3);
    if (model_diag[0] && interval_end(cfg, model_diag[13:8]) < x0) expected |= model_diag & DIAG_LOCATED;
    reg_read(A_DIAG, value);
    $display("%s: DIAG 0x%08h, expected 0x%08h", what, value, expected);
    check_eq(value, expected, {what, ": DIAG"});
    reg_read(A_STATUS, value);
    check(value[ST_ABORTED], {what, ": STATUS.ABORTED"});
    reg_read(A_FAIL_MAP, value);
    check_eq(value, model_fail_map, {what, ": FAIL_MAP of the failing session vs model"});
    expect_fault(2'b01, what);
    expect_err(ERR_NONE, what);
    expect_irq_err(0, what);
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
  endtask

  // slice 5 of the diag_abort_unload case, 32 x 10
  function automatic session_cfg_t short_diag_cfg();
    session_cfg_t cfg;
    cfg = diag_cfg();
    cfg.pats = 32;
    cfg.chain_len = 10;
    cfg.otp_retries = 0;
    cfg.pready_timeout = 1;
    return cfg;
  endfunction

  // ABORT with x0 from the last unload of interval 0 and of the last interval to their compare
  task automatic t_diag_abort_unload();
    session_cfg_t cfg;
    bit ok;
    int unsigned intervals[2];
    longint target;
    cfg = short_diag_cfg();
    start_test(cfg);
    diag_case("case", cfg, ok);
    if (!ok) return;
    check(model_diag[0] && model_diag[13:8] == 0, "model locates interval 0");

    // a PREADY_TIMEOUT of 1 with no retry needs an OTP without wait states
    u_otp.seed(1, 0);

    defect_hits = 0;
    defect_stuck = 1;
    intervals = '{0, cfg.pats / 16 - 1};
    foreach (intervals[n]) begin
      for (longint offset = -2; offset <= 1; offset++) begin
        target = interval_end(cfg, intervals[n]) + offset;
        diag_abort_at(cfg, target, $sformatf("interval %0d, abort at edge %0d", intervals[n], target));
      end
    end
    defect_stuck = 0;
    $display("defect changed %0d captured values", defect_hits);
    check(defect_hits > 0, "defect excited");
  endtask

  // the same pair of sessions undisturbed, buffer included
  task automatic t_diag_short_buffer();
    session_cfg_t cfg;
    bit ok;
    cfg = short_diag_cfg();
    start_test(cfg);
    diag_case("case", cfg, ok);
    if (!ok) return;
    u_otp.seed(1, 0);
    defect_hits = 0;
    defect_stuck = 1;
    diag_cycle(cfg, OP_RUN_SLICE, 5, 1, 5, "32 x 10");
    defect_stuck = 0;
    check(defect_hits > 0, "defect excited");
  endtask
