module wtn_fv_clk_mux #(
    parameter int unsigned A_HALF = 2,
    parameter int unsigned B_MIN_HALF = 4,
    parameter int unsigned B_MAX_HALF = 6,
    parameter int unsigned RESET_EDGES = 4,
    parameter int unsigned PARK_STEPS = 16,
    parameter bit TESTER_RESETS = 1'b1,
    parameter int unsigned LATENCY = 14,
    parameter int unsigned POWER_UP_EDGES = 5
) (
    input logic gclk,
    input logic clk_a,
    input logic rst_a,
    input logic clk_b,
    input logic rst_b_n,
    input logic sel_b,
    input logic force_a
);

  localparam int unsigned A_PHASE_W = $clog2(A_HALF + 1);
  localparam int unsigned B_PHASE_W = $clog2(PARK_STEPS + 1);
  localparam int unsigned OUT_PHASE_W = $clog2(B_MAX_HALF + 1);
  localparam int unsigned EDGES_W = $clog2(RESET_EDGES + 1);
  localparam int unsigned LATENCY_W = $clog2(LATENCY + 1);
  localparam int unsigned HELD_W = $clog2(POWER_UP_EDGES + 1);

  logic clk_a_n;
  logic rst_b_a;
  logic clk_out;
  logic open_a;
  logic open_b;
  logic on_b;
  logic edge_b;

  logic clk_a_last;
  logic clk_b_last;
  logic clk_out_last;
  logic a_rise;
  logic [A_PHASE_W-1:0] a_phase;
  logic [B_PHASE_W-1:0] b_phase;
  logic [OUT_PHASE_W-1:0] out_phase;
  logic b_running;
  logic [EDGES_W-1:0] reset_edges;
  logic started;
  logic rst_a_last;
  logic sel_b_last;
  logic force_a_last;
  logic gate_a;
  logic gate_b;
  logic [LATENCY_W-1:0] waiting;
  logic held;
  logic first_step;
  logic [HELD_W-1:0] held_edges;

  wtn_rst_sync u_rst_b_sync (
      .clk     (clk_a),
      .rst_n_in(rst_b_n),
      .rst     (rst_b_a)
  );

  assign clk_a_n = ~clk_a;

  wtn_clk_mux u_dut (
      .clk_a  (clk_a),
      .clk_a_n(clk_a_n),
      .rst_a  (rst_a),
      .clk_b  (clk_b),
      .rst_b_n(rst_b_n),
      .rst_b_a(rst_b_a),
      .sel_b  (sel_b),
      .force_a(force_a),
      .clk_out(clk_out),
      .open_a (open_a),
      .open_b (open_b),
      .on_b   (on_b),
      .edge_b (edge_b)
  );

  // the enables as the two gate latches hold them
  assign gate_a = u_dut.u_gate_a.enable_latched;
  assign gate_b = u_dut.u_gate_b.enable_latched;

  // gclk flops are turned into solver-step flops by formalff in the .sby, so they see every step.
  // Each phase counter holds the number of steps its clock has kept its value before this step,
  // saturating where no assumption or assertion looks further.
  always_ff @(posedge gclk) begin
    clk_a_last <= clk_a;
    clk_b_last <= clk_b;
    clk_out_last <= clk_out;
    a_phase <= clk_a != clk_a_last ? A_PHASE_W'(1) : a_phase + 1'b1;
    if (clk_b != clk_b_last) begin
      b_phase <= B_PHASE_W'(1);
    end else if (b_phase != B_PHASE_W'(PARK_STEPS)) begin
      b_phase <= b_phase + 1'b1;
    end
    if (clk_out != clk_out_last) begin
      out_phase <= OUT_PHASE_W'(1);
    end else if (out_phase != OUT_PHASE_W'(B_MAX_HALF)) begin
      out_phase <= out_phase + 1'b1;
    end
  end

  assign a_rise = clk_a && !clk_a_last;
  assign b_running = b_phase <= B_PHASE_W'(B_MAX_HALF);

  initial begin
    a_phase = A_PHASE_W'(A_HALF);
    b_phase = B_PHASE_W'(B_MAX_HALF);
    out_phase = '0;
    reset_edges = '0;
    waiting = '0;
    held = 1'b1;
    first_step = 1'b1;
    held_edges = '0;
  end

  // clk_a has half periods of exactly A_HALF steps (64 MHz). clk_b has half periods of B_MIN_HALF
  // to B_MAX_HALF steps, or stops low for any time. The defaults span 32 MHz to 21.3 MHz, which
  // holds the specified 24 to 32 MHz.
  always_comb begin
    assume ((clk_a != clk_a_last) == (a_phase == A_PHASE_W'(A_HALF)));
    if (clk_b != clk_b_last) begin
      assume (b_phase >= B_PHASE_W'(B_MIN_HALF));
    end
    if (clk_b_last) begin
      assume (b_phase < B_PHASE_W'(B_MAX_HALF) || clk_b != clk_b_last);
    end
  end

  // both resets are asserted together at power-up, and freely afterwards unless TESTER_RESETS
  // is clear
  always_ff @(posedge gclk) begin
    if (a_rise && reset_edges < EDGES_W'(RESET_EDGES)) begin
      reset_edges <= reset_edges + 1'b1;
    end
  end

  assign started = reset_edges == EDGES_W'(RESET_EDGES);

  // clk_a inputs change only at a rising clk_a edge, and the forced deselect is raised only
  // after clk_b has been parked low for PARK_STEPS steps
  always_ff @(posedge gclk) begin
    rst_a_last   <= rst_a;
    sel_b_last   <= sel_b;
    force_a_last <= force_a;
  end

  always_comb begin
    if (!started) begin
      assume (rst_a && !rst_b_n);
    end else if (!TESTER_RESETS) begin
      assume (rst_b_n);
    end
    if (!a_rise) begin
      assume (rst_a == rst_a_last && sel_b == sel_b_last && force_a == force_a_last);
    end
    if (force_a && !force_a_last) begin
      assume (!clk_b && !clk_b_last && b_phase == B_PHASE_W'(PARK_STEPS));
    end
  end

  // exclusive ownership of the output
  always_comb begin
    if (started) begin
      a_gates_exclusive : assert (!(gate_a && gate_b));
    end
  end

  // Every output phase is a whole phase of one clock: none shorter than the clk_a half period,
  // and no high phase longer than the longest clk_b half period, which two merged pulses exceed.
  always_comb begin
    if (started && clk_out != clk_out_last && out_phase != '0) begin
      a_phase_whole : assert (out_phase >= OUT_PHASE_W'(A_HALF));
    end
    if (started && clk_out) begin
      a_pulse_single : assert (out_phase < OUT_PHASE_W'(B_MAX_HALF) || clk_out != clk_out_last);
    end
  end

  // with sel_b low and clk_b running, clk_a owns the output again within LATENCY clk_a edges
  always_ff @(posedge gclk) begin
    if (!started || sel_b || rst_a || !rst_b_n || rst_b_a || !b_running || gate_a) begin
      waiting <= '0;
    end else if (a_rise && waiting < LATENCY_W'(LATENCY)) begin
      waiting <= waiting + 1'b1;
    end
  end

  always_comb begin
    a_back_to_a : assert (waiting < LATENCY_W'(LATENCY));
  end

  // With both resets held from power-up, clk_a owns the output from the POWER_UP_EDGES-th edge.
  // A rise in the first step is not counted, because no flop has a state before it.
  always_ff @(posedge gclk) begin
    held <= held && rst_a && !rst_b_n;
    first_step <= 1'b0;
    if (a_rise && !first_step && held_edges < HELD_W'(POWER_UP_EDGES)) begin
      held_edges <= held_edges + 1'b1;
    end
  end

  always_comb begin
    if (held && rst_a && !rst_b_n && held_edges == HELD_W'(POWER_UP_EDGES) && !clk_a) begin
      a_power_up_on_a : assert (gate_a);
    end
  end

endmodule
