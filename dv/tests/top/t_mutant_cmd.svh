  localparam int unsigned CMD_ANSWER_WAITS = 16;

  bit cmd_answer_seen;
  logic cmd_answer_error;
  longint unsigned cmd_answer_edge;

  // The write is left behind after the limit, and the test ends at the first unanswered command,
  // because the bus stays taken by it.
  task automatic cmd_answered(input int unsigned op, input logic expect_error, input string what);
    cmd_answer_seen = 0;
    fork
      begin
        command(op, 0, cmd_answer_error, cmd_answer_edge);
        cmd_answer_seen = 1;
      end
      repeat (CMD_ANSWER_WAITS + 8) @(posedge clk_sys);
    join_any
    check(cmd_answer_seen, {what, ": CMD write answered"});
    if (!cmd_answer_seen) return;
    check(cmd_answer_edge - u_apb.setup_edge - 1 <= CMD_ANSWER_WAITS,
          $sformatf("%s: %0d wait states", what, cmd_answer_edge - u_apb.setup_edge - 1));
    check_eq(cmd_answer_error, expect_error, {what, ": PSLVERR"});
  endtask

  task automatic t_cmd_answer();
    session_cfg_t cfg;
    power_on();
    wait_ready(200);

    // idle
    cmd_answered(OP_CLEAR, 1'b0, "CLEAR while idle");
    if (!cmd_answer_seen) return;
    cmd_answered(OP_ABORT, 1'b0, "ABORT while idle");
    if (!cmd_answer_seen) return;

    // refused for an invalid configuration
    cfg = default_cfg();
    cfg.chain_len = 0;
    apply_cfg(cfg);
    cmd_answered(OP_RUN, 1'b1, "RUN at CHAIN_LEN 0");
    if (!cmd_answer_seen) return;
    expect_err(ERR_CFG, "RUN at CHAIN_LEN 0");
    cmd_answered(OP_RUN_SLICE, 1'b1, "RUN_SLICE at CHAIN_LEN 0");
    if (!cmd_answer_seen) return;
    expect_err(ERR_CFG, "RUN_SLICE at CHAIN_LEN 0");

    cmd_answered(OP_CLEAR, 1'b0, "CLEAR after the refusals");
    if (!cmd_answer_seen) return;
    expect_err(ERR_NONE, "CLEAR after the refusals");
  endtask
