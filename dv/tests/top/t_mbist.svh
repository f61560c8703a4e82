  // memory bist: march, faults and session limits

  function automatic string mb_run_name(int run);
    return $sformatf("%s run %0d (CMD 0x%0h, CFG_SESSION 0x%08h, CFG_SHIFT %0h, CFG_MBIST 0x%08h)", test_name, run,
                     mb_run_words[run][0], mb_run_words[run][1], mb_run_words[run][3], mb_regs[run][A_CFG_MBIST]);
  endfunction

  // every run of the memory BIST case, one session each; limit is the specification's session
  // limit in cycles, 0 without one
  task automatic t_mbist_runs(input longint limit);
    bit ok;
    longint measured;
    start_test(default_cfg());
    need_mbist_case(ok);
    if (!ok) return;
    apply_case_regs();
    for (int run = 0; run < int'(mb_runs); run++) begin
      mb_case_session(run, mb_run_name(run));
      if (limit > 0) begin
        measured = u_mon.measured();
        $display("%s: %0d cycles from qaccept_n to qreq_n (limit %0d)", mb_run_name(run), measured, limit);
        check(measured > 0 && measured <= limit, {mb_run_name(run), ": within the specification's limit"});
      end
    end
  endtask

  // Stopped sessions. PREDICT is read over and over while the session runs, and no read that
  // completes at x0 or later may return the value from before the stop.
  task automatic t_mbist_stop();
    bit ok;
    logic [31:0] value;
    logic [31:0] initial_predict;
    longint old_edge;
    longint new_edge;
    longint x0;
    session_cfg_t cfg;
    start_test(default_cfg());
    need_mbist_case(ok);
    if (!ok) return;
    apply_case_regs();
    u_apb.max_gap = 0;
    for (int run = 0; run < int'(mb_runs); run++) begin
      if (mb_value(run, "refused")) begin
        mb_case_session(run, mb_run_name(run));
        continue;
      end
      cfg = mb_run_cfg(run);
      initial_predict = predict(cfg, cfg.mode == 1 ? cfg.slices : 1);
      x0 = longint'(mb_value(run, "x0"));
      old_edge = -1;
      new_edge = -1;
      fork
        mb_case_session(run, mb_run_name(run));
        begin
          wait (u_mon.armed);
          wait (u_mon.seen_accept || !u_mon.armed);
          while (u_mon.armed && !u_mon.seen_end && new_edge < 0) begin
            reg_read(A_PREDICT, value);
            if (value == mb_value(run, "predict")) new_edge = longint'(u_apb.done_edge) - longint'(u_mon.edge0);
            else if (value == initial_predict) old_edge = longint'(u_apb.done_edge) - longint'(u_mon.edge0);
            else fail($sformatf("%s: PREDICT 0x%0h while the session runs", mb_run_name(run), value));
          end
        end
      join
      $display("%s: PREDICT 0x%0h last read at edge %0d, 0x%0h first read at edge %0d, x0 %0d", mb_run_name(run),
               initial_predict, old_edge, mb_value(run, "predict"), new_edge, x0);
      check(new_edge >= 0 && old_edge < x0, {mb_run_name(run), ": PREDICT rewritten before x0"});
    end
  endtask

  // A logic mismatch in slice 1 with the memory test on. The last run schedules the diagnostic
  // session, which must leave the bus idle and keep the memory test's status.
  task automatic t_mbist_logic_fail();
    bit ok;
    int run;
    string what;
    string dir;
    session_cfg_t cfg;
    logic error;
    logic [31:0] value;
    logic [31:0] kept[3];
    logic [31:0] status;
    longint unsigned done_edge;
    longint unsigned active;
    start_test(default_cfg());
    need_mbist_case(ok);
    if (!ok) return;
    void'($value$plusargs("case=%s", dir));
    load_diag_model(dir);
    apply_case_regs();
    for (run = 0; run < int'(mb_runs) - 1; run++) mb_case_session(run, mb_run_name(run));

    run = int'(mb_runs) - 1;
    what = mb_run_name(run);
    cfg = mb_run_cfg(run);
    check(cfg.diag_enable && mb_value(run, "fail_map") != 0, {what, ": case schedules a diagnostic session"});
    mb_run_setup(run);
    clear_irq();
    reg_write(A_FAULT, 32'h3);
    reg_write(A_IRQ_EN, 32'h1 << IRQ_DONE);
    u_qdev.hold_exit = 1;
    expect_tp_slices(cfg, 0, cfg.slices);
    u_mon.arm();
    mem_record(1);
    command(OP_RUN, 0, error, done_edge);
    check(!error, {what, ": command refused"});
    wait_port_end(longint'(mb_value(run, "predict")) + 20000, what);
    repeat (4) @(posedge clk_sys);
    mem_record(0);
    reg_read(A_STATUS, status);
    check(status[ST_DIAG_PENDING], $sformatf("%s: STATUS 0x%08h, DIAG_PENDING expected", what, status));
    mb_case_results(run, cfg, cfg.slices, what);
    reg_read(A_FAIL_MAP, value);
    check_eq(value, model_fail_map | mb_value(run, "mbist_fail_map"), {what, ": FAIL_MAP, logic model and memory"});
    reg_read(A_MBIST_STATUS0, kept[0]);
    reg_read(A_MBIST_STATUS1, kept[1]);
    reg_read(A_MBIST_STATUS2, kept[2]);

    // the rerun of the first slice with a logic mismatch, the bus idle throughout
    active = mb_active_edges;
    clear_irq();
    reg_write(A_IRQ_EN, 32'h1 << IRQ_DIAG);
    mem_record(1);
    release_failing();
    cfg.mode = 0;
    cfg.slices = 1;
    diag_running(cfg, model_diag[7:3], {what, ", diagnostic session"});
    expect_tp_slices(cfg, model_diag[7:3], 1);
    diag_ended(cfg, K_ENTER + longint'(slice_length(cfg)), {what, ", diagnostic session"});
    mem_record(0);
    expect_diag_model(what);
    check_eq(mb_active_edges - active, 0, {what, ": dom_mb_sel edges in the diagnostic session"});
    for (int m = 0; m < MEMORIES; m++) begin
      longint unsigned edges;
      longint unsigned reads;
      longint unsigned writes;
      mem_counts(m, edges, reads, writes);
      check_eq(edges, 0, $sformatf("%s: memory %0d selected in the diagnostic session", what, m));
    end
    reg_read(A_STATUS, value);
    check_eq(value & ST_MBIST_MASK, status & ST_MBIST_MASK, {what, ": STATUS.MBIST_FAIL kept by the diagnostic session"});
    reg_read(A_MBIST_STATUS0, value);
    check_eq(value, kept[0], {what, ": MBIST_STATUS0 kept by the diagnostic session"});
    reg_read(A_MBIST_STATUS1, value);
    check_eq(value, kept[1], {what, ": MBIST_STATUS1 kept by the diagnostic session"});
    reg_read(A_MBIST_STATUS2, value);
    check_eq(value, kept[2], {what, ": MBIST_STATUS2 kept by the diagnostic session"});
    check_eq(mb_rule_errors, 0, {what, ": bus rules"});
  endtask

  `WTN_TESTS({"mbist_clean_keyon", "mbist_clean_slice", "mbist_clean_los", "mbist_clean_tp", "mbist_faults_keyon",
               "mbist_faults_slice", "mbist_address_keyon", "mbist_address_big", "mbist_address_slice",
               "mbist_march_keyon", "mbist_march_slice", "mbist_faults_junk"}, t_mbist_runs(0))
  `WTN_TEST(mbist_keyon_limit, t_mbist_runs(KEYON_LIMIT))
  `WTN_TEST(mbist_slice_limit, t_mbist_runs(SLICE_LIMIT))
  `WTN_TEST(mbist_stop, t_mbist_stop())
  `WTN_TEST(mbist_logic_fail, t_mbist_logic_fail())
