module wtn_seq_inv_chk
  import wtn_pkg::*;
#(
    parameter int unsigned ABORT_FIGURE = 13,
    parameter int unsigned ABORT_LIMIT  = 24
) (
    input logic                  clk_sys,
    input logic                  rst,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [           3:0] pwdata_op,
    input logic                  pready,
    input logic                  ate_session,
    input logic                  dom_iso_en,
    input logic                  dom_se,
    input logic                  dom_rst_n
);

  logic abort_done;
  logic [2:0] reset_recent;

  // an APB ABORT write completes at the edge that samples pready; an abort of an ATE session
  // waits for the clock switch and has its own figure
  assign abort_done = psel && penable && pwrite && pready && (paddr == ADDR_CMD)
      && (pwdata_op == CMD_ABORT) && !ate_session;

  a_abort_figure :
  assert property (@(posedge clk_sys) disable iff (rst)
    abort_done |-> ##[1:ABORT_FIGURE+1] !dom_iso_en);

  a_abort_limit :
  assert property (@(posedge clk_sys) disable iff (rst)
    abort_done |-> ##[1:ABORT_LIMIT+1] !dom_iso_en);

  // A system reset clears dom_se and dom_rst_n together, so its first edges are left out.
  always_ff @(posedge clk_sys) begin
    reset_recent <= {reset_recent[1:0], rst};
  end

  // every exit, also one that starts between a launch-on-shift launch and its capture, clears
  // dom_se two edges before it asserts the domain reset
  a_reset_se :
  assert property (@(posedge clk_sys) disable iff (rst || (reset_recent != '0))
    $fell(dom_rst_n) |-> (!dom_se && $past(!dom_se) && $past(!dom_se, 2)));

endmodule

bind wtn_top wtn_seq_inv_chk u_seq_inv_chk (
    .clk_sys(clk_sys),
    .rst(rst),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata_op(pwdata[3:0]),
    .pready(pready),
    .ate_session(ctrl_if.status.ate),
    .dom_iso_en(dom_iso_en),
    .dom_se(dom_se),
    .dom_rst_n(dom_rst_n)
);
