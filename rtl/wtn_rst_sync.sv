module wtn_rst_sync #(
    parameter int unsigned STAGES = 2,
    parameter bit CATCH_PULSES = 1'b0,
    // with CATCH_PULSES: rst also rises at once with the catch, for a clock that may be parked
    parameter bit ASSERT_AT_ONCE = 1'b0
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst
);

  // the chain is the reset source, so it has no reset of its own
  logic [STAGES-1:0] stage;

  if (CATCH_PULSES) begin : g_catch
    // A pulse shorter than a clock period is held by two flops set asynchronously, and rst is
    // taken from them through the plain stages, so it falls on a clock edge. It rises on a clock
    // edge too, unless ASSERT_AT_ONCE adds the catch itself, so that the first edge of a clock
    // parked through the reset already finds rst high.
    // Two catch flops keep the pulse for a whole period when it ends just before an edge.
    logic [1:0] caught;

    always_ff @(posedge clk or negedge rst_n_in) begin
      if (!rst_n_in) begin
        caught <= '1;
      end else begin
        caught <= {caught[0], 1'b0};
      end
    end

    always_ff @(posedge clk) begin
      stage <= {stage[STAGES-2:0], caught[1]};
    end

    if (ASSERT_AT_ONCE) begin : g_at_once
      assign rst = stage[STAGES-1] | caught[1];
    end else begin : g_on_edge
      assign rst = stage[STAGES-1];
    end
  end else begin : g_sample
    always_ff @(posedge clk) begin
      stage <= {stage[STAGES-2:0], ~rst_n_in};
    end

    assign rst = stage[STAGES-1];
  end

endmodule
