interface wtn_xctl_if;
  import wtn_pkg::*;

  // test controls: set on entry, cleared at the end of the reset settle
  logic enter;
  logic release_controls;

  // per-slice chain mask, taken at the slice load
  logic mask_load;
  logic [NUM_CHAINS-1:0] mask;

  modport qch(output enter, output release_controls);

  modport seq(output mask_load, output mask);

  modport xctl(input enter, input release_controls, input mask_load, input mask);

endinterface
