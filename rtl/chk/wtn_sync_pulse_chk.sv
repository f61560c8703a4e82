module wtn_sync_pulse_chk (
    input logic src_clk,
    input logic src_rst,
    input logic src_pulse,
    input logic dst_clk,
    input logic dst_rst,
    input logic dst_pulse
);

  logic [7:0] sent;
  logic [7:0] received;
  logic [7:0] in_flight;
  // a side whose clock did not run through its reset keeps a random count, so the checks
  // wait until each side has taken a reset at one of its own edges
  // verilator lint_off PROCASSINIT
  logic src_armed = 1'b0;
  logic dst_armed = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge src_clk) begin
    if (src_rst || dst_rst) src_armed <= 1'b1;
  end

  always_ff @(posedge dst_clk) begin
    if (src_rst || dst_rst) dst_armed <= 1'b1;
  end

  // Both counts restart on a reset of either side, because a pulse that meets a reset may be
  // lost. A lost pulse stays counted, so only a second one is caught. A pulse sent before a
  // reset may also arrive after it, so the source check waits eight edges of each clock after
  // every reset, and such a pulse is not counted.
  logic [3:0] src_quiet;
  logic [3:0] dst_quiet;
  logic [7:0] src_epoch;
  logic [7:0] dst_epoch;

  always_ff @(posedge src_clk) begin
    if (src_rst) begin
      src_epoch <= src_epoch + 1'b1;
    end
    if (src_rst || dst_rst) begin
      sent <= '0;
      src_quiet <= 4'd8;
    end else begin
      if (src_pulse) begin
        sent <= sent + 1'b1;
      end
      if (src_quiet != '0) begin
        src_quiet <= src_quiet - 1'b1;
      end
    end
  end

  // a source reset shorter than a destination cycle is seen through the count of its edges
  always_ff @(posedge dst_clk) begin
    dst_epoch <= src_epoch;
    if (src_rst || dst_rst || src_epoch != dst_epoch) begin
      received <= '0;
      dst_quiet <= 4'd8;
    end else begin
      if (dst_pulse && in_flight != '0) begin
        received <= received + 1'b1;
      end
      if (dst_quiet != '0) begin
        dst_quiet <= dst_quiet - 1'b1;
      end
    end
  end

  assign in_flight = sent - received;

  a_pulse_has_source :
  assert property (@(posedge dst_clk) disable iff (src_rst || dst_rst || !src_armed || !dst_armed
      || src_quiet != '0 || dst_quiet != '0)
      dst_pulse |-> in_flight != '0);

  a_pulse_not_lost :
  assert property (@(posedge src_clk) disable iff (src_rst || dst_rst || !src_armed || !dst_armed
      || src_quiet != '0 || dst_quiet != '0)
      in_flight <= 8'd3);

endmodule
