interface wtn_occ_if;
  import wtn_pkg::*;

  // functional: every group clock free-running
  logic func;
  // one shift pulse on every group
  logic shift;
  // start one capture train from cfg.capture
  logic capture;
  // no pulse starts after this strobe
  logic stop;
  // ate: tester clock selected for shift
  logic ate_sel_tst;
  logic ate_on_tst;
  logic train_busy;
  // clock on clk_sys and no tester pulse can follow
  logic on_sys;
  // tester side of the mux enabled, read by the shared generator
  logic tst_open;
  // group g's gate is enabled for a capture-train pulse at the clk_sys edge that ends
  // this cycle (lbist and ate capture windows)
  logic [NUM_GROUPS-1:0] capture_pulse;
  // capture_pulse one cycle ahead
  logic [NUM_GROUPS-1:0] capture_early;
  // clk_tst domain, from the framer: every group pulses at the next tester edge
  logic tst_shift;

  modport seq(
      output func,
      output shift,
      output capture,
      output stop,
      output ate_sel_tst,
      input ate_on_tst,
      input train_busy,
      input on_sys
  );

  modport occ(
      input func,
      input shift,
      input capture,
      input stop,
      input ate_sel_tst,
      output ate_on_tst,
      output train_busy,
      output on_sys,
      output tst_open,
      output capture_pulse,
      output capture_early,
      input tst_shift
  );

  modport misr(input capture_pulse);

  modport mbist(input capture_pulse, input capture_early);

  modport ate(output tst_shift);

endinterface
