module wtn_tb_top;
  import wtn_tb_pkg::*;

  localparam int unsigned CHAINS = 160;

  // clocks and resets
  logic clk_sys = 1'b0;
  logic clk_tst;
  logic tck;
  logic rst_sys_n = 1'b0;
  logic rst_tst_n = 1'b0;
  logic trst_n = 1'b0;

  // apb slave port
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // otp master port
  logic otp_psel;
  logic otp_penable;
  logic otp_pwrite;
  logic [31:0] otp_paddr;
  logic [31:0] otp_pwdata;
  logic [3:0] otp_pstrb;
  logic [2:0] otp_pprot;
  logic [31:0] otp_prdata;
  logic otp_pready;
  logic otp_pslverr;

  // q-channel
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;

  // jtag and ate
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;
  logic [7:0] ate_si;
  logic [7:0] ate_so;

  // domain
  logic [3:0] dom_clk;
  logic dom_se;
  logic [CHAINS-1:0] dom_si;
  logic [CHAINS-1:0] dom_so;
  logic dom_rst_n;
  logic dom_test_mode;
  logic dom_iso_en;
  logic dom_hold_en;
  logic dom_mem_bypass;
  logic [31:0] dom_tp_en;
  logic [31:0] dom_tp_obs;
  logic [31:0] cut_tp_obs;

  // memory test bus
  logic [MEMORIES-1:0] dom_mb_sel;
  logic [11:0] dom_mb_addr;
  logic [31:0] dom_mb_wdata;
  logic dom_mb_we;
  logic dom_mb_re;
  logic [31:0] dom_mb_rdata;

  logic fault_det;
  logic fault_inf;
  logic irq;

  // core under test sources
  logic [cut_pkg::FN_IN_WIDTH-1:0] fn_in;
  logic [cut_pkg::FN_OUT_WIDTH-1:0] fn_out;
  logic [cut_pkg::WEIGHT_WIDTH-1:0] x_mem_data;
  logic [cut_pkg::PROBE_WIDTH-1:0] x_probe;
  logic [31:0] x_state = 32'h1;

  // +sys_high and +sys_low set the clk_sys levels in ps. The monitor's pulse rules follow them,
  // but the ATE phase checks and the memory bus rules assume two equal levels.
  initial begin
    void'($value$plusargs("sys_high=%d", sys_high));
    void'($value$plusargs("sys_low=%d", sys_low));
    forever begin
      #(sys_low) clk_sys = 1'b1;
      #(sys_high) clk_sys = 1'b0;
    end
  end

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
      .dom_rst_n     (dom_rst_n),
      .dom_test_mode (dom_test_mode),
      .dom_iso_en    (dom_iso_en),
      .dom_hold_en   (dom_hold_en),
      .dom_mem_bypass(dom_mem_bypass),
      .dom_tp_en     (dom_tp_en),
      .dom_tp_obs    (dom_tp_obs),
      .dom_so        (dom_so),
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

  cut_top u_cut (
      .dom_clk       (dom_clk),
      .dom_rst_n     (dom_rst_n),
      .dom_se        (dom_se),
      .dom_si        (dom_si),
      .dom_so        (dom_so),
      .dom_test_mode (dom_test_mode),
      .dom_iso_en    (dom_iso_en),
      .dom_hold_en   (dom_hold_en),
      .dom_mem_bypass(dom_mem_bypass),
      .dom_tp_en     (dom_tp_en),
      .dom_tp_obs    (cut_tp_obs),
      .fn_in         (fn_in),
      .fn_out        (fn_out),
      .x_mem_data    (x_mem_data),
      .x_probe       (x_probe),
      .coef_mb_sel   (dom_mb_sel[0]),
      .mb_addr       (dom_mb_addr),
      .mb_wdata      (dom_mb_wdata),
      .mb_we         (dom_mb_we),
      .mb_re         (dom_mb_re),
      .coef_mb_rdata (mem_rdata[0])
  );

  // Memories 1 to 3 of the domain. Their functional ports stay idle unless a test sets mem_junk,
  // which writes seed-drawn words at random in test mode, between the memory test's items.
  logic [31:0] mem_rdata[MEMORIES];
  logic [3:0] mem_clock;
  bit mem_junk;
  logic [31:0] junk_state = 32'h1;
  logic junk_we[MEMORIES];
  logic [11:0] junk_addr[MEMORIES];
  logic [31:0] junk_data[MEMORIES];

  for (genvar m = 1; m < MEMORIES; m++) begin : g_mem
    wtn_tb_mem #(
        .WORDS  (MEM_WORDS[m]),
        .WIDTH  (MEM_WIDTH[m]),
        .LATENCY(MEM_LATENCY[m])
    ) u_mem (
        .clk     (dom_clk[MEM_GROUP[m]]),
        .scan_en (dom_se),
        .mb_sel  (dom_mb_sel[m]),
        .mb_addr (dom_mb_addr),
        .mb_wdata(dom_mb_wdata),
        .mb_we   (dom_mb_we),
        .mb_re   (dom_mb_re),
        .mb_rdata(mem_rdata[m]),
        .fn_we   (junk_we[m]),
        .fn_waddr(junk_addr[m]),
        .fn_wdata(MEM_WIDTH[m]'(junk_data[m])),
        .fn_raddr(12'h0),
        .fn_rdata()
    );
  end

  for (genvar m = 0; m < MEMORIES; m++) begin : g_mem_clock
    assign mem_clock[m] = dom_clk[MEM_GROUP[m]];
  end

  always @(negedge clk_sys) begin
    for (int m = 1; m < MEMORIES; m++) begin
      junk_we[m] <= mem_junk && dom_test_mode && xorshift(junk_state) < 32'h4000_0000;
      junk_addr[m] <= 12'(xorshift(junk_state) % MEM_WORDS[m]);
      junk_data[m] <= xorshift(junk_state);
    end
  end

  always_comb begin
    dom_mb_rdata = '0;
    for (int m = 0; m < MEMORIES; m++) if (dom_mb_sel[m]) dom_mb_rdata |= mem_rdata[m];
  end

  // Bus rules. Every clk_sys edge of either kind keeps the bus one a quarter period after it in
  // mb_after, by half period. A memory edge at half period h must then see the values of h - 1 and
  // h - 2, because each value is set at an edge of its own kind at least a period before.
  typedef struct packed {
    logic [MEMORIES-1:0] sel;
    logic we;
    logic re;
    logic [11:0] addr;
    logic [31:0] wdata;
  } mb_bus_t;

  mb_bus_t mb_after[4];
  bit mb_timing_check = 1'b1;
  longint unsigned mb_rule_errors;
  longint unsigned mb_timing_checks;
  longint unsigned mb_active_edges;

  function automatic longint half_now();
    return (longint'($realtime) + SYS_HALF / 2) / SYS_HALF + 1;
  endfunction

  function automatic mb_bus_t mb_bus_now();
    return '{dom_mb_sel, dom_mb_we, dom_mb_re, dom_mb_addr, dom_mb_wdata};
  endfunction

  function automatic void mb_rule_error(string message);
    mb_rule_errors++;
    if (mb_rule_errors <= 8) fail(message);
  endfunction

  always @(clk_sys) begin
    mb_bus_t bus;
    longint half;
    half = half_now();
    #(SYS_HALF / 2);
    bus = mb_bus_now();
    mb_after[half%4] = bus;
    if (armed && rst_sys_n) begin
      if (!$onehot0(bus.sel)) mb_rule_error($sformatf("dom_mb_sel %b has more than one bit set", bus.sel));
      if (bus.sel == '0 && (bus.we || bus.re || bus.addr != '0 || bus.wdata != '0))
        mb_rule_error($sformatf("memory bus not 0 with dom_mb_sel 0: we %b re %b addr 0x%03h wdata 0x%08h", bus.we,
                                bus.re, bus.addr, bus.wdata));
      if (bus.we && bus.re) mb_rule_error("dom_mb_we and dom_mb_re both set");
      if (bus.sel != '0 && !dom_test_mode) mb_rule_error($sformatf("dom_mb_sel %b outside test mode", bus.sel));
    end
    if (bus.sel != '0) mb_active_edges++;
  end

  for (genvar m = 0; m < MEMORIES; m++) begin : g_mb_timing
    always @(posedge mem_clock[m]) begin
      mb_bus_t seen;
      mb_bus_t one;
      mb_bus_t two;
      longint half;
      half = half_now();
      seen = mb_bus_now();
      one = mb_after[(half-1)%4];
      two = mb_after[(half-2)%4];
      if (armed && rst_sys_n && mb_timing_check) begin
        mb_timing_checks++;
        if (seen.sel[m] !== one.sel[m] || seen.sel[m] !== two.sel[m])
          mb_rule_error($sformatf("memory %0d at half period %0d: select %b, %b and %b over the last period", m, half,
                                  two.sel[m], one.sel[m], seen.sel[m]));
        else if (seen.sel[m] && (seen !== one || seen !== two))
          mb_rule_error($sformatf("memory %0d at half period %0d: bus 0x%0h, not held a period (0x%0h, 0x%0h)", m,
                                  half, seen, two, one));
      end
    end
  end

  // x sources, redrawn every cycle; functional inputs stay idle outside isolation
  always @(negedge clk_sys) begin
    logic [31:0] draw;
    draw = xorshift(x_state);
    fn_in <= dom_iso_en ? cut_pkg::FN_IN_WIDTH'(draw) : '0;
    x_mem_data <= cut_pkg::WEIGHT_WIDTH'(draw >> 20);
    x_probe <= cut_pkg::PROBE_WIDTH'(xorshift(x_state));
  end

  // Observation points as the block sees them. A test can replace each bit of the core
  // under test's net: tp_obs_random draws a new value every cycle (the two-state stand-in
  // for an unknown net), tp_obs_hold drives tp_obs_value, and tp_obs_invert turns the net over.
  logic [31:0] tp_obs_random = '0;
  logic [31:0] tp_obs_hold = '0;
  logic [31:0] tp_obs_value = '0;
  logic [31:0] tp_obs_invert = '0;
  logic [31:0] tp_obs_draw = '0;
  logic [31:0] tp_obs_state = 32'h0B5E_4E01;

  assign dom_tp_obs = tp_obs_random & tp_obs_draw | tp_obs_hold & ~tp_obs_random & tp_obs_value
      | ~(tp_obs_random | tp_obs_hold) & (cut_tp_obs ^ tp_obs_invert);

  always @(negedge clk_sys) tp_obs_draw <= xorshift(tp_obs_state);

  function automatic void tp_obs_pass();
    tp_obs_random = '0;
    tp_obs_hold = '0;
    tp_obs_value = '0;
    tp_obs_invert = '0;
  endfunction

  wtn_tb_apb_master u_apb (
      .clk    (clk_sys),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  wtn_tb_otp u_otp (
      .clk    (clk_sys),
      .rst_n  (rst_sys_n),
      .psel   (otp_psel),
      .penable(otp_penable),
      .pwrite (otp_pwrite),
      .paddr  (otp_paddr),
      .pwdata (otp_pwdata),
      .pstrb  (otp_pstrb),
      .pprot  (otp_pprot),
      .prdata (otp_prdata),
      .pready (otp_pready),
      .pslverr(otp_pslverr)
  );

  wtn_tb_qch_device u_qdev (
      .clk      (clk_sys),
      .rst_n    (rst_sys_n),
      .qreq_n   (qreq_n),
      .qaccept_n(qaccept_n),
      .qdeny    (qdeny),
      .qactive  (qactive)
  );

  wtn_tb_jtag u_jtag (
      .tck   (tck),
      .trst_n(trst_n),
      .tms   (tms),
      .tdi   (tdi),
      .tdo   (tdo),
      .tdo_en(tdo_en)
  );

  wtn_tb_ate u_ate (
      .clk_tst(clk_tst),
      .ate_si (ate_si),
      .ate_so (ate_so),
      .dom_clk(dom_clk)
  );

  // The monitor's pulse-width rule holds for clk_sys pulses only. While an ATE
  // test sets ate_clocks the monitor sees no group clock, and the check below
  // takes over. The flag changes just after a falling clk_sys edge while
  // dom_clk follows clk_sys, so the monitor sees no cut pulse. The monitor also
  // takes the flag as the tester's ATE session when it judges a system reset.
  bit ate_clocks = 1'b0;
  logic [3:0] mon_dom_clk;
  assign mon_dom_clk = ate_clocks ? 4'h0 : dom_clk;

  realtime ate_rise[4];
  realtime ate_fall[4];
  for (genvar g = 0; g < 4; g++) begin : g_ate_phase
    always @(posedge dom_clk[g]) begin
      ate_rise[g] = $realtime;
      if (armed && ate_clocks && ate_fall[g] > 0 && ate_rise[g] - ate_fall[g] < real'(SYS_HALF < u_ate.half ? SYS_HALF : u_ate.half))
        fail($sformatf("dom_clk[%0d] low phase %0t in an ATE session", g, ate_rise[g] - ate_fall[g]));
    end
    always @(negedge dom_clk[g]) begin
      ate_fall[g] = $realtime;
      if (armed && ate_clocks && ate_rise[g] > 0 && ate_fall[g] - ate_rise[g] != real'(SYS_HALF)
          && ate_fall[g] - ate_rise[g] != real'(u_ate.half))
        fail($sformatf("dom_clk[%0d] high phase %0t in an ATE session", g, ate_fall[g] - ate_rise[g]));
    end
  end

  wtn_tb_monitor u_mon (
      .clk_sys       (clk_sys),
      .rst_sys_n     (rst_sys_n),
      .clk_tst       (clk_tst),
      .ate_session   (ate_clocks),
      .qreq_n        (qreq_n),
      .qaccept_n     (qaccept_n),
      .qactive       (qactive),
      .dom_clk       (mon_dom_clk),
      .dom_clk_port  (dom_clk),
      .dom_se        (dom_se),
      .dom_rst_n     (dom_rst_n),
      .dom_test_mode (dom_test_mode),
      .dom_iso_en    (dom_iso_en),
      .dom_hold_en   (dom_hold_en),
      .dom_mem_bypass(dom_mem_bypass),
      .dom_tp_en     (dom_tp_en),
      .fault_det     (fault_det),
      .fault_inf     (fault_inf),
      .irq           (irq),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pready        (pready),
      .pslverr       (pslverr)
  );

  // a CMD write queued behind a network command may wait for both answers
  wtn_tb_apb_chk #(
      .ADDR_W  (12),
      .MAX_WAIT(32),
      .NAME    ("apb")
  ) u_apb_chk (
      .clk    (clk_sys),
      .rst_n  (rst_sys_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .pslverr(pslverr)
  );

  wtn_tb_apb_chk #(
      .ADDR_W   (32),
      .READ_ONLY(1),
      .MAX_WAIT (1 << 20),
      .NAME     ("otp")
  ) u_otp_chk (
      .clk    (clk_sys),
      .rst_n  (rst_sys_n),
      .psel   (otp_psel),
      .penable(otp_penable),
      .pwrite (otp_pwrite),
      .paddr  (otp_paddr),
      .pwdata (otp_pwdata),
      .pstrb  (otp_pstrb),
      .pprot  (otp_pprot),
      .pready (otp_pready),
      .pslverr(otp_pslverr)
  );

  wtn_tb_qch_chk u_qch_chk (
      .clk      (clk_sys),
      .rst_n    (rst_sys_n),
      .qreq_n   (qreq_n),
      .qaccept_n(qaccept_n),
      .qdeny    (qdeny)
  );

  `include "wtn_tb_defects.svh"
  `include "wtn_tb_tasks.svh"
  `include "wtn_top_tests.svh"

  // cycle watchdog
  longint unsigned watchdog_cycles = 4_000_000;
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk_sys);
    fail($sformatf("watchdog: %0d clk_sys cycles", watchdog_cycles));
    finish_test();
  end

  // assertions wait for the power-on reset, see power_on
  initial $assertoff;

  initial begin
    string name;
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    x_state = seed * 32'h9E37_79B9 + 1;
    junk_state = seed * 32'h27D4_EB2F + 11;
    mem_junk = $test$plusargs("mem_junk");
    tp_obs_state = seed * 32'h85EB_CA6B + 7;
    u_apb.seed(seed * 7 + 3, 3);
    u_otp.seed(seed * 13 + 5, 2);
    if (!$value$plusargs("test=%s", name)) begin
      fail("no +test given");
      finish_test();
    end
    test_name = name;
    test_go = 1;
    @(posedge clk_sys);
    if (!test_claimed) begin
      fail($sformatf("unknown test %s", name));
      finish_test();
    end
  end

endmodule
