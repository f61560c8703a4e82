module wtn_sib
  import wtn_pkg::*;
(
    input logic tck,
    input logic trst_n,
    // Test-Logic-Reset
    input logic clear,

    input logic select,
    input logic capture,
    input logic shift,
    input logic update,

    input  logic scan_in,
    output logic scan_out,

    output logic     open,
    input  segment_t capture_word,
    output segment_t word
);

  logic sib;

  // The segment sits between scan_in and the SIB bit and shifts only while the SIB is open.
  // trst_n clears both without tck, because the segment word feeds the system domain.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      sib  <= 1'b0;
      open <= 1'b0;
      word <= '0;
    end else if (clear) begin
      sib  <= 1'b0;
      open <= 1'b0;
      word <= '0;
    end else if (select) begin
      if (capture) begin
        sib <= open;
        if (open) begin
          word <= capture_word;
        end
      end else if (shift) begin
        if (open) begin
          word <= {scan_in, word[SEGMENT_W-1:1]};
          sib  <= word[0];
        end else begin
          sib <= scan_in;
        end
      end else if (update) begin
        open <= sib;
      end
    end
  end

  assign scan_out = sib;

endmodule
