interface wtn_xctl_if;
  import wtn_pkg::*;

  // test controls: isolation and hold are set on entry and released last
  logic enter;
  logic release_test;
  logic release_isolation;

  // per-slice chain mask, taken at the slice load
  logic mask_load;
  logic [NUM_CHAINS-1:0] mask;

  modport qch(output enter, output release_test, output release_isolation);

  modport seq(output mask_load, output mask);

  modport xctl(
      input enter,
      input release_test,
      input release_isolation,
      input mask_load,
      input mask
  );

endinterface
