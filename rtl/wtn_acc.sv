module wtn_acc
  import wtn_pkg::*;
#(
    localparam int unsigned DATA_W = 32,
    localparam int unsigned STRB_W = DATA_W / 8
) (
    input logic clk,
    input logic rst,
    input logic rst_sys_n,

    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  apb_addr_t              paddr,
    input  logic      [DATA_W-1:0] pwdata,
    input  logic      [STRB_W-1:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // protection attributes are accepted and ignored
    input  logic      [       2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic      [DATA_W-1:0] prdata,
    output logic                   pready,
    output logic                   pslverr,

    // jtag
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    wtn_ctrl_if.acc ctrl,
    wtn_diag_if.acc diag,

    output logic fault_det,
    output logic fault_inf,
    output logic irq
);

  logic access_valid;
  logic access_ready;
  logic access_error;
  logic [DATA_W-1:0] access_rdata;
  logic bus_in_reset;
  logic reset_pending;
  logic net_valid;
  logic net_write;
  apb_addr_t net_addr;
  logic [DATA_W-1:0] net_wdata;
  logic net_ready;
  logic [DATA_W-1:0] net_rdata;
  logic net_error;
  logic ate_request;
  comp_cfg_t ate_cfg;
  logic jtag_reset;

  // bus reset
  // rst follows rst_sys_n only through the synchronizer stages, and after a one-cycle reset
  // it rises only after rst_sys_n is high again. A flop set by the raw port keeps the bus
  // stalled from rst_sys_n falling until rst has taken over.
  always_ff @(posedge clk or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      reset_pending <= 1'b1;
    end else begin
      reset_pending <= 1'b0;
    end
  end

  assign bus_in_reset = rst || reset_pending || !rst_sys_n;

  // apb access phase as a register access
  assign access_valid = psel && penable && !rst && !reset_pending;

  wtn_acc_regs u_regs (
      .clk         (clk),
      .rst         (rst),
      .access_valid(access_valid),
      .access_write(pwrite),
      .access_addr (paddr),
      .access_wdata(pwdata),
      .access_strb (pstrb),
      .access_ready(access_ready),
      .access_rdata(access_rdata),
      .access_error(access_error),
      .net_valid   (net_valid),
      .net_write   (net_write),
      .net_addr    (net_addr),
      .net_wdata   (net_wdata),
      .net_ready   (net_ready),
      .net_rdata   (net_rdata),
      .net_error   (net_error),
      .ate_request (ate_request),
      .ate_cfg     (ate_cfg),
      .jtag_reset  (jtag_reset),
      .ctrl        (ctrl),
      .diag        (diag),
      .fault_det   (fault_det),
      .fault_inf   (fault_inf),
      .irq         (irq)
  );

  assign pready  = access_ready && !bus_in_reset;
  assign pslverr = access_valid && pready && access_error;
  assign prdata  = access_rdata;

  // tap
  // tap_reset is set asynchronously by trst_n and released on a tck edge, so it serves as the
  // asynchronous reset of the COMP_CFG handshake and of the jtag reset synchronizer, and as the
  // synchronous reset of the tck side
  // verilator lint_off SYNCASYNCNET
  logic tap_reset;
  // verilator lint_on SYNCASYNCNET
  logic cfg_valid;
  comp_cfg_t cfg_word;
  logic cfg_ready;
  comp_status_t comp_status_tck;
  logic net_select;
  logic net_capture;
  logic net_shift;
  logic net_update;
  logic net_tdo;

  wtn_tap u_tap (
      .tck        (tck),
      .trst_n     (trst_n),
      .tms        (tms),
      .tdi        (tdi),
      .tdo        (tdo),
      .tdo_en     (tdo_en),
      .tap_reset  (tap_reset),
      .cfg_valid  (cfg_valid),
      .cfg_word   (cfg_word),
      .cfg_ready  (cfg_ready),
      .comp_status(comp_status_tck),
      .net_select (net_select),
      .net_capture(net_capture),
      .net_shift  (net_shift),
      .net_update (net_update),
      .net_tdo    (net_tdo)
  );

  // register network
  wtn_net u_net (
      .tck       (tck),
      .trst_n    (trst_n),
      .tap_reset (tap_reset),
      .select    (net_select),
      .capture   (net_capture),
      .shift     (net_shift),
      .update    (net_update),
      .tdi       (tdi),
      .tdo       (net_tdo),
      .clk       (clk),
      .rst       (rst),
      .jtag_reset(jtag_reset),
      .net_valid (net_valid),
      .net_write (net_write),
      .net_addr  (net_addr),
      .net_wdata (net_wdata),
      .net_ready (net_ready),
      .net_rdata (net_rdata),
      .net_error (net_error)
  );

  // jtag reset into the system domain
  // A trst_n pulse can reset the tap and be gone before the next clk_sys edge, so the
  // synchronizer catches it asynchronously and releases it on clk_sys edges.
  logic tap_reset_n;

  assign tap_reset_n = ~tap_reset;

  wtn_rst_sync #(
      .STAGES(2),
      .CATCH_PULSES(1'b1)
  ) u_jtag_reset_sync (
      .clk     (clk),
      .rst_n_in(tap_reset_n),
      .rst     (jtag_reset)
  );

  // COMP_CFG updates into the system domain
  wtn_sync_handshake #(
      .WIDTH($bits(comp_cfg_t)),
      .SRC_ASYNC_RESET(1'b1)
  ) u_cfg_handshake (
      .src_clk         (tck),
      .src_rst         (tap_reset),
      .src_valid       (cfg_valid),
      .src_data        (cfg_word),
      .src_ready       (cfg_ready),
      .dst_clk         (clk),
      .dst_rst         (rst),
      .src_in_reset_dst(jtag_reset),
      .dst_valid       (ate_request),
      .dst_data        (ate_cfg)
  );

  // COMP_STATUS into the tck domain
  // A fresh copy is offered whenever the handshake is idle, so every word that reaches tck is
  // whole and a change is seen within two round trips. The jtag reset also resets the source,
  // because a word held across it would reach tck after it as a stale copy.
  logic status_src_rst;

  assign status_src_rst = rst || jtag_reset;

  // verilator lint_off UNUSEDSIGNAL
  // the status copy is refreshed continuously, so its strobes are not needed
  logic status_ready;
  logic status_valid;
  // verilator lint_on UNUSEDSIGNAL

  wtn_sync_handshake #(
      .WIDTH($bits(comp_status_t)),
      .DST_CLOCK_STOPS(1'b1),
      .SRC_ASYNC_RESET(1'b0)
  ) u_status_handshake (
      .src_clk         (clk),
      .src_rst         (status_src_rst),
      .src_valid       (1'b1),
      .src_data        (ctrl.comp_status),
      .src_ready       (status_ready),
      .dst_clk         (tck),
      .dst_rst         (tap_reset),
      .src_in_reset_dst(1'b0),
      .dst_valid       (status_valid),
      .dst_data        (comp_status_tck)
  );

endmodule
