module wtn_ate
  import wtn_pkg::*;
(
    input logic clk_sys,
    input logic rst,
    input logic clk_tst,
    input logic rst_tst_n,

    wtn_ate_if.ate  ate_if,
    wtn_mask_if.cmp mask_if,
    wtn_occ_if.ate  occ_if,

    input  logic [ATE_CHANNELS-1:0] ate_si,
    output logic [ATE_CHANNELS-1:0] ate_so,
    input  logic [  NUM_CHAINS-1:0] dom_so,
    output logic [  NUM_CHAINS-1:0] scan_in
);

  // placeholder until the framer is built
  assign ate_if.running = 1'b0;
  assign ate_if.capture_req = 1'b0;
  assign ate_if.done = 1'b0;
  assign ate_if.overrun = 1'b0;
  assign ate_if.tst_reset = 1'b0;
  assign occ_if.tst_shift = 1'b0;
  assign ate_so = '0;
  assign scan_in = '0;

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{clk_sys, rst, clk_tst, rst_tst_n, ate_if.cfg, ate_if.entered, ate_if.ended,
      ate_if.capture_ack, ate_if.scan_select, mask_if.ate_mask, ate_si, dom_so};
  // verilator lint_on UNUSEDSIGNAL

endmodule
