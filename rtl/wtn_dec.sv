module wtn_dec
  import wtn_pkg::*;
  import wtn_tables_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    clear,
    input  logic                    step,
    input  logic [ATE_CHANNELS-1:0] ate_si,
    output logic [  NUM_CHAINS-1:0] scan_in
);

  localparam int unsigned INJECT_SPACING = LFSR_WIDTH / ATE_CHANNELS;

  logic [LFSR_WIDTH-1:0] state;
  logic [LFSR_WIDTH-1:0] inject;

  // channel k enters at stage 8k
  always_comb begin
    inject = '0;
    for (int k = 0; k < ATE_CHANNELS; k++) begin
      inject[INJECT_SPACING*k] = ate_si[k];
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      state <= '0;
    end else if (step) begin
      state <= {state[LFSR_WIDTH-2:0], ^(state & PRPG_TAPS)} ^ inject;
    end
  end

  // phase shifter
  always_comb begin
    for (int i = 0; i < NUM_CHAINS; i++) begin
      scan_in[i] = state[DEC_SHIFTER[i][0]] ^ state[DEC_SHIFTER[i][1]] ^ state[DEC_SHIFTER[i][2]];
    end
  end

endmodule
