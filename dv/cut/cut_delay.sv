module cut_delay
  import cut_pkg::*;
#(
    parameter int unsigned STAGES = 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           scan_en,
    input  logic   [STAGES*STAGE_BITS-1:0] scan_d,
    output logic   [STAGES*STAGE_BITS-1:0] scan_q,
    input  pixel_t                         x_in,
    output pixel_t                         x_out
);

  pixel_t [STAGES-1:0] stage_q;
  pixel_t [STAGES-1:0] stage_d;

  // pixel registers load only behind a valid sample
  always_comb begin
    stage_d = stage_q;
    stage_d[0].valid = x_in.valid;
    if (x_in.valid) stage_d[0].pixel = x_in.pixel;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_d[stage].valid = stage_q[stage-1].valid;
      if (stage_q[stage-1].valid) stage_d[stage].pixel = stage_q[stage-1].pixel;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_en) stage_q <= scan_d;
    else if (!rst_n) stage_q <= '0;
    else stage_q <= stage_d;
  end

  assign scan_q = stage_q;
  assign x_out  = stage_q[STAGES-1];

endmodule
