module wtn_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst
);

  // the chain is the reset source, so it has no reset of its own
  logic [STAGES-1:0] stage;

  always_ff @(posedge clk) begin
    stage[0] <= ~rst_n_in;
    for (int i = 1; i < STAGES; i++) begin
      stage[i] <= stage[i-1];
    end
  end

  assign rst = stage[STAGES-1];

endmodule
