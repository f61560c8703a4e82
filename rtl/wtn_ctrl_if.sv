interface wtn_ctrl_if;
  import wtn_pkg::*;

  // configuration, written only while idle
  cfg_t cfg;

  // command handshake: cmd_valid held until cmd_done
  logic cmd_valid;
  cmd_t cmd;
  logic cmd_done;
  logic cmd_refused;

  // session state
  status_t status;
  err_t err;
  logic [COUNT_W-1:0] predict;
  logic [COUNT_W-1:0] cycles;
  logic [MAX_SLICES-1:0] fail_map;

  // one-cycle events into FAULT and IRQ_STATUS
  logic ev_done;
  logic ev_err;
  logic ev_fault_det;
  logic ev_fault_inf;

  // misr read-back
  logic [LFSR_WIDTH-1:0] misr_value;

  // ate requests from the tap: a COMP_CFG update as a one-cycle strobe, and
  // the synchronized jtag reset as a level
  logic ate_request;
  comp_cfg_t ate_cfg;
  logic jtag_reset;

  // ate session state
  comp_status_t comp_status;

  // memory bist results, and STATUS.MBIST_SEGS of the current configuration
  logic mbist_fail;
  mbist_status0_t mbist_status0;
  logic [MB_DATA_W-1:0] mbist_status1;
  mbist_status2_t mbist_status2;
  logic [5:0] mbist_segs;

  modport acc(
      output cfg,
      output cmd_valid,
      output cmd,
      input cmd_done,
      input cmd_refused,
      input status,
      input err,
      input predict,
      input cycles,
      input fail_map,
      input ev_done,
      input ev_err,
      input ev_fault_det,
      input ev_fault_inf,
      input misr_value,
      output ate_request,
      output ate_cfg,
      output jtag_reset,
      input comp_status,
      input mbist_fail,
      input mbist_status0,
      input mbist_status1,
      input mbist_status2,
      input mbist_segs
  );

  modport seq(
      input cfg,
      input cmd_valid,
      input cmd,
      output cmd_done,
      output cmd_refused,
      output status,
      output err,
      output predict,
      output cycles,
      output fail_map,
      output ev_done,
      output ev_err,
      output ev_fault_det,
      output ev_fault_inf,
      input ate_request,
      input ate_cfg,
      input jtag_reset,
      output comp_status,
      output mbist_segs
  );

  modport cfg_rd(input cfg);

  modport mbist(
      input cfg,
      output mbist_fail,
      output mbist_status0,
      output mbist_status1,
      output mbist_status2
  );

  modport misr(output misr_value);

endinterface
