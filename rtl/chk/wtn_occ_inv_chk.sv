module wtn_occ_inv_chk
  import wtn_pkg::*;
(
    input logic                          clk_sys,
    input logic                          rst,
    input logic                          func,
    input logic                          shift,
    input logic                          capture,
    input logic                          stop,
    input logic                          on_sys,
    input cfg_capture_t                  capture_cfg,
    input logic         [NUM_GROUPS-1:0] shift_phase,
    input logic         [NUM_GROUPS-1:0] dom_clk
);

  // Times are kept as whole femtoseconds, the finest step of any build, so that the levels
  // compare exactly whatever time unit the build gives.
  localparam real FEMTOSECOND = 1ps / 1000.0;

  function automatic longint now();
    return longint'($realtime / FEMTOSECOND);
  endfunction

  // At 64 MHz the two clk_sys levels are 7,812 and 7,813 ps long, which a precision coarser than
  // 1 ps cannot hold. Such a precision rounds the literal or the delay below to 0 or to a whole
  // step. Verilator rounds the delay to the precision of the whole simulation only, which is the
  // one that the measurements depend on.
  initial begin
    #1ps;
    a_time_precision :
    assert (FEMTOSECOND > 0.0 && now() == 1000)
    else $fatal(1, "wtn_occ_inv_chk needs a time precision of 1 ps or finer");
  end

  function automatic string ps_text(input longint length);
    if (length % 1000 == 0) return $sformatf("%0d ps", length / 1000);
    return $sformatf("%0.3f ps", real'(length) / 1000.0);
  endfunction

  localparam int unsigned TRAIN_W = 5;
  localparam int unsigned RISE_W = 8;

  typedef logic [TRAIN_W-1:0] train_t;

  // Start values are given here because the benches randomize every flop at time 0, and the
  // checks must stay off until the first reset.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  longint sys_rise_time = 0;
  longint sys_fall_time = 0;
  longint sys_high = 0;
  longint sys_low = 0;
  // verilator lint_on PROCASSINIT
  logic sys_measured;
  logic [NUM_GROUPS-1:0] pulse;
  logic [NUM_GROUPS-1:0] pulse_fall;
  logic [NUM_GROUPS-1:0] fall_allowed;

  // inputs as the last clk_sys edge sampled them
  logic rst_sampled;
  logic func_sampled;
  logic shift_sampled;
  logic capture_sampled;
  logic stop_sampled;
  logic on_sys_sampled;
  logic other_sampled;

  logic train_active;
  train_t train_cycle;
  train_t train_total;
  train_t [NUM_GROUPS-1:0] group_first;
  train_t [NUM_GROUPS-1:0] group_end;
  logic [NUM_GROUPS-1:0] expected;

  // Pulses are counted on dom_clk itself and read at the falling clk_sys edge, half a period
  // after the rising edge that carried them, to stay clear of the clock race.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_rise
    logic [RISE_W-1:0] rises;
    logic [RISE_W-1:0] rises_seen;

    always_ff @(posedge dom_clk[g]) begin
      rises <= rises + 1'b1;
    end

    always_ff @(negedge clk_sys) begin
      rises_seen <= rises;
    end

    assign pulse[g] = rises != rises_seen;

    // the same count for the pulses that rise at a falling clk_sys edge
    logic [RISE_W-1:0] fall_rises;
    logic [RISE_W-1:0] fall_rises_seen;

    always_ff @(posedge dom_clk[g]) begin
      if (!clk_sys && on_sys) fall_rises <= fall_rises + 1'b1;
    end

    always_ff @(negedge clk_sys) begin
      fall_rises_seen <= fall_rises;
    end

    assign pulse_fall[g] = fall_rises != fall_rises_seen;
  end

  // A falling-phase shift pulse rises half a period after the edge that sampled its request, so
  // the requests of the last clk_sys edge say whether it may come.
  always_ff @(posedge clk_sys) begin
    fall_allowed <= shift_phase &
        {NUM_GROUPS{!rst && on_sys && shift && !stop && !func && !capture}};
  end

  // reference schedule from CFG_CAPTURE, one pulse per unmasked group in launch-on-shift
  always_comb begin
    train_t offset;
    offset = '0;
    train_total = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (capture_cfg.launch) begin
        train_total = TRAIN_W'(1);
      end else if (!capture_cfg.group_mask[g]) begin
        if (capture_cfg.stagger) begin
          train_total = train_total + TRAIN_W'(capture_cfg.pulses[g]);
        end else if (TRAIN_W'(capture_cfg.pulses[g]) > train_total) begin
          train_total = TRAIN_W'(capture_cfg.pulses[g]);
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
        group_first[g] = train_total - TRAIN_W'(capture_cfg.pulses[g]);
        group_end[g]   = train_total;
      end
      expected[g] = train_active && !capture_cfg.group_mask[g] &&
          train_cycle >= group_first[g] && train_cycle < group_end[g];
    end
  end

  // train model, one step per falling clk_sys edge
  always_ff @(negedge clk_sys) begin
    if (rst) reset_seen <= 1'b1;
    rst_sampled <= rst;
    func_sampled <= func;
    shift_sampled <= shift;
    capture_sampled <= capture;
    stop_sampled <= stop;
    on_sys_sampled <= on_sys;
    other_sampled <= rst_sampled || func_sampled || (shift_sampled && !stop_sampled);
    if (rst_sampled || stop_sampled) begin
      train_active <= 1'b0;
    end else if (train_active) begin
      train_cycle <= train_cycle + 1'b1;
      if (train_cycle + 1'b1 == train_total) train_active <= 1'b0;
    end else if (capture_sampled) begin
      train_active <= 1'b1;
      train_cycle  <= '0;
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_train
    a_train_pulse :
    assert property (@(negedge clk_sys) disable iff (rst_sampled || !reset_seen)
      on_sys_sampled |-> (pulse[g] == expected[g] || (other_sampled && !train_active)));
  end

  // capture trains pulse on rising edges only
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_capture_rising
    a_capture_rising :
    assert property (@(negedge clk_sys) disable iff (rst_sampled || !reset_seen)
      train_active |-> !pulse_fall[g]);
  end

  // clk_sys levels as last measured
  always @(posedge clk_sys) begin
    if (sys_fall_time != 0) sys_low <= now() - sys_fall_time;
    sys_rise_time <= now();
  end

  always @(negedge clk_sys) begin
    if (sys_rise_time != 0) sys_high <= now() - sys_rise_time;
    sys_fall_time <= now();
  end

  assign sys_measured = sys_high != 0 && sys_low != 0;

  // A dom_clk level copies the clk_sys level in which it starts, or a longer clk_tst level, so it
  // must last at least as long as that clk_sys level.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_level
    // verilator lint_off PROCASSINIT
    longint change_time = 0;
    logic   change_on_high = 1'b0;
    // verilator lint_on PROCASSINIT
    longint level_min;

    assign level_min = change_on_high ? sys_high : sys_low;

    // The concurrent checks sample change_time before the time step, so a runt whose two edges
    // fall in one time step is caught only by the immediate check in the edge process.
    always @(posedge dom_clk[g] or negedge dom_clk[g]) begin
      a_level_length :
      assert (!sys_measured || now() - change_time >= level_min)
      else
        $error("group %0d level of %s after a clk_sys %0s level of %s", g,
               ps_text(now() - change_time), change_on_high ? "high" : "low", ps_text(level_min));
      change_time <= now();
      change_on_high <= clk_sys;
    end

    a_high_length :
    assert property (@(negedge dom_clk[g]) !sys_measured || now() - change_time >= level_min);

    a_low_length :
    assert property (@(posedge dom_clk[g]) !sys_measured || now() - change_time >= level_min);

    // a pulse that rises at a falling clk_sys edge, and one whole period low between pulses of
    // the two kinds
    // verilator lint_off PROCASSINIT
    logic last_fall_kind = 1'b0;
    // verilator lint_on PROCASSINIT
    logic fall_kind;

    // tester pulses rise at any clk_sys level, but never while on_sys is set
    assign fall_kind = !clk_sys && on_sys;

    always @(posedge dom_clk[g]) begin
      if (reset_seen && fall_kind) begin
        a_fall_pulse_allowed :
        assert (fall_allowed[g])
        else $error("group %0d pulses at a falling clk_sys edge outside a falling-phase shift", g);
      end
      if (reset_seen && sys_measured && fall_kind != last_fall_kind) begin
        a_kind_gap :
        assert (now() - change_time >= sys_high + sys_low)
        else $error("group %0d low for %s between a rising-phase and a falling-phase pulse", g,
                    ps_text(now() - change_time));
      end
      last_fall_kind <= fall_kind;
    end
  end

endmodule

bind wtn_occ wtn_occ_inv_chk u_occ_inv_chk (
    .clk_sys(clk_sys),
    .rst(rst),
    .func(occ_if.func),
    .shift(occ_if.shift),
    .capture(occ_if.capture),
    .stop(occ_if.stop),
    .on_sys(occ_if.on_sys),
    .capture_cfg(ctrl_if.cfg.capture),
    .shift_phase(ctrl_if.cfg.shift.phase),
    .dom_clk(dom_clk)
);
