`timescale 1ns / 1ps

module wtn_gl_tb;

  // Icarus cannot read wtn_pkg, so the few constants needed here are repeated. A width that
  // drifts from the netlist shows up as a port width warning, which run_gl.sh treats as a failure.
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned NUM_CHAINS = 160;
  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned ATE_CHANNELS = 8;
  localparam int unsigned NUM_TP = 32;
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_CAPTURE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_PREDICT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_CYCLES = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAIL_MAP = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_EN = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISR_LO = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISR_HI = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMP_STATUS = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_ATE_MASK = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_SESSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_DIAG = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_SHIFT = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_TP = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_MBIST = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_MBIST_MEM = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_MBIST_STATUS = 12'h0D8;
  // STATUS bits
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_PASS = 2;
  localparam int unsigned ST_FAIL = 3;
  localparam int unsigned ST_ABORTED = 4;
  localparam int unsigned ST_ATE = 19;
  localparam int unsigned ST_MBIST = 20;
  localparam logic [3:0] PHASE_ATE = 4'd10;
  // COMP_STATUS bits
  localparam int unsigned CS_REQUESTED = 0;
  localparam int unsigned CS_ENTERED = 1;
  localparam int unsigned CS_RUNNING = 2;
  localparam int unsigned CS_REFUSED = 3;
  localparam int unsigned CS_OVERRUN = 4;
  localparam int unsigned CS_ENDED = 5;
  localparam int unsigned CS_K_SMALL = 6;
  localparam logic [31:0] COMP_STATUS_RESET = 32'h0000_1700;
  // core under test ports (dv/cut/cut_pkg.sv)
  localparam int unsigned FN_IN_WIDTH = 20;
  localparam int unsigned FN_OUT_WIDTH = 17;
  localparam int unsigned WEIGHT_WIDTH = 4;
  localparam int unsigned PROBE_WIDTH = 16;
  localparam logic [31:0] ID_VALUE = 32'h5754_4E01;
  // TAP
  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_COMP_MODE = 4'h8;
  localparam logic [3:0] IR_IJTAG = 4'h9;
  localparam logic [3:0] IR_BYPASS = 4'hF;
  localparam logic [3:0] IR_CAPTURE = 4'b0001;
  localparam logic [31:0] IDCODE_VALUE = 32'h1574_E0A3;
  localparam int unsigned COMP_CFG_BITS = 36;
  localparam int unsigned SIB_COUNT = 4;
  localparam int unsigned SEGMENT_BITS = 46;
  localparam int unsigned MARKER_BITS = 16;
  localparam int unsigned SCAN_BITS = 256;

  localparam realtime SYS_HALF = 7.8125;
  localparam realtime TST_HALF = 15.625;
  localparam realtime TCK_HALF = 31.25;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned KNOWN_CYCLES = 64;
  localparam int unsigned RELEASE_DONE = 40;
  localparam int unsigned NUM_CONTROLS = 28;
  localparam int unsigned OTP_WORDS = 1 << 16;
  localparam int unsigned SESSION_MARGIN = 2000;
  localparam int unsigned NET_WAIT = 32;
  localparam int unsigned COMP_POLLS = 12;
  localparam int unsigned ATE_END_LIMIT = 400;
  localparam int unsigned STREAM_LINES = 8192;
  localparam logic [7:0] START_CODE = 8'hA5;
  localparam int unsigned MAX_SLICES = 32;

  // clocks and resets
  logic clk_sys = 1'b0;
  logic clk_tst = 1'b0;
  logic tck = 1'b0;
  logic rst_sys_n = 1'b0;
  logic rst_tst_n = 1'b0;
  logic trst_n = 1'b0;

  // clk_tst and tck keep their edges 3 and 5 ns after a clk_sys edge, as in silicon the clocks
  // are asynchronous and an edge that coincides with clk_sys would only test the order in which
  // the simulator evaluates the synchronizers
  localparam realtime TST_OFFSET = 3.0;
  localparam realtime TCK_OFFSET = 5.0;

  always #(SYS_HALF) clk_sys = ~clk_sys;

  initial begin
    #(TCK_OFFSET);
    forever #(TCK_HALF) tck = ~tck;
  end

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
  wire [NUM_TP-1:0] dom_tp_en;
  wire [NUM_TP-1:0] dom_tp_obs;
  wire [3:0] dom_mb_sel;
  wire [11:0] dom_mb_addr;
  wire [31:0] dom_mb_wdata;
  wire dom_mb_we;
  wire dom_mb_re;
  wire [31:0] dom_mb_rdata;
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
      .dom_tp_en     (dom_tp_en),
      .dom_tp_obs    (dom_tp_obs),
      .dom_mb_sel    (dom_mb_sel),
      .dom_mb_addr   (dom_mb_addr),
      .dom_mb_wdata  (dom_mb_wdata),
      .dom_mb_we     (dom_mb_we),
      .dom_mb_re     (dom_mb_re),
      .dom_mb_rdata  (dom_mb_rdata),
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
  wire [NUM_TP-1:0] cut_tp_en;
  wire [NUM_TP-1:0] cut_tp_obs;

  // Observation points in x_points carry a real unknown into the block instead of the core
  // under test's net. Every point is unknown outside the test-point session, where TP_ENABLE
  // is clear and no point may reach the MISR, and the masked points are unknown in it.
  logic [NUM_TP-1:0] x_points = '1;
  wire [NUM_TP-1:0] obs_driven;
  for (genvar k = 0; k < NUM_TP; k++) begin : g_obs
    assign obs_driven[k] = x_points[k] ? 1'bx : cut_tp_obs[k];
  end

  assign #(WIRE_DELAY) cut_si = dom_si;
  assign #(WIRE_DELAY) dom_so = cut_so;
  assign #(WIRE_DELAY) cut_rst_n = dom_rst_n;
  assign #(WIRE_DELAY) cut_se = dom_se;
  assign #(WIRE_DELAY) cut_test_mode = dom_test_mode;
  assign #(WIRE_DELAY) cut_iso_en = dom_iso_en;
  assign #(WIRE_DELAY) cut_hold_en = dom_hold_en;
  assign #(WIRE_DELAY) cut_mem_bypass = dom_mem_bypass;
  assign #(WIRE_DELAY) cut_tp_en = dom_tp_en;
  assign #(WIRE_DELAY) dom_tp_obs = obs_driven;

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
      .dom_tp_en     (cut_tp_en),
      .dom_tp_obs    (cut_tp_obs),
      .fn_in         ({FN_IN_WIDTH{1'b0}}),
      .fn_out        (fn_out),
      .x_mem_data    ({WEIGHT_WIDTH{1'b0}}),
      .x_probe       ({PROBE_WIDTH{1'b0}})
  );

  // Memories 1 to 3 of the top-level testbench, each clocked by its group's dom_clk. Memory 0 sits
  // in the core under test, whose netlist here has no memory test collar. The bus and the read
  // data carry the same 50 ps as the core under test's wires, for the same reason: the memories
  // sample on dom_clk, and the block samples the read data on the clk_sys edge that moves it.
  localparam int unsigned MEMORIES = 4;
  wire [MEMORIES-1:0] mem_sel;
  wire [11:0] mem_addr;
  wire [31:0] mem_wdata;
  wire mem_we;
  wire mem_re;
  wire [31:0] mem1_rdata;
  wire [31:0] mem2_rdata;
  wire [31:0] mem3_rdata;
  wire [31:0] rdata_merged;

  // MBIST_MEM word of each memory: group, latency, width and words
  function automatic logic [31:0] mem_descriptor(input int unsigned memory);
    case (memory)
      0: return {4'd0, 4'd1, 8'd4, 16'd32};
      1: return {4'd1, 4'd2, 8'd32, 16'd4096};
      2: return {4'd2, 4'd2, 8'd16, 16'd48};
      default: return {4'd3, 4'd1, 8'd9, 16'd100};
    endcase
  endfunction

  assign #(WIRE_DELAY) mem_sel = dom_mb_sel;
  assign #(WIRE_DELAY) mem_addr = dom_mb_addr;
  assign #(WIRE_DELAY) mem_wdata = dom_mb_wdata;
  assign #(WIRE_DELAY) mem_we = dom_mb_we;
  assign #(WIRE_DELAY) mem_re = dom_mb_re;

  wtn_gl_mem #(
      .WORDS  (4096),
      .WIDTH  (32),
      .LATENCY(2)
  ) u_mem1 (
      .clk     (dom_clk[1]),
      .mb_sel  (mem_sel[1]),
      .mb_addr (mem_addr),
      .mb_wdata(mem_wdata),
      .mb_we   (mem_we),
      .mb_re   (mem_re),
      .mb_rdata(mem1_rdata)
  );

  wtn_gl_mem #(
      .WORDS  (48),
      .WIDTH  (16),
      .LATENCY(2)
  ) u_mem2 (
      .clk     (dom_clk[2]),
      .mb_sel  (mem_sel[2]),
      .mb_addr (mem_addr),
      .mb_wdata(mem_wdata),
      .mb_we   (mem_we),
      .mb_re   (mem_re),
      .mb_rdata(mem2_rdata)
  );

  wtn_gl_mem #(
      .WORDS  (100),
      .WIDTH  (9),
      .LATENCY(1)
  ) u_mem3 (
      .clk     (dom_clk[3]),
      .mb_sel  (mem_sel[3]),
      .mb_addr (mem_addr),
      .mb_wdata(mem_wdata),
      .mb_we   (mem_we),
      .mb_re   (mem_re),
      .mb_rdata(mem3_rdata)
  );

  assign rdata_merged = (mem_sel[1] === 1'b1 ? mem1_rdata : '0) | (mem_sel[2] === 1'b1 ? mem2_rdata : '0)
      | (mem_sel[3] === 1'b1 ? mem3_rdata : '0);
  assign #(WIRE_DELAY) dom_mb_rdata = rdata_merged;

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

  // port count of a session: edges from qaccept_n falling to qreq_n rising, edge E excluded,
  // and the edges at which dom_tp_en carries the slice's enables or another nonzero value
  bit tp_session = 1'b0;
  logic [31:0] model_tp_en;
  logic [31:0] model_obs_mask;
  int unsigned port_edges = 0;
  int unsigned tp_en_edges = 0;
  int unsigned tp_en_other = 0;
  always @(posedge clk_sys) begin
    #1;
    if (qaccept_n === 1'b0 && qreq_n === 1'b0) port_edges++;
    if (tp_session && dom_tp_en === model_tp_en) tp_en_edges++;
    else if (tp_session && dom_tp_en !== '0) tp_en_other++;
  end

  wire [263:0] data_outputs = {prdata, otp_paddr, otp_pwdata, otp_pstrb, otp_pprot, dom_si, tdo};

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
    ate_so,
    fault_det,
    fault_inf,
    irq
  };

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned tdo_en_checks = 0;
  int unsigned tdo_en_errors = 0;

  task automatic check(input string name, input bit ok);
    if (ok) begin
      passed++;
      $display("pass %s", name);
    end else begin
      failed++;
      $display("FAIL %s at %0t", name, $time);
    end
  endtask

  // +quick shortens the waits for known outputs to a few cycles, for debugging only
  bit quick = $test$plusargs("quick");

  // control outputs 1 ns after every clk_sys edge, one check per phase
  bit watching = 1'b0;
  string phase = "reset";
  int unsigned unknown_samples = 0;
  int unsigned phase_samples = 0;
  bit [NUM_CONTROLS-1:0] unknown_seen = '0;

  function automatic string control_name(int unsigned index);
    if (index >= 27) return "pready";
    if (index == 26) return "pslverr";
    if (index == 25) return "otp_psel";
    if (index == 24) return "otp_penable";
    if (index == 23) return "otp_pwrite";
    if (index == 22) return "qreq_n";
    if (index == 21) return "tdo_en";
    if (index >= 17) return $sformatf("dom_clk[%0d]", index - 17);
    if (index == 16) return "dom_se";
    if (index == 15) return "dom_rst_n";
    if (index == 14) return "dom_test_mode";
    if (index == 13) return "dom_iso_en";
    if (index == 12) return "dom_hold_en";
    if (index == 11) return "dom_mem_bypass";
    if (index >= 3) return $sformatf("ate_so[%0d]", index - 3);
    if (index == 2) return "fault_det";
    if (index == 1) return "fault_inf";
    return "irq";
  endfunction

  // dom_tp_en is known whenever the controls are watched, and 0 outside the test-point session
  int unsigned tp_en_unknown = 0;
  int unsigned tp_en_set = 0;

  always @(posedge clk_sys) begin
    #1;
    if (watching) begin
      if ($isunknown(dom_tp_en)) begin
        if (tp_en_unknown == 0) $display("unknown: dom_tp_en is %b first at %0t, %s", dom_tp_en, $time, phase);
        tp_en_unknown++;
      end else if (dom_tp_en != '0) begin
        if (!tp_session && tp_en_set == 0) $display("dom_tp_en 0x%08h at %0t outside the test-point session",
                                                    dom_tp_en, $time);
        if (!tp_session) tp_en_set++;
      end
    end
  end

  // The bus and its read data are known whenever the controls are watched, and the bus is 0
  // outside the memory BIST sessions. Icarus 13 can report a concatenation as unknown when every
  // bit of it is known, so $isunknown is only given declared nets and variables.
  bit mbist_session = 1'b0;
  int unsigned bus_unknown = 0;
  int unsigned bus_set = 0;
  wire [49:0] bus_lines = {dom_mb_sel, dom_mb_addr, dom_mb_wdata, dom_mb_we, dom_mb_re};
  wire [81:0] bus_all = {bus_lines, dom_mb_rdata};

  always @(clk_sys) begin
    #1;
    if (watching) begin
      if ($isunknown(bus_all)) begin
        if (bus_unknown == 0) $display("unknown: memory test bus first at %0t, %s: %b", $time, phase, bus_all);
        bus_unknown++;
      end else if (!mbist_session && bus_lines != '0) begin
        if (bus_set == 0) $display("memory test bus set first at %0t, %s", $time, phase);
        bus_set++;
      end
    end
  end

  always @(clk_sys) begin
    #1;
    if (watching) begin
      phase_samples++;
      if ($isunknown(controls)) begin
        unknown_samples++;
        for (int n = NUM_CONTROLS - 1; n >= 0; n--) begin
          if ($isunknown(controls[n]) && !unknown_seen[n]) begin
            unknown_seen[n] = 1'b1;
            $display("unknown: %s is %b first at %0t, %s", control_name(n), controls[n], $time, phase);
          end
        end
      end
    end
  end

  task automatic next_phase(input string next);
    if (unknown_samples != 0) $display("%0d of %0d samples with an unknown control, %s", unknown_samples,
                                       phase_samples, phase);
    check({"controls known ", phase}, phase_samples > 0 && unknown_samples == 0);
    unknown_samples = 0;
    phase_samples = 0;
    phase = next;
  endtask

  task automatic settle(input int unsigned cycles);
    repeat (quick ? 4 : cycles) @(posedge clk_sys);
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
      check($sformatf("apb %s 0x%03h: pready", write ? "write" : "read", address), 1'b0);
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

  logic [31:0] read_data;
  logic read_error;

  // the model cases
  string case_dir;
  string ate_dir;
  logic [31:0] case_reg_addr[$];
  logic [31:0] case_reg_value[$];
  logic [31:0] model_cmd;
  logic [31:0] model_predict;
  logic [63:0] model_signature;
  logic [63:0] slice_signature[MAX_SLICES];
  logic [31:0] model_fail_map;
  bit model_pass;
  int unsigned session_cycles;
  int unsigned model_lines;

  initial begin
    // every flop starts at x
    #1;
`ifdef WTN_GL_RTL
    // a two-valued run of the RTL for trace comparison starts from known values
    $display("note: two-valued RTL run, the unknown start is not checked");
