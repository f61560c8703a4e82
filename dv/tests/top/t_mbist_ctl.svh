  // memory bist: configuration checks, ends and resets

  // register words of the memory test configuration
  typedef struct {
    logic [31:0] cfg;
    logic [31:0] mem[4];
    logic [31:0] march;
    logic [31:0] elem[8];
  } mbist_words_t;

  localparam logic [31:0] MB_CFG_WRITABLE = 32'h001F_FF1F;
  localparam logic [31:0] MB_MEM_WRITABLE = 32'h333F_1FFF;
  localparam logic [31:0] MB_MARCH_WRITABLE = 32'h0000_001F;
  localparam logic [31:0] MB_ELEM_WRITABLE = 32'h0000_FF71;
  localparam int unsigned MB_SEGS_SATURATED = 63;
  localparam int unsigned MB_MAX_SEGMENTS = 32;

  function automatic logic [31:0] mb_mem_word(int unsigned words, int unsigned width, int unsigned latency,
                                              int unsigned group);
    return 32'(words & 13'h1FFF) | (32'(width & 6'h3F) << 16) | (32'(latency & 3) << 24) | (32'(group & 3) << 28);
  endfunction

  function automatic logic [31:0] mb_elem_word(bit descending, int unsigned ops, int unsigned op0,
                                               int unsigned op1 = 0, int unsigned op2 = 0, int unsigned op3 = 0);
    return 32'(descending) | (32'(ops & 7) << 4) | (32'(op0 & 3) << 8) | (32'(op1 & 3) << 10)
        | (32'(op2 & 3) << 12) | (32'(op3 & 3) << 14);
  endfunction

  function automatic logic [31:0] mb_cfg_word(int unsigned enable, bit stop_on_fail, int unsigned seg_words);
    return 32'(enable & 15) | (32'(stop_on_fail) << 4) | (32'(seg_words & 13'h1FFF) << 8);
  endfunction

  // reset values, March C- on a solid background
  function automatic mbist_words_t mb_reset_words();
    mbist_words_t words;
    words.cfg = 32'h0002_0000;
    foreach (words.mem[m]) words.mem[m] = 32'h0120_1000;
    words.march = 32'h0000_0006;
    words.elem = '{32'h0210, 32'h0C20, 32'h0920, 32'h0C21, 32'h0921, 32'h0010, 32'h0, 32'h0};
    return words;
  endfunction

  // index 0 CFG_MBIST, 1-4 MBIST_MEM0-3, 5 MBIST_MARCH, 6-13 MBIST_ELEM0-7, 14-16 MBIST_STATUS0-2
  function automatic logic [11:0] mb_reg_addr(int unsigned index);
    return A_CFG_MBIST + 12'(4 * index);
  endfunction

  function automatic logic [11:0] mb_mem_addr(int unsigned m);
    return A_MBIST_MEM + 12'(4 * m);
  endfunction

  function automatic logic [11:0] mb_elem_addr(int unsigned k);
    return A_MBIST_ELEM + 12'(4 * k);
  endfunction

  function automatic logic [31:0] mb_word_at(mbist_words_t words, int unsigned index);
    if (index == 0) return words.cfg;
    if (index <= 4) return words.mem[index-1];
    if (index == 5) return words.march;
    return words.elem[index-6];
  endfunction

  task automatic mb_write_words(input mbist_words_t words);
    for (int unsigned n = 0; n < 14; n++) reg_write(mb_reg_addr(n), mb_word_at(words, n));
  endtask

  // configuration rules of the memory test, written from the specification beside the reference model
  function automatic int unsigned mb_address_bits(int unsigned words);
    int unsigned bits;
    bits = 0;
    while ((longint'(1) << bits) < words) bits++;
    return bits;
  endfunction

  function automatic bit mb_seg_words_valid(logic [31:0] cfg);
    int unsigned seg;
    seg = cfg[20:8];
    return seg != 0 && seg <= 4096 && (seg & (seg - 1)) == 0;
  endfunction

  function automatic int unsigned mb_segment_count(mbist_words_t words);
    int unsigned seg;
    int unsigned count;
    seg = words.cfg[20:8];
    count = 0;
    for (int m = 0; m < 4; m++)
      if (words.cfg[m]) count += (int'(words.mem[m][12:0]) + seg - 1) / seg;
    return count;
  endfunction

  function automatic int unsigned mb_segs_field(mbist_words_t words);
    int unsigned count;
    if (words.cfg[3:0] == 0) return 0;
    if (!mb_seg_words_valid(words.cfg)) return MB_SEGS_SATURATED;
    count = mb_segment_count(words);
    return count > MB_SEGS_SATURATED ? MB_SEGS_SATURATED : count;
  endfunction

  function automatic int unsigned mb_ops_total(mbist_words_t words);
    int unsigned total;
    total = 0;
    for (int k = 0; k < int'(words.march[3:0]) && k < 8; k++) total += words.elem[k][6:4];
    return total;
  endfunction

  function automatic bit mbist_refused(session_cfg_t cfg, mbist_words_t words, int unsigned op);
    int unsigned ops;
    int unsigned code;
    int last;
    longint need;
    longint longest;
    longint item;
    longint have;
    int unsigned seg;
    if (words.cfg[3:0] == 0) return 0;
    if (!mb_seg_words_valid(words.cfg)) return 1;
    for (int m = 0; m < 4; m++) begin
      if (!words.cfg[m]) continue;
      if (words.mem[m][12:0] == 0 || words.mem[m][12:0] > 4096) return 1;
      if (words.mem[m][21:16] == 0 || words.mem[m][21:16] > 32) return 1;
      if (words.mem[m][25:24] == 0 || words.mem[m][25:24] == 3) return 1;
    end
    if (words.march[3:0] == 0 || words.march[3:0] > 8) return 1;
    for (int k = 0; k < int'(words.march[3:0]); k++)
      if (words.elem[k][6:4] == 0 || words.elem[k][6:4] > 4) return 1;

    // every read expects the last write before it
    last = -1;
    for (int k = 0; k < int'(words.march[3:0]); k++) begin
      for (int n = 0; n < int'(words.elem[k][6:4]); n++) begin
        code = words.elem[k][8+2*n+:2];
        if (code >= MB_W0) last = code - MB_W0;
        else if (last != int'(code)) return 1;
      end
    end

    ops = mb_ops_total(words);
    seg = words.cfg[20:8];
    if (op == OP_RUN && cfg.mode == 1) begin
      need = 0;
      for (int m = 0; m < 4; m++)
        if (words.cfg[m]) need += 1 + longint'(words.mem[m][12:0]) * ops + words.mem[m][25:24];
      have = longint'(cfg.slices) * (cfg.pats + 1) * cfg.chain_len;
      return need > have;
    end
    if (mb_segment_count(words) > MB_MAX_SEGMENTS) return 1;
    need = 0;
    longest = 0;
    for (int m = 0; m < 4; m++) begin
      if (!words.cfg[m]) continue;
      need += 1 + 4 * mb_address_bits(words.mem[m][12:0]) + words.mem[m][25:24];
      item = 1 + longint'(seg < words.mem[m][12:0] ? seg : words.mem[m][12:0]) * ops + words.mem[m][25:24];
      if (item > longest) longest = item;
    end
    have = longint'(cfg.pats + 1) * cfg.chain_len;
    return need + longest > have;
  endfunction

  // the memory test bus at the ports, a quarter period after every clk_sys edge
  bit bus_watch;
  longint unsigned bus_start;
  logic [3:0] bus_sel_rise[$];
  logic [3:0] bus_sel_fall[$];
  logic bus_busy_rise[$];
  logic bus_op_rise[$];
  logic bus_op_fall[$];

  always @(posedge clk_sys) begin
    #(SYS_HALF / 2);
    if (bus_watch) begin
      bus_sel_rise.push_back(dom_mb_sel);
      bus_busy_rise.push_back(|{dom_mb_sel, dom_mb_addr, dom_mb_wdata, dom_mb_we, dom_mb_re});
      bus_op_rise.push_back(dom_mb_we | dom_mb_re);
    end
  end

  always @(negedge clk_sys) begin
    longint unsigned next_edge;
    next_edge = u_mon.edge_count + 1;
    #(SYS_HALF / 2);
    if (bus_watch && next_edge >= bus_start) begin
      bus_sel_fall.push_back(dom_mb_sel);
      bus_op_fall.push_back(dom_mb_we | dom_mb_re);
    end
  end

  task automatic bus_arm();
    @(posedge clk_sys);
    bus_sel_rise.delete();
    bus_sel_fall.delete();
    bus_busy_rise.delete();
    bus_op_rise.delete();
    bus_op_fall.delete();
    bus_sel_fall.push_back('x);
    bus_op_fall.push_back('x);
    bus_start = u_mon.edge_count + 1;
    bus_watch = 1;
  endtask

  // select after rising edge e, and after the falling edge before it
  function automatic logic [3:0] sel_at(longint unsigned e);
    if (e < bus_start || e - bus_start >= bus_sel_rise.size()) return 'x;
    return bus_sel_rise[e-bus_start];
  endfunction

  function automatic logic [3:0] sel_fall_at(longint unsigned e);
    if (e < bus_start || e - bus_start >= bus_sel_fall.size()) return 'x;
    return bus_sel_fall[e-bus_start];
  endfunction

  function automatic longint first_selected(longint unsigned first, longint unsigned last);
    for (longint unsigned e = first; e <= last; e++)
      if (sel_at(e) !== 4'h0 || sel_fall_at(e) !== 4'h0) return longint'(e);
    return -1;
  endfunction

  // configuration and command with the memory test words
  task automatic mb_apply(input session_cfg_t cfg, input mbist_words_t words);
    apply_cfg(cfg);
    mb_write_words(words);
  endtask

  function automatic session_cfg_t mb_session_cfg();
    session_cfg_t cfg;
    cfg = default_cfg();
    cfg.pats = 16;
    cfg.chain_len = 150;
    cfg.otp_retries = 0;
    cfg.pready_timeout = 8;
    return cfg;
  endfunction

  // registers

  task automatic t_mbist_regs();
    session_cfg_t cfg;
    mbist_words_t reset_words;
    mbist_words_t words;
    logic [31:0] value;
    logic [31:0] pattern;
    logic [31:0] writable;
    logic [31:0] status;
    logic [31:0] prior;
    logic error;
    logic [11:0] unmapped[$];
    logic [3:0] strobes[$];
    longint unsigned done_edge;
    longint unsigned write_done;
    int unsigned segs_seen;
    string name;
    cfg = mb_session_cfg();
    cfg.mode = 1;
    cfg.slices = 2;
    power_on();
    wait_ready(200);
    reset_words = mb_reset_words();

    // reset values, each completed in its first access cycle
    for (int unsigned n = 0; n < 17; n++) begin
      u_apb.read(mb_reg_addr(n), value, error);
      check(!error, $sformatf("read 0x%03h", mb_reg_addr(n)));
      check_eq(value, n < 14 ? mb_word_at(reset_words, n) : 32'h0, $sformatf("reset value of 0x%03h", mb_reg_addr(n)));
      check_eq(u_apb.done_edge - u_apb.setup_edge, 1, $sformatf("0x%03h completes in its first access cycle",
                                                                 mb_reg_addr(n)));
    end
    expect_status(32'h07F0_0000, 32'h0, "STATUS.MBIST_FAIL and MBIST_SEGS after reset");

    // read-write fields and read-only status
    for (int round = 0; round < 3; round++) begin
      for (int unsigned n = 0; n < 17; n++) begin
        writable = n == 0 ? MB_CFG_WRITABLE : n <= 4 ? MB_MEM_WRITABLE : n == 5 ? MB_MARCH_WRITABLE
            : n < 14 ? MB_ELEM_WRITABLE : 32'h0;
        pattern = round == 0 ? 32'hFFFF_FFFF : round == 1 ? 32'h0 : xorshift(x_state);
        reg_read(mb_reg_addr(n), prior);
        u_apb.write(mb_reg_addr(n), pattern, error);
        reg_read(mb_reg_addr(n), value);
        if (n >= 14) begin
          check(error, $sformatf("write to read-only 0x%03h refused", mb_reg_addr(n)));
          check_eq(value, prior, $sformatf("read-only 0x%03h unchanged", mb_reg_addr(n)));
        end else begin
          check(!error, $sformatf("write to 0x%03h accepted", mb_reg_addr(n)));
          check_eq(value, pattern & writable, $sformatf("read-back of 0x%03h", mb_reg_addr(n)));
        end
      end
    end

    // neighbours of the block outside the map, and partial strobes
    unmapped = '{12'h098, 12'h09C, 12'h0E4, 12'h0E8, 12'h0FC};
    foreach (unmapped[n]) begin
      u_apb.read(unmapped[n], value, error);
      check(error, $sformatf("read of unmapped 0x%03h refused", unmapped[n]));
      u_apb.write(unmapped[n], 32'hFFFF_FFFF, error);
      check(error, $sformatf("write to unmapped 0x%03h refused", unmapped[n]));
    end
    mb_write_words(reset_words);
    strobes = '{4'h0, 4'h1, 4'h7, 4'h8};
    foreach (strobes[n]) begin
      u_apb.write_strb(A_CFG_MBIST, 32'h0000_0101, strobes[n], error);
      check(error, $sformatf("CFG_MBIST write with pstrb 0x%h refused", strobes[n]));
      u_apb.write_strb(mb_elem_addr(7), 32'h0000_0210, strobes[n], error);
      check(error, $sformatf("MBIST_ELEM7 write with pstrb 0x%h refused", strobes[n]));
    end
    reg_read(A_CFG_MBIST, value);
    check_eq(value, reset_words.cfg, "CFG_MBIST unchanged by partial strobes");
    reg_read(mb_elem_addr(7), value);
    check_eq(value, 32'h0, "MBIST_ELEM7 unchanged by partial strobes");

    // STATUS.MBIST_SEGS, read back to back after each write
    words = reset_words;
    for (int step = 0; step < 24; step++) begin
      case (step)
        0: begin words.cfg = mb_cfg_word(1, 0, 512); name = "memory 0 of 4096 words"; end
        1: begin words.cfg = mb_cfg_word(15, 0, 512); name = "four memories of 4096 words"; end
        2: begin words.cfg = mb_cfg_word(15, 0, 256); name = "64 segments saturate"; end
        3: begin words.cfg = mb_cfg_word(15, 0, 1); name = "16384 segments saturate"; end
        4: begin words.cfg = mb_cfg_word(15, 0, 0); name = "SEG_WORDS 0"; end
        5: begin words.cfg = mb_cfg_word(15, 0, 384); name = "SEG_WORDS 384"; end
        6: begin words.cfg = mb_cfg_word(15, 0, 8192 - 1); name = "SEG_WORDS 8191"; end
        7: begin words.cfg = mb_cfg_word(15, 0, 4096); name = "SEG_WORDS 4096"; end
        8: begin words.cfg = mb_cfg_word(0, 0, 0); name = "every EN clear, SEG_WORDS 0"; end
        9: begin words.cfg = mb_cfg_word(0, 1, 1); name = "every EN clear"; end
        10: begin words.cfg = mb_cfg_word(5, 0, 128); name = "memories 0 and 2"; end
        11: begin words.mem[2] = mb_mem_word(0, 32, 1, 0); name = "WORDS 0 adds no segment"; end
        12: begin words.mem[0] = mb_mem_word(1000, 8, 2, 1); name = "WORDS 1000"; end
        13: begin words.mem[2] = mb_mem_word(8191, 0, 0, 3); name = "WORDS 8191 of an enabled memory"; end
        14: begin words.cfg = mb_cfg_word(1, 0, 128); name = "memory 2 disabled"; end
        15: begin words.mem[1] = mb_mem_word(129, 32, 1, 0); words.cfg = mb_cfg_word(2, 0, 128); name = "WORDS 129"; end
        16: begin words.mem[1] = mb_mem_word(4097, 32, 1, 0); name = "WORDS 4097 counted"; end
        17: begin words.cfg = mb_cfg_word(11, 0, 2048); words.mem[3] = mb_mem_word(1, 1, 1, 0); name = "three memories"; end
        18: begin words.cfg = mb_cfg_word(15, 0, 128); words.mem[2] = mb_mem_word(4096, 32, 1, 0);
                  name = "74 segments saturate"; end
        19: begin words.mem[0] = mb_mem_word(4096, 32, 1, 0); name = "memory 0 of 4096 words again"; end
        20: begin words.cfg = mb_cfg_word(8, 0, 1); words.mem[3] = mb_mem_word(63, 32, 1, 0); name = "63 segments"; end
        21: begin words.mem[3] = mb_mem_word(62, 32, 1, 0); name = "62 segments"; end
        22: begin words.march = 32'h0; words.elem[0] = 32'h0; name = "program fields do not count"; end
        default: begin words = reset_words; name = "reset values"; end
      endcase
      for (int unsigned n = 0; n < 14; n++) begin
        u_apb.transfer(1'b1, mb_reg_addr(n), mb_word_at(words, n), 4'hF, 0, value, error);
        check(!error, $sformatf("SEGS %s: write of 0x%03h", name, mb_reg_addr(n)));
      end
      write_done = u_apb.done_edge;
      u_apb.transfer(1'b0, A_STATUS, '0, 4'h0, 0, status, error);
      check_eq(u_apb.setup_edge, write_done + 1, $sformatf("SEGS %s: read set up after the write", name));
      segs_seen = status[26:21];
      check_eq(segs_seen, mb_segs_field(words), $sformatf("SEGS %s: STATUS.MBIST_SEGS", name));
    end

    // a write that changes the count, then a read in the next cycle
    words = reset_words;
    words.cfg = mb_cfg_word(15, 0, 512);
    mb_write_words(words);
    for (int n = 0; n < 6; n++) begin
      words.cfg = n % 2 == 0 ? mb_cfg_word(15, 0, 4096) : mb_cfg_word(15, 0, 512);
      u_apb.transfer(1'b1, A_CFG_MBIST, words.cfg, 4'hF, 0, value, error);
      write_done = u_apb.done_edge;
      u_apb.transfer(1'b0, A_STATUS, '0, 4'h0, 0, status, error);
      check_eq(u_apb.setup_edge, write_done + 1, "SEGS toggle: read set up after the write");
      check_eq(status[26:21], mb_segs_field(words), $sformatf("SEGS toggle %0d: after CFG_MBIST", n));
      words.mem[3] = n % 4 < 2 ? mb_mem_word(1, 32, 1, 0) : mb_mem_word(4096, 32, 1, 0);
      u_apb.transfer(1'b1, mb_mem_addr(3), words.mem[3], 4'hF, 0, value, error);
      write_done = u_apb.done_edge;
      u_apb.transfer(1'b0, A_STATUS, '0, 4'h0, 0, status, error);
      check_eq(u_apb.setup_edge, write_done + 1, "SEGS toggle: read set up after the write");
      check_eq(status[26:21], mb_segs_field(words), $sformatf("SEGS toggle %0d: after MBIST_MEM3", n));
    end

    // writes refused while a session runs, status readable
    otp_synthetic(cfg.otp_base, 61);
    apply_cfg(cfg);
    words = reset_words;
    mb_write_words(words);
    reg_write(A_IRQ_EN, 32'h1);
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    check(!error, "RUN refused");
    wait_accept(done_edge, 10000);
    repeat (30) @(posedge clk_sys);
    for (int unsigned n = 0; n < 14; n++) begin
      u_apb.write(mb_reg_addr(n), ~mb_word_at(words, n), error);
      check(error, $sformatf("write of 0x%03h while busy refused", mb_reg_addr(n)));
    end
    for (int unsigned n = 14; n < 17; n++) begin
      u_apb.read(mb_reg_addr(n), value, error);
      check(!error, $sformatf("read of 0x%03h while busy", mb_reg_addr(n)));
    end
    reg_read(A_STATUS, status);
    check(status[ST_BUSY], "session still busy after the refused writes");
    wait_done(longint'(predict(cfg, 2)) + 1000);
    u_mon.disarm();
    for (int unsigned n = 0; n < 14; n++) begin
      reg_read(mb_reg_addr(n), value);
      check_eq(value, mb_word_at(words, n), $sformatf("0x%03h unchanged by the refused write", mb_reg_addr(n)));
    end
    check_cycles(longint'(predict(cfg, 2)), "session with refused memory test writes");
  endtask

  // the same registers through the register network
  task automatic t_mbist_net();
    session_cfg_t cfg;
    mbist_words_t reset_words;
    mbist_words_t words;
    logic [31:0] value;
    logic [31:0] pattern;
    logic [31:0] writable;
    logic error;
    cfg = default_cfg();
    start_test(cfg);
    net_start();
    reset_words = mb_reset_words();

    // session control segment: network write, APB read, and the other way round
    for (int unsigned n = 0; n < 14; n++) begin
      writable = n == 0 ? MB_CFG_WRITABLE : n <= 4 ? MB_MEM_WRITABLE : n == 5 ? MB_MARCH_WRITABLE
          : MB_ELEM_WRITABLE;
      pattern = xorshift(x_state);
      net_read(0, mb_reg_addr(n), value, error);
      check(!error, $sformatf("network read of 0x%03h", mb_reg_addr(n)));
      check_eq(value, mb_word_at(reset_words, n), $sformatf("network reset value of 0x%03h", mb_reg_addr(n)));
      net_write(0, mb_reg_addr(n), pattern, error);
      check(!error, $sformatf("network write of 0x%03h", mb_reg_addr(n)));
      reg_read(mb_reg_addr(n), value);
      check_eq(value, pattern & writable, $sformatf("APB read after a network write of 0x%03h", mb_reg_addr(n)));
      reg_write(mb_reg_addr(n), ~pattern);
      net_read(0, mb_reg_addr(n), value, error);
      check(!error, $sformatf("network read back of 0x%03h", mb_reg_addr(n)));
      check_eq(value, ~pattern & writable, $sformatf("network read after an APB write of 0x%03h", mb_reg_addr(n)));
    end

    // status segment, read-only
    for (int unsigned n = 14; n < 17; n++) begin
      net_read(1, mb_reg_addr(n), value, error);
      check(!error, $sformatf("network read of 0x%03h", mb_reg_addr(n)));
      check_eq(value, 0, $sformatf("network read of 0x%03h after reset", mb_reg_addr(n)));
      net_write(1, mb_reg_addr(n), 32'hFFFF_FFFF, error);
      check(error, $sformatf("network write to read-only 0x%03h refused", mb_reg_addr(n)));
    end
    words = reset_words;
    words.cfg = mb_cfg_word(13, 0, 512);
    words.mem[3] = mb_mem_word(1000, 32, 1, 0);
    mb_write_words(words);
    net_read(1, A_STATUS, value, error);
    check(!error, "network read of STATUS");
    check_eq(value[26:21], mb_segs_field(words), "network read of STATUS.MBIST_SEGS");

    // addresses outside their segment
    net_read(1, A_CFG_MBIST, value, error);
    check(error, "CFG_MBIST through the status segment refused");
    net_read(0, A_MBIST_STATUS0, value, error);
    check(error, "MBIST_STATUS0 through the session control segment refused");
    net_write(3, A_MBIST_MARCH, 32'h1, error);
    check(error, "MBIST_MARCH through the capture and X segment refused");
    net_read(2, mb_elem_addr(0), value, error);
    check(error, "MBIST_ELEM0 through the diagnosis segment refused");
    net_read(0, 12'h0E4, value, error);
    check(error, "0x0E4 through the session control segment refused");
    reg_read(A_MBIST_MARCH, value);
    check_eq(value, words.march, "MBIST_MARCH unchanged by the refused network write");
    net_select(-1);
  endtask

  // configuration checks: a command on one configuration, aborted in its fetch when accepted
  task automatic mb_try(input session_cfg_t cfg, input mbist_words_t words, input int unsigned op,
                        input bit expect_refused, input string what);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    int unsigned requests;
    int unsigned slices;
    bit rule;
    slices = op == OP_RUN && cfg.mode == 1 ? cfg.slices : 1;
    rule = !cfg_valid(cfg, slices) || mbist_refused(cfg, words, op);
    check_eq(rule, expect_refused, {what, ": testbench rule"});
    mb_apply(cfg, words);
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    requests = u_qdev.requests;
    command(op, 3, error, done_edge);
    $display("mbist check: %s | op %0d session %08h capture %08h otp %08h qch %08h words %08h %08h %08h %08h %08h %08h %08h %08h %08h %08h %08h %08h %08h %08h | refused %0d expected %0d",
             what, op, session_word(cfg), capture_word(cfg), otp_word(cfg), qch_word(cfg), words.cfg, words.mem[0],
             words.mem[1], words.mem[2], words.mem[3], words.march, words.elem[0], words.elem[1], words.elem[2],
             words.elem[3], words.elem[4], words.elem[5], words.elem[6], words.elem[7], error, expect_refused);
    if (!expect_refused) begin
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
      if (value[ST_BUSY]) begin
        command(OP_ABORT, 0, error, done_edge);
        wait_done(5000);
        wait_ready(100);
      end
    end
  endtask

  // one enabled memory of 32 words in a slice of 2550 shift edges
  function automatic mbist_words_t mb_small_words();
    mbist_words_t words;
    words = mb_reset_words();
    words.cfg = mb_cfg_word(1, 0, 512);
    words.mem[0] = mb_mem_word(32, 32, 1, 0);
    return words;
  endfunction

  task automatic t_mbist_checks();
    session_cfg_t base;
    session_cfg_t cfg;
    mbist_words_t single;
    mbist_words_t words;
    int unsigned seg_refused[4];
    int unsigned seg_accepted[5];
    base = mb_session_cfg();
    start_test(base);
    otp_synthetic(base.otp_base, 62);
    single = mb_small_words();
    mb_try(base, single, OP_RUN, 0, "one memory of 32 words");

    // SEG_WORDS
    seg_refused = '{0, 4097, 384, 8191};
    seg_accepted = '{1, 4096, 256, 2, 8};
    foreach (seg_refused[n]) begin
      words = single; words.cfg = mb_cfg_word(1, 0, seg_refused[n]);
      mb_try(base, words, OP_RUN_SLICE, 1, $sformatf("SEG_WORDS %0d", seg_refused[n]));
    end
    foreach (seg_accepted[n]) begin
      words = single; words.cfg = mb_cfg_word(1, 0, seg_accepted[n]);
      mb_try(base, words, OP_RUN_SLICE, 0, $sformatf("SEG_WORDS %0d", seg_accepted[n]));
    end
    words = single; words.cfg = mb_cfg_word(1, 0, 3);
    mb_try(base, words, OP_RUN, 1, "SEG_WORDS 3");

    // descriptor fields of an enabled memory
    words = single; words.mem[0] = mb_mem_word(0, 32, 1, 0); mb_try(base, words, OP_RUN, 1, "WORDS 0");
    words = single; words.mem[0] = mb_mem_word(1, 32, 1, 0); mb_try(base, words, OP_RUN, 0, "WORDS 1");
    cfg = base; cfg.pats = 32;
    words = single; words.march = 1; words.elem[0] = mb_elem_word(0, 1, MB_W0);
    words.cfg = mb_cfg_word(1, 0, 4096); words.mem[0] = mb_mem_word(4097, 32, 1, 0);
    mb_try(cfg, words, OP_RUN_SLICE, 1, "WORDS 4097");
    words.mem[0] = mb_mem_word(4096, 32, 1, 0);
    mb_try(cfg, words, OP_RUN_SLICE, 0, "WORDS 4096");
    words.mem[0] = mb_mem_word(8191, 32, 1, 0);
    mb_try(cfg, words, OP_RUN_SLICE, 1, "WORDS 8191");
    words = single; words.mem[0] = mb_mem_word(32, 0, 1, 0); mb_try(base, words, OP_RUN, 1, "WIDTH 0");
    words = single; words.mem[0] = mb_mem_word(32, 1, 1, 0); mb_try(base, words, OP_RUN, 0, "WIDTH 1");
    words = single; words.mem[0] = mb_mem_word(32, 33, 1, 0); mb_try(base, words, OP_RUN, 1, "WIDTH 33");
    words = single; words.mem[0] = mb_mem_word(32, 63, 1, 0); mb_try(base, words, OP_RUN, 1, "WIDTH 63");
    words = single; words.mem[0] = mb_mem_word(32, 32, 2, 3); mb_try(base, words, OP_RUN, 0, "LATENCY 2 GROUP 3");
    words = single; words.mem[0] = mb_mem_word(32, 32, 0, 0); mb_try(base, words, OP_RUN, 1, "LATENCY 0");
    words = single; words.mem[0] = mb_mem_word(32, 32, 3, 0); mb_try(base, words, OP_RUN_SLICE, 1, "LATENCY 3");

    // a disabled memory's fields are not checked
    words = single; words.mem[1] = mb_mem_word(0, 0, 0, 0); words.mem[2] = mb_mem_word(4097, 33, 3, 0);
    words.mem[3] = mb_mem_word(8191, 63, 3, 3);
    mb_try(base, words, OP_RUN, 0, "invalid descriptors of disabled memories");
    words.cfg = mb_cfg_word(3, 0, 512);
    mb_try(base, words, OP_RUN, 1, "memory 1 enabled with WORDS 0");
    words.cfg = mb_cfg_word(5, 0, 512);
    mb_try(base, words, OP_RUN_SLICE, 1, "memory 2 enabled with WORDS 4097");

    // program length and element sizes
    words = single; words.march = 0; mb_try(base, words, OP_RUN, 1, "ELEMENTS 0");
    words = single; words.march = 1; words.elem[0] = mb_elem_word(0, 1, MB_W0);
    mb_try(base, words, OP_RUN, 0, "ELEMENTS 1");
    words = single; words.march = 8; words.elem[6] = mb_elem_word(0, 1, MB_R0);
    words.elem[7] = mb_elem_word(1, 2, MB_W1, MB_R1);
    mb_try(base, words, OP_RUN, 0, "ELEMENTS 8");
    words.march = 9; mb_try(base, words, OP_RUN, 1, "ELEMENTS 9");
    words.march = 15; mb_try(base, words, OP_RUN_SLICE, 1, "ELEMENTS 15");
    words.march = 32'h18; mb_try(base, words, OP_RUN, 0, "ELEMENTS 8 on a checkerboard");
    words = single; words.elem[5] = mb_elem_word(0, 0, MB_R0); mb_try(base, words, OP_RUN, 1, "OPS 0 in element 5");
    words = single; words.elem[5] = mb_elem_word(0, 4, MB_R0, MB_W1, MB_R1, MB_W0);
    mb_try(base, words, OP_RUN, 0, "OPS 4 in element 5");
    words.elem[5][6:4] = 5; mb_try(base, words, OP_RUN, 1, "OPS 5 in element 5");
    words.elem[5][6:4] = 7; mb_try(base, words, OP_RUN, 1, "OPS 7 in element 5");
    words = single; words.elem[6] = mb_elem_word(1, 7, MB_R1, MB_R0, MB_R1, MB_R0);
    words.elem[7] = mb_elem_word(0, 0, MB_R1);
    mb_try(base, words, OP_RUN, 0, "elements from ELEMENTS on are ignored");

    // reads against the last write
    words = single; words.elem[0] = mb_elem_word(0, 1, MB_R0); mb_try(base, words, OP_RUN, 1, "read before any write");
    words = single; words.march = 1; words.elem[0] = mb_elem_word(0, 4, MB_W0, MB_R0, MB_W1, MB_R1);
    mb_try(base, words, OP_RUN, 0, "one element w0 r0 w1 r1");
    words.elem[0] = mb_elem_word(0, 4, MB_W0, MB_R0, MB_W1, MB_R0);
    mb_try(base, words, OP_RUN, 1, "one element w0 r0 w1 r0");
    words = single; words.elem[5] = mb_elem_word(0, 1, MB_R1); mb_try(base, words, OP_RUN, 1, "last element r1 after w0");
    words = single; words.elem[5] = mb_elem_word(0, 1, MB_R0, MB_R1, MB_R1, MB_R1);
    mb_try(base, words, OP_RUN, 0, "operation fields from OPS on are ignored");
    words = single; words.elem[2] = mb_elem_word(0, 1, MB_R1);
    mb_try(base, words, OP_RUN_SLICE, 1, "shortened element 2 leaves element 3 reading the wrong value");

    // KEYON fit: 4998 operation edges in 2 slices of 17 x 147
    cfg = base; cfg.mode = 1; cfg.slices = 2; cfg.chain_len = 147;
    words = mb_reset_words();
    words.cfg = mb_cfg_word(11, 0, 512);
    words.mem[0] = mb_mem_word(100, 32, 1, 0);
    words.mem[1] = mb_mem_word(150, 16, 2, 1);
    words.mem[3] = mb_mem_word(249, 8, 2, 3);
    mb_try(cfg, words, OP_RUN, 0, "KEYON exact fit");
    words.mem[0] = mb_mem_word(100, 32, 2, 0);
    mb_try(cfg, words, OP_RUN, 1, "KEYON one operation edge short");
    cfg.slices = 3;
    mb_try(cfg, words, OP_RUN, 0, "KEYON one operation edge short, one slice more");

    // the specification's KEYON example: four 4096-word memories at latency 2
    cfg = default_cfg(); cfg.mode = 1; cfg.slices = 4;
    words = mb_reset_words(); words.cfg = mb_cfg_word(15, 0, 512);
    foreach (words.mem[m]) words.mem[m] = mb_mem_word(4096, 32, 2, m);
    mb_try(cfg, words, OP_RUN, 1, "KEYON 4 slices for 163852 edges");
    cfg.slices = 5;
    mb_try(cfg, words, OP_RUN, 0, "KEYON 5 slices for 163852 edges");

    // the KEYON rule holds for RUN in KEYON mode only
    cfg = base; cfg.mode = 1; cfg.slices = 1;
    words = mb_reset_words(); words.cfg = mb_cfg_word(1, 0, 128);
    mb_try(cfg, words, OP_RUN, 1, "KEYON of a 4096-word memory in one short slice");
    mb_try(cfg, words, OP_RUN_SLICE, 0, "RUN_SLICE of the same configuration");
    words.cfg = mb_cfg_word(1, 0, 1); words.mem[0] = mb_mem_word(64, 32, 1, 0);
    mb_try(cfg, words, OP_RUN, 0, "KEYON of 64 segments");
    mb_try(cfg, words, OP_RUN_SLICE, 1, "RUN_SLICE of 64 segments");
    cfg.mode = 0;
    mb_try(cfg, words, OP_RUN, 1, "SLICE mode RUN of 64 segments");

    // one-slice fit: 1350 operation edges in 225 x 6
    cfg = base; cfg.pats = 224; cfg.chain_len = 6;
    words = mb_reset_words(); words.cfg = mb_cfg_word(3, 0, 128);
    words.mem[0] = mb_mem_word(1000, 32, 1, 0);
    words.mem[1] = mb_mem_word(64, 32, 1, 2);
    mb_try(cfg, words, OP_RUN_SLICE, 0, "one-slice exact fit");
    mb_try(cfg, words, OP_RUN, 0, "one-slice exact fit, RUN in SLICE mode");
    words.mem[1] = mb_mem_word(64, 32, 2, 2);
    mb_try(cfg, words, OP_RUN_SLICE, 1, "one-slice fit one edge over");
    mb_try(cfg, words, OP_RUN, 1, "one-slice fit one edge over, RUN in SLICE mode");

    // the specification's one-slice examples and NSEG at 32 and 33
    cfg = default_cfg();
    words = mb_reset_words(); words.cfg = mb_cfg_word(15, 0, 512);
    mb_try(cfg, words, OP_RUN_SLICE, 0, "four 4096-word memories, SEG_WORDS 512");
    words.cfg = mb_cfg_word(15, 0, 256);
    mb_try(cfg, words, OP_RUN_SLICE, 1, "four 4096-word memories, SEG_WORDS 256");
    words.cfg = mb_cfg_word(15, 0, 4096);
    mb_try(cfg, words, OP_RUN_SLICE, 1, "four 4096-word memories, SEG_WORDS 4096");
    words.cfg = mb_cfg_word(7, 0, 256);
    words.mem[2] = mb_mem_word(1, 32, 1, 0);
    mb_try(cfg, words, OP_RUN, 1, "NSEG 33");
    mb_try(cfg, words, OP_RUN_SLICE, 1, "NSEG 33, RUN_SLICE");
    words.mem[1] = mb_mem_word(3840, 32, 1, 0);
    mb_try(cfg, words, OP_RUN, 0, "NSEG 32");
    mb_try(cfg, words, OP_RUN_SLICE, 0, "NSEG 32, RUN_SLICE");

    // every EN bit clear: nothing is checked
    words.cfg = mb_cfg_word(0, 1, 0);
    foreach (words.mem[m]) words.mem[m] = mb_mem_word(0, 0, 0, 0);
    words.march = 0;
    words.elem = '{default: mb_elem_word(0, 0, MB_R1)};
    mb_try(cfg, words, OP_RUN, 0, "every EN clear, every field invalid");
    mb_try(cfg, words, OP_RUN_SLICE, 0, "every EN clear, every field invalid, RUN_SLICE");
    cfg.mode = 1; cfg.slices = 32; cfg.pats = 16;
    mb_try(cfg, words, OP_RUN, 0, "every EN clear, every field invalid, KEYON");

    // an invalid session configuration is refused with the memory test on as well
    cfg = base; cfg.chain_len = 0;
    mb_try(cfg, single, OP_RUN, 1, "CHAIN_LEN 0 with the memory test on");
  endtask

  // wait states of a command write
  task automatic mb_answer(input int unsigned op, input bit expect_refused, output int waits, input string what);
    logic error;
    longint unsigned done_edge;
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    command(op, 2, error, done_edge);
    waits = int'(done_edge - u_apb.setup_edge) - 1;
    $display("%s: answered after %0d wait states, pslverr %b", what, waits, error);
    check_eq(error, expect_refused, {what, ": PSLVERR"});
    check(waits <= 16, $sformatf("%s: %0d wait states", what, waits));
    if (!error) begin
      command(OP_ABORT, 0, error, done_edge);
      wait_done(5000);
      wait_ready(100);
    end
  endtask

  task automatic t_mbist_answer();
    session_cfg_t cfg;
    session_cfg_t keyon;
    mbist_words_t off;
    mbist_words_t on;
    mbist_words_t refused;
    int waits_off;
    int waits_on;
    cfg = default_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 63);
    off = mb_reset_words();
    on = mb_reset_words();
    on.cfg = mb_cfg_word(15, 0, 512);
    keyon = cfg; keyon.mode = 1; keyon.slices = 5;
    foreach (on.mem[m]) on.mem[m] = mb_mem_word(4096, 32, 2, m);

    // accepted
    for (int op = OP_RUN; op <= OP_RUN_SLICE; op++) begin
      mb_apply(cfg, off);
      mb_answer(op, 0, waits_off, $sformatf("command %0d, memory test off", op));
      mb_apply(cfg, on);
      mb_answer(op, 0, waits_on, $sformatf("command %0d, memory test on", op));
      check_eq(waits_on, waits_off, $sformatf("command %0d accepted: wait states with and without the memory test", op));
    end
    mb_apply(keyon, off);
    mb_answer(OP_RUN, 0, waits_off, "KEYON RUN, memory test off");
    mb_apply(keyon, on);
    mb_answer(OP_RUN, 0, waits_on, "KEYON RUN, memory test on");
    check_eq(waits_on, waits_off, "KEYON RUN accepted: wait states with and without the memory test");

    // refused by a session rule, a memory test rule and a fit rule
    cfg.chain_len = 0;
    mb_apply(cfg, off);
    mb_answer(OP_RUN, 1, waits_off, "RUN at CHAIN_LEN 0, memory test off");
    cfg.chain_len = 150;
    refused = on; refused.mem[2] = mb_mem_word(0, 32, 1, 0);
    mb_apply(cfg, refused);
    mb_answer(OP_RUN, 1, waits_on, "RUN with WORDS 0");
    check_eq(waits_on, waits_off, "refused RUN: wait states of a memory test rule and a session rule");
    refused = on; refused.cfg = mb_cfg_word(15, 0, 4096);
    mb_apply(cfg, refused);
    mb_answer(OP_RUN_SLICE, 1, waits_on, "RUN_SLICE beyond the one-slice fit");
    check_eq(waits_on, waits_off, "refused RUN_SLICE: wait states of the fit rule and a session rule");
    keyon.slices = 4;
    mb_apply(keyon, on);
    mb_answer(OP_RUN, 1, waits_on, "KEYON RUN beyond the KEYON fit");
    check_eq(waits_on, waits_off, "refused KEYON RUN: wait states of the fit rule and a session rule");
    refused = on; refused.elem[3] = mb_elem_word(1, 2, MB_R1, MB_W1);
    mb_apply(cfg, refused);
    mb_answer(OP_RUN, 1, waits_on, "RUN of a program reading the wrong value");
    check_eq(waits_on, waits_off, "refused RUN: wait states of the read rule and a session rule");
  endtask

  // MBIST_STATUS2.SEGMENT right after an accepted RUN_SLICE of every slice index
  task automatic t_mbist_segments();
    session_cfg_t cfg;
    mbist_words_t words;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    int unsigned count;
    cfg = default_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 64);
    for (int variant = 0; variant < 4; variant++) begin
      words = mb_reset_words();
      case (variant)
        0: words.cfg = mb_cfg_word(15, 0, 512);
        1: begin
          words.cfg = mb_cfg_word(5, 0, 256);
          words.mem[0] = mb_mem_word(1000, 32, 1, 0);
          words.mem[2] = mb_mem_word(200, 32, 2, 0);
        end
        2: begin
          words.cfg = mb_cfg_word(9, 0, 256);
          words.mem[3] = mb_mem_word(1, 4, 1, 0);
        end
        default: begin
          words.cfg = mb_cfg_word(2, 0, 4096);
          words.mem[1] = mb_mem_word(7, 8, 1, 0);
        end
      endcase
      count = mb_segment_count(words);
      mb_apply(cfg, words);
      reg_read(A_STATUS, value);
      check_eq(value[26:21], count, $sformatf("NSEG %0d: STATUS.MBIST_SEGS", count));
      for (int unsigned index = 0; index < 32; index++) begin
        command(OP_RUN_SLICE, index, error, done_edge);
        check(!error, $sformatf("NSEG %0d: RUN_SLICE %0d refused", count, index));
        if (error) continue;
        reg_read(A_MBIST_STATUS2, value);
        check_eq(value[27:23], index % count, $sformatf("NSEG %0d: MBIST_STATUS2.SEGMENT after RUN_SLICE %0d", count,
                                                       index));
        check_eq(value[22:0], 0, $sformatf("NSEG %0d: MBIST_STATUS2 progress at the accept of slice %0d", count,
                                           index));
        command(OP_ABORT, 0, error, done_edge);
        wait_done(5000);
        wait_ready(100);
      end
    end

    // a KEYON session reports segment 0
    cfg.mode = 1;
    cfg.slices = 1;
    words.cfg = mb_cfg_word(2, 0, 1);
    mb_apply(cfg, words);
    command(OP_RUN, 9, error, done_edge);
    check(!error, "KEYON RUN refused");
    reg_read(A_MBIST_STATUS2, value);
    check_eq(value, 0, "MBIST_STATUS2 at the accept of a KEYON session");
    command(OP_ABORT, 0, error, done_edge);
    wait_done(5000);
  endtask

  // a one-slice session whose memory test fails, memory 3 with a stuck cell
  task automatic mb_failing_setup(output session_cfg_t cfg);
    mbist_cfg_t mbist;
    cfg = mb_session_cfg();
    mbist = default_mbist();
    mbist.enable = 4'b1000;
    mbist_write(mbist);
    mem_clear_faults();
    for (int m = 0; m < MEMORIES; m++) mem_fill(m, 32'h0);
    mem_add_fault(3, MF_STUCK, 5, 2, 0, 0, 0, 1);
  endtask

  task automatic mb_failing_session(input session_cfg_t cfg, input string what);
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    clear_irq();
    command(OP_RUN_SLICE, 1, error, done_edge);
    check(!error, {what, ": RUN_SLICE refused"});
    wait_done(longint'(predict(cfg, 1)) + 2000);
    reg_read(A_STATUS, value);
    check(value[ST_MBIST_FAIL], {what, ": STATUS.MBIST_FAIL after a stuck cell"});
    reg_read(A_MBIST_STATUS0, value);
    check(value[0], {what, ": MBIST_STATUS0.VALID after a stuck cell"});
    reg_read(A_MBIST_STATUS1, value);
    check(value != 0, {what, ": MBIST_STATUS1 after a stuck cell"});
    reg_read(A_MBIST_STATUS2, value);
    check(value[0], {what, ": MBIST_STATUS2.ISSUED"});
  endtask

  task automatic mb_expect_cleared(input string what);
    logic [31:0] value;
    reg_read(A_STATUS, value);
    check_eq(value[ST_MBIST_FAIL], 0, {what, ": STATUS.MBIST_FAIL"});
    reg_read(A_MBIST_STATUS0, value);
    check_eq(value, 0, {what, ": MBIST_STATUS0"});
    reg_read(A_MBIST_STATUS1, value);
    check_eq(value, 0, {what, ": MBIST_STATUS1"});
    reg_read(A_MBIST_STATUS2, value);
    check_eq(value[22:0], 0, {what, ": MBIST_STATUS2 progress"});
  endtask

  // CLEAR and accepted starts clear the memory test results, a refused command does not
  task automatic t_mbist_clear();
    session_cfg_t cfg;
    session_cfg_t refused;
    logic error;
    logic [31:0] kept_status[3];
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint seen;
    bit entered;
    ate_frame_t frame;
    cfg = mb_session_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 65);
    bus_arm();
    mb_failing_setup(cfg);

    // refused commands change nothing, CLEAR clears
    mb_failing_session(cfg, "CLEAR");
    reg_read(A_MBIST_STATUS0, kept_status[0]);
    reg_read(A_MBIST_STATUS1, kept_status[1]);
    reg_read(A_MBIST_STATUS2, kept_status[2]);
    refused = cfg;
    refused.chain_len = 0;
    apply_cfg(refused);
    command(OP_RUN, 0, error, done_edge);
    check(error, "RUN at CHAIN_LEN 0 refused");
    command(OP_RUN_SLICE, 0, error, done_edge);
    check(error, "RUN_SLICE at CHAIN_LEN 0 refused");
    apply_cfg(cfg);
    expect_status(1 << ST_MBIST_FAIL, 1 << ST_MBIST_FAIL, "refused commands: STATUS.MBIST_FAIL kept");
    for (int n = 0; n < 3; n++) begin
      reg_read(A_MBIST_STATUS0 + 12'(4 * n), value);
      check_eq(value, kept_status[n], $sformatf("refused commands: MBIST_STATUS%0d kept", n));
    end
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    mb_expect_cleared("CLEAR");

    // accepted starts, read at once and aborted in the fetch
    for (int variant = 0; variant < 3; variant++) begin
      mb_failing_session(cfg, $sformatf("start variant %0d", variant));
      if (variant == 2) reg_write(A_CFG_MBIST, 32'h0002_0000);
      command(variant == 1 ? OP_RUN : OP_RUN_SLICE, 4, error, done_edge);
      check(!error, $sformatf("start variant %0d: command refused", variant));
      mb_expect_cleared($sformatf("accepted %s%s", variant == 1 ? "RUN" : "RUN_SLICE",
                                  variant == 2 ? " without the memory test" : ""));
      reg_read(A_MBIST_STATUS2, value);
      if (variant == 0) check_eq(value[27:23], 0, "accepted RUN_SLICE 4: MBIST_STATUS2.SEGMENT of one segment");
      command(OP_ABORT, 0, error, done_edge);
      wait_done(5000);
      wait_ready(100);
      if (variant == 2) reg_write(A_CFG_MBIST, 32'h0002_0008);
    end

    // an accepted ATE start clears them, and the ATE session selects no memory
    mb_failing_session(cfg, "ATE start");
    frame = '{chain_len: 8, warmup: 0, k: 40, patterns: 2};
    ate_begin(frame_word(frame, 1, 0), "ATE start", entered);
    if (entered) begin
      mb_expect_cleared("accepted ATE start");
      edge0 = u_mon.edge_count;
      repeat (200) @(posedge clk_sys);
      command(OP_ABORT, 0, error, done_edge);
      ate_end(1, "ATE start");
      seen = first_selected(edge0 - 20, u_mon.edge_count - 1);
      check(seen < 0, $sformatf("ATE session: dom_mb_sel set at edge %0d", seen));
    end
  endtask

  // no select in functional mode, with the enables clear and in a diagnostic session
  task automatic t_mbist_idle();
    session_cfg_t cfg;
    mbist_cfg_t mbist;
    logic error;
    logic [31:0] value;
    logic [31:0] kept[4];
    longint unsigned done_edge;
    longint unsigned first_edge0;
    longint unsigned diag_edge0;
    longint unsigned start;
    longint seen;
    bit ok;
    need_case(ok);
    if (!ok) return;
    power_on();
    wait_ready(200);
    bus_arm();
    apply_case_regs();
    reg_write(A_IRQ_EN, 32'h7);
    cfg = random_cfg();
    mbist = default_mbist();
    mbist.enable = 4'b1000;
    mbist_write(mbist);
    mem_clear_faults();
    for (int m = 0; m < MEMORIES; m++) mem_fill(m, 32'h0);
    mem_add_fault(3, MF_STUCK, 9, 0, 0, 0, 0, 1);

    // functional mode with an enable set
    start = u_mon.edge_count;
    repeat (500) @(posedge clk_sys);
    seen = first_selected(start, u_mon.edge_count - 1);
    check(seen < 0, $sformatf("functional mode: dom_mb_sel set at edge %0d", seen));

    // the failing slice and its diagnostic session
    u_mon.arm();
    command(OP_RUN_SLICE, 2, error, done_edge);
    check(!error, "diagnosis: RUN_SLICE refused");
    wait_accept(first_edge0, 20000);
    do reg_read(A_STATUS, value); while (!value[18] && u_mon.edge_count - first_edge0 < 100000);
    check(value[18], "diagnosis: diagnostic session started");
    for (int n = 0; n < 3; n++) reg_read(A_MBIST_STATUS0 + 12'(4 * n), kept[n]);
    reg_read(A_STATUS, kept[3]);
    wait_accept(diag_edge0, 20000);
    do reg_read(A_STATUS, value); while ((value[ST_BUSY] || value[ST_DIAG_PENDING])
                                         && u_mon.edge_count - diag_edge0 < 200000);
    check(!value[ST_BUSY] && !value[ST_DIAG_PENDING], "diagnosis: sessions ended");
    u_mon.disarm();
    seen = first_selected(first_edge0, first_edge0 + K_ENTER + slice_length(cfg));
    check(seen >= 0, "diagnosis: the failing slice ran its memory test");
    check(kept[3][ST_MBIST_FAIL], "diagnosis: the failing slice failed its memory test");
    seen = first_selected(first_edge0 + K_ENTER + slice_length(cfg), u_mon.edge_count - 1);
    check(seen < 0, $sformatf("diagnostic session at edge %0d from its edge 0: dom_mb_sel set", seen -
                                                                                                 longint'(diag_edge0)));
    for (int n = 0; n < 3; n++) begin
      reg_read(A_MBIST_STATUS0 + 12'(4 * n), value);
      check_eq(value, kept[n], $sformatf("diagnosis: MBIST_STATUS%0d of the failing slice kept", n));
    end
    reg_read(A_STATUS, value);
    check_eq(value[26:20], kept[3][26:20], "diagnosis: STATUS.MBIST_FAIL and MBIST_SEGS kept");
    reg_read(A_DIAG, value);
    check(value[0] || value[1] || value[2], $sformatf("diagnosis: DIAG 0x%08h reports a result", value));

    // a session with every enable clear
    mbist.enable = 4'b0000;
    mbist_write(mbist);
    reg_write(A_CFG_DIAG, 32'h0);
    clear_irq();
    u_mon.arm();
    start = u_mon.edge_count;
    command(OP_RUN_SLICE, 2, error, done_edge);
    check(!error, "enables clear: RUN_SLICE refused");
    wait_done(longint'(predict(cfg, 1)) + 5000);
    u_mon.disarm();
    seen = first_selected(start, u_mon.edge_count - 1);
    check(seen < 0, $sformatf("enables clear: dom_mb_sel set at edge %0d", seen));
    reg_read(A_MBIST_STATUS2, value);
    check_eq(value, 0, "enables clear: MBIST_STATUS2");
  endtask

  // ends of a memory test: sources and aims of gen_random_case.py
  localparam int unsigned MB_END_ABORT = 0;
  localparam int unsigned MB_END_WAKE = 1;
  localparam int unsigned MB_END_RESET = 2;
  localparam int unsigned MB_END_WATCHDOG = 3;
  localparam int unsigned MB_AIM_COMPLETE = 3;
  localparam longint MB_ROW = 'h10000;
  localparam int unsigned MB_SESSION_RUN = 1;

  string mb_source_names[4] = '{"ABORT", "QACTIVE", "system reset", "watchdog"};
  string mb_aim_names[4] = '{"mid-element", "latency-2 read", "slice boundary", "after the last item"};

  // select and operation after each edge around x0, the falling edge before it first
  function automatic string bus_around(longint unsigned edge0, longint x0);
    string text;
    text = "";
    for (longint e = x0 - 3; e <= x0 + 1; e++)
      text = {text, $sformatf("%s%0d: %h%s/%h%s", e == x0 - 3 ? "" : ", ", e, sel_fall_at(edge0 + e),
                              bus_op_fall[edge0+e-bus_start] ? "op" : "", sel_at(edge0 + e),
                              bus_op_rise[edge0+e-bus_start] ? "op" : "")};
    return text;
  endfunction

  // selects clear outside the slices of a session, and no operation from the pulse of x0 on
  function automatic void mb_check_span(longint unsigned edge0, longint x0, longint last, string what);
    longint seen;
    seen = first_selected(edge0, edge0 + K_ENTER);
    check(seen < 0, $sformatf("%s: dom_mb_sel set at edge %0d, before the first slice load", what,
                              seen - longint'(edge0)));
    seen = -1;
    for (longint e = x0; e <= last; e++) begin
      if (sel_at(edge0 + e) !== 4'h0 || bus_busy_rise[edge0+e-bus_start] !== 1'b0
          || e > x0 && sel_fall_at(edge0 + e) !== 4'h0) begin
        seen = e;
        break;
      end
    end
    check(seen < 0, $sformatf("%s: memory bus not 0 at edge %0d, x0 %0d", what, seen, x0));

    // The value after edge x0 - 1 reaches the pulses of x0, whether they rise or fall, so it carries
    // no operation. The value of the falling edge before x0 - 1 belongs to a rising pulse at x0 - 1.
    for (longint e = x0 - 1; e <= x0 + 1; e++)
      check(bus_op_rise[edge0+e-bus_start] !== 1'b1 && bus_op_fall[edge0+e+1-bus_start] !== 1'b1,
            $sformatf("%s: operation on the bus after edge %0d, x0 %0d (%s)", what, e, x0, bus_around(edge0, x0)));
  endfunction

  // the session of the case's last run, then its ends
  task automatic t_random_mbist();
    session_cfg_t cfg;
    bit ok;
    int unsigned source;
    longint unsigned edge0;
    longint x0;
    need_case(ok);
    if (!ok) return;
    random_load({case_dir, "/random_mbist.txt"}, ok);
    if (!ok) return;
    load_mbist_case(case_dir);
    if (!mb_case_loaded) return;
    source = random_value("source");
    power_on();
    wait_ready(200);
    bus_arm();
    apply_case_regs();
    reg_write(A_IRQ_EN, 32'h7);
    cfg = mb_run_cfg(MB_SESSION_RUN);
    $display("%s: CMD 0x%03h, CFG_SESSION 0x%08h, CFG_CAPTURE 0x%08h, CFG_SHIFT 0x%0h, CFG_MBIST 0x%08h, ends by %s",
             test_name, mb_run_words[MB_SESSION_RUN][0], mb_run_words[MB_SESSION_RUN][1],
             mb_run_words[MB_SESSION_RUN][2], mb_run_words[MB_SESSION_RUN][3], mb_regs[MB_SESSION_RUN][A_CFG_MBIST],
             mb_source_names[source]);
    for (int run = 0; run < int'(mb_runs); run++) begin
      mb_case_session(run, $sformatf("%s run %0d", test_name, run));
      if (mb_value(run, "refused")) continue;
      edge0 = u_mon.edge0;
      x0 = longint'(mb_value(run, "x0"));
      mb_check_span(edge0, x0, longint'(mb_value(run, "predict")), $sformatf("%s run %0d", test_name, run));
    end
    for (int n = 0; n < int'(random_value("aims")); n++) mb_end(cfg, source, n);
  endtask

  task automatic mb_end(input session_cfg_t cfg, input int unsigned source, input int n);
    string what;
    logic error;
    logic [31:0] value;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint at;
    longint a;
    longint x0;
    longint natural;
    longint row;
    longint iso;
    longint r;
    longint e1;
    longint seen;
    int unsigned aim;
    int unsigned prior;
    int unsigned slices;
    logic [31:0] op_word;
    aim = random_value("aim", n);
    at = longint'(random_value("at", n));
    natural = longint'(random_value("natural"));
    slices = random_value("slices");
    what = $sformatf("%s, %s at %s (edge %0d)", test_name, mb_source_names[source], mb_aim_names[aim], at);
    op_word = mb_run_words[MB_SESSION_RUN][0];

    mb_run_setup(MB_SESSION_RUN);
    reg_write(A_CMD, cmd_word(OP_CLEAR, 0));
    reg_write(A_FAULT, 32'h3);
    clear_irq();
    expect_tp_slices(cfg, int'(mb_value(MB_SESSION_RUN, "first_slice")), slices);
    u_mon.arm();
    prior = u_qdev.accepted;
    command(op_word[3:0], op_word[12:8], error, done_edge);
    check(!error, {what, ": command refused"});
    random_accept(edge0, prior, 100000);
    case (source)
      MB_END_ABORT: begin
        wait_edge(edge0 + at - 3);
        u_apb.transfer(1'b1, A_CMD, cmd_word(OP_ABORT, 0), 4'hF, -2, value, error);
        check(!error, {what, ": ABORT refused"});
        a = longint'(u_apb.done_edge) - longint'(edge0);
      end
      MB_END_WAKE: begin
        wait_edge(edge0 + at - 1);
        u_qdev.set_active(1'b1);
      end
      MB_END_RESET: begin
        wait_edge(edge0 + at - 1);
        system_reset(5);
        r = longint'(u_mon.edge_count) + 1;
        e1 = r - 5;
        $display("%s: reset first sampled at edge %0d", what, e1 - longint'(edge0));
        check_eq(e1 - longint'(edge0), at, {what, ": reset placed"});
        wait_ready(400);
        u_mon.disarm();

        // outputs 0 from e1 + 2, registers at their reset values
        seen = -1;
        for (longint e = e1 + 2; e < longint'(u_mon.edge_count); e++)
          if (sel_at(e) !== 4'h0 || bus_busy_rise[e-bus_start] !== 1'b0 || e > e1 + 2 && sel_fall_at(e) !== 4'h0) begin
            seen = e - e1;
            break;
          end
        check(seen < 0, $sformatf("%s: memory bus not 0 at edge e1 + %0d", what, seen));
        for (int unsigned k = 0; k < 17; k++) begin
          reg_read(mb_reg_addr(k), value);
          check_eq(value, k < 14 ? mb_word_at(mb_reset_words(), k) : 32'h0, $sformatf("%s: 0x%03h after the reset", what,
                                                                                       mb_reg_addr(k)));
        end
        expect_status(32'h07F0_0000, 32'h0, {what, ": STATUS memory test bits after the reset"});
        apply_case_regs();
        reg_write(A_IRQ_EN, 32'h7);
        return;
      end
      default: begin
        // the shift counter is held, so only the watchdog ends the session
        wait_edge(edge0 + at);
        held_shift_count = 32'(u_dut.u_seq.shift_count);
        force u_dut.u_seq.shift_count = held_shift_count;
        wait_edge(edge0 + mb_value(MB_SESSION_RUN, "predict") + 4);
        release u_dut.u_seq.shift_count;
        a = longint'(mb_value(MB_SESSION_RUN, "predict")) + 1;
      end
    endcase
    wait_done(natural + cfg.reset_hold + 100000);
    u_mon.disarm();
    if (source == MB_END_WAKE) begin
      u_qdev.set_active(1'b0);
      a = longint'(u_mon.active_edge) - longint'(u_mon.edge0) + 1;
      if (a < 2) a = 2;
    end
    $display("%s: end taken at edge %0d", what, a);

    // the watchdog ends beyond the model's session
    if (source == MB_END_WATCHDOG) begin
      x0 = a + 2;
      check_cycles(x0 + K_EXIT_FIXED + cfg.reset_hold, what);
      mb_check_span(edge0, x0, x0 + K_EXIT_FIXED + cfg.reset_hold, what);
      expect_err(ERR_WATCHDOG, what);
      reg_read(A_MBIST_STATUS2, value);
      check(value[0], {what, ": MBIST_STATUS2.ISSUED"});
      if (aim == MB_AIM_COMPLETE) begin
        check_eq(value, mb_value(MB_SESSION_RUN, "status2"), {what, ": MBIST_STATUS2 of the whole memory test"});
        reg_read(A_MBIST_STATUS0, value);
        check_eq(value, mb_value(MB_SESSION_RUN, "status0"), {what, ": MBIST_STATUS0"});
        reg_read(A_STATUS, value);
        check_eq(value & ST_MBIST_MASK, mb_value(MB_SESSION_RUN, "status") << ST_MBIST_FAIL,
                 {what, ": STATUS.MBIST_FAIL and MBIST_SEGS"});
      end
      return;
    end

    row = n * MB_ROW + a;
    if (!random_has("x0", row)) begin
      fail($sformatf("%s: end edge %0d outside the model's rows", what, a));
      return;
    end
    x0 = longint'(random_value("x0", row));
    check_cycles(longint'(random_value("predict", row)), what);
    u_mon.verify_timeline(cfg, slices, x0, what);
    mb_check_span(edge0, x0, longint'(random_value("predict", row)), what);
    if (a + 2 < natural) begin
      iso = u_mon.find(u_mon.T_ISO, 1'b0, edge0 + 3) - longint'(edge0);
      $display("%s: x0 %0d, isolation released %0d cycles after the end", what, x0, iso - a);
      check(iso - a <= ABORT_LIMIT, {what, ": isolation released within the specification's 24 cycles"});
      check_eq(iso, x0 + EXIT_ISO_OFF, {what, ": isolation released at x0 + 11"});
    end
    reg_read(A_STATUS, value);
    check_eq(value & ST_MBIST_MASK, random_value("status", row) << ST_MBIST_FAIL, {what, ": STATUS.MBIST_FAIL and MBIST_SEGS"});
    check_eq(value[ST_ABORTED], a < natural, {what, ": STATUS.ABORTED"});
    reg_read(A_FAIL_MAP, value);
    check_eq(value, random_value("fail_map", row), {what, ": FAIL_MAP"});
    reg_read(A_MBIST_STATUS0, value);
    check_eq(value, random_value("status0", row), {what, ": MBIST_STATUS0"});
    reg_read(A_MBIST_STATUS1, value);
    check_eq(value, random_value("status1", row), {what, ": MBIST_STATUS1"});
    reg_read(A_MBIST_STATUS2, value);
    check_eq(value, random_value("status2", row), {what, ": MBIST_STATUS2"});
  endtask

  initial begin
    wait (test_go);
    if (name_has_prefix("random_mbist_") || test_name inside {"mbist_end_abort", "mbist_end_wake", "mbist_end_reset",
        "mbist_end_watchdog"}) begin
      test_claimed = 1;
      t_random_mbist();
      finish_test();
    end
  end

  `WTN_TEST(mbist_regs, t_mbist_regs())
  `WTN_TEST(mbist_net, t_mbist_net())
  `WTN_TEST(mbist_checks, t_mbist_checks())
  `WTN_TEST(mbist_answer, t_mbist_answer())
  `WTN_TEST(mbist_segments, t_mbist_segments())
  `WTN_TEST(mbist_clear, t_mbist_clear())
  `WTN_TEST(mbist_idle, t_mbist_idle())
