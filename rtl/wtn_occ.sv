module wtn_occ
  import wtn_pkg::*;
#(
    parameter int unsigned STOP_CYCLES = 4
) (
    input  logic                               clk_sys,
    input  logic                               clk_sys_n,
    input  logic                               rst,
    input  logic                               clk_tst,
    input  logic                               rst_tst_n,
           wtn_occ_if.occ                      occ_if,
           wtn_ctrl_if.cfg_rd                  ctrl_if,
    output logic              [NUM_GROUPS-1:0] dom_clk,
    output logic                               mux_clk
);

  localparam int unsigned TRAIN_W = 5;
  localparam int unsigned IDLE_W = $clog2(STOP_CYCLES);

  typedef logic [TRAIN_W-1:0] train_t;

  typedef enum logic [2:0] {
    SOURCE_SYS,
    SOURCE_TO_TST,
    SOURCE_TST,
    SOURCE_TO_SYS,
    SOURCE_FORCE
  } source_e;

  cfg_capture_t capture;

  logic rst_tst;
  logic rst_tst_sys;
  logic tst_pulse;

  logic [IDLE_W-1:0] idle_count;
  logic tst_stopped;
  logic tst_edge;

  source_e state;
  source_e state_next;
  logic select_tst;
  logic force_now;
  logic force_hold;
  logic request_tst;
  logic force_sys;
  logic sys_owned;
  logic open_sys;
  logic open_tst;
  logic on_tst;

  train_t train_total;
  train_t [NUM_GROUPS-1:0] train_first;
  train_t [NUM_GROUPS-1:0] train_end;
  logic [NUM_GROUPS-1:0] group_on;
  train_t train_total_cfg;
  train_t [NUM_GROUPS-1:0] train_first_cfg;
  train_t [NUM_GROUPS-1:0] train_end_cfg;

  logic train_pending;
  logic train_active;
  logic train_last;
  train_t train_count;
  logic train_start;
  logic train_issue;
  train_t train_index;
  train_t train_index_next;
  logic train_done;
  logic train_busy;
  logic [NUM_GROUPS-1:0] train_enable;

  logic [NUM_GROUPS-1:0] sys_next;
  logic [NUM_GROUPS-1:0] sys_enable;
  logic [NUM_GROUPS-1:0] capture_next;
  logic [NUM_GROUPS-1:0] capture_enable;
  logic [NUM_GROUPS-1:0] gate_enable;

  logic [NUM_GROUPS-1:0] shift_phase;
  logic fall_shift;
  logic [NUM_GROUPS-1:0] fall_next;
  logic [NUM_GROUPS-1:0] fall_enable;
  logic [NUM_GROUPS-1:0] rise_clk;
  logic [NUM_GROUPS-1:0] fall_clk;

  assign capture = ctrl_if.cfg.capture;
  assign shift_phase = ctrl_if.cfg.shift.phase;

  // tester half
  wtn_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_rst_tst (
      .clk     (clk_tst),
      .rst_n_in(rst_tst_n),
      .rst     (rst_tst)
  );

  always_ff @(posedge clk_tst) begin
    if (rst_tst) begin
      tst_pulse <= 1'b0;
    end else begin
      tst_pulse <= occ_if.tst_shift;
    end
  end

  // stopped tester clock detector, kept running through a system reset
  // A running clk_tst of 24 MHz or faster is seen at least every fourth clk_sys edge, jitter of
  // the synchronizer included, so STOP_CYCLES edges without a tester edge mean a parked clock.
  wtn_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_rst_tst_sys (
      .clk     (clk_sys),
      .rst_n_in(rst_tst_n),
      .rst     (rst_tst_sys)
  );

  always_ff @(posedge clk_sys) begin
    if (rst_tst_sys || tst_edge) begin
      idle_count <= '0;
    end else if (!tst_stopped) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  // high in the cycle before the STOP_CYCLES-th edge without a tester edge, so force_sys rises there
  assign tst_stopped = (idle_count == IDLE_W'(STOP_CYCLES - 1)) && !tst_edge;

  // clock source
  assign select_tst  = occ_if.ate_sel_tst && !rst;
  assign force_now   = !select_tst && tst_stopped && !open_sys;
  assign force_hold  = force_now || (force_sys && on_tst);

  always_comb begin
    state_next = state;
    unique case (state)
      SOURCE_SYS: begin
        if (select_tst && !train_busy && !occ_if.capture && !occ_if.func) begin
          state_next = SOURCE_TO_TST;
        end
      end
      SOURCE_TO_TST: begin
        if (!select_tst) begin
          state_next = SOURCE_TO_SYS;
        end else if (on_tst) begin
          state_next = SOURCE_TST;
        end
      end
      SOURCE_TST: begin
        if (!select_tst || !on_tst) begin
          state_next = SOURCE_TO_SYS;
        end
      end
      SOURCE_TO_SYS: begin
        if (open_sys) begin
          state_next = SOURCE_SYS;
        end
      end
      SOURCE_FORCE: begin
        if (!on_tst) begin
          state_next = SOURCE_SYS;
        end
      end
      default: state_next = SOURCE_TO_SYS;
    endcase

    // a parked tester clock cannot end its own selection
    if (force_now) begin
      state_next = SOURCE_FORCE;
    end
  end

  // on_tst and open_sys come from the mux, which runs through rst, so the reset state follows it
  always_ff @(posedge clk_sys) begin
    if (rst) begin
      state <= force_hold ? SOURCE_FORCE : (open_sys ? SOURCE_SYS : SOURCE_TO_SYS);
      force_sys <= force_hold;
    end else begin
      state <= state_next;
      force_sys <= state_next == SOURCE_FORCE;
    end
  end

  assign request_tst = state_next inside {SOURCE_TO_TST, SOURCE_TST};
  assign sys_owned   = open_sys;

  wtn_clk_mux u_mux (
      .clk_a  (clk_sys),
      .clk_a_n(clk_sys_n),
      .rst_a  (rst),
      .clk_b  (clk_tst),
      .rst_b_n(rst_tst_n),
      .rst_b_a(rst_tst_sys),
      .sel_b  (request_tst),
      .force_a(force_sys),
      .clk_out(mux_clk),
      .open_a (open_sys),
      .open_b (open_tst),
      .on_b   (on_tst),
      .edge_b (tst_edge)
  );

  // capture schedule
  // In launch-on-shift every unmasked group pulses once, in the first train cycle. The sequencer
  // strobes capture in the cycle that ends at the launch edge, so the pulse lands one period later.
  // ATE sessions refuse launch and never take this branch.
  always_comb begin
    train_t offset;
    train_total_cfg = TRAIN_W'(lbist_train_length(capture));
    offset = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (capture.launch) begin
        train_first_cfg[g] = '0;
        train_end_cfg[g]   = TRAIN_W'(LOS_TRAIN);
      end else if (capture.stagger) begin
        train_first_cfg[g] = offset;
        train_end_cfg[g]   = offset + TRAIN_W'(capture.pulses[g]);
        if (!capture.group_mask[g]) begin
          offset = offset + TRAIN_W'(capture.pulses[g]);
        end
      end else begin
        train_first_cfg[g] = train_total_cfg - TRAIN_W'(capture.pulses[g]);
        train_end_cfg[g]   = train_total_cfg;
      end
    end
  end

  // loaded in reset too, so that a capture in the first cycle after reset has its schedule
  always_ff @(posedge clk_sys) begin
    train_total <= train_total_cfg;
    train_first <= train_first_cfg;
    train_end <= train_end_cfg;
    group_on <= ~capture.group_mask;
  end

  // capture train
  assign train_start = sys_owned && !occ_if.stop && !train_active &&
      (occ_if.capture || train_pending);
  assign train_issue = train_start || train_active;
  assign train_index = train_active ? train_count : '0;
  assign train_index_next = train_index + 1'b1;
  assign train_done = train_index_next >= train_total;
  assign train_busy = train_pending || train_active || train_last;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      train_enable[g] = train_issue && group_on[g] && (train_index >= train_first[g]) &&
          (train_index < train_end[g]);
    end
  end

  always_ff @(posedge clk_sys) begin
    if (rst || occ_if.stop) begin
      train_pending <= 1'b0;
      train_active <= 1'b0;
      train_last <= 1'b0;
      train_count <= '0;
    end else begin
      train_pending <= !train_start &&
          (train_pending || (occ_if.capture && !train_active && !train_last));
      train_last <= train_issue && train_done;
      if (train_issue) begin
        train_active <= !train_done;
        train_count  <= train_index_next;
      end
    end
  end

  // falling-phase shift
  // The request of cycle k is taken half a period into k and pulses at the falling edge of k+1,
  // half a period before the rising gate would. It is never taken while the mux may leave
  // clk_sys, because a falling gate that holds 1 while the mux output stays low holds dom_clk
  // high, nor during a capture train.
  assign fall_shift = sys_owned && !request_tst && !occ_if.func && !occ_if.stop && occ_if.shift &&
      !occ_if.capture && !train_busy;

  // neither gate takes an enable while the other holds one, so their pulses never merge and
  // stay a whole period apart
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_fall_next
    assign fall_next[g] = fall_shift && shift_phase[g] && !sys_enable[g];
  end

  always_ff @(posedge clk_sys_n) begin
    if (rst) begin
      fall_enable <= '0;
    end else begin
      fall_enable <= fall_next;
    end
  end

  // group enables
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_sys_next
    assign sys_next[g] = !fall_enable[g] && (rst || (sys_owned && (occ_if.func ||
        (!occ_if.stop && ((occ_if.shift && !shift_phase[g]) || train_enable[g])))));
  end

  always_ff @(posedge clk_sys) begin
    sys_enable <= sys_next;
  end

  // capture-train part of the group enables
  assign capture_next = sys_next & train_enable;

  always_ff @(posedge clk_sys) begin
    if (rst) begin
      capture_enable <= '0;
    end else begin
      capture_enable <= capture_next;
    end
  end

  // Each enable is masked by its own side of the mux, so the group latch, which is open
  // while the merged clock is low, never sees the enable of the stopped clock change.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_gate
    assign gate_enable[g] = (sys_enable[g] && open_sys) || (tst_pulse && open_tst);

    wtn_clk_gate u_gate (
        .clk    (mux_clk),
        .en     (gate_enable[g]),
        .test_en(1'b0),
        .gclk   (rise_clk[g])
    );

    wtn_clk_gate_fall u_gate_fall (
        .clk (mux_clk),
        .en  (fall_enable[g]),
        .gclk(fall_clk[g])
    );

    wtn_clk_or u_merge (
        .clk_a  (rise_clk[g]),
        .clk_b  (fall_clk[g]),
        .clk_out(dom_clk[g])
    );
  end

  assign occ_if.train_busy = train_busy;
  assign occ_if.ate_on_tst = on_tst;
  assign occ_if.on_sys = open_sys;
  assign occ_if.tst_open = open_tst;
  assign occ_if.capture_pulse = capture_enable;
  assign occ_if.capture_early = rst ? '0 : capture_next;

endmodule
