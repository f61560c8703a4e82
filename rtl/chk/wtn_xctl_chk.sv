module wtn_xctl_chk
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic enter,
    input logic release_controls,
    input logic mask_load,
    input logic [NUM_CHAINS-1:0] chain_mask,
    input logic dom_test_mode,
    input logic dom_iso_en,
    input logic dom_hold_en,
    input logic dom_mem_bypass
);

  // the four controls move together
  assert property (@(posedge clk) disable iff (rst)
    (dom_iso_en == dom_test_mode) && (dom_hold_en == dom_test_mode)
      && (dom_mem_bypass == dom_test_mode));

  assert property (@(posedge clk) disable iff (rst) !(enter && release_controls));

  assert property (@(posedge clk) disable iff (rst) enter |=> dom_test_mode);

  assert property (@(posedge clk) disable iff (rst) release_controls |=> !dom_test_mode);

  assert property (@(posedge clk) disable iff (rst) (!enter && !release_controls) |=> $stable(
      dom_test_mode
  ));

  // chain mask only changes at a slice load
  assert property (@(posedge clk) disable iff (rst) !mask_load |=> $stable(chain_mask));

endmodule

bind wtn_xctl wtn_xctl_chk u_xctl_chk (
    .clk(clk),
    .rst(rst),
    .enter(xctl.enter),
    .release_controls(xctl.release_controls),
    .mask_load(xctl.mask_load),
    .chain_mask(chain_mask),
    .dom_test_mode(dom_test_mode),
    .dom_iso_en(dom_iso_en),
    .dom_hold_en(dom_hold_en),
    .dom_mem_bypass(dom_mem_bypass)
);
