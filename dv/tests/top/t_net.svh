  localparam int unsigned SEG_BITS = 46;
  localparam int unsigned NET_GAP = 40;
  localparam logic [11:0] NET_NOP = A_ID;

  // segment word fields
  function automatic logic [45:0] seg_word(bit write, logic [11:0] addr, logic [31:0] data);
    return 46'(write) | (46'(addr) << 1) | (46'(data) << 13);
  endfunction

  function automatic int unsigned net_length(logic [3:0] open);
    return SIB_COUNT + SEG_BITS * $countones(open);
  endfunction

  // SIB update stages and segment state as the specification leaves them
  logic [3:0] net_open;
  logic [31:0] net_last_data[4];

  task automatic net_reset_state();
    net_open = '0;
    foreach (net_last_data[s]) net_last_data[s] = '0;
  endtask

  // one network scan with a marker behind the chain to check its length
  // (net_pause stops in Pause-DR, so the caller places the Update-DR)
  bit net_request;
  bit net_pause;
  logic [3:0] net_next;
  logic [45:0] net_in[4];
  logic [45:0] net_out[4];
  logic [3:0] net_captured;

  task automatic net_scan(input logic [3:0] next, input bit pause);
    wait (!net_request);
    net_next = next;
    net_pause = pause;
    net_request = 1;
    wait (!net_request);
  endtask

  initial begin
    forever begin
      wait (net_request);
      net_scan_body();
      net_request = 0;
    end
  end

  task automatic net_scan_body();
    logic [1023:0] data_in;
    logic [1023:0] data_out;
    logic [15:0] marker;
    int unsigned position;
    int unsigned length;
    length = net_length(net_open);
    marker = 16'(xorshift(x_state)) | 16'h8001;
    data_in = 1024'(marker);
    position = 16;
    for (int s = 0; s < 4; s++) begin
      data_in[position] = net_next[s];
      position++;
      if (net_open[s]) begin
        data_in[position+:SEG_BITS] = net_in[s];
        position += SEG_BITS;
      end
    end
    if (net_pause) u_jtag.scan_to_pause(1'b0, data_in, length + 16, data_out);
    else u_jtag.dr_scan(data_in, length + 16, data_out);
    check_eq(16'(data_out >> length), marker, $sformatf("network chain of %0d bits with SIBs 0x%0h open", length,
                                                        net_open));
    position = 0;
    for (int s = 0; s < 4; s++) begin
      net_captured[s] = data_out[position];
      position++;
      net_out[s] = '0;
      if (net_open[s]) begin
        net_out[s] = data_out[position+:SEG_BITS];
        position += SEG_BITS;
      end
    end
    check_eq(net_captured, net_open, "SIB capture equals the update stages");
    net_open = net_next;
  endtask

  // open exactly one SIB, or none for segment -1
  task automatic net_select(input int segment);
    logic [3:0] next;
    next = segment < 0 ? 4'h0 : 4'(1 << segment);
    if (net_open == next) return;
    foreach (net_in[s]) net_in[s] = seg_word(0, NET_NOP, 0);
    net_scan(next, 0);
    u_jtag.idle(NET_GAP);
    for (int s = 0; s < 4; s++)
      if (net_open[s]) net_last_data[s] = '0;
  endtask

  // accesses on one segment, each answered in the capture of the next scan
  // and the last one followed by a read of ID, which changes nothing
  bit seq_request;
  int seq_segment;
  logic [45:0] seq_words[$];
  logic [45:0] seq_answers[$];

  task automatic net_seq(input int segment);
    wait (!seq_request);
    seq_segment = segment;
    seq_request = 1;
    wait (!seq_request);
  endtask

  initial begin
    forever begin
      wait (seq_request);
      net_seq_body();
      seq_request = 0;
    end
  end

  task automatic net_seq_body();
    logic [45:0] word;
    logic [45:0] answer;
    int s;
    s = seq_segment;
    net_select(s);
    seq_answers.delete();
    for (int n = 0; n <= seq_words.size(); n++) begin
      foreach (net_in[k]) net_in[k] = seg_word(0, NET_NOP, 0);
      net_in[s] = n < seq_words.size() ? seq_words[n] : seg_word(0, NET_NOP, 0);
      net_scan(net_open, 0);
      u_jtag.idle(NET_GAP);
      if (n == 0) continue;
      word = seq_words[n-1];
      answer = net_out[s];
      seq_answers.push_back(answer);
      check_eq(answer[0], 0, $sformatf("segment %0d: captured WRITE", s));
      check_eq(answer[12:1], word[12:1], $sformatf("segment %0d: captured ADDR", s));
      if (word[0]) begin
        check_eq(answer[44:13], net_last_data[s], $sformatf("segment %0d: DATA kept by a write to 0x%03h", s,
                                                            word[12:1]));
      end else begin
        if (answer[45]) check_eq(answer[44:13], 0, $sformatf("segment %0d: DATA of a refused read of 0x%03h", s,
                                                             word[12:1]));
        net_last_data[s] = answer[44:13];
      end
    end
    net_last_data[s] = '0;
  endtask

  task automatic net_write(input int segment, input logic [11:0] addr, input logic [31:0] data, output logic error);
    seq_words = '{seg_word(1, addr, data)};
    net_seq(segment);
    error = seq_answers[0][45];
  endtask

  task automatic net_read(input int segment, input logic [11:0] addr, output logic [31:0] data, output logic error);
    seq_words = '{seg_word(0, addr, 0)};
    net_seq(segment);
    data = seq_answers[0][44:13];
    error = seq_answers[0][45];
  endtask

  task automatic net_start();
    jtag_ir(IR_IJTAG);
    net_reset_state();
  endtask

  // every SIB alone and together, the chain measured by its marker
  task automatic t_net_sibs();
    session_cfg_t cfg;
    logic [3:0] masks[$];
    cfg = default_cfg();
    start_test(cfg);
    net_start();
    masks = '{4'h0, 4'h1, 4'h0, 4'h2, 4'h0, 4'h4, 4'h0, 4'h8, 4'h0, 4'hF, 4'hF, 4'h0, 4'h5, 4'hA, 4'h3, 4'hC,
              4'h9, 4'h6, 4'h0};
    foreach (net_in[s]) net_in[s] = seg_word(0, NET_NOP, 0);
    foreach (masks[n]) begin
      net_scan(masks[n], 0);
      u_jtag.idle(4);
    end
    net_scan(4'h0, 0);
    check_eq(net_open, 0, "every SIB closed at the end");

    // Test-Logic-Reset closes every SIB
    net_scan(4'hF, 0);
    net_scan(4'hF, 0);
    u_jtag.reset_tms();
    net_start();
    net_scan(4'h0, 0);

    // other instructions leave the SIBs alone
    net_scan(4'h6, 0);
    jtag_ir(IR_BYPASS);
    jtag_ir(IR_IJTAG);
    net_scan(4'h0, 0);
  endtask

  typedef struct {
    int segment;
    logic [11:0] addr;
    logic [31:0] writable;
  } net_reg_t;

  // writes and reads on every segment against APB, refusals, and a session started from SIB0
  task automatic t_net_access();
    session_cfg_t cfg;
    net_reg_t writable[$];
    net_reg_t read_only[$];
    logic [11:0] outside[4][$];
    logic [11:0] tp_regs[2];
    logic [31:0] value;
    logic [31:0] prior;
    logic [31:0] pattern;
    logic [31:0] mask_before;
    logic error;
    bit with_model;
    longint unsigned done_edge;
    cfg = default_cfg();
    start_test(cfg);
    net_start();
    tp_regs = '{A_CFG_TP, A_ATE_TP};

    writable = '{
        '{0, A_CFG_SESSION, 32'hFF1F_FFF7},
        '{0, A_CFG_CAPTURE, 32'h003F_FFFF},
        '{0, A_CFG_QCH, 32'h80FF_FF0F},
        '{0, A_CFG_QTIMEOUT, 32'h00FF_FFFF},
        '{0, A_CFG_OTP_BASE, 32'hFFFF_FFFC},
        '{0, A_CFG_OTP, 32'h0000_FF0F},
        '{0, A_CFG_DIAG, 32'h1},
        '{1, A_IRQ_EN, 32'h7},
        '{2, A_DIAG_ROW, 32'hFF},
        '{3, A_CFG_CAPTURE, 32'h003F_FFFF},
        '{3, A_CFG_SHIFT, 32'h0000_000F},
        '{3, A_CFG_TP, 32'h0000_0001},
        '{3, A_ATE_TP, 32'hFFFF_FFFF},
        '{3, A_ATE_MASK + 12'h0, 32'hFFFF_FFFF},
        '{3, A_ATE_MASK + 12'h4, 32'hFFFF_FFFF},
        '{3, A_ATE_MASK + 12'h8, 32'hFFFF_FFFF},
        '{3, A_ATE_MASK + 12'hC, 32'hFFFF_FFFF},
        '{3, A_ATE_MASK + 12'h10, 32'hFFFF_FFFF}
    };
    read_only = '{
        '{1, A_STATUS, 0},
        '{1, A_PREDICT, 0},
        '{1, A_CYCLES, 0},
        '{1, A_FAIL_MAP, 0},
        '{1, A_ERR, 0},
        '{1, A_MISR_LO, 0},
        '{1, A_MISR_HI, 0},
        '{1, A_COMP_STATUS, 0},
        '{2, A_DIAG, 0},
        '{2, A_DIAG_DATA + 12'h0, 0},
        '{2, A_DIAG_DATA + 12'h4, 0},
        '{2, A_DIAG_DATA + 12'h8, 0},
        '{2, A_DIAG_DATA + 12'hC, 0},
        '{2, A_DIAG_DATA + 12'h10, 0},
        '{2, A_DIAG_OBS, 0}
    };

    // network write then APB read, APB write then network read
    foreach (writable[n]) begin
      pattern = xorshift(x_state);
      net_write(writable[n].segment, writable[n].addr, pattern, error);
      check(!error, $sformatf("SIB%0d: write to 0x%03h accepted", writable[n].segment, writable[n].addr));
      reg_read(writable[n].addr, value);
      check_eq(value, pattern & writable[n].writable, $sformatf("SIB%0d: APB read of 0x%03h after a network write",
                                                                writable[n].segment, writable[n].addr));
      pattern = xorshift(x_state);
      reg_write(writable[n].addr, pattern);
      net_read(writable[n].segment, writable[n].addr, value, error);
      check(!error, $sformatf("SIB%0d: read of 0x%03h accepted", writable[n].segment, writable[n].addr));
      check_eq(value, pattern & writable[n].writable, $sformatf("SIB%0d: network read of 0x%03h after an APB write",
                                                                writable[n].segment, writable[n].addr));
    end
    net_read(0, A_CMD, value, error);
    check(!error, "SIB0: read of CMD accepted");
    check_eq(value, 0, "SIB0: CMD reads 0");

    // read-only registers: equal reads, refused writes
    foreach (read_only[n]) begin
      reg_read(read_only[n].addr, prior);
      net_read(read_only[n].segment, read_only[n].addr, value, error);
      check(!error, $sformatf("SIB%0d: read of 0x%03h accepted", read_only[n].segment, read_only[n].addr));
      check_eq(value, prior, $sformatf("SIB%0d: network and APB read of 0x%03h", read_only[n].segment,
                                       read_only[n].addr));
      net_write(read_only[n].segment, read_only[n].addr, 32'hFFFF_FFFF, error);
      check(error, $sformatf("SIB%0d: write to read-only 0x%03h answers ERR", read_only[n].segment,
                             read_only[n].addr));
      reg_read(read_only[n].addr, value);
      check_eq(value, prior, $sformatf("SIB%0d: read-only 0x%03h unchanged", read_only[n].segment,
                                       read_only[n].addr));
    end

    // addresses outside each segment
    outside[0] = '{A_ID, A_STATUS, A_ATE_MASK, 12'h024, 12'h100};
    outside[1] = '{A_CMD, A_CFG_DIAG, 12'h058, A_DIAG_DATA, A_ATE_MASK};
    outside[2] = '{A_MISR_LO, A_STATUS, A_ATE_MASK, 12'h078, A_CFG_SESSION};
    outside[3] = '{A_CFG_SESSION, A_CFG_QCH, 12'h098, 12'h07C, A_DIAG_ROW};
    for (int s = 0; s < 4; s++) begin
      foreach (outside[s][n]) begin
        u_apb.read(outside[s][n], prior, error);
        net_write(s, outside[s][n], ~prior, error);
        check(error, $sformatf("SIB%0d: write to 0x%03h outside the segment answers ERR", s, outside[s][n]));
        u_apb.read(outside[s][n], value, error);
        check_eq(value, prior, $sformatf("SIB%0d: 0x%03h unchanged by a write outside the segment", s,
                                         outside[s][n]));
        net_read(s, outside[s][n], value, error);
        check(error, $sformatf("SIB%0d: read of 0x%03h outside the segment answers ERR", s, outside[s][n]));
      end
    end

    // CFG_SHIFT is reached through SIB3 alone
    foreach (outside[s]) begin
      if (s == 1 || s == 3) continue;
      u_apb.read(A_CFG_SHIFT, prior, error);
      net_write(s, A_CFG_SHIFT, ~prior, error);
      check(error, $sformatf("SIB%0d: write to CFG_SHIFT outside the segment answers ERR", s));
      u_apb.read(A_CFG_SHIFT, value, error);
      check_eq(value, prior, $sformatf("SIB%0d: CFG_SHIFT unchanged by a write outside the segment", s));
      net_read(s, A_CFG_SHIFT, value, error);
      check(error, $sformatf("SIB%0d: read of CFG_SHIFT outside the segment answers ERR", s));
    end

    // CFG_TP and ATE_TP through SIB3 alone, DIAG_OBS through SIB2 alone
    for (int s = 0; s < 4; s++) begin
      if (s == 3) continue;
      foreach (tp_regs[n]) begin
        u_apb.read(tp_regs[n], prior, error);
        net_write(s, tp_regs[n], ~prior, error);
        check(error, $sformatf("SIB%0d: write to 0x%03h outside the segment answers ERR", s, tp_regs[n]));
        u_apb.read(tp_regs[n], value, error);
        check_eq(value, prior, $sformatf("SIB%0d: 0x%03h unchanged by a write outside the segment", s, tp_regs[n]));
        net_read(s, tp_regs[n], value, error);
        check(error, $sformatf("SIB%0d: read of 0x%03h outside the segment answers ERR", s, tp_regs[n]));
      end
      if (s == 2) continue;
      net_read(s, A_DIAG_OBS, value, error);
      check(error, $sformatf("SIB%0d: read of DIAG_OBS outside the segment answers ERR", s));
    end
    reg_write(A_CFG_TP, 32'h0);
    reg_write(A_ATE_TP, 32'h0);

    // every segment in one transfer, taken in SIB order
    reg_write(A_ATE_MASK + 12'h4, 32'h0);
    foreach (net_in[s]) net_in[s] = seg_word(0, NET_NOP, 0);
    net_scan(4'hF, 0);
    u_jtag.idle(NET_GAP);
    pattern = xorshift(x_state);
    net_in[0] = seg_word(0, A_CFG_OTP_BASE, 0);
    net_in[1] = seg_word(1, A_IRQ_EN, 32'h5);
    net_in[2] = seg_word(1, A_DIAG_ROW, 32'h21);
    net_in[3] = seg_word(1, A_ATE_MASK + 12'h4, pattern);
    reg_write(A_CFG_OTP_BASE, 32'h0000_0400);
    net_scan(4'hF, 0);
    u_jtag.idle(NET_GAP);
    foreach (net_in[s]) net_in[s] = seg_word(0, NET_NOP, 0);
    net_scan(4'h0, 0);
    u_jtag.idle(NET_GAP);
    check_eq(net_out[0][45], 0, "four segments: SIB0 read accepted");
    check_eq(net_out[0][44:13], 32'h400, "four segments: SIB0 read of CFG_OTP_BASE");
    for (int s = 1; s < 4; s++) check_eq(net_out[s][45], 0, $sformatf("four segments: SIB%0d write accepted", s));
    check_eq(net_out[1][44:13], 0, "four segments: SIB1 DATA kept by its write");
    reg_read(A_IRQ_EN, value);
    check_eq(value, 5, "four segments: IRQ_EN");
    reg_read(A_DIAG_ROW, value);
    check_eq(value, 32'h21, "four segments: DIAG_ROW");
    reg_read(A_ATE_MASK + 12'h4, value);
    check_eq(value, pattern, "four segments: ATE_MASK1");
    reg_write(A_IRQ_EN, 32'h1);
    net_reset_state();

    // RUN_SLICE through SIB0, then refusals from both sides while it runs
    prepare_records(cfg, with_model);
    reg_read(A_ATE_MASK, mask_before);
    clear_irq();
    u_mon.arm();
    net_write(0, A_CMD, cmd_word(OP_RUN_SLICE, 7), error);
    check(!error, "SIB0: RUN_SLICE 7 accepted");
    reg_read(A_STATUS, value);
    check(value[ST_BUSY], $sformatf("STATUS 0x%08h: BUSY after the network command", value));
    command(OP_RUN_SLICE, 3, error, done_edge);
    check(error, "APB RUN_SLICE refused while the network session runs");
    command(OP_CLEAR, 0, error, done_edge);
    check(error, "APB CLEAR refused while the network session runs");
    net_write(0, A_CMD, cmd_word(OP_RUN, 0), error);
    check(error, "SIB0: RUN answers ERR while the session runs");
    net_write(0, A_CFG_SESSION, 32'h0104_0010, error);
    check(error, "SIB0: CFG_SESSION write while busy answers ERR");
    net_write(3, A_ATE_MASK, 32'h1, error);
    check(error, "SIB3: ATE_MASK0 write while busy answers ERR");
    net_write(3, A_CFG_CAPTURE, 32'h1111, error);
    check(error, "SIB3: CFG_CAPTURE write while busy answers ERR");
    net_write(3, A_CFG_SHIFT, 32'h5, error);
    check(error, "SIB3: CFG_SHIFT write while busy answers ERR");
    net_write(3, A_CFG_TP, 32'h1, error);
    check(error, "SIB3: CFG_TP write while busy answers ERR");
    net_write(3, A_ATE_TP, 32'h1, error);
    check(error, "SIB3: ATE_TP write while busy answers ERR");
    net_read(2, A_DIAG_DATA, value, error);
    check(error, "SIB2: DIAG_DATA0 read while busy answers ERR");
    net_read(2, A_DIAG_OBS, value, error);
    check(error, "SIB2: DIAG_OBS read while busy answers ERR");
    reg_read(A_CFG_SESSION, value);
    check_eq(value, session_word(cfg), "CFG_SESSION unchanged by the refused write");
    reg_read(A_CFG_CAPTURE, value);
    check_eq(value, capture_word(cfg), "CFG_CAPTURE unchanged by the refused write");
    reg_read(A_ATE_MASK, value);
    check_eq(value, mask_before, "ATE_MASK0 unchanged by the refused write");
    reg_read(A_CFG_SHIFT, value);
    check_eq(value, cfg.phase, "CFG_SHIFT unchanged by the refused write");
    reg_read(A_CFG_TP, value);
    check_eq(value, 0, "CFG_TP unchanged by the refused write");
    reg_read(A_ATE_TP, value);
    check_eq(value, 0, "ATE_TP unchanged by the refused write");
    wait_done(longint'(predict(cfg, 1)) + 100000);
    u_mon.disarm();
    check_cycles(longint'(predict(cfg, 1)), "network RUN_SLICE 7");
    u_mon.verify_timeline(cfg, 1, K_ENTER + longint'(slice_length(cfg)), "network RUN_SLICE 7");
    if (with_model) begin
      check_model_slice(cfg, 7, 1, "network RUN_SLICE 7");
      expect_status((1 << ST_PASS) | (1 << ST_FAIL) | (1 << ST_DONE) | (31 << 12), (1 << ST_PASS) | (1 << ST_DONE)
                    | (7 << 12), "network RUN_SLICE 7");
      net_read(1, A_MISR_LO, value, error);
      check_eq(value, model_signature[7][31:0], "SIB1: MISR_LO vs model");
      net_read(1, A_MISR_HI, value, error);
      check_eq(value, model_signature[7][63:32], "SIB1: MISR_HI vs model");
    end
    reg_read(A_STATUS, prior);
    net_read(1, A_STATUS, value, error);
    check_eq(value, prior, "SIB1: STATUS after the session vs APB");
    net_read(1, A_PREDICT, value, error);
    check_eq(value, predict(cfg, 1), "SIB1: PREDICT after the session");
    net_read(1, A_CYCLES, value, error);
    check_eq(value, predict(cfg, 1), "SIB1: CYCLES after the session");
    net_write(0, A_CMD, cmd_word(OP_CLEAR, 0), error);
    check(!error, "SIB0: CLEAR accepted when idle");
    reg_read(A_STATUS, value);
    check_eq(value & 32'h1F, 0, "STATUS DONE and PASS cleared by the network CLEAR");
  endtask

  // the capture buffer through SIB2 against the model and APB after a diagnostic session
  task automatic t_net_diag_read();
    session_cfg_t cfg;
    bit ok;
    logic [31:0] value;
    logic [31:0] apb_value;
    logic [159:0] expected;
    logic error;
    int unsigned rows[$];
    int unsigned row;
    cfg = diag_cfg();
    start_test(cfg);
    diag_case("case", cfg, ok);
    if (!ok) return;
    defect_hits = 0;
    defect_stuck = 1;
    diag_cycle(cfg, OP_RUN_SLICE, 7, 1, 7, "stuck-at");
    defect_stuck = 0;
    check(defect_hits > 0, "stuck-at: defect excited");
    check(model_diag[0], "stuck-at: the model locates the defect");

    net_start();
    net_read(2, A_DIAG, value, error);
    check(!error, "SIB2: DIAG read accepted");
    check_eq(value, model_diag, "SIB2: DIAG vs model");

    rows = '{0, 1, 2, 3, 149, 148, 150, 255};
    repeat (6) rows.push_back(xorshift(x_state) % cfg.chain_len);
    foreach (rows[n]) begin
      row = rows[n];
      expected = model_diag_row.exists(row) && row < cfg.chain_len ? model_diag_row[row] : '0;
      if (!model_diag_row.exists(row) && row < cfg.chain_len) fail($sformatf("model has no row %0d", row));

      // the network sets the row on even passes, APB on odd ones
      if (n % 2 == 0) begin
        seq_words = '{seg_word(1, A_DIAG_ROW, row)};
      end else begin
        reg_write(A_DIAG_ROW, row);
        seq_words = '{};
      end
      for (int k = 0; k < 5; k++) seq_words.push_back(seg_word(0, A_DIAG_DATA + 12'(4 * k), 0));
      seq_words.push_back(seg_word(0, A_DIAG_ROW, 0));
      net_seq(2);
      for (int k = 0; k < seq_answers.size(); k++)
        check_eq(seq_answers[k][45], 0, $sformatf("row %0d: access %0d of SIB2 accepted", row, k));
      check_eq(seq_answers[seq_answers.size()-1][44:13], row, $sformatf("row %0d: SIB2 read of DIAG_ROW", row));
      reg_read(A_DIAG_ROW, value);
      check_eq(value, row, $sformatf("row %0d: APB read of DIAG_ROW", row));
      for (int k = 0; k < 5; k++) begin
        value = seq_answers[k+(n%2==0 ? 1 : 0)][44:13];
        check_eq(value, expected[32*k+:32], $sformatf("row %0d: SIB2 DIAG_DATA%0d vs model", row, k));
        reg_read(A_DIAG_DATA + 12'(4 * k), apb_value);
        check_eq(apb_value, value, $sformatf("row %0d: DIAG_DATA%0d through SIB2 vs APB", row, k));
      end
    end
    $display("net_diag_read: %0d rows read through SIB2", rows.size());
  endtask

  // one scan in Pause-DR, then its Update-DR with an APB transfer started
  // offset clk_sys edges after the edge entering Exit2-DR
  realtime meet_update;
  task automatic meet_at(input int offset, input logic [11:0] addr, input bit write, input logic [31:0] data,
                         output logic [31:0] rdata, output logic error);
    longint unsigned edges;
    net_scan(net_open, 1);
    edges = u_jtag.tck_edges;
    fork
      u_jtag.pause_to_idle();
      begin
        wait (u_jtag.tck_edges != edges);
        repeat (offset) @(posedge clk_sys);
        u_apb.transfer(write, addr, data, 4'hF, -2, rdata, error);
      end
    join
    meet_update = u_jtag.update_dr_time + 2 * TCK_HALF;
  endtask

  function automatic int meet_offset();
    return int'($floor((u_apb.done_time - meet_update) / SYS_PERIOD));
  endfunction

  // APB and the network on one register, and commands from both sides
  task automatic t_net_meet();
    session_cfg_t cfg;
    logic [31:0] old_value;
    logic [31:0] net_value;
    logic [31:0] apb_value;
    logic [31:0] value;
    logic error;
    int offsets[$];
    int refused[$];
    int offset;
    int lowest;
    int highest;
    int first_apb;
    int last_net;
    int max_wait;
    int wins[2];
    int unsigned requests;
    logic [31:0] status;
    cfg = short_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 63);
    net_start();
    for (int d = 0; d <= 48; d++) offsets.push_back(d);
    for (int d = 104; d <= 110; d++) offsets.push_back(d);

    // write against write on ATE_MASK0
    net_select(3);
    first_apb = 1000;
    last_net = -1000;
    foreach (offsets[n]) begin
      old_value = xorshift(x_state);
      net_value = xorshift(x_state);
      apb_value = xorshift(x_state);
      reg_write(A_ATE_MASK, old_value);
      net_in[3] = seg_word(1, A_ATE_MASK, net_value);
      meet_at(offsets[n], A_ATE_MASK, 1, apb_value, value, error);
      offset = meet_offset();
      if (n == 0) lowest = offset;
      highest = offset;
      check(!error, $sformatf("write meeting at %0d: APB write accepted", offset));
      check_eq(u_apb.done_edge - u_apb.setup_edge, 1, $sformatf("write meeting at %0d: APB write not delayed",
                                                                offset));
      u_jtag.idle(NET_GAP);
      net_in[3] = seg_word(0, NET_NOP, 0);
      net_scan(net_open, 0);
      u_jtag.idle(NET_GAP);
      check_eq(net_out[3][45], 0, $sformatf("write meeting at %0d: network write accepted", offset));
      reg_read(A_ATE_MASK, value);
      check(value == net_value || value == apb_value, $sformatf(
            "write meeting at %0d: ATE_MASK0 0x%08h is neither write (network 0x%08h, APB 0x%08h)", offset, value,
            net_value, apb_value));
      if (u_apb.done_time < meet_update)
        check_eq(value, net_value, $sformatf("APB write at %0d before the update: network value remains", offset));
      if (offset > 24 * 4)
        check_eq(value, apb_value, $sformatf("APB write at %0d after the answer: APB value remains", offset));
      if (value == apb_value && offset < first_apb) first_apb = offset;
      if (value == net_value && offset > last_net) last_net = offset;
    end
    $display("net_meet: write vs write at offsets %0d to %0d, APB value first kept at %0d, network value last kept at %0d",
             lowest, highest, first_apb, last_net);

    // network read against APB write
    first_apb = 1000;
    last_net = -1000;
    for (int n = 0; n <= 40; n++) begin
      old_value = xorshift(x_state);
      apb_value = ~old_value;
      reg_write(A_ATE_MASK, old_value);
      net_in[3] = seg_word(0, A_ATE_MASK, 0);
      meet_at(n, A_ATE_MASK, 1, apb_value, value, error);
      offset = meet_offset();
      u_jtag.idle(NET_GAP);
      net_in[3] = seg_word(0, NET_NOP, 0);
      net_scan(net_open, 0);
      u_jtag.idle(NET_GAP);
      value = net_out[3][44:13];
      check_eq(net_out[3][45], 0, $sformatf("read meeting at %0d: network read accepted", offset));
      check(value == old_value || value == apb_value, $sformatf(
            "read meeting at %0d: network read 0x%08h is neither value (old 0x%08h, APB 0x%08h)", offset, value,
            old_value, apb_value));
      if (u_apb.done_time < meet_update)
        check_eq(value, apb_value, $sformatf("APB write at %0d before the update: read returns it", offset));
      if (value == old_value && offset < first_apb) first_apb = offset;
      if (value == apb_value && offset > last_net) last_net = offset;
    end
    $display("net_meet: read vs write, old value first read at %0d, APB value last read at %0d", first_apb, last_net);

    // RUN_SLICE from both sides: exactly one runs
    net_select(0);
    max_wait = 0;
    wins = '{0, 0};
    for (int n = 0; n <= 40; n++) begin
      requests = u_qdev.requests;
      net_in[0] = seg_word(1, A_CMD, cmd_word(OP_RUN_SLICE, 0));
      meet_at(n, A_CMD, 1, cmd_word(OP_RUN_SLICE, 1), value, error);
      offset = meet_offset();
      if (int'(u_apb.done_edge - u_apb.setup_edge) > max_wait) max_wait = u_apb.done_edge - u_apb.setup_edge;
      check(u_apb.done_edge - u_apb.setup_edge <= 33, $sformatf("command meeting at %0d: APB wait %0d cycles",
                                                                offset, u_apb.done_edge - u_apb.setup_edge));
      u_jtag.idle(NET_GAP);
      net_in[0] = seg_word(0, NET_NOP, 0);
      net_scan(net_open, 0);
      u_jtag.idle(NET_GAP);
      check(error != net_out[0][45], $sformatf("command meeting at %0d: APB refused %0b, network ERR %0b", offset,
                                               error, net_out[0][45]));
      if (u_apb.done_time < meet_update) check(!error, $sformatf("command meeting at %0d: APB first, so APB wins", offset));
      wins[error ? 1 : 0]++;
      wait_idle(20000);
      check_eq(u_qdev.requests, requests + 1, $sformatf("command meeting at %0d: one quiesce", offset));
      reg_read(A_STATUS, status);
      check_eq(status[16:12], error ? 0 : 1, $sformatf("command meeting at %0d: slice of the winner", offset));
    end
    $display("net_meet: RUN_SLICE from both sides, APB won %0d, network won %0d, longest APB wait %0d cycles",
             wins[0], wins[1], max_wait);

    // CLEAR from the network against APB configuration writes
    wins = '{0, 0};
    for (int n = 0; n <= 24; n++) begin
      old_value = 32'h0001_0000 + n;
      reg_write(A_CFG_QTIMEOUT, old_value);
      net_in[0] = seg_word(1, A_CMD, cmd_word(OP_CLEAR, 0));
      meet_at(n, A_CFG_QTIMEOUT, 1, old_value + 32'h100, value, error);
      offset = meet_offset();
      u_jtag.idle(NET_GAP);
      net_in[0] = seg_word(0, NET_NOP, 0);
      net_scan(net_open, 0);
      u_jtag.idle(NET_GAP);
      check_eq(net_out[0][45], 0, $sformatf("CLEAR meeting at %0d: CLEAR accepted", offset));
      reg_read(A_CFG_QTIMEOUT, value);
      check_eq(value, error ? old_value : old_value + 32'h100, $sformatf(
               "CLEAR meeting at %0d: CFG_QTIMEOUT after a write with pslverr %0b", offset, error));
      if (u_apb.done_time < meet_update) check(!error, $sformatf("CFG write at %0d before the update accepted", offset));
      if (error) refused.push_back(offset);
      wins[error ? 1 : 0]++;
    end
    $display("net_meet: CFG_QTIMEOUT writes around a network CLEAR, %0d accepted, %0d refused at offsets %p", wins[0],
             wins[1], refused);
  endtask

  // chain closed after a JTAG reset, and every segment captures 0 the first time
  task automatic net_after_reset(input string what);
    net_start();
    foreach (net_in[s]) net_in[s] = seg_word(0, NET_NOP, 0);
    net_scan(4'h0, 0);
    net_scan(4'hF, 0);
    net_scan(4'hF, 0);
    for (int s = 0; s < 4; s++) check_eq(net_out[s], 0, $sformatf("%s: segment %0d captures 0", what, s));
    net_scan(4'h0, 0);
    u_jtag.idle(NET_GAP);
    net_reset_state();
  endtask

  // trst_n and Test-Logic-Reset around network transfers, and power-up with tck static
  task automatic t_net_trst();
    session_cfg_t cfg;
    logic [31:0] value;
    logic [31:0] old_value;
    logic [31:0] net_value;
    logic [31:0] later;
    logic [1023:0] captured;
    logic error;
    int unsigned requests;
    int delivered;
    longint unsigned edges;
    cfg = default_cfg();

    // power-up with tck static and trst_n low
    trst_n = 1'b1;
    rst_tst_n = 1'b1;
    #1;
    check(!u_jtag.running, "tck static (+tck_static)");
    rst_sys_n = 1'b0;
    rst_tst_n = 1'b0;
    trst_n = 1'b0;
    repeat (8) @(posedge clk_sys);
    $asserton;
    armed = 1;
    repeat (4) @(posedge clk_sys);
    #(SYS_HALF / 3);
    rst_sys_n = 1'b1;
    rst_tst_n = 1'b1;
    wait_ready(200);
    requests = u_qdev.requests;
    repeat (200) @(posedge clk_sys);
    #(SYS_HALF / 3);
    trst_n = 1'b1;
    repeat (400) @(posedge clk_sys);
    check_eq(u_qdev.requests, requests, "power-up: no quiesce request");
    check_eq(tdo_en, 0, "power-up: tdo_en low");
    reg_read(A_CFG_SESSION, value);
    check_eq(value, 32'h9604_0010, "power-up: CFG_SESSION at its reset value");
    reg_read(A_CFG_CAPTURE, value);
    check_eq(value, 32'h0000_2222, "power-up: CFG_CAPTURE at its reset value");
    reg_read(A_IRQ_EN, value);
    check_eq(value, 0, "power-up: IRQ_EN at its reset value");
    reg_read(A_DIAG_ROW, value);
    check_eq(value, 0, "power-up: DIAG_ROW at its reset value");
    for (int k = 0; k < 5; k++) begin
      reg_read(A_ATE_MASK + 12'(4 * k), value);
      check_eq(value, 0, $sformatf("power-up: ATE_MASK%0d at its reset value", k));
    end
    reg_read(A_STATUS, value);
    check_eq(value, 32'h0000_0040, "power-up: STATUS idle");
    u_jtag.start_clock();
    u_jtag.idle(1);
    dr_length(32, captured, "power-up: first scan");
    check_eq(captured[31:0], IDCODE_VALUE, "power-up: IDCODE in the first scan");
    net_after_reset("power-up");

    // trst_n pulses after an Update-DR of a write through SIB3
    for (int d = 0; d <= 24; d++) begin
      old_value = xorshift(x_state);
      net_value = ~old_value;
      reg_write(A_ATE_MASK + 12'h4, old_value);
      net_select(3);
      net_in[3] = seg_word(1, A_ATE_MASK + 12'h4, net_value);
      net_scan(net_open, 1);
      edges = u_jtag.update_dr_count;
      fork
        u_jtag.pause_to_idle();
        begin
          wait (u_jtag.update_dr_count != edges);
          repeat (d) @(posedge clk_sys);
          #(SYS_HALF / 3);
          trst_n = 1'b0;
          #(TCK_HALF / 2);
          trst_n = 1'b1;
        end
      join
      repeat (300) @(posedge clk_sys);
      reg_read(A_ATE_MASK + 12'h4, value);
      check(value == old_value || value == net_value, $sformatf(
            "trst_n %0d edges after Update-DR: ATE_MASK1 0x%08h is neither the old 0x%08h nor the word 0x%08h", d,
            value, old_value, net_value));
      delivered = value == net_value;
      later = xorshift(x_state);
      reg_write(A_ATE_MASK + 12'h4, later);
      repeat (300) @(posedge clk_sys);
      reg_read(A_ATE_MASK + 12'h4, value);
      check_eq(value, later, $sformatf("trst_n %0d edges after Update-DR: no second write", d));
      $display("net_trst: trst_n %0d clk_sys edges after entering Update-DR, word %s", d,
               delivered ? "delivered" : "dropped");
      u_jtag.idle(2);
      dr_length(32, captured, "after trst_n");
      check_eq(captured[31:0], IDCODE_VALUE, $sformatf("trst_n %0d edges after Update-DR: IDCODE selected", d));
      net_after_reset($sformatf("trst_n %0d edges after Update-DR", d));
    end

    // Test-Logic-Reset by tms in mid-transfer
    for (int d = 0; d < 6; d++) begin
      old_value = xorshift(x_state);
      net_value = ~old_value;
      reg_write(A_ATE_MASK + 12'h8, old_value);
      net_select(3);
      net_in[3] = seg_word(1, A_ATE_MASK + 12'h8, net_value);
      net_scan(net_open, 0);
      if (d > 0) u_jtag.idle(d);
      u_jtag.reset_tms();
      repeat (300) @(posedge clk_sys);
      reg_read(A_ATE_MASK + 12'h8, value);
      check(value == old_value || value == net_value, $sformatf(
            "Test-Logic-Reset %0d tck after the update: ATE_MASK2 0x%08h is neither value", d, value));
      delivered = value == net_value;
      later = xorshift(x_state);
      reg_write(A_ATE_MASK + 12'h8, later);
      repeat (300) @(posedge clk_sys);
      reg_read(A_ATE_MASK + 12'h8, value);
      check_eq(value, later, $sformatf("Test-Logic-Reset %0d tck after the update: no second write", d));
      $display("net_trst: Test-Logic-Reset %0d tck after the update, word %s", d, delivered ? "delivered" : "dropped");
      dr_length(32, captured, "after Test-Logic-Reset");
      check_eq(captured[31:0], IDCODE_VALUE, "Test-Logic-Reset: IDCODE selected");
      net_after_reset($sformatf("Test-Logic-Reset %0d tck after the update", d));
    end

    // a scan in the first tck cycle after trst_n ends
    u_jtag.idle(3);
    trst_n = 1'b0;
    @(posedge tck);
    #(TCK_HALF - 200);
    trst_n = 1'b1;
    edges = u_jtag.tck_edges;
    dr_length(32, captured, "first tck cycle after trst_n");
    check_eq(captured[31:0], IDCODE_VALUE, "scan from the first tck cycle after trst_n: IDCODE");
    net_start();
    net_write(3, A_ATE_MASK + 12'hC, 32'h0F0F_1234, error);
    check(!error, "network write after trst_n accepted");
    reg_read(A_ATE_MASK + 12'hC, value);
    check_eq(value, 32'h0F0F_1234, "network write after trst_n applied");
  endtask
