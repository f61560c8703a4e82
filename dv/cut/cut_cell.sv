module cut_cell
  import cut_pkg::*;
#(
    parameter int unsigned UNIT = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    scan_en,
    input  logic    [CELL_BITS-1:0] scan_d,
    output logic    [CELL_BITS-1:0] scan_q,
    input  pixel_t                  x_in,
    output pixel_t                  x_out,
    input  sum_t                    y_in,
    output sum_t                    y_out,
    input  weight_t                 weight_in,
    output weight_t                 weight_out,
    input  logic    [ TP_COUNT-1:0] tp_en,
    output logic    [ TP_COUNT-1:0] tp_obs
);

  cell_state_t state_q;
  cell_state_t state_seen;
  cell_state_t state_d;
  cell_state_t state_next;

  cut_test_points #(
      .UNIT (UNIT),
      .WIDTH(CELL_BITS)
  ) u_points (
      .tp_en     (tp_en),
      .state_q   (state_q),
      .state_seen(state_seen),
      .state_d   (state_d),
      .state_next(state_next),
      .tp_obs    (tp_obs)
  );

  always_comb begin
    state_d = state_seen;

    // signal shift register
    state_d.shift[0].valid = x_in.valid;
    if (x_in.valid) state_d.shift[0].pixel = x_in.pixel;
    for (int stage = 1; stage < SHIFT_STAGES; stage++) begin
      state_d.shift[stage].valid = state_seen.shift[stage-1].valid;
      if (state_seen.shift[stage-1].valid) state_d.shift[stage].pixel = state_seen.shift[stage-1].pixel;
    end

    // kernel weight chain
    state_d.weight.valid = weight_in.valid;
    if (weight_in.valid) state_d.weight.weight = weight_in.weight;

    // multiplier, two stages
    state_d.multiply_valid = x_in.valid;
    if (x_in.valid) begin
      state_d.partial_low  = PARTIAL_WIDTH'(x_in.pixel * state_seen.weight.weight[HALF_WEIGHT_WIDTH-1:0]);
      state_d.partial_high = PARTIAL_WIDTH'(x_in.pixel * state_seen.weight.weight[WEIGHT_WIDTH-1:HALF_WEIGHT_WIDTH]);
    end
    state_d.product_valid = state_seen.multiply_valid;
    if (state_seen.multiply_valid) begin
      state_d.term = PRODUCT_WIDTH'(state_seen.partial_low)
          + (PRODUCT_WIDTH'(state_seen.partial_high) << HALF_WEIGHT_WIDTH);
    end

    // adder, two stages split at SUM_LOW_WIDTH
    state_d.add_valid = state_seen.product_valid;
    if (state_seen.product_valid) begin
      state_d.sum_low = SUM_CARRY_WIDTH'(y_in.total[SUM_LOW_WIDTH-1:0])
          + SUM_CARRY_WIDTH'(state_seen.term[SUM_LOW_WIDTH-1:0]);
      state_d.sum_high = y_in.total[SUM_WIDTH-1:SUM_LOW_WIDTH];
      state_d.product_high = state_seen.term[PRODUCT_WIDTH-1:SUM_LOW_WIDTH];
    end
    state_d.result.valid = state_seen.add_valid;
    if (state_seen.add_valid) begin
      state_d.result.total[SUM_LOW_WIDTH-1:0] = state_seen.sum_low[SUM_LOW_WIDTH-1:0];
      state_d.result.total[SUM_WIDTH-1:SUM_LOW_WIDTH] = state_seen.sum_high
          + SUM_HIGH_WIDTH'(state_seen.product_high) + SUM_HIGH_WIDTH'(state_seen.sum_low[SUM_LOW_WIDTH]);
    end
  end

  always_ff @(posedge clk) begin
    if (scan_en) state_q <= scan_d;
    else if (!rst_n) state_q <= '0;
    else state_q <= state_next;
  end

  assign scan_q = state_q;
  assign x_out = state_seen.shift[SHIFT_STAGES-1];
  assign y_out = state_seen.result;
  assign weight_out = state_seen.weight;

endmodule
