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

  // apb access phase as a register access
  assign access_valid = psel && penable && !rst;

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
      .ctrl        (ctrl),
      .diag        (diag),
      .fault_det   (fault_det),
      .fault_inf   (fault_inf),
      .irq         (irq)
  );

  // rst only follows rst_sys_n through the synchronizer stages, so the raw
  // port also holds pready low to keep the bus stalled in that gap
  assign bus_in_reset = rst || !rst_sys_n;

  assign pready = access_ready && !bus_in_reset;
  assign pslverr = access_valid && pready && access_error;
  assign prdata = access_rdata;

  // tap: placeholder until the tap is built
  assign tdo = 1'b0;
  assign tdo_en = 1'b0;
  assign ctrl.ate_request = 1'b0;
  assign ctrl.ate_cfg = '0;
  assign ctrl.jtag_reset = 1'b0;
  // verilator lint_off UNUSEDSIGNAL
  logic tap_unused;
  assign tap_unused = ^{tck, trst_n, tms, tdi, ctrl.comp_status, ctrl.ate_ended};
  // verilator lint_on UNUSEDSIGNAL

endmodule
