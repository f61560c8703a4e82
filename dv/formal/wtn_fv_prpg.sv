module wtn_fv_prpg
  import wtn_pkg::*;
  import wtn_tables_pkg::*;
(
    input logic                  clk,
    input logic                  sys_edge,
    input logic                  rst,
    input logic                  load,
    input logic [LFSR_WIDTH-1:0] seed,
    input logic                  shift,
    input logic                  ate_clear,
    input logic                  ate_step,
    input logic [LFSR_WIDTH-1:0] ate_inject,
    input logic                  sys_open,
    input logic                  tst_open,
    input logic                  ate_session
);

  wtn_prpg_if prpg_if ();

  logic [LFSR_WIDTH-1:0] state;
  logic [NUM_CHAINS-1:0] scan_in;
  logic lbist_taken;
  logic ate_taken;
  logic lbist_move;
  logic ate_move;
  logic [LFSR_WIDTH-1:0] lbist_state;
  logic [NUM_CHAINS-1:0] lbist_scan_in;
  logic [LFSR_WIDTH-1:0] ate_state;
  logic [NUM_CHAINS-1:0] ate_scan_in;
  logic moved;

  logic started = 1'b0;
  logic sys_edge_last;
  logic lbist_taken_last;
  logic ate_taken_last;
  logic lbist_move_last;
  logic ate_move_last;
  logic [LFSR_WIDTH-1:0] state_last;
  logic [NUM_CHAINS-1:0] scan_in_last;
  logic [LFSR_WIDTH-1:0] lbist_state_last;
  logic [NUM_CHAINS-1:0] lbist_scan_in_last;
  logic [LFSR_WIDTH-1:0] ate_state_last;
  logic [NUM_CHAINS-1:0] ate_scan_in_last;
  logic [5:0] kind_last;

  // reference generator, taps 64, 63, 61 and 60
  function automatic logic [LFSR_WIDTH-1:0] advance(input logic [LFSR_WIDTH-1:0] value);
    return {value[62:0], value[63] ^ value[62] ^ value[60] ^ value[59]};
  endfunction

  function automatic logic [NUM_CHAINS-1:0] spread(input logic [LFSR_WIDTH-1:0] value);
    logic [NUM_CHAINS-1:0] chains;
    for (int i = 0; i < NUM_CHAINS; i++) begin
      chains[i] = value[PRPG_SHIFTER[i][0]] ^ value[PRPG_SHIFTER[i][1]]
          ^ value[PRPG_SHIFTER[i][2]];
    end
    return chains;
  endfunction

  // free controls of both sides, mux enables and session kind
  assign prpg_if.load = load;
  assign prpg_if.seed = seed;
  assign prpg_if.shift = shift;
  assign prpg_if.ate_clear = ate_clear;
  assign prpg_if.ate_step = ate_step;
  assign prpg_if.ate_inject = ate_inject;
  assign prpg_if.sys_open = sys_open;
  assign prpg_if.tst_open = tst_open;
  assign prpg_if.ate_session = ate_session;

  wtn_prpg u_prpg (
      .clk    (clk),
      .rst    (rst),
      .prpg_if(prpg_if.prpg)
  );

  assign state = prpg_if.state;
  assign scan_in = prpg_if.scan_in;

  // Every step is one edge of the generator clock. The edge kind is free, and the gate of
  // its side was open, so sys_open is set at a clk_sys edge and tst_open at a clk_tst edge.
  always_comb begin
    if (sys_edge) begin
      assume (sys_open);
    end else begin
      assume (tst_open);
    end
  end

  // controls each side may move the generator with
  assign lbist_taken = rst || ((load || shift) && !ate_session && !tst_open);
  assign ate_taken = (ate_clear || ate_step) && ate_session && !sys_open;
  assign lbist_move = sys_open && !tst_open && (rst || (!ate_session && (load || shift)));
  assign ate_move = tst_open && !sys_open && ate_session && (ate_clear || ate_step);

  // The LBIST reference ignores every tester control and the tester reference every LBIST
  // control. A load beside a shift, and a clear beside a step, are resolved by priority
  // because the proof leaves both sides' strobes free.
  always_comb begin
    lbist_state = state;
    lbist_scan_in = scan_in;
    if (rst && !tst_open) begin
      lbist_state = '0;
      lbist_scan_in = '0;
    end else if (load && !ate_session && !tst_open) begin
      lbist_state = advance(seed);
      lbist_scan_in = spread(seed);
    end else if (shift && !ate_session && !tst_open) begin
      lbist_state = advance(state);
      lbist_scan_in = spread(state);
    end
  end

  always_comb begin
    ate_state = state;
    ate_scan_in = scan_in;
    if (ate_clear && ate_session && !sys_open) begin
      ate_state = '0;
      ate_scan_in = '0;
    end else if (ate_step && ate_session && !sys_open) begin
      ate_state = advance(state) ^ ate_inject;
      ate_scan_in = spread(state);
    end
  end

  // last edge
  always_ff @(posedge clk) begin
    started <= 1'b1;
    sys_edge_last <= sys_edge;
    lbist_taken_last <= lbist_taken;
    ate_taken_last <= ate_taken;
    lbist_move_last <= lbist_move;
    ate_move_last <= ate_move;
    state_last <= state;
    scan_in_last <= scan_in;
    lbist_state_last <= lbist_state;
    lbist_scan_in_last <= lbist_scan_in;
    ate_state_last <= ate_state;
    ate_scan_in_last <= ate_scan_in;
    kind_last <= {rst, load, shift, ate_clear, ate_step, ate_inject != '0};
  end

  assign moved = state != state_last || scan_in != scan_in_last;

  always_comb begin
    if (started) begin
      a_sys_edge_lbist_only : assert (!(sys_edge_last && moved) || lbist_taken_last);
      a_tst_edge_ate_only : assert (!(!sys_edge_last && moved) || ate_taken_last);
      a_stale_ate_held :
      assert (!sys_edge_last || (state == lbist_state_last && scan_in == lbist_scan_in_last));
      a_stale_lbist_held :
      assert (sys_edge_last || (state == ate_state_last && scan_in == ate_scan_in_last));
      a_no_move_unopened : assert (!moved || lbist_move_last || ate_move_last);
    end
  end

  // each kind of move, and a stale step beside a shift
  always_comb begin
    if (started) begin
      c_sys_reset : cover (sys_edge_last && kind_last[5] && moved);
      c_sys_load : cover (sys_edge_last && kind_last == 6'b010000 && moved);
      c_sys_shift : cover (sys_edge_last && kind_last == 6'b001000 && moved);
      c_tst_clear : cover (!sys_edge_last && kind_last == 6'b000100 && moved);
      c_tst_step : cover (!sys_edge_last && kind_last == 6'b000011 && moved);
      c_stale_step_held :
      cover (sys_edge_last && kind_last == 6'b000011 && state_last != '0 && !moved);
      c_stale_step_shift : cover (sys_edge_last && kind_last == 6'b001011 && moved);
      c_tst_step_stale_shift : cover (!sys_edge_last && kind_last == 6'b001011 && moved);
    end
  end

endmodule
