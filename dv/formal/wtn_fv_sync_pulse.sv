module wtn_fv_sync_pulse #(
    parameter int unsigned MAX_PHASE = 3,
    parameter int unsigned RESET_EDGES = 8,
    parameter int unsigned LATENCY = 24
) (
    input logic gclk,
    input logic src_clk,
    input logic src_rst,
    input logic src_pulse,
    input logic dst_clk,
    input logic dst_rst
);

  localparam int unsigned PHASE_W = $clog2(MAX_PHASE + 1);
  localparam int unsigned EDGES_W = $clog2(RESET_EDGES + 1);
  localparam int unsigned LATENCY_W = $clog2(LATENCY + 1);

  logic dst_pulse;
  logic src_clk_last;
  logic dst_clk_last;
  logic src_rise;
  logic dst_rise;
  logic [PHASE_W-1:0] src_phase;
  logic [PHASE_W-1:0] dst_phase;
  logic [EDGES_W-1:0] src_reset_edges;
  logic [EDGES_W-1:0] dst_reset_edges;
  logic started;
  logic src_pulse_last;
  logic dst_pulse_last;
  logic [1:0] dst_since_pulse;
  logic dst_rst_last;
  logic edge_seen;
  logic masked;
  logic from_optional;
  logic from_owed;
  logic [2:0] owed_next;
  logic sent_owed;
  logic delivered;
  logic [2:0] owed;
  logic [2:0] optional;
  logic [LATENCY_W-1:0] waiting;

  wtn_sync_pulse u_dut (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_pulse(src_pulse),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_pulse(dst_pulse)
  );

  // gclk flops are turned into solver-step flops by formalff in the .sby, so they see every step
  // clocks toggle at least every MAX_PHASE steps
  always_ff @(posedge gclk) begin
    src_clk_last <= src_clk;
    dst_clk_last <= dst_clk;
    src_phase <= src_clk != src_clk_last ? '0 : src_phase + 1'b1;
    dst_phase <= dst_clk != dst_clk_last ? '0 : dst_phase + 1'b1;
  end

  assign src_rise = src_clk && !src_clk_last;
  assign dst_rise = dst_clk && !dst_clk_last;

  initial begin
    src_phase = '0;
    dst_phase = '0;
    src_reset_edges = '0;
    dst_reset_edges = '0;
    owed = '0;
    optional = '0;
    waiting = '0;
    dst_since_pulse = '1;
  end

  always_comb begin
    assume (src_phase < PHASE_W'(MAX_PHASE));
    assume (dst_phase < PHASE_W'(MAX_PHASE));
  end

  // both sides are reset together at power-up for RESET_EDGES edges, and the destination
  // again at any of its edges afterwards
  always_ff @(posedge gclk) begin
    if (src_rise && src_reset_edges < EDGES_W'(RESET_EDGES)) begin
      src_reset_edges <= src_reset_edges + 1'b1;
    end
    if (dst_rise && dst_reset_edges < EDGES_W'(RESET_EDGES)) begin
      dst_reset_edges <= dst_reset_edges + 1'b1;
    end
  end

  assign started = src_reset_edges == EDGES_W'(RESET_EDGES) &&
      dst_reset_edges == EDGES_W'(RESET_EDGES);

  // inputs of a clock domain change only at its rising edge
  always_ff @(posedge gclk) begin
    src_pulse_last <= src_pulse;
    dst_rst_last   <= dst_rst;
  end

  always_comb begin
    assume (src_rst == !started);
    assume (src_rise || src_pulse == src_pulse_last);
    if (!started) begin
      assume (!src_pulse);
      assume (dst_rst);
    end else if (!dst_rise) begin
      assume (dst_rst == dst_rst_last);
    end
    if (src_rise && src_pulse_last) begin
      assume (!dst_rst);
    end
  end

  // Events are sent outside destination resets, the first one in the first cycle after such a
  // reset at the earliest, and each must arrive. One still in flight when a reset comes may be
  // lost. Pulses reach the output in the order they were sent, so those come first.
  assign edge_seen = u_dut.dst_toggle ^ u_dut.dst_seen;
  assign sent_owed = started && src_rise && src_pulse_last;
  assign delivered = started && dst_rise && edge_seen && !dst_rst_last;
  assign masked = started && dst_rise && edge_seen && dst_rst_last;

  assign from_optional = (delivered || masked) && optional != '0;
  assign from_owed = (delivered || masked) && optional == '0;
  assign owed_next = owed + 3'(sent_owed) - 3'(from_owed);

  always_ff @(posedge gclk) begin
    if (dst_rst) begin
      owed <= '0;
      optional <= optional - 3'(from_optional) + owed_next;
    end else begin
      owed <= owed_next;
      optional <= optional - 3'(from_optional);
    end
  end

  always_comb begin
    if (delivered || masked) begin
      a_pulse_has_source : assert (optional != '0 || owed != '0);
    end
    if (masked) begin
      a_owed_not_masked : assert (optional != '0);
    end
  end

  // source pulses are spaced by at least two destination edges
  always_ff @(posedge gclk) begin
    if (!started || sent_owed) begin
      dst_since_pulse <= '0;
    end else if (dst_rise && dst_since_pulse != '1) begin
      dst_since_pulse <= dst_since_pulse + 1'b1;
    end
  end

  always_comb begin
    if (sent_owed) begin
      assume (dst_since_pulse >= 2'd2);
    end
  end

  // the oldest owed pulse arrives within LATENCY steps
  always_ff @(posedge gclk) begin
    if (owed == '0 || delivered || dst_rst) begin
      waiting <= '0;
    end else if (waiting < LATENCY_W'(LATENCY)) begin
      waiting <= waiting + 1'b1;
    end
  end

  always_comb begin
    a_pulses_in_flight : assert (owed <= 3'd3);
    a_pulse_delivered : assert (waiting < LATENCY_W'(LATENCY));
  end

endmodule
