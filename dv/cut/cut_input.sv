module cut_input
  import cut_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          scan_en,
    input  logic    [     INPUT_BITS-1:0] scan_d,
    output logic    [     INPUT_BITS-1:0] scan_q,
    input  logic                          iso_en,
    input  fn_in_t                        fn_in,
    output logic                          coef_write,
    output logic    [COEF_ADDR_WIDTH-1:0] coef_write_addr,
    output logic    [   WEIGHT_WIDTH-1:0] coef_write_data,
    output logic    [COEF_ADDR_WIDTH-1:0] coef_read_addr,
    input  logic    [   WEIGHT_WIDTH-1:0] coef_read_data,
    output pixel_t                        x_out,
    output weight_t                       weight_out,
    input  logic    [       TP_COUNT-1:0] tp_en,
    output logic    [       TP_COUNT-1:0] tp_obs
);

  input_state_t state_q;
  input_state_t state_seen;
  input_state_t state_d;
  input_state_t state_next;

  cut_test_points #(
      .UNIT (UNIT_INPUT),
      .WIDTH(INPUT_BITS)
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

    // isolation from the other domains
    state_d.fn_in = iso_en ? '0 : fn_in;

    // coefficient read-out into the weight chain
    if (state_seen.fn_in.coef_load) state_d.read_addr = state_seen.read_addr + 1'b1;
    state_d.coef.valid = state_seen.fn_in.coef_load;
    if (state_seen.fn_in.coef_load) state_d.coef.weight = coef_read_data;
  end

  always_ff @(posedge clk) begin
    if (scan_en) state_q <= scan_d;
    else if (!rst_n) state_q <= '0;
    else state_q <= state_next;
  end

  assign scan_q = state_q;
  assign coef_write = state_seen.fn_in.coef_write;
  assign coef_write_addr = state_seen.fn_in.coef_addr;
  assign coef_write_data = state_seen.fn_in.coef_data;
  assign coef_read_addr = state_seen.read_addr;
  assign x_out.valid = state_seen.fn_in.valid;
  assign x_out.pixel = state_seen.fn_in.pixel;
  assign weight_out = state_seen.coef;

endmodule
