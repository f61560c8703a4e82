module wtn_fv_mask
  import wtn_pkg::*;
(
    input logic                  gclk,
    input logic                  clk,
    input logic                  rst,
    input logic [NUM_CHAINS-1:0] so_a,
    input logic [NUM_CHAINS-1:0] so_b,
    input logic [NUM_TP-1:0]     obs_a,
    input logic [NUM_TP-1:0]     obs_b,
    input logic                  mask_load,
    input logic [NUM_CHAINS-1:0] mask,
    input logic [NUM_TP-1:0]     obs_mask,
    input logic                  ate,
    input logic [NUM_GROUPS-1:0] capture_pulse,
    input logic                  load,
    input logic                  unload,
    input logic                  pattern_last,
    input logic                  interval_last,
    input logic                  slice_last,
    input logic [LFSR_WIDTH-1:0] golden,
    input logic [NUM_GROUPS-1:0] phase
);

  wtn_ctrl_if ctrl_if ();
  wtn_xctl_if xctl_if ();
  wtn_mask_if mask_if ();
  wtn_occ_if occ_if ();

  localparam int unsigned CONTROLS_W = NUM_CHAINS + NUM_TP + LFSR_WIDTH + 2 * NUM_GROUPS + 8;

  logic started;
  logic [NUM_CHAINS-1:0] chain_mask;
  logic [NUM_TP-1:0] point_mask;
  logic clk_n;
  logic clk_last;
  logic [CONTROLS_W-1:0] controls;
  logic [CONTROLS_W-1:0] controls_last;

  // The enter and release strobes and the control-point inputs of xctl are left undriven and set
  // free by the script. The observation mask reaches the misr through xctl, ate included.
  assign xctl_if.mask_load = mask_load;
  assign xctl_if.mask = mask;
  assign xctl_if.obs_mask = obs_mask;
  assign xctl_if.ate = ate;
  assign ctrl_if.cfg.shift.phase = phase;
  assign occ_if.capture_pulse = capture_pulse;
  assign clk_n = ~clk;

  wtn_xctl u_xctl (
      .clk           (clk),
      .rst           (rst),
      .ctrl          (ctrl_if.cfg_rd),
      .xctl          (xctl_if.xctl),
      .mask          (mask_if.xctl),
      .dom_test_mode (),
      .dom_iso_en    (),
      .dom_hold_en   (),
      .dom_mem_bypass(),
      .dom_tp_en     ()
  );

  // two signature paths that see the same strobes and mask
  for (genvar side = 0; side < 2; side++) begin : g_side
    wtn_misr_if misr_if ();
    wtn_ctrl_if misr_ctrl ();

    assign misr_if.load = load;
    assign misr_if.golden = golden;
    assign misr_if.unload = unload;
    assign misr_if.pattern_last = pattern_last;
    assign misr_if.interval_last = interval_last;
    assign misr_if.slice_last = slice_last;
    assign misr_if.interval_compare = 1'b1;
    assign misr_if.interval_sig = golden;
    assign misr_if.interval_unload = 1'b0;

    wtn_misr u_misr (
        .clk       (clk),
        .clk_n     (clk_n),
        .rst       (rst),
        .dom_so    (side == 0 ? so_a : so_b),
        .dom_tp_obs(side == 0 ? obs_a : obs_b),
        .misr_if   (misr_if.misr),
        .mask_if   (mask_if.misr),
        .occ_if    (occ_if.misr),
        .ctrl_if   (misr_ctrl.misr),
        .cfg_if    (ctrl_if.cfg_rd)
    );
  end

  assign chain_mask = mask_if.chain_mask;
  assign point_mask = mask_if.obs_mask;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // gclk flops are turned into solver-step flops by formalff in the .sby, so they see every step.
  // clk changes at every step, and every input but the scan-out words changes only at a rising
  // clk edge, as the sequencer's do.
  assign controls = {
    rst,
    mask_load,
    mask,
    obs_mask,
    ate,
    capture_pulse,
    load,
    unload,
    pattern_last,
    interval_last,
    slice_last,
    golden,
    phase
  };

  always_ff @(posedge gclk) begin
    clk_last <= clk;
    controls_last <= controls;
  end

  always_comb begin
    assume (clk != clk_last);
    if (started && !(clk && !clk_last)) assume (controls == controls_last);
  end

  // the two sides differ only on the chains and points that the current masks exclude
  always_comb begin
    if (!started) begin
      assume (rst);
    end
    assume (((so_a ^ so_b) & ~chain_mask) == '0);
    assume (((obs_a ^ obs_b) & ~point_mask) == '0);
  end

  always_comb begin
    if (started && !rst) begin
      a_compactor_equal : assert (g_side[0].u_misr.compacted == g_side[1].u_misr.compacted);
      a_capture_equal : assert (g_side[0].misr_if.capture_data == g_side[1].misr_if.capture_data);
      a_obs_equal : assert (g_side[0].misr_if.obs_data == g_side[1].misr_if.obs_data);
      a_obs_inputs_equal : assert (g_side[0].u_misr.obs_inputs == g_side[1].u_misr.obs_inputs);
      a_signature_equal : assert (g_side[0].misr_if.signature == g_side[1].misr_if.signature);
      a_fail_equal :
      assert (g_side[0].misr_if.final_fail == g_side[1].misr_if.final_fail &&
          g_side[0].misr_if.interval_fail == g_side[1].misr_if.interval_fail);
    end
  end

  // Every register of the two sides that can hold its value is asserted equal, here or above,
  // so the proof closes by k-induction.
  always_comb begin
    if (started && !rst) begin
      a_golden_equal : assert (g_side[0].u_misr.golden == g_side[1].u_misr.golden);
      a_snapshot_equal : assert (g_side[0].u_misr.snapshot == g_side[1].u_misr.snapshot);
      a_obs_reg_equal : assert (g_side[0].u_misr.obs_reg == g_side[1].u_misr.obs_reg);
      a_first_unload_equal :
      assert (g_side[0].u_misr.first_unload == g_side[1].u_misr.first_unload);
      a_done_equal :
      assert (g_side[0].misr_if.final_done == g_side[1].misr_if.final_done &&
          g_side[0].misr_if.interval_done == g_side[1].misr_if.interval_done);
    end
  end

endmodule
