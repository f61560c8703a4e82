module cut_output
  import cut_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   scan_en,
    input  logic [OUTPUT_BITS-1:0] scan_d,
    output logic [OUTPUT_BITS-1:0] scan_q,
    input  logic                   hold_en,
    input  sum_t                   y_in,
    output sum_t                   fn_out,
    input  logic [   TP_COUNT-1:0] tp_en,
    output logic [   TP_COUNT-1:0] tp_obs
);

  sum_t result_q;
  sum_t result_seen;
  sum_t result_d;
  sum_t result_forced;
  sum_t result_next;
  sum_t hold_q;

  cut_test_points #(
      .UNIT (UNIT_OUTPUT),
      .WIDTH(OUTPUT_BITS)
  ) u_points (
      .tp_en     (tp_en),
      .state_q   (result_q),
      .state_seen(result_seen),
      .state_d   (result_d),
      .state_next(result_forced),
      .tp_obs    (tp_obs)
  );

  always_comb begin
    result_d = result_seen;
    result_d.valid = y_in.valid;
    if (y_in.valid) result_d.total = y_in.total;
  end

  always_comb begin
    if (scan_en) result_next = scan_d;
    else if (!rst_n) result_next = '0;
    else result_next = result_forced;
  end

  // The hold register is not scanned and follows the next result while hold
  // is off, so the outputs do not step when hold is asserted after an edge.
  always_ff @(posedge clk) begin
    result_q <= result_next;
    if (!hold_en) hold_q <= result_next;
  end

  assign scan_q = result_q;
  assign fn_out = hold_en ? hold_q : result_seen;

endmodule
