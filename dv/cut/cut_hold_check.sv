module cut_hold_check
  import cut_pkg::*;
(
    input logic                    clk,
    input logic                    hold_en,
    input logic [FN_OUT_WIDTH-1:0] fn_out
);

  property p_held_outputs_stable;
    @(posedge clk) hold_en && $past(
        hold_en
    ) |-> $stable(
        fn_out
    );
  endproperty

  a_held_outputs_stable :
  assert property (p_held_outputs_stable)
  else $error("cut: fn_out changed while dom_hold_en was asserted");

endmodule
