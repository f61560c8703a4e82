interface wtn_xctl_if;
  import wtn_pkg::*;

  // test controls: isolation and hold are set on entry and released last
  logic enter;
  logic release_test;
  logic release_isolation;

  // per-slice chain mask, taken at the slice load
  logic mask_load;
  logic [NUM_CHAINS-1:0] mask;
  // with mask_load: the slice's control-point enables and observation mask (1 = not observed)
  logic [NUM_TP-1:0] tp_en;
  logic [NUM_TP-1:0] obs_mask;
  // level from the accepted ate start to the end of the ate session: dom_tp_en takes
  // ATE_TP (TP_ENABLE set) at the edge that sets dom_test_mode
  logic ate;
  // strobe at x0 of every exit and abort: dom_tp_en is cleared
  logic tp_clear;

  modport qch(output enter, output release_test, output release_isolation);

  modport seq(output mask_load, output mask, output tp_en, output obs_mask, output ate, output tp_clear);

  modport xctl(
      input enter,
      input release_test,
      input release_isolation,
      input mask_load,
      input mask,
      input tp_en,
      input obs_mask,
      input ate,
      input tp_clear
  );

endinterface
