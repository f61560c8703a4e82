interface wtn_prpg_if;
  import wtn_pkg::*;

  // lbist side, clk_sys
  // slice load: prime the scan-in stage with the shifter output of seed
  logic load;
  logic [LFSR_WIDTH-1:0] seed;
  // one strobe per scan shift
  logic shift;

  // ate side, clk_tst
  logic ate_clear;
  logic ate_step;
  logic [LFSR_WIDTH-1:0] ate_inject;

  // mux gates and session kind, clk_sys
  logic sys_open;
  logic tst_open;
  logic ate_session;

  logic [NUM_CHAINS-1:0] scan_in;
  logic [LFSR_WIDTH-1:0] state;

  modport seq(output load, output seed, output shift);

  modport dec(output ate_clear, output ate_step, output ate_inject);

  modport prpg(
      input load,
      input seed,
      input shift,
      input ate_clear,
      input ate_step,
      input ate_inject,
      input sys_open,
      input tst_open,
      input ate_session,
      output scan_in,
      output state
  );

  modport dom(input scan_in);

endinterface
