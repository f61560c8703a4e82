module wtn_ram_1p #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef WTN_IHP_MACROS
  // arrays above the flow's memory limit go to macros
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // RM_IHPSG13_1P_256x64 tiles, columns side by side and rows selected by the upper address bits
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = 8;
    localparam int unsigned MACRO_DEPTH = 1 << MACRO_ADDR_W;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [PADDED_WIDTH-1:0] wdata_padded;
    logic [ROWS-1:0][PADDED_WIDTH-1:0] rdata_row;
    // verilator lint_off UNUSEDSIGNAL
    // the padding columns of the last macro are never read
    logic [PADDED_WIDTH-1:0] rdata_selected;
    // verilator lint_on UNUSEDSIGNAL
    logic [ROWS-1:0] row_enable;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_read;
    logic [MACRO_ADDR_W-1:0] macro_addr;

    assign wdata_padded = PADDED_WIDTH'(wdata);

    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_row
      assign row = '0;
      assign macro_addr = MACRO_ADDR_W'(addr);
    end

    // row of the last read, for the output select
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_read <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row_macros
      assign row_enable[r] = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
            .A_CLK(clk),
            .A_MEN(row_enable[r]),
            .A_WEN(we),
            .A_REN(~we),
            .A_ADDR(macro_addr),
            .A_DIN(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_DLY(1'b1),
            .A_DOUT(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BM({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK(1'b0),
            .A_BIST_EN(1'b0),
            .A_BIST_MEN(1'b0),
            .A_BIST_WEN(1'b0),
            .A_BIST_REN(1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN('0),
            .A_BIST_BM('0)
        );
      end
    end

    assign rdata_selected = rdata_row[row_read];
    assign rdata = rdata_selected[WIDTH-1:0];

  end else begin : g_behavioural

    logic [WIDTH-1:0] memory[DEPTH];

    // write leaves rdata unchanged, as the macro does with its read enable low
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          memory[addr] <= wdata;
        end else begin
          rdata <= memory[addr];
        end
      end
    end

  end

endmodule
