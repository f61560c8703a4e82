`timescale 1ns / 1ps

module wtn_gl_tb;

  // Icarus cannot read wtn_pkg, so the few constants needed here are repeated. A width that
  // drifts from the netlist shows up as a port width warning, which run_gl.sh treats as a failure.
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned NUM_CHAINS = 160;
  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned ATE_CHANNELS = 8;
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h024;
  localparam logic [31:0] ID_VALUE = 32'h5754_4E01;

  localparam realtime SYS_HALF = 7.8125;
  localparam realtime TST_HALF = 15.625;
  localparam realtime TCK_HALF = 31.25;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned KNOWN_CYCLES = 64;
  localparam int unsigned RELEASE_DONE = 40;
  localparam int unsigned NUM_CONTROLS = 20;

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
  logic [NUM_CHAINS-1:0] dom_so = '0;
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

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data,
                          output logic error);
    @(negedge clk_sys);
    psel = 1'b1;
    paddr = address;
    pwrite = 1'b0;
    @(negedge clk_sys);
    penable = 1'b1;
    do begin
      @(posedge clk_sys);
    end while (pready !== 1'b1);
    data = prdata;
    error = pslverr;
    @(negedge clk_sys);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check_known(input string phase);
    bit ok;
    ok = 1'b1;
    repeat (KNOWN_CYCLES) begin
      @(posedge clk_sys);
      #1;
      if ($isunknown(controls)) ok = 1'b0;
      @(negedge clk_sys);
      #1;
      if ($isunknown(controls)) ok = 1'b0;
    end
    if (!ok) $display("controls %b", controls);
    check({"controls known ", phase}, ok);
  endtask

  logic [31:0] read_data;
  logic read_error;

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
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (RESET_CYCLES + 4 * KNOWN_CYCLES + RELEASE_DONE + 200) @(posedge clk_sys);
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
