module wtn_misr
  import wtn_pkg::*;
  import wtn_tables_pkg::*;
(
    input logic clk,
    input logic clk_n,
    input logic rst,
    input logic [NUM_CHAINS-1:0] dom_so,
    input logic [NUM_TP-1:0] dom_tp_obs,
    wtn_misr_if.misr misr_if,
    wtn_mask_if.misr mask_if,
    wtn_occ_if.misr occ_if,
    wtn_ctrl_if.misr ctrl_if,
    wtn_ctrl_if.cfg_rd cfg_if
);

  localparam int unsigned FANOUT = $size(SPACE_COMPACTOR, 2);
  localparam int unsigned OBS_FANOUT = $size(OBS_COMPACTOR, 2);
  localparam int unsigned GROUP_CHAINS = NUM_CHAINS / NUM_GROUPS;

  logic [NUM_CHAINS-1:0] fall_chains;
  logic [NUM_CHAINS-1:0] so_fall;
  logic [NUM_CHAINS-1:0] so_in;
  logic [NUM_CHAINS-1:0] so_reg;
  logic [LFSR_WIDTH-1:0] compacted;
  logic [NUM_TP-1:0] obs_sample;
  logic [NUM_TP-1:0] obs_reg;
  logic [NUM_TP-1:0] obs_data;
  logic first_unload;
  logic obs_take;
  logic obs_step;
  logic [LFSR_WIDTH-1:0] obs_compacted;
  logic [LFSR_WIDTH-1:0] obs_inputs;
  logic [LFSR_WIDTH-1:0] misr;
  logic [LFSR_WIDTH-1:0] feedback;
  logic [LFSR_WIDTH-1:0] misr_next;
  logic [LFSR_WIDTH-1:0] golden;
  logic [LFSR_WIDTH-1:0] snapshot;

  logic step_pending;
  logic boundary_pending;
  logic final_pending;
  logic interval_pending;
  logic final_check;
  logic interval_check;
  logic final_done;
  logic final_fail;
  logic interval_done;
  logic interval_fail;

  // chains of falling-phase groups
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      fall_chains[g*GROUP_CHAINS+:GROUP_CHAINS] = {GROUP_CHAINS{cfg_if.cfg.shift.phase[g]}};
    end
  end

  // falling-edge sample
  // A falling-phase group shifts on the falling edge half a period before the rising edge that
  // takes its unload, so its dom_so is sampled on that falling edge, before the shift changes it.
  always_ff @(posedge clk_n) begin
    if (rst) begin
      so_fall <= '0;
    end else begin
      so_fall <= dom_so & fall_chains;
    end
  end

  assign so_in = (dom_so & ~fall_chains) | (so_fall & fall_chains);

  // scan-out register
  // masked chains are cleared on the way in, so no X from them is ever stored
  always_ff @(posedge clk) begin
    if (rst) begin
      so_reg <= '0;
    end else if (misr_if.unload) begin
      so_reg <= so_in & ~mask_if.chain_mask;
    end
  end

  // space compactor
  always_comb begin
    compacted = '0;
    for (int i = 0; i < NUM_CHAINS; i++) begin
      for (int j = 0; j < FANOUT; j++) begin
        compacted[SPACE_COMPACTOR[i][j]] = compacted[SPACE_COMPACTOR[i][j]] ^ so_reg[i];
      end
    end
  end

  // observation register
  // Masked points are cleared by a plain and, so no value of theirs, x included, is stored.
  // A group keeps the sample of its last capture pulse, and a group without one stays 0.
  assign obs_sample = dom_tp_obs & ~mask_if.obs_mask;

  always_ff @(posedge clk) begin
    if (rst || misr_if.load) begin
      first_unload <= 1'b1;
    end else if (misr_if.unload) begin
      first_unload <= misr_if.pattern_last;
    end
  end

  assign obs_take = misr_if.unload && first_unload;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_obs
    always_ff @(posedge clk) begin
      if (rst || misr_if.load) begin
        obs_reg[g*TP_PER_GROUP+:TP_PER_GROUP] <= '0;
      end else if (occ_if.capture_pulse[g]) begin
        obs_reg[g*TP_PER_GROUP+:TP_PER_GROUP] <= obs_sample[g*TP_PER_GROUP+:TP_PER_GROUP];
      end else if (obs_take) begin
        obs_reg[g*TP_PER_GROUP+:TP_PER_GROUP] <= '0;
      end
    end
  end

  // register of the last window, taken with the window's first unload
  always_ff @(posedge clk) begin
    if (rst || misr_if.load) begin
      obs_data <= '0;
      obs_step <= 1'b0;
    end else begin
      obs_step <= obs_take;
      if (obs_take) obs_data <= obs_reg;
    end
  end

  // observation compactor
  always_comb begin
    obs_compacted = '0;
    for (int p = 0; p < NUM_TP; p++) begin
      for (int j = 0; j < OBS_FANOUT; j++) begin
        obs_compacted[OBS_COMPACTOR[p][j]] = obs_compacted[OBS_COMPACTOR[p][j]] ^ obs_data[p];
      end
    end
  end

  assign obs_inputs = obs_compacted & {LFSR_WIDTH{obs_step}};

  // misr step
  assign feedback  = misr[LFSR_WIDTH-1] ? MISR_POLY : '0;
  assign misr_next = {misr[LFSR_WIDTH-2:0], 1'b0} ^ feedback ^ compacted ^ obs_inputs;

  // strobe pipeline
  always_ff @(posedge clk) begin
    if (rst) begin
      step_pending     <= 1'b0;
      boundary_pending <= 1'b0;
      final_pending    <= 1'b0;
      interval_pending <= 1'b0;
      final_check      <= 1'b0;
      interval_check   <= 1'b0;
    end else begin
      step_pending     <= misr_if.unload;
      boundary_pending <= misr_if.unload && (misr_if.interval_last || misr_if.slice_last);
      final_pending    <= misr_if.unload && misr_if.slice_last;
      interval_pending <= misr_if.unload && misr_if.interval_last && misr_if.interval_compare;
      final_check      <= final_pending;
      interval_check   <= interval_pending;
    end
  end

  // signature register
  always_ff @(posedge clk) begin
    if (rst) begin
      misr   <= '0;
      golden <= '0;
    end else if (misr_if.load) begin
      misr   <= '0;
      golden <= misr_if.golden;
    end else if (step_pending) begin
      misr <= misr_next;
    end
  end

  // interval snapshot
  always_ff @(posedge clk) begin
    if (rst) begin
      snapshot <= '0;
    end else if (boundary_pending) begin
      snapshot <= misr_next;
    end
  end

  // compares
  always_ff @(posedge clk) begin
    if (rst) begin
      final_done    <= 1'b0;
      final_fail    <= 1'b0;
      interval_done <= 1'b0;
      interval_fail <= 1'b0;
    end else begin
      final_done    <= final_check;
      final_fail    <= final_check && (snapshot != golden);
      interval_done <= interval_check;
      interval_fail <= interval_check && (snapshot != misr_if.interval_sig);
    end
  end

  assign misr_if.final_done    = final_done;
  assign misr_if.final_fail    = final_fail;
  assign misr_if.interval_done = interval_done;
  assign misr_if.interval_fail = interval_fail;
  assign misr_if.signature     = misr;
  assign ctrl_if.misr_value    = misr;

  // capture buffer feed, the word of every misr step
  assign misr_if.capture_valid = step_pending;
  assign misr_if.capture_data  = so_reg;
  assign misr_if.obs_data      = obs_data;

  // the diagnosis unit selects the interval unloads itself
  // verilator lint_off UNUSEDSIGNAL
  logic capture_unused;
  assign capture_unused = misr_if.interval_unload;
  // verilator lint_on UNUSEDSIGNAL

endmodule
