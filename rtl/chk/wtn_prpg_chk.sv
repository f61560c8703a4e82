module wtn_prpg_chk
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic load,
    input logic [LFSR_WIDTH-1:0] seed,
    input logic shift,
    input logic [NUM_CHAINS-1:0] scan_in,
    input logic [LFSR_WIDTH-1:0] state
);

  function automatic logic [LFSR_WIDTH-1:0] advance(input logic [LFSR_WIDTH-1:0] value);
    return {value[62:0], value[63] ^ value[62] ^ value[60] ^ value[59]};
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // handshake
  a_load_shift_exclusive :
  assert property (!(load && shift));

  a_seed_nonzero :
  assert property (load |-> seed != '0);

  // lfsr sequence
  a_load_state :
  assert property (load |=> state == advance($past(seed)));

  a_shift_state :
  assert property (shift |=> state == advance($past(state)));

  a_hold :
  assert property (!load && !shift |=> $stable(state) && $stable(scan_in));

  a_never_locks :
  assert property (state != '0 && !load |=> state != '0);

  a_known :
  assert property (!$isunknown({scan_in, state}));

  c_load :
  cover property (load);
  c_shift_after_load :
  cover property (load ##1 shift);

endmodule

bind wtn_prpg wtn_prpg_chk u_prpg_chk (
    .clk(clk),
    .rst(rst),
    .load(prpg_if.load),
    .seed(prpg_if.seed),
    .shift(prpg_if.shift),
    .scan_in(prpg_if.scan_in),
    .state(prpg_if.state)
);
