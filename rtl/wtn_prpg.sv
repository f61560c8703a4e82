module wtn_prpg
  import wtn_pkg::*;
  import wtn_tables_pkg::*;
(
    input logic clk,
    input logic rst,
    wtn_prpg_if.prpg prpg_if
);

  logic [LFSR_WIDTH-1:0] state;
  logic [LFSR_WIDTH-1:0] source;
  logic [NUM_CHAINS-1:0] scan_in;

  function automatic logic [LFSR_WIDTH-1:0] step(input logic [LFSR_WIDTH-1:0] current);
    return {current[LFSR_WIDTH-2:0], ^(current & PRPG_TAPS)};
  endfunction

  function automatic logic [NUM_CHAINS-1:0] phase_shift(input logic [LFSR_WIDTH-1:0] current);
    logic [NUM_CHAINS-1:0] chains;
    for (int i = 0; i < NUM_CHAINS; i++) begin
      chains[i] = current[PRPG_SHIFTER[i][0]] ^ current[PRPG_SHIFTER[i][1]]
          ^ current[PRPG_SHIFTER[i][2]];
    end
    return chains;
  endfunction

  // a slice load primes the scan-in stage from the seed itself
  assign source = prpg_if.load ? prpg_if.seed : state;

  always_ff @(posedge clk) begin
    if (rst) begin
      state   <= '0;
      scan_in <= '0;
    end else if (prpg_if.load || prpg_if.shift) begin
      state   <= step(source);
      scan_in <= phase_shift(source);
    end
  end

  assign prpg_if.scan_in = scan_in;
  assign prpg_if.state   = state;

endmodule
