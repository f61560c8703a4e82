module wtn_clk_gate_fall (
    input  logic clk,
    input  logic en,
    output logic gclk
);

`ifdef WTN_IHP_MACROS

  // the kit has no falling-edge gate, so the rising one runs on the inverted clock
  logic clk_n;

  sg13g2_inv_1 u_inv (
      .Y(clk_n),
      .A(clk)
  );

  sg13g2_slgcp_1 u_cell (
      .GCLK(gclk),
      .GATE(en),
      .CLK (clk_n),
      .SCE (1'b0)
  );

`else

  logic enable_latched;

  // transparent while clk is high
  always_latch begin
    if (clk) begin
      enable_latched = en;
    end
  end

  assign gclk = !clk & enable_latched;

`endif

endmodule
