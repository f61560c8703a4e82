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

    wtn_ctrl_if.acc ctrl,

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

endmodule
