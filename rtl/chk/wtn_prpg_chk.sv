module wtn_prpg_chk
  import wtn_pkg::*;
  import wtn_tables_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic load,
    input logic [LFSR_WIDTH-1:0] seed,
    input logic shift,
    input logic ate_clear,
    input logic ate_step,
    input logic [LFSR_WIDTH-1:0] ate_inject,
    input logic sys_open,
    input logic tst_open,
    input logic ate_session,
    input logic [NUM_CHAINS-1:0] scan_in,
    input logic [LFSR_WIDTH-1:0] state
);

  logic ate_control;
  logic lbist_move;
  logic ate_move;
  logic [LFSR_WIDTH-1:0] lbist_state;
  logic [NUM_CHAINS-1:0] lbist_scan_in;
  logic [LFSR_WIDTH-1:0] ate_state;
  logic [NUM_CHAINS-1:0] ate_scan_in;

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

  // the controls the generator may take from each side
  assign ate_control = ate_clear || ate_step;
  assign lbist_move = sys_open && !tst_open && (rst || (!ate_session && (load || shift)));
  assign ate_move = tst_open && !sys_open && ate_session && ate_control;

  // next state from one side's controls alone, load before shift and clear before step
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

  default clocking @(posedge clk);
  endclocking

  // Side separation, the twins of the formal proof. These must also hold in reset, so each
  // overrides the default disable below, which applies to the whole module wherever it is
  // written. An edge with sys_open set came from clk_sys, one with tst_open set from clk_tst.
  a_sys_edge_lbist_only :
  assert property (disable iff (1'b0) sys_open && !lbist_move
      |=> $stable(state) && $stable(scan_in));

  a_tst_edge_ate_only :
  assert property (disable iff (1'b0) tst_open && !ate_move
      |=> $stable(state) && $stable(scan_in));

  a_stale_ate_held :
  assert property (disable iff (1'b0) sys_open
      |=> state == $past(lbist_state) && scan_in == $past(lbist_scan_in));

  a_stale_lbist_held :
  assert property (disable iff (1'b0) tst_open
      |=> state == $past(ate_state) && scan_in == $past(ate_scan_in));

  a_no_move_unopened :
  assert property (disable iff (1'b0) !lbist_move && !ate_move
      |=> $stable(state) && $stable(scan_in));

  default disable iff (rst);

  // handshake
  a_load_shift_exclusive :
  assert property (!(load && shift));

  a_clear_step_exclusive :
  assert property (!(ate_clear && ate_step));

  a_seed_nonzero :
  assert property (load |-> seed != '0);

  // lfsr sequence
  a_load_state :
  assert property (lbist_move && load |=> state == advance($past(seed)));

  a_shift_state :
  assert property (lbist_move && shift |=> state == advance($past(state)));

  a_clear_state :
  assert property (ate_move && ate_clear |=> state == '0 && scan_in == '0);

  a_step_state :
  assert property (ate_move && ate_step |=>
      state == (advance($past(state)) ^ $past(ate_inject)));

  // a tester step can cancel the state with its own channel bits
  a_never_locks :
  assert property (state != '0 && !ate_move |=> state != '0);

  a_known :
  assert property (!$isunknown({scan_in, state}));

  c_load :
  cover property (lbist_move && load);
  c_shift_after_load :
  cover property (lbist_move && load ##1 lbist_move && shift);
  c_step_after_clear :
  cover property (ate_move && ate_clear ##1 ate_move && ate_step);
  c_stale_step_held :
  cover property (sys_open && ate_step);

endmodule

bind wtn_prpg wtn_prpg_chk u_prpg_chk (
    .clk(clk),
    .rst(rst),
    .load(prpg_if.load),
    .seed(prpg_if.seed),
    .shift(prpg_if.shift),
    .ate_clear(prpg_if.ate_clear),
    .ate_step(prpg_if.ate_step),
    .ate_inject(prpg_if.ate_inject),
    .sys_open(prpg_if.sys_open),
    .tst_open(prpg_if.tst_open),
    .ate_session(prpg_if.ate_session),
    .scan_in(prpg_if.scan_in),
    .state(prpg_if.state)
);
