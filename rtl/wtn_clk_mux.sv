module wtn_clk_mux (
    input  logic clk_a,
    input  logic rst_a,
    input  logic clk_b,
    input  logic rst_b_n,
    input  logic sel_b,
    input  logic force_a,
    output logic clk_out,
    output logic on_b
);

  localparam int unsigned SYNC_STAGES = 2;

  logic                   request_b;
  logic                   enable_a;
  logic                   active_a;
  logic [SYNC_STAGES-1:0] active_b_sync;
  logic                   clear_b;
  logic [SYNC_STAGES-1:0] request_b_sync;
  logic [SYNC_STAGES-1:0] active_a_sync;
  logic                   enable_b;
  logic                   active_b;
  logic                   clock_a_gated;
  logic                   clock_b_gated;

  // clk_a side
  always_ff @(posedge clk_a) begin
    if (rst_a) begin
      request_b <= 1'b0;
      enable_a  <= ~active_b_sync[SYNC_STAGES-1];
    end else begin
      request_b <= sel_b & ~force_a;
      enable_a  <= ~request_b & ~active_b_sync[SYNC_STAGES-1];
    end
  end

  // gate state after the falling edge, when the gate latch has taken the enable
  always_ff @(negedge clk_a) begin
    if (rst_a) begin
      active_a <= 1'b1;
    end else begin
      active_a <= enable_a;
    end
  end

  // no reset: the clk_b state must stay visible while rst_a holds the clk_a side
  always_ff @(posedge clk_a) begin
    active_b_sync <= {active_b_sync[SYNC_STAGES-2:0], active_b};
  end

  // clk_b side
  assign clear_b = force_a | ~rst_b_n;

  // asynchronous clear on purpose: clk_b may be parked at force_a or rst_b_n, and only its synchronizers set it again
  always_ff @(posedge clk_b or posedge clear_b) begin
    if (clear_b) begin
      request_b_sync <= '0;
      active_a_sync <= '1;
      enable_b <= 1'b0;
    end else begin
      request_b_sync <= {request_b_sync[SYNC_STAGES-2:0], request_b};
      active_a_sync <= {active_a_sync[SYNC_STAGES-2:0], active_a};
      enable_b <= request_b_sync[SYNC_STAGES-1] & ~active_a_sync[SYNC_STAGES-1];
    end
  end

  always_ff @(negedge clk_b or posedge clear_b) begin
    if (clear_b) begin
      active_b <= 1'b0;
    end else begin
      active_b <= enable_b;
    end
  end

  // gates and merge
  wtn_clk_gate u_gate_a (
      .clk    (clk_a),
      .en     (enable_a),
      .test_en(1'b0),
      .gclk   (clock_a_gated)
  );

  wtn_clk_gate u_gate_b (
      .clk    (clk_b),
      .en     (enable_b),
      .test_en(1'b0),
      .gclk   (clock_b_gated)
  );

  assign clk_out = clock_a_gated | clock_b_gated;
  assign on_b = active_b_sync[SYNC_STAGES-1];

endmodule
