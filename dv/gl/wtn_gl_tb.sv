`timescale 1ns / 1ps

module wtn_gl_tb;

  // Icarus cannot read wtn_pkg, so the few constants needed here are repeated. A width that
  // drifts from the netlist shows up as a port width warning, which run_gl.sh treats as a failure.
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned NUM_CHAINS = 160;
  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned ATE_CHANNELS = 8;
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_PREDICT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAIL_MAP = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_EN = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISR_LO = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISR_HI = 12'h050;
  // STATUS bits
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_PASS = 2;
  localparam int unsigned ST_FAIL = 3;
  localparam int unsigned ST_ABORTED = 4;
  // core under test ports (dv/cut/cut_pkg.sv)
  localparam int unsigned FN_IN_WIDTH = 20;
  localparam int unsigned FN_OUT_WIDTH = 17;
  localparam int unsigned WEIGHT_WIDTH = 4;
  localparam int unsigned PROBE_WIDTH = 16;
  localparam logic [31:0] ID_VALUE = 32'h5754_4E01;

  localparam realtime SYS_HALF = 7.8125;
  localparam realtime TST_HALF = 15.625;
  localparam realtime TCK_HALF = 31.25;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned KNOWN_CYCLES = 64;
  localparam int unsigned RELEASE_DONE = 40;
  localparam int unsigned NUM_CONTROLS = 20;
  localparam int unsigned OTP_WORDS = 1 << 16;
  localparam int unsigned SESSION_MARGIN = 2000;

  // clocks and resets
  logic clk_sys = 1'b0;
  logic clk_tst = 1'b0;
  logic tck = 1'b0;
  logic rst_sys_n = 1'b0;
  logic rst_tst_n = 1'b0;
  logic trst_n = 1'b0;

  always #(SYS_HALF) clk_sys = ~clk_sys;
  always #(TST_HALF) clk_tst = ~clk_tst;
  always #(TCK_HALF) tck = ~tck;

  // stimulus
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] otp_prdata = '0;
  logic otp_pready = 1'b1;
  logic otp_pslverr = 1'b0;
  logic qaccept_n = 1'b1;
  logic qdeny = 1'b0;
  logic qactive = 1'b0;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic [ATE_CHANNELS-1:0] ate_si = '0;

  // responses
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire otp_psel;
  wire otp_penable;
  wire otp_pwrite;
  wire [31:0] otp_paddr;
  wire [31:0] otp_pwdata;
  wire [3:0] otp_pstrb;
  wire [2:0] otp_pprot;
  wire qreq_n;
  wire tdo;
  wire tdo_en;
  wire [NUM_GROUPS-1:0] dom_clk;
  wire dom_se;
  wire [NUM_CHAINS-1:0] dom_si;
  wire [NUM_CHAINS-1:0] dom_so;
  wire dom_rst_n;
  wire dom_test_mode;
  wire dom_iso_en;
  wire dom_hold_en;
  wire dom_mem_bypass;
  wire [ATE_CHANNELS-1:0] ate_so;
  wire fault_det;
  wire fault_inf;
  wire irq;

  wtn_top u_dut (
      .clk_sys       (clk_sys),
      .rst_sys_n     (rst_sys_n),
      .clk_tst       (clk_tst),
      .rst_tst_n     (rst_tst_n),
      .tck           (tck),
      .trst_n        (trst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .otp_psel      (otp_psel),
      .otp_penable   (otp_penable),
      .otp_pwrite    (otp_pwrite),
      .otp_paddr     (otp_paddr),
      .otp_pwdata    (otp_pwdata),
      .otp_pstrb     (otp_pstrb),
      .otp_pprot     (otp_pprot),
      .otp_prdata    (otp_prdata),
      .otp_pready    (otp_pready),
      .otp_pslverr   (otp_pslverr),
      .qreq_n        (qreq_n),
      .qaccept_n     (qaccept_n),
      .qdeny         (qdeny),
      .qactive       (qactive),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .dom_clk       (dom_clk),
      .dom_se        (dom_se),
      .dom_si        (dom_si),
      .dom_so        (dom_so),
      .dom_rst_n     (dom_rst_n),
      .dom_test_mode (dom_test_mode),
      .dom_iso_en    (dom_iso_en),
      .dom_hold_en   (dom_hold_en),
      .dom_mem_bypass(dom_mem_bypass),
      .ate_si        (ate_si),
      .ate_so        (ate_so),
      .fault_det     (fault_det),
      .fault_inf     (fault_inf),
      .irq           (irq)
  );

  // core under test, from the yosys netlist of dv/cut that run_gl.sh writes. Its unknown-value
  // sources are held at 0 (the chains they reach are masked), and the functional inputs stay
  // idle, as the top-level bench drives them outside isolation.
  //
  // The netlist runs with zero delays. The domain flops sample on dom_clk, which leaves the
  // block a few gate evaluations after clk_sys, when the outputs launched by the same clk_sys
  // edge have already changed; the core under test would then shift in the next bit a cycle
  // early. The wires between the two blocks therefore carry 50 ps, standing for the
  // clock-to-output time; dom_clk itself is not delayed.
  localparam realtime WIRE_DELAY = 0.05;
  wire [FN_OUT_WIDTH-1:0] fn_out;
  wire [NUM_CHAINS-1:0] cut_si;
  wire [NUM_CHAINS-1:0] cut_so;
  wire cut_rst_n;
  wire cut_se;
  wire cut_test_mode;
  wire cut_iso_en;
  wire cut_hold_en;
  wire cut_mem_bypass;

  assign #(WIRE_DELAY) cut_si = dom_si;
  assign #(WIRE_DELAY) dom_so = cut_so;
  assign #(WIRE_DELAY) cut_rst_n = dom_rst_n;
  assign #(WIRE_DELAY) cut_se = dom_se;
  assign #(WIRE_DELAY) cut_test_mode = dom_test_mode;
  assign #(WIRE_DELAY) cut_iso_en = dom_iso_en;
  assign #(WIRE_DELAY) cut_hold_en = dom_hold_en;
  assign #(WIRE_DELAY) cut_mem_bypass = dom_mem_bypass;

  cut_top u_cut (
      .dom_clk       (dom_clk),
      .dom_rst_n     (cut_rst_n),
      .dom_se        (cut_se),
      .dom_si        (cut_si),
      .dom_so        (cut_so),
      .dom_test_mode (cut_test_mode),
      .dom_iso_en    (cut_iso_en),
      .dom_hold_en   (cut_hold_en),
      .dom_mem_bypass(cut_mem_bypass),
      .fn_in         ({FN_IN_WIDTH{1'b0}}),
      .fn_out        (fn_out),
      .x_mem_data    ({WEIGHT_WIDTH{1'b0}}),
      .x_probe       ({PROBE_WIDTH{1'b0}})
  );

  // OTP: the image of the model case, read with no wait state. The netlist runs with zero
  // delays, so every input changes at the falling clk_sys edge, half a period from any edge
  // that samples it.
  logic [31:0] otp_image[OTP_WORDS];
  initial begin
    for (int n = 0; n < OTP_WORDS; n++) otp_image[n] = '0;
  end
  always @(negedge clk_sys) begin
    if (otp_psel === 1'b1) otp_prdata <= otp_image[otp_paddr[17:2]];
    else otp_prdata <= '0;
  end

  // Q-channel device: accepts a request and ends it 3 cycles after qreq_n changes
  int unsigned qreq_low_cycles = 0;
  int unsigned qreq_high_cycles = 0;
  int unsigned accepted = 0;
  always @(negedge clk_sys) begin
    qreq_low_cycles <= qreq_n === 1'b0 ? qreq_low_cycles + 1 : 0;
    qreq_high_cycles <= qreq_n === 1'b1 ? qreq_high_cycles + 1 : 0;
    if (qaccept_n && qreq_low_cycles == 3) begin
      qaccept_n <= 1'b0;
      accepted <= accepted + 1;
    end
    if (!qaccept_n && qreq_high_cycles == 3) qaccept_n <= 1'b1;
  end

  // control outputs
  wire [NUM_CONTROLS-1:0] controls = {
    pready,
    pslverr,
    otp_psel,
    otp_penable,
    otp_pwrite,
    qreq_n,
    tdo_en,
    dom_clk,
    dom_se,
    dom_rst_n,
    dom_test_mode,
    dom_iso_en,
    dom_hold_en,
    dom_mem_bypass,
    fault_det,
    fault_inf,
    irq
  };

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input string name, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s at %0t", name, $time);
    end
  endtask

  // APB transfer. Inputs change at the falling edge; pready, prdata and pslverr are read just
  // after the falling edge before the rising edge that ends the transfer, when nothing moves.
  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] address, input logic [31:0] wdata,
                     output logic [31:0] data, output logic error);
    int unsigned waited;
    @(negedge clk_sys);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = wdata;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk_sys);
    penable = 1'b1;
    waited = 0;
    #1;
    while (pready !== 1'b1 && waited < 64) begin
      @(negedge clk_sys);
      #1;
      waited++;
    end
    data = prdata;
    error = pslverr;
    if (pready !== 1'b1) begin
      error = 1'b1;
      $display("FAIL apb %s 0x%03h: no pready", write ? "write" : "read", address);
      failed++;
    end
    @(negedge clk_sys);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = 4'h0;
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data,
                          output logic error);
    apb(1'b0, address, '0, data, error);
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                           output logic error);
    logic [31:0] unused;
    apb(1'b1, address, data, unused, error);
  endtask

  // +quick shortens the known-output windows to a few cycles, for debugging only
  bit quick = $test$plusargs("quick");

  task automatic check_known(input string phase);
    bit ok;
    ok = 1'b1;
    repeat (quick ? 8 : 2 * KNOWN_CYCLES) begin
      if (clk_sys) @(negedge clk_sys);
      else @(posedge clk_sys);
      #1;
      if (ok && $isunknown(controls)) begin
        ok = 1'b0;
        $display("controls %b at %0t, %s", controls, $time, phase);
      end
    end
    check({"controls known ", phase}, ok);
  endtask

  logic [31:0] read_data;
  logic read_error;

  // the model case of the LBIST session
  string case_dir;
  logic [31:0] case_reg_addr[$];
  logic [31:0] case_reg_value[$];
  logic [31:0] model_cmd;
  logic [31:0] model_predict;
  logic [63:0] model_signature;
  logic [31:0] model_fail_map;
  bit model_pass;
  int unsigned session_cycles;
  int unsigned model_lines;

  initial begin
    // every flop starts at x
    #1;
    check("start unknown", $isunknown(controls));
    repeat (RESET_CYCLES) @(posedge clk_sys);

    // reset values of the system domain
    #1;
    check("reset dom_rst_n", dom_rst_n === 1'b0);
    check("reset dom_se", dom_se === 1'b0);
    check("reset isolation", {dom_iso_en, dom_hold_en, dom_mem_bypass, dom_test_mode} === 4'b1111);
    check("reset qreq_n", qreq_n === 1'b1);
    check("reset pready", pready === 1'b0);
    check("reset otp_psel", otp_psel === 1'b0);
    check("reset faults", {fault_det, fault_inf, irq} === 3'b000);
    @(posedge clk_sys);
    #1;
    check("reset dom_clk high", dom_clk === {NUM_GROUPS{1'b1}});
    @(negedge clk_sys);
    #1;
    check("reset dom_clk low", dom_clk === {NUM_GROUPS{1'b0}});
    check_known("in reset");

    // release
    @(negedge clk_sys);
    rst_tst_n = 1'b1;
    trst_n = 1'b1;
    rst_sys_n = 1'b1;
    check_known("after release");

    repeat (RELEASE_DONE) @(posedge clk_sys);
    #1;
    check("release isolation", {dom_iso_en, dom_hold_en, dom_mem_bypass, dom_test_mode} === 4'b0000);
    check("release dom_rst_n", dom_rst_n === 1'b1);

    apb_read(ADDR_ID, read_data, read_error);
    check("id read", read_data === ID_VALUE && read_error === 1'b0);
    apb_read(ADDR_STATUS, read_data, read_error);
    check("status known", !$isunknown(read_data) && read_error === 1'b0);
    check_known("after reads");

    if ($isunknown({prdata, otp_paddr, otp_pwdata, otp_pstrb, otp_pprot, dom_si, ate_so, tdo})) begin
      $display("note: a data output is still unknown");
    end

    if ($value$plusargs("case=%s", case_dir)) begin
      run_slice_case();
    end else begin
      check("no +case given: the LBIST session did not run", 1'b0);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // One RUN_SLICE session of a reference-model case (dv/model/gen_case.py): the registers and
  // the OTP image of the case, then the signature, PREDICT, STATUS, ERR and FAULT against the
  // model.

  // "<key> <index> <value>" lines, index and value in hex
  task automatic read_model(input string path);
    int file;
    int fields;
    string line;
    string key;
    logic [63:0] index;
    logic [159:0] value;
    file = $fopen(path, "r");
    if (file == 0) begin
      check({"open ", path}, 1'b0);
      return;
    end
    while ($fgets(line, file) > 0) begin
      key = "";
      fields = $sscanf(line, "%s %h %h", key, index, value);
      if (fields != 3) begin
        $display("unparsed line in %s: %s", path, line);
        check({"model line parsed in ", path}, 1'b0);
        continue;
      end
      model_lines++;
      if (key == "reg") begin
        case_reg_addr.push_back(index[31:0]);
        case_reg_value.push_back(value[31:0]);
      end else if (key == "predict") model_predict = value[31:0];
      else if (key == "signature") model_signature = value[63:0];
      else if (key == "cmd") model_cmd = value[31:0];
      else if (key == "pass") model_pass = value[0];
      else if (key == "fail_map") model_fail_map = value[31:0];
    end
    $fclose(file);
  endtask

  task automatic run_slice_case();
    logic error;
    logic [31:0] value;
    logic [31:0] address;
    logic [31:0] low;
    logic [31:0] high;
    int unsigned start_accepts;
    model_lines = 0;
    model_cmd = 'x;
    model_predict = 'x;
    model_signature = 'x;
    model_fail_map = 'x;
    $readmemh({case_dir, "/otp.hex"}, otp_image);
    read_model({case_dir, "/expect.txt"});
    read_model({case_dir, "/model.txt"});
    check("case read", model_lines > 0 && case_reg_addr.size() > 0 && !$isunknown(model_cmd)
                           && !$isunknown(model_predict) && !$isunknown(model_signature));

    for (int n = 0; n < case_reg_addr.size(); n++) begin
      address = case_reg_addr[n];
      value = case_reg_value[n];
      apb_write(address[APB_ADDR_W-1:0], value, error);
      check($sformatf("case register 0x%03h written", address), !error);
    end
    apb_write(ADDR_IRQ_EN, 32'h1, error);
    start_accepts = accepted;
    apb_write(ADDR_CMD, model_cmd, error);
    check($sformatf("command 0x%08h accepted", model_cmd), !error);

    // the session, to the interrupt
    session_cycles = 0;
    while (irq !== 1'b1 && session_cycles < model_predict + SESSION_MARGIN) begin
      @(negedge clk_sys);
      #1;
      session_cycles++;
      if ($isunknown(controls)) begin
        $display("controls %b", controls);
        check("controls known during the session", 1'b0);
        break;
      end
    end
    $display("session: irq after %0d cycles, model PREDICT %0d, device accepts %0d", session_cycles,
             model_predict, accepted - start_accepts);
    check("session ends with irq", irq === 1'b1);
    check("Q-channel request accepted", accepted > start_accepts);

    apb_read(ADDR_PREDICT, value, error);
    check($sformatf("PREDICT 0x%08h, model 0x%08h", value, model_predict), value === model_predict);
    apb_read(ADDR_MISR_LO, low, error);
    apb_read(ADDR_MISR_HI, high, error);
    $display("signature 0x%08h%08h, model 0x%016h", high, low, model_signature);
    check("MISR equals the model signature", {high, low} === model_signature);
    apb_read(ADDR_STATUS, value, error);
    $display("STATUS 0x%08h", value);
    check("STATUS DONE, not BUSY or ABORTED",
          value[ST_DONE] === 1'b1 && value[ST_BUSY] === 1'b0 && value[ST_ABORTED] === 1'b0);
    check("STATUS PASS and FAIL as the model", value[ST_PASS] === model_pass && value[ST_FAIL] === !model_pass);
    apb_read(ADDR_FAIL_MAP, value, error);
    check("FAIL_MAP as the model", value === model_fail_map);
    apb_read(ADDR_ERR, value, error);
    check("ERR clear", value[3:0] === 4'h0);
    apb_read(ADDR_FAULT, value, error);
    check("FAULT clear", value[1:0] === 2'b00 && fault_det === 1'b0 && fault_inf === 1'b0);
    check_known("after the session");
  endtask

  // cycle watchdog
  initial begin
    repeat (RESET_CYCLES + 5 * KNOWN_CYCLES + RELEASE_DONE + 100_000) @(posedge clk_sys);
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
