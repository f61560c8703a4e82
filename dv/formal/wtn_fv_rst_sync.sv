module wtn_fv_rst_sync #(
    parameter bit ASSERT_AT_ONCE = 1'b1
) (
    input logic gclk,
    input logic clk,
    input logic rst_n_in
);

  localparam int unsigned RELEASE_EDGES = 4;
  localparam int unsigned EDGES_W = 3;
  localparam int unsigned PARK_W = 4;

  logic               rst;
  logic               started;
  logic               clk_last;
  logic               rise;
  logic               rst_last;
  logic               seen;
  logic               seen_now;
  logic [EDGES_W-1:0] edges;
  logic [EDGES_W-1:0] edges_now;
  logic               low_since_edge;
  logic [ PARK_W-1:0] parked;
  logic               rst_n_last;

  wtn_rst_sync #(
      .STAGES(2),
      .CATCH_PULSES(1'b1),
      .ASSERT_AT_ONCE(ASSERT_AT_ONCE)
  ) u_dut (
      .clk     (clk),
      .rst_n_in(rst_n_in),
      .rst     (rst)
  );

  // gclk flops are turned into solver-step flops by formalff in the .sby, so they see every step
  // clk and rst_n_in are free, so the clock may stop for any time and the reset may change in
  // any step, also in the step of a clock edge
  initial begin
    started = 1'b0;
    clk_last = 1'b1;
    seen = 1'b0;
    low_since_edge = 1'b0;
    parked = '0;
  end

  always_ff @(posedge gclk) begin
    started  <= 1'b1;
    clk_last <= clk;
    rst_last <= rst;
    rst_n_last <= rst_n_in;
  end

  assign rise = clk && !clk_last;

  // Rising edges since rst_n_in was last low. An edge in the step that releases rst_n_in is not
  // counted, because the asynchronous set is still taken there, as a removal violation may be.
  assign seen_now = seen || !rst_n_in;

  always_comb begin
    edges_now = edges;
    if (!rst_n_in) begin
      edges_now = '0;
    end else if (rise && rst_n_last && edges != EDGES_W'(RELEASE_EDGES)) begin
      edges_now = edges + 1'b1;
    end
  end

  always_ff @(posedge gclk) begin
    seen  <= seen_now;
    edges <= edges_now;
  end

  // rst_n_in low in a step since the last edge, the step of that edge included
  always_ff @(posedge gclk) begin
    low_since_edge <= !rst_n_in || (low_since_edge && !rise);
  end

  // steps without an edge, for the cover of a parked clock
  always_ff @(posedge gclk) begin
    if (rise) begin
      parked <= '0;
    end else if (parked != '1) begin
      parked <= parked + 1'b1;
    end
  end

  always_comb begin
    a_high_in_reset : assert (rst_n_in || rst);
    if (seen_now && edges_now < EDGES_W'(RELEASE_EDGES)) begin
      a_held_to_fourth_edge : assert (rst);
    end
    if (seen_now && edges_now == EDGES_W'(RELEASE_EDGES)) begin
      a_released_at_fourth_edge : assert (!rst);
    end
    if (started && rst_last && !rst) begin
      a_falls_on_edge : assert (rise);
    end
    // the flops of the domain sample rst from the step before the edge
    if (started && rise && low_since_edge) begin
      a_pulse_taken : assert (rst_last && rst);
    end
  end

  // reachability, for the cover task: both start values of rst, a release, and pulses that end
  // before the next edge, one of them with the clock parked for 15 steps
  always_comb begin
    c_start_high : cover (!started && rst_n_in && rst);
    c_start_low : cover (!started && rst_n_in && !rst);
    c_released : cover (started && seen && rst_last && !rst);
    c_pulse_ended : cover (started && rise && low_since_edge && rst_n_in && rst_n_last);
    c_pulse_parked : cover (rise && low_since_edge && rst_n_in && parked == '1);
  end

endmodule
