  // lengths at reset values in LOS, from the specification
  localparam longint LOS_SLICE_CYCLES = 39354;
  localparam longint LOS_KEYON_CYCLES = 1258336;

  function automatic session_cfg_t los_cfg();
    session_cfg_t cfg;
    cfg = default_cfg();
    cfg.launch = 1;
    return cfg;
  endfunction

  function automatic longint los_launch_edge(session_cfg_t cfg, int unsigned slice, int unsigned window);
    return K_ENTER + slice * longint'(slice_length(cfg)) + window * longint'(cfg.chain_len + lbist_window(cfg))
        + cfg.chain_len;
  endfunction

  // los windows whose capture edge comes before x0
  function automatic int unsigned los_windows_before(session_cfg_t cfg, int unsigned slices, longint x0);
    int unsigned count;
    count = 0;
    for (int unsigned k = 0; k < slices; k++)
      for (int unsigned w = 0; w < cfg.pats; w++) if (los_launch_edge(cfg, k, w) + 1 < x0) count++;
    return count;
  endfunction

  // the session configuration of a model case, LAUNCH included
  task automatic los_case_cfg(output session_cfg_t cfg, output bit ok);
    case_cfg(cfg, ok);
    if (ok) cfg.launch = case_regs[A_CFG_CAPTURE][21];
  endtask

  // one RUN_SLICE case of the model, runs times with other x seeds
  task automatic los_case(input string dir, input int unsigned runs, output logic [63:0] signature);
    session_cfg_t cfg;
    bit ok;
    string name;
    string what;
    int unsigned op;
    int unsigned slice;
    int unsigned windows;
    int unsigned pulses[4];
    logic [63:0] misr;
    signature = '0;
    name = case_name(dir);
    open_model_case(dir, ok);
    if (!ok) return;
    los_case_cfg(cfg, ok);
    if (!ok) return;
    check(!model_refused, {name, ": model accepts the configuration"});
    op = model_cmd[3:0];
    slice = model_cmd[12:8];
    $display("%s: %s, C %0d, P %0d, pulses %0d %0d %0d %0d, mask 0x%0h, window %0d", name,
             cfg.launch ? "LOS" : "LOC", cfg.chain_len, cfg.pats, cfg.pulses[0], cfg.pulses[1], cfg.pulses[2],
             cfg.pulses[3], cfg.group_mask, lbist_window(cfg));
    apply_case_regs();

    for (int unsigned run = 0; run < runs; run++) begin
      what = runs > 1 ? $sformatf("%s x seed %0d", name, run) : name;
      x_state = 32'h1055_0000 + run * 32'h0101_0101;
      reg_write(A_FAULT, 32'h3);
      clear_irq();
      run_session(cfg, op, slice, 1, what);
      check_model_slice(cfg, slice, 1, what);
      read_misr(misr);
      if (run == 0) signature = misr;
      else check_eq(misr, signature, {what, ": signature with another x seed"});
      if (cfg.launch) check_eq(u_mon.los_windows, cfg.pats, {what, ": LOS capture windows"});
    end

    if (model_predict.exists(1)) check_eq(model_final_predict, model_predict[1], {name, ": model PREDICT at the end"});
    expect_status((1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_ABORTED) | (1 << ST_DONE),
                  (1 << ST_PASS) | (1 << ST_DONE), name);
    expect_fault(2'b00, name);
    count_captures(cfg, K_ENTER + longint'(slice_length(cfg)), windows, pulses);
    check_eq(windows, cfg.pats, {name, ": capture windows"});
    for (int g = 0; g < 4; g++) begin
      check_eq(pulses[g], cfg.group_mask[g] ? 0 : cfg.pats * (cfg.launch ? LOS_TRAIN : cfg.pulses[g]),
               $sformatf("%s: capture pulses of group %0d", name, g));
    end
  endtask

  task automatic los_case_list(input string plusarg, input int unsigned runs);
    string dir;
    int unsigned count;
    logic [63:0] signature;
    count = 0;
    void'($value$plusargs({plusarg, "_cases=%d"}, count));
    check(count > 0, {plusarg, " cases given"});
    for (int unsigned n = 0; n < count; n++) begin
      if (!$value$plusargs($sformatf("%s%0d=%%s", plusarg, n), dir)) begin
        fail($sformatf("no +%s%0d from the reference model", plusarg, n));
        continue;
      end
      los_case(dir, runs, signature);
    end
  endtask

  task automatic t_los_run_slice();
    session_cfg_t cfg;
    bit with_model;
    longint measured;
    cfg = los_cfg();
    start_test(cfg);
    prepare_records(cfg, with_model);
    run_session(cfg, OP_RUN_SLICE, 7, 1, "los run_slice 7");
    measured = u_mon.measured();
    $display("los run_slice 7: %0d cycles from qaccept_n to qreq_n (limit %0d)", measured, SLICE_LIMIT);
    check_eq(measured, LOS_SLICE_CYCLES, "los run_slice 7: length at reset values");
    check(measured > 0 && measured <= SLICE_LIMIT, "los run_slice 7: within the specification's limit");
    check_eq(u_mon.los_windows, cfg.pats, "los run_slice 7: LOS capture windows");
    if (with_model) begin
      check_model_slice(cfg, 7, 1, "los run_slice 7");
      expect_status((1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_DONE), (1 << ST_PASS) | (1 << ST_DONE),
                    "los run_slice 7");
      expect_fault(2'b00, "los run_slice 7");
    end
  endtask

  // the goldens are the model's signatures, so FAIL_MAP 0 means every slice matched it
  task automatic t_los_keyon();
    session_cfg_t cfg;
    bit with_model;
    logic [31:0] value;
    longint measured;
    cfg = los_cfg();
    cfg.mode = 1;
    cfg.slices = 32;
    start_test(cfg);
    prepare_records(cfg, with_model);
    u_otp.seed(11, 3);
    run_session(cfg, OP_RUN, 0, 32, "los keyon 32");
    measured = u_mon.measured();
    $display("los keyon 32: %0d cycles from qaccept_n to qreq_n (limit %0d)", measured, KEYON_LIMIT);
    check_eq(measured, LOS_KEYON_CYCLES, "los keyon 32: length at reset values");
    check(measured > 0 && measured <= KEYON_LIMIT, "los keyon 32: within the specification's limit");
    check_eq(u_mon.los_windows, 32 * cfg.pats, "los keyon 32: LOS capture windows");
    if (with_model) begin
      reg_read(A_FAIL_MAP, value);
      check_eq(value, 32'h0, "los keyon 32: FAIL_MAP");
      expect_status((1 << ST_PASS) | (1 << ST_FAIL), 1 << ST_PASS, "los keyon 32");
      check_model_slice(cfg, 31, 32, "los keyon 32");
      expect_fault(2'b00, "los keyon 32");
    end
  endtask

  // one unmasked chain at C = 1 and 150 with 16 and 1024 patterns
  task automatic t_los_chain_len();
    start_test(los_cfg());
    los_case_list("los_len", 2);
  endtask

  // every legal group mask, PULSES fields that differ per group
  task automatic t_los_masks();
    start_test(los_cfg());
    los_case_list("los_mask", 1);
  endtask

  // LOS, then LOC on the same records, then LOS again
  task automatic t_los_switch();
    string dirs[2];
    logic [63:0] signatures[3];
    start_test(los_cfg());
    if (!$value$plusargs("los_switch0=%s", dirs[0]) || !$value$plusargs("los_switch1=%s", dirs[1])) begin
      fail("this test needs +los_switch0 and +los_switch1 from the reference model");
      return;
    end
    los_case(dirs[0], 1, signatures[0]);
    los_case(dirs[1], 1, signatures[1]);
    los_case(dirs[0], 1, signatures[2]);
    $display("switch: LOS 0x%016h, LOC 0x%016h, LOS 0x%016h", signatures[0], signatures[1], signatures[2]);
    check_eq(signatures[2], signatures[0], "switch: LOS signature after a LOC session");
    check(signatures[1] != signatures[0], "switch: LOC and LOS signatures differ");
  endtask

  // ABORT write completing at edge b, which is returned (-1 if none), and x0 = b + 2
  task automatic los_abort_at(input session_cfg_t cfg, input longint target, input longint launch,
                              input string what, output longint b);
    logic error;
    logic [31:0] value;
    logic [15:0] word;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint x0;
    longint natural;
    longint reset_edge;
    longint release_edge;
    int unsigned slices;
    int unsigned requests;
    b = -1;
    slices = cfg.mode == 1 ? cfg.slices : 1;
    natural = K_ENTER + slices * longint'(slice_length(cfg));
    reg_write(A_FAULT, 32'h3);
    clear_irq();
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
    b = longint'(done_edge) - longint'(edge0);
    wait_done(longint'(predict(cfg, slices)) + 10000);
    u_mon.disarm();
    check_eq(u_mon.edge0, edge0, {what, ": edge 0 as planned"});
    if (b + 2 >= natural || b < 2) begin
      fail($sformatf("%s: abort at edge %0d, outside the owned slices", what, b));
      return;
    end

    x0 = b + 2;
    check_cycles(exit_end(cfg, x0), what);
    u_mon.verify_timeline(cfg, slices, x0, what);
    u_mon.verify_windows(cfg, what);
    check_eq(u_mon.los_windows, los_windows_before(cfg, slices, x0), {what, ": LOS capture windows before x0"});
    check_eq(u_mon.los_exits, 1, {what, ": one exit"});
    check_eq(u_mon.los_exit_capture, los_windows_before(cfg, slices, x0 + 1) - los_windows_before(cfg, slices, x0),
             {what, ": exit on a capture edge"});

    reset_edge = u_mon.find(u_mon.T_RST, 1'b0, u_mon.edge0 + 3) - longint'(u_mon.edge0);
    release_edge = u_mon.find(u_mon.T_ISO, 1'b0, u_mon.edge0 + 3) - longint'(u_mon.edge0);
    $display("%s: abort at edge %0d (x0 = a%s%0d), domain reset %0d and isolation release %0d cycles later", what, b,
             x0 >= launch ? "+" : "-", x0 >= launch ? x0 - launch : launch - x0, reset_edge - b, release_edge - b);
    check(reset_edge > b && reset_edge - b <= ABORT_LIMIT, {what, ": domain reset within 24 cycles"});
    check(release_edge > b && release_edge - b <= ABORT_LIMIT, {what, ": isolation release within 24 cycles"});
    for (longint e = reset_edge - 2; e < reset_edge; e++) begin
      word = u_mon.at(u_mon.edge0 + e);
      check(word[u_mon.T_SE] === 1'b0, $sformatf("%s: dom_se low at edge %0d before the domain reset", what, e));
    end
    reg_read(A_STATUS, value);
    check(value[ST_ABORTED] && value[ST_DONE], {what, ": STATUS.ABORTED and DONE"});
    reg_read(A_FAIL_MAP, value);
    check_eq(value, compared_slices(cfg, 0, slices, x0), {what, ": FAIL_MAP of the compared slices"});
  endtask

  // two slices of 16 patterns at C = 8, or one slice at C = 1
  function automatic session_cfg_t los_abort_cfg(int variant);
    session_cfg_t cfg;
    cfg = los_cfg();
    cfg.pats = 16;
    cfg.otp_retries = 0;
    cfg.pready_timeout = 8;
    if (variant == 0) begin
      cfg.mode = 1;
      cfg.slices = 2;
      cfg.chain_len = 8;
    end else begin
      cfg.chain_len = 1;
    end
    return cfg;
  endfunction

  // x0 from a-2 to a+6 of five LOS windows: at C = 8 the first and last of a
  // slice and one in the second slice, at C = 1 one inside and the last of the
  // slice. +los_place and +los_offset narrow the sweep to one case.
  task automatic t_los_abort();
    session_cfg_t cfg;
    longint launch;
    longint target;
    longint b;
    longint first;
    longint last;
    int place;
    int variant;
    int places[5][3];
    bit hit[longint];
    string what;
    variant = 0;
    cfg = los_abort_cfg(variant);
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 93);
    places = '{'{0, 0, 0}, '{0, 0, 15}, '{0, 1, 7}, '{1, 0, 5}, '{1, 0, 15}};
    place = -1;
    first = -2;
    last = 6;
    void'($value$plusargs("los_place=%d", place));
    if ($value$plusargs("los_offset=%d", first)) last = first;
    foreach (places[n]) begin
      if (place >= 0 && n != place) continue;
      if (places[n][0] != variant) begin
        variant = places[n][0];
        cfg = los_abort_cfg(variant);
        apply_cfg(cfg);
      end
      launch = los_launch_edge(cfg, places[n][1], places[n][2]);
      hit.delete();
      for (longint offset = first; offset <= last; offset++) begin
        target = launch + offset - 3;

        // the write completes where the bus answers, so a missed edge is tried again
        for (int attempt = 0; attempt < 3 && !hit.exists(offset); attempt++) begin
          what = $sformatf("C %0d slice %0d window %0d x0 = a%s%0d", cfg.chain_len, places[n][1], places[n][2],
                           offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
          los_abort_at(cfg, target, launch, what, b);
          if (b < 0) break;
          if (b + 2 - launch >= first && b + 2 - launch <= last) hit[b+2-launch] = 1;
          target += launch + offset - 2 - b;
        end
      end
      for (longint offset = first; offset <= last; offset++)
        check(hit.exists(offset), $sformatf("C %0d slice %0d window %0d: abort with x0 = a%s%0d reached",
                                            cfg.chain_len, places[n][1], places[n][2], offset < 0 ? "-" : "+",
                                            offset < 0 ? -offset : offset));
    end
    check_eq(u_mon.phase_errors, 0, "no dom_clk phase shorter than a clk_sys period");
  endtask

  // a failing LOS slice with diagnosis, each defect in both sessions
  task automatic t_los_diag();
    session_cfg_t cfg;
    bit ok;
    string what;
    longint e_last;
    longint det;
    cfg = los_cfg();
    cfg.diag_enable = 1;
    start_test(cfg);
    for (int kind = 0; kind < 2; kind++) begin
      what = kind == 0 ? "los stuck-at" : "los slow-to-rise";
      diag_case(kind == 0 ? "case" : "case2", cfg, ok);
      if (!ok) continue;
      check(model_diag[0], {what, ": the model locates the defect"});
      defect_hits = 0;
      defect_stuck = kind == 0;
      defect_slow = kind == 1;
      failing_session(cfg, OP_RUN_SLICE, 7, 1, {what, ", failing session"});
      u_mon.verify_windows(cfg, {what, ", failing session"});
      check_eq(u_mon.los_windows, cfg.pats, {what, ": LOS capture windows"});
      e_last = longint'(u_mon.edge0) + K_ENTER + longint'(slice_length(cfg)) - K_SLICE;
      det = u_mon.find(u_mon.T_DET, 1'b1, u_mon.edge0);
      $display("%s: fault_det at e_last + %0d", what, det - e_last);
      check(det > e_last && det <= e_last + FAULT_LIMIT, {what, ": fault_det within 8 cycles of the final unload"});
      release_failing();
      diag_running(cfg, 7, {what, ", diagnostic session"});
      diag_ended(cfg, K_ENTER + longint'(slice_length(cfg)), {what, ", diagnostic session"});
      defect_stuck = 0;
      defect_slow = 0;
      $display("%s: defect changed %0d captured values", what, defect_hits);
      check(defect_hits > 0, {what, ": defect excited"});
      expect_diag_model(what);
      expect_err(ERR_NONE, what);
      expect_irq_err(0, what);
      check_buffer(DIAG_ROWS, cfg.chain_len, what);
      reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    end
  endtask

  // RUN refusals of LAUNCH and the budgets with W = 3, then ATE starts with LAUNCH set
  task automatic t_los_refused();
    session_cfg_t base;
    session_cfg_t cfg;
    session_cfg_t loc;
    ate_frame_t frame;
    ate_frame_t bad;
    logic [35:0] captured;
    logic [31:0] word;
    logic [15:0] value;
    string dir;
    int unsigned count;
    bit entered;
    base = los_cfg();
    base.pats = 16;
    start_test(base);
    u_jtag.idle(2);
    otp_synthetic(base.otp_base, 94);

    // model cases
    count = 0;
    void'($value$plusargs("los_refused_cases=%d", count));
    check(count > 0, "refused LOS cases given");
    for (int unsigned n = 0; n < count; n++) begin
      if (!$value$plusargs($sformatf("los_refused%0d=%%s", n), dir)) begin
        fail($sformatf("no +los_refused%0d from the reference model", n));
        continue;
      end
      refused_case(dir);
    end

    // launch with stagger, and the fields still checked in LOS
    cfg = base; cfg.stagger = 1; try_config(cfg, OP_RUN, 0, "LAUNCH with STAGGER");
    try_config(cfg, OP_RUN_SLICE, 0, "LAUNCH with STAGGER, RUN_SLICE");
    cfg = base; cfg.stagger = 1; cfg.mode = 1; cfg.slices = 2; cfg.pulses = '{1, 4, 1, 4}; cfg.group_mask = 7;
    try_config(cfg, OP_RUN, 0, "LAUNCH with STAGGER, three groups masked, KEYON");
    cfg = base; cfg.pulses[3] = 0; try_config(cfg, OP_RUN, 0, "LAUNCH with PULSES3 0");
    cfg = base; cfg.pulses[1] = 5; cfg.group_mask = 2; try_config(cfg, OP_RUN, 0, "LAUNCH with PULSES1 5 masked");
    cfg = base; cfg.group_mask = 15; try_config(cfg, OP_RUN, 0, "LAUNCH with GROUP_MASK 0xF");
    cfg = base; cfg.pulses = '{4, 1, 4, 1}; cfg.group_mask = 14; try_config(cfg, OP_RUN, 1, "LAUNCH alone");
    cfg = base; cfg.stagger = 1; cfg.launch = 0; try_config(cfg, OP_RUN, 1, "STAGGER alone");

    // prefetch budget: LOS slice of 188 cycles against 170 and 192, LOC slice of 236
    cfg = base; cfg.mode = 1; cfg.slices = 2; cfg.chain_len = 8; cfg.otp_retries = 1; cfg.pready_timeout = 5;
    try_config(cfg, OP_RUN, 1, "LOS slice above the prefetch budget");
    cfg.pready_timeout = 6;
    try_config(cfg, OP_RUN, 0, "LOS slice below the prefetch budget");
    cfg.launch = 0;
    try_config(cfg, OP_RUN, 1, "LOC slice of the same configuration above the budget");

    // interval budget: LOS interval of 208 cycles against 208 and 214, LOC interval of 256
    cfg = base; cfg.chain_len = 10; cfg.diag_enable = 1; cfg.otp_retries = 1; cfg.pready_timeout = 30;
    try_config(cfg, OP_RUN, 1, "LOS interval equal to the diagnosis budget");
    cfg.pready_timeout = 31;
    try_config(cfg, OP_RUN, 0, "LOS interval below the diagnosis budget");
    cfg.launch = 0;
    try_config(cfg, OP_RUN, 1, "LOC interval of the same configuration above the budget");

    // ATE start with LAUNCH set: K_MIN stays the LOC value
    apply_cfg(base);
    frame = control_frame(base);
    compare_comp_status("LAUNCH set", value);
    check_eq(value[15:8], k_min(base), "K_MIN with LAUNCH set");
    refused_request(frame_word(frame, 1, 0), 0, "ATE start with LAUNCH");
    bad = frame;
    bad.k = k_min(base);
    refused_request(frame_word(bad, 1, 0), 0, "ATE start with LAUNCH at K_MIN");
    bad.k = k_min(base) - 1;
    refused_request(frame_word(bad, 1, 0), 1, "ATE start with LAUNCH below K_MIN");
    cfg = base; cfg.pulses = '{1, 2, 3, 4}; cfg.stagger = 1;
    apply_cfg(cfg);
    compare_comp_status("LAUNCH with STAGGER", value);
    check_eq(value[15:8], k_min(cfg), "K_MIN with LAUNCH and STAGGER");
    refused_request(frame_word(control_frame(cfg), 1, 0), 0, "ATE start with LAUNCH and STAGGER");
    cfg = base; cfg.pulses = '{4, 1, 1, 1}; cfg.group_mask = 2;
    apply_cfg(cfg);
    compare_comp_status("LAUNCH, four pulses", value);
    check_eq(value[15:8], k_min(cfg), "K_MIN with LAUNCH and four pulses");
    refused_request(frame_word(control_frame(cfg), 1, 0), 0, "ATE start with LAUNCH and four pulses");
    reg_read(A_STATUS, word);
    check(!word[ST_ATE], "no ATE session after the refusals");

    // LAUNCH cleared: the same start is taken and STOP ends it
    loc = base;
    loc.launch = 0;
    apply_cfg(loc);
    u_ate.random_stream(100, 3);
    ate_begin(frame_word(frame, 1, 0), "ATE start after LAUNCH cleared", entered);
    if (!entered) return;
    comp_scan(frame_word(frame, 0, 1), captured);
    ate_end(1, "ATE start after LAUNCH cleared");
    reg_read(A_COMP_STATUS, word);
    check(!word[CS_REFUSED] && !word[CS_K_SMALL], "accepted request clears REFUSED and K_SMALL");
  endtask
