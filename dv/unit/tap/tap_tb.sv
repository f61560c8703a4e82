`timescale 1ps / 1ps

module tap_tb;
  import wtn_pkg::*;
  import wtn_tb_jtag_pkg::*;

  localparam int unsigned SYS_HIGH = 7812;
  localparam int unsigned SYS_LOW = 7813;
  localparam int unsigned TCK_PERIOD = 62500;
  localparam int unsigned STATUS_LATENCY = 16;
  localparam int unsigned STATUS_ROUNDS = 12;
  // clk_sys cycles from the fall of the resets to their release
  localparam int unsigned POWER_UP_RESET = 14;
  localparam int unsigned UPDATE_SPACING = 10;
  localparam int unsigned TRST_OFFSETS = 24;
  localparam int unsigned TRST_STEP = TCK_PERIOD / 16;
  localparam int unsigned CFG_BITS = 36;
  localparam int unsigned IDCODE_BITS = 32;
  localparam int unsigned SIB_COUNT = 4;
  localparam logic [31:0] IDCODE = 32'h1574_E0A3;
  localparam logic [3:0] CODE_IDCODE = 4'h1;
  localparam logic [3:0] CODE_COMP_MODE = 4'h8;
  localparam logic [3:0] CODE_IJTAG = 4'h9;
  localparam logic [3:0] CODE_BYPASS = 4'hF;
  localparam logic [3:0] IR_CAPTURE_VALUE = 4'b0001;
  localparam int unsigned DROPPED_BIT = 16;
  localparam int unsigned SEGMENT_BITS = 46;
  localparam int unsigned MARKER_BITS = 16;
  // tck cycles in Run-Test/Idle from Update-DR to the Capture-DR that loads the answer
  localparam int unsigned NET_ANSWER_WAIT = 24;
  // tck cycles between two Update-DR of the network that never drop the second
  localparam int unsigned NET_UPDATE_SPACING = 32;
  localparam logic [11:0] NOP_ADDR = 12'h000;
  localparam logic [3:0] OP_RUN = 4'd1;
  localparam logic [3:0] OP_ABORT = 4'd3;

  logic clk_sys = 1'b0;
  logic rst = 1'b1;
  logic rst_sys_n = 1'b0;
  logic tck = 1'b0;
  // starts high, because an asynchronous reset acts in simulation only on its falling edge
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_en;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic fault_det;
  logic fault_inf;
  logic irq;

  wtn_ctrl_if ctrl ();
  wtn_diag_if diag ();

  wtn_acc u_dut (
      .clk      (clk_sys),
      .rst      (rst),
      .rst_sys_n(rst_sys_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    ('0),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .tck      (tck),
      .trst_n   (trst_n),
      .tms      (tms),
      .tdi      (tdi),
      .tdo      (tdo),
      .tdo_en   (tdo_en),
      .ctrl     (ctrl.acc),
      .diag     (diag.acc),
      .fault_det(fault_det),
      .fault_inf(fault_inf),
      .irq      (irq)
  );

  // system domain as the sequencer would drive it
  comp_status_t comp_status = '0;

  initial begin
    ctrl.cmd_done = 1'b0;
    ctrl.cmd_refused = 1'b0;
    ctrl.status = '0;
    ctrl.err = '0;
    ctrl.predict = '0;
    ctrl.cycles = '0;
    ctrl.fail_map = '0;
    ctrl.ev_done = 1'b0;
    ctrl.ev_err = 1'b0;
    ctrl.ev_fault_det = 1'b0;
    ctrl.ev_fault_inf = 1'b0;
    ctrl.misr_value = '0;
    diag.result = '0;
    diag.ev_diag = 1'b0;
    diag.read_data = '0;
  end

  assign ctrl.comp_status = comp_status;

  bit debug = 1'b0;
  string test_name;
  int unsigned seed;
  int unsigned errors = 0;
  longint unsigned sys_cycle = 0;
  longint unsigned tck_edges = 0;

  task automatic error(input string text);
    errors++;
    if (errors < 40) $display("[%0t] error: %s", $time, text);
  endtask

  // clocks
  bit tck_running = 1'b0;

  always begin
    #SYS_LOW clk_sys = 1'b1;
    #SYS_HIGH clk_sys = 1'b0;
  end

  // tck parks low while stopped, and its period differs slightly per seed so the phase to
  // clk_sys drifts
  int unsigned tck_high = TCK_PERIOD / 2;
  int unsigned tck_low = TCK_PERIOD / 2;

  initial begin
    forever begin
      wait (tck_running);
      #(tck_low) tck = 1'b1;
      #(tck_high) tck = 1'b0;
    end
  end

  // longest time the COMP_CFG handshake stays busy after an update
  int unsigned busy_edges = 0;
  int unsigned busy_longest = 0;

  always @(posedge tck) begin
    if (trst_n && !u_dut.cfg_ready) busy_edges++;
    else busy_edges = 0;
    if (busy_edges > busy_longest) busy_longest = busy_edges;
  end

  always @(posedge clk_sys) sys_cycle++;
  always @(posedge tck) tck_edges++;

  // sequencer model: answers a command one to four cycles after taking it, refuses RUN while
  // busy, never refuses ABORT, and applies the outcome at the answering edge
  typedef struct {
    longint unsigned taken;
    longint unsigned answered;
    cmd_t cmd;
    bit refused;
  } command_t;

  command_t commands[$];
  bit seq_busy = 1'b0;
  int seq_state = 0;
  int seq_wait = 0;
  command_t seq_current;
  logic sampled_cmd_valid;
  cmd_t sampled_cmd;

  always @(negedge clk_sys) begin
    sampled_cmd_valid = ctrl.cmd_valid;
    sampled_cmd = ctrl.cmd;
  end

  always @(posedge clk_sys) begin
    #1;
    if (rst) begin
      ctrl.cmd_done = 1'b0;
      ctrl.cmd_refused = 1'b0;
      seq_state = 0;
    end else begin
      case (seq_state)
        0: begin
          if (sampled_cmd_valid === 1'b1) begin
            seq_current.taken = sys_cycle;
            seq_current.cmd = sampled_cmd;
            if (sampled_cmd.op == cmd_op_e'(OP_ABORT)) seq_current.refused = 1'b0;
            else seq_current.refused = sampled_cmd.op != cmd_op_e'(OP_RUN) || seq_busy;
            seq_wait  = $urandom_range(0, 3);
            seq_state = 1;
          end
        end
        1: begin
          if (sampled_cmd_valid !== 1'b1) error("cmd_valid dropped before the answer");
          if (seq_wait > 0) seq_wait--;
        end
        default: begin
          if (!seq_current.refused) begin
            if (seq_current.cmd.op == cmd_op_e'(OP_RUN)) seq_busy = 1'b1;
            if (seq_current.cmd.op == cmd_op_e'(OP_ABORT)) seq_busy = 1'b0;
          end
          seq_current.answered = sys_cycle;
          commands.push_back(seq_current);
          ctrl.cmd_done = 1'b0;
          ctrl.cmd_refused = 1'b0;
          seq_state = 0;
        end
      endcase
      if (seq_state == 1 && seq_wait == 0) begin
        ctrl.cmd_done = 1'b1;
        ctrl.cmd_refused = seq_current.refused;
        seq_state = 2;
      end
    end
    ctrl.status.busy = seq_busy;
  end

  // capture buffer model: read sampled at e gives the word of the row and word at e in the cycle
  // that ends at e+1, and garbage in every other cycle
  function automatic logic [31:0] diag_word(input logic [7:0] row, input logic [2:0] word);
    return {row, 5'h15, word, ~row, 8'h3C};
  endfunction

  logic sampled_read;
  logic [7:0] sampled_row;
  logic [2:0] sampled_word;

  always @(negedge clk_sys) begin
    sampled_read = diag.read;
    sampled_row  = diag.read_row;
    sampled_word = 3'(diag.read_word);
  end

  always @(posedge clk_sys) begin
    #1;
    if (sampled_read === 1'b1) diag.read_data = diag_word(sampled_row, sampled_word);
    else diag.read_data = $urandom();
  end

  // accesses of the network port as the register file completes them
  typedef struct {
    longint unsigned cycle;
    logic write;
    logic [11:0] addr;
    logic [31:0] data;
    logic error;
  } net_access_t;

  net_access_t net_log[$];
  bit net_any_valid = 1'b0;

  always @(negedge clk_sys) if (!rst && u_dut.net_valid !== 1'b0) net_any_valid = 1'b1;

  longint unsigned net_first_valid;
  bit net_was_valid = 1'b0;

  always @(negedge clk_sys) begin
    if (!rst && u_dut.net_valid === 1'b1 && !net_was_valid) net_first_valid = sys_cycle;
    net_was_valid = !rst && u_dut.net_valid === 1'b1 && u_dut.net_ready !== 1'b1;
    if (!rst && u_dut.net_valid === 1'b1 && u_dut.net_ready === 1'b1)
      net_log.push_back('{sys_cycle, u_dut.net_write, u_dut.net_addr,
                          u_dut.net_write ? u_dut.net_wdata : u_dut.net_rdata, u_dut.net_error});
  end

  // apb master: setup in the current cycle, access from the next, sampled mid-cycle
  task automatic apb_setup(input bit write, input logic [11:0] addr, input logic [31:0] data);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hF;
  endtask

  task automatic apb_complete(output logic [31:0] rdata, output bit err,
                              output longint unsigned first, output longint unsigned last);
    @(posedge clk_sys);
    #1 penable = 1'b1;
    first = sys_cycle;
    forever begin
      @(negedge clk_sys);
      if (pready === 1'b1) break;
      @(posedge clk_sys);
      #1;
    end
    last  = sys_cycle;
    rdata = prdata;
    err   = pslverr;
    @(posedge clk_sys);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err);
    longint unsigned first;
    longint unsigned last;
    @(posedge clk_sys);
    #1 apb_setup(write, addr, data);
    apb_complete(rdata, err, first, last);
  endtask

  task automatic apb_read_expect(input logic [11:0] addr, input logic [31:0] expected,
                                 input string what);
    logic [31:0] rdata;
    bit err;
    apb(1'b0, addr, '0, rdata, err);
    if (err || rdata !== expected)
      error($sformatf("%s: APB read of %h gave %h (err %0d), expected %h", what, addr, rdata, err,
                      expected));
  endtask

  // register network as the tester sees it: SIB0 next to tdo, an open segment just before its
  // SIB bit, segment bit 0 first
  typedef logic [SEGMENT_BITS-1:0] segment_bits_t;
  typedef segment_bits_t segments_t[SIB_COUNT];

  logic [SIB_COUNT-1:0] sibs_open = '0;

  function automatic segment_bits_t access_word(input bit write, input logic [11:0] addr,
                                                input logic [31:0] data);
    return {1'b0, data, addr, write};
  endfunction

  function automatic int unsigned chain_length(input logic [SIB_COUNT-1:0] open);
    return SIB_COUNT + SEGMENT_BITS * $countones(open);
  endfunction

  // one scan of the selected chain: the open segments send words_in, the SIBs take sibs_next
  task automatic drive_net_scan(input segments_t words_in, input logic [SIB_COUNT-1:0] sibs_next,
                                output segments_t words_out, output logic [SIB_COUNT-1:0] sibs_seen);
    logic [1023:0] content;
    logic [1023:0] data_in;
    logic [1023:0] data_out;
    logic [MARKER_BITS-1:0] marker;
    int unsigned length;
    int unsigned position;
    length = chain_length(sibs_open);
    content = '0;
    position = 0;
    for (int i = 0; i < SIB_COUNT; i++) begin
      content[position] = sibs_next[i];
      position++;
      if (sibs_open[i]) begin
        for (int b = 0; b < SEGMENT_BITS; b++) content[position+b] = words_in[i][b];
        position += SEGMENT_BITS;
      end
    end
    marker = MARKER_BITS'($urandom()) | 16'h8001;
    data_in = (content << MARKER_BITS) | 1024'(marker);
    dr_scan(data_in, length + MARKER_BITS, data_out);
    if (MARKER_BITS'(data_out >> length) !== marker)
      error($sformatf("network chain is not %0d bits long for SIBs %b", length, sibs_open));
    position = 0;
    for (int i = 0; i < SIB_COUNT; i++) begin
      sibs_seen[i] = data_out[position];
      position++;
      words_out[i] = '0;
      if (sibs_open[i]) begin
        for (int b = 0; b < SEGMENT_BITS; b++) words_out[i][b] = data_out[position+b];
        position += SEGMENT_BITS;
      end
    end
    if (sibs_seen !== sibs_open) error($sformatf("SIBs captured as %b, open %b", sibs_seen, sibs_open));
    sibs_open = sibs_next;
  endtask

  function automatic segments_t nop_words();
    segments_t words;
    foreach (words[i]) words[i] = access_word(1'b0, NOP_ADDR, '0);
    return words;
  endfunction

  // set the SIBs with no-operation words in the open segments, and wait for their answers
  task automatic net_sibs(input logic [SIB_COUNT-1:0] sibs_next);
    segments_t words_out;
    logic [SIB_COUNT-1:0] sibs_seen;
    net_scan(nop_words(), sibs_next, words_out, sibs_seen);
    idle(NET_ANSWER_WAIT);
  endtask

  // one access through segment seg, which must be open, and its answer
  task automatic net_access(input int seg, input bit write, input logic [11:0] addr,
                            input logic [31:0] data, output logic [31:0] rdata, output bit err);
    segments_t words_in;
    segments_t words_out;
    logic [SIB_COUNT-1:0] sibs_seen;
    words_in = nop_words();
    words_in[seg] = access_word(write, addr, data);
    net_scan(words_in, sibs_open, words_out, sibs_seen);
    idle(NET_ANSWER_WAIT);
    net_scan(nop_words(), sibs_open, words_out, sibs_seen);
    idle(NET_ANSWER_WAIT);
    if (words_out[seg][12:0] !== {addr, 1'b0})
      error($sformatf("segment %0d captured address %h write %b after an access of %h", seg,
                      words_out[seg][12:1], words_out[seg][0], addr));
    rdata = words_out[seg][44:13];
    err = words_out[seg][45];
  endtask

  task automatic net_expect(input int seg, input bit write, input logic [11:0] addr,
                            input logic [31:0] data, input logic [31:0] expected,
                            input bit expected_err, input string what);
    logic [31:0] rdata;
    bit err;
    net_access(seg, write, addr, data, rdata, err);
    if (err !== expected_err || (!write && !err && rdata !== expected))
      error($sformatf("%s: segment %0d %s of %h gave %h err %0d, expected %h err %0d", what, seg,
                      write ? "write" : "read", addr, rdata, err, expected, expected_err));
  endtask


  // requests seen in the system domain
  comp_cfg_t delivered[$];
  longint unsigned delivered_at[$];

  always @(posedge clk_sys) begin
    if (!rst && ctrl.ate_request === 1'b1) begin
      delivered.push_back(ctrl.ate_cfg);
      delivered_at.push_back(sys_cycle);
      if (ctrl.jtag_reset !== 1'b0) error("ate_request with jtag_reset high");
    end
    if (!rst && $isunknown(ctrl.ate_request)) error("ate_request unknown");
  end

  // tap model of the bench
  tap_state_e state = TLR;

  // tdo_en is high exactly in Shift-IR and Shift-DR and changes only on the falling edge
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state <= TLR;
    end else begin
      if (tdo_en !== (state == SHIFT_DR || state == SHIFT_IR))
        error($sformatf("tdo_en %b in state %s", tdo_en, state.name()));
      state <= next_state(state, tms);
    end
  end

  always @(tdo or tdo_en) begin
    if (tck && trst_n && $time > 0) error("tdo or tdo_en changed while tck is high");
  end

  always @(negedge trst_n) begin
    #1;
    if (tdo_en !== 1'b0) error("tdo_en not cleared by trst_n");
  end

  // jtag driver: tms and tdi change on the falling edge, tdo is sampled on the rising edge
  task automatic drive_clock(input logic mode, input logic data, output logic sampled);
    @(negedge tck);
    tms = mode;
    tdi = data;
    @(posedge tck);
    sampled = tdo;
    #1;
  endtask

  task automatic cycle(input logic mode);
    logic unused;
    clock(mode, 1'b0, unused);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) cycle(1'b0);
  endtask

  task automatic reset_tms();
    repeat (5) cycle(1'b1);
    cycle(1'b0);
  endtask

  // from Run-Test/Idle to Shift-DR or Shift-IR
  task automatic to_shift(input bit instruction);
    cycle(1'b1);
    if (instruction) cycle(1'b1);
    cycle(1'b0);
    cycle(1'b0);
  endtask

  // shift length bits, leaving through Exit1 on the last one
  task automatic drive_shift(input logic [1023:0] data_in, input int unsigned length,
                             output logic [1023:0] data_out);
    logic bit_out;
    data_out = '0;
    for (int unsigned i = 0; i < length; i++) begin
      clock(i == length - 1, data_in[i], bit_out);
      data_out[i] = bit_out;
    end
  endtask

  // Every task call is inlined by the simulator. The tests hand each tck cycle, shift and
  // network scan to one process that holds the only copy of the task, which keeps the bench's
  // C++ small. No two processes drive the tap at once.
  logic clock_mode;
  logic clock_data;
  logic clock_sampled;
  bit clock_busy = 0;
  logic [1023:0] shift_in;
  int unsigned shift_length;
  logic [1023:0] shift_out;
  bit shift_busy = 0;
  segments_t scan_words_in;
  logic [SIB_COUNT-1:0] scan_sibs_next;
  segments_t scan_words_out;
  logic [SIB_COUNT-1:0] scan_sibs_seen;
  bit scan_busy = 0;

  task automatic clock(input logic mode, input logic data, output logic sampled);
    if (clock_busy) $fatal(1, "bench: two tck drivers at once");
    clock_mode = mode;
    clock_data = data;
    clock_busy = 1;
    wait (!clock_busy);
    sampled = clock_sampled;
  endtask

  task automatic shift(input logic [1023:0] data_in, input int unsigned length,
                       output logic [1023:0] data_out);
    if (shift_busy) $fatal(1, "bench: two shifts at once");
    shift_in = data_in;
    shift_length = length;
    shift_busy = 1;
    wait (!shift_busy);
    data_out = shift_out;
  endtask

  task automatic net_scan(input segments_t words_in, input logic [SIB_COUNT-1:0] sibs_next,
                          output segments_t words_out, output logic [SIB_COUNT-1:0] sibs_seen);
    if (scan_busy) $fatal(1, "bench: two network scans at once");
    scan_words_in = words_in;
    scan_sibs_next = sibs_next;
    scan_busy = 1;
    wait (!scan_busy);
    words_out = scan_words_out;
    sibs_seen = scan_sibs_seen;
  endtask

  initial begin
    forever begin
      wait (clock_busy);
      drive_clock(clock_mode, clock_data, clock_sampled);
      clock_busy = 0;
    end
  end

  initial begin
    forever begin
      wait (shift_busy);
      drive_shift(shift_in, shift_length, shift_out);
      shift_busy = 0;
    end
  end

  initial begin
    forever begin
      wait (scan_busy);
      drive_net_scan(scan_words_in, scan_sibs_next, scan_words_out, scan_sibs_seen);
      scan_busy = 0;
    end
  end

  // Exit1 to Update and back to Run-Test/Idle
  task automatic update_to_idle();
    cycle(1'b1);
    cycle(1'b0);
  endtask

  task automatic ir_scan(input logic [3:0] code, output logic [3:0] captured);
    logic [1023:0] data_out;
    if (state != RTI) error($sformatf("ir scan from %s", state.name()));
    to_shift(1'b1);
    shift(1024'(code), 4, data_out);
    update_to_idle();
    captured = data_out[3:0];
    if (captured !== IR_CAPTURE_VALUE) error($sformatf("IR capture %b", captured));
  endtask

  task automatic instruction(input logic [3:0] code);
    logic [3:0] captured;
    ir_scan(code, captured);
  endtask

  task automatic dr_scan(input logic [1023:0] data_in, input int unsigned length,
                         output logic [1023:0] data_out);
    if (state != RTI) error($sformatf("dr scan from %s", state.name()));
    to_shift(1'b0);
    shift(data_in, length, data_out);
    update_to_idle();
  endtask

  // data register length: a marker shifted in behind the capture comes out after length bits
  task automatic dr_length(input int unsigned length, output logic [1023:0] captured,
                           input string what);
    logic [1023:0] data_in;
    logic [1023:0] data_out;
    logic [15:0] marker;
    marker = 16'($urandom()) | 16'h8001;
    data_in = 1024'(marker);
    dr_scan(data_in, length + 16, data_out);
    if (16'(data_out >> length) !== marker)
      error($sformatf("%s: no %0d-bit data register, marker %h came out as %h", what, length,
                      marker, 16'(data_out >> length)));
    captured = data_out;
  endtask

  function automatic logic [35:0] random_cfg();
    return {$urandom(), 4'($urandom())};
  endfunction

  // COMP_CFG scan, returns the capture
  task automatic comp_scan(input logic [35:0] word, output logic [35:0] captured);
    logic [1023:0] data_out;
    dr_scan(1024'(word), CFG_BITS, data_out);
    captured = data_out[35:0];
  endtask

  task automatic sys_wait(input int unsigned cycles);
    repeat (cycles) @(posedge clk_sys);
  endtask

  task automatic tck_wait(input int unsigned cycles);
    repeat (cycles) @(posedge tck);
  endtask

  // deliveries since the queue was last cleared
  task automatic expect_delivered(input logic [35:0] words[$], input string what);
    if (delivered.size() != words.size()) begin
      error($sformatf("%s: %0d words delivered, expected %0d", what, delivered.size(),
                      words.size()));
    end else begin
      foreach (words[i])
        if (delivered[i] !== words[i])
          error($sformatf("%s: word %0d delivered as %h, expected %h", what, i, delivered[i],
                          words[i]));
    end
    delivered.delete();
    delivered_at.delete();
  endtask

  task automatic start_up();
    trst_n = 1'b0;
    rst = 1'b1;
    rst_sys_n = 1'b0;
    sys_wait(4);
    rst_sys_n = 1'b1;
    sys_wait(2);
    rst = 1'b0;
    tck_running = 1'b1;
    tck_wait(2);
    @(negedge tck);
    trst_n = 1'b1;
    idle(2);
  endtask

  // tests
  task automatic test_idcode();
    logic [1023:0] captured;
    start_up();
    dr_length(IDCODE_BITS, captured, "after trst_n");
    if (captured[31:0] !== IDCODE) error($sformatf("IDCODE after trst_n %h", captured[31:0]));
    instruction(CODE_BYPASS);
    dr_length(1, captured, "bypass before Test-Logic-Reset");
    reset_tms();
    dr_length(IDCODE_BITS, captured, "after Test-Logic-Reset");
    if (captured[31:0] !== IDCODE) error($sformatf("IDCODE after Test-Logic-Reset %h", captured[31:0]));
    instruction(CODE_COMP_MODE);
    reset_tms();
    dr_length(IDCODE_BITS, captured, "after Test-Logic-Reset from COMP_MODE");
    instruction(CODE_IDCODE);
    dr_length(IDCODE_BITS, captured, "IDCODE instruction");
    if (captured[31:0] !== IDCODE) error($sformatf("IDCODE instruction %h", captured[31:0]));
  endtask

  task automatic test_bypass();
    logic [1023:0] captured;
    start_up();
    for (int code = 0; code < 16; code++) begin
      if (4'(code) inside {CODE_IDCODE, CODE_COMP_MODE, CODE_IJTAG}) continue;
      instruction(4'(code));
      dr_length(1, captured, $sformatf("instruction %h", code));
      if (captured[0] !== 1'b0) error($sformatf("bypass capture %b for %h", captured[0], code));
    end
  endtask

  // the specification gives IJTAG_ACCESS a chain of four closed SIBs after reset
  task automatic test_ijtag_closed();
    logic [1023:0] captured;
    start_up();
    instruction(CODE_IJTAG);
    dr_length(SIB_COUNT, captured, "IJTAG_ACCESS with every SIB closed");
  endtask

  task automatic test_comp_update();
    logic [35:0] words[$];
    logic [35:0] word;
    logic [35:0] captured;
    start_up();
    instruction(CODE_COMP_MODE);
    repeat (40) begin
      word = random_cfg();
      comp_scan(word, captured);
      words.push_back(word);
      idle($urandom_range(0, 20));
    end
    sys_wait(40);
    expect_delivered(words, "COMP_CFG updates");
  endtask

  // status changes fast; a capture shows a value held within the latency before it, never a mix
  task automatic test_status_capture();
    comp_status_t history[$];
    longint unsigned history_tck[$];
    logic [35:0] captured;
    bit done;
    int unsigned captures;
    int unsigned fresh;
    longint unsigned stale_longest;
    start_up();
    stale_longest = 0;
    instruction(CODE_COMP_MODE);
    done = 1'b0;
    captures = 0;
    fresh = 0;
    // the value held before the first change is a valid capture too
    history.push_back(comp_status);
    history_tck.push_back(tck_edges);
    fork
      while (!done) begin
        @(posedge clk_sys);
        #1;
        comp_status = $urandom();
        history.push_back(comp_status);
        history_tck.push_back(tck_edges);
        sys_wait($urandom_range(0, $urandom_range(1) ? 4 : 400));
      end
      begin
        repeat (300) begin
          longint unsigned capture_edge;
          bit found;
          idle($urandom_range(0, 30));
          comp_scan('0, captured);
          // capture edge: 36 shifts, Exit1, Update and Idle came after it
          capture_edge = tck_edges - CFG_BITS - 2;
          captures++;
          if (captured[35:16] !== '0) error($sformatf("capture above bit 15: %h", captured));
          // newest value older than the latency, and everything after it
          found = 1'b0;
          for (int i = history.size() - 1; i >= 0; i--) begin
            if (history[i] === comp_status_t'(captured[15:0])) begin
              found = 1'b1;
              if (i < history.size() - 1 && history_tck[i+1] < capture_edge &&
                  capture_edge - history_tck[i+1] > stale_longest)
                stale_longest = capture_edge - history_tck[i+1];
              if (i == history.size() - 1 || history_tck[i+1] + STATUS_LATENCY > capture_edge)
                fresh++;
              else
                error($sformatf(
                    "capture %h is stale: replaced %0d tck edges before the capture edge",
                    captured[15:0], capture_edge - history_tck[i+1]));
              break;
            end
            if (history_tck[i] + STATUS_LATENCY < capture_edge) break;
          end
          if (!found)
            error($sformatf("capture %h was not a recent COMP_STATUS value", captured[15:0]));
        end
        done = 1'b1;
      end
    join
    $display("%0d captures, %0d within the latency, oldest value %0d tck edges after it changed",
             captures, fresh, stale_longest);
    sys_wait(40);
    delivered.delete();
  endtask

  // a status change while the tap sits in Test-Logic-Reset or under trst_n is seen afterwards
  task automatic test_status_after_reset();
    logic [35:0] captured;
    comp_status_t value;
    start_up();
    repeat (20) begin
      instruction(CODE_COMP_MODE);
      comp_scan('0, captured);
      if ($urandom_range(1)) begin
        repeat (5) cycle(1'b1);
        idle(0);
        repeat ($urandom_range(1, 200)) cycle(1'b1);
      end else begin
        @(negedge tck);
        trst_n = 1'b0;
        tck_wait($urandom_range(1, 200));
      end
      @(posedge clk_sys);
      #1 comp_status = $urandom();
      value = comp_status;
      tck_wait(STATUS_LATENCY);
      @(negedge tck);
      trst_n = 1'b1;
      tms = 1'b1;
      @(posedge tck);
      #1;
      cycle(1'b0);
      instruction(CODE_COMP_MODE);
      comp_scan('0, captured);
      if (captured[15:0] !== value)
        error($sformatf("COMP_STATUS %h after the jtag reset, expected %h", captured[15:0], value));
    end
    sys_wait(40);
    delivered.delete();
  endtask

  // trst_n pulses shorter than a clk_sys period, with tck running and parked: every one resets
  // the tap and reaches the system domain as jtag_reset
  bit jtag_reset_seen = 1'b0;

  always @(posedge clk_sys) if (ctrl.jtag_reset === 1'b1) jtag_reset_seen = 1'b1;

  task automatic test_trst_pulse();
    int unsigned widths[3];
    int unsigned seen;
    int unsigned pulses;
    widths = '{1000, 5000, SYS_HIGH};
    start_up();
    seen = 0;
    pulses = 0;
    for (int parked = 0; parked < 2; parked++) begin
      foreach (widths[w]) begin
        repeat (20) begin
          instruction(CODE_COMP_MODE);
          idle(2);
          if (parked) begin
            tck_running = 1'b0;
            @(negedge clk_sys);
          end
          sys_wait(8);
          if (ctrl.jtag_reset !== 1'b0) error("jtag_reset high before the pulse");
          jtag_reset_seen = 1'b0;
          #($urandom_range(1, SYS_HIGH + SYS_LOW));
          trst_n = 1'b0;
          #(widths[w]);
          trst_n = 1'b1;
          pulses++;
          if (u_dut.u_tap.state !== 4'hF) error("tap not in Test-Logic-Reset after a trst_n pulse");
          sys_wait(6);
          if (jtag_reset_seen) seen++;
          else error($sformatf("trst_n pulse of %0d ps with tck %s not seen in clk_sys", widths[w],
                               parked ? "parked" : "running"));
          if (parked) tck_running = 1'b1;
          tms = 1'b0;
          idle(4);
          sys_wait(8);
          if (ctrl.jtag_reset !== 1'b0) error("jtag_reset not released after the tap left reset");
        end
      end
    end
    $display("%0d of %0d trst_n pulses of 1000, 5000 and %0d ps seen by the system domain", seen,
             pulses, SYS_HIGH);
    delivered.delete();
  endtask

  // Test-Logic-Reset through tms clears COMP_CFG and raises jtag_reset in the system domain
  task automatic test_tlr();
    logic [35:0] word;
    logic [35:0] captured;
    logic [1023:0] data_out;
    start_up();
    instruction(CODE_COMP_MODE);
    word = random_cfg() | 36'h1;
    comp_scan(word, captured);
    idle(10);
    if (ctrl.jtag_reset !== 1'b0) error("jtag_reset high outside Test-Logic-Reset");
    repeat (5) cycle(1'b1);
    tck_wait(2);
    sys_wait(3);
    if (ctrl.jtag_reset !== 1'b1) error("jtag_reset low in Test-Logic-Reset");
    if (u_dut.u_tap.update_dropped !== 1'b0) error("drop flag not cleared by Test-Logic-Reset");
    cycle(1'b0);
    tck_wait(1);
    sys_wait(3);
    if (ctrl.jtag_reset !== 1'b0) error("jtag_reset high after leaving Test-Logic-Reset");
    dr_scan('0, IDCODE_BITS, data_out);
    if (data_out[31:0] !== IDCODE) error("IDCODE not selected by Test-Logic-Reset");
    sys_wait(20);
    expect_delivered('{word}, "update before Test-Logic-Reset");
  endtask

  // trst_n with tck parked from random power-up values: nothing reaches clk_sys
  task automatic test_trst_static();
    trst_n = 1'b0;
    rst = 1'b1;
    rst_sys_n = 1'b0;
    #1;
    if (tdo_en !== 1'b0) error("tdo_en high with trst_n low");
    if (u_dut.u_tap.state !== 4'hF) error("tap not in Test-Logic-Reset with trst_n low");
    if (u_dut.u_tap.update_dropped !== 1'b0) error("drop flag not cleared by trst_n");
    if (u_dut.u_tap.ir !== 4'h1) error("IDCODE not selected by trst_n");
    if (u_dut.u_cfg_handshake.request !== 1'b0) error("request flop set with trst_n low");
    if (u_dut.u_net.open !== '0) error("SIB open with trst_n low");
    if ({u_dut.u_net.g_sib[3].u_sib.sib, u_dut.u_net.g_sib[2].u_sib.sib, u_dut.u_net.g_sib[1].u_sib.sib,
         u_dut.u_net.g_sib[0].u_sib.sib} !== SIB_COUNT'(0))
      error("SIB bit set with trst_n low");
    if (u_dut.u_net.word !== '0) error("segment not cleared with trst_n low");
    if (u_dut.u_net.u_request_handshake.request !== 1'b0)
      error("network request flop set with trst_n low");
    sys_wait(4);
    rst_sys_n = 1'b1;
    sys_wait(2);
    rst = 1'b0;
    sys_wait(4);
    if (ctrl.jtag_reset !== 1'b1) error("jtag_reset low with trst_n low");
    sys_wait(2000);
    if (tck_edges != 0) error("tck toggled");
    if (tdo_en !== 1'b0) error("tdo_en high with trst_n low");
    expect_delivered('{}, "trst_n with tck parked");
    // release while tck is parked, then start tck and use the tap
    trst_n = 1'b1;
    sys_wait(500);
    expect_delivered('{}, "trst_n released with tck parked");
    if (net_any_valid) error("register network access with tck parked");
    tck_running = 1'b1;
    reset_tms();
    begin
      logic [1023:0] captured;
      dr_length(IDCODE_BITS, captured, "after a parked trst_n");
      if (captured[31:0] !== IDCODE) error("IDCODE after a parked trst_n");
    end
  endtask

  // trst_n at offsets after Update-DR: the word arrives whole once or not at all
  task automatic test_trst_transfer();
    logic [35:0] word;
    logic [35:0] captured;
    logic [1023:0] data_out;
    int unsigned whole[TRST_OFFSETS];
    int unsigned none[TRST_OFFSETS];
    start_up();
    for (int i = 0; i < TRST_OFFSETS; i++) begin
      whole[i] = 0;
      none[i]  = 0;
    end
    repeat (8) begin
      for (int offset = 0; offset < TRST_OFFSETS; offset++) begin
        instruction(CODE_COMP_MODE);
        word = random_cfg();
        to_shift(1'b0);
        shift(1024'(word), CFG_BITS, data_out);
        cycle(1'b1);
        cycle(1'b0);
        // the update leaves at this rising edge, and trst_n follows offset steps later
        #(offset * TRST_STEP + $urandom_range(0, TRST_STEP - 1));
        trst_n = 1'b0;
        #($urandom_range(1, 2 * TCK_PERIOD));
        @(negedge tck);
        trst_n = 1'b1;
        sys_wait(40);
        if (delivered.size() == 0) none[offset]++;
        else if (delivered.size() == 1 && delivered[0] === comp_cfg_t'(word)) whole[offset]++;
        else
          error($sformatf("offset %0d: %0d words delivered, first %h, sent %h", offset,
                          delivered.size(), delivered[0], word));
        delivered.delete();
        delivered_at.delete();
        idle(2);
        // the next word goes through untouched
        if ($urandom_range(1)) begin
          instruction(CODE_COMP_MODE);
          word = random_cfg();
          comp_scan(word, captured);
          sys_wait(40);
          expect_delivered('{word}, "update after trst_n");
        end
      end
    end
    for (int i = 0; i < TRST_OFFSETS; i++)
      $display("trst_n %0d to %0d ps after the update: delivered %0d, not delivered %0d",
               i * TRST_STEP, (i + 1) * TRST_STEP, whole[i], none[i]);
    if (none[0] == 0) error("no trst_n reached a word in flight");
    if (whole[TRST_OFFSETS-1] == 0) error("no word completed before a late trst_n");
  endtask

  // a tap access in the first tck cycle after trst_n ends
  task automatic test_first_cycle();
    logic [35:0] word;
    logic [35:0] captured;
    logic [1023:0] data_out;
    start_up();
    repeat (20) begin
      @(negedge tck);
      trst_n = 1'b0;
      tms = 1'b1;
      tck_wait($urandom_range(0, 3));
      // release anywhere in the cycle before the rising edge that leaves Test-Logic-Reset
      @(negedge tck);
      tms = 1'b0;
      #($urandom_range(1, TCK_PERIOD / 2 - 1));
      trst_n = 1'b1;
      @(posedge tck);
      #1;
      if (state != RTI) error("bench model not in Run-Test/Idle");
      dr_scan('0, IDCODE_BITS, data_out);
      if (data_out[31:0] !== IDCODE) error($sformatf("IDCODE %h just after trst_n", data_out[31:0]));
      instruction(CODE_COMP_MODE);
      word = random_cfg();
      comp_scan(word, captured);
      sys_wait(40);
      expect_delivered('{word}, "update just after trst_n");
    end
  endtask

  // an update that meets the previous word in flight is dropped and reported
  task automatic test_update_in_flight();
    logic [35:0] first;
    logic [35:0] captured;
    logic [35:0] expected[$];
    logic [1023:0] data_out;
    int unsigned dropped;
    start_up();
    instruction(CODE_COMP_MODE);
    @(posedge clk_sys);
    #1 comp_status = $urandom();
    idle(STATUS_LATENCY);
    dropped = 0;
    repeat (30) begin
      first = random_cfg();
      to_shift(1'b0);
      shift(1024'(first), CFG_BITS, data_out);
      update_to_idle();
      expected.push_back(first);
      // Select-DR, Capture-DR, Exit1-DR, Update-DR: the captured word goes out four edges later
      cycle(1'b1);
      cycle(1'b0);
      cycle(1'b1);
      cycle(1'b1);
      cycle(1'b0);
      idle(30);
      comp_scan('0, captured);
      if (captured[DROPPED_BIT]) dropped++;
      else expected.push_back(36'(comp_status));
      expected.push_back('0);
      sys_wait(40);
      comp_scan('0, captured);
      if (captured[DROPPED_BIT]) error("drop flag not cleared by the capture");
      expected.push_back('0);
      sys_wait(40);
      expect_delivered(expected, "updates in flight");
      expected.delete();
    end
    $display("%0d of 30 quick updates dropped, handshake busy for up to %0d tck edges", dropped,
             busy_longest);
    if (dropped == 0) error("no quick update met a word in flight");

    // updates spaced by the specified minimum are all taken
    repeat (30) begin
      to_shift(1'b0);
      shift('0, 1, data_out);
      update_to_idle();
      idle(UPDATE_SPACING - 6);
    end
    comp_scan('0, captured);
    if (captured[DROPPED_BIT])
      error($sformatf("update spaced by %0d tck edges dropped", UPDATE_SPACING));
    sys_wait(40);
    if (delivered.size() != 31)
      error($sformatf("%0d of 31 spaced updates delivered", delivered.size()));
    delivered.delete();
  endtask

  // every SIB opens and closes, and the chain grows by one segment per open SIB
  task automatic test_net_sibs();
    start_up();
    instruction(CODE_IJTAG);
    repeat (40) net_sibs(4'($urandom()));
    for (int i = 0; i < SIB_COUNT; i++) begin
      net_sibs(4'(1 << i));
      net_sibs('0);
    end
    net_sibs('1);
    // Test-Logic-Reset closes them, as a later IJTAG_ACCESS scan shows
    reset_tms();
    sibs_open = '0;
    instruction(CODE_IJTAG);
    net_sibs('0);
  endtask

  // a write and a read through each segment, refused writes and addresses outside a segment
  task automatic test_net_access();
    logic [31:0] value;
    logic [31:0] mask_values[5];
    start_up();
    instruction(CODE_IJTAG);
    net_sibs(4'b0001);
    // session control
    value = $urandom() & 32'h00FF_FFFF;
    net_expect(0, 1'b1, 12'h010, value, '0, 1'b0, "CFG_QTIMEOUT write");
    net_expect(0, 1'b0, 12'h010, '0, value, 1'b0, "CFG_QTIMEOUT read");
    apb_read_expect(12'h010, value, "CFG_QTIMEOUT written by the network");
    net_expect(0, 1'b0, 12'h020, '0, '0, 1'b0, "CMD read");
    net_expect(0, 1'b0, 12'h024, '0, '0, 1'b1, "STATUS outside the session segment");
    net_expect(0, 1'b1, 12'h02C, '0, '0, 1'b1, "CYCLES write outside the session segment");
    net_expect(0, 1'b1, 12'h012, '0, '0, 1'b1, "unaligned write");
    net_expect(0, 1'b0, 12'h010, '0, value, 1'b0, "CFG_QTIMEOUT after refused accesses");
    // status
    net_sibs(4'b0010);
    ctrl.predict = $urandom();
    net_expect(1, 1'b0, 12'h028, '0, ctrl.predict, 1'b0, "PREDICT read");
    net_expect(1, 1'b1, 12'h028, '1, '0, 1'b1, "PREDICT write");
    value = $urandom() & 32'h7;
    net_expect(1, 1'b1, 12'h03C, value, '0, 1'b0, "IRQ_EN write");
    apb_read_expect(12'h03C, value, "IRQ_EN written by the network");
    net_expect(1, 1'b0, 12'h004, '0, '0, 1'b1, "CFG_SESSION outside the status segment");
    // status: write-1-to-clear of IRQ_STATUS and FAULT
    @(posedge clk_sys);
    #1 ctrl.ev_done = 1'b1;
    ctrl.ev_fault_det = 1'b1;
    ctrl.ev_fault_inf = 1'b1;
    @(posedge clk_sys);
    #1 ctrl.ev_done = 1'b0;
    ctrl.ev_fault_det = 1'b0;
    ctrl.ev_fault_inf = 1'b0;
    net_expect(1, 1'b0, 12'h040, '0, 32'h1, 1'b0, "IRQ_STATUS after DONE");
    net_expect(1, 1'b1, 12'h040, 32'h1, '0, 1'b0, "IRQ_STATUS clear");
    net_expect(1, 1'b0, 12'h040, '0, 32'h0, 1'b0, "IRQ_STATUS after clear");
    net_expect(1, 1'b1, 12'h038, 32'h2, '0, 1'b0, "FAULT clear of INF");
    net_expect(1, 1'b0, 12'h038, '0, 32'h1, 1'b0, "FAULT after clear of INF");
    if (fault_det !== 1'b1 || fault_inf !== 1'b0) error("fault lines after a network clear");
    // diagnosis: DIAG_ROW, DIAG and the capture buffer with its wait state
    net_sibs(4'b0100);
    diag.result = $urandom();
    net_expect(2, 1'b0, 12'h044, '0, 32'(diag.result), 1'b0, "DIAG read");
    value = $urandom_range(0, 149);
    net_expect(2, 1'b1, 12'h048, value, '0, 1'b0, "DIAG_ROW write");
    for (int word = 0; word < 5; word++)
      net_expect(2, 1'b0, 12'h060 + 12'(4 * word), '0, diag_word(8'(value), 3'(word)), 1'b0,
                 "DIAG_DATA read");
    net_expect(2, 1'b1, 12'h060, '0, '0, 1'b1, "DIAG_DATA write");
    net_expect(2, 1'b0, 12'h04C, '0, '0, 1'b1, "MISR_LO outside the diagnosis segment");
    seq_busy = 1'b1;
    net_expect(2, 1'b0, 12'h064, '0, '0, 1'b1, "DIAG_DATA read while busy");
    seq_busy = 1'b0;
    // capture and X
    net_sibs(4'b1000);
    for (int word = 0; word < 5; word++) mask_values[word] = '0;
    value = $urandom() & 32'h1F_FFFF;
    net_expect(3, 1'b1, 12'h008, value, '0, 1'b0, "CFG_CAPTURE write");
    net_expect(3, 1'b0, 12'h008, '0, value, 1'b0, "CFG_CAPTURE read");
    for (int word = 0; word < 5; word++) begin
      value = $urandom();
      mask_values[word] = value;
      net_expect(3, 1'b1, 12'h080 + 12'(4 * word), value, '0, 1'b0, "ATE_MASK write");
      apb_read_expect(12'h080 + 12'(4 * word), value, "ATE_MASK written by the network");
    end
    seq_busy = 1'b1;
    net_expect(3, 1'b1, 12'h080, '0, '0, 1'b1, "ATE_MASK write while busy");
    seq_busy = 1'b0;
    apb_read_expect(12'h080, mask_values[0], "ATE_MASK0 kept");
    net_expect(3, 1'b0, 12'h010, '0, '0, 1'b1, "CFG_QTIMEOUT outside the capture segment");
    net_expect(3, 1'b0, 12'h098, '0, '0, 1'b1, "address past ATE_TP");
    // the last read's data stays through a write, and a capture before the answer shows ERR
    net_expect(3, 1'b0, 12'h084, '0, mask_values[1], 1'b0, "ATE_MASK1 read");
    begin
      segments_t words_in;
      segments_t words_out;
      logic [SIB_COUNT-1:0] sibs_seen;
      words_in = nop_words();
      words_in[3] = access_word(1'b0, 12'h084, '0);
      net_scan(words_in, sibs_open, words_out, sibs_seen);
      idle(1);
      net_scan(nop_words(), sibs_open, words_out, sibs_seen);
      if (words_out[3][45] !== 1'b1 || words_out[3][44:13] !== '0)
        error($sformatf("capture before the answer gave %h", words_out[3]));
      idle(NET_ANSWER_WAIT);
    end
  endtask

  // CFG_TP and ATE_TP in the capture and X segment, DIAG_OBS in the diagnosis segment, each
  // refused through the other segments
  task automatic test_net_tp();
    logic [31:0] value;
    logic [31:0] rdata;
    logic [7:0] row;
    bit err;
    start_up();
    instruction(CODE_IJTAG);
    apb_read_expect(12'h05C, '0, "CFG_TP reset value");
    apb_read_expect(12'h094, '0, "ATE_TP reset value");
    net_sibs(4'b1000);
    net_expect(3, 1'b1, 12'h05C, '1, '0, 1'b0, "CFG_TP write");
    net_expect(3, 1'b0, 12'h05C, '0, 32'h1, 1'b0, "CFG_TP read");
    apb_read_expect(12'h05C, 32'h1, "CFG_TP written by the network");
    value = $urandom();
    net_expect(3, 1'b1, 12'h094, value, '0, 1'b0, "ATE_TP write");
    net_expect(3, 1'b0, 12'h094, '0, value, 1'b0, "ATE_TP read");
    apb_read_expect(12'h094, value, "ATE_TP written by the network");
    if (ctrl.cfg.tp.enable !== 1'b1 || ctrl.cfg.ate_tp !== value)
      error($sformatf("cfg.tp %b cfg.ate_tp %h after the network writes", ctrl.cfg.tp,
                      ctrl.cfg.ate_tp));
    seq_busy = 1'b1;
    net_expect(3, 1'b1, 12'h05C, '0, '0, 1'b1, "CFG_TP write while busy");
    net_expect(3, 1'b1, 12'h094, '0, '0, 1'b1, "ATE_TP write while busy");
    apb(1'b1, 12'h094, '0, rdata, err);
    if (!err) error("APB write of ATE_TP accepted while busy");
    seq_busy = 1'b0;
    apb_read_expect(12'h05C, 32'h1, "CFG_TP kept");
    apb_read_expect(12'h094, value, "ATE_TP kept");
    net_expect(3, 1'b0, 12'h074, '0, '0, 1'b1, "DIAG_OBS outside the capture segment");

    // DIAG_OBS is word 5 of the capture buffer port
    net_sibs(4'b0100);
    row = 8'($urandom());
    net_expect(2, 1'b1, 12'h048, 32'(row), '0, 1'b0, "DIAG_ROW write");
    net_expect(2, 1'b0, 12'h074, '0, diag_word(row, 3'd5), 1'b0, "DIAG_OBS read");
    apb_read_expect(12'h074, diag_word(row, 3'd5), "DIAG_OBS read over APB");
    net_expect(2, 1'b1, 12'h074, '0, '0, 1'b1, "DIAG_OBS write");
    seq_busy = 1'b1;
    net_expect(2, 1'b0, 12'h074, '0, '0, 1'b1, "DIAG_OBS read while busy");
    apb(1'b0, 12'h074, '0, rdata, err);
    if (!err) error("APB read of DIAG_OBS accepted while busy");
    seq_busy = 1'b0;
    net_expect(2, 1'b0, 12'h05C, '0, '0, 1'b1, "CFG_TP outside the capture segment");
    net_expect(2, 1'b1, 12'h094, '0, '0, 1'b1, "ATE_TP outside the capture segment");

    // neither is in the session control or status segment
    net_sibs(4'b0011);
    net_expect(0, 1'b0, 12'h05C, '0, '0, 1'b1, "CFG_TP outside the capture segment");
    net_expect(1, 1'b0, 12'h094, '0, '0, 1'b1, "ATE_TP outside the capture segment");
    net_expect(1, 1'b0, 12'h074, '0, '0, 1'b1, "DIAG_OBS outside the diagnosis segment");
  endtask

  // CFG_TP and ATE_TP written over APB while idle and refused while busy, and DIAG_OBS read-only
  // with the one wait state of a capture buffer read
  task automatic test_apb_tp();
    logic [31:0] value;
    logic [31:0] rdata;
    longint unsigned first;
    longint unsigned last;
    bit err;
    start_up();
    value = $urandom();
    apb(1'b1, 12'h05C, '1, rdata, err);
    if (err) error("APB write of CFG_TP refused while idle");
    apb(1'b1, 12'h094, value, rdata, err);
    if (err) error("APB write of ATE_TP refused while idle");
    apb_read_expect(12'h05C, 32'h1, "CFG_TP written over APB");
    apb_read_expect(12'h094, value, "ATE_TP written over APB");
    if (ctrl.cfg.tp.enable !== 1'b1 || ctrl.cfg.ate_tp !== value)
      error($sformatf("cfg.tp %b cfg.ate_tp %h after the APB writes", ctrl.cfg.tp, ctrl.cfg.ate_tp));

    seq_busy = 1'b1;
    apb(1'b1, 12'h05C, '0, rdata, err);
    if (!err) error("APB write of CFG_TP accepted while busy");
    apb(1'b1, 12'h094, ~value, rdata, err);
    if (!err) error("APB write of ATE_TP accepted while busy");
    seq_busy = 1'b0;
    apb_read_expect(12'h05C, 32'h1, "CFG_TP kept");
    apb_read_expect(12'h094, value, "ATE_TP kept");
    apb(1'b1, 12'h05C, '0, rdata, err);
    if (err) error("APB write of CFG_TP refused after busy");
    apb_read_expect(12'h05C, '0, "CFG_TP cleared over APB");

    apb(1'b1, 12'h074, '1, rdata, err);
    if (!err) error("APB write of DIAG_OBS accepted");
    @(posedge clk_sys);
    #1 apb_setup(1'b0, 12'h074, '0);
    apb_complete(rdata, err, first, last);
    if (err || rdata !== diag_word(8'h00, 3'd5) || last != first + 1)
      error($sformatf("DIAG_OBS read gave %h (err %0d) after %0d wait states", rdata, err,
                      last - first));
  endtask

  // several open segments are taken in SIB order, one after another
  task automatic test_net_order();
    segments_t words_in;
    segments_t words_out;
    logic [SIB_COUNT-1:0] sibs_seen;
    logic [31:0] capture_value[2];
    start_up();
    instruction(CODE_IJTAG);
    net_sibs(4'b1111);
    repeat (10) begin
      capture_value[0] = $urandom() & 32'h1F_FFFF;
      capture_value[1] = $urandom() & 32'h1F_FFFF;
      words_in[0] = access_word(1'b1, 12'h008, capture_value[0]);
      words_in[1] = access_word(1'b0, 12'h024, '0);
      words_in[2] = access_word(1'b0, 12'h008, '0);
      words_in[3] = access_word(1'b1, 12'h008, capture_value[1]);
      net_log.delete();
      net_scan(words_in, sibs_open, words_out, sibs_seen);
      idle(NET_ANSWER_WAIT);
      if (net_log.size() != 3) begin
        error($sformatf("%0d network accesses for three segments in range", net_log.size()));
      end else begin
        if (net_log[0].addr !== 12'h008 || net_log[1].addr !== 12'h024 ||
            net_log[2].addr !== 12'h008 || !net_log[2].write)
          error("segments not taken in SIB order");
        for (int i = 1; i < 3; i++)
          if (net_log[i].cycle <= net_log[i-1].cycle) error("two segments in one cycle");
      end
      apb_read_expect(12'h008, capture_value[1], "CFG_CAPTURE after two segment writes");
      net_scan(nop_words(), sibs_open, words_out, sibs_seen);
      idle(NET_ANSWER_WAIT);
      if (words_out[0][45] !== 1'b0 || words_out[1][45] !== 1'b0 || words_out[2][45] !== 1'b1 ||
          words_out[3][45] !== 1'b0)
        error($sformatf("ERR bits %b%b%b%b after one update", words_out[3][45], words_out[2][45],
                        words_out[1][45], words_out[0][45]));
    end
  endtask

  // answer latency, and an update that meets an access in flight
  task automatic test_net_timing();
    segments_t words_in;
    segments_t words_out;
    logic [SIB_COUNT-1:0] sibs_seen;
    logic [31:0] value;
    int unsigned longest;
    start_up();
    instruction(CODE_IJTAG);
    net_sibs(4'b1000);
    value = $urandom();
    net_expect(3, 1'b1, 12'h088, value, '0, 1'b0, "ATE_MASK2 write");
    longest = 0;
    repeat (30) begin
      int unsigned wait_cycles;
      wait_cycles = 0;
      forever begin
        words_in = nop_words();
        words_in[3] = access_word(1'b0, 12'h088, '0);
        net_scan(words_in, sibs_open, words_out, sibs_seen);
        idle(wait_cycles);
        net_scan(nop_words(), sibs_open, words_out, sibs_seen);
        idle(NET_ANSWER_WAIT);
        if (words_out[3][45] === 1'b0) break;
        if (words_out[3][44:0] !== {32'h0, 12'h088, 1'b0})
          error($sformatf("capture before the answer gave %h", words_out[3]));
        wait_cycles++;
        if (wait_cycles > NET_ANSWER_WAIT) break;
      end
      if (words_out[3][44:13] !== value) error("read after the wait gave the wrong data");
      if (wait_cycles > longest) longest = wait_cycles;
    end
    $display("answer loaded after %0d tck cycles in Run-Test/Idle at most", longest);
    if (longest > NET_ANSWER_WAIT) error("answer later than the specified wait");

    // an update that meets the previous transfer is dropped and reported once: a second update
    // straight through Select-DR, Capture-DR and Exit1-DR after k cycles in Run-Test/Idle
    longest = 0;
    for (int k = 0; k < 2 * NET_ANSWER_WAIT; k++) begin
      value = $urandom();
      words_in = nop_words();
      words_in[3] = access_word(1'b1, 12'h08C, value);
      net_scan(words_in, sibs_open, words_out, sibs_seen);
      idle(k);
      cycle(1'b1);
      cycle(1'b0);
      cycle(1'b1);
      update_to_idle();
      idle(NET_ANSWER_WAIT);
      net_scan(nop_words(), sibs_open, words_out, sibs_seen);
      idle(NET_ANSWER_WAIT);
      apb_read_expect(12'h08C, value, "ATE_MASK3 after a quick second update");
      if (words_out[3][45] === 1'b1) begin
        if (k + 1 > longest) longest = k + 1;
      end else if (words_out[3][44:13] !== value) begin
        error($sformatf("second update after %0d cycles read %h", k, words_out[3][44:13]));
      end
    end
    // the update edges are k + 5 tck cycles apart
    $display("second update dropped up to %0d tck cycles after the first", longest + 4);
    if (longest == 0) error("no quick second update was dropped");
    if (longest + 4 >= NET_UPDATE_SPACING)
      error($sformatf("update %0d tck cycles after the previous one dropped", longest + 4));
  endtask

  // APB and network writes to one register in the same cycle and one or two cycles apart
  task automatic test_net_meet_write();
    segments_t words_in;
    segments_t words_out;
    logic [SIB_COUNT-1:0] sibs_seen;
    int unsigned seen[int];
    start_up();
    instruction(CODE_IJTAG);
    net_sibs(4'b1000);
    repeat (60) begin
      int offset;
      longint unsigned request_cycle;
      longint unsigned apb_first;
      longint unsigned apb_last;
      logic [31:0] apb_value;
      logic [31:0] net_value;
      logic [31:0] rdata;
      bit err;
      int d;
      offset = int'($urandom_range(0, 4)) - 2;
      apb_value = $urandom();
      net_value = $urandom();
      words_in = nop_words();
      words_in[3] = access_word(1'b1, 12'h080, net_value);
      net_log.delete();
      fork
        net_scan(words_in, sibs_open, words_out, sibs_seen);
        begin
          // the request leaves its synchronizer in cycle b, and the access starts near b + 3
          do @(negedge clk_sys); while (u_dut.u_net.u_request_handshake.request_dst !== 1'b1);
          request_cycle = sys_cycle;
          if (debug) $display("[%0t] request seen in cycle %0d", $time, request_cycle);
          while (longint'(sys_cycle) < longint'(request_cycle) + 2 + offset) @(negedge clk_sys);
          apb_setup(1'b1, 12'h080, apb_value);
          apb_complete(rdata, err, apb_first, apb_last);
        end
      join
      idle(NET_ANSWER_WAIT);
      if (err || apb_last != apb_first) error("APB write next to a network write waited or failed");
      if (net_log.size() != 1) begin
        error($sformatf("%0d network accesses for one write", net_log.size()));
        continue;
      end
      d = int'(apb_first) - int'(net_first_valid);
      if (!seen.exists(d)) seen[d] = 0;
      seen[d]++;
      if (net_log[0].cycle != net_first_valid + (d == 0 ? 1 : 0))
        error($sformatf("APB %0d cycles after the network: network write applied in cycle %0d, presented in %0d",
                        d, net_log[0].cycle, net_first_valid));
      apb_read_expect(12'h080, d <= 0 ? net_value : apb_value,
                      $sformatf("ATE_MASK0 with the APB write %0d cycles after the network's", d));
    end
    foreach (seen[d]) $display("APB access %0d cycles after the network's: %0d times", d, seen[d]);
    for (int d = -1; d <= 1; d++)
      if (!seen.exists(d)) error($sformatf("no APB write %0d cycles after a network write", d));
  endtask

  // commands from APB and the network meeting at the one command port
  task automatic test_net_meet_cmd();
    segments_t words_in;
    segments_t words_out;
    logic [SIB_COUNT-1:0] sibs_seen;
    int unsigned seen[int];
    start_up();
    instruction(CODE_IJTAG);
    net_sibs(4'b0001);
    repeat (60) begin
      int offset;
      longint unsigned request_cycle;
      longint unsigned apb_first;
      longint unsigned apb_last;
      logic [31:0] rdata;
      bit apb_err;
      int d;
      command_t first;
      command_t second;
      bit apb_first_taken;
      offset = int'($urandom_range(0, 6)) - 3;
      seq_busy = 1'b0;
      commands.delete();
      words_in = nop_words();
      words_in[0] = access_word(1'b1, 12'h020, 32'h0000_0201);
      fork
        net_scan(words_in, sibs_open, words_out, sibs_seen);
        begin
          do @(negedge clk_sys); while (u_dut.u_net.u_request_handshake.request_dst !== 1'b1);
          request_cycle = sys_cycle;
          if (debug) $display("[%0t] request seen in cycle %0d", $time, request_cycle);
          while (longint'(sys_cycle) < longint'(request_cycle) + 2 + offset) @(negedge clk_sys);
          apb_setup(1'b1, 12'h020, 32'h0000_0101);
          apb_complete(rdata, apb_err, apb_first, apb_last);
        end
      join
      idle(NET_ANSWER_WAIT + 8);
      net_scan(nop_words(), sibs_open, words_out, sibs_seen);
      idle(NET_ANSWER_WAIT);
      if (commands.size() != 2) begin
        error($sformatf("%0d commands reached the sequencer, expected 2", commands.size()));
        continue;
      end
      d = int'(apb_first) - int'(net_first_valid);
      if (!seen.exists(d)) seen[d] = 0;
      seen[d]++;
      first = commands[0];
      second = commands[1];
      apb_first_taken = d <= 0;
      if ((first.cmd.slice == 5'd1) != apb_first_taken)
        error($sformatf("APB %0d cycles after the network: slice %0d taken first", d,
                        first.cmd.slice));
      if (first.refused || !second.refused)
        error($sformatf("APB %0d cycles after the network: refused %0d then %0d", d,
                        first.refused, second.refused));
      // the second command waited, so it reaches the sequencer in the cycle after the answer
      if (second.taken != first.answered + 1 && (apb_first_taken || apb_first <= first.answered))
        error($sformatf("second command taken at %0d, first answered at %0d", second.taken,
                        first.answered));
      if (apb_err != (first.cmd.slice != 5'd1))
        error($sformatf("APB command completed with pslverr %0d", apb_err));
      if (words_out[0][45] !== (first.cmd.slice == 5'd1))
        error($sformatf("network command captured ERR %b", words_out[0][45]));
    end
    foreach (seen[d]) $display("APB command %0d cycles after the network's: %0d times", d, seen[d]);
    for (int d = -1; d <= 1; d++)
      if (!seen.exists(d)) error($sformatf("no APB command %0d cycles after a network command", d));
    seq_busy = 1'b0;
  endtask

  // a scan whose update sends words_in, leaving the tap in Run-Test/Idle at the edge after
  // Update-DR, without waiting
  task automatic net_send(input segments_t words_in);
    segments_t words_out;
    logic [SIB_COUNT-1:0] sibs_seen;
    net_scan(words_in, sibs_open, words_out, sibs_seen);
  endtask

  // two writes in one update, cut by a jtag reset: both or neither arrive, each at most once
  task automatic net_torn_check(input logic [31:0] timeout_old, input logic [31:0] mask_old,
                                input logic [31:0] timeout_new, input logic [31:0] mask_new,
                                output bit delivered);
    int unsigned timeout_writes;
    int unsigned mask_writes;
    timeout_writes = 0;
    mask_writes = 0;
    foreach (net_log[i]) begin
      if (net_log[i].write && net_log[i].addr == 12'h010) timeout_writes++;
      if (net_log[i].write && net_log[i].addr == 12'h084) mask_writes++;
    end
    delivered = timeout_writes == 1;
    if (timeout_writes > 1 || timeout_writes != mask_writes)
      error($sformatf("torn update: %0d CFG_QTIMEOUT and %0d ATE_MASK1 writes", timeout_writes,
                      mask_writes));
    apb_read_expect(12'h010, delivered ? timeout_new : timeout_old, "CFG_QTIMEOUT after a torn update");
    apb_read_expect(12'h084, delivered ? mask_new : mask_old, "ATE_MASK1 after a torn update");
  endtask

  // after a jtag reset every SIB is closed and every segment cleared
  task automatic net_check_cleared();
    segments_t words_out;
    logic [SIB_COUNT-1:0] sibs_seen;
    instruction(CODE_IJTAG);
    net_scan(nop_words(), 4'b1001, words_out, sibs_seen);
    idle(NET_ANSWER_WAIT);
    net_scan(nop_words(), sibs_open, words_out, sibs_seen);
    idle(NET_ANSWER_WAIT);
    if (words_out[0] !== '0 || words_out[3] !== '0)
      error($sformatf("segments not cleared by the jtag reset: %h %h", words_out[0], words_out[3]));
  endtask

  task automatic test_net_trst();
    segments_t words_in;
    logic [31:0] timeout_value;
    logic [31:0] mask_value;
    int unsigned whole[TRST_OFFSETS];
    int unsigned none[TRST_OFFSETS];
    start_up();
    timeout_value = CFG_QTIMEOUT_RESET;
    mask_value = '0;
    for (int i = 0; i < TRST_OFFSETS; i++) begin
      whole[i] = 0;
      none[i]  = 0;
    end
    repeat (4) begin
      for (int offset = 0; offset < TRST_OFFSETS; offset++) begin
        logic [31:0] timeout_next;
        logic [31:0] mask_next;
        bit delivered;
        instruction(CODE_IJTAG);
        net_sibs(4'b1001);
        timeout_next = $urandom() & 32'h00FF_FFFF;
        mask_next = $urandom();
        words_in = nop_words();
        words_in[0] = access_word(1'b1, 12'h010, timeout_next);
        words_in[3] = access_word(1'b1, 12'h084, mask_next);
        net_log.delete();
        fork
          net_send(words_in);
          begin
            // the update leaves at this rising edge, and trst_n follows offset steps later
            @(posedge tck iff state == UPD_DR);
            #(offset * TRST_STEP + $urandom_range(0, TRST_STEP - 1));
            trst_n = 1'b0;
          end
        join
        #($urandom_range(1, 2 * TCK_PERIOD));
        @(negedge tck);
        tms = 1'b0;
        trst_n = 1'b1;
        sibs_open = '0;
        idle(2);
        sys_wait(60);
        net_torn_check(timeout_value, mask_value, timeout_next, mask_next, delivered);
        if (delivered) begin
          whole[offset]++;
          timeout_value = timeout_next;
          mask_value = mask_next;
        end else begin
          none[offset]++;
        end
        if ($urandom_range(1)) net_check_cleared();
      end
    end
    for (int i = 0; i < TRST_OFFSETS; i++)
      $display("trst_n %0d to %0d ps after the update: delivered %0d, not delivered %0d",
               i * TRST_STEP, (i + 1) * TRST_STEP, whole[i], none[i]);
    if (none[0] == 0) error("no trst_n reached an update in flight");
    if (whole[TRST_OFFSETS-1] == 0) error("no update completed before a late trst_n");
  endtask

  // Test-Logic-Reset through tms right after the update
  task automatic test_net_tlr();
    segments_t words_in;
    logic [31:0] timeout_value;
    logic [31:0] mask_value;
    int unsigned whole;
    int unsigned none;
    start_up();
    timeout_value = CFG_QTIMEOUT_RESET;
    mask_value = '0;
    whole = 0;
    none = 0;
    repeat (40) begin
      logic [31:0] timeout_next;
      logic [31:0] mask_next;
      bit delivered;
      instruction(CODE_IJTAG);
      net_sibs(4'b1001);
      timeout_next = $urandom() & 32'h00FF_FFFF;
      mask_next = $urandom();
      words_in = nop_words();
      words_in[0] = access_word(1'b1, 12'h010, timeout_next);
      words_in[3] = access_word(1'b1, 12'h084, mask_next);
      net_log.delete();
      // Update-DR, Run-Test/Idle for a few cycles, then three tms = 1 reach Test-Logic-Reset
      net_send(words_in);
      idle($urandom_range(0, 3));
      repeat (3) cycle(1'b1);
      idle(1);
      sibs_open = '0;
      sys_wait(60);
      net_torn_check(timeout_value, mask_value, timeout_next, mask_next, delivered);
      if (delivered) begin
        whole++;
        timeout_value = timeout_next;
        mask_value = mask_next;
      end else begin
        none++;
      end
      net_check_cleared();
    end
    $display("Test-Logic-Reset after the update: delivered %0d, not delivered %0d", whole, none);
  endtask

  // a network access right after trst_n ends
  task automatic test_net_first_cycle();
    logic [31:0] value;
    start_up();
    repeat (10) begin
      @(negedge tck);
      trst_n = 1'b0;
      tms = 1'b1;
      tck_wait($urandom_range(0, 3));
      @(negedge tck);
      tms = 1'b0;
      #($urandom_range(1, TCK_PERIOD / 2 - 1));
      trst_n = 1'b1;
      sibs_open = '0;
      @(posedge tck);
      #1;
      instruction(CODE_IJTAG);
      net_sibs(4'b0001);
      value = $urandom() & 32'hFFFF_FFFC;
      net_expect(0, 1'b1, 12'h014, value, '0, 1'b0, "CFG_OTP_BASE write after trst_n");
      net_expect(0, 1'b0, 12'h014, '0, value, 1'b0, "CFG_OTP_BASE read after trst_n");
    end
  endtask

  // tck copy of COMP_STATUS against the words the system domain offered since the last reset,
  // and network answers, of which none is owed after a reset until the next access
  localparam int unsigned STATUS_W = $bits(comp_status_t);

  bit status_probe = 1'b0;
  bit answer_probe = 1'b0;
  bit status_offered[logic [STATUS_W-1:0]];
  int unsigned status_taken = 0;

  always @(negedge clk_sys) begin
    if (status_probe && rst === 1'b0 && ctrl.jtag_reset === 1'b0)
      status_offered[comp_status] = 1'b1;
  end

  always @(negedge tck) begin
    if (status_probe) begin
      if (u_dut.u_status_handshake.dst_valid === 1'b1) begin
        status_taken++;
        if (!status_offered.exists(u_dut.comp_status_tck))
          error($sformatf("tck side took COMP_STATUS %h, not offered since the reset",
                          u_dut.comp_status_tck));
      end else if (u_dut.comp_status_tck !== '0 &&
                   !status_offered.exists(u_dut.comp_status_tck)) begin
        error($sformatf("tck copy of COMP_STATUS is %h, not offered since the reset",
                        u_dut.comp_status_tck));
      end
    end
    if (answer_probe && u_dut.u_net.u_answer_handshake.dst_valid === 1'b1)
      error("network answer taken with no access since the reset");
  end

  function automatic comp_status_t fresh_status(input comp_status_t previous);
    comp_status_t value;
    do value = comp_status_t'($urandom()); while (value == '0 || value == previous);
    return value;
  endfunction

  // Resets with tck stopped: trst_n falls with the system reset at power-up and with or without
  // it later. Before the later ones tck is parked at a random point of the status refresh, in
  // half of them shortly after a network read. tck starts 2 to 40 clk_sys cycles after the
  // release with tms low at its first edge.
  task automatic test_status_power_up();
    logic [35:0] word;
    logic [35:0] captured;
    segments_t words_in;
    int unsigned status_left;
    int unsigned answer_left;
    int unsigned reads;
    status_left = 0;
    answer_left = 0;
    reads = 0;
    status_probe = 1'b1;
    comp_status = fresh_status('0);
    for (int round = 0; round < STATUS_ROUNDS; round++) begin
      bit system;
      system = round == 0 || $urandom_range(1);
      if (round > 0) begin
        if ($urandom_range(1)) begin
          instruction(CODE_IJTAG);
          net_sibs(4'b0001);
          words_in = nop_words();
          words_in[0] = access_word(1'b0, 12'h010, '0);
          net_send(words_in);
          idle($urandom_range(0, 10));
          reads++;
        end
        #($urandom_range(1, TCK_PERIOD));
        tck_running = 1'b0;
        #(2 * TCK_PERIOD);
        #($urandom_range(1, SYS_HIGH + SYS_LOW));
      end
      trst_n = 1'b0;
      answer_probe = 1'b1;
      sibs_open = '0;
      if (system) begin
        rst_sys_n = 1'b0;
        rst = 1'b1;
      end

      // a new value once the system domain holds the status source in reset
      do @(posedge clk_sys); while (ctrl.jtag_reset !== 1'b1);
      #1;
      status_offered.delete();
      comp_status = fresh_status(comp_status);
      sys_wait(POWER_UP_RESET - 4);
      #($urandom_range(1, SYS_HIGH + SYS_LOW - 2));
      trst_n = 1'b1;
      rst_sys_n = 1'b1;
      if (system) begin
        sys_wait(2);
        #1 rst = 1'b0;
      end

      sys_wait($urandom_range(2, 40));
      tms = 1'b0;
      tck_running = 1'b1;
      @(posedge tck);
      @(negedge tck);
      if (u_dut.u_status_handshake.request_dst === 1'b1 &&
          u_dut.u_status_handshake.request_seen === 1'b1 &&
          u_dut.u_status_handshake.acknowledge === 1'b0) begin
        status_left++;
        if (debug)
          $display("[%0t] round %0d: status request level from before the reset", $time, round);
      end
      if (u_dut.u_net.u_answer_handshake.request_dst === 1'b1 &&
          u_dut.u_net.u_answer_handshake.request_seen === 1'b1 &&
          u_dut.u_net.u_answer_handshake.acknowledge === 1'b0) begin
        answer_left++;
        if (debug)
          $display("[%0t] round %0d: answer request level from before the reset", $time, round);
      end
      @(posedge tck);
      #1;
      instruction(CODE_COMP_MODE);
      word = random_cfg();
      comp_scan(word, captured);
      if (captured[15:0] !== comp_status)
        error($sformatf("first COMP_STATUS capture after the reset %h, expected %h", captured[15:0],
                        comp_status));
      sys_wait(40);
      expect_delivered('{word}, "update after a reset with tck stopped");
      idle($urandom_range(0, 30));
      answer_probe = 1'b0;
    end
    $display("%0d restarts, %0d after a network read, %0d words of COMP_STATUS taken",
             STATUS_ROUNDS, reads, status_taken);
    $display("request level from before the reset at a restart: status %0d, answers %0d",
             status_left, answer_left);
    if (status_left == 0) error("no restart found a status request level from before the reset");
    status_probe = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "idcode";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    tck_low += $urandom_range(200) - 100;
    tck_high += $urandom_range(200) - 100;
    #($urandom_range(1, TCK_PERIOD));
    case (test_name)
      "idcode": test_idcode();
      "bypass": test_bypass();
      "ijtag_closed": test_ijtag_closed();
      "comp_update": test_comp_update();
      "status_capture": test_status_capture();
      "status_after_reset": test_status_after_reset();
      "status_power_up": test_status_power_up();
      "trst_pulse": test_trst_pulse();
      "tlr": test_tlr();
      "trst_static": test_trst_static();
      "trst_transfer": test_trst_transfer();
      "first_cycle": test_first_cycle();
      "update_in_flight": test_update_in_flight();
      "net_sibs": test_net_sibs();
      "net_access": test_net_access();
      "net_tp": test_net_tp();
      "apb_tp": test_apb_tp();
      "net_order": test_net_order();
      "net_timing": test_net_timing();
      "net_meet_write": test_net_meet_write();
      "net_meet_cmd": test_net_meet_cmd();
      "net_trst": test_net_trst();
      "net_tlr": test_net_tlr();
      "net_first_cycle": test_net_first_cycle();
      default: error($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

  initial begin
    #(64'd15625 * 4000000);
    $display("error: cycle watchdog");
    $display("FAIL (cycle watchdog)");
    $finish;
  end

endmodule
