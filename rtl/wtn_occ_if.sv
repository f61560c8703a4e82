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

  modport seq(
      output func,
      output shift,
      output capture,
      output stop,
      output ate_sel_tst,
      input ate_on_tst,
      input train_busy
  );

  modport occ(
      input func,
      input shift,
      input capture,
      input stop,
      input ate_sel_tst,
      output ate_on_tst,
      output train_busy
  );

endinterface
