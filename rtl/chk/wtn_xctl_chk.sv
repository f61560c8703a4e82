module wtn_xctl_chk
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic enter,
    input logic release_test,
    input logic release_isolation,
    input logic mask_load,
    input logic [NUM_CHAINS-1:0] chain_mask,
    input logic dom_test_mode,
    input logic dom_iso_en,
    input logic dom_hold_en,
    input logic dom_mem_bypass,
    input logic entering,
    input logic ate,
    input logic tp_clear,
    input logic [NUM_TP-1:0] tp_en_in,
    input logic [NUM_TP-1:0] obs_mask_in,
    input logic tp_enable,
    input logic [NUM_TP-1:0] ate_tp,
    input logic [NUM_TP-1:0] dom_tp_en,
    input logic [NUM_TP-1:0] obs_mask,
    input logic [NUM_TP-1:0] obs_mask_out
);

  // The controls power up at random values, so the checks start after two
  // consecutive reset edges, from which all four are set.
  // verilator lint_off PROCASSINIT
  logic [1:0] reset_edges = '0;
  // verilator lint_on PROCASSINIT
  logic armed;
  logic isolated;
  logic testing;
  logic isolated_last;
  logic testing_last;
  logic rst_last;
  logic rst_before;
  logic entered;
  logic [1:0] isolation_pair;
  logic [1:0] test_pair;

  always_ff @(posedge clk) begin
    if (!armed) reset_edges <= rst ? reset_edges + 2'd1 : 2'd0;
  end

  assign armed = reset_edges == 2'd2;
  assign isolated = dom_iso_en && dom_hold_en;
  assign testing = dom_test_mode || dom_mem_bypass;
  assign isolation_pair = {dom_iso_en, dom_hold_en};
  assign test_pair = {dom_test_mode, dom_mem_bypass};

  // previous edges
  always_ff @(posedge clk) begin
    isolated_last <= isolated;
    testing_last <= testing;
    rst_last <= rst;
    rst_before <= rst_last;
    // a reset enters like a command, so a reset of one edge still sets test mode after it
    entered <= enter || rst;
  end

  // the pairs move together
  assert property (@(posedge clk) disable iff (!armed) dom_hold_en == dom_iso_en);

  assert property (@(posedge clk) disable iff (!armed) dom_mem_bypass == dom_test_mode);

  // isolation and hold set at least one edge before test mode and bypass
  assert property (@(posedge clk) disable iff (!armed) testing |-> isolated && isolated_last);

  // isolation and hold cleared at least one edge after test mode and bypass
  assert property (@(posedge clk) disable iff (!armed) !isolated |-> !testing_last);

  // system reset: isolation from the first reset edge, test mode from the second
  assert property (@(posedge clk) disable iff (!armed) rst_last |-> isolated);

  assert property (@(posedge clk) disable iff (!armed) rst_last && rst_before |-> testing);

  // strobes from the channel
  assert property (@(posedge clk) disable iff (rst || !armed)
    !(enter && release_test) && !(enter && release_isolation)
      && !(release_test && release_isolation));

  assert property (@(posedge clk) disable iff (rst || !armed) enter |=> isolated);

  assert property (@(posedge clk) disable iff (rst || !armed) entered |=> testing);

  assert property (@(posedge clk) disable iff (rst || !armed)
    release_test |=> !testing && isolated);

  assert property (@(posedge clk) disable iff (rst || !armed)
    release_isolation |=> !dom_iso_en && !dom_hold_en);

  assert property (@(posedge clk) disable iff (rst || !armed)
    (!enter && !release_isolation) |=> $stable(
      isolation_pair
  ));

  assert property (@(posedge clk) disable iff (rst || !armed)
    (!entered && !release_test) |=> $stable(
      test_pair
  ));

  // chain mask only changes at a slice load
  assert property (@(posedge clk) disable iff (rst) !mask_load |=> $stable(chain_mask));

  // control-point enables
  a_tp_reset :
  assert property (@(posedge clk) disable iff (!armed) rst_last |-> dom_tp_en == '0);

  a_tp_test_mode :
  assert property (@(posedge clk) disable iff (!armed) !dom_test_mode |-> dom_tp_en == '0);

  a_tp_enable :
  assert property (@(posedge clk) disable iff (!armed) !tp_enable |-> dom_tp_en == '0);

  a_tp_clear :
  assert property (@(posedge clk) disable iff (rst || !armed) tp_clear |=> dom_tp_en == '0);

  a_tp_slice_load :
  assert property (@(posedge clk) disable iff (rst || !armed)
    mask_load && !tp_clear |=> dom_tp_en == $past(tp_en_in));

  a_tp_ate_entry :
  assert property (@(posedge clk) disable iff (rst || !armed)
    entering && ate && !mask_load && !tp_clear |=> dom_tp_en == $past(ate_tp & {NUM_TP{tp_enable}}));

  a_tp_stable :
  assert property (@(posedge clk) disable iff (rst || !armed)
    !mask_load && !tp_clear && !(entering && ate) |=> $stable(dom_tp_en));

  a_tp_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(dom_tp_en));

  // observation mask
  a_obs_mask_reset :
  assert property (@(posedge clk) rst |=> obs_mask == '1);

  a_obs_mask_load :
  assert property (@(posedge clk) disable iff (rst) mask_load |=> obs_mask == $past(obs_mask_in));

  a_obs_mask_stable :
  assert property (@(posedge clk) disable iff (rst) !mask_load |=> $stable(obs_mask));

  a_obs_mask_out :
  assert property (@(posedge clk) obs_mask_out == (ate ? '1 : obs_mask));

  c_tp_slice_load :
  cover property (@(posedge clk) disable iff (rst) mask_load && tp_en_in != '0);
  c_tp_ate_entry :
  cover property (@(posedge clk) disable iff (rst) entering && ate && tp_enable && ate_tp != '0);
  c_tp_cleared :
  cover property (@(posedge clk) disable iff (rst) tp_clear && dom_tp_en != '0);

endmodule

bind wtn_xctl wtn_xctl_chk u_xctl_chk (
    .clk(clk),
    .rst(rst),
    .enter(xctl.enter),
    .release_test(xctl.release_test),
    .release_isolation(xctl.release_isolation),
    .mask_load(xctl.mask_load),
    .chain_mask(chain_mask),
    .dom_test_mode(dom_test_mode),
    .dom_iso_en(dom_iso_en),
    .dom_hold_en(dom_hold_en),
    .dom_mem_bypass(dom_mem_bypass),
    .entering(entering),
    .ate(xctl.ate),
    .tp_clear(xctl.tp_clear),
    .tp_en_in(xctl.tp_en),
    .obs_mask_in(xctl.obs_mask),
    .tp_enable(ctrl.cfg.tp.enable),
    .ate_tp(ctrl.cfg.ate_tp),
    .dom_tp_en(dom_tp_en),
    .obs_mask(obs_mask),
    .obs_mask_out(mask.obs_mask)
);
