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
);

  logic [WEIGHT_WIDTH-1:0] array_data;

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

  // The array is not initialized and is written with shift data during test,
  // so its test-mode read data is taken from unknown_data, which the testbench
  // drives from its seed. Bypass returns the write data instead.
  always_comb begin
    if (bypass) read_data = write_data;
    else if (test_mode) read_data = unknown_data;
    else read_data = array_data;
  end

endmodule
