  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_COMP_MODE = 4'h8;
  localparam logic [3:0] IR_IJTAG = 4'h9;
  localparam logic [3:0] IR_BYPASS = 4'hF;
  localparam logic [3:0] IR_CAPTURE = 4'b0001;
  localparam logic [31:0] IDCODE_VALUE = 32'h1574_E0A3;
  localparam int unsigned COMP_CFG_BITS = 36;
  localparam int unsigned SIB_COUNT = 4;

  // COMP_STATUS bits
  localparam int unsigned CS_REQUESTED = 0;
  localparam int unsigned CS_ENTERED = 1;
  localparam int unsigned CS_RUNNING = 2;
  localparam int unsigned CS_REFUSED = 3;
  localparam int unsigned CS_OVERRUN = 4;
  localparam int unsigned CS_ENDED = 5;
  localparam int unsigned CS_K_SMALL = 6;

  localparam int unsigned ST_ATE = 19;
  localparam int unsigned PHASE_ATE = 10;
  localparam int unsigned PHASE_LOCKOUT = 11;

  function automatic logic [35:0] comp_word(bit start, int unsigned chain_len, int unsigned warmup, int unsigned k,
                                            int unsigned patterns, bit stop);
    return 36'(start) | (36'(chain_len & 255) << 1) | (36'(warmup & 15) << 9) | (36'(k & 63) << 13)
        | (36'(patterns & 16'hFFFF) << 19) | (36'(stop) << 35);
  endfunction

  function automatic int unsigned k_min(session_cfg_t cfg);
    return 20 + (window_length(cfg) + 1) / 2;
  endfunction

  // instruction scan; the capture pattern is checked every time
  task automatic jtag_ir(input logic [3:0] code);
    logic [3:0] captured;
    u_jtag.ir_scan(code, captured);
    check_eq(captured, IR_CAPTURE, $sformatf("IR capture with instruction 0x%0h", code));
  endtask

  // COMP_CFG scan: word goes in, the captured COMP_STATUS comes out. The
  // frequent helpers run in one process each, so their code exists once.
  bit comp_request;
  logic [35:0] comp_request_word;
  logic [35:0] comp_answer;

  task automatic comp_scan(input logic [35:0] word, output logic [35:0] captured);
    wait (!comp_request);
    comp_request_word = word;
    comp_request = 1;
    wait (!comp_request);
    captured = comp_answer;
  endtask

  initial begin
    forever begin
      wait (comp_request);
      comp_scan_body(comp_request_word, comp_answer);
      comp_request = 0;
    end
  end

  task automatic comp_scan_body(input logic [35:0] word, output logic [35:0] captured);
    logic [1023:0] data_out;
    jtag_ir(IR_COMP_MODE);
    u_jtag.dr_scan(1024'(word), COMP_CFG_BITS, data_out);
    captured = data_out[35:0];
    check_eq(captured[35:16], 0, "COMP_CFG capture above bit 15");
  endtask

  task automatic comp_status_tap(output logic [15:0] value);
    logic [35:0] captured;
    comp_scan('0, captured);
    value = captured[15:0];
  endtask

  task automatic comp_status_apb(output logic [15:0] value);
    logic [31:0] word;
    reg_read(A_COMP_STATUS, word);
    check_eq(word[31:16], 0, "COMP_STATUS reserved bits");
    value = word[15:0];
  endtask

  // poll through the TAP, as a tester does, until any bit of mask is set
  task automatic poll_comp_status(input logic [15:0] mask, input int unsigned limit, output logic [15:0] value);
    for (int unsigned n = 0; n < limit; n++) begin
      comp_status_tap(value);
      if ((value & mask) != 0) return;
    end
    fail($sformatf("COMP_STATUS 0x%04h through the TAP: none of 0x%04h within %0d scans", value, mask, limit));
  endtask

  // both views agree once nothing changes
  task automatic compare_comp_status(input string what, output logic [15:0] value);
    logic [15:0] apb_value;
    logic [15:0] tap_value;
    comp_status_apb(apb_value);
    u_jtag.idle(16);
    comp_status_tap(tap_value);
    check_eq(tap_value, apb_value, {what, ": COMP_STATUS through the TAP vs APB"});
    value = apb_value;
  endtask

  // length of the selected data register, and its capture
  task automatic dr_length(input int unsigned length, output logic [1023:0] captured, input string what);
    logic [1023:0] data_in;
    logic [1023:0] data_out;
    logic [15:0] pattern;
    pattern = 16'(xorshift(x_state)) | 16'h8001;
    data_in = 1024'(pattern);
    u_jtag.dr_scan(data_in, length + 16, data_out);
    check_eq(16'(data_out >> length), pattern, $sformatf("%s: data register of %0d bits", what, length));
    captured = data_out;
  endtask

  task automatic t_tap_idcode_bypass();
    session_cfg_t cfg;
    logic [1023:0] captured;
    logic [15:0] status;
    int unsigned length;
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);

    // idcode after trst_n
    dr_length(32, captured, "after trst_n");
    check_eq(captured[31:0], IDCODE_VALUE, "IDCODE after trst_n");

    // every instruction code
    comp_status_apb(status);
    for (int code = 0; code < 16; code++) begin
      jtag_ir(4'(code));
      case (4'(code))
        IR_IDCODE: length = 32;
        IR_COMP_MODE: length = COMP_CFG_BITS;
        IR_IJTAG: length = SIB_COUNT;
        default: length = 1;
      endcase
      dr_length(length, captured, $sformatf("instruction 0x%0h", code));
      case (4'(code))
        IR_IDCODE: check_eq(captured[31:0], IDCODE_VALUE, "IDCODE capture");
        IR_COMP_MODE: check_eq(captured[35:0], 36'(status), "COMP_CFG capture at reset");
        IR_IJTAG: ;
        default: check_eq(captured[0], 0, $sformatf("BYPASS capture with instruction 0x%0h", code));
      endcase
    end

    // Test-Logic-Reset by tms
    jtag_ir(IR_BYPASS);
    u_jtag.reset_tms();
    dr_length(32, captured, "after Test-Logic-Reset");
    check_eq(captured[31:0], IDCODE_VALUE, "IDCODE after Test-Logic-Reset");

    // trst_n in Run-Test/Idle
    jtag_ir(IR_BYPASS);
    u_jtag.idle(3);
    #(TCK_HALF / 3);
    trst_n = 1'b0;
    #(3 * TCK_HALF);
    trst_n = 1'b1;
    u_jtag.idle(2);
    dr_length(32, captured, "after a second trst_n");
    check_eq(captured[31:0], IDCODE_VALUE, "IDCODE after a second trst_n");

    $display("tap_idcode_bypass: tdo_en checked at %0d tck edges", u_jtag.tdo_en_checks);
    check(u_jtag.tdo_en_checks > 500, "tdo_en checked at every tck edge");
  endtask

  // K_MIN for several trains, and the refusal bits, through both views
  task automatic t_tap_comp_status();
    session_cfg_t cfg;
    logic [15:0] value;
    logic [35:0] captured;
    int unsigned requests;
    cfg = default_cfg();
    start_test(cfg);
    u_jtag.idle(2);
    compare_comp_status("reset", value);
    check_eq(value, 16'h1700, "COMP_STATUS reset value");

    for (int variant = 0; variant < 6; variant++) begin
      cfg = default_cfg();
      case (variant)
        0: cfg.pulses = '{1, 1, 1, 1};
        1: cfg.pulses = '{4, 4, 4, 4};
        2: begin
          cfg.pulses = '{4, 4, 4, 4};
          cfg.stagger = 1;
        end
        3: begin
          cfg.pulses = '{1, 2, 3, 4};
          cfg.stagger = 1;
          cfg.group_mask = 4'b0010;
        end
        4: begin
          cfg.pulses = '{3, 1, 2, 1};
          cfg.group_mask = 4'b0001;
        end
        default: ;
      endcase
      reg_write(A_CFG_CAPTURE, capture_word(cfg));
      compare_comp_status($sformatf("CFG_CAPTURE 0x%08h", capture_word(cfg)), value);
      check_eq(value[15:8], k_min(cfg), $sformatf("K_MIN for CFG_CAPTURE 0x%08h", capture_word(cfg)));
    end

    // a refusal for K below K_MIN, then for PATTERNS 0
    requests = u_qdev.requests;
    comp_scan(comp_word(1, 20, 2, k_min(cfg) - 1, 4, 0), captured);
    repeat (100) @(posedge clk_sys);
    compare_comp_status("K below K_MIN", value);
    check(value[CS_REFUSED] && value[CS_K_SMALL], "K below K_MIN: REFUSED and K_SMALL");
    comp_scan(comp_word(1, 20, 2, k_min(cfg), 0, 0), captured);
    repeat (100) @(posedge clk_sys);
    compare_comp_status("PATTERNS 0", value);
    check(value[CS_REFUSED] && !value[CS_K_SMALL], "PATTERNS 0: REFUSED without K_SMALL");
    check_eq(u_qdev.requests, requests, "no quiesce after the refusals");
  endtask

  // trst_n and rst_tst_n held, then released, with tck and clk_tst static from time zero
  task automatic t_tap_trst_static();
    session_cfg_t cfg;
    logic [31:0] value;
    logic [1023:0] captured;
    int unsigned low_edges;
    int unsigned requests;
    longint unsigned start;
    bit tdo_en_seen;
    cfg = default_cfg();

    // the asynchronous resets need a falling edge in simulation, which a level from time zero does not give
    trst_n = 1'b1;
    rst_tst_n = 1'b1;
    #1;
    check(!u_jtag.running && !u_ate.running, "tck and clk_tst static (+tck_static +tst_static)");
    rst_sys_n = 1'b0;
    rst_tst_n = 1'b0;
    trst_n = 1'b0;
    repeat (8) @(posedge clk_sys);
    $asserton;
    armed = 1;
    repeat (4) @(posedge clk_sys);
    #(SYS_HALF / 3);
    rst_sys_n = 1'b1;
    wait_ready(200);
    requests = u_qdev.requests;
    tdo_en_seen = 0;

    for (int stage = 0; stage < 2; stage++) begin
      if (stage == 1) begin
        #(SYS_HALF / 3);
        trst_n = 1'b1;
        rst_tst_n = 1'b1;
      end
      start = u_mon.edge_count;
      low_edges = 0;
      while (u_mon.edge_count - start < 600) begin
        @(posedge clk_sys);
        if (tdo_en !== 1'b0) tdo_en_seen = 1;
        if (!qreq_n) low_edges++;
      end
      check_eq(low_edges, 0, $sformatf("stage %0d: qreq_n stays high", stage));
      check(!tdo_en_seen, $sformatf("stage %0d: tdo_en stays 0", stage));
      reg_read(A_STATUS, value);
      check_eq(value, 32'h0000_0040, $sformatf("stage %0d: STATUS idle", stage));
      reg_read(A_COMP_STATUS, value);
      check_eq(value, 32'h0000_1700, $sformatf("stage %0d: COMP_STATUS at its reset value", stage));
      reg_read(A_CFG_SESSION, value);
      check_eq(value, 32'h9604_0010, $sformatf("stage %0d: CFG_SESSION at its reset value", stage));
      reg_read(A_CFG_CAPTURE, value);
      check_eq(value, 32'h0000_2222, $sformatf("stage %0d: CFG_CAPTURE at its reset value", stage));
      reg_read(A_CFG_QCH, value);
      check_eq(value, 32'h0010_1003, $sformatf("stage %0d: CFG_QCH at its reset value", stage));
      reg_read(A_CFG_QTIMEOUT, value);
      check_eq(value, 32'h0001_0000, $sformatf("stage %0d: CFG_QTIMEOUT at its reset value", stage));
      reg_read(A_CFG_OTP_BASE, value);
      check_eq(value, 0, $sformatf("stage %0d: CFG_OTP_BASE at its reset value", stage));
      reg_read(A_CFG_OTP, value);
      check_eq(value, 32'h0000_1002, $sformatf("stage %0d: CFG_OTP at its reset value", stage));
      reg_read(A_CFG_DIAG, value);
      check_eq(value, 0, $sformatf("stage %0d: CFG_DIAG at its reset value", stage));
      reg_read(A_IRQ_STATUS, value);
      check_eq(value, 0, $sformatf("stage %0d: IRQ_STATUS clear", stage));
      reg_read(A_ERR, value);
      check_eq(value, 0, $sformatf("stage %0d: ERR clear", stage));
      for (int k = 0; k < 5; k++) begin
        reg_read(A_ATE_MASK + 12'(4 * k), value);
        check_eq(value, 0, $sformatf("stage %0d: ATE_MASK%0d at its reset value", stage, k));
      end
    end
    check_eq(u_qdev.requests, requests, "no request reached the system domain");

    // the TAP was held in Test-Logic-Reset: one tms 0 reaches Run-Test/Idle with IDCODE selected
    u_jtag.start_clock();
    u_jtag.idle(1);
    dr_length(32, captured, "first scan after the static reset");
    check_eq(captured[31:0], IDCODE_VALUE, "IDCODE in the first scan after the static reset");
  endtask
