module cut_delay
  import cut_pkg::*;
#(
    parameter int unsigned UNIT   = 0,
    parameter int unsigned STAGES = 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           scan_en,
    input  logic   [STAGES*STAGE_BITS-1:0] scan_d,
    output logic   [STAGES*STAGE_BITS-1:0] scan_q,
    input  pixel_t                         x_in,
    output pixel_t                         x_out,
    input  logic   [        TP_COUNT-1:0] tp_en,
    output logic   [        TP_COUNT-1:0] tp_obs
);

  pixel_t [STAGES-1:0] stage_q;
  pixel_t [STAGES-1:0] stage_seen;
  pixel_t [STAGES-1:0] stage_d;
  pixel_t [STAGES-1:0] stage_next;

  cut_test_points #(
      .UNIT (UNIT),
      .WIDTH(STAGES * STAGE_BITS)
  ) u_points (
      .tp_en     (tp_en),
      .state_q   (stage_q),
      .state_seen(stage_seen),
      .state_d   (stage_d),
      .state_next(stage_next),
      .tp_obs    (tp_obs)
  );

  // pixel registers load only behind a valid sample
  always_comb begin
    stage_d = stage_seen;
    stage_d[0].valid = x_in.valid;
    if (x_in.valid) stage_d[0].pixel = x_in.pixel;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_d[stage].valid = stage_seen[stage-1].valid;
      if (stage_seen[stage-1].valid) stage_d[stage].pixel = stage_seen[stage-1].pixel;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_en) stage_q <= scan_d;
    else if (!rst_n) stage_q <= '0;
    else stage_q <= stage_next;
  end

  assign scan_q = stage_q;
  assign x_out  = stage_seen[STAGES-1];

endmodule
