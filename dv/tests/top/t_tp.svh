  // session lengths at reset values
  localparam longint TP_KEYON_CYCLES = 1282912;
  localparam longint TP_LOS_KEYON_CYCLES = 1258336;

  // prefetch budgets at reset CFG_OTP
  localparam int unsigned TP_BUDGET = 718;
  localparam int unsigned RELEASE_BUDGET = 610;

  function automatic logic [31:0] image_word(session_cfg_t cfg, int unsigned slice, int unsigned word);
    return u_otp.image[cfg.otp_base / 4 + slice * 256 + word];
  endfunction

  function automatic int unsigned record_word(session_cfg_t cfg, int unsigned slice, int unsigned word);
    return cfg.otp_base / 4 + slice * 256 + word;
  endfunction

  function automatic int unsigned first_of(session_cfg_t cfg, int unsigned op, int unsigned slice);
    return op == OP_RUN && cfg.mode == 1 ? 0 : slice;
  endfunction

  function automatic int unsigned slices_of(session_cfg_t cfg, int unsigned op);
    return op == OP_RUN && cfg.mode == 1 ? cfg.slices : 1;
  endfunction

  // Records of the model's image. The goldens must be the model's signatures, so that FAIL_MAP 0
  // means every slice's signature is the model's.
  task automatic tp_records(input session_cfg_t cfg, input int unsigned first, input int unsigned slices,
                            input string what, output int unsigned distinct, output int unsigned observing);
    logic [31:0] data[$];
    logic [31:0] enables[$];
    logic [63:0] golden;
    int unsigned index;
    distinct = 0;
    observing = 0;
    for (int unsigned k = 0; k < slices; k++) begin
      index = first + k;
      data.delete();
      for (int unsigned n = 0; n < 9; n++) data.push_back(image_word(cfg, index, n));
      check_eq(image_word(cfg, index, 9), crc32_words(data), $sformatf("%s: slice %0d seed record CRC over nine words",
                                                                      what, index));
      data.delete();
      data = {image_word(cfg, index, FINAL_WORD_TP), image_word(cfg, index, FINAL_WORD_TP + 1)};
      golden = {data[1], data[0]};
      check_eq(image_word(cfg, index, FINAL_WORD_TP + 2), crc32_words(data),
               $sformatf("%s: slice %0d final record CRC at word 12", what, index));
      if (!model_signature.exists(index)) fail($sformatf("%s: case has no signature of slice %0d", what, index));
      else check_eq(golden, model_signature[index], $sformatf("%s: slice %0d golden is the model's signature", what,
                                                               index));
      if (!(image_word(cfg, index, TP_EN_WORD) inside {enables})) distinct++;
      enables.push_back(image_word(cfg, index, TP_EN_WORD));
      if (~image_word(cfg, index, OBS_MASK_WORD) != 0) observing++;
    end
    $display("%s: %0d slices, %0d distinct control-point sets, %0d slices observing points", what, slices, distinct,
             observing);
  endtask

  // test-point case against the model, phase < 0 keeps the case's
  task automatic tp_case(input string dir, input int phase, input string what, output session_cfg_t cfg,
                         output bit ok);
    int unsigned op;
    int unsigned slice;
    int unsigned slices;
    int unsigned first;
    int unsigned windows;
    int unsigned pulses[4];
    int unsigned distinct;
    int unsigned observing;
    int unsigned loads;
    logic [31:0] value;
    open_model_case(dir, ok);
    if (!ok) return;
    case_cfg(cfg, ok);
    if (!ok) return;
    check(cfg.tp_enable, {what, ": case sets CFG_TP.TP_ENABLE"});
    check(!model_refused, {what, ": model accepts the configuration"});
    if (phase >= 0) cfg.phase = phase;
    op = model_cmd[3:0];
    slice = model_cmd[12:8];
    slices = slices_of(cfg, op);
    first = first_of(cfg, op, slice);
    $display("%s: %s, PHASE 0x%0h, C %0d, P %0d, %0d slices from %0d, pulses %0d %0d %0d %0d, mask 0x%0h", what,
             cfg.launch ? "LOS" : "LOC", cfg.phase, cfg.chain_len, cfg.pats, slices, first, cfg.pulses[0],
             cfg.pulses[1], cfg.pulses[2], cfg.pulses[3], cfg.group_mask);
    tp_records(cfg, first, slices, what, distinct, observing);
    check_eq(observing, slices, {what, ": every slice observes points"});
    apply_case_regs();
    if (phase >= 0) reg_write(A_CFG_SHIFT, phase);
    reg_read(A_CFG_TP, value);
    check_eq(value, 1, {what, ": CFG_TP"});
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    loads = u_mon.tp_loads;
    run_session(cfg, op, slice, slices, what);
    check_model_slice(cfg, first + slices - 1, slices, what);
    if (model_predict.exists(slices))
      check_eq(model_final_predict, model_predict[slices], {what, ": model PREDICT at the end"});
    reg_read(A_FAIL_MAP, value);
    check_eq(value, 0, {what, ": FAIL_MAP against the model's goldens"});
    expect_status((1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_ABORTED) | (1 << ST_DONE),
                  (1 << ST_PASS) | (1 << ST_DONE), what);
    expect_fault(2'b00, what);
    count_captures(cfg, K_ENTER + slices * longint'(slice_length(cfg)), windows, pulses);
    check_eq(windows, slices * cfg.pats, {what, ": capture windows"});
    $display("%s: dom_tp_en took %0d slice loads", what, u_mon.tp_loads - loads);
    check(u_mon.tp_loads - loads >= distinct - 1, {what, ": dom_tp_en changed at the slice loads"});
    check_eq(u_mon.tp_errors, 0, {what, ": dom_tp_en rules at the ports"});
  endtask

  // 32-slice KEYON, one control-point set per slice
  task automatic tp_keyon(input int phase, input longint cycles);
    session_cfg_t cfg;
    string dir;
    bit ok;
    longint measured;
    int unsigned distinct;
    int unsigned observing;
    start_test(default_cfg());
    if (!$value$plusargs("case=%s", dir)) begin
      fail("this test needs +case=<folder> from the reference model");
      return;
    end
    u_otp.seed(11, 3);
    tp_case(dir, phase, test_name, cfg, ok);
    if (!ok) return;
    check_eq(cfg.slices, 32, "32 slices");
    tp_records(cfg, 0, 32, test_name, distinct, observing);
    check_eq(distinct, 32, "a control-point set of its own in every slice");
    measured = u_mon.measured();
    $display("%s: %0d cycles from qaccept_n to qreq_n (limit %0d)", test_name, measured, KEYON_LIMIT);
    check_eq(measured, cycles, {test_name, ": length of the session without test points"});
    if (phase > 0) begin
      check_shift_sets(cfg, 32, test_name);
      check_eq(u_mon.edge_kind_errors, 0, {test_name, ": dom_clk edges of the right kind"});
    end
    check_eq(u_mon.tp_clears, 1, {test_name, ": dom_tp_en cleared at x0"});
  endtask

  task automatic t_tp_keyon();
    if (test_name == "tp_keyon_los") tp_keyon(-1, TP_LOS_KEYON_CYCLES);
    else if (test_name == "tp_keyon_5") tp_keyon(5, TP_KEYON_CYCLES);
    else tp_keyon(-1, TP_KEYON_CYCLES);
  endtask

  // release 1.0 image with TP_ENABLE clear
  task automatic tp_release_case(input string plusarg, input int unsigned slices_expected);
    session_cfg_t cfg;
    string dir;
    string what;
    bit ok;
    int unsigned op;
    int unsigned slice;
    int unsigned slices;
    int unsigned first;
    int unsigned word;
    logic [31:0] value;
    if (!$value$plusargs({plusarg, "=%s"}, dir)) begin
      fail($sformatf("this test needs +%s from the reference model", plusarg));
      return;
    end
    what = case_name(dir);
    open_model_case(dir, ok);
    if (!ok) return;
    case_cfg(cfg, ok);
    if (!ok) return;
    check(!case_regs.exists(A_CFG_TP) && !case_regs.exists(A_ATE_TP), {what, ": release 1.0 case"});
    op = model_cmd[3:0];
    slice = model_cmd[12:8];
    slices = slices_of(cfg, op);
    first = first_of(cfg, op, slice);
    check_eq(slices, slices_expected, {what, ": slices"});
    reg_write(A_CFG_TP, 32'h1);
    reg_write(A_ATE_TP, 32'hFFFF_FFFF);
    apply_case_regs();
    reg_read(A_CFG_TP, value);
    check_eq(value, 0, {what, ": CFG_TP cleared"});
    reg_write(A_ATE_TP, 32'hA5C3_0FF1);
    // every point at random and ATE_TP set, neither of which may reach the session
    tp_obs_random = '1;
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    u_otp.attempts.delete();
    run_session(cfg, op, slice, slices, what);
    tp_obs_pass();
    check_model_slice(cfg, first + slices - 1, slices, what);
    reg_read(A_FAIL_MAP, value);
    check_eq(value, 0, {what, ": FAIL_MAP against the model's goldens"});
    expect_status((1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_DONE), (1 << ST_PASS) | (1 << ST_DONE), what);
    expect_err(ERR_NONE, what);
    for (int unsigned k = 0; k < slices; k++) begin
      for (int unsigned n = 0; n < 16; n++) begin
        word = record_word(cfg, first + k, n);
        check_eq(u_otp.attempts_of(word), n < PREFETCH_WORDS ? 1 : 0,
                 $sformatf("%s: slice %0d word %0d reads", what, first + k, n));
      end
    end
    for (longint e = u_mon.trace_start; e < u_mon.trace_start + u_mon.tp_trace.size(); e++)
      if (u_mon.tp_at(e) !== '0) begin
        fail($sformatf("%s: dom_tp_en 0x%08h at edge %0d", what, u_mon.tp_at(e), e - u_mon.edge0));
        break;
      end
  endtask

  task automatic t_tp_release();
    start_test(default_cfg());
    u_otp.seed(43, 3);
    tp_release_case("case", 1);
    tp_release_case("case2", 4);
    check_eq(u_mon.tp_errors, 0, "dom_tp_en rules at the ports");
  endtask

  // one slice with the observation points replaced
  task automatic tp_obs_run(input session_cfg_t cfg, input int unsigned op, input int unsigned slice,
                            input bit expect_match, input string what);
    logic [63:0] misr;
    logic [31:0] value;
    reg_write(A_FAULT, 32'h3);
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    clear_irq();
    run_session(cfg, op, slice, 1, what);
    read_misr(misr);
    reg_read(A_FAIL_MAP, value);
    $display("%s: signature 0x%016h, model 0x%016h, FAIL_MAP 0x%08h", what, misr, model_signature[slice], value);
    if (expect_match) begin
      check_eq(misr, model_signature[slice], {what, ": MISR vs model"});
      check_eq(value, 0, {what, ": FAIL_MAP"});
      expect_fault(2'b00, what);
    end else begin
      check(misr != model_signature[slice], {what, ": MISR differs from the model"});
      check_eq(value, 32'h1 << slice, {what, ": FAIL_MAP"});
      expect_fault(2'b01, what);
    end
  endtask

  task automatic tp_obs_case(input string plusarg, output session_cfg_t cfg, output int unsigned op,
                             output int unsigned slice, output logic [31:0] obs_mask, output bit ok);
    string dir;
    int unsigned distinct;
    int unsigned observing;
    ok = 0;
    if (!$value$plusargs({plusarg, "=%s"}, dir)) begin
      fail($sformatf("this test needs +%s from the reference model", plusarg));
      return;
    end
    open_model_case(dir, ok);
    if (!ok) return;
    case_cfg(cfg, ok);
    if (!ok) return;
    check(cfg.tp_enable, {case_name(dir), ": case sets CFG_TP.TP_ENABLE"});
    op = model_cmd[3:0];
    slice = model_cmd[12:8];
    check_eq(slices_of(cfg, op), 1, {case_name(dir), ": one slice"});
    tp_records(cfg, slice, 1, case_name(dir), distinct, observing);
    obs_mask = image_word(cfg, slice, OBS_MASK_WORD);
    apply_case_regs();
  endtask

  task automatic t_tp_obs();
    session_cfg_t cfg;
    int unsigned op;
    int unsigned slice;
    logic [31:0] obs_mask;
    logic [31:0] open;
    logic [31:0] masked_groups;
    int unsigned point;
    bit ok;
    start_test(default_cfg());
    tp_obs_case("case", cfg, op, slice, obs_mask, ok);
    if (!ok) return;
    open = ~obs_mask;
    $display("observation mask 0x%08h", obs_mask);
    for (int g = 0; g < 4; g++) begin
      check(obs_mask[8*g+:8] != 0, $sformatf("a masked point in group %0d", g));
      check(open[8*g+:8] != 0, $sformatf("an observed point in group %0d", g));
    end
    tp_obs_run(cfg, op, slice, 1, "points from the core under test");
    tp_obs_random = obs_mask;
    tp_obs_run(cfg, op, slice, 1, "masked points at random");
    tp_obs_pass();
    tp_obs_hold = obs_mask;
    tp_obs_value = obs_mask & 32'h5A5A_5A5A;
    tp_obs_random = obs_mask & 32'h0F0F_0F0F;
    tp_obs_invert = obs_mask;
    tp_obs_run(cfg, op, slice, 1, "masked points held, inverted or at random");
    tp_obs_pass();

    // unmasked points, one at a time
    point = 0;
    while (!open[point]) point++;
    tp_obs_invert = 32'h1 << point;
    tp_obs_run(cfg, op, slice, 0, $sformatf("unmasked point %0d inverted", point));
    tp_obs_pass();
    tp_obs_random = 32'h1 << point;
    tp_obs_run(cfg, op, slice, 0, $sformatf("unmasked point %0d at random", point));
    tp_obs_pass();
    for (int k = 16; k < 24; k++) begin
      if (!open[k]) continue;
      tp_obs_invert = 32'h1 << k;
      tp_obs_run(cfg, op, slice, 0, $sformatf("unmasked point %0d inverted", k));
      tp_obs_pass();
    end

    // group without capture pulses
    tp_obs_case("case2", cfg, op, slice, obs_mask, ok);
    if (!ok) return;
    check(cfg.group_mask != 0, "second case masks a clock group");
    masked_groups = '0;
    for (int g = 0; g < 4; g++) if (cfg.group_mask[g]) masked_groups[8*g+:8] = 8'hFF;
    check((masked_groups & ~obs_mask) != 0, "second case leaves points of a masked group unmasked");
    tp_obs_run(cfg, op, slice, 1, "group mask, points from the core under test");
    tp_obs_random = masked_groups | obs_mask;
    tp_obs_run(cfg, op, slice, 1, "group mask, points of masked groups and masked points at random");
    tp_obs_pass();
    point = 0;
    while (point < 31 && (masked_groups[point] || obs_mask[point])) point++;
    tp_obs_invert = 32'h1 << point;
    tp_obs_run(cfg, op, slice, 0, $sformatf("group mask, unmasked point %0d inverted", point));
    tp_obs_pass();
    check_eq(u_mon.tp_errors, 0, "dom_tp_en rules at the ports");
  endtask

  // ABORT in FETCH and QUIESCE
  task automatic tp_abort_early(input session_cfg_t cfg);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    int unsigned requests;

    u_otp.inject(record_word(cfg, 0, 3), u_otp.attempts_of(record_word(cfg, 0, 3)) + 1, u_otp.INJECT_HOLD, 6);
    clear_irq();
    u_mon.arm();
    requests = u_qdev.requests;
    command(OP_RUN, 0, error, done_edge);
    u_apb.transfer(1'b1, A_CMD, cmd_word(OP_ABORT, 0), 4'hF, 0, value, error);
    check(!error, "FETCH: ABORT refused");
    wait_done(2000);
    repeat (20) @(posedge clk_sys);
    u_mon.disarm();
    check_eq(u_qdev.requests, requests, "FETCH: no request");
    expect_status((1 << ST_ABORTED) | (1 << ST_DONE) | (1 << ST_BUSY), (1 << ST_ABORTED) | (1 << ST_DONE),
                  "FETCH abort");
    tp_trace_zero("FETCH abort");

    u_qdev.hold_answer = 1;
    clear_irq();
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    while (qreq_n) @(posedge clk_sys);
    repeat (5) @(posedge clk_sys);
    expect_status(32'hF00, 2 << 8, "QUIESCE: PHASE");
    command(OP_ABORT, 0, error, done_edge);
    u_qdev.hold_answer = 0;
    wait_done(2000);
    u_mon.disarm();
    check_cycles(2, "QUIESCE abort, accepted");
    tp_trace_zero("QUIESCE abort");
  endtask

  task automatic tp_trace_zero(input string what);
    int unsigned edges;
    edges = 0;
    for (longint e = u_mon.trace_start; e < u_mon.trace_start + u_mon.tp_trace.size(); e++) begin
      edges++;
      if (u_mon.tp_at(e) !== '0) begin
        fail($sformatf("%s: dom_tp_en 0x%08h at edge %0d", what, u_mon.tp_at(e), e));
        return;
      end
    end
    check(edges > 0, {what, ": dom_tp_en recorded"});
  endtask

  // ABORT in every LBIST phase with TP_ENABLE set
  task automatic t_tp_abort();
    session_cfg_t cfg;
    longint length;
    longint natural;
    longint window;
    longint targets[$];
    string phases[$];
    cfg = short_cfg();
    cfg.tp_enable = 1;
    start_test(cfg);
    otp_synthetic_tp(cfg.otp_base, 5);
    tp_abort_early(cfg);
    u_qdev.configure(3, 24, 3, 0);
    length = longint'(slice_length(cfg));
    natural = K_ENTER + 2 * length;
    window = cfg.chain_len + window_length(cfg);

    // targets by phase
    for (longint t = 2; t <= 8; t++) begin
      targets.push_back(t);
      phases.push_back(t <= 3 ? "ENTER" : "SHIFT");
    end
    for (longint t = K_ENTER + 3 * window + cfg.chain_len - 2; t <= K_ENTER + 4 * window + 1; t++) begin
      targets.push_back(t);
      phases.push_back("CAPTURE");
    end
    for (longint t = K_ENTER + length - 6; t <= K_ENTER + length + 3; t++) begin
      targets.push_back(t);
      phases.push_back("SLICE_END");
    end
    for (longint t = natural - 4; t <= natural + 4; t++) begin
      targets.push_back(t);
      phases.push_back(t <= natural - 2 ? "SLICE_END" : "EXIT");
    end
    foreach (targets[n]) abort_at(cfg, targets[n], $sformatf("%s target %0d", phases[n], targets[n]));
    $display("dom_tp_en: %0d slice loads, %0d clears at x0 seen at the ports", u_mon.tp_loads, u_mon.tp_clears);
    check(u_mon.tp_clears > 0 && u_mon.tp_loads > 0, "dom_tp_en set and cleared in the aborted sessions");
    check_eq(u_mon.tp_errors, 0, "dom_tp_en rules at the ports");
  endtask

  // system reset at edge e1 of the session
  task automatic tp_reset_at(input session_cfg_t cfg, input longint e1_target, input int unsigned cycles,
                             input string what);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint e1;
    longint r;
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    check(!error, {what, ": command refused"});
    wait_accept(edge0, 10000);
    wait_edge(edge0 + e1_target - 1);
    system_reset(cycles);
    r = longint'(u_mon.edge_count) + 1;
    e1 = r - cycles;
    check_eq(e1 - longint'(edge0), e1_target, {what, ": first edge sampling the reset"});
    wait_ready(400);
    u_mon.disarm();
    $display("%s: dom_tp_en 0x%08h at e1 - 1, 0x%08h at e1 + 1", what, u_mon.tp_at(e1 - 1), u_mon.tp_at(e1 + 1));
    for (longint e = e1 + 2; e <= r + RESET_ISO_OFF + 20; e++)
      check(u_mon.tp_at(e) === '0, $sformatf("%s: dom_tp_en 0x%08h at reset edge %0d", what, u_mon.tp_at(e), e - e1));
    reg_read(A_CFG_TP, value);
    check_eq(value, 0, {what, ": CFG_TP back to its reset value"});
    reg_read(A_ATE_TP, value);
    check_eq(value, 0, {what, ": ATE_TP back to its reset value"});
    apply_cfg(cfg);
    reg_write(A_IRQ_EN, 32'h1);
    u_qdev.configure(3, 24, 3, 0);
  endtask

  task automatic t_tp_reset();
    session_cfg_t cfg;
    longint length;
    longint window;
    longint edges[$];
    int unsigned lengths[3];
    cfg = short_cfg();
    cfg.tp_enable = 1;
    cfg.ate_tp = 32'h9E37_79B9;
    start_test(cfg);
    otp_synthetic_tp(cfg.otp_base, 19);
    u_qdev.configure(3, 24, 3, 0);
    length = longint'(slice_length(cfg));
    window = cfg.chain_len + window_length(cfg);
    lengths = '{1, 2, 5};
    edges = '{3, 4, 5, 6, 7, K_ENTER + 2 * window + cfg.chain_len + 2, K_ENTER + length - 1, K_ENTER + length,
              K_ENTER + length + 1, K_ENTER + 2 * length, K_ENTER + 2 * length + 1, K_ENTER + 2 * length + 2};
    foreach (edges[n])
      foreach (lengths[m])
        tp_reset_at(cfg, edges[n], lengths[m], $sformatf("reset of %0d at edge %0d", lengths[m], edges[n]));

    // undisturbed session after the resets
    clear_irq();
    run_session(cfg, OP_RUN, 0, 2, "after the resets");
    check_eq(u_mon.tp_errors, 0, "dom_tp_en rules at the ports");
    check(u_mon.tp_reset_checks > 0, "dom_tp_en checked in the resets");
  endtask

  // dom_tp_en of the last ATE session
  task automatic tp_ate_trace(input logic [31:0] expected, input string what);
    longint edge0;
    longint x0;
    edge0 = longint'(u_mon.edge0);
    x0 = u_mon.find(u_mon.T_RST, 1'b0, edge0 + 3) - 2;
    if (!u_mon.seen_accept || x0 < edge0 + 3) begin
      fail($sformatf("%s: session not seen at the ports", what));
      return;
    end
    $display("%s: x0 at edge %0d, dom_tp_en 0x%08h from edge 3", what, x0 - edge0, u_mon.tp_at(edge0 + 3));
    for (longint e = edge0 - 2; e <= x0 + 4; e++) begin
      if (u_mon.tp_at(e) !== (e >= edge0 + 3 && e < x0 ? expected : '0)) begin
        fail($sformatf("%s: dom_tp_en 0x%08h at edge %0d, expected 0x%08h", what, u_mon.tp_at(e), e - edge0,
                       e >= edge0 + 3 && e < x0 ? expected : '0));
        return;
      end
    end
    tb_log::checks++;
  endtask

  task automatic t_tp_ate();
    session_cfg_t cfg;
    ate_frame_t frame;
    bit ok;
    bit entered;
    logic error;
    logic [31:0] value;
    logic [31:0] ate_tp;
    longint unsigned a;
    int unsigned line;
    int unsigned stops[$];
    string dir;
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);

    // ATE_TP from the model's case
    ate_case_setup(ok);
    if (!ok) return;
    reg_read(A_CFG_TP, value);
    check_eq(value, 1, "ATE case sets CFG_TP.TP_ENABLE");
    reg_read(A_ATE_TP, ate_tp);
    check(ate_tp != 0, "ATE case sets ATE_TP");
    ate_case_session(stops, "ATE session with ATE_TP");
    tp_ate_trace(ate_tp, "ATE session with ATE_TP");

    // locked registers and ABORT in ATE
    frame = frame_of(ate_case_comp);
    ate_begin(ate_case_comp, "ABORT in ATE", entered);
    if (entered) begin
      u_apb.write(A_ATE_TP, 32'h0, error);
      check(error, "ATE_TP write while busy refused");
      u_apb.write(A_CFG_TP, 32'h0, error);
      check(error, "CFG_TP write while busy refused");
      repeat (xorshift(x_state) % 20) @(posedge clk_tst);
      u_ate.send();
      wait (u_ate.position >= frame_period(frame) + 10);
      u_ate.cancel();
      abort_fire(a, line);
      ate_end(1, "ABORT in ATE");
      tp_ate_trace(ate_tp, "ABORT in ATE");
      reg_read(A_ATE_TP, value);
      check_eq(value, ate_tp, "ATE_TP unchanged by the refused write");
    end

    // TP_ENABLE clear
    if (!$value$plusargs("ate_case2=%s", dir)) begin
      fail("this test needs +ate_case2=<folder> from the reference model");
      return;
    end
    reg_write(A_CFG_TP, 32'h0);
    reg_write(A_ATE_TP, 32'hFFFF_FFFF);
    ate_case_setup_dir(dir, ok);
    if (!ok) return;
    reg_read(A_ATE_TP, value);
    check_eq(value, 32'hFFFF_FFFF, "ATE_TP kept by a case without it");
    ate_case_session(stops, "ATE session with TP_ENABLE clear");
    tp_ate_trace('0, "ATE session with TP_ENABLE clear");

    // control-point stream without TP_ENABLE
    if (!$value$plusargs("ate_case=%s", dir)) return;
    ate_case_setup_dir(dir, ok);
    if (!ok) return;
    reg_write(A_CFG_TP, 32'h0);
    ate_begin(ate_case_comp, "control-point stream without TP_ENABLE", entered);
    if (entered) begin
      u_ate.mismatch_expected = 1;
      repeat (xorshift(x_state) % 20) @(posedge clk_tst);
      u_ate.send();
      u_ate.wait_stream_done();
      ate_end(0, "control-point stream without TP_ENABLE");
      u_ate.mismatch_expected = 0;
      $display("control-point stream without TP_ENABLE: %0d ate_so bits compared, %0d mismatching lines",
               u_ate.compared, u_ate.mismatches);
      check(u_ate.mismatches > 0, "control-point stream without TP_ENABLE: the responses differ from the model's");
      tp_ate_trace('0, "control-point stream without TP_ENABLE");
    end
    check_eq(u_mon.tp_ate_sets, 4, "edge 3 of four ATE sessions checked");
    check_eq(u_mon.tp_errors, 0, "dom_tp_en rules at the ports");
  endtask

  // prefetch budget with R = 13
  task automatic t_tp_budget();
    session_cfg_t base;
    session_cfg_t cfg;
    bit ok;
    string dir;
    logic [31:0] value;
    int unsigned holds;
    int unsigned first;
    base = default_cfg();
    base.mode = 1;
    base.slices = 2;
    base.pats = 16;
    start_test(base);
    otp_synthetic_tp(base.otp_base, 71);

    // 718 and 717 cycles at P 16 (C 26 and W 17, C 25 and W 18)
    cfg = base; cfg.tp_enable = 1; cfg.chain_len = 26; cfg.stagger = 1; cfg.pulses = '{4, 4, 4, 1};
    check_eq(slice_length(cfg), TP_BUDGET, "slice of the shortest accepted configuration");
    try_config(cfg, OP_RUN, 1, "TP set, KEYON slice of 718 at the budget of 718");
    cfg = base; cfg.tp_enable = 1; cfg.chain_len = 25; cfg.stagger = 1; cfg.pulses = '{4, 4, 4, 2};
    check_eq(slice_length(cfg), TP_BUDGET - 1, "slice of the longest refused configuration");
    try_config(cfg, OP_RUN, 0, "TP set, KEYON slice of 717 below the budget of 718");
    try_config(cfg, OP_RUN_SLICE, 1, "TP set, RUN_SLICE ignores the prefetch budget");
    cfg.tp_enable = 0;
    try_config(cfg, OP_RUN, 1, "TP clear, KEYON slice of 717 above the budget of 610");

    // release 1.0 boundary
    cfg = base; cfg.chain_len = 30;
    check_eq(slice_length(cfg), RELEASE_BUDGET, "slice of P 16 and C 30");
    try_config(cfg, OP_RUN, 1, "TP clear, KEYON slice of 610 at the budget of 610");
    cfg.tp_enable = 1;
    try_config(cfg, OP_RUN, 0, "TP set, KEYON slice of 610 below the budget of 718");
    cfg = base; cfg.chain_len = 29; cfg.pulses = '{3, 3, 3, 3};
    check_eq(slice_length(cfg), RELEASE_BUDGET - 1, "slice of P 16, C 29 and W 7");
    try_config(cfg, OP_RUN, 0, "TP clear, KEYON slice of 609 below the budget of 610");

    // Every prefetched word is held 15 access cycles, one short of PREADY_TIMEOUT, and each
    // record fails its CRC twice before it reads clean, the longest prefetch that still passes.
    apply_cfg(default_cfg());
    if (!$value$plusargs("case=%s", dir)) begin
      fail("this test needs +case=<folder> from the reference model");
      return;
    end
    open_model_case(dir, ok);
    if (!ok) return;
    case_cfg(cfg, ok);
    if (!ok) return;
    check(cfg.tp_enable && cfg.mode == 1 && cfg.slices >= 3, "case is a KEYON with TP_ENABLE set");
    check_eq(slice_length(cfg), TP_BUDGET, "case slice of 718 cycles");
    check_eq(otp_word(cfg), 32'h0000_1002, "case at reset CFG_OTP");
    apply_case_regs();
    u_otp.seed(1, 0);
    holds = u_otp.holds_seen;
    for (int unsigned slice = 1; slice < cfg.slices; slice++) begin
      for (int unsigned attempt = 1; attempt <= 3; attempt++) begin
        for (int unsigned n = 0; n < PREFETCH_WORDS_TP; n++)
          u_otp.inject(record_word(cfg, slice, n), attempt, u_otp.INJECT_HOLD, 15);
        if (attempt < 3) begin
          u_otp.inject(record_word(cfg, slice, 9), attempt, u_otp.INJECT_CORRUPT);
          u_otp.inject(record_word(cfg, slice, 12), attempt, u_otp.INJECT_CORRUPT);
        end
      end
    end
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    run_session(cfg, OP_RUN, 0, cfg.slices, "slices of 718 with the longest prefetch");
    $display("longest prefetch: %0d held transfers", u_otp.holds_seen - holds);
    check_eq(u_otp.holds_seen - holds, (cfg.slices - 1) * 3 * PREFETCH_WORDS_TP, "every prefetched word held");
    for (int unsigned slice = 1; slice < cfg.slices; slice++) begin
      check_eq(u_otp.attempts_of(record_word(cfg, slice, 9)), 3, $sformatf("slice %0d seed record read 3 times", slice));
      check_eq(u_otp.attempts_of(record_word(cfg, slice, 12)), 3, $sformatf("slice %0d final record read 3 times",
                                                                             slice));
    end
    expect_err(ERR_NONE, "longest prefetch");
    reg_read(A_FAIL_MAP, value);
    check_eq(value, 0, "longest prefetch: FAIL_MAP against the model's goldens");
    check_model_slice(cfg, cfg.slices - 1, cfg.slices, "longest prefetch");
    check_eq(u_mon.tp_errors, 0, "dom_tp_en rules at the ports");
  endtask

  // errors in the test-point words
  task automatic t_tp_otp();
    session_cfg_t cfg;
    string dir;
    bit ok;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint x0;
    int unsigned word;
    start_test(default_cfg());
    if (!$value$plusargs("case=%s", dir)) begin
      fail("this test needs +case=<folder> from the reference model");
      return;
    end
    open_model_case(dir, ok);
    if (!ok) return;
    case_cfg(cfg, ok);
    if (!ok) return;
    check(cfg.tp_enable && cfg.mode == 1 && cfg.slices == 3, "case is a KEYON of 3 slices with TP_ENABLE set");
    apply_case_regs();
    u_otp.seed(77, 3);

    // retried in the fetch and the prefetch
    u_otp.inject(record_word(cfg, 0, 9), 1, u_otp.INJECT_CORRUPT);
    u_otp.inject(record_word(cfg, 1, 7), 1, u_otp.INJECT_SLVERR);
    u_otp.inject(record_word(cfg, 1, 12), 1, u_otp.INJECT_CORRUPT);
    u_otp.inject(record_word(cfg, 2, 8), 1, u_otp.INJECT_CORRUPT);
    u_otp.inject(record_word(cfg, 2, 8), 2, u_otp.INJECT_SLVERR);
    u_otp.inject(record_word(cfg, 2, 10), 1, u_otp.INJECT_SLVERR);
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    run_session(cfg, OP_RUN, 0, 3, "retried test-point words");
    check_eq(u_otp.attempts_of(record_word(cfg, 0, 9)), 2, "slice 0 word 9 (CRC) read twice");
    check_eq(u_otp.attempts_of(record_word(cfg, 0, 0)), 2, "slice 0 seed record read again from word 0");
    check_eq(u_otp.attempts_of(record_word(cfg, 1, 7)), 2, "slice 1 word 7 (tp_en) read twice");
    check_eq(u_otp.attempts_of(record_word(cfg, 1, 12)), 2, "slice 1 word 12 (final CRC) read twice");
    check_eq(u_otp.attempts_of(record_word(cfg, 2, 8)), 3, "slice 2 word 8 (obs_mask) read three times");
    check_eq(u_otp.attempts_of(record_word(cfg, 2, 10)), 2, "slice 2 word 10 (sig) read twice");
    for (int unsigned slice = 0; slice < 3; slice++)
      for (int unsigned n = 13; n < 16; n++)
        check_eq(u_otp.attempts_of(record_word(cfg, slice, n)), 0, $sformatf("slice %0d word %0d not read", slice, n));
    expect_err(ERR_NONE, "retried test-point words");
    reg_read(A_FAIL_MAP, value);
    check_eq(value, 0, "retried test-point words: FAIL_MAP against the model's goldens");
    check_model_slice(cfg, 2, 3, "retried test-point words");
    expect_status((1 << ST_PASS) | (1 << ST_FAIL), 1 << ST_PASS, "retried test-point words");

    // obs_mask bad on every attempt
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    word = record_word(cfg, 2, 8);
    for (int n = 1; n <= 3; n++) u_otp.inject(word, u_otp.attempts_of(word) + n, u_otp.INJECT_CORRUPT);
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    expect_tp_slices(cfg, 0, 3);
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    check(!error, "bad obs_mask: RUN refused");
    wait_done(longint'(predict(cfg, 3)) + 10000);
    u_mon.disarm();
    x0 = K_ENTER + 2 * longint'(slice_length(cfg));
    check_cycles(exit_end(cfg, x0), "bad obs_mask");
    u_mon.verify_timeline(cfg, 3, x0, "bad obs_mask");
    check_eq(u_otp.attempts_of(word), 6, "bad obs_mask: read RETRIES + 1 more times");
    reg_read(A_ERR, value);
    check_eq(value[3:0], ERR_OTP, "bad obs_mask: ERR.CODE");
    check_eq(value[8:4], 2, "bad obs_mask: ERR.SLICE");
    reg_read(A_FAIL_MAP, value);
    check_eq(value, 0, "bad obs_mask: FAIL_MAP of the two compared slices");
    expect_status((1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_DONE), 1 << ST_DONE, "bad obs_mask");
    expect_fault(2'b10, "bad obs_mask");
    check(u_mon.tp_at(u_mon.edge0 + x0 - 1) === image_word(cfg, 1, TP_EN_WORD),
          "bad obs_mask: slice 1's enables held up to x0");
    check(u_mon.tp_at(u_mon.edge0 + x0) === '0, "bad obs_mask: dom_tp_en cleared at x0");

    // final record bad on every attempt
    cfg.mode = 0;
    apply_cfg(cfg);
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    word = record_word(cfg, 1, 11);
    for (int n = 1; n <= 3; n++) u_otp.inject(word, u_otp.attempts_of(word) + n, u_otp.INJECT_CORRUPT);
    u_mon.arm();
    command(OP_RUN_SLICE, 1, error, done_edge);
    check(!error, "bad final record: RUN_SLICE refused");
    wait_done(5000);
    u_mon.disarm();
    check(!u_mon.seen_accept, "bad final record: no session at the ports");
    reg_read(A_ERR, value);
    check_eq(value[3:0], ERR_OTP, "bad final record: ERR.CODE");
    check_eq(value[8:4], 1, "bad final record: ERR.SLICE");
    tp_trace_zero("bad final record");
    check_eq(u_mon.tp_errors, 0, "dom_tp_en rules at the ports");
  endtask

  // DIAG_OBS read with one wait state
  task automatic tp_diag_obs_read(input logic [31:0] expected, input string what);
    logic [31:0] value;
    logic error;
    u_apb.read(A_DIAG_OBS, value, error);
    check(!error, {what, ": DIAG_OBS read"});
    check_eq(u_apb.done_edge - u_apb.setup_edge, 2, {what, ": DIAG_OBS read with one wait state"});
    check_eq(value, expected, {what, ": DIAG_OBS"});
  endtask

  task automatic t_tp_diag();
    session_cfg_t cfg;
    string dir;
    bit ok;
    logic error;
    logic [31:0] value;
    logic [31:0] diag_word;
    cfg = diag_cfg();
    start_test(cfg);
    if (!$value$plusargs("case=%s", dir)) begin
      fail("this test needs +case=<folder> from the reference model");
      return;
    end
    open_model_case(dir, ok);
    if (!ok) return;
    case_cfg(cfg, ok);
    if (!ok) return;
    check(cfg.tp_enable && cfg.diag_enable, "case sets TP_ENABLE and CFG_DIAG.ENABLE");
    diag_case("case", cfg, ok);
    if (!ok) return;
    check(model_diag[0], "the model locates the defect");
    check(model_diag_obs_seen, "the model gives DIAG_OBS");
    $display("model: DIAG 0x%08h, DIAG_OBS 0x%08h", model_diag, model_diag_obs);
    apply_case_regs();
    tp_diag_obs_read(0, "before any session");
    defect_hits = 0;
    defect_stuck = 1;
    failing_session(cfg, OP_RUN_SLICE, model_cmd[12:8], 1, "stuck-at with test points, failing session");
    u_apb.read(A_DIAG_OBS, value, error);
    check(error, "DIAG_OBS read refused in the held release");
    release_failing();
    diag_running(cfg, model_cmd[12:8], "stuck-at with test points, diagnostic session");
    u_apb.read(A_DIAG_OBS, value, error);
    check(error, "DIAG_OBS read refused in the diagnostic session");
    expect_tp_slices(cfg, model_cmd[12:8], 1);
    diag_ended(cfg, K_ENTER + longint'(slice_length(cfg)), "stuck-at with test points, diagnostic session");
    defect_stuck = 0;
    check(defect_hits > 0, "defect excited");
    expect_diag_model("stuck-at with test points");
    check_buffer(DIAG_ROWS, cfg.chain_len, "stuck-at with test points");
    tp_diag_obs_read(model_diag_obs, "stuck-at with test points");
    for (int row = 0; row < 3; row++) begin
      reg_write(A_DIAG_ROW, row * 120);
      tp_diag_obs_read(model_diag_obs, $sformatf("DIAG_ROW %0d", row * 120));
    end
    net_start();
    net_read(2, A_DIAG_OBS, value, error);
    check(!error, "SIB2: DIAG_OBS read accepted");
    check_eq(value, model_diag_obs, "SIB2: DIAG_OBS vs model");
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    tp_diag_obs_read(0, "after CLEAR");

    // release 1.0 defect case
    cfg = diag_cfg();
    diag_case("case2", cfg, ok);
    if (!ok) return;
    apply_case_regs();
    defect_hits = 0;
    defect_stuck = 1;
    tp_obs_random = '1;
    diag_cycle(cfg, OP_RUN_SLICE, 7, 1, 7, "stuck-at without test points, points at random");
    tp_obs_pass();
    defect_stuck = 0;
    reg_read(A_DIAG, diag_word);
    check(diag_word[0], "without test points: DIAG.VALID");
    tp_diag_obs_read(0, "without test points");
    check_eq(u_mon.tp_errors, 0, "dom_tp_en rules at the ports");
  endtask
