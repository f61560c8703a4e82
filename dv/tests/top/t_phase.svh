  // lengths at reset values, the same for every PHASE
  localparam longint PHASE_SLICE_CYCLES = 40122;
  localparam longint PHASE_KEYON_CYCLES = 1282912;

  // flops of the core under test on each dom_clk group, from model.txt
  longint unsigned group_flops[4];
  bit group_flops_loaded;

  task automatic load_group_flops(input string dir);
    int file;
    int fields;
    string key;
    logic [63:0] index;
    logic [159:0] value;
    bit seen[4];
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
        break;
      end
      if (key == "group_flops" && index < 4) begin
        group_flops[index] = value[63:0];
        seen[index] = 1;
      end
    end
    $fclose(file);
    group_flops_loaded = seen[0] && seen[1] && seen[2] && seen[3];
    if (!group_flops_loaded) fail($sformatf("%s/model.txt: group_flops of four groups missing", dir));
  endtask

  // one model case of a single session, its PHASE from the case
  task automatic phase_case(input string dir, output session_cfg_t cfg, output logic [63:0] signature,
                            output bit ok);
    string name;
    int unsigned op;
    int unsigned slice;
    int unsigned slices;
    int unsigned windows;
    int unsigned pulses[4];
    logic [31:0] value;
    signature = '0;
    name = case_name(dir);
    open_model_case(dir, ok);
    if (!ok) return;
    case_cfg(cfg, ok);
    if (!ok) return;
    check(case_regs.exists(A_CFG_SHIFT), {name, ": case writes CFG_SHIFT"});
    check(!model_refused, {name, ": model accepts the configuration"});
    op = model_cmd[3:0];
    slice = model_cmd[12:8];
    slices = op == OP_RUN && cfg.mode == 1 ? cfg.slices : 1;
    $display("%s: PHASE 0x%0h, C %0d, P %0d, %0d slices, pulses %0d %0d %0d %0d, mask 0x%0h, %s", name, cfg.phase,
             cfg.chain_len, cfg.pats, slices, cfg.pulses[0], cfg.pulses[1], cfg.pulses[2], cfg.pulses[3],
             cfg.group_mask, cfg.stagger ? "staggered" : "together");
    apply_case_regs();
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    run_session(cfg, op, slice, slices, name);
    check_model_slice(cfg, op == OP_RUN && cfg.mode == 1 ? slices - 1 : slice, slices, name);
    if (model_predict.exists(slices))
      check_eq(model_final_predict, model_predict[slices], {name, ": model PREDICT at the end"});
    reg_read(A_FAIL_MAP, value);
    check_eq(value, 0, {name, ": FAIL_MAP against the model's goldens"});
    expect_status((1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_ABORTED) | (1 << ST_DONE),
                  (1 << ST_PASS) | (1 << ST_DONE), name);
    expect_fault(2'b00, name);
    count_captures(cfg, K_ENTER + slices * longint'(slice_length(cfg)), windows, pulses);
    check_eq(windows, slices * cfg.pats, {name, ": capture windows"});
    for (int g = 0; g < 4; g++)
      check_eq(pulses[g], cfg.group_mask[g] ? 0 : slices * cfg.pats * cfg.pulses[g],
               $sformatf("%s: capture pulses of group %0d", name, g));
    check_eq(u_mon.edge_kind_errors, 0, {name, ": dom_clk edges of the right kind"});
    read_misr(signature);
  endtask

  // Shift edges of the last session by the set of groups pulsing on them. Every
  // shift edge of a falling-phase group is a falling edge, of the others a rising one.
  task automatic check_shift_sets(input session_cfg_t cfg, input int unsigned slices, input string what);
    logic [3:0] falling;
    longint unsigned shifts;
    falling = 4'(cfg.phase);
    shifts = slices * (cfg.pats + 1) * cfg.chain_len;
    for (int set = 1; set < 16; set++) begin
      check_eq(u_mon.shift_rise_sets[set], set == int'(~falling & 4'hF) ? shifts : 0,
               $sformatf("%s: rising shift edges with groups %b", what, 4'(set)));
      check_eq(u_mon.shift_fall_sets[set], set == int'(falling) ? shifts : 0,
               $sformatf("%s: falling shift edges with groups %b", what, 4'(set)));
    end
  endtask

  // the same RUN_SLICE at PHASE 0, 0x5, 0xA, 0x3 and 0xF, then the flops on one shift edge
  task automatic t_phase_slice();
    session_cfg_t cfg;
    string dir;
    int unsigned count;
    logic [63:0] signature;
    logic [63:0] first;
    longint measured;
    longint unsigned peak[int unsigned];
    longint unsigned halves[2];
    bit ok;
    bit seen;
    count = 0;
    void'($value$plusargs("phase_slice_cases=%d", count));
    check(count == 5, "five PHASE cases given");
    start_test(default_cfg());
    for (int unsigned n = 0; n < count; n++) begin
      if (!$value$plusargs($sformatf("phase_slice%0d=%%s", n), dir)) begin
        fail($sformatf("no +phase_slice%0d from the reference model", n));
        continue;
      end
      phase_case(dir, cfg, signature, ok);
      if (!ok) continue;
      measured = u_mon.measured();
      $display("phase 0x%0h run_slice 7: %0d cycles from qaccept_n to qreq_n, signature 0x%016h", cfg.phase, measured,
               signature);
      check_eq(measured, PHASE_SLICE_CYCLES, $sformatf("PHASE 0x%0h: length of the PHASE 0 slice", cfg.phase));
      check_eq(u_mon.los_windows, 0, "no LOS window");
      if (n == 0) first = signature;
      else check_eq(signature, first, $sformatf("PHASE 0x%0h: signature equal to the first case's", cfg.phase));
      check_shift_sets(cfg, 1, $sformatf("PHASE 0x%0h", cfg.phase));
      if (cfg.phase == 0 || cfg.phase == 5) begin
        load_group_flops(dir);
        if (group_flops_loaded) peak[cfg.phase] = u_mon.shift_edge_peak(group_flops, seen);
        check(seen, $sformatf("PHASE 0x%0h: shift edges counted", cfg.phase));
      end
    end

    // largest number of domain flops clocked on one clk_sys edge in shift
    if (!peak.exists(0) || !peak.exists(5)) begin
      fail("flop figures of PHASE 0 and 0x5 not measured");
      return;
    end
    $display("group flops of the core under test: %0d %0d %0d %0d", group_flops[0], group_flops[1], group_flops[2],
             group_flops[3]);
    $display("FIGURE shift edge flops PHASE 0x0: %0d", peak[0]);
    $display("FIGURE shift edge flops PHASE 0x5: %0d", peak[5]);
    halves[0] = group_flops[0] + group_flops[2];
    halves[1] = group_flops[1] + group_flops[3];
    check_eq(peak[0], halves[0] + halves[1], "PHASE 0: every flop on one edge");
    check_eq(peak[5], halves[0] > halves[1] ? halves[0] : halves[1], "PHASE 0x5: the larger half sum");
    check(peak[5] < peak[0], "PHASE 0x5 below PHASE 0");
  endtask

  // the KEYON of keyon_32 with CFG_SHIFT written by the test
  task automatic phase_keyon(input int unsigned phase);
    session_cfg_t cfg;
    bit with_model;
    logic [31:0] value;
    longint measured;
    string what;
    what = $sformatf("phase 0x%0h keyon 32", phase);
    cfg = default_cfg();
    cfg.mode = 1;
    cfg.slices = 32;
    cfg.phase = phase;
    start_test(cfg);
    prepare_records(cfg, with_model);
    reg_read(A_CFG_SHIFT, value);
    check_eq(value, phase, {what, ": CFG_SHIFT"});
    u_otp.seed(11, 3);
    run_session(cfg, OP_RUN, 0, 32, what);
    measured = u_mon.measured();
    $display("%s: %0d cycles from qaccept_n to qreq_n (limit %0d)", what, measured, KEYON_LIMIT);
    check_eq(measured, PHASE_KEYON_CYCLES, {what, ": length of the PHASE 0 session"});
    check_shift_sets(cfg, 32, what);
    check_eq(u_mon.edge_kind_errors, 0, {what, ": dom_clk edges of the right kind"});
    if (with_model) begin
      reg_read(A_FAIL_MAP, value);
      check_eq(value, 32'h0, {what, ": FAIL_MAP against the model's goldens"});
      expect_status((1 << ST_PASS) | (1 << ST_FAIL), 1 << ST_PASS, what);
      check_model_slice(cfg, 31, 32, what);
      expect_fault(2'b00, what);
    end
  endtask

  task automatic t_phase_keyon();
    int unsigned phase;
    phase = test_name.substr(12, 12).atohex();
    phase_keyon(phase);
  endtask

  // trains, masks, short chains and a KEYON with slice boundaries
  task automatic t_phase_cases();
    session_cfg_t cfg;
    string dir;
    int unsigned count;
    logic [63:0] signature;
    bit ok;
    count = 0;
    void'($value$plusargs("phase_cases=%d", count));
    check(count > 0, "PHASE cases given");
    start_test(default_cfg());
    for (int unsigned n = 0; n < count; n++) begin
      if (!$value$plusargs($sformatf("phase%0d=%%s", n), dir)) begin
        fail($sformatf("no +phase%0d from the reference model", n));
        continue;
      end
      phase_case(dir, cfg, signature, ok);
      if (ok) check_shift_sets(cfg, cfg.mode == 1 && model_cmd[3:0] == OP_RUN ? cfg.slices : 1, case_name(dir));
    end
  endtask

  // ABORT write completing at edge b, which is returned (-1 if none), and x0 = b + 2
  task automatic phase_abort_at(input session_cfg_t cfg, input longint target, input string what, output longint b);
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
    slices = model_cmd[3:0] == OP_RUN && cfg.mode == 1 ? cfg.slices : 1;
    natural = K_ENTER + slices * longint'(slice_length(cfg));
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    u_mon.arm();
    requests = u_qdev.requests;
    command(model_cmd[3:0], model_cmd[12:8], error, done_edge);
    check(!error, {what, ": command refused"});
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
    reset_edge = u_mon.find(u_mon.T_RST, 1'b0, u_mon.edge0 + 3) - longint'(u_mon.edge0);
    release_edge = u_mon.find(u_mon.T_ISO, 1'b0, u_mon.edge0 + 3) - longint'(u_mon.edge0);
    $display("%s: abort at edge %0d, x0 %0d, domain reset %0d and isolation release %0d cycles later", what, b, x0,
             reset_edge - b, release_edge - b);
    check(reset_edge > b && reset_edge - b <= ABORT_LIMIT, {what, ": domain reset within 24 cycles"});
    check(release_edge > b && release_edge - b <= ABORT_LIMIT, {what, ": isolation release within 24 cycles"});
    for (longint e = reset_edge - 2; e < reset_edge; e++) begin
      word = u_mon.at(u_mon.edge0 + e);
      check(word[u_mon.T_SE] === 1'b0, $sformatf("%s: dom_se low at edge %0d before the domain reset", what, e));
    end
    check(u_mon.last_fall_edge <= longint'(u_mon.edge0) + x0, {what, ": no falling-phase pulse after x0"});
    reg_read(A_STATUS, value);
    check(value[ST_ABORTED] && value[ST_DONE] && !value[ST_FAIL], {what, ": STATUS.ABORTED and DONE, no FAIL"});
    reg_read(A_FAIL_MAP, value);
    check_eq(value, 0, {what, ": FAIL_MAP of the compared slices"});
  endtask

  // x0 at every edge from three before the first shift of a window to three after
  // the first shift of the next, so through the capture-to-shift change, the
  // window, the shift-to-capture change and the capture window
  task automatic phase_abort_sweep(input session_cfg_t cfg, input int unsigned slice, input int unsigned window);
    longint first_shift;
    longint next_shift;
    longint target;
    longint b;
    longint only;
    bit hit[longint];
    string what;
    only = -1;
    void'($value$plusargs("phase_edge=%d", only));
    first_shift = K_ENTER + slice * longint'(slice_length(cfg)) + window * longint'(cfg.chain_len + lbist_window(cfg))
        + 1;
    next_shift = first_shift + cfg.chain_len + lbist_window(cfg);
    for (longint x0 = first_shift - 3; x0 <= next_shift + 3; x0++) begin
      if (only >= 0 && x0 != only) continue;
      target = x0 - 3;
      for (int attempt = 0; attempt < 3 && !hit.exists(x0); attempt++) begin
        what = $sformatf("PHASE 0x%0h C %0d slice %0d window %0d x0 = %0d", cfg.phase, cfg.chain_len, slice, window,
                         x0);
        phase_abort_at(cfg, target, what, b);
        if (b < 0) break;
        hit[b+2] = 1;
        target += x0 - 2 - b;
      end
      check(hit.exists(x0), $sformatf("PHASE 0x%0h C %0d slice %0d window %0d: abort with x0 = %0d reached", cfg.phase,
                                      cfg.chain_len, slice, window, x0));
    end
  endtask

  // the case's configuration, its session once undisturbed against the model
  task automatic phase_sweep_case(input string plusarg, output session_cfg_t cfg, output bit ok);
    string dir;
    logic [63:0] signature;
    ok = 0;
    if (!$value$plusargs({plusarg, "=%s"}, dir)) begin
      fail($sformatf("this test needs +%s from the reference model", plusarg));
      return;
    end
    phase_case(dir, cfg, signature, ok);
  endtask

  task automatic t_phase_abort();
    session_cfg_t cfg;
    bit ok;
    start_test(default_cfg());
    u_qdev.configure(3, 24, 3, 0);
    phase_sweep_case("case", cfg, ok);
    if (ok) begin
      phase_abort_sweep(cfg, 0, 3);
      phase_abort_sweep(cfg, 1, 0);
    end
    phase_sweep_case("case2", cfg, ok);
    if (ok) phase_abort_sweep(cfg, 0, 7);
    check_eq(u_mon.phase_errors, 0, "no dom_clk high or low phase of the wrong length");
    check_eq(u_mon.edge_kind_errors, 0, "dom_clk edges of the right kind");
  endtask

  // System reset whose first edge sampling rst_sys_n low is e1 of the session.
  // The monitor checks the outputs in the reset and the kind of every edge.
  task automatic phase_reset_at(input session_cfg_t cfg, input longint e1_target, input int unsigned cycles,
                                input string what);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint e1;
    longint r;
    longint free_from;
    int unsigned prior;
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    u_mon.arm();
    prior = u_qdev.accepted;
    command(model_cmd[3:0], model_cmd[12:8], error, done_edge);
    check(!error, {what, ": command refused"});
    wait_accept(edge0, 10000);
    wait_edge(edge0 + e1_target - 1);
    system_reset(cycles);
    r = longint'(u_mon.edge_count) + 1;
    e1 = r - cycles;
    check_eq(e1 - longint'(edge0), e1_target, {what, ": first edge sampling the reset"});
    wait_ready(400);
    u_mon.disarm();
    $display("%s: reset from edge %0d, last falling-phase pulse ends at e1 %s %0d", what, e1 - longint'(edge0),
             u_mon.last_fall_edge >= e1 ? "+" : "-",
             u_mon.last_fall_edge >= e1 ? u_mon.last_fall_edge - e1 : e1 - u_mon.last_fall_edge);
    check(u_mon.last_fall_edge <= e1 + 2, {what, ": no falling-phase pulse after e1 + 2"});
    free_from = e1 + 3;
    for (longint e = free_from; e <= r + RESET_ISO_OFF + 16; e++) begin
      check(u_mon.clocks_at(e) === 4'hF && u_mon.fall_at(e) === 4'h0,
            $sformatf("%s: dom_clk %b and falling %b at reset edge %0d, expected every group on the rising edge", what,
                      u_mon.clocks_at(e), u_mon.fall_at(e), e - e1));
    end
    check_eq(u_mon.find(u_mon.T_TEST, 1'b0, e1 + 4) - r, RESET_TEST_OFF, {what, ": test mode cleared at r + 10"});
    check_eq(u_mon.find(u_mon.T_ISO, 1'b0, e1 + 4) - r, RESET_ISO_OFF, {what, ": isolation cleared at r + 11"});
    check_eq(u_mon.find(u_mon.T_RST, 1'b1, e1 + 4) - r, RESET_ISO_OFF + 16, {what, ": dom_rst_n set at r + 27"});
    reg_read(A_CFG_SHIFT, value);
    check_eq(value, 0, {what, ": CFG_SHIFT back to its reset value"});
    expect_fault(2'b00, what);
    reg_write(A_IRQ_EN, 32'h1);
    u_qdev.configure(3, 24, 3, 0);
  endtask

  // resets of each length at every edge, or at the edge of +phase_edge alone
  task automatic phase_reset_sweep(input session_cfg_t cfg, input int unsigned slice, input int unsigned window,
                                   input int unsigned lengths[$]);
    longint first_shift;
    longint next_shift;
    longint only;
    first_shift = K_ENTER + slice * longint'(slice_length(cfg)) + window * longint'(cfg.chain_len + lbist_window(cfg))
        + 1;
    next_shift = first_shift + cfg.chain_len + lbist_window(cfg);
    only = -1;
    void'($value$plusargs("phase_edge=%d", only));
    for (longint e1 = first_shift - 3; e1 <= next_shift + 3; e1++) begin
      if (only >= 0 && e1 != only) continue;
      foreach (lengths[n]) begin
        apply_case_regs();
        phase_reset_at(cfg, e1, lengths[n], $sformatf("PHASE 0x%0h C %0d slice %0d reset of %0d at edge %0d",
                                                      cfg.phase, cfg.chain_len, slice, lengths[n], e1));
      end
    end
  endtask

  // resets of 2 and 5 cycles, or of +phase_reset_cycles alone
  task automatic t_phase_reset();
    session_cfg_t cfg;
    bit ok;
    logic [63:0] signature;
    string dir;
    int unsigned cycles;
    int unsigned lengths[$];
    lengths = '{2, 5};
    if ($value$plusargs("phase_reset_cycles=%d", cycles)) lengths = '{cycles};
    start_test(default_cfg());
    u_qdev.configure(3, 24, 3, 0);
    phase_sweep_case("case", cfg, ok);
    if (ok) phase_reset_sweep(cfg, 0, 3, lengths);
    phase_sweep_case("case2", cfg, ok);
    if (ok) phase_reset_sweep(cfg, 0, 7, lengths);

    // after the resets the first case runs as before
    void'($value$plusargs("case=%s", dir));
    phase_case(dir, cfg, signature, ok);
    check_eq(u_mon.phase_errors, 0, "no dom_clk high or low phase of the wrong length");
    check_eq(u_mon.edge_kind_errors, 0, "dom_clk edges of the right kind");
    check(u_mon.order_errors == 0 && u_mon.iso_falls > 0, "order checks ran without error");
  endtask

  // capture buffer rows as read over APB
  task automatic read_buffer(input int unsigned rows, output logic [159:0] buffer[$]);
    logic [31:0] value;
    logic [159:0] row_value;
    buffer.delete();
    for (int unsigned row = 0; row < rows; row++) begin
      reg_write(A_DIAG_ROW, row);
      for (int unsigned k = 0; k < 5; k++) begin
        reg_read(A_DIAG_DATA + 12'(4 * k), value);
        row_value[32*k+:32] = value;
      end
      buffer.push_back(row_value);
    end
  endtask

  // the same defect at PHASE 0 and 0xA gives one DIAG and one buffer, both the model's
  task automatic t_phase_diag();
    session_cfg_t cfg;
    bit ok;
    logic [31:0] diag_word[2];
    logic [159:0] rows[2][$];
    int unsigned phases[2];
    int mismatches;
    string what;
    phases = '{0, 'hA};
    cfg = diag_cfg();
    start_test(cfg);
    foreach (phases[n]) begin
      what = $sformatf("PHASE 0x%0h stuck-at", phases[n]);
      cfg.phase = phases[n];
      diag_case("case", cfg, ok);
      if (!ok) return;
      check(model_diag[0], {what, ": the model locates the defect"});
      defect_hits = 0;
      defect_stuck = 1;
      diag_cycle(cfg, OP_RUN_SLICE, 7, 1, 7, what);
      defect_stuck = 0;
      check(defect_hits > 0, {what, ": defect excited"});
      check_eq(u_mon.edge_kind_errors, 0, {what, ": dom_clk edges of the right kind"});
      reg_read(A_DIAG, diag_word[n]);
      read_buffer(DIAG_ROWS, rows[n]);
      reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    end
    $display("stuck-at: DIAG 0x%08h at PHASE 0, 0x%08h at PHASE 0xA", diag_word[0], diag_word[1]);
    check_eq(diag_word[1], diag_word[0], "PHASE 0xA: DIAG equal to PHASE 0");
    check_eq(diag_word[1][13:8], model_diag[13:8], "PHASE 0xA: first failing interval of the model");
    mismatches = 0;
    foreach (rows[0][r]) if (rows[1][r] !== rows[0][r]) mismatches++;
    check_eq(mismatches, 0, "PHASE 0xA: capture buffer rows equal to PHASE 0");

    // the slow-to-rise defect, on a rising-phase group at PHASE 0xA
    what = "PHASE 0xA slow-to-rise";
    diag_case("case2", cfg, ok);
    if (!ok) return;
    check(model_diag[0], {what, ": the model locates the defect"});
    defect_hits = 0;
    defect_slow = 1;
    diag_cycle(cfg, OP_RUN_SLICE, 7, 1, 7, what);
    defect_slow = 0;
    check(defect_hits > 0, {what, ": defect excited"});
  endtask

  // LAUNCH with PHASE refused at RUN, ATE starts refused with PHASE set, then one at PHASE 0
  task automatic t_phase_refused();
    session_cfg_t base;
    session_cfg_t cfg;
    ate_frame_t frame;
    ate_frame_t bad;
    logic [31:0] word;
    logic [15:0] value;
    logic [15:0] status;
    string dir;
    int unsigned count;
    int unsigned phases[4];
    int unsigned stops[$];
    bit ok;
    base = default_cfg();
    base.pats = 16;
    start_test(base);
    u_jtag.idle(2);
    otp_synthetic(base.otp_base, 95);

    // model cases
    count = 0;
    void'($value$plusargs("phase_refused_cases=%d", count));
    check(count > 0, "refused PHASE cases given");
    for (int unsigned n = 0; n < count; n++) begin
      if (!$value$plusargs($sformatf("phase_refused%0d=%%s", n), dir)) begin
        fail($sformatf("no +phase_refused%0d from the reference model", n));
        continue;
      end
      refused_case(dir);
    end

    // LAUNCH with every PHASE, and the fields still checked
    for (int unsigned phase = 1; phase < 16; phase++) begin
      cfg = base; cfg.launch = 1; cfg.phase = phase;
      try_config(cfg, phase % 2 ? OP_RUN : OP_RUN_SLICE, 0, $sformatf("LAUNCH with PHASE 0x%0h", phase));
    end
    cfg = base; cfg.launch = 1; cfg.phase = 4; cfg.mode = 1; cfg.slices = 2; cfg.group_mask = 4;
    try_config(cfg, OP_RUN, 0, "LAUNCH with PHASE on the masked group, KEYON");
    cfg = base; cfg.phase = 15; cfg.stagger = 1; try_config(cfg, OP_RUN, 1, "PHASE 0xF with STAGGER");
    cfg = base; cfg.launch = 1; try_config(cfg, OP_RUN, 1, "LAUNCH with PHASE 0");
    cfg = base; cfg.phase = 15; cfg.pulses[2] = 0; try_config(cfg, OP_RUN, 0, "PHASE 0xF with PULSES2 0");

    // ATE starts refused at every PHASE tried, K_SMALL from K alone and K_MIN unchanged
    apply_cfg(base);
    if (!$value$plusargs("ate_case=%s", dir)) begin
      fail("this test needs +ate_case=<folder> from the reference model");
      return;
    end
    ate_case_setup(ok);
    if (!ok) return;
    frame = frame_of(ate_case_comp);
    compare_comp_status("PHASE 0", value);
    phases = '{5, 'hA, 1, 'hF};
    foreach (phases[n]) begin
      reg_write(A_CFG_SHIFT, phases[n]);
      compare_comp_status($sformatf("PHASE 0x%0h", phases[n]), status);
      check_eq(status[15:8], value[15:8], $sformatf("PHASE 0x%0h: K_MIN unchanged", phases[n]));
      bad = frame;
      if (n % 2 == 1) bad.k = status[15:8] - 1;
      refused_request(frame_word(bad, 1, 0), n % 2, $sformatf("ATE start with PHASE 0x%0h%s", phases[n],
                                                               n % 2 ? ", K below K_MIN" : ""));
      reg_read(A_COMP_STATUS, word);
      check(word[CS_REFUSED], $sformatf("PHASE 0x%0h: COMP_STATUS.REFUSED over APB", phases[n]));
      check_eq(word[CS_K_SMALL], n % 2, $sformatf("PHASE 0x%0h: COMP_STATUS.K_SMALL over APB", phases[n]));
    end
    reg_read(A_STATUS, word);
    check(!word[ST_ATE] && !word[ST_BUSY], "no ATE session after the refusals");

    // an ATE session at PHASE 0 unloads to the model's values
    reg_write(A_CFG_SHIFT, 0);
    ate_case_session(stops, "ATE session after PHASE cleared");
    reg_read(A_COMP_STATUS, word);
    check(!word[CS_REFUSED] && !word[CS_K_SMALL], "accepted request clears REFUSED and K_SMALL");
  endtask
