module wtn_clk_mux (
    input  logic clk_a,
    input  logic clk_a_n,
    input  logic rst_a,
    input  logic clk_b,
    // asynchronous reset of the clk_b side, also synchronized into clk_a by the caller
    // verilator lint_off SYNCASYNCNET
    input  logic rst_b_n,
    // verilator lint_on SYNCASYNCNET
    input  logic rst_b_a,
    input  logic sel_b,
    input  logic force_a,
    output logic clk_out,
    output logic open_a,
    output logic open_b,
    output logic on_b,
    output logic edge_b
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned QUIET_EDGES = 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned EDGES_W = $clog2(QUIET_EDGES + 1);

  logic                     request_b;
  logic                     active_a;
  logic [  SYNC_STAGES-1:0] active_b_sync;
  logic [  SYNC_STAGES-1:0] toggle_b_sync;
  logic                     toggle_b_last;
  logic [SETTLE_CYCLES-1:0] request_history;
  logic                     reset_quiet;
  logic [     SETTLE_W-1:0] settle_count;
  logic [      EDGES_W-1:0] edge_count;
  logic                     settled;
  logic                     quiet_b;
  logic                     block_b;
  logic [     SETTLE_W-1:0] block_settle;
  logic [      EDGES_W-1:0] block_edges;
  logic                     block_settled;
  logic                     block_now;
  logic [  SYNC_STAGES-1:0] block_b_sync;
  logic [  SYNC_STAGES-1:0] request_b_sync;
  logic [  SYNC_STAGES-1:0] active_a_sync;
  logic                     toggle_b;
  logic                     active_b;
  logic                     clock_a_gated;
  logic                     clock_b_gated;
  logic                     clk_b_n;

  // clk_a side
  always_ff @(posedge clk_a) begin
    if (rst_a) begin
      request_b <= 1'b0;
    end else begin
      request_b <= sel_b & ~force_a;
    end
  end

  // no reset: the clk_b state must stay visible while rst_a holds the clk_a side
  always_ff @(posedge clk_a) begin
    active_b_sync <= {active_b_sync[SYNC_STAGES-2:0], active_b};
    toggle_b_sync <= {toggle_b_sync[SYNC_STAGES-2:0], toggle_b};
    toggle_b_last <= toggle_b_sync[SYNC_STAGES-1];
  end

  assign edge_b  = toggle_b_sync[SYNC_STAGES-1] ^ toggle_b_last;

  // A low active_b is stale until clk_b has sampled the dropped request twice. An edge seen
  // SETTLE_CYCLES or more after the drop is one that sampled it, so two of them close clk_b
  // for good, also when the drop cancels a switch that clk_b has not answered yet. A tester
  // reset counts only once settled too, because its synchronized copy outlasts the reset.
  assign settled = settle_count == SETTLE_W'(SETTLE_CYCLES);
  assign quiet_b = settled && edge_count >= EDGES_W'(QUIET_EDGES);

  // A system reset during a tester reset, with no request for SETTLE_CYCLES edges, finds
  // clk_b closed, so it saturates both counts. That is the one place they are set from a
  // constant outside a force, so a start from unknown values leaves reset with a known gate.
  always_ff @(posedge clk_a) begin
    request_history <= {request_history[SETTLE_CYCLES-2:0], request_b};
  end

  assign reset_quiet = rst_a && rst_b_a && !request_b && (request_history == '0);

  // no reset: both counts restart on request_b, which rst_a clears, and saturate otherwise
  always_ff @(posedge clk_a) begin
    if (force_a || reset_quiet) begin
      settle_count <= SETTLE_W'(SETTLE_CYCLES);
      edge_count   <= EDGES_W'(QUIET_EDGES);
    end else if (request_b) begin
      settle_count <= '0;
      edge_count   <= '0;
    end else if (!settled) begin
      settle_count <= settle_count + 1'b1;
    end else if (rst_b_a) begin
      edge_count <= EDGES_W'(QUIET_EDGES);
    end else if (edge_b && edge_count < EDGES_W'(QUIET_EDGES)) begin
      edge_count <= edge_count + 1'b1;
    end
  end

  // A forced deselect blocks clk_b at once, because clk_b is parked and cannot close its own
  // gate. The block is lifted only after two clk_b edges seen SETTLE_CYCLES or more after the
  // force, so that stale clk_b flops never open the gate when clk_b restarts.
  assign block_settled = block_settle == SETTLE_W'(SETTLE_CYCLES);
  assign block_now = block_b | force_a;

  // No reset, and a tester reset does not lift the block either. Its synchronized copy outlasts
  // the reset by two edges, in which clk_b may already have taken a request that the force cut.
  // Only the quiet system and tester reset above lifts it, so a start from unknown values
  // leaves reset with a known block.
  always_ff @(posedge clk_a) begin
    if (force_a) begin
      block_b <= 1'b1;
      block_settle <= '0;
      block_edges <= '0;
    end else if (reset_quiet) begin
      block_b <= 1'b0;
      block_settle <= SETTLE_W'(SETTLE_CYCLES);
      block_edges <= EDGES_W'(QUIET_EDGES);
    end else begin
      if (!block_settled) begin
        block_settle <= block_settle + 1'b1;
      end else if (edge_b && block_edges < EDGES_W'(QUIET_EDGES)) begin
        block_edges <= block_edges + 1'b1;
      end
      if (block_settled && block_edges >= EDGES_W'(QUIET_EDGES)) begin
        block_b <= 1'b0;
      end
    end
  end

  assign on_b   = active_b_sync[SYNC_STAGES-1] & ~block_now;
  assign open_a = ~request_b & (force_a | (quiet_b & ~on_b));

  // gate state after the falling edge, when the gate latch has taken the enable
  // no reset: a reset value would claim an open gate while clk_b still owns the output
  always_ff @(posedge clk_a_n) begin
    active_a <= open_a;
  end

  // clk_b side
  wtn_clk_inv u_inv_b (
      .clk  (clk_b),
      .clk_n(clk_b_n)
  );

  // asynchronous reset on purpose: clk_b may never run while rst_b_n is asserted
  always_ff @(posedge clk_b or negedge rst_b_n) begin
    if (!rst_b_n) begin
      request_b_sync <= '0;
      active_a_sync <= '1;
      block_b_sync <= '1;
      toggle_b <= 1'b0;
    end else begin
      request_b_sync <= {request_b_sync[SYNC_STAGES-2:0], request_b};
      active_a_sync <= {active_a_sync[SYNC_STAGES-2:0], active_a};
      block_b_sync <= {block_b_sync[SYNC_STAGES-2:0], block_b};
      toggle_b <= ~toggle_b;
    end
  end

  // The request is used straight from its synchronizer so that a drop closes clk_b one edge
  // sooner. The block takes effect at once and ends through its synchronizer.
  assign open_b = request_b_sync[SYNC_STAGES-1] & ~active_a_sync[SYNC_STAGES-1] &
      ~block_b_sync[SYNC_STAGES-1] & ~block_now;

  always_ff @(posedge clk_b_n or negedge rst_b_n) begin
    if (!rst_b_n) begin
      active_b <= 1'b0;
    end else begin
      active_b <= open_b;
    end
  end

  // gates and merge
  wtn_clk_gate u_gate_a (
      .clk    (clk_a),
      .en     (open_a),
      .test_en(1'b0),
      .gclk   (clock_a_gated)
  );

  wtn_clk_gate u_gate_b (
      .clk    (clk_b),
      .en     (open_b),
      .test_en(1'b0),
      .gclk   (clock_b_gated)
  );

  wtn_clk_or u_merge (
      .clk_a  (clock_a_gated),
      .clk_b  (clock_b_gated),
      .clk_out(clk_out)
  );

endmodule
