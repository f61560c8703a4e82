module wtn_dec
  import wtn_pkg::*;
(
    input logic                    clear,
    input logic                    step,
    input logic [ATE_CHANNELS-1:0] ate_si,
    wtn_prpg_if.dec                prpg_if
);

  localparam int unsigned INJECT_SPACING = LFSR_WIDTH / ATE_CHANNELS;

  // channel k enters at stage 8k
  always_comb begin
    prpg_if.ate_inject = '0;
    for (int k = 0; k < ATE_CHANNELS; k++) begin
      prpg_if.ate_inject[INJECT_SPACING*k] = ate_si[k] & step;
    end
  end

  assign prpg_if.ate_clear = clear;
  assign prpg_if.ate_step  = step;

endmodule
