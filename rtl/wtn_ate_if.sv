interface wtn_ate_if;
  import wtn_pkg::*;

  // accepted request, held from the accept to the end of the session
  comp_cfg_t cfg;

  // session side, clk_sys
  logic entered;
  logic ended;
  logic capture_ack;
  logic scan_select;

  // framer side, synchronized into clk_sys
  logic running;
  logic capture_req;
  logic done;
  logic overrun;
  logic tst_reset;

  modport seq(
      output cfg,
      output entered,
      output ended,
      output capture_ack,
      output scan_select,
      input running,
      input capture_req,
      input done,
      input overrun,
      input tst_reset
  );

  modport ate(
      input cfg,
      input entered,
      input ended,
      input capture_ack,
      input scan_select,
      output running,
      output capture_req,
      output done,
      output overrun,
      output tst_reset
  );

endinterface
