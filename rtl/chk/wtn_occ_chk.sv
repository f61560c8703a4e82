module wtn_occ_chk
  import wtn_pkg::*;
(
    input logic                          clk_sys,
    input logic                          clk_tst,
    input logic                          rst,
    input logic                          rst_tst,
    input logic                          func,
    input logic                          shift,
    input logic                          capture,
    input logic                          stop,
    input logic                          ate_sel_tst,
    input logic                          on_sys,
    input logic                          tst_shift,
    input logic                          train_busy,
    input logic                          train_start,
    input cfg_capture_t                  capture_cfg,
    input logic                          force_sys,
    input logic                          tst_stopped,
    input logic                          sys_owned,
    input logic         [NUM_GROUPS-1:0] sys_enable,
    input logic         [NUM_GROUPS-1:0] gate_enable,
    input logic                          open_sys,
    input logic                          open_tst,
    input logic                          mux_active_a,
    input logic                          mux_active_b,
    input logic                          mux_gate_a,
    input logic                          mux_gate_b,
    input logic                          request_tst,
    input logic                          rst_tst_sys,
    input logic         [NUM_GROUPS-1:0] shift_phase,
    input logic         [NUM_GROUPS-1:0] fall_enable,
    input logic         [NUM_GROUPS-1:0] rise_latched,
    input logic         [NUM_GROUPS-1:0] fall_latched,
    input logic         [NUM_GROUPS-1:0] capture_pulse
);

  localparam int unsigned RETURN_CYCLES = 48;

  logic [NUM_GROUPS-1:0] pulse;
  logic shift_last;
  logic reset_last;
  logic counting;
  logic [4:0] remaining;
  logic [NUM_GROUPS-1:0][PULSE_W:0] pulse_count;
  logic [NUM_GROUPS-1:0][PULSE_W:0] pulse_expected;
  logic [5:0] return_count;
  cfg_capture_t capture_cfg_last;
  logic cfg_held;

  // a group pulses at this clk_sys edge
  assign pulse = open_sys ? gate_enable : '0;

  // requests
  a_capture_idle :
  assert property (@(posedge clk_sys) disable iff (rst) capture |-> !train_busy);

  a_shift_or_capture :
  assert property (@(posedge clk_sys) disable iff (rst) !(shift && capture));

  a_shift_on_sys :
  assert property (@(posedge clk_sys) disable iff (rst) shift |-> on_sys);

  a_capture_on_sys :
  assert property (@(posedge clk_sys) disable iff (rst) capture |-> on_sys);

  // clock source
  a_force_only_at_end :
  assert property (@(posedge clk_sys) disable iff (rst) force_sys |-> !ate_sel_tst);

  // the force is decided on the stop seen one edge earlier, which a tester reset may clear
  // in the edge that sets force_sys
  a_force_only_stopped :
  assert property (@(posedge clk_sys) disable iff (rst) $rose(force_sys) |-> $past(tst_stopped));

  a_gates_exclusive_sys :
  assert property (@(posedge clk_sys) disable iff (rst) !(mux_active_a && mux_active_b));

  a_gates_exclusive_tst :
  assert property (@(posedge clk_tst) disable iff (rst) !(mux_active_a && mux_active_b));

  a_open_exclusive_sys :
  assert property (@(posedge clk_sys) !(open_sys && open_tst));

  a_open_exclusive_tst :
  assert property (@(posedge clk_tst) !(open_sys && open_tst));

  // the enables held by the two gate latches
  a_latches_exclusive_sys :
  assert property (@(posedge clk_sys) disable iff (rst) !(mux_gate_a && mux_gate_b));

  a_latches_exclusive_tst :
  assert property (@(posedge clk_tst) disable iff (rst) !(mux_gate_a && mux_gate_b));

  // clk_sys owns the output again within RETURN_CYCLES of the request for clk_tst dropping
  always_ff @(posedge clk_sys) begin
    if (rst || rst_tst_sys || request_tst || open_sys) begin
      return_count <= '0;
    end else if (return_count != '1) begin
      return_count <= return_count + 1'b1;
    end
  end

  a_returns_to_sys :
  assert property (@(posedge clk_sys) return_count < 6'(RETURN_CYCLES));

  a_sys_opens_closed :
  assert property (@(posedge clk_sys) $rose(open_sys) |-> !mux_active_b);

  // no tester edge passes once on_sys is seen, nor one edge later
  a_on_sys_no_tester :
  assert property (@(posedge clk_tst) on_sys |-> !open_tst ##1 !open_tst);

  // tester pulses: tst_shift sampled at one tester edge pulses every group at the next
  always_ff @(posedge clk_tst) begin
    shift_last <= tst_shift;
    reset_last <= rst_tst;
  end

  a_tester_pulse_on_shift :
  assert property (@(posedge clk_tst) disable iff (rst_tst)
      open_tst && gate_enable != '0 |-> shift_last);

  a_tester_shift_pulses :
  assert property (@(posedge clk_tst) disable iff (rst_tst || reset_last)
      open_tst && shift_last |-> gate_enable == '1);

  // group enables on clk_sys
  a_func_runs :
  assert property (@(posedge clk_sys) disable iff (rst) sys_owned && func |=> sys_enable == '1);

  // a falling-phase group takes its shift on the falling gate instead
  a_shift_pulses :
  assert property (@(posedge clk_sys) disable iff (rst)
      sys_owned && shift && !stop |=> (sys_enable | $past(shift_phase)) == '1);

  a_stop_quiet :
  assert property (@(posedge clk_sys) disable iff (rst)
      sys_owned && stop && !func |=> sys_enable == '0);

  a_idle_quiet :
  assert property (@(posedge clk_sys) disable iff (rst)
      sys_owned && !func && !shift && !capture && !train_busy |=> sys_enable == '0);

  // the schedule is loaded one edge after CFG_CAPTURE changes
  always_ff @(posedge clk_sys) begin
    capture_cfg_last <= capture_cfg;
  end

  assign cfg_held = capture_cfg == capture_cfg_last;

  // a masked group pulses only for a shift or the functional clock
  a_masked_quiet :
  assert property (@(posedge clk_sys) disable iff (rst)
      cfg_held && !func && !shift |=> (sys_enable & capture_cfg_last.group_mask) == '0);

  // falling-phase shift
  // fall_enable sampled at an edge was taken half a period after the one before, from the
  // requests sampled here
  a_fall_shift_pulses :
  assert property (@(posedge clk_sys) disable iff (rst)
      sys_owned && !request_tst && shift && !stop && !func && !capture && !train_busy
      |-> (fall_enable | sys_enable | ~shift_phase) == '1);

  a_fall_only_in_shift :
  assert property (@(posedge clk_sys) disable iff (rst)
      fall_enable != '0 |-> sys_owned && shift && !stop && !func && !capture);

  a_fall_only_phase :
  assert property (@(posedge clk_sys) disable iff (rst) (fall_enable & ~shift_phase) == '0);

  a_fall_stop_quiet :
  assert property (@(posedge clk_sys) disable iff (rst) stop || func |-> fall_enable == '0);

  a_fall_tester_quiet :
  assert property (@(posedge clk_sys) disable iff (rst) !open_sys |-> fall_enable == '0);

  a_capture_rising :
  assert property (@(posedge clk_sys) disable iff (rst) train_busy |-> fall_enable == '0);

  // the two gates of a group never hold an enable in the same half period, at either edge
  a_enables_exclusive_rise :
  assert property (@(posedge clk_sys) disable iff (rst) (sys_enable & fall_enable) == '0);

  a_enables_exclusive_fall :
  assert property (@(negedge clk_sys) disable iff (rst) (sys_enable & fall_enable) == '0);

  a_latches_exclusive_rise :
  assert property (@(posedge clk_sys) disable iff (rst) (rise_latched & fall_latched) == '0);

  a_latches_exclusive_fall :
  assert property (@(negedge clk_sys) disable iff (rst) (rise_latched & fall_latched) == '0);

  // A rising pulse at edge e comes from sys_enable sampled at e, and the falling pulse half a
  // period after e from fall_enable sampled at e. Neither is followed by one of the other gate
  // within a period.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_spacing
    a_rise_then_quiet :
    assert property (@(posedge clk_sys) disable iff (rst) pulse[g] |-> !fall_enable[g]);

    a_fall_then_quiet :
    assert property (@(posedge clk_sys) disable iff (rst) fall_enable[g] |=> !pulse[g]);
  end

  // capture_pulse marks exactly the pulses of a capture train
  a_capture_pulse_in_train :
  assert property (@(posedge clk_sys) disable iff (rst) !counting |-> capture_pulse == '0);

  a_capture_pulse_is_pulse :
  assert property (@(posedge clk_sys) disable iff (rst) (capture_pulse & ~pulse) == '0);

  a_capture_pulse_every :
  assert property (@(posedge clk_sys) disable iff (rst)
      counting && !$past(func) && !$past(shift) |-> capture_pulse == pulse);

  c_capture_pulse_one_group :
  cover property (@(posedge clk_sys) disable iff (rst) $onehot(capture_pulse));
  c_capture_pulse_los :
  cover property (@(posedge clk_sys) disable iff (rst) capture_cfg.launch && capture_pulse != '0);

  a_stop_ends_train :
  assert property (@(posedge clk_sys) disable iff (rst) stop |=> !train_busy);

  // launch-on-shift: one pulse on every unmasked group at the edge after the strobe is taken
  a_los_capture_taken :
  assert property (@(posedge clk_sys) disable iff (rst)
      capture_cfg.launch && capture && !stop |-> train_start);

  a_los_capture_pulse :
  assert property (@(posedge clk_sys) disable iff (rst)
      capture_cfg.launch && cfg_held && train_start && !func
      |=> sys_enable == ~capture_cfg_last.group_mask);

  a_los_single_pulse :
  assert property (@(posedge clk_sys) disable iff (rst)
      capture_cfg.launch && train_start ##1 !func && !shift |=> sys_enable == '0);

  a_los_train_ends :
  assert property (@(posedge clk_sys) disable iff (rst)
      capture_cfg.launch && train_start |-> ##2 !train_busy);

  // exactly the programmed pulses per group in each train, one in launch-on-shift
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (capture_cfg.group_mask[g]) begin
        pulse_expected[g] = '0;
      end else if (capture_cfg.launch) begin
        pulse_expected[g] = (PULSE_W + 1)'(1);
      end else begin
        pulse_expected[g] = capture_cfg.pulses[g];
      end
    end
  end

  always_ff @(posedge clk_sys) begin
    if (rst || stop) begin
      counting <= 1'b0;
      remaining <= '0;
      pulse_count <= '0;
    end else if (train_start) begin
      counting <= 1'b1;
      remaining <= capture_cfg.launch ? 5'd1 : train_length(capture_cfg);
      pulse_count <= '0;
    end else if (counting) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        pulse_count[g] <= pulse_count[g] + (PULSE_W + 1)'(pulse[g]);
        if (remaining == 5'd1) begin
          a_train_count :
          assert (pulse_count[g] + (PULSE_W + 1)'(pulse[g]) == pulse_expected[g])
          else
            $error(
                "group %0d: %0d capture pulses, expected %0d",
                g,
                pulse_count[g] + (PULSE_W + 1)'(pulse[g]),
                pulse_expected[g]
            );
        end
      end
      remaining <= remaining - 1'b1;
      counting  <= remaining != 5'd1;
    end
  end

endmodule

bind wtn_occ wtn_occ_chk u_occ_chk (
    .clk_sys     (clk_sys),
    .clk_tst     (clk_tst),
    .rst         (rst),
    .rst_tst     (rst_tst),
    .func        (occ_if.func),
    .shift       (occ_if.shift),
    .capture     (occ_if.capture),
    .stop        (occ_if.stop),
    .ate_sel_tst (occ_if.ate_sel_tst),
    .on_sys      (occ_if.on_sys),
    .tst_shift   (occ_if.tst_shift),
    .train_busy  (train_busy),
    .train_start (train_start),
    .capture_cfg (capture),
    .force_sys   (force_sys),
    .tst_stopped (tst_stopped),
    .sys_owned   (sys_owned),
    .sys_enable  (sys_enable),
    .gate_enable (gate_enable),
    .open_sys    (open_sys),
    .open_tst    (open_tst),
    .mux_active_a(u_mux.active_a),
    .mux_active_b(u_mux.active_b && !u_mux.block_now),
    .mux_gate_a  (u_mux.u_gate_a.enable_latched),
    .mux_gate_b  (u_mux.u_gate_b.enable_latched),
    .request_tst (request_tst),
    .rst_tst_sys (rst_tst_sys),
    .shift_phase (shift_phase),
    .fall_enable (fall_enable),
    .rise_latched({
      g_gate[3].u_gate.enable_latched,
      g_gate[2].u_gate.enable_latched,
      g_gate[1].u_gate.enable_latched,
      g_gate[0].u_gate.enable_latched
    }),
    .fall_latched({
      g_gate[3].u_gate_fall.enable_latched,
      g_gate[2].u_gate_fall.enable_latched,
      g_gate[1].u_gate_fall.enable_latched,
      g_gate[0].u_gate_fall.enable_latched
    }),
    .capture_pulse(occ_if.capture_pulse)
);
