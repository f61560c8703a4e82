module wtn_misr_chk
  import wtn_pkg::*;
  import wtn_tables_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic load,
    input logic [LFSR_WIDTH-1:0] golden,
    input logic unload,
    input logic pattern_last,
    input logic interval_last,
    input logic slice_last,
    input logic interval_compare,
    input logic [LFSR_WIDTH-1:0] interval_sig,
    input logic [NUM_CHAINS-1:0] chain_mask,
    input logic [NUM_CHAINS-1:0] dom_so,
    input logic [NUM_GROUPS-1:0] phase,
    input logic [NUM_CHAINS-1:0] so_reg,
    input logic final_done,
    input logic final_fail,
    input logic interval_done,
    input logic interval_fail,
    input logic [LFSR_WIDTH-1:0] signature,
    input logic [LFSR_WIDTH-1:0] snapshot,
    input logic [LFSR_WIDTH-1:0] misr_value,
    input logic capture_valid,
    input logic [NUM_CHAINS-1:0] capture_data,
    input logic [NUM_GROUPS-1:0] capture_pulse,
    input logic [NUM_TP-1:0] dom_tp_obs,
    input logic [NUM_TP-1:0] obs_mask,
    input logic [NUM_TP-1:0] obs_reg,
    input logic [NUM_TP-1:0] obs_data,
    input logic [LFSR_WIDTH-1:0] obs_inputs
);

  localparam int unsigned GROUP_CHAINS = NUM_CHAINS / NUM_GROUPS;

  logic [LFSR_WIDTH-1:0] golden_loaded;
  logic boundary;
  logic interval_strobe;
  logic [NUM_CHAINS-1:0] falling;
  logic [NUM_CHAINS-1:0] so_at_fall;
  logic window_first;
  logic first_step;
  logic [NUM_TP-1:0] pulse_points;
  logic [LFSR_WIDTH-1:0] step_inputs;
  logic [LFSR_WIDTH-1:0] signature_next;

  // chain i belongs to group i / 40
  always_comb begin
    for (int i = 0; i < NUM_CHAINS; i++) falling[i] = phase[i/GROUP_CHAINS];
  end

  // dom_so as the falling edge before each rising edge sees it
  always_ff @(negedge clk) begin
    so_at_fall <= dom_so;
  end

  // golden as last loaded, kept apart from the design register
  always_ff @(posedge clk) begin
    if (rst) begin
      golden_loaded <= '0;
    end else if (load) begin
      golden_loaded <= golden;
    end
  end

  // first unload of each window, counted apart from the design
  always_ff @(posedge clk) begin
    if (rst || load) begin
      window_first <= 1'b1;
      first_step <= 1'b0;
    end else begin
      if (unload) window_first <= pattern_last;
      first_step <= unload && window_first;
    end
  end

  // points of the groups that take a capture pulse at this edge
  always_comb begin
    for (int k = 0; k < NUM_TP; k++) pulse_points[k] = capture_pulse[k/TP_PER_GROUP];
  end

  // reference step from the capture feed, the two compactor tables and the held register
  always_comb begin
    step_inputs = '0;
    for (int i = 0; i < NUM_CHAINS; i++) begin
      for (int j = 0; j < 3; j++) step_inputs[SPACE_COMPACTOR[i][j]] ^= capture_data[i];
    end
    if (first_step) begin
      for (int k = 0; k < NUM_TP; k++) begin
        for (int j = 0; j < 3; j++) step_inputs[OBS_COMPACTOR[k][j]] ^= obs_data[k];
      end
    end
    signature_next = {signature[LFSR_WIDTH-2:0], 1'b0} ^
        (signature[LFSR_WIDTH-1] ? MISR_POLY : '0) ^ step_inputs;
  end

  assign boundary = unload && (interval_last || slice_last);
  assign interval_strobe = unload && interval_last && interval_compare;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // strobes from the sequencer
  a_load_unload_exclusive :
  assert property (!(load && unload));

  a_no_load_during_step :
  assert property (unload |=> !load);

  a_marks_need_unload :
  assert property (pattern_last || interval_last || slice_last |-> unload);

  a_boundary_on_pattern_end :
  assert property (interval_last || slice_last |-> pattern_last);

  a_mask_stable_for_step :
  assert property (unload |=> $stable(chain_mask));

  a_interval_sig_stable :
  assert property (interval_strobe |=> $stable(interval_sig) ##1 $stable(interval_sig));

  // masked chains never reach the compactor
  a_masked_chains_clear :
  assert property ($past(unload) |-> (so_reg & chain_mask) == '0);

  // unload of a rising-phase group: dom_so at the rising edge of the unload strobe
  a_so_rising :
  assert property (unload |=>
    ((so_reg ^ ($past(dom_so) & ~$past(chain_mask))) & ~$past(falling)) == '0);

  // unload of a falling-phase group: dom_so at the falling edge half a period earlier
  a_so_falling :
  assert property (unload |=>
    ((so_reg ^ ($past(so_at_fall) & ~$past(chain_mask))) & $past(falling)) == '0);

  // signature register
  a_load_clears :
  assert property (load |=> signature == '0);

  a_misr_hold :
  assert property (!load && !$past(unload) |=> $stable(signature));

  a_snapshot_hold :
  assert property (!$past(boundary) |=> $stable(snapshot));

  a_snapshot_value :
  assert property (boundary |-> ##2 snapshot == signature);

  // read-back is the live misr
  a_readback_live :
  assert property (misr_value == signature);

  // compare results
  a_final_timing :
  assert property (unload && slice_last |-> ##3 final_done);

  a_final_cause :
  assert property (final_done |-> $past(unload && slice_last, 3));

  a_final_result :
  assert property (final_done |-> final_fail == ($past(signature) != $past(golden_loaded)));

  a_final_fail_qualified :
  assert property (final_fail |-> final_done);

  a_interval_timing :
  assert property (interval_strobe |-> ##3 interval_done);

  a_interval_cause :
  assert property (interval_done |-> $past(interval_strobe, 3));

  a_interval_result :
  assert property (interval_done |-> interval_fail == ($past(signature) != $past(interval_sig)));

  a_interval_fail_qualified :
  assert property (interval_fail |-> interval_done);

  // capture feed: the word of each misr step, one cycle after its unload strobe, unless a reset
  // of one cycle cleared it
  a_capture_timing :
  assert property (!$past(rst) |-> capture_valid == $past(unload));

  a_capture_data :
  assert property (capture_valid |-> capture_data == so_reg && (capture_data & chain_mask) == '0);

  a_known :
  assert property (!$isunknown({signature, final_done, final_fail, interval_done, interval_fail}));

  a_step :
  assert property (capture_valid && !load |=> signature == $past(signature_next));

  // observation register
  a_obs_sample :
  assert property (!load |=>
    ((obs_reg ^ ($past(dom_tp_obs) & ~$past(obs_mask))) & $past(pulse_points)) == '0);

  a_obs_masked :
  assert property (!load |=> (obs_reg & $past(obs_mask) & $past(pulse_points)) == '0);

  a_obs_masked_known :
  assert property (!$isunknown(obs_reg & obs_mask) && !$isunknown(obs_data & obs_mask));

  a_obs_cleared :
  assert property (load || (unload && window_first) |=> (obs_reg & ~$past(pulse_points)) == '0);

  a_obs_hold :
  assert property (!load && !(unload && window_first) |=>
    ((obs_reg ^ $past(obs_reg)) & ~$past(pulse_points)) == '0);

  a_obs_taken :
  assert property (unload && window_first && !load |=> obs_data == $past(obs_reg));

  a_obs_data_hold :
  assert property (!load && !(unload && window_first) |=> $stable(obs_data));

  a_obs_first_step_only :
  assert property (obs_inputs != '0 |-> first_step);

  c_obs_step :
  cover property (first_step && obs_data != '0);
  c_obs_masked_moving :
  cover property ((pulse_points & obs_mask & ($isunknown(dom_tp_obs) ? '1 : (dom_tp_obs ^ $past(
      dom_tp_obs)))) != '0);

  c_final_pass :
  cover property (final_done && !final_fail);
  c_final_fail :
  cover property (final_fail);
  c_interval_fail :
  cover property (interval_fail);
  c_back_to_back_unload :
  cover property (unload ##1 unload);
  c_unload_falling :
  cover property (unload && (phase != '0) && (phase != '1));

endmodule

bind wtn_misr wtn_misr_chk u_misr_chk (
    .clk(clk),
    .rst(rst),
    .load(misr_if.load),
    .golden(misr_if.golden),
    .unload(misr_if.unload),
    .pattern_last(misr_if.pattern_last),
    .interval_last(misr_if.interval_last),
    .slice_last(misr_if.slice_last),
    .interval_compare(misr_if.interval_compare),
    .interval_sig(misr_if.interval_sig),
    .chain_mask(mask_if.chain_mask),
    .dom_so(dom_so),
    .phase(cfg_if.cfg.shift.phase),
    .so_reg(so_reg),
    .final_done(misr_if.final_done),
    .final_fail(misr_if.final_fail),
    .interval_done(misr_if.interval_done),
    .interval_fail(misr_if.interval_fail),
    .signature(misr_if.signature),
    .snapshot(snapshot),
    .misr_value(ctrl_if.misr_value),
    .capture_valid(misr_if.capture_valid),
    .capture_data(misr_if.capture_data),
    .capture_pulse(occ_if.capture_pulse),
    .dom_tp_obs(dom_tp_obs),
    .obs_mask(mask_if.obs_mask),
    .obs_reg(obs_reg),
    .obs_data(obs_data),
    .obs_inputs(obs_inputs)
);
