module wtn_sync_pulse (
    input  logic src_clk,
    input  logic src_rst,
    input  logic src_pulse,
    input  logic dst_clk,
    input  logic dst_rst,
    output logic dst_pulse
);

  localparam int unsigned SYNC_STAGES = 2;

  logic                   src_reset_last;
  logic                   src_reset_cross;
  logic                   src_toggle;
  logic                   src_reset_caught;
  logic [SYNC_STAGES-1:0] src_reset_stage;
  logic                   src_in_reset_dst;
  logic                   dst_toggle;
  logic                   dst_seen;

  // source side
  // Two copies of src_rst, so that the one setting the destination catch asynchronously is a
  // flop output that drives nothing else. The toggle is cleared one edge after the copies rise,
  // so the catch leads the cleared toggle by a source cycle. An event in the first cycle after
  // the reset is taken in the clearing edge.
  always_ff @(posedge src_clk) begin
    src_reset_last  <= src_rst;
    src_reset_cross <= src_rst;
  end

  always_ff @(posedge src_clk) begin
    if (src_reset_last) begin
      src_toggle <= src_pulse & ~src_rst;
    end else if (src_pulse && !src_rst) begin
      src_toggle <= ~src_toggle;
    end
  end

  // source reset into the destination
  // Caught asynchronously so that it is seen with dst_clk parked, and passed on through as many
  // stages as the toggle, so it is up no later than the cleared toggle reaches the edge detect.
  always_ff @(posedge dst_clk or posedge src_reset_cross) begin
    if (src_reset_cross) begin
      src_reset_caught <= 1'b1;
    end else begin
      src_reset_caught <= 1'b0;
    end
  end

  // the chain is the reset source, so it has no reset of its own
  always_ff @(posedge dst_clk) begin
    src_reset_stage <= {src_reset_stage[SYNC_STAGES-2:0], src_reset_caught};
  end

  assign src_in_reset_dst = src_reset_stage[SYNC_STAGES-1];

  // destination side
  // Held at 0 with the toggle by the source reset only. A destination reset leaves the pair
  // running and masks the output, so an event sent just after it is not lost.
  wtn_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_sync (
      .clk(dst_clk),
      .rst(src_in_reset_dst),
      .d  (src_toggle),
      .q  (dst_toggle)
  );

  always_ff @(posedge dst_clk) begin
    if (src_in_reset_dst) begin
      dst_seen <= 1'b0;
    end else begin
      dst_seen <= dst_toggle;
    end
  end

  assign dst_pulse = ~dst_rst & ~src_in_reset_dst & (dst_toggle ^ dst_seen);

endmodule
