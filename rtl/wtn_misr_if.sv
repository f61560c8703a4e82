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
  // with each unload strobe: the unload belongs to the last pattern of an interval
  logic interval_unload;
  // masked unload of every step, for the capture buffer
  logic capture_valid;
  logic [NUM_CHAINS-1:0] capture_data;
  // the observation register taken into the misr at the first unload shift of the
  // window, held until the next window's first unload shift
  logic [NUM_TP-1:0] obs_data;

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
      output interval_unload,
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
      input interval_unload,
      output capture_valid,
      output capture_data,
      output obs_data,
      output final_done,
      output final_fail,
      output interval_done,
      output interval_fail,
      output signature
  );

  modport diag(
      input unload,
      input pattern_last,
      input interval_last,
      input slice_last,
      input interval_unload,
      input capture_valid,
      input capture_data,
      input obs_data,
      input interval_done,
      input interval_fail
  );

endinterface