`else
    check("start unknown", $isunknown(controls));
`endif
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
    check("reset ate_so", ate_so === '0);
    check("reset tdo_en", tdo_en === 1'b0);
    check("reset dom_tp_en", dom_tp_en === '0);
    @(posedge clk_sys);
    #1;
    check("reset dom_clk high", dom_clk === {NUM_GROUPS{1'b1}});
    @(negedge clk_sys);
    #1;
    check("reset dom_clk low", dom_clk === {NUM_GROUPS{1'b0}});
    phase = "in reset";
    watching = 1'b1;
    settle(KNOWN_CYCLES);
    next_phase("after release");

    // release
    @(negedge clk_sys);
    rst_tst_n = 1'b1;
    trst_n = 1'b1;
    rst_sys_n = 1'b1;
    settle(KNOWN_CYCLES);

    repeat (RELEASE_DONE) @(posedge clk_sys);
    #1;
    check("release isolation", {dom_iso_en, dom_hold_en, dom_mem_bypass, dom_test_mode} === 4'b0000);
    check("release dom_rst_n", dom_rst_n === 1'b1);

    apb_read(ADDR_ID, read_data, read_error);
    check("id read", read_data === ID_VALUE && read_error === 1'b0);
    apb_read(ADDR_STATUS, read_data, read_error);
    check("status known", !$isunknown(read_data) && read_error === 1'b0);
    next_phase("TAP access");

    if ($isunknown(data_outputs)) begin
      $display("note: a data output is still unknown");
    end

    tap_access();
    next_phase("LBIST session");

    if ($value$plusargs("case=%s", case_dir)) begin
      run_slice_case();
    end else begin
      check("no +case given: the LBIST session did not run", 1'b0);
    end
    next_phase("ATE session");

    if ($value$plusargs("ate_case=%s", ate_dir)) begin
      run_ate_case();
    end else begin
      check("no +ate_case given: the ATE session did not run", 1'b0);
    end
    next_phase("LOS session");

    // launch-on-shift slice last, because an ATE start refuses LAUNCH = 1
    if ($value$plusargs("los_case=%s", case_dir)) begin
      apb_write(ADDR_IRQ_STATUS, 32'h7, read_error);
      check("IRQ_STATUS cleared", !read_error && irq === 1'b0);
      run_slice_case();
    end else begin
      check("no +los_case given: the LOS session did not run", 1'b0);
    end
    next_phase("staggered-shift session");

    if ($value$plusargs("phase_case=%s", case_dir)) begin
      apb_write(ADDR_IRQ_STATUS, 32'h7, read_error);
      check("IRQ_STATUS cleared", !read_error && irq === 1'b0);
      run_slice_case();
    end else begin
      check("no +phase_case given: the staggered-shift session did not run", 1'b0);
    end
    next_phase("test-point session");

    if ($value$plusargs("tp_case=%s", case_dir)) begin
      apb_write(ADDR_IRQ_STATUS, 32'h7, read_error);
      check("IRQ_STATUS cleared", !read_error && irq === 1'b0);
      tp_session = 1'b1;
      run_slice_case();
      tp_session = 1'b0;
    end else begin
      check("no +tp_case given: the test-point session did not run", 1'b0);
    end
    next_phase("memory BIST sessions");

    if ($value$plusargs("mbist_case=%s", case_dir)) begin
      apb_write(ADDR_IRQ_STATUS, 32'h7, read_error);
      mbist_session = 1'b1;
      run_mbist_case(case_dir);
      mbist_session = 1'b0;
    end else begin
      check("no +mbist_case given: the memory BIST sessions did not run", 1'b0);
    end
    settle(KNOWN_CYCLES);
    check($sformatf("dom_tp_en known, %0d samples unknown", tp_en_unknown), tp_en_unknown == 0);
    check($sformatf("dom_tp_en 0 outside the test-point session, %0d samples set", tp_en_set), tp_en_set == 0);
    check($sformatf("memory test bus known, %0d samples unknown", bus_unknown), bus_unknown == 0);
    check($sformatf("memory test bus 0 with memory BIST off, %0d samples set", bus_set), bus_set == 0);
    next_phase("end");
    watching = 1'b0;

    check($sformatf("tdo_en high exactly in Shift-DR and Shift-IR, %0d tck edges", tdo_en_checks),
          tdo_en_checks > 0 && tdo_en_errors == 0);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // TAP driver. tms and tdi change at the falling edge of tck and tdo is sampled at the rising
  // edge; the controller state is followed here to check tdo_en at every rising edge.
  localparam int unsigned TLR = 0;
  localparam int unsigned RTI = 1;
  localparam int unsigned SEL_DR = 2;
  localparam int unsigned CAP_DR = 3;
  localparam int unsigned SHIFT_DR = 4;
  localparam int unsigned EXIT1_DR = 5;
  localparam int unsigned PAUSE_DR = 6;
  localparam int unsigned EXIT2_DR = 7;
  localparam int unsigned UPD_DR = 8;
  localparam int unsigned SEL_IR = 9;
  localparam int unsigned CAP_IR = 10;
  localparam int unsigned SHIFT_IR = 11;
  localparam int unsigned EXIT1_IR = 12;
  localparam int unsigned PAUSE_IR = 13;
  localparam int unsigned EXIT2_IR = 14;
  localparam int unsigned UPD_IR = 15;

  function automatic int unsigned next_state(int unsigned current, logic mode);
    case (current)
      TLR: return mode ? TLR : RTI;
      RTI: return mode ? SEL_DR : RTI;
      SEL_DR: return mode ? SEL_IR : CAP_DR;
      CAP_DR: return mode ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: return mode ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: return mode ? UPD_DR : PAUSE_DR;
      PAUSE_DR: return mode ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: return mode ? UPD_DR : SHIFT_DR;
      UPD_DR: return mode ? SEL_DR : RTI;
      SEL_IR: return mode ? TLR : CAP_IR;
      CAP_IR: return mode ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: return mode ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: return mode ? UPD_IR : PAUSE_IR;
      PAUSE_IR: return mode ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: return mode ? UPD_IR : SHIFT_IR;
      default: return mode ? SEL_DR : RTI;
    endcase
  endfunction

  int unsigned tap_state = TLR;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_state <= TLR;
    end else begin
      tdo_en_checks <= tdo_en_checks + 1;
      if (tdo_en !== (tap_state == SHIFT_DR || tap_state == SHIFT_IR)) begin
        tdo_en_errors <= tdo_en_errors + 1;
        if (tdo_en_errors < 5) $display("tdo_en %b in TAP state %0d at %0t", tdo_en, tap_state, $time);
      end
      tap_state <= next_state(tap_state, tms);
    end
  end

  task automatic jtag_clock(input logic mode, input logic data, output logic sampled);
    @(negedge tck);
    tms = mode;
    tdi = data;
    @(posedge tck);
    sampled = tdo;
    #1;
  endtask

  task automatic jtag_cycles(input logic mode, input int unsigned count);
    logic unused;
    repeat (count) jtag_clock(mode, 1'b0, unused);
  endtask

  // from Run-Test/Idle through Capture, Shift and Update back to Run-Test/Idle
  task automatic jtag_scan(input bit instruction, input logic [SCAN_BITS-1:0] data_in,
                           input int unsigned length, output logic [SCAN_BITS-1:0] data_out);
    logic sampled;
    data_out = '0;
    if (tap_state == TLR) jtag_cycles(1'b0, 1);
    jtag_cycles(1'b1, 1);
    if (instruction) jtag_cycles(1'b1, 1);
    jtag_cycles(1'b0, 2);
    for (int unsigned n = 0; n < length; n++) begin
      jtag_clock(n == length - 1, data_in[n], sampled);
      data_out[n] = sampled;
    end
    jtag_cycles(1'b1, 1);
    jtag_cycles(1'b0, 1);
  endtask

  task automatic jtag_ir(input logic [3:0] code);
    logic [SCAN_BITS-1:0] captured;
    jtag_scan(1'b1, SCAN_BITS'(code), 4, captured);
    check($sformatf("IR capture 0b%04b with instruction 0x%0h", captured[3:0], code), captured[3:0] === IR_CAPTURE);
  endtask

  // data register scan with a marker behind it, which comes out after exactly length bits
  task automatic jtag_dr(input logic [SCAN_BITS-1:0] data_in, input int unsigned length,
                         output logic [SCAN_BITS-1:0] data_out, input string what);
    logic [MARKER_BITS-1:0] marker;
    logic [SCAN_BITS-1:0] shifted;
    marker = MARKER_BITS'(16'h8001 | (16'h1357 * (length + 1)));
    jtag_scan(1'b0, (data_in << MARKER_BITS) | SCAN_BITS'(marker), length + MARKER_BITS, shifted);
    check($sformatf("%s: data register of %0d bits", what, length), MARKER_BITS'(shifted >> length) === marker);
    data_out = shifted & ((SCAN_BITS'(1) << length) - 1);
  endtask

  // segment access word: WRITE, ADDR, DATA, ERR
  function automatic logic [SEGMENT_BITS-1:0] segment_word(bit write, logic [11:0] address, logic [31:0] data);
    return SEGMENT_BITS'(write) | (SEGMENT_BITS'(address) << 1) | (SEGMENT_BITS'(data) << 13);
  endfunction

  // Network scan. SIB0 is nearest tdo and each open segment sits between its SIB and the next
  // one, so bit 0 of the scan is SIB0.
  logic [3:0] net_open = '0;
  logic [SEGMENT_BITS-1:0] net_in[SIB_COUNT];
  logic [SEGMENT_BITS-1:0] net_out[SIB_COUNT];

  task automatic net_scan(input logic [3:0] next, input string what);
    logic [SCAN_BITS-1:0] data_in;
    logic [SCAN_BITS-1:0] data_out;
    logic [3:0] captured;
    int unsigned position;
    data_in = '0;
    position = 0;
    for (int s = 0; s < SIB_COUNT; s++) begin
      data_in[position] = next[s];
      position++;
      if (net_open[s]) begin
        data_in[position+:SEGMENT_BITS] = net_in[s];
        position += SEGMENT_BITS;
      end
    end
    jtag_dr(data_in, position, data_out, what);
    position = 0;
    for (int s = 0; s < SIB_COUNT; s++) begin
      captured[s] = data_out[position];
      position++;
      net_out[s] = '0;
      if (net_open[s]) begin
        net_out[s] = data_out[position+:SEGMENT_BITS];
        position += SEGMENT_BITS;
      end
    end
    check($sformatf("%s: SIB capture 0x%0h, update stages 0x%0h", what, captured, net_open), captured === net_open);
    net_open = next;
  endtask

  // IDCODE through the instruction register, then two network reads: ATE_MASK2 after an APB
  // write and COMP_STATUS at its reset value
  task automatic tap_access();
    logic [SCAN_BITS-1:0] captured;
    logic [SEGMENT_BITS-1:0] answer;
    logic error;
    logic [31:0] mask_value;
    mask_value = 32'hC3A5_5A3C;

    jtag_ir(IR_BYPASS);
    jtag_dr('0, 1, captured, "BYPASS");
    check("BYPASS captures 0", captured[0] === 1'b0);
    jtag_ir(IR_IDCODE);
    jtag_dr('0, 32, captured, "IDCODE");
    check($sformatf("IDCODE 0x%08h", captured[31:0]), captured[31:0] === IDCODE_VALUE);

    // COMP_STATUS at reset through COMP_MODE and over APB
    apb_read(ADDR_COMP_STATUS, read_data, error);
    check($sformatf("COMP_STATUS 0x%08h over APB at reset", read_data), read_data === COMP_STATUS_RESET);
    jtag_ir(IR_COMP_MODE);
    jtag_dr('0, COMP_CFG_BITS, captured, "COMP_MODE");
    check($sformatf("COMP_STATUS 0x%04h through the TAP at reset", captured[15:0]),
          captured[35:0] === 36'(COMP_STATUS_RESET));

    apb_write(ADDR_ATE_MASK + 12'h008, mask_value, error);
    check("ATE_MASK2 written over APB", error === 1'b0);

    // open SIB1 (status) and SIB3 (capture and X)
    jtag_ir(IR_IJTAG);
    for (int s = 0; s < SIB_COUNT; s++) net_in[s] = segment_word(1'b0, ADDR_ID, '0);
    net_scan(4'b1010, "network, SIBs closed");
    jtag_cycles(1'b0, NET_WAIT);

    // reads, answered in the capture of the next scan, which closes the SIBs again
    net_in[1] = segment_word(1'b0, ADDR_COMP_STATUS, '0);
    net_in[3] = segment_word(1'b0, ADDR_ATE_MASK + 12'h008, '0);
    net_scan(4'b1010, "network, SIB1 and SIB3 open");
    jtag_cycles(1'b0, NET_WAIT);
    net_in[1] = segment_word(1'b0, ADDR_ID, '0);
    net_in[3] = segment_word(1'b0, ADDR_ID, '0);
    net_scan(4'b0000, "network, answers");
    answer = net_out[1];
    $display("segment 1 answer: ERR %b DATA 0x%08h ADDR 0x%03h WRITE %b", answer[45], answer[44:13], answer[12:1],
             answer[0]);
    check("segment 1 read of COMP_STATUS: ADDR, no ERR", answer[12:1] === ADDR_COMP_STATUS && answer[45] === 1'b0
          && answer[0] === 1'b0);
    check("segment 1 read of COMP_STATUS equals its reset value", answer[44:13] === COMP_STATUS_RESET);
    answer = net_out[3];
    $display("segment 3 answer: ERR %b DATA 0x%08h ADDR 0x%03h WRITE %b", answer[45], answer[44:13], answer[12:1],
             answer[0]);
    check("segment 3 read of ATE_MASK2: ADDR, no ERR", answer[12:1] === ADDR_ATE_MASK + 12'h008
          && answer[45] === 1'b0 && answer[0] === 1'b0);
    check("segment 3 read of ATE_MASK2 equals the APB write", answer[44:13] === mask_value);
    jtag_cycles(1'b0, NET_WAIT);
    net_scan(4'b0000, "network, SIBs closed again");

    apb_write(ADDR_ATE_MASK + 12'h008, '0, error);
    check("ATE_MASK2 cleared over APB", error === 1'b0);
  endtask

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
      else if (key == "signature") begin
        model_signature = value[63:0];
        if (index < MAX_SLICES) slice_signature[index] = value[63:0];
      end else if (key == "cmd") model_cmd = value[31:0];
      else if (key == "pass") model_pass = value[0];
      else if (key == "fail_map") model_fail_map = value[31:0];
      else if (key == "tp_en") model_tp_en = value[31:0];
      else if (key == "obs_mask") model_obs_mask = value[31:0];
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
    model_tp_en = 'x;
    model_obs_mask = 'x;
    $readmemh({case_dir, "/otp.hex"}, otp_image);
    read_model({case_dir, "/expect.txt"});
    read_model({case_dir, "/model.txt"});
    if (tp_session) begin
      check("test-point words of the case read", !$isunknown(model_tp_en) && !$isunknown(model_obs_mask));
      check("case leaves points observed", model_obs_mask !== '1);
      x_points = model_obs_mask;
    end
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
    port_edges = 0;
    tp_en_edges = 0;
    tp_en_other = 0;
    apb_write(ADDR_CMD, model_cmd, error);
    check($sformatf("command 0x%08h accepted", model_cmd), !error);

    // the session, to the interrupt
    session_cycles = 0;
    while (irq !== 1'b1 && session_cycles < model_predict + SESSION_MARGIN) begin
      @(negedge clk_sys);
      #1;
      session_cycles++;
    end
    $display("session: irq after %0d cycles, model PREDICT %0d, device accepts %0d", session_cycles,
             model_predict, accepted - start_accepts);
    if (tp_session) begin
      check($sformatf("dom_tp_en held the slice's enables for %0d edges", tp_en_edges), tp_en_edges > 0
            && tp_en_other == 0);
      check("dom_tp_en 0 at the end of the session", dom_tp_en === '0);
      x_points = '1;
    end
    check("session ends with irq", irq === 1'b1);
    check("Q-channel request accepted", accepted > start_accepts);

    apb_read(ADDR_PREDICT, value, error);
    check($sformatf("PREDICT 0x%08h, model 0x%08h", value, model_predict), value === model_predict);
    apb_read(ADDR_CYCLES, value, error);
    check($sformatf("CYCLES %0d, port count %0d", value, port_edges), value === port_edges
          && value === model_predict);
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
    settle(KNOWN_CYCLES);
  endtask

  // Memory BIST sessions of a model case (dv/model/gen_mbist_case.py) over the logic case that it
  // writes beside mbist.txt. Each run is checked against the model: the registers of the memory
  // test, FAIL_MAP, STATUS, FAULT, the signature of the last slice and the select, read and write
  // counts of every memory.
  localparam int unsigned MB_RUNS = 4;
  localparam int unsigned MB_REGS = 16;
  logic [31:0] mb_words[MB_RUNS][6];
  logic [11:0] mb_reg_addr[MB_RUNS][MB_REGS];
  logic [31:0] mb_reg_value[MB_RUNS][MB_REGS];
  int unsigned mb_reg_count[MB_RUNS];
  logic [31:0] mb_initial[MB_RUNS][MEMORIES];
  int unsigned mb_fault_count[MB_RUNS];
  logic [31:0] mb_fault[MB_RUNS][8];
  logic [31:0] mb_counts[MB_RUNS][MEMORIES][3];
  logic [31:0] mb_refused[MB_RUNS];
  logic [31:0] mb_status[MB_RUNS];
  logic [31:0] mb_status_word[MB_RUNS][3];
  logic [31:0] mb_fail_map[MB_RUNS];
  logic [31:0] mb_pass[MB_RUNS];
  logic [31:0] mb_fail[MB_RUNS];
  logic [31:0] mb_predict[MB_RUNS];
  logic [31:0] mb_last_slice[MB_RUNS];
  int unsigned mb_runs;

  task automatic read_mbist_case(input string path, output bit ok);
    int file;
    int fields;
    int expected;
    int unsigned unparsed;
    int unsigned run;
    string line;
    string key;
    logic [31:0] f[9];
    ok = 1'b0;
    mb_runs = 0;
    unparsed = 0;
    for (int r = 0; r < MB_RUNS; r++) begin
      mb_reg_count[r] = 0;
      mb_fault_count[r] = 0;
      mb_refused[r] = 'x;
      mb_status[r] = 'x;
      mb_fail_map[r] = 'x;
      mb_pass[r] = 'x;
      mb_fail[r] = 'x;
      mb_predict[r] = 'x;
      mb_last_slice[r] = 'x;
      for (int n = 0; n < 3; n++) mb_status_word[r][n] = 'x;
      for (int m = 0; m < MEMORIES; m++) begin
        mb_initial[r][m] = 'x;
        for (int n = 0; n < 3; n++) mb_counts[r][m][n] = 'x;
      end
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      check({"open ", path}, 1'b0);
      return;
    end
    while ($fgets(line, file) > 0) begin
      // the bus trace and the progress words are not compared here
      if ($sscanf(line, "%s", key) == 1 && (key == "sel" || key.substr(0, 8) == "progress_")) continue;

      // one format per key, because $sscanf may not count the fields of a short line
      for (int n = 0; n < 9; n++) f[n] = 'x;
      expected = key == "run" ? 8 : key == "fault" ? 10 : key == "mbreg" || key == "initial" || key == "edges"
          || key == "reads" || key == "writes" ? 4 : 3;
      if (expected == 3) fields = $sscanf(line, "%s %h %h", key, f[0], f[1]);
      else if (expected == 4) fields = $sscanf(line, "%s %h %h %h", key, f[0], f[1], f[2]);
      else if (expected == 8)
        fields = $sscanf(line, "%s %h %h %h %h %h %h %h", key, f[0], f[1], f[2], f[3], f[4], f[5], f[6]);
      else
        fields = $sscanf(line, "%s %h %h %h %h %h %h %h %h %h", key, f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7],
                         f[8]);
      run = f[0];
      if (fields != expected || $isunknown(f[0]) || (key != "runs" && run >= MB_RUNS)) begin
        unparsed++;
        if (unparsed <= 4) $display("unparsed line in %s: %s", path, line);
        continue;
      end
      if (key == "run" && fields == 8) begin
        for (int n = 0; n < 6; n++) mb_words[run][n] = f[n+1];
      end else if (key == "mbreg" && fields == 4 && mb_reg_count[run] < MB_REGS) begin
        mb_reg_addr[run][mb_reg_count[run]] = f[1][11:0];
        mb_reg_value[run][mb_reg_count[run]] = f[2];
        mb_reg_count[run]++;
      end else if (key == "initial" && fields == 4 && f[1] < MEMORIES) begin
        mb_initial[run][f[1]] = f[2];
      end else if (key == "fault" && fields == 10) begin
        for (int n = 0; n < 8; n++) mb_fault[run][n] = f[n+1];
        mb_fault_count[run]++;
      end else if ((key == "edges" || key == "reads" || key == "writes") && fields == 4 && f[1] < MEMORIES) begin
        mb_counts[run][f[1]][key == "edges" ? 0 : key == "reads" ? 1 : 2] = f[2];
      end else if (fields == 3) begin
        if (key == "runs") mb_runs = f[1];
        else if (key == "refused") mb_refused[run] = f[1];
        else if (key == "status") mb_status[run] = f[1];
        else if (key == "status0") mb_status_word[run][0] = f[1];
        else if (key == "status1") mb_status_word[run][1] = f[1];
        else if (key == "status2") mb_status_word[run][2] = f[1];
        else if (key == "fail_map") mb_fail_map[run] = f[1];
        else if (key == "pass") mb_pass[run] = f[1];
        else if (key == "fail") mb_fail[run] = f[1];
        else if (key == "predict") mb_predict[run] = f[1];
        else if (key == "last_slice") mb_last_slice[run] = f[1];
      end else begin
        unparsed++;
        if (unparsed <= 4) $display("unparsed line in %s: %s", path, line);
      end
    end
    $fclose(file);
    check($sformatf("memory BIST case read: %0d runs", mb_runs), unparsed == 0 && mb_runs > 0 && mb_runs <= MB_RUNS);
    ok = unparsed == 0 && mb_runs > 0 && mb_runs <= MB_RUNS;
  endtask

  task automatic run_mbist_case(input string dir);
    bit ok;
    logic error;
    logic [31:0] value;
    logic [31:0] address;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] cmd;
    logic [31:0] enable;
    int unsigned start_accepts;
    string what;

    // the logic case: its registers and OTP image, and the signature of every slice
    model_lines = 0;
    model_cmd = 'x;
    model_predict = 'x;
    for (int n = 0; n < MAX_SLICES; n++) slice_signature[n] = 'x;
    case_reg_addr.delete();
    case_reg_value.delete();
    $readmemh({dir, "/otp.hex"}, otp_image);
    read_model({dir, "/expect.txt"});
    check("logic case of the memory BIST case read", model_lines > 0 && case_reg_addr.size() > 0);
    read_mbist_case({dir, "/mbist.txt"}, ok);
    if (!ok) return;
    for (int n = 0; n < case_reg_addr.size(); n++) begin
      address = case_reg_addr[n];
      value = case_reg_value[n];
      apb_write(address[APB_ADDR_W-1:0], value, error);
      check($sformatf("case register 0x%03h written", address), !error);
    end

    for (int run = 0; run < mb_runs; run++) begin
      cmd = mb_words[run][0];
      what = $sformatf("memory BIST run %0d", run);
      enable = 'x;
      for (int n = 0; n < mb_reg_count[run]; n++) if (mb_reg_addr[run][n] == ADDR_CFG_MBIST) enable = mb_reg_value[run][n];
      $display("%s: CMD 0x%08h, CFG_SESSION 0x%08h, CFG_SHIFT 0x%08h, CFG_MBIST 0x%08h, %0d fault", what, cmd,
               mb_words[run][1], mb_words[run][3], enable, mb_fault_count[run]);
      check({what, ": accepted by the model"}, mb_refused[run] === 0);
      check({what, ": memory 0 not enabled, its collar is missing here"}, !$isunknown(enable) && enable[0] === 1'b0);
      check({what, ": faults are single stuck-at cells"}, mb_fault_count[run] == 0 || (mb_fault_count[run] == 1
            && mb_fault[run][1] == 0 && mb_fault[run][0] > 0 && mb_fault[run][0] < MEMORIES));

      // session registers, memory test registers, memory contents and fault
      apb_write(ADDR_CFG_SESSION, mb_words[run][1], error);
      apb_write(ADDR_CFG_CAPTURE, mb_words[run][2], error);
      apb_write(ADDR_CFG_SHIFT, mb_words[run][3], error);
      apb_write(ADDR_CFG_TP, mb_words[run][4], error);
      apb_write(ADDR_CFG_DIAG, mb_words[run][5], error);
      for (int n = 0; n < mb_reg_count[run]; n++) begin
        apb_write(mb_reg_addr[run][n], mb_reg_value[run][n], error);
        check($sformatf("%s: register 0x%03h written", what, mb_reg_addr[run][n]), !error);
        if (mb_reg_addr[run][n] >= ADDR_MBIST_MEM && mb_reg_addr[run][n] < ADDR_MBIST_MEM + 4 * MEMORIES) begin
          value = mb_reg_value[run][n];
          address = (mb_reg_addr[run][n] - ADDR_MBIST_MEM) / 4;
          if (enable[address])
            check($sformatf("%s: memory %0d of the case is the bench's", what, address),
                  value === mem_descriptor(address));
        end
      end
      u_mem1.set_stuck(1'b0, 0, 0, 1'b0);
      u_mem2.set_stuck(1'b0, 0, 0, 1'b0);
      u_mem3.set_stuck(1'b0, 0, 0, 1'b0);
      u_mem1.fill(mb_initial[run][1]);
      u_mem2.fill(mb_initial[run][2]);
      u_mem3.fill(mb_initial[run][3]);
      if (mb_fault_count[run] == 1) begin
        case (mb_fault[run][0])
          1: u_mem1.set_stuck(1'b1, mb_fault[run][2], mb_fault[run][3], mb_fault[run][7][0]);
          2: u_mem2.set_stuck(1'b1, mb_fault[run][2], mb_fault[run][3], mb_fault[run][7][0]);
          3: u_mem3.set_stuck(1'b1, mb_fault[run][2], mb_fault[run][3], mb_fault[run][7][0]);
          default: ;
        endcase
      end

      apb_write(ADDR_IRQ_STATUS, 32'h7, error);
      apb_write(ADDR_FAULT, 32'h3, error);
      apb_write(ADDR_IRQ_EN, 32'h1, error);
      check({what, ": irq and fault lines low before the session"}, irq === 1'b0 && fault_det === 1'b0
            && fault_inf === 1'b0);
      u_mem1.record(1'b1);
      u_mem2.record(1'b1);
      u_mem3.record(1'b1);
      start_accepts = accepted;
      port_edges = 0;
      apb_write(ADDR_CMD, cmd, error);
      check($sformatf("%s: command 0x%08h accepted", what, cmd), !error);

      session_cycles = 0;
      while (irq !== 1'b1 && session_cycles < mb_predict[run] + SESSION_MARGIN) begin
        @(negedge clk_sys);
        #1;
        session_cycles++;
      end
      u_mem1.record(1'b0);
      u_mem2.record(1'b0);
      u_mem3.record(1'b0);
      $display("%s: irq after %0d cycles, model PREDICT %0d", what, session_cycles, mb_predict[run]);
      check({what, ": session ends with irq"}, irq === 1'b1);
      check({what, ": Q-channel request accepted"}, accepted > start_accepts);

      apb_read(ADDR_PREDICT, value, error);
      check($sformatf("%s: PREDICT 0x%08h, model 0x%08h", what, value, mb_predict[run]), value === mb_predict[run]);
      apb_read(ADDR_CYCLES, value, error);
      check($sformatf("%s: CYCLES %0d, port count %0d", what, value, port_edges), value === port_edges
            && value === mb_predict[run]);
      apb_read(ADDR_MISR_LO, low, error);
      apb_read(ADDR_MISR_HI, high, error);
      value = mb_last_slice[run];
      check($sformatf("%s: MISR 0x%08h%08h, model 0x%016h of slice %0d", what, high, low,
                      value < MAX_SLICES ? slice_signature[value] : 64'bx, value),
            value < MAX_SLICES && {high, low} === slice_signature[value]);
      apb_read(ADDR_STATUS, value, error);
      $display("%s: STATUS 0x%08h", what, value);
      check({what, ": STATUS DONE, not BUSY or ABORTED"}, value[ST_DONE] === 1'b1 && value[ST_BUSY] === 1'b0
            && value[ST_ABORTED] === 1'b0);
      check($sformatf("%s: STATUS.MBIST_FAIL and MBIST_SEGS 0x%02h, model 0x%02h", what, value[ST_MBIST+:7],
                      mb_status[run][6:0]), value[ST_MBIST+:7] === mb_status[run][6:0]);
      check({what, ": STATUS PASS and FAIL as the model"}, value[ST_PASS] === mb_pass[run][0]
            && value[ST_FAIL] === mb_fail[run][0]);
      apb_read(ADDR_FAIL_MAP, value, error);
      check($sformatf("%s: FAIL_MAP 0x%08h, model 0x%08h", what, value, mb_fail_map[run]), value === mb_fail_map[run]);
      for (int n = 0; n < 3; n++) begin
        apb_read(ADDR_MBIST_STATUS + 12'(4 * n), value, error);
        check($sformatf("%s: MBIST_STATUS%0d 0x%08h, model 0x%08h", what, n, value, mb_status_word[run][n]),
              value === mb_status_word[run][n]);
      end
      apb_read(ADDR_ERR, value, error);
      check({what, ": ERR clear"}, value[3:0] === 4'h0);
      apb_read(ADDR_FAULT, value, error);
      check({what, ": FAULT and fault lines as the model"}, value[1:0] === {1'b0, mb_fail[run][0]}
            && fault_det === mb_fail[run][0] && fault_inf === 1'b0);
      check($sformatf("%s: memory 1 edges %0d, reads %0d, writes %0d", what, u_mem1.edges,
                      u_mem1.reads, u_mem1.writes), enable[1] ? u_mem1.edges
            == mb_counts[run][1][0] && u_mem1.reads == mb_counts[run][1][1] && u_mem1.writes
            == mb_counts[run][1][2] : u_mem1.edges == 0);
      check($sformatf("%s: memory 2 edges %0d, reads %0d, writes %0d", what, u_mem2.edges,
                      u_mem2.reads, u_mem2.writes), enable[2] ? u_mem2.edges
            == mb_counts[run][2][0] && u_mem2.reads == mb_counts[run][2][1] && u_mem2.writes
            == mb_counts[run][2][2] : u_mem2.edges == 0);
      check($sformatf("%s: memory 3 edges %0d, reads %0d, writes %0d", what, u_mem3.edges,
                      u_mem3.reads, u_mem3.writes), enable[3] ? u_mem3.edges
            == mb_counts[run][3][0] && u_mem3.reads == mb_counts[run][3][1] && u_mem3.writes
            == mb_counts[run][3][2] : u_mem3.edges == 0);

      // a detected fault is cleared, so that the lines are low for the next session
      apb_write(ADDR_FAULT, 32'h3, error);
      @(posedge clk_sys);
      #1;
      check({what, ": fault lines low after FAULT is cleared"}, fault_det === 1'b0 && fault_inf === 1'b0);
      settle(KNOWN_CYCLES);
    end
  endtask

  // Tester. ate_si changes at the falling edge of clk_tst; ate_so is compared just before the
  // rising edge, where the tester samples it. Line n of the stream is driven for the edge that
  // samples it and holds the ate_so expected there; line 0 is the start code.
  logic [7:0] stream_si[STREAM_LINES];
  logic [7:0] stream_so[STREAM_LINES];
  logic [7:0] stream_care[STREAM_LINES];
  int unsigned stream_length = 0;
  bit stream_pending = 1'b0;
  bit stream_active = 1'b0;
  bit stream_done = 1'b0;
  int unsigned position = 0;
  int unsigned care_bits = 0;
  int unsigned compared = 0;
  int unsigned mismatches = 0;
  bit pulse_seen[STREAM_LINES];
  realtime tst_rise = 0;
  realtime dom_rise[NUM_GROUPS];

  initial begin
    #(TST_OFFSET);
    forever begin
      #(TST_HALF);
      tester_sample();
      clk_tst = 1'b1;
      tst_rise = $realtime;
      #(TST_HALF);
      clk_tst = 1'b0;
      tester_drive();
    end
  end

  function automatic void tester_sample();
    logic [7:0] differ;
    if (!stream_active) return;
    differ = (ate_so ^ stream_so[position]) & stream_care[position];
    compared += $countones(stream_care[position]);
    if (differ !== 8'h00) begin
      mismatches++;
      if (mismatches <= 10)
        $display("ate_so 0x%02h at line %0d, model 0x%02h under care 0x%02h, %0t", ate_so, position,
                 stream_so[position], stream_care[position], $time);
    end
  endfunction

  function automatic void tester_drive();
    if (stream_active) begin
      position++;
      if (position >= stream_length) begin
        stream_active = 1'b0;
        stream_done = 1'b1;
      end
    end else if (stream_pending) begin
      stream_pending = 1'b0;
      stream_active = 1'b1;
      position = 0;
    end
    ate_si = stream_active ? stream_si[position] : 8'h00;
  endfunction

  // group clock rises that coincide with a tester edge of the stream
  always @(posedge dom_clk[0]) dom_rise[0] = $realtime;
  always @(posedge dom_clk[1]) dom_rise[1] = $realtime;
  always @(posedge dom_clk[2]) dom_rise[2] = $realtime;
  always @(posedge dom_clk[3]) dom_rise[3] = $realtime;

  always @(posedge clk_tst) begin
    #1;
    if (stream_active) begin
      pulse_seen[position] = dom_rise[0] == tst_rise && dom_rise[1] == tst_rise && dom_rise[2] == tst_rise
          && dom_rise[3] == tst_rise;
      if ((dom_rise[0] == tst_rise || dom_rise[1] == tst_rise || dom_rise[2] == tst_rise || dom_rise[3] == tst_rise)
          && !pulse_seen[position])
        $display("group clocks partly pulsed at stream line %0d", position);
    end
  end

  // ate_cfg.txt and ate_stream.txt of dv/model/gen_ate_case.py
  logic [35:0] ate_comp_cfg;
  logic [31:0] ate_capture;
  logic [31:0] ate_mask[5];
  int unsigned ate_patterns;
  logic [7:0] model_k_min;

  task automatic read_ate_case(output bit ok);
    int file;
    int fields;
    int unsigned keys;
    string line;
    string key;
    logic [63:0] index;
    logic [63:0] value;
    logic [7:0] si;
    logic [7:0] so;
    logic [7:0] care;
    ok = 1'b0;
    keys = 0;
    file = $fopen({ate_dir, "/ate_cfg.txt"}, "r");
    if (file == 0) begin
      check({"open ", ate_dir, "/ate_cfg.txt"}, 1'b0);
      return;
    end
    while ($fgets(line, file) > 0) begin
      fields = $sscanf(line, "%s %h", key, value);
      if (fields != 2) begin
        check({"ATE configuration line parsed: ", line}, 1'b0);
        continue;
      end
      keys++;
      if (key == "COMP_CFG") ate_comp_cfg = value[35:0];
      else if (key == "CFG_CAPTURE") ate_capture = value[31:0];
      else if (key == "ATE_MASK0") ate_mask[0] = value[31:0];
      else if (key == "ATE_MASK1") ate_mask[1] = value[31:0];
      else if (key == "ATE_MASK2") ate_mask[2] = value[31:0];
      else if (key == "ATE_MASK3") ate_mask[3] = value[31:0];
      else if (key == "ATE_MASK4") ate_mask[4] = value[31:0];
      else if (key == "PATTERNS") ate_patterns = value[31:0];
      else begin
        check({"ATE configuration key known: ", key}, 1'b0);
        keys--;
      end
    end
    $fclose(file);

    model_k_min = 'x;
    file = $fopen({ate_dir, "/ate_model.txt"}, "r");
    if (file == 0) begin
      check({"open ", ate_dir, "/ate_model.txt"}, 1'b0);
      return;
    end
    while ($fgets(line, file) > 0) begin
      fields = $sscanf(line, "%s %h %h", key, index, value);
      if (fields == 3 && key == "k_min") model_k_min = value[7:0];
    end
    $fclose(file);

    stream_length = 0;
    care_bits = 0;
    file = $fopen({ate_dir, "/ate_stream.txt"}, "r");
    if (file == 0) begin
      check({"open ", ate_dir, "/ate_stream.txt"}, 1'b0);
      return;
    end
    while ($fgets(line, file) > 0) begin
      fields = $sscanf(line, "%h %h %h", si, so, care);
      if (fields != 3 || stream_length >= STREAM_LINES) begin
        check($sformatf("ATE stream line %0d parsed", stream_length), 1'b0);
        $fclose(file);
        return;
      end
      stream_si[stream_length] = si;
      stream_so[stream_length] = so;
      stream_care[stream_length] = care;
      care_bits += $countones(care);
      stream_length++;
    end
    $fclose(file);
    check($sformatf("ATE case read: COMP_CFG 0x%09h, %0d patterns, %0d stream lines, %0d care bits", ate_comp_cfg,
                    ate_patterns, stream_length, care_bits),
          keys == 8 && !$isunknown(ate_comp_cfg) && ate_comp_cfg[0] === 1'b1 && ate_comp_cfg[34:19] == ate_patterns
          && ate_patterns >= 4 && stream_length > 0 && stream_si[0] == START_CODE && care_bits > 0
          && !$isunknown(model_k_min));
    ok = keys == 8 && stream_length > 0;
  endtask

  task automatic comp_scan(input logic [35:0] word, output logic [35:0] captured);
    logic [SCAN_BITS-1:0] data_out;
    jtag_scan(1'b0, SCAN_BITS'(word), COMP_CFG_BITS, data_out);
    captured = data_out[35:0];
  endtask

  // expected group clock pulses at the tester edges of the stream: shift j of period p at line
  // 6 + WARMUP + pL + j
  task automatic check_shift_pulses(input int unsigned chain_len, input int unsigned warmup,
                                    input int unsigned period);
    int unsigned errors;
    int unsigned shifts;
    bit want;
    errors = 0;
    shifts = 0;
    for (int unsigned n = 0; n < stream_length; n++) begin
      want = n >= 6 + warmup && (n - 6 - warmup) / period <= ate_patterns && (n - 6 - warmup) % period < chain_len;
      shifts += want;
      if (pulse_seen[n] !== want) begin
        errors++;
        if (errors <= 5) $display("group clocks %b at stream line %0d, expected %b", pulse_seen[n], n, want);
      end
    end
    check($sformatf("%0d shift pulses at the tester edges of %0d stream lines", shifts, stream_length),
          errors == 0 && shifts == (ate_patterns + 1) * chain_len);
  endtask

  task automatic run_ate_case();
    bit ok;
    logic error;
    logic [35:0] captured;
    logic [31:0] value;
    logic [31:0] apb_status;
    int unsigned chain_len;
    int unsigned warmup;
    int unsigned k;
    int unsigned polls;
    int unsigned start_accepts;
    int unsigned waited;

    read_ate_case(ok);
    if (!ok) return;
    chain_len = ate_comp_cfg[8:1];
    warmup = ate_comp_cfg[12:9];
    k = ate_comp_cfg[18:13];
    for (int n = 0; n < stream_length; n++) pulse_seen[n] = 1'b0;

    // registers over APB
    apb_write(ADDR_CFG_CAPTURE, ate_capture, error);
    check("CFG_CAPTURE written", !error);
    for (int n = 0; n < 5; n++) begin
      apb_write(ADDR_ATE_MASK + 12'(4 * n), ate_mask[n], error);
      check($sformatf("ATE_MASK%0d written", n), !error);
    end
    apb_write(ADDR_IRQ_STATUS, 32'h7, error);
    apb_write(ADDR_IRQ_EN, 32'h1, error);
    check("irq low before the ATE session", irq === 1'b0);

    // start through the TAP, then poll COMP_STATUS there until ENTERED or REFUSED
    start_accepts = accepted;
    port_edges = 0;
    jtag_ir(IR_COMP_MODE);
    comp_scan(ate_comp_cfg, captured);
    check($sformatf("COMP_CFG start scan captures COMP_STATUS 0x%04h, no dropped update", captured[15:0]),
          captured[35:16] === '0 && captured[CS_ENDED] === 1'b0);
    polls = 0;
    do begin
      comp_scan('0, captured);
      polls++;
    end while (captured[CS_ENTERED] !== 1'b1 && captured[CS_REFUSED] !== 1'b1 && polls < COMP_POLLS);
    $display("COMP_STATUS 0x%04h through the TAP after %0d polls", captured[15:0], polls);
    check("COMP_STATUS ENTERED, not REFUSED or REQUESTED", captured[CS_ENTERED] === 1'b1
          && captured[CS_REFUSED] === 1'b0 && captured[CS_REQUESTED] === 1'b0 && captured[35:16] === '0);
    if (captured[CS_ENTERED] !== 1'b1) begin
      apb_read(ADDR_STATUS, value, error);
      apb_read(ADDR_COMP_STATUS, apb_status, error);
      $display("STATUS 0x%08h, COMP_STATUS 0x%08h over APB, qreq_n %b", value, apb_status, qreq_n);
      check("ATE session entered: stream, ate_so, shift pulses and session end not checked", 1'b0);
      return;
    end

    apb_read(ADDR_STATUS, value, error);
    $display("STATUS 0x%08h entered", value);
    check("STATUS BUSY and ATE, PHASE ATE", value[ST_BUSY] === 1'b1 && value[ST_ATE] === 1'b1
          && value[11:8] === PHASE_ATE);
    apb_read(ADDR_PREDICT, value, error);
    check("PREDICT 0 in the ATE session", value === 32'h0);
    check("domain isolated in test mode, dom_se high, dom_rst_n high",
          {dom_iso_en, dom_hold_en, dom_mem_bypass, dom_test_mode, dom_se, dom_rst_n} === 6'b111111);
    check("Q-channel request accepted", accepted > start_accepts && qreq_n === 1'b0);

    // the framer is armed within four tester edges of ENTERED
    repeat (4) @(posedge clk_tst);
    stream_pending = 1'b1;
    wait (stream_active);
    waited = 0;
    do begin
      apb_read(ADDR_COMP_STATUS, value, error);
      waited++;
    end while (value[CS_RUNNING] !== 1'b1 && waited < 20);
    check($sformatf("COMP_STATUS 0x%04h RUNNING after the start code", value[15:0]), value[CS_RUNNING] === 1'b1);
    wait (stream_done);

    // normal end after the final unload period
    waited = 0;
    while (irq !== 1'b1 && waited < ATE_END_LIMIT) begin
      @(negedge clk_sys);
      #1;
      waited++;
    end
    $display("ATE session: %0d of %0d care bits of ate_so compared, %0d mismatching lines, irq %0d cycles after the stream",
             compared, care_bits, mismatches, waited);
    check("every ate_so care bit compared", compared == care_bits && compared > 0);
    check("ate_so equals the model's compacted values", mismatches == 0);
    check("ATE session ends with irq", irq === 1'b1);
    check_shift_pulses(chain_len, warmup, 4 + warmup + chain_len + k);

    // the domain after the end
    #1;
    check("end: isolation released, dom_rst_n high, dom_se low, qreq_n high",
          {dom_iso_en, dom_hold_en, dom_mem_bypass, dom_test_mode, dom_se, dom_rst_n, qreq_n} === 7'b0000011);
    ok = 1'b1;
    repeat (8) begin
      @(posedge clk_sys);
      #1;
      ok &= dom_clk === {NUM_GROUPS{1'b1}};
      @(negedge clk_sys);
      #1;
      ok &= dom_clk === {NUM_GROUPS{1'b0}};
    end
    check("end: every dom_clk runs on clk_sys", ok);
    ok = 1'b1;
    repeat (16) begin
      @(posedge clk_tst);
      #1;
      ok &= ate_so === '0;
    end
    check("end: ate_so 0", ok);

    apb_read(ADDR_STATUS, value, error);
    $display("STATUS 0x%08h after the ATE session", value);
    check("STATUS DONE and ATE, not BUSY, ABORTED or PASS", value[ST_DONE] === 1'b1 && value[ST_ATE] === 1'b1
          && value[ST_BUSY] === 1'b0 && value[ST_ABORTED] === 1'b0 && value[ST_PASS] === 1'b0);
    apb_read(ADDR_COMP_STATUS, apb_status, error);
    $display("COMP_STATUS 0x%08h after the ATE session", apb_status);
    check("COMP_STATUS ENDED and RUNNING, not REQUESTED, REFUSED, OVERRUN or K_SMALL",
          apb_status[CS_ENDED] === 1'b1 && apb_status[CS_RUNNING] === 1'b1 && apb_status[CS_REQUESTED] === 1'b0
          && apb_status[CS_REFUSED] === 1'b0 && apb_status[CS_OVERRUN] === 1'b0 && apb_status[CS_K_SMALL] === 1'b0);
    check($sformatf("COMP_STATUS K_MIN 0x%02h, model 0x%02h", apb_status[15:8], model_k_min),
          apb_status[15:8] === model_k_min && apb_status[31:16] === '0);
    apb_read(ADDR_IRQ_STATUS, value, error);
    check("IRQ_STATUS DONE", value[0] === 1'b1);
    apb_read(ADDR_PREDICT, value, error);
    check("PREDICT 0 after the ATE session", value === 32'h0);
    apb_read(ADDR_CYCLES, value, error);
    check($sformatf("CYCLES %0d, port count %0d", value, port_edges), value === port_edges && value > 0);
    apb_read(ADDR_ERR, value, error);
    check("ERR clear", value[3:0] === 4'h0);
    apb_read(ADDR_FAULT, value, error);
    check("FAULT clear", value[1:0] === 2'b00 && fault_det === 1'b0 && fault_inf === 1'b0);
    check("one quiesce", accepted - start_accepts == 1);

    jtag_cycles(1'b0, 16);
    comp_scan('0, captured);
    check($sformatf("COMP_STATUS 0x%04h through the TAP equals APB", captured[15:0]),
          captured[15:0] === apb_status[15:0] && captured[35:16] === '0);
  endtask

`ifdef WTN_GL_TRACE
  // Trace of the signature, generator and scan-out registers 1 ns after every clk_sys edge, for a
  // comparison of the netlist with the RTL built from the same bench. gl_trace.py writes the nets.
  // With WTN_GL_TRACE_FLOPS every flop of the netlist is written too, between +trace_from and
  // +trace_to (ns), where the run stops.
  `include "gl_trace.svh"

  int trace_file;
  string trace_path;
  longint unsigned trace_cycle = 0;
  realtime trace_from = 0;
  realtime trace_to = 0;
  string trace_phase = "";

  initial begin
    if (!$value$plusargs("trace=%s", trace_path)) trace_path = "gl_trace.txt";
    void'($value$plusargs("trace_from=%f", trace_from));
    void'($value$plusargs("trace_to=%f", trace_to));
    trace_file = $fopen(trace_path, "w");
  end

  always @(clk_sys) begin
    if (clk_sys) trace_cycle++;
    #1;
    if (phase != trace_phase) begin
      $fdisplay(trace_file, "# %s", phase);
      trace_phase = phase;
    end
    $fdisplay(trace_file, "%0d %0d %.3f dom_clk %h dom_se %h sys_enable %h fall_enable %h misr %h prpg %h scan_in %h so_reg %h so_fall %h",
              trace_cycle, clk_sys, $realtime, dom_clk, dom_se, trace_sys_enable, trace_fall_enable, trace_misr,
              trace_prpg, trace_scan_in, trace_so_reg, trace_so_fall);
`ifdef WTN_GL_TRACE_FLOPS
    if ($realtime >= trace_from && $realtime <= trace_to)
      $fdisplay(trace_file, "flops %0d %0d %b", trace_cycle, clk_sys, trace_flops);
    if ($realtime > trace_to) begin
      $display("flop trace ends at %0t, no result", $time);
      $finish;
    end
`endif
  end
`endif

  // cycle watchdog
  initial begin
    repeat (RESET_CYCLES + 2 * KNOWN_CYCLES + RELEASE_DONE + 60_000) @(posedge clk_sys);
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
