  // one unmasked chain at chain_len 1 and 150, records and signature from the model
  task automatic t_chain_len();
    session_cfg_t cfg;
    string plusargs[2];
    string dir;
    logic [63:0] first;
    logic [63:0] misr;
    int unsigned lengths[2];
    int unsigned slices[2];
    lengths = '{1, 150};
    slices = '{0, 1};
    plusargs = '{"case_c1", "case_c150"};
    cfg = default_cfg();
    cfg.pats = 64;
    start_test(cfg);
    foreach (lengths[n]) begin
      cfg.chain_len = lengths[n];
      apply_cfg(cfg);
      if (!$value$plusargs({plusargs[n], "=%s"}, dir)) begin
        fail($sformatf("chain_len %0d: no +%s from the reference model", lengths[n], plusargs[n]));
        continue;
      end
      model_signature.delete();
      case_regs.delete();
      load_case(dir);
      apply_case_regs();
      for (int run = 0; run < 2; run++) begin
        x_state = 32'hABCD_0000 + run;
        clear_irq();
        run_session(cfg, OP_RUN_SLICE, slices[n], 1, $sformatf("chain_len %0d x seed %0d", lengths[n], run));
        read_misr(misr);
        if (run == 0) first = misr;
        else check_eq(misr, first, $sformatf("chain_len %0d: signature with another x seed", lengths[n]));
      end
      if (!model_signature.exists(slices[n])) fail($sformatf("chain_len %0d: no model signature", lengths[n]));
      else check_eq(misr, model_signature[slices[n]], $sformatf("chain_len %0d: MISR vs model", lengths[n]));
      expect_status((1 << ST_PASS) | (1 << ST_FAIL), 1 << ST_PASS, $sformatf("chain_len %0d", lengths[n]));
    end
  endtask

  task automatic t_pats_slices();
    session_cfg_t cfg;
    cfg = default_cfg();
    cfg.mode = 1;
    cfg.chain_len = 20;
    cfg.otp_retries = 1;
    cfg.pready_timeout = 8;
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 16);

    cfg.pats = 16;
    cfg.slices = 32;
    apply_cfg(cfg);
    run_session(cfg, OP_RUN, 0, 32, "32 slices of 16 patterns");

    cfg.pats = 1024;
    cfg.slices = 1;
    apply_cfg(cfg);
    clear_irq();
    run_session(cfg, OP_RUN, 0, 1, "1 slice of 1024 patterns");
  endtask

  // RUN on a configuration; accepted ones are aborted in the fetch
  bit try_request;
  session_cfg_t try_cfg;
  int unsigned try_op;
  bit try_valid;
  string try_what;

  task automatic try_config(input session_cfg_t cfg, input int unsigned op, input bit expect_valid,
                            input string what);
    try_cfg = cfg;
    try_op = op;
    try_valid = expect_valid;
    try_what = what;
    try_request = 1;
    wait (!try_request);
  endtask

  initial begin
    forever begin
      wait (try_request);
      try_body(try_cfg, try_op, try_valid, try_what);
      try_request = 0;
    end
  end

  task automatic try_body(input session_cfg_t cfg, input int unsigned op, input bit expect_valid,
                          input string what);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    int unsigned requests;
    int unsigned slices;
    slices = op == OP_RUN && cfg.mode == 1 ? cfg.slices : 1;
    check_eq(cfg_valid(cfg, slices), expect_valid, {what, ": testbench rule"});
    apply_cfg(cfg);
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    requests = u_qdev.requests;
    command(op, 3, error, done_edge);
    if (expect_valid) begin
      check(!error, {what, ": valid configuration refused"});
      if (!error) begin
        command(OP_ABORT, 0, error, done_edge);
        wait_done(5000);
        wait_ready(100);
      end
    end else begin
      check(error, {what, ": invalid configuration accepted"});
      reg_read(A_ERR, value);
      check_eq(value[3:0], ERR_CFG, {what, ": ERR.CODE"});
      reg_read(A_STATUS, value);
      check(!value[ST_BUSY], {what, ": not busy"});
      repeat (4) @(posedge clk_sys);
      check_eq(u_qdev.requests, requests, {what, ": no request"});
      if (error && value[ST_BUSY]) begin
        command(OP_ABORT, 0, error, done_edge);
        wait_done(5000);
      end
    end
  endtask

  task automatic t_cfg_refused();
    session_cfg_t base;
    session_cfg_t cfg;
    base = default_cfg();
    base.pats = 16;
    start_test(base);
    otp_synthetic(base.otp_base, 17);

    // field ranges
    cfg = base; cfg.mode = 2; try_config(cfg, OP_RUN, 0, "MODE 2");
    cfg = base; cfg.mode = 3; try_config(cfg, OP_RUN, 0, "MODE 3");
    cfg = base; cfg.chain_len = 0; try_config(cfg, OP_RUN, 0, "CHAIN_LEN 0");
    cfg = base; cfg.chain_len = 151; try_config(cfg, OP_RUN, 0, "CHAIN_LEN 151");
    cfg = base; cfg.chain_len = 151; try_config(cfg, OP_RUN_SLICE, 0, "CHAIN_LEN 151 RUN_SLICE");
    cfg = base; cfg.pats = 0; try_config(cfg, OP_RUN, 0, "PATS 0");
    cfg = base; cfg.pats = 8; try_config(cfg, OP_RUN, 0, "PATS 8");
    cfg = base; cfg.pats = 24; try_config(cfg, OP_RUN, 0, "PATS 24");
    cfg = base; cfg.pats = 1040; try_config(cfg, OP_RUN_SLICE, 0, "PATS 1040");
    cfg = base; cfg.mode = 1; cfg.slices = 0; try_config(cfg, OP_RUN, 0, "KEYON SLICES 0");
    cfg = base; cfg.mode = 1; cfg.slices = 33; try_config(cfg, OP_RUN, 0, "KEYON SLICES 33");
    for (int g = 0; g < 4; g++) begin
      cfg = base; cfg.pulses[g] = 0; try_config(cfg, OP_RUN, 0, $sformatf("PULSES%0d 0", g));
      cfg = base; cfg.pulses[g] = 5; try_config(cfg, OP_RUN, 0, $sformatf("PULSES%0d 5", g));
    end
    cfg = base; cfg.group_mask = 15; try_config(cfg, OP_RUN, 0, "GROUP_MASK 0xF");
    cfg = base; cfg.reset_hold = 0; try_config(cfg, OP_RUN, 0, "RESET_HOLD 0");
    cfg = base; cfg.qtimeout = 0; try_config(cfg, OP_RUN, 0, "QTIMEOUT 0");
    cfg = base; cfg.pready_timeout = 0; try_config(cfg, OP_RUN, 0, "PREADY_TIMEOUT 0");

    // prefetch budget: slice of 236 cycles against 236 and 258
    cfg = base; cfg.mode = 1; cfg.slices = 2; cfg.chain_len = 8; cfg.otp_retries = 1; cfg.pready_timeout = 8;
    try_config(cfg, OP_RUN, 1, "KEYON slice equal to the prefetch budget");
    cfg.pready_timeout = 9;
    try_config(cfg, OP_RUN, 0, "KEYON slice below the prefetch budget");
    try_config(cfg, OP_RUN_SLICE, 1, "RUN_SLICE ignores the prefetch budget");

    // interval budget: 256 cycles against 256 and 262
    cfg = base; cfg.chain_len = 10; cfg.diag_enable = 1; cfg.otp_retries = 1; cfg.pready_timeout = 38;
    try_config(cfg, OP_RUN, 1, "interval equal to the diagnosis budget");
    cfg.pready_timeout = 39;
    try_config(cfg, OP_RUN, 0, "interval below the diagnosis budget");

    // boundaries that are accepted
    cfg = base; cfg.chain_len = 1; try_config(cfg, OP_RUN, 1, "CHAIN_LEN 1");
    cfg = base; cfg.chain_len = 150; cfg.pats = 1024; try_config(cfg, OP_RUN, 1, "CHAIN_LEN 150 PATS 1024");
    cfg = base; cfg.mode = 1; cfg.slices = 32; try_config(cfg, OP_RUN, 1, "KEYON SLICES 32");
    cfg = base; cfg.slices = 0; try_config(cfg, OP_RUN, 1, "SLICE mode ignores SLICES 0");
    cfg = base; cfg.pulses = '{1, 4, 1, 4}; cfg.group_mask = 7; cfg.stagger = 1;
    try_config(cfg, OP_RUN, 1, "pulses 1 and 4, three groups masked");
    cfg = base; cfg.reset_hold = 1; cfg.qtimeout = 1; cfg.pready_timeout = 1;
    try_config(cfg, OP_RUN_SLICE, 1, "timeouts of 1");
  endtask
