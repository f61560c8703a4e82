  task automatic t_keyon();
    session_cfg_t cfg;
    bit with_model;
    logic [31:0] value;
    longint measured;
    cfg = default_cfg();
    cfg.mode = 1;
    cfg.slices = 32;
    start_test(cfg);
    prepare_records(cfg, with_model);
    u_otp.seed(11, 3);
    run_session(cfg, OP_RUN, 0, 32, "keyon 32");
    measured = u_mon.measured();
    $display("keyon 32: %0d cycles from qaccept_n to qreq_n (limit %0d)", measured, KEYON_LIMIT);
    check(measured > 0 && measured <= KEYON_LIMIT, "key-on session within the specification's limit");
    $display("keyon 32: one slice of the session takes %0d cycles", slice_length(cfg));
    if (with_model) begin
      reg_read(A_FAIL_MAP, value);
      check_eq(value, 32'h0, "keyon 32: FAIL_MAP");
      expect_status((1 << ST_PASS) | (1 << ST_FAIL), 1 << ST_PASS, "keyon 32");
      check_model_slice(cfg, 31, 32, "keyon 32");
      expect_fault(2'b00, "keyon 32");
    end else begin
      reg_read(A_FAIL_MAP, value);
      check_eq(value, 32'hFFFF_FFFF, "keyon 32: FAIL_MAP with zero goldens");
    end
  endtask
