module wtn_tb_apb_master (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  // idle gap drawn per transfer, 0 = back to back
  int unsigned max_gap = 3;
  logic [31:0] gap_state = 32'h1;
  longint unsigned edge_count = 0;

  // edge number of the last completion and of the last setup
  longint unsigned done_edge;
  longint unsigned setup_edge;
  realtime done_time = -1.0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  always @(posedge clk) edge_count <= edge_count + 1;

  function automatic void seed(int unsigned value, int unsigned gap);
    gap_state = value;
    max_gap = gap;
  endfunction

  // one process owns the bus; callers post a request and wait for its answer
  bit request;
  bit request_write;
  logic [11:0] request_addr;
  logic [31:0] request_data;
  logic [3:0] request_strb;
  int request_gap;
  logic [31:0] answer_data;
  logic answer_error;

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, input int gap, output logic [31:0] rdata,
                          output logic error);
    while (request) @(negedge clk);
    request_write = write;
    request_addr = addr;
    request_data = data;
    request_strb = strb;
    request_gap = gap;
    request = 1;
    wait (!request);
    rdata = answer_data;
    error = answer_error;
  endtask

  // controls change at the falling edge, clear of the rising edge that samples them
  initial begin
    int unsigned idle;
    bit back_to_back;
    back_to_back = 0;
    forever begin
      if (!request) begin
        psel = 1'b0;
        penable = 1'b0;
        wait (request);
      end
      if (request_gap >= 0) idle = request_gap;
      else if (request_gap == -2) idle = 0;
      else idle = max_gap == 0 ? 0 : wtn_tb_pkg::xorshift(gap_state) % (max_gap + 1);

      // gap -2 starts in the current cycle, gap 0 straight after a completion is back to back
      if (request_gap != -2 && !(back_to_back && idle == 0)) begin
        psel = 1'b0;
        penable = 1'b0;
        @(posedge clk);
        repeat (idle) @(posedge clk);
        @(negedge clk);
      end
      psel = 1'b1;
      penable = 1'b0;
      pwrite = request_write;
      paddr = request_addr;
      pwdata = request_write ? request_data : 32'(wtn_tb_pkg::xorshift(gap_state));
      pstrb = request_write ? request_strb : 4'h0;
      pprot = 3'(wtn_tb_pkg::xorshift(gap_state));
      @(posedge clk);
      setup_edge = edge_count + 1;
      @(negedge clk);
      penable = 1'b1;
      do @(posedge clk); while (!pready);
      done_edge = edge_count + 1;
      done_time = $realtime;
      answer_data = prdata;
      answer_error = pslverr;
      request = 0;
      @(negedge clk);
      back_to_back = request;
    end
  end

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic error);
    logic [31:0] unused;
    transfer(1'b1, addr, data, 4'hF, -1, unused, error);
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                            output logic error);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, -1, unused, error);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic error);
    transfer(1'b0, addr, '0, 4'h0, -1, data, error);
  endtask

endmodule
