module wtn_occ
  import wtn_pkg::*;
#(
    parameter int unsigned STOP_CYCLES = 16
) (
    input  logic                               clk_sys,
    input  logic                               rst,
    input  logic                               clk_tst,
    input  logic                               rst_tst_n,
           wtn_occ_if.occ                      occ_if,
           wtn_ctrl_if.cfg_rd                  ctrl_if,
    output logic              [NUM_GROUPS-1:0] dom_clk
);

  localparam int unsigned TRAIN_W = 5;
  localparam int unsigned IDLE_W = $clog2(STOP_CYCLES + 1);

  typedef logic [TRAIN_W-1:0] train_t;

  typedef enum logic [2:0] {
    SOURCE_SYS,
    SOURCE_TO_TST,
    SOURCE_TST,
    SOURCE_DRAIN,
    SOURCE_TO_SYS,
    SOURCE_FORCE
  } source_e;

  cfg_capture_t capture;

  logic rst_tst;
  logic tst_toggle;
  logic run_tst;

  logic toggle_sys;
  logic toggle_last;
  logic [IDLE_W-1:0] idle_count;
  logic tst_stopped;
  logic run_ack;

  source_e state;
  source_e state_next;
  logic sys_owned;
  logic lost_tst;
  logic request_tst;
  logic request_tst_last;
  logic run_request;
  logic tst_phase;
  logic force_sys;
  logic group_hold;
  logic mux_clk;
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

  logic [NUM_GROUPS-1:0] sys_enable;
  logic [NUM_GROUPS-1:0] group_next;
  logic [NUM_GROUPS-1:0] group_enable;
  logic [NUM_GROUPS-1:0] gate_enable;

  assign capture = ctrl_if.cfg.capture;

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
      tst_toggle <= 1'b0;
    end else begin
      tst_toggle <= ~tst_toggle;
    end
  end

  // shift enable of every group while the tester clock owns the domain
  wtn_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_run_sync (
      .clk(clk_tst),
      .rst(rst_tst),
      .d  (run_request),
      .q  (run_tst)
  );

  // stopped tester clock detector
  wtn_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_toggle_sync (
      .clk(clk_sys),
      .rst(rst),
      .d  (tst_toggle),
      .q  (toggle_sys)
  );

  always_ff @(posedge clk_sys) begin
    if (rst) begin
      toggle_last <= 1'b0;
      idle_count  <= '0;
    end else begin
      toggle_last <= toggle_sys;
      if (toggle_sys != toggle_last) begin
        idle_count <= '0;
      end else if (idle_count != IDLE_W'(STOP_CYCLES)) begin
        idle_count <= idle_count + 1'b1;
      end
    end
  end

  assign tst_stopped = idle_count == IDLE_W'(STOP_CYCLES);

  wtn_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_run_ack (
      .clk(clk_sys),
      .rst(rst),
      .d  (run_tst),
      .q  (run_ack)
  );

  // clock source
  assign sys_owned = state == SOURCE_SYS;
  assign lost_tst  = (state inside {SOURCE_TST, SOURCE_DRAIN}) && !on_tst;

  always_comb begin
    state_next = state;
    unique case (state)
      SOURCE_SYS: begin
        if (occ_if.ate_sel_tst && !train_busy && !occ_if.capture && !occ_if.func) begin
          state_next = SOURCE_TO_TST;
        end
      end
      SOURCE_TO_TST: begin
        if (!occ_if.ate_sel_tst) begin
          state_next = SOURCE_TO_SYS;
        end else if (on_tst) begin
          state_next = SOURCE_TST;
        end
      end
      SOURCE_TST: begin
        if (lost_tst) begin
          state_next = SOURCE_TO_SYS;
        end else if (!occ_if.ate_sel_tst || occ_if.capture || train_pending) begin
          state_next = SOURCE_DRAIN;
        end
      end
      SOURCE_DRAIN: begin
        if (lost_tst || !run_ack) begin
          state_next = SOURCE_TO_SYS;
        end
      end
      SOURCE_TO_SYS, SOURCE_FORCE: begin
        if (!on_tst && !request_tst_last) begin
          state_next = SOURCE_SYS;
        end
      end
      default: state_next = SOURCE_TO_SYS;
    endcase

    // a parked tester clock cannot end its own selection
    if (state != SOURCE_SYS && state != SOURCE_FORCE && !occ_if.ate_sel_tst && tst_stopped &&
        on_tst) begin
      state_next = SOURCE_FORCE;
    end
  end

  // on_tst comes from a synchronizer that runs through rst, so the reset state follows the mux
  always_ff @(posedge clk_sys) begin
    if (rst) begin
      state <= on_tst ? SOURCE_TO_SYS : SOURCE_SYS;
      request_tst <= 1'b0;
      request_tst_last <= 1'b0;
      run_request <= 1'b0;
      tst_phase <= tst_phase & on_tst;
      force_sys <= 1'b0;
      group_hold <= 1'b0;
    end else begin
      state <= state_next;
      request_tst <= state_next inside {SOURCE_TO_TST, SOURCE_TST, SOURCE_DRAIN};
      request_tst_last <= request_tst;
      run_request <= state_next == SOURCE_TST;
      tst_phase <= (state_next == SOURCE_TST) ||
          (tst_phase && (state_next inside {SOURCE_DRAIN, SOURCE_TO_SYS}));
      force_sys <= state_next == SOURCE_FORCE;
      group_hold <= (state_next == SOURCE_FORCE) || lost_tst || (group_hold && !sys_owned);
    end
  end

  wtn_clk_mux u_mux (
      .clk_a  (clk_sys),
      .rst_a  (rst),
      .clk_b  (clk_tst),
      .rst_b_n(rst_tst_n),
      .sel_b  (request_tst),
      .force_a(force_sys),
      .clk_out(mux_clk),
      .on_b   (on_tst)
  );

  // capture schedule
  always_comb begin
    train_t offset;
    train_total_cfg = train_length(capture);
    offset = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (capture.stagger) begin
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

  // group enables
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group_next
    assign sys_enable[g] = sys_owned &&
        (rst || occ_if.func || (!occ_if.stop && (occ_if.shift || train_enable[g])));
    assign group_next[g] = sys_enable[g] || (run_tst && tst_phase);
  end

  // clocked by the gated clock itself; rst enters through sys_enable because the clock may be clk_tst
  always_ff @(posedge mux_clk) begin
    group_enable <= group_next;
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_gate
    // group_hold keeps an enable left over from a forced or lost tester clock off the first clk_sys edge
    assign gate_enable[g] = group_enable[g] && !group_hold;

    wtn_clk_gate u_gate (
        .clk    (mux_clk),
        .en     (gate_enable[g]),
        .test_en(1'b0),
        .gclk   (dom_clk[g])
    );
  end

  assign occ_if.train_busy = train_busy;
  assign occ_if.ate_on_tst = on_tst;
  // placeholder until the ate capture switch is built
  assign occ_if.on_sys = sys_owned && !on_tst;
  // verilator lint_off UNUSEDSIGNAL
  logic tst_shift_unused;
  assign tst_shift_unused = occ_if.tst_shift;
  // verilator lint_on UNUSEDSIGNAL

endmodule
