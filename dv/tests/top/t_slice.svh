  // model case or synthetic records; returns whether signatures can be checked
  // slices and mode of the case are overridden by the test
  task automatic prepare_records(input session_cfg_t cfg, output bit with_model);
    logic [31:0] value;
    string dir;
    with_model = 0;
    if ($value$plusargs("case=%s", dir)) begin
      load_case(dir);
      with_model = case_loaded;
      apply_case_regs();
      reg_read(A_CFG_SESSION, value);
      check_eq(value & 32'hFF1F_FC00, session_word(cfg) & 32'hFF1F_FC00, "case PATS and CHAIN_LEN match the test");
      reg_read(A_CFG_CAPTURE, value);
      check_eq(value, capture_word(cfg), "case CFG_CAPTURE matches the test");
      apply_cfg(cfg);
    end else begin
      otp_synthetic(cfg.otp_base, 1);
      fail("no +case: signatures are not checked");
    end
  endtask

  task automatic check_model_slice(input session_cfg_t cfg, input int unsigned slice, input int unsigned slices,
                                   input string what);
    logic [63:0] misr;
    logic [31:0] value;
    if (!model_predict.exists(slices)) fail($sformatf("%s: case has no predict for %0d slices", what, slices));
    else check_eq(model_predict[slices], predict(cfg, slices), {what, ": model PREDICT vs formula"});
    reg_read(A_PREDICT, value);
    if (model_predict.exists(slices)) check_eq(value, model_predict[slices], {what, ": PREDICT vs model"});
    read_misr(misr);
    if (!model_signature.exists(slice)) fail($sformatf("%s: case has no signature of slice %0d", what, slice));
    else check_eq(misr, model_signature[slice], $sformatf("%s: MISR vs model, slice %0d", what, slice));
  endtask

  task automatic t_run_slice();
    session_cfg_t cfg;
    bit with_model;
    longint measured;
    cfg = default_cfg();
    start_test(cfg);
    prepare_records(cfg, with_model);
    run_session(cfg, OP_RUN_SLICE, 7, 1, "run_slice 7");
    measured = u_mon.measured();
    $display("run_slice 7: %0d cycles from qaccept_n to qreq_n (limit %0d)", measured, SLICE_LIMIT);
    check(measured > 0 && measured <= SLICE_LIMIT, "one slice within the specification's limit");
    if (with_model) begin
      check_model_slice(cfg, 7, 1, "run_slice 7");
      expect_status((1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_DONE), (1 << ST_PASS) | (1 << ST_DONE), "run_slice 7");
      expect_fault(2'b00, "run_slice 7");
    end
  endtask

  // run_slice with clk_sys at 64 MHz, its high level 1 ps longer than its low level
  task automatic t_run_slice_64mhz();
    realtime rise;
    realtime fall;
    @(posedge clk_sys);
    rise = $realtime;
    @(negedge clk_sys);
    fall = $realtime;
    @(posedge clk_sys);
    check_eq(longint'($realtime - rise), 15625, "clk_sys period");
    check_eq(longint'(fall - rise), 7813, "clk_sys high level");
    t_run_slice();
  endtask

  // a stuck-at and a transition defect, one session each
  task automatic t_slice_defects();
    session_cfg_t cfg;
    bit with_model;
    logic [31:0] value;
    longint e_last;
    longint det;
    string what;
    cfg = default_cfg();
    start_test(cfg);
    prepare_records(cfg, with_model);
    for (int kind = 0; kind < 2; kind++) begin
      what = kind == 0 ? "stuck-at" : "slow-to-rise";
      defect_stuck = kind == 0;
      defect_slow = kind == 1;
      defect_hits = 0;
      reg_write(A_FAULT, 32'h3);
      clear_irq();
      run_session(cfg, OP_RUN_SLICE, 7, 1, what);
      defect_stuck = 0;
      defect_slow = 0;
      $display("%s: defect changed %0d captured values", what, defect_hits);
      check(defect_hits > 0, {what, ": defect excited"});
      expect_status((1 << ST_PASS) | (1 << ST_FAIL), 1 << ST_FAIL, what);
      reg_read(A_FAIL_MAP, value);
      check_eq(value, 32'h80, {what, ": FAIL_MAP"});
      e_last = longint'(u_mon.edge0) + K_ENTER + longint'(slice_length(cfg)) - K_SLICE;
      det = u_mon.find(u_mon.T_DET, 1'b1, u_mon.edge0);
      $display("%s: fault_det at e_last + %0d", what, det - e_last);
      check(det > e_last && det <= e_last + FAULT_LIMIT, {what, ": fault_det within 8 cycles of the final unload"});
      expect_fault(2'b01, what);
    end
  endtask

  // the same session with other x-source seeds gives the same signature
  task automatic t_x_bound();
    session_cfg_t cfg;
    bit with_model;
    logic [63:0] first;
    logic [63:0] misr;
    cfg = default_cfg();
    cfg.pats = 64;
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 3);
    for (int run = 0; run < 3; run++) begin
      x_state = 32'hC0FF_EE00 + run * 32'h0101_0101;
      run_session(cfg, OP_RUN_SLICE, 4, 1, $sformatf("x seed %0d", run));
      read_misr(misr);
      $display("x seed %0d: signature 0x%016h", run, misr);
      if (run == 0) first = misr;
      else check_eq(misr, first, $sformatf("signature with x seed %0d", run));
    end
  endtask
