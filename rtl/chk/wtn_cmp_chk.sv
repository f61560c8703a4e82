module wtn_cmp_chk
  import wtn_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic                    apply,
    input logic                    unload,
    input logic [  NUM_CHAINS-1:0] dom_so,
    input logic [  NUM_CHAINS-1:0] observe,
    input logic [ATE_CHANNELS-1:0] ate_so
);

  localparam int unsigned LANE_CHAINS = NUM_CHAINS / ATE_CHANNELS;

  function automatic logic [ATE_CHANNELS-1:0] compact(input logic [NUM_CHAINS-1:0] chains);
    logic [ATE_CHANNELS-1:0] channels;
    channels = '0;
    for (int n = 0; n < LANE_CHAINS; n++) begin
      channels = channels ^ chains[ATE_CHANNELS*n+:ATE_CHANNELS];
    end
    return channels;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst); a_zero_outside_unload :
  assert property (!unload |=> ate_so == '0);

  a_compaction :
  assert property (unload |=> ate_so == compact($past(dom_so & observe)));

  a_observe_held :
  assert property (!apply |=> $stable(observe));

  a_known :
  assert property (!$isunknown({ate_so, observe}));

  c_unload_masked :
  cover property (unload && observe != '1);

endmodule

bind wtn_cmp wtn_cmp_chk u_cmp_chk (
    .clk    (clk),
    .rst    (rst),
    .apply  (apply),
    .unload (unload),
    .dom_so (dom_so),
    .observe(observe),
    .ate_so (ate_so)
);
