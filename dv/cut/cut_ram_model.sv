module cut_ram_model #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 4
) (
    input  logic                     clk,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [        WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] array_q[DEPTH];

  always_ff @(posedge clk) begin
    if (write) array_q[write_addr] <= write_data;
  end

  assign read_data = array_q[read_addr];

endmodule
