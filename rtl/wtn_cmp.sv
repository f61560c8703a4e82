module wtn_cmp
  import wtn_pkg::*;
#(
    parameter int unsigned MASK_INDEX_W = $clog2(MASK_LOAD_CYCLES)
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    mask_load,
    input  logic [MASK_INDEX_W-1:0] mask_index,
    input  logic [ATE_CHANNELS-1:0] ate_si,
    input  logic [  NUM_CHAINS-1:0] ate_mask,
    input  logic                    unload,
    input  logic [  NUM_CHAINS-1:0] dom_so,
    output logic [ATE_CHANNELS-1:0] ate_so
);

  // bits [31:26] are loaded but carry nothing
  // verilator lint_off UNUSEDSIGNAL
  ate_mask_word_t mask_word;
  // verilator lint_on UNUSEDSIGNAL
  logic apply;
  logic [NUM_CHAINS-1:0] listed;
  logic [NUM_CHAINS-1:0] first;
  logic [NUM_CHAINS-1:0] pattern_mask;
  logic [NUM_CHAINS-1:0] observe;
  logic [ATE_CHANNELS-1:0] compacted;

  // mask word, one byte per mask-load cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      mask_word <= '0;
      apply <= 1'b0;
    end else begin
      if (mask_load) begin
        mask_word[ATE_CHANNELS*mask_index+:ATE_CHANNELS] <= ate_si;
      end
      apply <= mask_load && mask_index == MASK_INDEX_W'(MASK_LOAD_CYCLES - 1);
    end
  end

  // pattern mask decode
  always_comb begin
    for (int i = 0; i < NUM_CHAINS; i++) begin
      first[i]  = mask_word.chain[0] == 8'(i);
      listed[i] = 1'b0;
      for (int n = 0; n < MASK_LIST_LEN; n++) begin
        listed[i] = listed[i] | (mask_word.chain[n] == 8'(i));
      end
    end
    case (mask_word.mode)
      ATE_MASK_LISTED: pattern_mask = listed;
      ATE_MASK_OBSERVE_FIRST: pattern_mask = ~first;
      default: pattern_mask = '0;
    endcase
  end

  // ate_mask is quasi-static: register writes are refused while a session runs
  always_ff @(posedge clk) begin
    if (rst) begin
      observe <= '0;
    end else if (apply) begin
      observe <= ~ate_mask & ~pattern_mask;
    end
  end

  // chain i goes to channel i mod 8
  always_comb begin
    compacted = '0;
    for (int i = 0; i < NUM_CHAINS; i++) begin
      compacted[i%ATE_CHANNELS] = compacted[i%ATE_CHANNELS] ^ (dom_so[i] & observe[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ate_so <= '0;
    end else begin
      ate_so <= unload ? compacted : '0;
    end
  end

endmodule
