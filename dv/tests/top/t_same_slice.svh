  // slice 3 alone, last in a key-on session, after slice 5 and after an aborted slice 5
  task automatic t_same_slice();
    session_cfg_t cfg;
    bit with_model;
    logic error;
    logic [31:0] value;
    logic [63:0] misr;
    logic [63:0] signatures[$];
    longint unsigned done_edge;
    longint unsigned edge0;
    string contexts[4];
    cfg = default_cfg();
    cfg.mode = 1;
    cfg.slices = 4;
    start_test(cfg);
    prepare_records(cfg, with_model);
    contexts = '{"alone", "last of key-on", "after slice 5", "after an aborted slice 5"};

    run_session(cfg, OP_RUN_SLICE, 3, 1, "slice 3 alone");
    read_misr(misr);
    signatures.push_back(misr);

    run_session(cfg, OP_RUN, 0, 4, "key-on 0 to 3");
    read_misr(misr);
    signatures.push_back(misr);

    run_session(cfg, OP_RUN_SLICE, 5, 1, "slice 5");
    run_session(cfg, OP_RUN_SLICE, 3, 1, "slice 3 after slice 5");
    read_misr(misr);
    signatures.push_back(misr);

    command(OP_RUN_SLICE, 5, error, done_edge);
    wait_accept(edge0, 10000);
    wait_edge(edge0 + 2000);
    command(OP_ABORT, 0, error, done_edge);
    wait_done(20000);
    expect_status(1 << ST_ABORTED, 1 << ST_ABORTED, "slice 5 aborted");
    run_session(cfg, OP_RUN_SLICE, 3, 1, "slice 3 after an abort");
    read_misr(misr);
    signatures.push_back(misr);

    foreach (signatures[n]) begin
      $display("slice 3 %s: 0x%016h", contexts[n], signatures[n]);
      check_eq(signatures[n], signatures[0], {"slice 3 signature ", contexts[n]});
      if (with_model && model_signature.exists(3))
        check_eq(signatures[n], model_signature[3], {"slice 3 signature vs model ", contexts[n]});
    end
  endtask
