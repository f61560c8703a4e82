module cut_ram
  import cut_pkg::*;
(
    input  logic                       clk,
    input  logic                       test_mode,
    input  logic                       bypass,
    input  logic                       write,
    input  logic [COEF_ADDR_WIDTH-1:0] write_addr,
    input  logic [   WEIGHT_WIDTH-1:0] write_data,
    input  logic [COEF_ADDR_WIDTH-1:0] read_addr,
    output logic [   WEIGHT_WIDTH-1:0] read_data,
    input  logic [   WEIGHT_WIDTH-1:0] unknown_data
`ifdef WTN_TB_MEM
    ,
    input  logic                       scan_en,
    input  logic                       mb_sel,
    input  logic [               11:0] mb_addr,
    input  logic [               31:0] mb_wdata,
    input  logic                       mb_we,
    input  logic                       mb_re,
    output logic [               31:0] mb_rdata
`endif
);

  logic [WEIGHT_WIDTH-1:0] array_data;

  // The collar, its test-bus ports and its fault hooks exist only in the testbench, whose memory
  // model takes the array's place when WTN_TB_MEM is defined. Synthesis and the other flows keep
  // the bare array, so the netlist that kyupy simulates has no collar. Memory BIST cannot change a
  // signature either way, because bypass and test mode never read the array.
`ifdef WTN_TB_MEM
  wtn_tb_mem #(
      .WORDS  (COEF_DEPTH),
      .WIDTH  (WEIGHT_WIDTH),
      .LATENCY(1)
  ) u_array (
      .clk     (clk),
      .scan_en (scan_en),
      .mb_sel  (mb_sel),
      .mb_addr (mb_addr),
      .mb_wdata(mb_wdata),
      .mb_we   (mb_we),
      .mb_re   (mb_re),
      .mb_rdata(mb_rdata),
      .fn_we   (write),
      .fn_waddr(12'(write_addr)),
      .fn_wdata(write_data),
      .fn_raddr(12'(read_addr)),
      .fn_rdata(array_data)
  );
`else
  cut_ram_model #(
      .DEPTH(COEF_DEPTH),
      .WIDTH(WEIGHT_WIDTH)
  ) u_array (
      .clk       (clk),
      .write     (write),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_addr (read_addr),
      .read_data (array_data)
  );
`endif

  // The array is not initialized and is written with shift data during test,
  // so its test-mode read data is taken from unknown_data, which the testbench
  // drives from its seed. Bypass returns the write data instead.
  always_comb begin
    if (bypass) read_data = write_data;
    else if (test_mode) read_data = unknown_data;
    else read_data = array_data;
  end

endmodule
