module wtn_sync_pulse_chk (
    input logic src_clk,
    input logic src_rst,
    input logic src_pulse,
    input logic dst_clk,
    input logic dst_rst,
    input logic dst_pulse
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned QUIET_EDGES = 8;

  typedef logic [COUNT_W-1:0] count_t;

  // Events are numbered in the source domain. Those sent up to a reset of either side may be
  // lost, later ones must arrive, and no pulse may come without an event outstanding. Losses
  // are settled once both sides have been quiet for QUIET_EDGES destination edges, which is
  // longer than an event takes after a source reset.
  // verilator lint_off PROCASSINIT
  count_t sent = '0;
  count_t src_mark = '0;
  count_t src_epoch = '0;
  count_t dst_mark = '0;
  count_t accounted = '0;
  count_t sent_seen = '0;
  count_t epoch_seen = '0;
  logic [3:0] quiet = '0;
  logic src_reset_seen = 1'b0;
  logic armed = 1'b0;
  // verilator lint_on PROCASSINIT

  logic src_active;
  logic settled;
  logic signed [COUNT_W-1:0] outstanding;
  logic signed [COUNT_W-1:0] src_lossable;
  logic signed [COUNT_W-1:0] dst_lossable;
  logic signed [COUNT_W-1:0] lossable;
  logic signed [COUNT_W-1:0] missing;

  // source side
  always_ff @(posedge src_clk) begin
    if (src_rst) begin
      src_epoch <= src_epoch + 1'b1;
      src_mark  <= sent;
    end else if (src_pulse) begin
      sent <= sent + 1'b1;
    end
  end

  // destination side
  assign src_active = src_rst || src_epoch != epoch_seen;
  assign settled = quiet == 4'(QUIET_EDGES) && !src_active && !dst_rst && sent == sent_seen;
  assign outstanding = $signed(sent - accounted);
  assign src_lossable = $signed(src_mark - accounted);
  assign dst_lossable = $signed(dst_mark - accounted);
  assign lossable = src_lossable > dst_lossable ? src_lossable : dst_lossable;
  assign missing = outstanding - COUNT_W'(dst_pulse);

  always_ff @(posedge dst_clk) begin
    sent_seen  <= sent;
    epoch_seen <= src_epoch;
    if (dst_rst) begin
      dst_mark <= sent;
    end
    if (src_active) begin
      src_reset_seen <= 1'b1;
    end
    if (src_active || dst_rst || sent != sent_seen) begin
      quiet <= '0;
    end else if (quiet != 4'(QUIET_EDGES)) begin
      quiet <= quiet + 1'b1;
    end
    if (settled) begin
      accounted <= sent;
      armed <= armed | src_reset_seen;
    end else if (dst_pulse) begin
      accounted <= accounted + 1'b1;
    end
  end

  a_pulse_has_source :
  assert property (@(posedge dst_clk) disable iff (!armed) dst_pulse |-> outstanding > 0)
  else $error("pulse with %0d events outstanding", outstanding);

  a_pulse_not_lost :
  assert property (@(posedge dst_clk) disable iff (!armed)
      settled |-> missing <= 0 || missing <= lossable)
  else $error("%0d events missing, %0d of them sent before a reset", missing, lossable);

  // cannot fail in two-state simulation, only in a four-valued one
  a_pulse_known :
  assert property (@(posedge dst_clk) disable iff (!armed) !$isunknown(dst_pulse));

endmodule
