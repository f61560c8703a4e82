module wtn_mask_inv_chk
  import wtn_pkg::*;
  import wtn_tables_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
    input logic                  unload,
    input logic                  pattern_last,
    input logic                  load,
    input logic                  capture_valid,
    input logic [NUM_CHAINS-1:0] capture_data,
    input logic [NUM_CHAINS-1:0] chain_mask,
    input logic [NUM_TP-1:0]     obs_data,
    input logic [LFSR_WIDTH-1:0] signature
);

  localparam int unsigned FANOUT = $size(SPACE_COMPACTOR, 2);
  localparam int unsigned OBS_FANOUT = $size(OBS_COMPACTOR, 2);

  logic [LFSR_WIDTH-1:0] compacted;
  logic [LFSR_WIDTH-1:0] observed;
  logic [LFSR_WIDTH-1:0] signature_next;
  logic window_start;
  logic first_step;

  // the first unload of a window also takes the observation register
  always_ff @(posedge clk) begin
    if (rst || load) window_start <= 1'b1;
    else if (unload) window_start <= pattern_last;
  end

  always_ff @(posedge clk) begin
    if (rst) first_step <= 1'b0;
    else first_step <= unload && window_start && !load;
  end

  // reference step from the capture feed and the space compactor table
  always_comb begin
    compacted = '0;
    for (int i = 0; i < NUM_CHAINS; i++) begin
      for (int j = 0; j < FANOUT; j++) begin
        compacted[SPACE_COMPACTOR[i][j]] = compacted[SPACE_COMPACTOR[i][j]] ^ capture_data[i];
      end
    end
    observed = '0;
    for (int p = 0; p < NUM_TP; p++) begin
      for (int j = 0; j < OBS_FANOUT; j++) begin
        observed[OBS_COMPACTOR[p][j]] = observed[OBS_COMPACTOR[p][j]] ^ obs_data[p];
      end
    end
    signature_next = {signature[LFSR_WIDTH-2:0], 1'b0} ^ (signature[LFSR_WIDTH-1] ? MISR_POLY : '0)
        ^ compacted ^ (first_step ? observed : '0);
  end

  // the feed holds no bit of a chain masked at its unload
  a_feed_masked :
  assert property (@(posedge clk) disable iff (rst) unload |=> (capture_data & $past(
      chain_mask
  )) == '0);

  // the signature takes nothing but the feed and, at a window's first step, the observation register
  a_step_from_feed :
  assert property (@(posedge clk) disable iff (rst) (capture_valid && !load) |=> signature == $past(
      signature_next
  ));

endmodule

bind wtn_misr wtn_mask_inv_chk u_mask_inv_chk (
    .clk(clk),
    .rst(rst),
    .unload(misr_if.unload),
    .pattern_last(misr_if.pattern_last),
    .load(misr_if.load),
    .capture_valid(misr_if.capture_valid),
    .capture_data(misr_if.capture_data),
    .chain_mask(mask_if.chain_mask),
    .obs_data(misr_if.obs_data),
    .signature(misr_if.signature)
);
