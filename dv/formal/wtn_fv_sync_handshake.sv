module wtn_fv_sync_handshake #(
    parameter int unsigned WIDTH = 2,
    parameter bit SRC_ASYNC_RESET = 1'b0,
    parameter int unsigned SRC_MAX_PHASE = 3,
    parameter int unsigned DST_MAX_PHASE = 3,
    parameter int unsigned RESET_EDGES = 4,
    parameter int unsigned LATENCY = 40,
    parameter int unsigned SRC_RESET_EDGES = 1,
    parameter int unsigned DST_RESET_EDGES = 1,
    parameter bit DST_CLOCK_STOPS = 1'b0
) (
    input logic             gclk,
    input logic             src_clk,
    input logic             src_rst,
    input logic             src_valid,
    input logic [WIDTH-1:0] src_data,
    input logic             dst_clk,
    input logic             dst_rst
);

  localparam int unsigned PHASE_W = 3;
  localparam int unsigned EDGES_W = 4;
  localparam logic [EDGES_W-1:0] HELD_MAX = '1;
  localparam int unsigned LATENCY_W = $clog2(LATENCY + 1);
  // a destination clock that stops through its reset samples that reset at one edge only
  localparam int unsigned DST_POWER_UP_EDGES = DST_CLOCK_STOPS ? 1 : RESET_EDGES;

  logic                 src_ready;
  logic                 src_in_reset_dst;
  logic                 dst_valid;
  logic [    WIDTH-1:0] dst_data;

  logic                 src_clk_last;
  logic                 dst_clk_last;
  logic                 src_rise;
  logic                 dst_rise;
  logic [  PHASE_W-1:0] src_phase;
  logic [  PHASE_W-1:0] dst_phase;
  logic [  EDGES_W-1:0] src_reset_edges;
  logic [  EDGES_W-1:0] dst_reset_edges;
  logic                 started;
  logic                 src_rst_last;
  logic                 dst_rst_last;
  logic                 src_valid_last;
  logic [    WIDTH-1:0] src_data_last;
  logic                 accepted;
  logic                 delivered;
  logic                 dst_valid_last;
  logic [    WIDTH-1:0] dst_data_last;
  logic                 pending;
  logic                 optional;
  logic [    WIDTH-1:0] expected;
  logic                 src_ready_last;
  logic                 in_reset;
  logic [LATENCY_W-1:0] waiting;
  logic [  EDGES_W-1:0] src_reset_held;
  logic [  EDGES_W-1:0] dst_reset_held;

  wtn_sync_handshake #(
      .WIDTH(WIDTH),
      .SRC_ASYNC_RESET(SRC_ASYNC_RESET),
      .DST_CLOCK_STOPS(DST_CLOCK_STOPS)
  ) u_dut (
      .src_clk         (src_clk),
      .src_rst         (src_rst),
      .src_valid       (src_valid),
      .src_data        (src_data),
      .src_ready       (src_ready),
      .dst_clk         (dst_clk),
      .dst_rst         (dst_rst),
      .src_in_reset_dst(src_in_reset_dst),
      .dst_valid       (dst_valid),
      .dst_data        (dst_data)
  );

  // the source reset in the destination domain, synchronized as wtn_acc does it, or tied low as
  // in both instances whose destination clock stops
  if (DST_CLOCK_STOPS) begin : g_no_reset_seen
    assign src_in_reset_dst = 1'b0;
  end else begin : g_reset_seen
    wtn_sync #(
        .WIDTH(1),
        .STAGES(2),
        .RESET_VALUE(1'b1)
    ) u_src_reset_sync (
        .clk(dst_clk),
        .rst(dst_rst),
        .d  (src_rst),
        .q  (src_in_reset_dst)
    );
  end

  // gclk flops are turned into solver-step flops by formalff in the .sby, so they see every step
  // clocks toggle at least every SRC_MAX_PHASE or DST_MAX_PHASE steps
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
    pending = 1'b0;
    optional = 1'b0;
    waiting = '0;
    src_reset_held = '0;
    dst_reset_held = '0;
  end

  // the destination clock may stop for any time while its reset is asserted
  always_comb begin
    assume (src_phase < PHASE_W'(SRC_MAX_PHASE));
    if (!DST_CLOCK_STOPS || !dst_rst_last) begin
      assume (dst_phase < PHASE_W'(DST_MAX_PHASE));
    end
  end

  // both sides are reset at power-up for RESET_EDGES edges, or the destination for
  // DST_POWER_UP_EDGES, and freely afterwards
  always_ff @(posedge gclk) begin
    if (src_rise && src_rst_last && src_reset_edges < EDGES_W'(RESET_EDGES)) begin
      src_reset_edges <= src_reset_edges + 1'b1;
    end
    if (dst_rise && dst_rst_last && dst_reset_edges < EDGES_W'(DST_POWER_UP_EDGES)) begin
      dst_reset_edges <= dst_reset_edges + 1'b1;
    end
  end

  // Words are tracked from the end of the source's power-up reset: the source can take one
  // while the destination is still in its reset, and it is then owed after that reset.
  assign started = src_reset_edges == EDGES_W'(RESET_EDGES);

  // a reset, once asserted, is held for SRC_RESET_EDGES or DST_RESET_EDGES edges of its own clock
  always_ff @(posedge gclk) begin
    if (!src_rst) begin
      src_reset_held <= '0;
    end else if (src_rise && src_reset_held != HELD_MAX) begin
      src_reset_held <= src_reset_held + 1'b1;
    end
    if (!dst_rst) begin
      dst_reset_held <= '0;
    end else if (dst_rise && dst_reset_held != HELD_MAX) begin
      dst_reset_held <= dst_reset_held + 1'b1;
    end
  end

  always_comb begin
    if (src_rst_last && src_reset_held < EDGES_W'(SRC_RESET_EDGES)) begin
      assume (src_rst);
    end
    if (dst_rst_last && dst_reset_held < EDGES_W'(DST_RESET_EDGES)) begin
      assume (dst_rst);
    end
  end

  // inputs change only at a rising edge of their clock, except an asynchronous source reset,
  // which is asserted at any time and released at a source edge
  always_ff @(posedge gclk) begin
    src_rst_last   <= src_rst;
    dst_rst_last   <= dst_rst;
    src_valid_last <= src_valid;
    src_data_last  <= src_data;
    src_ready_last <= src_ready;
    dst_valid_last <= dst_valid;
    dst_data_last  <= dst_data;
  end

  always_comb begin
    if (src_reset_edges < EDGES_W'(RESET_EDGES)) begin
      assume (src_rst);
    end
    if (dst_reset_edges < EDGES_W'(DST_POWER_UP_EDGES)) begin
      assume (dst_rst);
    end
    if (!src_rise) begin
      assume (src_valid == src_valid_last && src_data == src_data_last);
      assume (SRC_ASYNC_RESET ? src_rst || !src_rst_last : src_rst == src_rst_last);
    end
    if (!dst_rise) begin
      assume (dst_rst == dst_rst_last);
    end
  end

  // Where the destination clock stops, the source reset rises only within a destination reset,
  // as jtag_reset follows tap_reset. A system reset of the source alone is left out.
  always_comb begin
    if (DST_CLOCK_STOPS && src_rst && !src_rst_last) begin
      assume (dst_rst);
    end
  end

  // a word is accepted and delivered where the design samples it
  assign accepted  = src_rise && src_valid_last && src_ready_last && !src_rst_last;
  assign delivered = dst_rise && dst_valid_last && !dst_rst_last;

  // scoreboard: one word owed, or one word that a source reset has made optional
  always_ff @(posedge gclk) begin
    if (started) begin
      if (delivered) begin
        pending  <= 1'b0;
        optional <= 1'b0;
      end
      if (accepted) begin
        pending  <= 1'b1;
        optional <= 1'b0;
        expected <= src_data_last;
      end
      if (src_rst && (pending || accepted)) begin
        pending  <= 1'b0;
        optional <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started && delivered) begin
      a_nothing_duplicated : assert (pending || optional);
      a_nothing_corrupted : assert (dst_data_last == expected);
    end
    if (started && accepted) begin
      a_nothing_lost : assert (!pending || delivered);
    end
  end

  // reachability, for the cover task: a word accepted after the destination has been in reset
  // for 8 source edges, long enough for a busy forced by that reset to reach the source, and
  // delivered after that reset
  logic accepted_in_dst_reset;
  logic [EDGES_W-1:0] src_edges_in_dst_reset;

  initial accepted_in_dst_reset = 1'b0;
  initial src_edges_in_dst_reset = '0;

  always_ff @(posedge gclk) begin
    if (!dst_rst) begin
      src_edges_in_dst_reset <= '0;
    end else if (src_rise && src_edges_in_dst_reset != HELD_MAX) begin
      src_edges_in_dst_reset <= src_edges_in_dst_reset + 1'b1;
    end
  end

  always_ff @(posedge gclk) begin
    if (src_rst) begin
      accepted_in_dst_reset <= 1'b0;
    end else if (started && accepted && dst_rst && src_edges_in_dst_reset >= EDGES_W'(8)) begin
      accepted_in_dst_reset <= 1'b1;
    end else if (delivered) begin
      accepted_in_dst_reset <= 1'b0;
    end
  end

  always_comb begin
    c_delivered_after_dst_reset : cover (started && delivered && accepted_in_dst_reset);
  end

  // reachability of a delivery after a reset through which the destination clock stopped for 8
  // source edges
  if (DST_CLOCK_STOPS) begin : g_cover_stopped
    logic [EDGES_W-1:0] src_edges_stopped;
    logic stopped_in_reset;

    initial src_edges_stopped = '0;
    initial stopped_in_reset = 1'b0;

    always_ff @(posedge gclk) begin
      if (dst_rise) begin
        src_edges_stopped <= '0;
      end else if (src_rise && src_edges_stopped != HELD_MAX) begin
        src_edges_stopped <= src_edges_stopped + 1'b1;
      end
      if (dst_rst && src_edges_stopped >= EDGES_W'(8)) begin
        stopped_in_reset <= 1'b1;
      end else if (delivered) begin
        stopped_in_reset <= 1'b0;
      end
    end

    always_comb begin
      c_delivered_after_stop : cover (started && delivered && stopped_in_reset);
    end
  end

  // progress: an owed word arrives within LATENCY steps of its accept or of the last reset
  assign in_reset = src_rst || dst_rst || src_in_reset_dst;

  always_ff @(posedge gclk) begin
    if (!pending || in_reset || accepted) begin
      waiting <= '0;
    end else if (waiting < LATENCY_W'(LATENCY)) begin
      waiting <= waiting + 1'b1;
    end
  end

  always_comb begin
    a_delivered_in_time : assert (waiting < LATENCY_W'(LATENCY));
  end

endmodule
