module wtn_clk_inv (
    input  logic clk,
    output logic clk_n
);

`ifdef WTN_IHP_MACROS

  // a fixed cell, so that synthesis adds nothing between the clock and the falling-edge flops
  sg13g2_inv_1 u_cell (
      .Y(clk_n),
      .A(clk)
  );

`else

  assign clk_n = ~clk;

`endif

endmodule
