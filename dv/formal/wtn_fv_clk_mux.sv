module wtn_fv_clk_mux #(
    parameter int unsigned A_MAX_PHASE = 1,
    parameter int unsigned B_MAX_PHASE = 4,
    parameter int unsigned RESET_EDGES = 4,
    parameter int unsigned PARK_STEPS = 32,
    parameter bit TESTER_RESETS = 1'b1,
    parameter int unsigned LATENCY = 60
) (
    input logic gclk,
    input logic clk_a,
    input logic rst_a,
    input logic clk_b,
    input logic rst_b_n,
    input logic sel_b,
    input logic force_a
);

  localparam int unsigned PHASE_W = 6;
  localparam int unsigned EDGES_W = $clog2(RESET_EDGES + 1);
  localparam int unsigned LATENCY_W = $clog2(LATENCY + 1);
  localparam logic [PHASE_W-1:0] PHASE_MAX = '1;

  logic rst_b_a;
  logic clk_out;
  logic open_a;
  logic open_b;
  logic on_b;
  logic edge_b;

  logic clk_a_last;
  logic clk_b_last;
  logic a_rise;
  logic [PHASE_W-1:0] a_phase;
  logic [PHASE_W-1:0] b_phase;
  logic b_running;
  logic [EDGES_W-1:0] reset_edges;
  logic started;
  logic rst_a_last;
  logic sel_b_last;
  logic force_a_last;
  logic gate_a;
  logic gate_b;
  logic [LATENCY_W-1:0] waiting;

  wtn_rst_sync u_rst_b_sync (
      .clk     (clk_a),
      .rst_n_in(rst_b_n),
      .rst     (rst_b_a)
  );

  wtn_clk_mux u_dut (
      .clk_a  (clk_a),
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

  // gclk flops are turned into solver-step flops by formalff in the .sby, so they see every step
  // clk_a runs, clk_b parks low or runs with high phases of at most B_MAX_PHASE steps
  always_ff @(posedge gclk) begin
    clk_a_last <= clk_a;
    clk_b_last <= clk_b;
    a_phase <= clk_a != clk_a_last ? '0 : a_phase + 1'b1;
    if (clk_b != clk_b_last) begin
      b_phase <= '0;
    end else if (b_phase != PHASE_MAX) begin
      b_phase <= b_phase + 1'b1;
    end
  end

  assign a_rise = clk_a && !clk_a_last;
  assign b_running = b_phase < PHASE_W'(B_MAX_PHASE);

  initial begin
    a_phase = '0;
    b_phase = '0;
    reset_edges = '0;
    waiting = '0;
  end

  always_comb begin
    assume (a_phase < PHASE_W'(A_MAX_PHASE));
    if (clk_b) begin
      assume (b_running);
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
      assume (!clk_b && b_phase >= PHASE_W'(PARK_STEPS));
    end
  end

  // exclusive ownership of the output
  always_comb begin
    if (started) begin
      a_gates_exclusive : assert (!(gate_a && gate_b));
    end
  end

  // with sel_b low and clk_b running, clk_a owns the output again within LATENCY steps
  always_ff @(posedge gclk) begin
    if (!started || sel_b || rst_a || !rst_b_n || rst_b_a || !b_running || gate_a) begin
      waiting <= '0;
    end else if (waiting < LATENCY_W'(LATENCY)) begin
      waiting <= waiting + 1'b1;
    end
  end

  always_comb begin
    a_back_to_a : assert (waiting < LATENCY_W'(LATENCY));
  end

endmodule
