module wtn_fv_occ_train
  import wtn_pkg::*;
#(
    parameter int unsigned RESET_EDGES = 4
) (
    input logic         clk_sys,
    input logic         rst,
    input logic         func,
    input logic         shift,
    input logic         capture,
    input logic         stop,
    input cfg_capture_t capture_cfg
);

  localparam int unsigned TRAIN_W = 5;
  localparam int unsigned EDGES_W = $clog2(RESET_EDGES + 1);

  typedef logic [TRAIN_W-1:0] train_t;

  wtn_occ_if occ_if ();
  wtn_ctrl_if ctrl_if ();

  // with the stand-in gates, dom_clk holds the enables that the next clk_sys edge pulses
  logic [NUM_GROUPS-1:0] pulse;

  logic [EDGES_W-1:0] reset_edges;
  logic started;
  cfg_capture_t capture_cfg_last;
  logic other_sampled;
  logic los_taken;
  logic los_after;
  logic stop_taken;

  logic train_active;
  train_t train_cycle;
  train_t train_length;
  train_t [NUM_GROUPS-1:0] group_first;
  train_t [NUM_GROUPS-1:0] group_end;
  logic [NUM_GROUPS-1:0] expected;

  assign occ_if.func = func;
  assign occ_if.shift = shift;
  assign occ_if.capture = capture;
  assign occ_if.stop = stop;
  assign occ_if.ate_sel_tst = 1'b0;
  assign occ_if.tst_shift = 1'b0;
  assign ctrl_if.cfg.capture = capture_cfg;

  // The single clock of this proof runs the falling-edge enables on the rising edge, which is not
  // their timing, so every group shifts on the rising edge here. wtn_fv_occ:phase covers PHASE.
  assign ctrl_if.cfg.shift = '0;

  wtn_occ u_dut (
      .clk_sys  (clk_sys),
      .clk_sys_n(clk_sys),
      .rst      (rst),
      .clk_tst  (1'b0),
      .rst_tst_n(1'b1),
      .occ_if   (occ_if.occ),
      .ctrl_if  (ctrl_if.cfg_rd),
      .dom_clk  (pulse)
  );

  initial begin
    reset_edges   = '0;
    train_active  = 1'b0;
    train_cycle   = '0;
    other_sampled = 1'b1;
    los_taken     = 1'b0;
    los_after     = 1'b0;
    stop_taken    = 1'b0;
  end

  always_ff @(posedge clk_sys) begin
    if (!started) reset_edges <= reset_edges + 1'b1;
    capture_cfg_last <= capture_cfg;
  end

  assign started = reset_edges == EDGES_W'(RESET_EDGES);

  // the sequencer's contract: a capture with no train running, no shift or functional clock
  // during a train, and a valid capture configuration that does not change
  always_comb begin
    if (!started) begin
      assume (rst);
    end
    if (reset_edges != '0) begin
      assume (capture_cfg == capture_cfg_last);
    end
    assume (capture_cfg.group_mask != '1);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      assume (capture_cfg.pulses[g] >= 1 && capture_cfg.pulses[g] <= MAX_PULSES);
    end
    if (capture) begin
      assume (!occ_if.train_busy && !shift && !func);
    end
    if (train_active) begin
      assume (!shift && !func);
    end
  end

  // reference schedule from CFG_CAPTURE
  // In launch-on-shift PULSES and STAGGER do not shape the train, so both stay free here.
  always_comb begin
    train_t offset;
    offset = '0;
    train_length = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (capture_cfg.launch) begin
        train_length = TRAIN_W'(1);
      end else if (!capture_cfg.group_mask[g]) begin
        if (capture_cfg.stagger) begin
          train_length = train_length + TRAIN_W'(capture_cfg.pulses[g]);
        end else if (TRAIN_W'(capture_cfg.pulses[g]) > train_length) begin
          train_length = TRAIN_W'(capture_cfg.pulses[g]);
        end
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (capture_cfg.launch) begin
        group_first[g] = '0;
        group_end[g]   = TRAIN_W'(1);
      end else if (capture_cfg.stagger) begin
        group_first[g] = offset;
        group_end[g]   = offset + TRAIN_W'(capture_cfg.pulses[g]);
        if (!capture_cfg.group_mask[g]) offset = offset + TRAIN_W'(capture_cfg.pulses[g]);
      end else begin
        group_first[g] = train_length - TRAIN_W'(capture_cfg.pulses[g]);
        group_end[g]   = train_length;
      end
      expected[g] = train_active && !capture_cfg.group_mask[g] &&
          train_cycle >= group_first[g] && train_cycle < group_end[g];
    end
  end

  // train cycle t pulses at the t+1st edge after the capture strobe; a stop strobe ends it,
  // and a reset, a shift or the functional clock may pulse at the next edge
  always_ff @(posedge clk_sys) begin
    other_sampled <= rst || func || (shift && !stop);
    if (rst || stop) begin
      train_active <= 1'b0;
    end else if (train_active) begin
      train_cycle <= train_cycle + 1'b1;
      if (train_cycle + 1'b1 == train_length) train_active <= 1'b0;
    end else if (capture) begin
      train_active <= 1'b1;
      train_cycle  <= '0;
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_check
    always_comb begin
      if (started) begin
        a_train_pulse : assert (pulse[g] == expected[g] || (other_sampled && !train_active));
      end
    end
  end

  // launch-on-shift, stated on its own: a taken strobe pulses exactly the unmasked groups at the
  // next edge, the train is over one edge later, and a stop leaves no pulse behind
  always_ff @(posedge clk_sys) begin
    los_taken  <= !rst && !stop && capture && capture_cfg.launch;
    los_after  <= los_taken && !rst;
    stop_taken <= !rst && stop && capture_cfg.launch;
  end

  always_comb begin
    if (started && los_taken) begin
      a_los_capture : assert (pulse == ~capture_cfg.group_mask);
    end
    if (started && los_after && !other_sampled) begin
      a_los_single : assert (pulse == '0);
    end
    if (started && los_after) begin
      a_los_done : assert (!occ_if.train_busy);
    end
    if (started && stop_taken && !other_sampled) begin
      a_los_stop : assert (pulse == '0);
    end
  end

  // the train state of wtn_occ against the reference, so the proof closes by k-induction
  always_comb begin
    if (started) begin
      a_none_pending : assert (!u_dut.train_pending);
      if (train_active) begin
        a_count_equal :
        assert (u_dut.train_count == train_cycle + 1'b1 &&
            u_dut.train_active == (train_cycle + 1'b1 < train_length) &&
            u_dut.train_last == (train_cycle + 1'b1 >= train_length));
      end else begin
        a_idle_equal : assert (!u_dut.train_active && !u_dut.train_last);
      end
    end
  end

endmodule
