module wtn_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef WTN_IHP_MACROS

  sg13g2_slgcp_1 u_cell (
      .GCLK(gclk),
      .GATE(en),
      .CLK (clk),
      .SCE (test_en)
  );

`else

  logic enable_latched;

  // transparent while clk is low
  always_latch begin
    if (!clk) begin
      enable_latched = en | test_en;
    end
  end

  assign gclk = clk & enable_latched;

`endif

endmodule
