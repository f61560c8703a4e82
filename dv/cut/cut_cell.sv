module cut_cell
  import cut_pkg::*;
(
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
    output weight_t                 weight_out
);

  cell_state_t state_q;
  cell_state_t state_d;

  always_comb begin
    state_d = state_q;

    // signal shift register
    state_d.shift[0].valid = x_in.valid;
    if (x_in.valid) state_d.shift[0].pixel = x_in.pixel;
    for (int stage = 1; stage < SHIFT_STAGES; stage++) begin
      state_d.shift[stage].valid = state_q.shift[stage-1].valid;
      if (state_q.shift[stage-1].valid) state_d.shift[stage].pixel = state_q.shift[stage-1].pixel;
    end

    // kernel weight chain
    state_d.weight.valid = weight_in.valid;
    if (weight_in.valid) state_d.weight.weight = weight_in.weight;

    // multiplier, two stages
    state_d.multiply_valid = x_in.valid;
    if (x_in.valid) begin
      state_d.partial_low  = PARTIAL_WIDTH'(x_in.pixel * state_q.weight.weight[HALF_WEIGHT_WIDTH-1:0]);
      state_d.partial_high = PARTIAL_WIDTH'(x_in.pixel * state_q.weight.weight[WEIGHT_WIDTH-1:HALF_WEIGHT_WIDTH]);
    end
    state_d.product_valid = state_q.multiply_valid;
    if (state_q.multiply_valid) begin
      state_d.term = PRODUCT_WIDTH'(state_q.partial_low)
          + (PRODUCT_WIDTH'(state_q.partial_high) << HALF_WEIGHT_WIDTH);
    end

    // adder, two stages split at SUM_LOW_WIDTH
    state_d.add_valid = state_q.product_valid;
    if (state_q.product_valid) begin
      state_d.sum_low = SUM_CARRY_WIDTH'(y_in.total[SUM_LOW_WIDTH-1:0])
          + SUM_CARRY_WIDTH'(state_q.term[SUM_LOW_WIDTH-1:0]);
      state_d.sum_high = y_in.total[SUM_WIDTH-1:SUM_LOW_WIDTH];
      state_d.product_high = state_q.term[PRODUCT_WIDTH-1:SUM_LOW_WIDTH];
    end
    state_d.result.valid = state_q.add_valid;
    if (state_q.add_valid) begin
      state_d.result.total[SUM_LOW_WIDTH-1:0] = state_q.sum_low[SUM_LOW_WIDTH-1:0];
      state_d.result.total[SUM_WIDTH-1:SUM_LOW_WIDTH] = state_q.sum_high
          + SUM_HIGH_WIDTH'(state_q.product_high) + SUM_HIGH_WIDTH'(state_q.sum_low[SUM_LOW_WIDTH]);
    end
  end

  always_ff @(posedge clk) begin
    if (scan_en) state_q <= scan_d;
    else if (!rst_n) state_q <= '0;
    else state_q <= state_d;
  end

  assign scan_q = state_q;
  assign x_out = state_q.shift[SHIFT_STAGES-1];
  assign y_out = state_q.result;
  assign weight_out = state_q.weight;

endmodule
