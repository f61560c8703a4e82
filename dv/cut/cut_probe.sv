module cut_probe #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             scan_en,
    input  logic [WIDTH-1:0] scan_d,
    output logic [WIDTH-1:0] scan_q,
    input  logic [WIDTH-1:0] probe
);

  // Samples an unsynchronized source on every edge and feeds nothing but
  // the chain. It has no reset because its value is unknown in any case.
  always_ff @(posedge clk) begin
    if (scan_en) scan_q <= scan_d;
    else scan_q <= probe;
  end

endmodule
