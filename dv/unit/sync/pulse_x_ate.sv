module pulse_x_ate
  import wtn_pkg::*;
(
    input  logic                    clk_sys,
    input  logic                    rst,
    input  logic                    clk_tst,
    input  logic                    rst_tst_n,
    input  logic [  COMP_CFG_W-1:0] cfg,
    input  logic                    entered,
    input  logic                    ended,
    input  logic                    capture_ack,
    input  logic                    scan_select,
    input  logic [  NUM_CHAINS-1:0] ate_mask,
    input  logic [ATE_CHANNELS-1:0] ate_si,
    input  logic [  NUM_CHAINS-1:0] dom_so,
    output logic                    running,
    output logic                    capture_req,
    output logic                    done,
    output logic                    overrun,
    output logic                    tst_reset,
    output logic                    tst_shift,
    output logic [ATE_CHANNELS-1:0] ate_so,
    output logic                    ate_clear,
    output logic                    ate_step,
    output logic [  LFSR_WIDTH-1:0] ate_inject
);

  // the interfaces end here, so that the netlist has flat ports
  wtn_ate_if ate_if ();
  wtn_mask_if mask_if ();
  wtn_occ_if occ_if ();
  wtn_prpg_if prpg_if ();

  assign ate_if.cfg = cfg;
  assign ate_if.entered = entered;
  assign ate_if.ended = ended;
  assign ate_if.capture_ack = capture_ack;
  assign ate_if.scan_select = scan_select;
  assign mask_if.ate_mask = ate_mask;
  assign running = ate_if.running;
  assign capture_req = ate_if.capture_req;
  assign done = ate_if.done;
  assign overrun = ate_if.overrun;
  assign tst_reset = ate_if.tst_reset;
  assign tst_shift = occ_if.tst_shift;
  assign ate_clear = prpg_if.ate_clear;
  assign ate_step = prpg_if.ate_step;
  assign ate_inject = prpg_if.ate_inject;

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

endmodule
