module wtn_xctl
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,

    wtn_ctrl_if.cfg_rd ctrl,
    wtn_xctl_if.xctl   xctl,
    wtn_mask_if.xctl   mask,

    output logic dom_test_mode,
    output logic dom_iso_en,
    output logic dom_hold_en,
    output logic dom_mem_bypass,
    output logic [NUM_TP-1:0] dom_tp_en
);

  typedef struct packed {
    logic test_mode;
    logic iso_en;
    logic hold_en;
    logic mem_bypass;
  } test_controls_t;

  localparam test_controls_t CONTROLS_ASSERTED = '{
      test_mode: 1'b1,
      iso_en: 1'b1,
      hold_en: 1'b1,
      mem_bypass: 1'b1
  };
  localparam test_controls_t CONTROLS_RELEASED = '{
      test_mode: 1'b0,
      iso_en: 1'b0,
      hold_en: 1'b0,
      mem_bypass: 1'b0
  };

  test_controls_t controls;
  logic isolated;
  logic entering;
  logic [NUM_CHAINS-1:0] chain_mask;
  logic [NUM_TP-1:0] tp_en;
  logic [NUM_TP-1:0] obs_mask;
  logic [NUM_TP-1:0] ate_tp;

  assign isolated = controls.iso_en && controls.hold_en;

  // Isolation and hold are set an edge before test mode and bypass and cleared an edge
  // after them. In reset test mode and bypass follow isolation, so a reset that arrives
  // with the domain functional sets them one edge after the clamp. entering is set in reset
  // so that a reset of one edge, over before isolation is seen, still sets them.
  always_ff @(posedge clk) begin
    if (rst) begin
      entering <= 1'b1;
      controls.iso_en <= CONTROLS_ASSERTED.iso_en;
      controls.hold_en <= CONTROLS_ASSERTED.hold_en;
      if (isolated) begin
        controls.test_mode  <= CONTROLS_ASSERTED.test_mode;
        controls.mem_bypass <= CONTROLS_ASSERTED.mem_bypass;
      end else begin
        controls.test_mode  <= CONTROLS_RELEASED.test_mode;
        controls.mem_bypass <= CONTROLS_RELEASED.mem_bypass;
      end
    end else begin
      entering <= xctl.enter;

      // isolation and hold
      if (xctl.enter) begin
        controls.iso_en  <= CONTROLS_ASSERTED.iso_en;
        controls.hold_en <= CONTROLS_ASSERTED.hold_en;
      end else if (xctl.release_isolation) begin
        controls.iso_en  <= CONTROLS_RELEASED.iso_en;
        controls.hold_en <= CONTROLS_RELEASED.hold_en;
      end

      // test mode and bypass
      if (entering) begin
        controls.test_mode  <= CONTROLS_ASSERTED.test_mode;
        controls.mem_bypass <= CONTROLS_ASSERTED.mem_bypass;
      end else if (xctl.release_test) begin
        controls.test_mode  <= CONTROLS_RELEASED.test_mode;
        controls.mem_bypass <= CONTROLS_RELEASED.mem_bypass;
      end
    end
  end

  // per-slice chain mask
  always_ff @(posedge clk) begin
    if (rst) begin
      chain_mask <= '0;
    end else if (xctl.mask_load) begin
      chain_mask <= xctl.mask;
    end
  end

  // control-point enables
  // x0 clears them even where a slice load or an ate entry falls on the same edge
  assign ate_tp = ctrl.cfg.ate_tp & {NUM_TP{ctrl.cfg.tp.enable}};

  always_ff @(posedge clk) begin
    if (rst || xctl.tp_clear) begin
      tp_en <= '0;
    end else if (xctl.mask_load) begin
      tp_en <= xctl.tp_en;
    end else if (entering && xctl.ate) begin
      tp_en <= ate_tp;
    end
  end

  // per-slice observation mask, all points masked until the first slice load
  always_ff @(posedge clk) begin
    if (rst) begin
      obs_mask <= '1;
    end else if (xctl.mask_load) begin
      obs_mask <= xctl.obs_mask;
    end
  end

  assign dom_test_mode = controls.test_mode;
  assign dom_iso_en = controls.iso_en;
  assign dom_hold_en = controls.hold_en;
  assign dom_mem_bypass = controls.mem_bypass;
  assign dom_tp_en = tp_en;

  assign mask.chain_mask = chain_mask;
  assign mask.ate_mask = ctrl.cfg.ate_mask;
  // ate sessions observe no point
  assign mask.obs_mask = obs_mask | {NUM_TP{xctl.ate}};

endmodule
