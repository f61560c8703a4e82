module wtn_top
  import wtn_pkg::*;
(
    // clocks and resets
    input logic clk_sys,
    input logic rst_sys_n,
    input logic clk_tst,
    input logic rst_tst_n,
    input logic tck,
    input logic trst_n,

    // apb4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // apb4 master to the otp
    output logic        otp_psel,
    output logic        otp_penable,
    output logic        otp_pwrite,
    output logic [31:0] otp_paddr,
    output logic [31:0] otp_pwdata,
    output logic [ 3:0] otp_pstrb,
    output logic [ 2:0] otp_pprot,
    input  logic [31:0] otp_prdata,
    input  logic        otp_pready,
    input  logic        otp_pslverr,

    // q-channel
    output logic qreq_n,
    input  logic qaccept_n,
    input  logic qdeny,
    input  logic qactive,

    // jtag
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // domain
    output logic [NUM_GROUPS-1:0] dom_clk,
    output logic                  dom_se,
    output logic [NUM_CHAINS-1:0] dom_si,
    input  logic [NUM_CHAINS-1:0] dom_so,
    output logic                  dom_rst_n,
    output logic                  dom_test_mode,
    output logic                  dom_iso_en,
    output logic                  dom_hold_en,
    output logic                  dom_mem_bypass,
    output logic [    NUM_TP-1:0] dom_tp_en,
    input  logic [    NUM_TP-1:0] dom_tp_obs,

    // memory test bus
    output logic [MB_MEMORIES-1:0] dom_mb_sel,
    output logic [  MB_ADDR_W-1:0] dom_mb_addr,
    output logic [  MB_DATA_W-1:0] dom_mb_wdata,
    output logic                   dom_mb_we,
    output logic                   dom_mb_re,
    input  logic [  MB_DATA_W-1:0] dom_mb_rdata,

    // ate channels
    input  logic [ATE_CHANNELS-1:0] ate_si,
    output logic [ATE_CHANNELS-1:0] ate_so,

    // safety
    output logic fault_det,
    output logic fault_inf,
    output logic irq
);

  localparam int unsigned QREQ_HOLD_EDGES = 3;

  logic rst;
  logic qreq_n_channel;
  logic qreq_hold;
  logic [QREQ_HOLD_EDGES-1:0] qreq_hold_stage;

  wtn_ctrl_if ctrl_if ();
  wtn_gold_if gold_if ();
  wtn_prpg_if prpg_if ();
  wtn_misr_if misr_if ();
  wtn_mask_if mask_if ();
  wtn_occ_if occ_if ();
  wtn_qch_if qch_if ();
  wtn_xctl_if xctl_if ();
  wtn_ate_if ate_if ();
  wtn_diag_if diag_if ();
  wtn_mbist_if mbist_if ();

  logic mux_clk;
  logic clk_sys_n;

  // one inverted clk_sys for every falling-edge flop
  wtn_clk_inv u_clk_sys_inv (
      .clk  (clk_sys),
      .clk_n(clk_sys_n)
  );

  // system reset
  wtn_rst_sync u_rst_sys (
      .clk     (clk_sys),
      .rst_n_in(rst_sys_n),
      .rst     (rst)
  );

  // registers and commands
  wtn_acc u_acc (
      .clk      (clk_sys),
      .rst      (rst),
      .rst_sys_n(rst_sys_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .tck      (tck),
      .trst_n   (trst_n),
      .tms      (tms),
      .tdi      (tdi),
      .tdo      (tdo),
      .tdo_en   (tdo_en),
      .ctrl     (ctrl_if.acc),
      .diag     (diag_if.acc),
      .fault_det(fault_det),
      .fault_inf(fault_inf),
      .irq      (irq)
  );

  // session engine
  wtn_seq u_seq (
      .clk   (clk_sys),
      .rst   (rst),
      .ctrl  (ctrl_if.seq),
      .gold  (gold_if.seq),
      .prpg  (prpg_if.seq),
      .misr  (misr_if.seq),
      .occ   (occ_if.seq),
      .qch   (qch_if.seq),
      .xctl  (xctl_if.seq),
      .ate   (ate_if.seq),
      .diag  (diag_if.seq),
      .mbist (mbist_if.seq),
      .dom_se(dom_se)
  );

  // q-channel and domain reset
  wtn_qch u_qch (
      .clk      (clk_sys),
      .rst      (rst),
      .ctrl     (ctrl_if.cfg_rd),
      .qch      (qch_if.qch),
      .xctl     (xctl_if.qch),
      .qaccept_n(qaccept_n),
      .qdeny    (qdeny),
      .qactive  (qactive),
      .qreq_n   (qreq_n_channel),
      .dom_rst_n(dom_rst_n)
  );

  // qreq_n over a system reset
  // The Q-Channel device leaves reset with rst_sys_n, which can be before rst has set the
  // channel's qreq_n register. Flops set by the raw port hold qreq_n high up to the third edge
  // after rst_sys_n rises, one edge after the shortest sampled reset has set the register, so
  // qreq_n cannot glitch. A pulse that no edge samples is cleared the same way.
  always_ff @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      qreq_hold_stage <= '1;
    end else begin
      qreq_hold_stage <= {qreq_hold_stage[QREQ_HOLD_EDGES-2:0], 1'b0};
    end
  end

  assign qreq_hold = qreq_hold_stage[QREQ_HOLD_EDGES-1];

  assign qreq_n = qreq_n_channel || qreq_hold;

  // test controls and masks
  wtn_xctl u_xctl (
      .clk           (clk_sys),
      .rst           (rst),
      .ctrl          (ctrl_if.cfg_rd),
      .xctl          (xctl_if.xctl),
      .mask          (mask_if.xctl),
      .dom_test_mode (dom_test_mode),
      .dom_iso_en    (dom_iso_en),
      .dom_hold_en   (dom_hold_en),
      .dom_mem_bypass(dom_mem_bypass),
      .dom_tp_en     (dom_tp_en)
  );

  // otp records
  wtn_gold u_gold (
      .clk        (clk_sys),
      .rst        (rst),
      .rst_sys_n  (rst_sys_n),
      .gold       (gold_if.gold),
      .ctrl       (ctrl_if.cfg_rd),
      .otp_psel   (otp_psel),
      .otp_penable(otp_penable),
      .otp_pwrite (otp_pwrite),
      .otp_paddr  (otp_paddr),
      .otp_pwdata (otp_pwdata),
      .otp_pstrb  (otp_pstrb),
      .otp_pprot  (otp_pprot),
      .otp_prdata (otp_prdata),
      .otp_pready (otp_pready),
      .otp_pslverr(otp_pslverr)
  );

  // scan-in, shared by lbist and ate sessions
  assign prpg_if.sys_open = occ_if.on_sys;
  assign prpg_if.tst_open = occ_if.tst_open;
  assign prpg_if.ate_session = ate_if.scan_select;

  wtn_prpg u_prpg (
      .clk    (mux_clk),
      .rst    (rst),
      .prpg_if(prpg_if.prpg)
  );

  // scan-out
  wtn_misr u_misr (
      .clk       (clk_sys),
      .clk_n     (clk_sys_n),
      .rst       (rst),
      .dom_so    (dom_so),
      .dom_tp_obs(dom_tp_obs),
      .misr_if   (misr_if.misr),
      .mask_if   (mask_if.misr),
      .occ_if    (occ_if.misr),
      .ctrl_if   (ctrl_if.misr),
      .cfg_if    (ctrl_if.cfg_rd)
  );

  // domain clocks
  wtn_occ u_occ (
      .clk_sys  (clk_sys),
      .clk_sys_n(clk_sys_n),
      .rst      (rst),
      .clk_tst  (clk_tst),
      .rst_tst_n(rst_tst_n),
      .occ_if   (occ_if.occ),
      .ctrl_if  (ctrl_if.cfg_rd),
      .dom_clk  (dom_clk),
      .mux_clk  (mux_clk)
  );

  // ate framer, decompressor and compactor
  wtn_ate u_ate (
      .clk_sys  (clk_sys),
      .rst      (rst),
      .clk_tst  (clk_tst),
      .rst_tst_n(rst_tst_n),
      .ate_if   (ate_if.ate),
      .mask_if  (mask_if.cmp),
      .occ_if   (occ_if.ate),
      .ate_si   (ate_si),
      .ate_so   (ate_so),
      .dom_so   (dom_so),
      .prpg_if  (prpg_if.dec)
  );

  // diagnosis and capture buffer
  wtn_diag u_diag (
      .clk    (clk_sys),
      .rst    (rst),
      .diag_if(diag_if.diag),
      .misr_if(misr_if.diag)
  );

  // memory bist
  wtn_mbist u_mbist (
      .clk         (clk_sys),
      .clk_n       (clk_sys_n),
      .rst         (rst),
      .mbist_if    (mbist_if.mbist),
      .occ_if      (occ_if.mbist),
      .ctrl_if     (ctrl_if.mbist),
      .dom_mb_sel  (dom_mb_sel),
      .dom_mb_addr (dom_mb_addr),
      .dom_mb_wdata(dom_mb_wdata),
      .dom_mb_we   (dom_mb_we),
      .dom_mb_re   (dom_mb_re),
      .dom_mb_rdata(dom_mb_rdata)
  );

  assign dom_si = prpg_if.scan_in;

  // strobes read only by the bound checkers
  // verilator lint_off UNUSEDSIGNAL
  logic unused_strobes;
  assign unused_strobes = ^{prpg_if.state, misr_if.signature};
  // verilator lint_on UNUSEDSIGNAL

endmodule
