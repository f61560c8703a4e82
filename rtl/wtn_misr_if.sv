interface wtn_misr_if;
  import wtn_pkg::*;

  // slice load: clear the misr and take the golden signature
  logic load;
  logic [LFSR_WIDTH-1:0] golden;
  // one strobe per unloading shift, marks on the last shift of a pattern
  logic unload;
  logic pattern_last;
  logic interval_last;
  logic slice_last;
  // diagnostic compare of every interval snapshot
  logic interval_compare;
  logic [LFSR_WIDTH-1:0] interval_sig;

  // results, one-cycle strobes
  logic final_done;
  logic final_fail;
  logic interval_done;
  logic interval_fail;
  logic [LFSR_WIDTH-1:0] signature;

  modport seq(
      output load,
      output golden,
      output unload,
      output pattern_last,
      output interval_last,
      output slice_last,
      output interval_compare,
      output interval_sig,
      input final_done,
      input final_fail,
      input interval_done,
      input interval_fail
  );

  modport misr(
      input load,
      input golden,
      input unload,
      input pattern_last,
      input interval_last,
      input slice_last,
      input interval_compare,
      input interval_sig,
      output final_done,
      output final_fail,
      output interval_done,
      output interval_fail,
      output signature
  );

endinterface
