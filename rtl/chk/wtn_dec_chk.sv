module wtn_dec_chk
  import wtn_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic                    clear,
    input logic                    step,
    input logic [ATE_CHANNELS-1:0] ate_si,
    input logic                    ate_clear,
    input logic                    ate_step,
    input logic [  LFSR_WIDTH-1:0] ate_inject
);

  function automatic logic [LFSR_WIDTH-1:0] spread(input logic [ATE_CHANNELS-1:0] channels);
    logic [LFSR_WIDTH-1:0] stages;
    stages = '0;
    for (int k = 0; k < ATE_CHANNELS; k++) begin
      stages[8*k] = channels[k];
    end
    return stages;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  a_clear_or_step :
  assert property (!(clear && step));

  a_controls :
  assert property (ate_clear == clear && ate_step == step);

  a_inject :
  assert property (ate_inject == (step ? spread(ate_si) : '0));

  a_known :
  assert property (!$isunknown({ate_clear, ate_step}));

  c_step_after_clear :
  cover property (clear ##1 step);

endmodule

bind wtn_ate wtn_dec_chk u_dec_chk (
    .clk       (clk_tst),
    .rst       (framer_rst),
    .clear     (dec_clear),
    .step      (dec_step),
    .ate_si    (ate_si),
    .ate_clear (prpg_if.ate_clear),
    .ate_step  (prpg_if.ate_step),
    .ate_inject(prpg_if.ate_inject)
);
