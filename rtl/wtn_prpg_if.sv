interface wtn_prpg_if;
  import wtn_pkg::*;

  // slice load: prime the scan-in stage with the shifter output of seed
  logic load;
  logic [LFSR_WIDTH-1:0] seed;
  // one strobe per scan shift
  logic shift;
  logic [NUM_CHAINS-1:0] scan_in;
  logic [LFSR_WIDTH-1:0] state;

  modport seq(output load, output seed, output shift);

  modport prpg(input load, input seed, input shift, output scan_in, output state);

  modport dom(input scan_in);

endinterface
