  // results of the model's model.txt that the capture tests use
  logic [31:0] model_cmd;
  bit model_refused;
  logic [31:0] model_err;
  logic [31:0] model_final_predict;

  task automatic load_model_result(input string dir, output bit ok);
    int file;
    int fields;
    string key;
    logic [63:0] index;
    logic [159:0] value;
    bit seen[string];
    ok = 0;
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
        "cmd": model_cmd = value[31:0];
        "refused": model_refused = value[0];
        "err": model_err = value[31:0];
        "final_predict": model_final_predict = value[31:0];
        default: ;
      endcase
      seen[key] = 1;
    end
    $fclose(file);
    ok = seen.exists("cmd") && seen.exists("refused") && seen.exists("err") && seen.exists("final_predict");
    if (!ok) fail($sformatf("%s/model.txt: cmd, refused, err or final_predict missing", dir));
  endtask

  // the session configuration that the case's register words give
  task automatic case_cfg(output session_cfg_t cfg, output bit ok);
    logic [11:0] needed[7];
    logic [31:0] word;
    cfg = default_cfg();
    needed = '{A_CFG_SESSION, A_CFG_CAPTURE, A_CFG_QCH, A_CFG_QTIMEOUT, A_CFG_OTP_BASE, A_CFG_OTP, A_CFG_DIAG};
    ok = 1;
    foreach (needed[n]) begin
      if (!case_regs.exists(needed[n])) begin
        fail($sformatf("%s: case has no word for register 0x%03h", case_dir, needed[n]));
        ok = 0;
      end
    end
    if (!ok) return;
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
    cfg.qtimeout = case_regs[A_CFG_QTIMEOUT][23:0];
    cfg.otp_base = case_regs[A_CFG_OTP_BASE];
    word = case_regs[A_CFG_OTP];
    cfg.otp_retries = word[3:0];
    cfg.pready_timeout = word[15:8];
    cfg.diag_enable = case_regs[A_CFG_DIAG][0];
    if (case_regs.exists(A_CFG_SHIFT)) cfg.phase = case_regs[A_CFG_SHIFT][3:0];
    if (case_regs.exists(A_CFG_TP)) cfg.tp_enable = case_regs[A_CFG_TP][0];
    if (case_regs.exists(A_ATE_TP)) cfg.ate_tp = case_regs[A_ATE_TP];
  endtask

  task automatic open_model_case(input string dir, output bit ok);
    bit result_ok;
    model_signature.delete();
    model_predict.delete();
    case_regs.delete();
    case_loaded = 0;
    load_case(dir);
    load_model_result(dir, result_ok);
    ok = case_loaded && result_ok;
  endtask

  function automatic string case_name(string dir);
    for (int n = dir.len() - 1; n >= 0; n--) begin
      if (dir[n] == "/") return dir.substr(n + 1, dir.len() - 1);
    end
    return dir;
  endfunction

  // capture windows and capture pulses per group in the last recorded session
  function automatic void count_captures(session_cfg_t cfg, longint x0, output int unsigned windows,
                                         output int unsigned pulses[4]);
    logic [15:0] word;
    logic [15:0] prior;
    longint first;
    bit open;
    windows = 0;
    pulses = '{0, 0, 0, 0};
    open = 0;
    first = longint'(u_mon.edge0) - longint'(u_mon.trace_start);
    for (longint n = first + 4; n < first + x0 && n < longint'(u_mon.trace.size()); n++) begin
      word = u_mon.trace[n];
      prior = u_mon.trace[n-1];
      if (prior[u_mon.T_SE] && !word[u_mon.T_SE]) open = 1;
      if (open && !prior[u_mon.T_SE]) begin
        for (int g = 0; g < 4; g++) pulses[g] += word[g];
        if (word[u_mon.T_SE]) begin
          open = 0;
          windows++;
        end
      end
    end
  endfunction

  task automatic capture_case(input string dir);
    session_cfg_t cfg;
    bit ok;
    string name;
    int unsigned op;
    int unsigned slice;
    int unsigned windows;
    int unsigned pulses[4];
    longint x0;
    name = case_name(dir);
    open_model_case(dir, ok);
    if (!ok) return;
    case_cfg(cfg, ok);
    if (!ok) return;
    check(!model_refused, {name, ": model accepts the configuration"});
    op = model_cmd[3:0];
    slice = model_cmd[12:8];
    $display("%s: pulses %0d %0d %0d %0d, mask 0x%0h, %s, train %0d", name, cfg.pulses[0], cfg.pulses[1],
             cfg.pulses[2], cfg.pulses[3], cfg.group_mask, cfg.stagger ? "staggered" : "together",
             train_length(cfg));
    apply_case_regs();
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    run_session(cfg, op, slice, 1, name);
    check_model_slice(cfg, slice, 1, name);
    if (model_predict.exists(1)) check_eq(model_final_predict, model_predict[1], {name, ": model PREDICT at the end"});
    expect_status((1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_ABORTED) | (1 << ST_DONE),
                  (1 << ST_PASS) | (1 << ST_DONE), name);
    expect_fault(2'b00, name);

    x0 = K_ENTER + longint'(slice_length(cfg));
    count_captures(cfg, x0, windows, pulses);
    check_eq(windows, cfg.pats, {name, ": capture windows"});
    for (int g = 0; g < 4; g++) begin
      check_eq(pulses[g], cfg.group_mask[g] ? 0 : cfg.pats * cfg.pulses[g],
               $sformatf("%s: capture pulses of group %0d", name, g));
    end
  endtask

  // every capture case of the model, one session each
  task automatic t_capture_trains();
    session_cfg_t cfg;
    string dir;
    int unsigned count;
    count = 0;
    void'($value$plusargs("capture_cases=%d", count));
    check(count > 0, "capture cases given");
    cfg = default_cfg();
    start_test(cfg);
    for (int unsigned n = 0; n < count; n++) begin
      if (!$value$plusargs($sformatf("capture%0d=%%s", n), dir)) begin
        fail($sformatf("no +capture%0d from the reference model", n));
        continue;
      end
      capture_case(dir);
    end
  endtask

  task automatic refused_case(input string dir);
    bit ok;
    string name;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    int unsigned requests;
    int unsigned transfers;
    int unsigned busy_edges;
    name = case_name(dir);
    open_model_case(dir, ok);
    if (!ok) return;
    check(model_refused, {name, ": model refuses the configuration"});
    apply_case_regs();
    reg_read(A_CFG_CAPTURE, value);
    check_eq(value, case_regs[A_CFG_CAPTURE], {name, ": CFG_CAPTURE written while idle"});
    command_ok(OP_CLEAR, 0);
    clear_irq();
    requests = u_qdev.requests;
    transfers = u_otp.transfers;
    command(model_cmd[3:0], model_cmd[12:8], error, done_edge);
    check(error, {name, ": command refused with PSLVERR"});
    busy_edges = 0;
    repeat (64) begin
      @(posedge clk_sys);
      if (!qreq_n || otp_psel) busy_edges++;
    end
    check_eq(busy_edges, 0, {name, ": edges with qreq_n low or an OTP transfer"});
    check_eq(u_qdev.requests, requests, {name, ": no quiesce request"});
    check_eq(u_otp.transfers, transfers, {name, ": no OTP transfer"});
    reg_read(A_ERR, value);
    check_eq(value, model_err, {name, ": ERR"});
    reg_read(A_PREDICT, value);
    check_eq(value, model_final_predict, {name, ": PREDICT"});
    reg_read(A_CYCLES, value);
    check_eq(value, 0, {name, ": CYCLES"});
    reg_read(A_IRQ_STATUS, value);
    check_eq(value[2:0], 1 << IRQ_ERR, {name, ": IRQ_STATUS"});
    expect_status((1 << ST_BUSY) | (1 << ST_DONE) | (1 << ST_READY), 1 << ST_READY, name);
  endtask

  // configurations that the model refuses, then one capture case that runs
  task automatic t_capture_refused();
    session_cfg_t cfg;
    string dir;
    int unsigned count;
    count = 0;
    void'($value$plusargs("refused_cases=%d", count));
    check(count > 0, "refused cases given");
    cfg = default_cfg();
    start_test(cfg);
    for (int unsigned n = 0; n < count; n++) begin
      if (!$value$plusargs($sformatf("refused%0d=%%s", n), dir)) begin
        fail($sformatf("no +refused%0d from the reference model", n));
        continue;
      end
      refused_case(dir);
    end
    if ($value$plusargs("capture0=%s", dir)) capture_case(dir);
    else fail("no +capture0 from the reference model");
  endtask

  // GROUP_MASK 0xF in an ATE session, whose start request does not check CFG_CAPTURE
  task automatic t_capture_ate_masked();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit entered;
    logic [15:0] value;
    int unsigned shifts;
    int unsigned others;
    cfg = default_cfg();
    cfg.group_mask = 15;
    start_test(cfg);
    u_jtag.idle(2);
    frame = control_frame(cfg);
    comp_status_apb(value);
    check_eq(value[15:8], k_min(cfg), "K_MIN with every group masked");
    u_ate.random_stream(frame_period(frame) * (frame.patterns + 2), 9);
    ate_begin(frame_word(frame, 1, 0), "every group masked", entered);
    if (!entered) return;
    u_ate.send();
    ate_end(0, "every group masked");
    shifts = 0;
    others = 0;
    foreach (u_ate.pulses[n]) begin
      if (u_ate.pulses[n] == 4'hF) shifts++;
      else if (u_ate.pulses[n] != 4'h0) others++;
    end
    check_eq(shifts, (frame.patterns + 1) * frame.chain_len, "every group masked: shift pulses");
    check_eq(others, 0, "every group masked: tester edges with a partial pulse");
  endtask
