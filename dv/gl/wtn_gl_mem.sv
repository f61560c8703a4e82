module wtn_gl_mem #(
    parameter int unsigned WORDS   = 64,
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned LATENCY = 1
) (
    input  logic        clk,
    input  logic        mb_sel,
    input  logic [11:0] mb_addr,
    input  logic [31:0] mb_wdata,
    input  logic        mb_we,
    input  logic        mb_re,
    output logic [31:0] mb_rdata
);

  // The memory test side of the top-level testbench's wtn_tb_mem, in a form that Icarus reads: no
  // functional port, and a single stuck-at cell as the only fault.
  localparam int unsigned ADDRESS_BITS = WORDS > 1 ? $clog2(WORDS) : 0;
  localparam int unsigned ROWS = 1 << ADDRESS_BITS;

  logic [WIDTH-1:0] cells[ROWS];
  logic [WIDTH-1:0] stage0 = '0;
  logic [WIDTH-1:0] stage1 = '0;
  logic [WIDTH-1:0] port = '0;

  bit stuck = 1'b0;
  int unsigned stuck_row = 0;
  int unsigned stuck_bit = 0;
  logic stuck_value = 1'b0;

  // select counts of the last recording
  bit recording = 1'b0;
  int unsigned edges = 0;
  int unsigned reads = 0;
  int unsigned writes = 0;

  function automatic void fill(input logic [31:0] word);
    for (int row = 0; row < int'(ROWS); row++) cells[row] = word[WIDTH-1:0];
    if (stuck) cells[stuck_row][stuck_bit] = stuck_value;
  endfunction

  function automatic void set_stuck(input bit enable, input int unsigned row, input int unsigned bit_index,
                                    input logic value);
    stuck = enable;
    stuck_row = row;
    stuck_bit = bit_index;
    stuck_value = value;
    if (stuck) cells[stuck_row][stuck_bit] = stuck_value;
  endfunction

  function automatic void record(input bit enable);
    if (enable) begin
      edges  = 0;
      reads  = 0;
      writes = 0;
    end
    recording = enable;
  endfunction

  function automatic int unsigned row_of(input logic [11:0] address);
    return int'(address) & (ROWS - 1);
  endfunction

  // the data of a read at edge k is at the port from edge k + LATENCY - 1 on
  always @(posedge clk) begin
    if (mb_sel === 1'b1) begin
      if (recording) begin
        edges++;
        if (mb_re) reads++;
        if (mb_we) writes++;
      end
      if (LATENCY == 2) stage1 = stage0;
      if (mb_re) stage0 = cells[row_of(mb_addr)];
      if (mb_we) begin
        cells[row_of(mb_addr)] = mb_wdata[WIDTH-1:0];
        if (stuck) cells[stuck_row][stuck_bit] = stuck_value;
      end
    end else if (LATENCY == 2) begin
      stage1 = stage0;
    end
    port <= LATENCY == 2 ? stage1 : stage0;
  end

  assign mb_rdata = 32'(port);

  initial fill('0);

endmodule
