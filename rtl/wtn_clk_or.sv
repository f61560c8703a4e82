module wtn_clk_or (
    input  logic clk_a,
    input  logic clk_b,
    output logic clk_out
);

`ifdef WTN_IHP_MACROS

  // a fixed cell, so that synthesis never merges the clock path into other logic
  sg13g2_or2_1 u_cell (
      .X(clk_out),
      .A(clk_a),
      .B(clk_b)
  );

`else

  assign clk_out = clk_a | clk_b;

`endif

endmodule
