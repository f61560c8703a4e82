module wtn_dec_chk
  import wtn_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic                    clear,
    input logic                    step,
    input logic [ATE_CHANNELS-1:0] ate_si,
    input logic [  LFSR_WIDTH-1:0] state,
    input logic [  NUM_CHAINS-1:0] scan_in
);

  function automatic logic [LFSR_WIDTH-1:0] advance(input logic [LFSR_WIDTH-1:0] value,
                                                    input logic [ATE_CHANNELS-1:0] channels);
    logic [LFSR_WIDTH-1:0] next;
    next = {value[62:0], value[63] ^ value[62] ^ value[60] ^ value[59]};
    for (int k = 0; k < ATE_CHANNELS; k++) begin
      next[8*k] = next[8*k] ^ channels[k];
    end
    return next;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst); a_clear_or_step :
  assert property (!(clear && step));

  a_clear :
  assert property (clear |=> state == '0);

  a_step :
  assert property (step |=> state == advance($past(state), $past(ate_si)));

  a_hold :
  assert property (!clear && !step |=> $stable(state) && $stable(scan_in));

  a_known :
  assert property (!$isunknown({state, scan_in}));

  c_step_after_clear :
  cover property (clear ##1 step);

endmodule

bind wtn_dec wtn_dec_chk u_dec_chk (
    .clk    (clk),
    .rst    (rst),
    .clear  (clear),
    .step   (step),
    .ate_si (ate_si),
    .state  (state),
    .scan_in(scan_in)
);
