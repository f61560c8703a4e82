  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CFG_SESSION = 12'h004;
  localparam logic [11:0] A_CFG_CAPTURE = 12'h008;
  localparam logic [11:0] A_CFG_QCH = 12'h00C;
  localparam logic [11:0] A_CFG_QTIMEOUT = 12'h010;
  localparam logic [11:0] A_CFG_OTP_BASE = 12'h014;
  localparam logic [11:0] A_CFG_OTP = 12'h018;
  localparam logic [11:0] A_CFG_DIAG = 12'h01C;
  localparam logic [11:0] A_CMD = 12'h020;
  localparam logic [11:0] A_STATUS = 12'h024;
  localparam logic [11:0] A_PREDICT = 12'h028;
  localparam logic [11:0] A_CYCLES = 12'h02C;
  localparam logic [11:0] A_FAIL_MAP = 12'h030;
  localparam logic [11:0] A_ERR = 12'h034;
  localparam logic [11:0] A_FAULT = 12'h038;
  localparam logic [11:0] A_IRQ_EN = 12'h03C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h040;
  localparam logic [11:0] A_DIAG = 12'h044;
  localparam logic [11:0] A_DIAG_ROW = 12'h048;
  localparam logic [11:0] A_MISR_LO = 12'h04C;
  localparam logic [11:0] A_MISR_HI = 12'h050;
  localparam logic [11:0] A_COMP_STATUS = 12'h054;
  localparam logic [11:0] A_CFG_SHIFT = 12'h058;
  localparam logic [11:0] A_CFG_TP = 12'h05C;
  localparam logic [11:0] A_DIAG_DATA = 12'h060;
  localparam logic [11:0] A_DIAG_OBS = 12'h074;
  localparam logic [11:0] A_ATE_MASK = 12'h080;
  localparam logic [11:0] A_ATE_TP = 12'h094;

  localparam int unsigned OP_RUN = 1;
  localparam int unsigned OP_RUN_SLICE = 2;
  localparam int unsigned OP_ABORT = 3;
  localparam int unsigned OP_CLEAR = 4;

  localparam int unsigned ERR_NONE = 0;
  localparam int unsigned ERR_CFG = 1;
  localparam int unsigned ERR_OTP = 2;
  localparam int unsigned ERR_DENIED = 3;
  localparam int unsigned ERR_QTIMEOUT = 4;
  localparam int unsigned ERR_WATCHDOG = 5;

  string test_name;
  string case_dir;

  // expectations of a model case
  logic [31:0] case_regs[logic [11:0]];
  logic [63:0] model_signature[int unsigned];
  longint unsigned model_predict[int unsigned];
  bit case_loaded;

  // seed records written by the testbench itself
  logic [63:0] tb_seed[32];
  logic [159:0] tb_mask[32];
  logic [63:0] tb_golden[32];
  logic [31:0] tb_tp_en[32];
  logic [31:0] tb_obs_mask[32];

  task automatic finish_test();
    int unsigned errors;
    errors = tb_log::errors;
    if (errors == 0 && tb_log::checks > 0) $display("RESULT PASS %s (%0d checks)", test_name, tb_log::checks);
    else if (errors == 0) $display("RESULT FAIL %s (no checks made)", test_name);
    else $display("RESULT FAIL %s (%0d errors, %0d checks)", test_name, errors, tb_log::checks);
    $finish;
  endtask

  // register access
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic error;
    u_apb.write(addr, data, error);
    check(!error, $sformatf("write 0x%03h = 0x%08h refused", addr, data));
  endtask

  task automatic reg_write_status(input logic [11:0] addr, input logic [31:0] data, output logic error);
    u_apb.write(addr, data, error);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    u_apb.read(addr, data, error);
    check(!error, $sformatf("read 0x%03h refused", addr));
  endtask

  function automatic logic [31:0] cmd_word(int unsigned op, int unsigned slice);
    return 32'(op & 15) | (32'(slice & 31) << 8);
  endfunction

  // command write; returns pslverr and the completion edge
  task automatic command(input int unsigned op, input int unsigned slice, output logic error,
                         output longint unsigned done_edge);
    u_apb.write(A_CMD, cmd_word(op, slice), error);
    done_edge = u_apb.done_edge;
  endtask

  task automatic command_ok(input int unsigned op, input int unsigned slice);
    logic error;
    longint unsigned done_edge;
    command(op, slice, error, done_edge);
    check(!error, $sformatf("command %0d slice %0d refused", op, slice));
  endtask

  // served by one process, like the other frequent helpers
  bit cfg_request;
  session_cfg_t cfg_pending;

  task automatic apply_cfg(input session_cfg_t cfg);
    cfg_pending = cfg;
    cfg_request = 1;
    wait (!cfg_request);
  endtask

  initial begin
    forever begin
      wait (cfg_request);
      cfg_body(cfg_pending);
      cfg_request = 0;
    end
  end

  task automatic cfg_body(input session_cfg_t cfg);
    reg_write(A_CFG_SESSION, session_word(cfg));
    reg_write(A_CFG_CAPTURE, capture_word(cfg));
    reg_write(A_CFG_QCH, qch_word(cfg));
    reg_write(A_CFG_QTIMEOUT, cfg.qtimeout);
    reg_write(A_CFG_OTP_BASE, cfg.otp_base);
    reg_write(A_CFG_OTP, otp_word(cfg));
    reg_write(A_CFG_DIAG, 32'(cfg.diag_enable));
    if (u_mon.shift_phase != 4'(cfg.phase)) reg_write(A_CFG_SHIFT, 32'(cfg.phase & 15));
    if (u_mon.tp_enable != cfg.tp_enable) reg_write(A_CFG_TP, 32'(cfg.tp_enable));
    if (u_mon.ate_tp != cfg.ate_tp) reg_write(A_ATE_TP, cfg.ate_tp);
  endtask

  // resets
  task automatic power_on();
    rst_sys_n = 1'b0;
    rst_tst_n = 1'b0;
    trst_n = 1'b0;
    // random power-up state: the specification allows 8 edges of reset
    // before every output holds its reset value
    repeat (8) @(posedge clk_sys);
    $asserton;
    armed = 1;
    repeat (4) @(posedge clk_sys);
    #(SYS_HALF / 3);
    rst_sys_n = 1'b1;
    rst_tst_n = 1'b1;
    trst_n = 1'b1;
  endtask

  task automatic system_reset(input int unsigned cycles);
    #(SYS_HALF / 3);
    rst_sys_n = 1'b0;
    repeat (cycles) @(posedge clk_sys);
    #(SYS_HALF / 3);
    rst_sys_n = 1'b1;
  endtask

  // wait for STATUS.READY after a reset
  task automatic wait_ready(input int unsigned limit);
    logic [31:0] status;
    logic error;
    for (int n = 0; n < int'(limit); n++) begin
      u_apb.read(A_STATUS, status, error);
      if (!error && status[ST_READY]) return;
    end
    fail($sformatf("STATUS.READY not seen, last STATUS 0x%08h", status));
  endtask

  task automatic start_test(input session_cfg_t cfg);
    power_on();
    wait_ready(200);
    apply_cfg(cfg);
    reg_write(A_IRQ_EN, 32'h1);
  endtask

  // otp records
  task automatic otp_record_set(input int unsigned base, input int unsigned slice, input logic [63:0] seed,
                                input logic [159:0] mask, input logic [63:0] golden);
    logic [31:0] words[11];
    int unsigned first;
    first = (base >> 2) + slice * 256;
    tb_records::record_set(seed, mask, golden, words);
    foreach (words[n]) u_otp.image[first+n] = words[n];
  endtask

  task automatic otp_record_set_tp(input int unsigned base, input int unsigned slice, input logic [63:0] seed,
                                   input logic [159:0] mask, input logic [31:0] tp_en, input logic [31:0] obs_mask,
                                   input logic [63:0] golden);
    logic [31:0] words[13];
    int unsigned first;
    first = (base >> 2) + slice * 256;
    tb_records::record_set_tp(seed, mask, tp_en, obs_mask, golden, words);
    foreach (words[n]) u_otp.image[first+n] = words[n];
  endtask

  // otp_synthetic with test-point words per slice
  task automatic otp_synthetic_tp(input int unsigned base, input int unsigned seed);
    logic [31:0] state;
    otp_synthetic(base, seed);
    state = seed + 32'h7E57_0001;
    for (int unsigned slice = 0; slice < 32; slice++) begin
      tb_tp_en[slice] = xorshift(state);
      if (tb_tp_en[slice] == '0) tb_tp_en[slice] = 32'h1 << slice;
      tb_obs_mask[slice] = xorshift(state) & xorshift(state);
      otp_record_set_tp(base, slice, tb_seed[slice], tb_mask[slice], tb_tp_en[slice], tb_obs_mask[slice],
                        tb_golden[slice]);
    end
  endtask

  // expected dom_tp_en per slice, from the image
  task automatic expect_tp_slices(input session_cfg_t cfg, input int unsigned first, input int unsigned slices);
    u_mon.tp_expect.delete();
    for (int unsigned k = 0; k < slices; k++)
      u_mon.tp_expect.push_back(cfg.tp_enable ? u_otp.image[cfg.otp_base / 4 + (first + k) * 256 + TP_EN_WORD] : '0);
  endtask

  // every slice index gets its own seed, the x chains masked and a golden of zero
  task automatic otp_synthetic(input int unsigned base, input int unsigned seed);
    logic [31:0] state;
    state = seed + 32'h51ED_0001;
    for (int unsigned slice = 0; slice < 32; slice++) begin
      tb_seed[slice] = {xorshift(state), xorshift(state)};
      if (tb_seed[slice] == '0) tb_seed[slice] = 64'h1;
      tb_mask[slice] = '0;
      tb_mask[slice][X_CHAIN0] = 1'b1;
      tb_mask[slice][X_CHAIN1] = 1'b1;
      tb_mask[slice][X_CHAIN2] = 1'b1;
      tb_golden[slice] = '0;
      otp_record_set(base, slice, tb_seed[slice], tb_mask[slice], tb_golden[slice]);
    end
  endtask

  // A model case is a folder with otp.hex ($readmemh, 32-bit words, @ word addresses)
  // and expect.txt, one "<key> <index> <hex value>" per line:
  //   reg <apb offset> <value>     register the session must run with
  //   predict <slices> <value>     PREDICT of a session of that many slices
  //   signature <slice> <value>    64-bit final signature of the slice index
  task automatic load_case(input string dir);
    int file;
    string key;
    logic [63:0] index;
    logic [63:0] value;
    int fields;
    case_dir = dir;
    u_otp.load({dir, "/otp.hex"});
    file = $fopen({dir, "/expect.txt"}, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s/expect.txt", dir));
      return;
    end
    while (!$feof(file)) begin
      fields = $fscanf(file, "%s %h %h\n", key, index, value);
      if (fields <= 0) break;
      if (fields != 3) begin
        fail($sformatf("%s/expect.txt: unparsed line at key '%s'", dir, key));
        break;
      end
      case (key)
        "reg": case_regs[12'(index)] = value[31:0];
        "predict": model_predict[int'(index)] = value;
        "signature": model_signature[int'(index)] = value;
        default: fail($sformatf("%s/expect.txt: unknown key '%s'", dir, key));
      endcase
    end
    $fclose(file);
    case_loaded = 1;
  endtask

  // a test that needs the model fails when no case was given
  task automatic need_case(output bit ok);
    string dir;
    ok = 0;
    if (!$value$plusargs("case=%s", dir)) begin
      fail("this test needs +case=<folder> from the reference model");
      return;
    end
    load_case(dir);
    ok = case_loaded;
  endtask

  // a case without CFG_SHIFT, CFG_TP or ATE_TP runs with their reset values
  task automatic apply_case_regs();
    foreach (case_regs[addr]) reg_write(addr, case_regs[addr]);
    if (!case_regs.exists(A_CFG_SHIFT) && u_mon.shift_phase != 0) reg_write(A_CFG_SHIFT, 32'h0);
    if (!case_regs.exists(A_CFG_TP) && u_mon.tp_enable) reg_write(A_CFG_TP, 32'h0);
    if (!case_regs.exists(A_ATE_TP) && u_mon.ate_tp != 0) reg_write(A_ATE_TP, 32'h0);
  endtask

  // session end and its measured length
  task automatic wait_done(input longint unsigned limit);
    logic [31:0] status;
    longint unsigned start;
    start = u_mon.edge_count;
    while (!irq && u_mon.edge_count - start < limit) @(posedge clk_sys);
    if (!irq) begin
      fail($sformatf("no irq within %0d cycles", limit));
      return;
    end
    do begin
      reg_read(A_STATUS, status);
    end while (status[ST_BUSY] && u_mon.edge_count - start < limit);
    check(!status[ST_BUSY], "STATUS.BUSY still set after irq");
  endtask

  task automatic wait_idle(input longint unsigned limit);
    logic [31:0] status;
    longint unsigned start;
    start = u_mon.edge_count;
    do begin
      reg_read(A_STATUS, status);
    end while (status[ST_BUSY] && u_mon.edge_count - start < limit);
    check(!status[ST_BUSY], "STATUS.BUSY cleared");
  endtask

  task automatic clear_irq();
    reg_write(A_IRQ_STATUS, 32'h7);
  endtask

  // PREDICT, CYCLES and the port count agree; expected is -1 when only agreement is checked
  task automatic check_cycles(input longint expected, input string what);
    logic [31:0] predict_value;
    logic [31:0] cycles_value;
    longint measured;
    reg_read(A_PREDICT, predict_value);
    reg_read(A_CYCLES, cycles_value);
    measured = u_mon.measured();
    $display("%s: PREDICT %0d CYCLES %0d port count %0d expected %0d", what, predict_value, cycles_value,
             measured, expected);
    check_eq(cycles_value, predict_value, {what, ": CYCLES vs PREDICT"});
    check_eq(measured, predict_value, {what, ": port count vs PREDICT"});
    if (expected >= 0) check_eq(predict_value, expected, {what, ": PREDICT vs formula"});
  endtask

  task automatic read_misr(output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(A_MISR_LO, low);
    reg_read(A_MISR_HI, high);
    value = {high, low};
  endtask

  task automatic expect_status(input logic [31:0] mask, input logic [31:0] value, input string what);
    logic [31:0] status;
    reg_read(A_STATUS, status);
    check((status & mask) == value, $sformatf("%s: STATUS 0x%08h, expected 0x%08h under mask 0x%08h", what, status,
                                             value, mask));
  endtask

  task automatic expect_err(input int unsigned code, input string what);
    logic [31:0] err;
    reg_read(A_ERR, err);
    check_eq(err[3:0], code, {what, ": ERR.CODE"});
  endtask

  task automatic expect_fault(input logic [1:0] value, input string what);
    logic [31:0] fault;
    reg_read(A_FAULT, fault);
    check_eq(fault[1:0], value, {what, ": FAULT"});
    check_eq({fault_inf, fault_det}, value, {what, ": fault lines"});
  endtask

  // wait until the first edge at which the sequencer reports phase
  task automatic wait_phase(input int unsigned phase, input longint unsigned limit);
    logic [31:0] status;
    longint unsigned start;
    start = u_mon.edge_count;
    do begin
      reg_read(A_STATUS, status);
    end while (status[11:8] != phase && u_mon.edge_count - start < limit);
    check_eq(status[11:8], phase, "STATUS.PHASE reached");
  endtask

  // wait for edge number target of the monitor, arriving just after it
  task automatic wait_edge(input longint unsigned target);
    @(posedge clk_sys);
    while (u_mon.edge_count + 1 < target) @(posedge clk_sys);
  endtask
