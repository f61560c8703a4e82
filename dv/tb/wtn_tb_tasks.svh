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

  // memory bist registers
  localparam logic [11:0] A_CFG_MBIST = 12'h0A0;
  localparam logic [11:0] A_MBIST_MEM = 12'h0A4;
  localparam logic [11:0] A_MBIST_MARCH = 12'h0B4;
  localparam logic [11:0] A_MBIST_ELEM = 12'h0B8;
  localparam logic [11:0] A_MBIST_STATUS0 = 12'h0D8;
  localparam logic [11:0] A_MBIST_STATUS1 = 12'h0DC;
  localparam logic [11:0] A_MBIST_STATUS2 = 12'h0E0;

  task automatic mbist_write(input mbist_cfg_t mbist);
    reg_write(A_CFG_MBIST, cfg_mbist_word(mbist));
    for (int m = 0; m < MEMORIES; m++) reg_write(A_MBIST_MEM + 12'(4 * m), mbist_mem_word(mbist, m));
    reg_write(A_MBIST_MARCH, mbist_march_word(mbist));
    for (int k = 0; k < 8; k++) reg_write(A_MBIST_ELEM + 12'(4 * k), 32'(mbist.element[k]));
  endtask

  // the domain's memories, memory 0 inside the core under test
  function automatic void mem_fill(int unsigned m, logic [31:0] word);
    case (m)
      0: u_cut.u_coef_ram.u_array.fill(word);
      1: g_mem[1].u_mem.fill(word);
      2: g_mem[2].u_mem.fill(word);
      3: g_mem[3].u_mem.fill(word);
      default: fail($sformatf("no memory %0d", m));
    endcase
  endfunction

  function automatic void mem_clear_faults();
    u_cut.u_coef_ram.u_array.clear_faults();
    g_mem[1].u_mem.clear_faults();
    g_mem[2].u_mem.clear_faults();
    g_mem[3].u_mem.clear_faults();
  endfunction

  // kind MF_*, row and bit of the cell (the aggressor of a coupling, the bit of an address or read
  // stage fault), victim row and bit, flag (rising, or the aggressor state) and value
  function automatic void mem_add_fault(int unsigned m, int kind, int row, int bit_index, int victim_row,
                                        int victim_bit, int flag, int value);
    bit ok;
    case (m)
      0: ok = u_cut.u_coef_ram.u_array.add_fault(kind, row, bit_index, victim_row, victim_bit, flag, value);
      1: ok = g_mem[1].u_mem.add_fault(kind, row, bit_index, victim_row, victim_bit, flag, value);
      2: ok = g_mem[2].u_mem.add_fault(kind, row, bit_index, victim_row, victim_bit, flag, value);
      3: ok = g_mem[3].u_mem.add_fault(kind, row, bit_index, victim_row, victim_bit, flag, value);
      default: ok = 0;
    endcase
    if (!ok) fail($sformatf("memory %0d cannot take fault kind %0d row %0d bit %0d", m, kind, row, bit_index));
  endfunction

  function automatic void mem_record(bit on);
    if (on) begin
      u_cut.u_coef_ram.u_array.start_recording();
      g_mem[1].u_mem.start_recording();
      g_mem[2].u_mem.start_recording();
      g_mem[3].u_mem.start_recording();
    end else begin
      u_cut.u_coef_ram.u_array.stop_recording();
      g_mem[1].u_mem.stop_recording();
      g_mem[2].u_mem.stop_recording();
      g_mem[3].u_mem.stop_recording();
    end
  endfunction

  // clock edges with the select set, and the reads and writes among them, since mem_record(1)
  function automatic void mem_counts(int unsigned m, output longint unsigned edges, output longint unsigned reads,
                                     output longint unsigned writes);
    case (m)
      0: begin
        edges = u_cut.u_coef_ram.u_array.bus_edges;
        reads = u_cut.u_coef_ram.u_array.bus_reads;
        writes = u_cut.u_coef_ram.u_array.bus_writes;
      end
      1: begin
        edges = g_mem[1].u_mem.bus_edges;
        reads = g_mem[1].u_mem.bus_reads;
        writes = g_mem[1].u_mem.bus_writes;
      end
      2: begin
        edges = g_mem[2].u_mem.bus_edges;
        reads = g_mem[2].u_mem.bus_reads;
        writes = g_mem[2].u_mem.bus_writes;
      end
      default: begin
        edges = g_mem[3].u_mem.bus_edges;
        reads = g_mem[3].u_mem.bus_reads;
        writes = g_mem[3].u_mem.bus_writes;
      end
    endcase
  endfunction

  typedef struct {
    longint half;
    bit we;
    bit re;
    logic [11:0] addr;
    logic [31:0] wdata;
    bit open_word;
  } mb_sample_t;

  function automatic void mem_samples(int unsigned m, ref mb_sample_t samples[$]);
    samples.delete();
    case (m)
      0: foreach (u_cut.u_coef_ram.u_array.samples[n]) samples.push_back(mem_sample(u_cut.u_coef_ram.u_array.samples[n].half,
          u_cut.u_coef_ram.u_array.samples[n].we, u_cut.u_coef_ram.u_array.samples[n].re,
          u_cut.u_coef_ram.u_array.samples[n].addr, u_cut.u_coef_ram.u_array.samples[n].wdata));
      1: foreach (g_mem[1].u_mem.samples[n]) samples.push_back(mem_sample(g_mem[1].u_mem.samples[n].half,
          g_mem[1].u_mem.samples[n].we, g_mem[1].u_mem.samples[n].re, g_mem[1].u_mem.samples[n].addr,
          g_mem[1].u_mem.samples[n].wdata));
      2: foreach (g_mem[2].u_mem.samples[n]) samples.push_back(mem_sample(g_mem[2].u_mem.samples[n].half,
          g_mem[2].u_mem.samples[n].we, g_mem[2].u_mem.samples[n].re, g_mem[2].u_mem.samples[n].addr,
          g_mem[2].u_mem.samples[n].wdata));
      default: foreach (g_mem[3].u_mem.samples[n]) samples.push_back(mem_sample(g_mem[3].u_mem.samples[n].half,
          g_mem[3].u_mem.samples[n].we, g_mem[3].u_mem.samples[n].re, g_mem[3].u_mem.samples[n].addr,
          g_mem[3].u_mem.samples[n].wdata));
    endcase
  endfunction

  function automatic mb_sample_t mem_sample(longint half, bit we, bit re, logic [11:0] addr, logic [31:0] wdata);
    mb_sample_t sample;
    sample.half = half;
    sample.we = we;
    sample.re = re;
    sample.addr = addr;
    sample.wdata = wdata;
    sample.open_word = 0;
    return sample;
  endfunction

  // A memory BIST case (gen_mbist_case.py) is a folder with mbist.txt, and with the logic case's
  // otp.hex and expect.txt when the case carries its own logic session. Runs are numbered from 0.
  typedef struct {
    int memory;
    int kind;
    int row;
    int bit_index;
    int victim_row;
    int victim_bit;
    int flag;
    int value;
  } mb_fault_t;

  int unsigned mb_runs;
  logic [31:0] mb_run_words[int][6];
  logic [31:0] mb_regs[int][logic [11:0]];
  logic [31:0] mb_initial[int][MEMORIES];
  mb_fault_t mb_faults[int][$];
  longint unsigned mb_expect[int][string];
  mb_sample_t mb_trace[int][$];
  bit mb_traced[int];
  bit mb_case_loaded;

  task automatic load_mbist_case(input string dir);
    int file;
    string line;
    string key;
    longint unsigned f[9];
    int fields;
    int expected;
    int run;
    mb_fault_t fault;
    mb_sample_t sample;
    file = $fopen({dir, "/mbist.txt"}, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s/mbist.txt", dir));
      return;
    end
    mb_runs = 0;
    // the field count of each key is fixed, because $sscanf may not count a short line
    while ($fgets(line, file)) begin
      if ($sscanf(line, "%s", key) != 1) continue;
      case (key)
        "run": expected = 8;
        "mbreg", "initial", "edges", "reads", "writes": expected = 4;
        "fault": expected = 10;
        "sel": expected = 9;
        default: expected = 3;
      endcase
      f = '{default: 0};
      case (expected)
        3: fields = $sscanf(line, "%s %h %h", key, f[0], f[1]);
        4: fields = $sscanf(line, "%s %h %h %h", key, f[0], f[1], f[2]);
        8: fields = $sscanf(line, "%s %h %h %h %h %h %h %h", key, f[0], f[1], f[2], f[3], f[4], f[5], f[6]);
        9: fields = $sscanf(line, "%s %h %h %h %h %h %h %h %h", key, f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7]);
        default:
        fields = $sscanf(line, "%s %h %h %h %h %h %h %h %h %h", key, f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7], f[8]);
      endcase
      if (fields != expected) break;
      run = int'(f[0]);
      case (key)
        "run": for (int n = 0; n < 6; n++) mb_run_words[run][n] = f[n+1];
        "mbreg": mb_regs[run][12'(f[1])] = f[2];
        "initial": mb_initial[run][f[1]] = f[2];
        "fault": begin
          fault = '{int'(f[1]), int'(f[2]), int'(f[3]), int'(f[4]), int'(f[5]), int'(f[6]), int'(f[7]), int'(f[8])};
          mb_faults[run].push_back(fault);
        end
        "edges", "reads", "writes": mb_expect[run][$sformatf("%s%0d", key, f[1])] = f[2];
        "sel": begin
          sample = '{longint'(f[2]), f[3][0], f[4][0], 12'(f[5]), 32'(f[6]), f[7][0]};
          mb_trace[run * MEMORIES + int'(f[1])].push_back(sample);
          mb_traced[run] = 1;
        end
        "runs": mb_runs = f[1];
        default: mb_expect[run][key] = f[1];
      endcase
    end
    if (!$feof(file)) fail($sformatf("%s/mbist.txt: unparsed line '%s'", dir, line));
    $fclose(file);
    if (mb_runs == 0) fail($sformatf("%s/mbist.txt: no runs", dir));
    mb_case_loaded = mb_runs > 0;
  endtask

  // +mbist_case, and +case for the logic session when the test has not loaded one
  task automatic need_mbist_case(output bit ok);
    string dir;
    ok = 0;
    if (!$value$plusargs("mbist_case=%s", dir)) begin
      fail("this test needs +mbist_case=<folder> from the reference model");
      return;
    end
    load_mbist_case(dir);
    if (!case_loaded) begin
      if (!$value$plusargs("case=%s", dir)) begin
        fail("this test needs +case=<folder> with the logic session of its memory BIST case");
        return;
      end
      load_case(dir);
    end
    ok = mb_case_loaded && case_loaded;
  endtask

  function automatic longint unsigned mb_value(int run, string key);
    if (!mb_expect.exists(run) || !mb_expect[run].exists(key)) begin
      fail($sformatf("memory BIST case: run %0d has no %s", run, key));
      return 0;
    end
    return mb_expect[run][key];
  endfunction

  // session configuration of a run, from its register words and the logic case
  function automatic session_cfg_t mb_run_cfg(int run);
    session_cfg_t cfg;
    logic [31:0] word;
    cfg = default_cfg();
    word = mb_run_words[run][1];
    cfg.mode = word[1:0];
    cfg.stop_on_fail = word[2];
    cfg.slices = word[9:4];
    cfg.pats = word[20:10];
    cfg.chain_len = word[31:24];
    word = mb_run_words[run][2];
    for (int g = 0; g < 4; g++) cfg.pulses[g] = word[4*g+:4];
    cfg.group_mask = word[19:16];
    cfg.stagger = word[20];
    cfg.launch = word[21];
    cfg.phase = mb_run_words[run][3][3:0];
    cfg.tp_enable = mb_run_words[run][4][0];
    cfg.diag_enable = mb_run_words[run][5][0];
    if (case_regs.exists(A_CFG_QCH)) begin
      word = case_regs[A_CFG_QCH];
      cfg.qch_retries = word[3:0];
      cfg.retry_wait = word[15:8];
      cfg.reset_hold = word[23:16];
      cfg.wake_abort = word[31];
    end
    if (case_regs.exists(A_CFG_OTP)) begin
      cfg.otp_retries = case_regs[A_CFG_OTP][3:0];
      cfg.pready_timeout = case_regs[A_CFG_OTP][15:8];
    end
    if (case_regs.exists(A_CFG_OTP_BASE)) cfg.otp_base = case_regs[A_CFG_OTP_BASE];
    if (case_regs.exists(A_CFG_QTIMEOUT)) cfg.qtimeout = case_regs[A_CFG_QTIMEOUT];
    return cfg;
  endfunction

  // registers, memory contents and faults of a run
  task automatic mb_run_setup(input int run);
    reg_write(A_CFG_SESSION, mb_run_words[run][1]);
    reg_write(A_CFG_CAPTURE, mb_run_words[run][2]);
    reg_write(A_CFG_SHIFT, mb_run_words[run][3]);
    reg_write(A_CFG_TP, mb_run_words[run][4]);
    reg_write(A_CFG_DIAG, mb_run_words[run][5]);
    foreach (mb_regs[run][addr]) reg_write(addr, mb_regs[run][addr]);
    mem_clear_faults();
    for (int m = 0; m < MEMORIES; m++) mem_fill(m, mb_initial[run][m]);
    foreach (mb_faults[run][n])
      mem_add_fault(mb_faults[run][n].memory, mb_faults[run][n].kind, mb_faults[run][n].row,
                    mb_faults[run][n].bit_index, mb_faults[run][n].victim_row, mb_faults[run][n].victim_bit,
                    mb_faults[run][n].flag, mb_faults[run][n].value);
  endtask

  // Memory 0 and memories written by mem_junk take functional writes before an item, so a case
  // with faults there must give the same first failure whatever the memory holds.
  function automatic void mb_content_rule(int run, string what);
    bit touched;
    touched = 0;
    foreach (mb_faults[run][n]) if (mb_faults[run][n].memory == 0 || mem_junk) touched = 1;
    if (touched) check(mb_value(run, "content_free") == 1,
                       {what, ": faults on a memory with functional writes need a content-free first failure"});
  endfunction

  // one session of a run, from the command to its end
  task automatic mb_case_session(input int run, input string what);
    session_cfg_t cfg;
    logic error;
    longint unsigned done_edge;
    logic [31:0] cmd;
    int unsigned op;
    int unsigned slice;
    int unsigned slices;
    cfg = mb_run_cfg(run);
    cmd = mb_run_words[run][0];
    op = cmd[3:0];
    slice = cmd[12:8];
    slices = op == OP_RUN && cfg.mode == 1 ? cfg.slices : 1;
    mb_run_setup(run);
    mb_content_rule(run, what);
    clear_irq();
    reg_write(A_FAULT, 32'h3);
    if (mb_value(run, "refused")) begin
      command(op, slice, error, done_edge);
      check(error, {what, ": command accepted, the model refuses it"});
      expect_err(ERR_CFG, what);
      return;
    end
    expect_tp_slices(cfg, int'(mb_value(run, "first_slice")), slices);
    u_mon.arm();
    mem_record(1);
    command(op, slice, error, done_edge);
    check(!error, {what, ": command refused"});
    wait_done(longint'(mb_value(run, "predict")) + 100000);
    u_mon.disarm();
    mem_record(0);
    mb_case_results(run, cfg, slices, what);
  endtask

  // results of a run against the model
  task automatic mb_case_results(input int run, input session_cfg_t cfg, input int unsigned slices, input string what);
    logic [31:0] value;
    logic [63:0] misr;
    longint det;
    longint x0;
    longint unsigned last_slice;
    bit stopped;
    x0 = longint'(mb_value(run, "x0"));
    stopped = x0 < K_ENTER + slices * longint'(slice_length(cfg));
    check_cycles(longint'(mb_value(run, "predict")), what);
    u_mon.verify_timeline(cfg, slices, x0, what);
    if (!stopped) u_mon.verify_windows(cfg, what);

    reg_read(A_STATUS, value);
    check_eq(value & ST_MBIST_MASK, mb_value(run, "status") << ST_MBIST_FAIL, {what, ": STATUS.MBIST_FAIL and MBIST_SEGS"});
    check_eq(value[ST_PASS], mb_value(run, "pass"), {what, ": STATUS.PASS"});
    check_eq(value[ST_FAIL], mb_value(run, "fail"), {what, ": STATUS.FAIL"});
    check_eq(value[ST_DONE], 1, {what, ": STATUS.DONE"});
    reg_read(A_FAIL_MAP, value);
    check_eq(value, mb_value(run, "fail_map"), {what, ": FAIL_MAP"});
    reg_read(A_MBIST_STATUS0, value);
    check_eq(value, mb_value(run, "status0"), {what, ": MBIST_STATUS0"});
    reg_read(A_MBIST_STATUS1, value);
    check_eq(value, mb_value(run, "status1"), {what, ": MBIST_STATUS1"});
    reg_read(A_MBIST_STATUS2, value);
    check_eq(value, mb_value(run, "status2"), {what, ": MBIST_STATUS2"});
    expect_fault({1'b0, 1'(mb_value(run, "fail"))}, what);

    // fault_det from the first failing compare to its deadline
    if (mb_value(run, "fault_det_by") != 0) begin
      det = u_mon.find(u_mon.T_DET, 1'b1, u_mon.edge0);
      $display("%s: first failing compare at edge %0d, fault_det at edge %0d, deadline %0d", what,
               mb_value(run, "first_edge"), det - longint'(u_mon.edge0), mb_value(run, "fault_det_by"));
      check(det >= 0 && det >= longint'(u_mon.edge0 + mb_value(run, "first_edge"))
            && det <= longint'(u_mon.edge0 + mb_value(run, "fault_det_by")), {what, ": fault_det within its deadline"});
    end

    // logic signature of the last slice run
    last_slice = mb_value(run, "last_slice");
    read_misr(misr);
    if (!model_signature.exists(int'(last_slice))) fail($sformatf("%s: logic case has no signature of slice %0d", what,
                                                                  last_slice));
    else check_eq(misr, model_signature[int'(last_slice)], $sformatf("%s: MISR vs model, slice %0d", what, last_slice));
    mb_check_bus(run, what);
  endtask

  // the bus as each memory sampled it with its select set, against the model
  function automatic void mb_check_bus(int run, string what);
    mb_sample_t seen[$];
    mb_sample_t want;
    longint unsigned edges;
    longint unsigned reads;
    longint unsigned writes;
    longint offset;
    int errors;
    offset = 2 * longint'(u_mon.edge0);
    for (int m = 0; m < MEMORIES; m++) begin
      mem_counts(m, edges, reads, writes);
      if (!mb_regs[run][A_CFG_MBIST][m]) begin
        check_eq(edges, 0, $sformatf("%s: memory %0d, not enabled, never selected", what, m));
        continue;
      end
      check_eq(edges, mb_value(run, $sformatf("edges%0d", m)), $sformatf("%s: memory %0d edges selected", what, m));
      check_eq(reads, mb_value(run, $sformatf("reads%0d", m)), $sformatf("%s: memory %0d reads", what, m));
      check_eq(writes, mb_value(run, $sformatf("writes%0d", m)), $sformatf("%s: memory %0d writes", what, m));
      if (!mb_traced.exists(run)) continue;
      mem_samples(m, seen);
      errors = 0;
      for (int n = 0; n < mb_trace[run * MEMORIES + m].size() || n < seen.size(); n++) begin
        if (n >= seen.size() || n >= mb_trace[run * MEMORIES + m].size()) begin
          errors++;
          if (errors <= 4)
            fail($sformatf("%s: memory %0d sampled its select at %0d edges, the model at %0d", what, m, seen.size(),
                           mb_trace[run * MEMORIES + m].size()));
          break;
        end
        want = mb_trace[run * MEMORIES + m][n];
        if (seen[n].half != want.half + offset || seen[n].we != want.we || seen[n].re != want.re
            || seen[n].addr != want.addr || seen[n].wdata != want.wdata) begin
          errors++;
          if (errors <= 4)
            fail($sformatf("%s: memory %0d sample %0d: half period %0d we %b re %b addr 0x%03h wdata 0x%08h, model half period %0d we %b re %b addr 0x%03h wdata 0x%08h%s",
                           what, m, n, seen[n].half - offset, seen[n].we, seen[n].re, seen[n].addr, seen[n].wdata,
                           want.half, want.we, want.re, want.addr, want.wdata,
                           want.open_word ? " (the word a read expects)" : ""));
        end
      end
      check(errors == 0, $sformatf("%s: memory %0d bus trace, %0d samples", what, m, seen.size()));
    end
    check_eq(mb_rule_errors, 0, {what, ": bus rules"});
  endfunction
