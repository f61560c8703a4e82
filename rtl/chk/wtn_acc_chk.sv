module wtn_acc_chk
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic rst_sys_n,

    input logic             psel,
    input logic             penable,
    input logic             pwrite,
    input apb_addr_t        paddr,
    input logic      [31:0] pwdata,
    input logic      [ 3:0] pstrb,
    input logic      [31:0] prdata,
    input logic             pready,
    input logic             pslverr,

    input cfg_t cfg,
    input logic cmd_valid,
    input cmd_t cmd,
    input logic cmd_done,
    input logic cmd_refused,
    input logic busy,
    input logic diag_pending,
    input logic ev_done,
    input logic ev_err,
    input logic ev_diag,
    input logic ev_fault_det,
    input logic ev_fault_inf,

    input logic fault_det,
    input logic fault_inf,
    input logic irq,
    input logic [2:0] irq_status,
    input logic [2:0] irq_enable,

    // second port of the register file
    input logic net_valid,
    input logic net_write,
    input apb_addr_t net_addr,
    input logic [31:0] net_wdata,
    input logic net_ready,
    input logic net_started,
    input logic apb_cmd_request,
    input logic apb_cmd_grant,
    input logic net_cmd_request,
    input logic net_cmd_grant,
    input logic apb_commit,
    input logic net_commit,
    input logic apb_diag_read,
    input logic net_diag_read,
    input logic net_diag_waited,
    input logic diag_strobe,
    input logic [DIAG_WORD_W-1:0] diag_word,
    input logic [31:0] diag_data
);

  logic cmd_write;
  logic diag_read;
  logic complete;
  logic [31:0] cmd_wait;

  assign cmd_write = pwrite && paddr == ADDR_CMD && pstrb == 4'hF;
  assign diag_read = !pwrite && ((paddr >= ADDR_DIAG_DATA
      && paddr < ADDR_DIAG_DATA + apb_addr_t'(4 * NUM_CHAINS / 32)) || paddr == ADDR_DIAG_OBS);
  assign complete = psel && penable && pready;

  // reset, also at the edge after rst_sys_n was sampled low, before rst has risen
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst || !rst_sys_n || !$past(rst_sys_n) |-> !pready);

  // apb4 master side, checked on the bench
  a_penable_in_transfer :
  assert property (@(posedge clk) disable iff (rst) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (rst) psel && !penable |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_wait_holds_transfer :
  assert property (@(posedge clk) disable iff (rst)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // apb4 slave side
  a_no_wait_state :
  assert property (@(posedge clk) disable iff (rst)
      psel && !penable && !cmd_write && !diag_read |=> pready || rst || !rst_sys_n || !$past(
      rst_sys_n
  ));

  a_diag_one_wait_state :
  assert property (@(posedge clk) disable iff (rst || !rst_sys_n)
      psel && penable && diag_read && !pready |=> pready);

  a_diag_read_busy :
  assert property (@(posedge clk) disable iff (rst) complete && diag_read && busy |-> pslverr);

  // DIAG_OBS: word DIAG_OBS_WORD of the capture buffer port, returned after its wait state
  a_diag_obs_word :
  assert property (@(posedge clk) disable iff (rst || !rst_sys_n)
      psel && penable && !pwrite && paddr == ADDR_DIAG_OBS && !pready && $past(
      rst_sys_n
  ) |-> diag_strobe
      && diag_word == DIAG_OBS_WORD);

  a_diag_obs_data :
  assert property (@(posedge clk) disable iff (rst)
      complete && !pwrite && paddr == ADDR_DIAG_OBS && !pslverr |-> prdata == diag_data);

  a_tp_write_locked :
  assert property (@(posedge clk) disable iff (rst)
      complete && pwrite && (paddr == ADDR_CFG_TP || paddr == ADDR_ATE_TP)
      && (busy || diag_pending || cmd_valid) |-> pslverr);

  // memory bist configuration follows the CFG_* rules, its results are read-only
  a_mbist_write_locked :
  assert property (@(posedge clk) disable iff (rst)
      complete && pwrite && paddr >= ADDR_CFG_MBIST && paddr < ADDR_MBIST_STATUS
      && (busy || diag_pending || cmd_valid) |-> pslverr);

  a_mbist_status_read_only :
  assert property (@(posedge clk) disable iff (rst)
      complete && pwrite && paddr >= ADDR_MBIST_STATUS
      && paddr < ADDR_MBIST_STATUS + apb_addr_t'(4 * MBIST_STATUS_WORDS) |-> pslverr);

  a_slverr_on_completion :
  assert property (@(posedge clk) disable iff (rst) pslverr |-> complete);

  a_cmd_reads_zero :
  assert property (@(posedge clk) disable iff (rst)
      complete && !pwrite && paddr == ADDR_CMD |-> prdata == '0 && !pslverr);

  a_unaligned_refused :
  assert property (@(posedge clk) disable iff (rst) complete && paddr[1:0] != 2'b00 |-> pslverr);

  a_partial_write_refused :
  assert property (@(posedge clk) disable iff (rst)
      complete && pwrite && pstrb != 4'hF |-> pslverr);

  // command handshake
  a_cmd_from_access :
  assert property (@(posedge clk) disable iff (rst)
      cmd_valid |-> (apb_cmd_grant && psel && penable && cmd_write) || net_cmd_grant);

  a_one_cmd_owner :
  assert property (@(posedge clk) disable iff (rst) !(apb_cmd_grant && net_cmd_grant));

  a_cmd_held :
  assert property (@(posedge clk) disable iff (rst) cmd_valid && !cmd_done |=> cmd_valid && $stable(
      cmd
  ));

  a_cmd_done_answers :
  assert property (@(posedge clk) disable iff (rst) cmd_done |-> cmd_valid);

  a_cmd_completes :
  assert property (@(posedge clk) disable iff (rst || !rst_sys_n)
      apb_cmd_grant |-> pready == cmd_done && pslverr == (cmd_done && cmd_refused));

  a_cmd_waits_for_port :
  assert property (@(posedge clk) disable iff (rst) apb_cmd_request && !apb_cmd_grant |-> !pready);

  // second port: one access at a time, held until it completes
  a_net_held :
  assert property (@(posedge clk) disable iff (rst)
      net_valid && !net_ready |=> net_valid && $stable(
      net_write
  ) && $stable(
      net_addr
  ) && $stable(
      net_wdata
  ));

  // meeting rule: a network access does not start in a cycle with an APB access
  a_net_after_apb :
  assert property (@(posedge clk) disable iff (rst)
      net_valid && !net_started && psel && penable |-> !net_ready && !net_commit && !net_cmd_grant);

  a_apb_cmd_first :
  assert property (@(posedge clk) disable iff (rst) apb_cmd_request && net_cmd_request && !$past(
      net_cmd_grant && !cmd_done
  ) |-> apb_cmd_grant);

  a_one_write :
  assert property (@(posedge clk) disable iff (rst) !(apb_commit && net_commit));

  a_one_ram_read :
  assert property (@(posedge clk) disable iff (rst)
      !(apb_diag_read && net_diag_read && !net_diag_waited));

  a_net_diag_one_wait_state :
  assert property (@(posedge clk) disable iff (rst)
      net_diag_read && !net_diag_waited |-> !net_ready ##1 net_ready);

  always_ff @(posedge clk) begin
    if (rst || !cmd_valid || cmd_done) cmd_wait <= '0;
    else cmd_wait <= cmd_wait + 1;
  end

  a_cmd_wait_bound :
  assert property (@(posedge clk) disable iff (rst) cmd_wait <= CMD_MAX_WAIT);

  // configuration moves only while idle or by the reset itself, which after a one-cycle rst is
  // seen only at the next edge
  a_cfg_idle :
  assert property (@(posedge clk) disable iff (rst) !$stable(cfg) |-> !$past(busy) || $past(rst));

  // sticky bits and lines
  a_irq_line :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status & irq_enable));

  a_done_sets :
  assert property (@(posedge clk) disable iff (rst) ev_done |=> irq_status[0]);
  a_err_sets :
  assert property (@(posedge clk) disable iff (rst) ev_err |=> irq_status[1]);
  a_diag_sets :
  assert property (@(posedge clk) disable iff (rst) ev_diag |=> irq_status[2]);
  a_det_sets :
  assert property (@(posedge clk) disable iff (rst) ev_fault_det |=> fault_det);
  a_inf_sets :
  assert property (@(posedge clk) disable iff (rst) ev_fault_inf |=> fault_inf);

  a_det_sticky :
  assert property (@(posedge clk) disable iff (rst)
      fault_det && !(complete && pwrite && paddr == ADDR_FAULT && pstrb == 4'hF && pwdata[0])
      && !(net_commit && net_addr == ADDR_FAULT && net_wdata[0]) |=> fault_det);

  a_inf_sticky :
  assert property (@(posedge clk) disable iff (rst)
      fault_inf && !(complete && pwrite && paddr == ADDR_FAULT && pstrb == 4'hF && pwdata[1])
      && !(net_commit && net_addr == ADDR_FAULT && net_wdata[1]) |=> fault_inf);

  c_cmd_refused :
  cover property (@(posedge clk) disable iff (rst) cmd_done && cmd_refused);
  c_cfg_refused :
  cover property (@(posedge clk) disable iff (rst)
      complete && pwrite && paddr == ADDR_CFG_SESSION && pslverr);
  c_set_and_clear :
  cover property (@(posedge clk) disable iff (rst)
      ev_done && complete && pwrite && paddr == ADDR_IRQ_STATUS && pwdata[0]);

endmodule

bind wtn_acc wtn_acc_chk u_acc_chk (
    .clk            (clk),
    .rst            (rst),
    .rst_sys_n      (rst_sys_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .cfg            (ctrl.cfg),
    .cmd_valid      (ctrl.cmd_valid),
    .cmd            (ctrl.cmd),
    .cmd_done       (ctrl.cmd_done),
    .cmd_refused    (ctrl.cmd_refused),
    .busy           (ctrl.status.busy),
    .diag_pending   (ctrl.status.diag_pending),
    .ev_done        (ctrl.ev_done),
    .ev_err         (ctrl.ev_err),
    .ev_diag        (diag.ev_diag),
    .ev_fault_det   (ctrl.ev_fault_det),
    .ev_fault_inf   (ctrl.ev_fault_inf),
    .fault_det      (fault_det),
    .fault_inf      (fault_inf),
    .irq            (irq),
    .irq_status     (u_regs.irq_status),
    .irq_enable     (u_regs.irq_enable),
    .net_valid      (u_regs.net_valid),
    .net_write      (u_regs.net_write),
    .net_addr       (u_regs.net_addr),
    .net_wdata      (u_regs.net_wdata),
    .net_ready      (u_regs.net_ready),
    .net_started    (u_regs.net_started),
    .apb_cmd_request(u_regs.apb_cmd_request),
    .apb_cmd_grant  (u_regs.apb_cmd_grant),
    .net_cmd_request(u_regs.net_cmd_request),
    .net_cmd_grant  (u_regs.net_cmd_grant),
    .apb_commit     (u_regs.apb_commit),
    .net_commit     (u_regs.net_commit),
    .apb_diag_read  (u_regs.apb_diag_read),
    .net_diag_read  (u_regs.net_diag_read),
    .net_diag_waited(u_regs.net_diag_waited),
    .diag_strobe    (diag.read),
    .diag_word      (diag.read_word),
    .diag_data      (diag.read_data)
);
