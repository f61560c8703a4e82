module wtn_prpg
  import wtn_pkg::*;
  import wtn_tables_pkg::*;
(
    // clock mux output, ahead of the group gates
    input logic clk,
    input logic rst,
    wtn_prpg_if.prpg prpg_if
);

  logic [LFSR_WIDTH-1:0] state;
  logic [LFSR_WIDTH-1:0] source;
  logic [LFSR_WIDTH-1:0] inject;
  logic [NUM_CHAINS-1:0] scan_in;

  logic sys_side;
  logic tst_side;
  logic lbist_on;
  logic ate_on;
  logic reset_now;
  logic load_now;
  logic shift_now;
  logic clear_now;
  logic step_now;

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

  // Each side's controls pass only while the mux drives this clock from that side, so a
  // control left standing on the stopped side never moves the generator. Both gates come from
  // the mux's own enables, which hold still while the other clock runs.
  assign sys_side = prpg_if.sys_open & ~prpg_if.tst_open;
  assign tst_side = prpg_if.tst_open & ~prpg_if.sys_open;
  assign lbist_on = sys_side & ~prpg_if.ate_session;
  assign ate_on   = tst_side & prpg_if.ate_session;

  assign reset_now = rst & sys_side;
  assign load_now  = lbist_on & prpg_if.load;
  assign shift_now = lbist_on & prpg_if.shift;
  assign clear_now = ate_on & prpg_if.ate_clear;
  assign step_now  = ate_on & prpg_if.ate_step;

  // a slice load primes the scan-in stage from the seed itself
  assign source = load_now ? prpg_if.seed : state;
  assign inject = step_now ? prpg_if.ate_inject : '0;

  always_ff @(posedge clk) begin
    if (reset_now || clear_now) begin
      state   <= '0;
      scan_in <= '0;
    end else if (load_now || shift_now || step_now) begin
      state   <= step(source) ^ inject;
      scan_in <= phase_shift(source);
    end
  end

  assign prpg_if.scan_in = scan_in;
  assign prpg_if.state   = state;

endmodule
