module wtn_sync_pulse (
    input  logic src_clk,
    input  logic src_rst,
    input  logic src_pulse,
    input  logic dst_clk,
    input  logic dst_rst,
    output logic dst_pulse
);

  localparam int unsigned SYNC_STAGES = 2;

  logic src_toggle;
  logic dst_toggle;
  logic dst_seen;

  // The toggle has no reset. Its level carries no meaning, and the destination follows it
  // through every reset of either side, so a reset alone never reads as an event. A source
  // reset only holds off new events.
  always_ff @(posedge src_clk) begin
    if (src_pulse && !src_rst) begin
      src_toggle <= ~src_toggle;
    end
  end

  // The synchronizer and the edge detect are not reset, so they follow the toggle through a
  // destination reset and an event sent in its last cycles or just after it is not taken for
  // the toggle level. The reset only masks the output.
  wtn_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_sync (
      .clk(dst_clk),
      .rst(1'b0),
      .d  (src_toggle),
      .q  (dst_toggle)
  );

  always_ff @(posedge dst_clk) begin
    dst_seen <= dst_toggle;
  end

  assign dst_pulse = ~dst_rst & (dst_toggle ^ dst_seen);

endmodule
