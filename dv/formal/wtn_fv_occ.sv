module wtn_fv_occ
  import wtn_pkg::*;
#(
    parameter int unsigned SYS_HALF = 2,
    parameter int unsigned TST_HALF_MIN = 4,
    parameter int unsigned TST_HALF_MAX = 5,
    parameter bit TESTER_RESETS = 1'b0,
    parameter bit PHASES = 1'b0,
    parameter int unsigned RESET_EDGES = 4
) (
    input logic         gclk,
    input logic         clk_sys,
    input logic         rst,
    input logic         clk_tst,
    input logic         rst_tst_n,
    input logic         func,
    input logic         shift,
    input logic         capture,
    input logic         stop,
    input logic         ate_sel_tst,
    input logic         tst_shift,
    input cfg_capture_t capture_cfg,
    input cfg_shift_t   shift_cfg
);

  localparam int unsigned STEP_W = 4;
  localparam int unsigned EDGES_W = $clog2(RESET_EDGES + 1);
  localparam logic [STEP_W-1:0] STEP_MAX = '1;

  wtn_occ_if occ_if ();
  wtn_ctrl_if ctrl_if ();

  logic [NUM_GROUPS-1:0] dom_clk;
  logic clk_sys_n;

  // solver-step history
  logic clk_sys_last;
  logic clk_tst_last;
  logic sys_rise;
  logic tst_rise;
  logic [STEP_W-1:0] sys_steps;
  logic [STEP_W-1:0] tst_steps;
  logic [EDGES_W-1:0] reset_edges;
  logic started;
  logic [NUM_GROUPS-1:0] dom_clk_last;
  logic [NUM_GROUPS-1:0][STEP_W-1:0] level_steps;
  logic [NUM_GROUPS-1:0] rise_clk_last;
  logic [NUM_GROUPS-1:0] fall_clk_last;
  logic [NUM_GROUPS-1:0][STEP_W-1:0] rise_low_steps;
  logic [NUM_GROUPS-1:0][STEP_W-1:0] fall_low_steps;
  logic fall_loaded;

  logic rst_last;
  logic func_last;
  logic shift_last;
  logic capture_last;
  logic stop_last;
  logic sel_last;
  logic tst_shift_last;
  cfg_capture_t capture_cfg_last;
  cfg_shift_t shift_cfg_last;

  assign occ_if.func = func;
  assign occ_if.shift = shift;
  assign occ_if.capture = capture;
  assign occ_if.stop = stop;
  assign occ_if.ate_sel_tst = ate_sel_tst;
  assign occ_if.tst_shift = tst_shift;
  assign ctrl_if.cfg.capture = capture_cfg;
  assign ctrl_if.cfg.shift = shift_cfg;
  assign clk_sys_n = ~clk_sys;

  wtn_occ u_dut (
      .clk_sys  (clk_sys),
      .clk_sys_n(clk_sys_n),
      .rst      (rst),
      .clk_tst  (clk_tst),
      .rst_tst_n(rst_tst_n),
      .occ_if   (occ_if.occ),
      .ctrl_if  (ctrl_if.cfg_rd),
      .dom_clk  (dom_clk)
  );

  // clocks
  initial begin
    sys_steps   = '0;
    tst_steps   = '0;
    reset_edges = '0;
    level_steps = '0;
    rise_low_steps = '1;
    fall_low_steps = '1;
    fall_loaded = 1'b0;
  end

  always_ff @(posedge gclk) begin
    clk_sys_last <= clk_sys;
    clk_tst_last <= clk_tst;
    sys_steps <= clk_sys != clk_sys_last ? STEP_W'(1) : sys_steps + 1'b1;
    if (clk_tst != clk_tst_last) begin
      tst_steps <= STEP_W'(1);
    end else if (tst_steps != STEP_MAX) begin
      tst_steps <= tst_steps + 1'b1;
    end
  end

  assign sys_rise = clk_sys && !clk_sys_last;
  assign tst_rise = clk_tst && !clk_tst_last;

  // clk_sys changes every SYS_HALF steps, clk_tst keeps each level TST_HALF_MIN to TST_HALF_MAX
  // steps or parks low
  always_comb begin
    assume ((clk_sys != clk_sys_last) == (sys_steps == STEP_W'(SYS_HALF)));
    if (clk_tst != clk_tst_last) begin
      assume (tst_steps >= STEP_W'(TST_HALF_MIN));
    end
    if (clk_tst) begin
      assume (tst_steps <= STEP_W'(TST_HALF_MAX));
    end
  end

  // both resets together at power-up
  always_ff @(posedge gclk) begin
    if (sys_rise && !started) reset_edges <= reset_edges + 1'b1;
  end

  assign started = reset_edges == EDGES_W'(RESET_EDGES);

  always_ff @(posedge gclk) begin
    rst_last <= rst;
    func_last <= func;
    shift_last <= shift;
    capture_last <= capture;
    stop_last <= stop;
    sel_last <= ate_sel_tst;
    tst_shift_last <= tst_shift;
    capture_cfg_last <= capture_cfg;
    shift_cfg_last <= shift_cfg;
  end

  // clk_sys inputs change just after a clk_sys edge, tester pulses just after a clk_tst edge,
  // and the sequencer shifts and captures only on clk_sys with a valid, held configuration
  always_comb begin
    if (!started) begin
      assume (rst && !rst_tst_n);
    end else if (!TESTER_RESETS) begin
      assume (rst_tst_n);
    end
    if (!sys_rise) begin
      assume (rst == rst_last && func == func_last && shift == shift_last);
      assume (capture == capture_last && stop == stop_last && ate_sel_tst == sel_last);
    end
    if (!tst_rise) begin
      assume (tst_shift == tst_shift_last);
    end
    assume (capture_cfg == capture_cfg_last);

    // PHASE changes at any clk_sys edge, in any phase of a session
    if (!PHASES) begin
      assume (shift_cfg == '0);
    end else if (!sys_rise) begin
      assume (shift_cfg == shift_cfg_last);
    end
    assume (capture_cfg.group_mask != '1);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      assume (capture_cfg.pulses[g] >= 1 && capture_cfg.pulses[g] <= MAX_PULSES);
    end
    if (capture) begin
      assume (occ_if.on_sys && !occ_if.train_busy && !shift && !func);
    end
    if (shift) begin
      assume (occ_if.on_sys);
    end
    if (func) begin
      assume (!ate_sel_tst);
    end
  end

  // length of each dom_clk level
  always_ff @(posedge gclk) begin
    dom_clk_last <= dom_clk;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (dom_clk[g] != dom_clk_last[g]) begin
        level_steps[g] <= STEP_W'(1);
      end else if (level_steps[g] != STEP_MAX) begin
        level_steps[g] <= level_steps[g] + 1'b1;
      end
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_check
    always_comb begin
      if (started && dom_clk[g] != dom_clk_last[g]) begin
        a_level_length : assert (level_steps[g] >= STEP_W'(SYS_HALF));
      end
    end
  end

  // The latch of a falling gate powers up unknown and takes its first enable in the first high
  // phase of the mux output after the power-up reset. Until then it may hold dom_clk high.
  always_ff @(posedge gclk) begin
    if (started && u_dut.mux_clk) fall_loaded <= 1'b1;
  end

  // steps since each gate output of a group was last high
  always_ff @(posedge gclk) begin
    rise_clk_last <= u_dut.rise_clk;
    fall_clk_last <= u_dut.fall_clk;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (u_dut.rise_clk[g]) begin
        rise_low_steps[g] <= '0;
      end else if (rise_low_steps[g] != STEP_MAX) begin
        rise_low_steps[g] <= rise_low_steps[g] + 1'b1;
      end
      if (u_dut.fall_clk[g]) begin
        fall_low_steps[g] <= '0;
      end else if (fall_low_steps[g] != STEP_MAX) begin
        fall_low_steps[g] <= fall_low_steps[g] + 1'b1;
      end
    end
  end

  // The two gates never hold an enable at once, so they never open in one clk_sys period, and
  // a pulse of one starts a whole period after a pulse of the other at the earliest.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_gates
    always_comb begin
      if (started && fall_loaded) begin
        a_gates_apart :
        assert (!(u_dut.g_gate[g].u_gate.enable_latched &&
                  u_dut.g_gate[g].u_gate_fall.enable_latched));
      end
      if (started && fall_loaded && u_dut.fall_clk[g] && !fall_clk_last[g]) begin
        a_fall_after_rise :
        assert (!u_dut.rise_clk[g] && rise_low_steps[g] >= STEP_W'(2 * SYS_HALF));
      end
      if (started && fall_loaded && u_dut.rise_clk[g] && !rise_clk_last[g]) begin
        a_rise_after_fall :
        assert (!u_dut.fall_clk[g] && fall_low_steps[g] >= STEP_W'(2 * SYS_HALF));
      end
    end
  end

endmodule
