module wtn_sync_pulse (
    input  logic src_clk,
    input  logic src_rst,
    input  logic src_pulse,
    input  logic dst_clk,
    input  logic dst_rst,
    output logic dst_pulse
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned REVERT_DELAY = 2 * (SYNC_STAGES + 1);

  logic src_toggle;
  logic [REVERT_DELAY-1:0] reset_age;
  logic [SYNC_STAGES-1:0] seen_src;
  logic dst_toggle;
  logic dst_seen;
  logic [SYNC_STAGES:0] dst_armed;

  // source toggle
  // a source reset returns the toggle to the level the destination has seen, but only after six
  // cycles, the round trip when the destination clock is not the slower one, so neither a reset
  // alone nor a pulse still in flight gives an extra pulse
  always_ff @(posedge src_clk) begin
    if (src_rst) begin
      reset_age <= {reset_age[REVERT_DELAY-2:0], 1'b1};
      if (reset_age[REVERT_DELAY-1]) begin
        src_toggle <= seen_src[SYNC_STAGES-1];
      end
    end else begin
      reset_age <= '0;
      if (src_pulse) begin
        src_toggle <= ~src_toggle;
      end
    end
  end

  // no reset: must keep following the destination while the source is held in reset
  always_ff @(posedge src_clk) begin
    seen_src <= {seen_src[SYNC_STAGES-2:0], dst_seen};
  end

  wtn_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_sync (
      .clk(dst_clk),
      .rst(dst_rst),
      .d  (src_toggle),
      .q  (dst_toggle)
  );

  // destination edge detect
  // after a destination reset the toggle level is taken over until the synchronizer has filled,
  // so the reset alone never reads as a pulse
  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      dst_seen  <= 1'b0;
      dst_armed <= '0;
    end else begin
      dst_seen  <= dst_toggle;
      dst_armed <= {dst_armed[SYNC_STAGES-1:0], 1'b1};
    end
  end

  assign dst_pulse = dst_armed[SYNC_STAGES] & (dst_toggle ^ dst_seen);

endmodule
