module wtn_fv_sync_pulse #(
    parameter int unsigned MAX_PHASE = 3,
    parameter int unsigned RESET_EDGES = 4,
    parameter int unsigned KNOWN_EDGES = 3,
    parameter int unsigned LATENCY = 6,
    parameter int unsigned HOLD_EDGES = 4
) (
    input logic gclk,
    input logic src_clk,
    input logic src_rst,
    input logic src_pulse,
    input logic dst_clk,
    input logic dst_rst,
    input logic dst_park
);

  localparam int unsigned PHASE_W = $clog2(MAX_PHASE + 1);
  localparam int unsigned EDGES_W = 4;
  localparam int unsigned COUNT_W = 3;

  logic               dst_pulse;
  logic               twin_pulse;
  logic               src_clk_last;
  logic               dst_clk_last;
  logic               src_rise;
  logic               dst_rise;
  logic [PHASE_W-1:0] src_phase;
  logic [PHASE_W-1:0] dst_phase;
  logic [EDGES_W-1:0] src_reset_edges;
  logic [EDGES_W-1:0] dst_reset_edges;
  logic [EDGES_W-1:0] dst_edges_after_reset;
  logic               started;
  logic               known;
  logic               src_rst_last;
  logic               src_pulse_last;
  logic               dst_rst_last;
  logic               dst_pulse_last;
  logic               cleared_last;
  logic               edge_last;
  logic               sent;
  logic               delivered;
  logic               masked;
  logic               cleared;
  logic [COUNT_W-1:0] old_count;
  logic [COUNT_W-1:0] new_count;
  logic [COUNT_W-1:0] owed;
  logic [COUNT_W-1:0] old_next;
  logic [COUNT_W-1:0] new_next;
  logic [COUNT_W-1:0] owed_next;
  logic               take_old;
  logic               take_new;
  logic               take_owed;
  logic [EDGES_W-1:0] dst_since_event;
  logic [EDGES_W-1:0] waiting;

  wtn_sync_pulse u_dut (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_pulse(src_pulse),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_pulse(dst_pulse)
  );

  // a second copy from its own unknown start, which must agree once the resets have acted
  wtn_sync_pulse u_twin (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_pulse(src_pulse),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_pulse(twin_pulse)
  );

  // gclk flops are turned into solver-step flops by formalff in the .sby, so they see every step
  // Clocks toggle at least every MAX_PHASE steps. dst_clk may also be parked low for any time
  // while dst_park is high, as clk_tst can be.
  always_ff @(posedge gclk) begin
    src_clk_last <= src_clk;
    dst_clk_last <= dst_clk;
    src_phase <= src_clk != src_clk_last ? '0 : src_phase + 1'b1;
    if (dst_clk != dst_clk_last) begin
      dst_phase <= '0;
    end else if (!dst_park) begin
      dst_phase <= dst_phase + 1'b1;
    end
  end

  assign src_rise = src_clk && !src_clk_last;
  assign dst_rise = dst_clk && !dst_clk_last;

  initial begin
    src_phase = '0;
    dst_phase = '0;
    src_reset_edges = '0;
    dst_reset_edges = '0;
    dst_edges_after_reset = '0;
    old_count = '0;
    new_count = '0;
    owed = '0;
    dst_since_event = EDGES_W'(2);
    waiting = '0;
  end

  always_comb begin
    assume (src_phase < PHASE_W'(MAX_PHASE));
    assume (dst_phase < PHASE_W'(MAX_PHASE));
    assume (!(dst_park && dst_clk));
  end

  // both sides are reset at power-up for RESET_EDGES edges of their own clock, and at any of
  // their edges afterwards
  always_ff @(posedge gclk) begin
    if (src_rise && src_reset_edges != EDGES_W'(RESET_EDGES)) begin
      src_reset_edges <= src_reset_edges + 1'b1;
    end
    if (dst_rise && dst_reset_edges != EDGES_W'(RESET_EDGES)) begin
      dst_reset_edges <= dst_reset_edges + 1'b1;
    end
    if (dst_rise && src_reset_edges >= EDGES_W'(2) &&
        dst_edges_after_reset != EDGES_W'(KNOWN_EDGES)) begin
      dst_edges_after_reset <= dst_edges_after_reset + 1'b1;
    end
  end

  assign started = src_reset_edges >= EDGES_W'(RESET_EDGES) &&
      dst_reset_edges >= EDGES_W'(RESET_EDGES);

  // Both copies agree from KNOWN_EDGES destination edges after the second source edge of the
  // power-up reset, also when dst_clk was parked until then. The second, because the first
  // edge counted may be an artefact of the unknown start.
  assign known = started && dst_edges_after_reset >= EDGES_W'(KNOWN_EDGES);

  // inputs of a clock domain change only at its rising edge and are sampled there
  always_ff @(posedge gclk) begin
    src_rst_last   <= src_rst;
    src_pulse_last <= src_pulse;
    dst_rst_last   <= dst_rst;
    dst_pulse_last <= dst_pulse;
    cleared_last   <= u_dut.src_in_reset_dst;
    edge_last      <= u_dut.dst_toggle ^ u_dut.dst_seen;
  end

  always_comb begin
    if (!src_rise) begin
      assume (src_rst == src_rst_last);
      assume (src_pulse == src_pulse_last);
    end
    if (!dst_rise) begin
      assume (dst_rst == dst_rst_last);
    end
    if (src_reset_edges < EDGES_W'(RESET_EDGES)) begin
      assume (src_rst);
    end
    if (dst_reset_edges < EDGES_W'(RESET_EDGES)) begin
      assume (dst_rst);
    end
    if (!known) begin
      assume (!src_pulse);
    end
  end

  // Scoreboard, oldest first: events sent before the latest source reset (old), events in flight
  // at a destination reset or sent during one (new), and events owed. Old events may arrive up
  // to the second destination edge after the source edge that samples the reset, and are gone
  // at the third. New events may be lost only to a destination reset that masks their edge.
  // Owed events must arrive.
  logic [EDGES_W-1:0] dst_since_src_reset;
  logic event_since_src_reset;

  initial dst_since_src_reset = EDGES_W'(3);
  initial event_since_src_reset = 1'b0;

  always_ff @(posedge gclk) begin
    if (src_rise && src_rst_last) begin
      dst_since_src_reset <= '0;
    end else if (dst_rise && dst_since_src_reset != EDGES_W'(3)) begin
      dst_since_src_reset <= dst_since_src_reset + 1'b1;
    end
  end

  // a source reset that follows an event waits until the previous one has cleared the pair
  always_ff @(posedge gclk) begin
    if (src_rise && src_rst_last) begin
      event_since_src_reset <= 1'b0;
    end else if (sent) begin
      event_since_src_reset <= 1'b1;
    end
  end

  always_comb begin
    if (src_rst && !src_rst_last && (event_since_src_reset || sent)) begin
      assume (dst_since_src_reset == EDGES_W'(3));
    end
  end

  assign sent = known && src_rise && src_pulse_last && !src_rst_last;
  assign delivered = known && dst_rise && dst_pulse_last;
  assign cleared = known && dst_rise && !(src_rise && src_rst_last) &&
      dst_since_src_reset == EDGES_W'(2);
  assign masked = known && dst_rise && edge_last && dst_rst_last && !cleared_last;

  always_comb begin
    take_old  = 1'b0;
    take_new  = 1'b0;
    take_owed = 1'b0;
    if (delivered || masked) begin
      if (old_count != '0) begin
        take_old = 1'b1;
      end else if (new_count != '0) begin
        take_new = 1'b1;
      end else begin
        take_owed = 1'b1;
      end
    end
    old_next  = old_count - COUNT_W'(take_old);
    new_next  = new_count - COUNT_W'(take_new);
    owed_next = owed - COUNT_W'(take_owed);
    if (cleared) begin
      old_next = '0;
    end
    if (sent) begin
      if (dst_rst) begin
        new_next = new_next + 1'b1;
      end else begin
        owed_next = owed_next + 1'b1;
      end
    end
    if (src_rst) begin
      old_next  = old_next + new_next + owed_next;
      new_next  = '0;
      owed_next = '0;
    end else if (dst_rst) begin
      new_next  = new_next + owed_next;
      owed_next = '0;
    end
  end

  always_ff @(posedge gclk) begin
    old_count <= old_next;
    new_count <= new_next;
    owed <= owed_next;
  end

  always_comb begin
    if (delivered) begin
      a_pulse_has_source : assert (old_count != '0 || new_count != '0 || owed != '0);
    end
    if (masked) begin
      a_owed_not_masked : assert (old_count != '0 || new_count != '0);
    end
    a_pulses_in_flight : assert (owed <= COUNT_W'(3));
  end

  // source events are spaced by at least two destination edges
  always_ff @(posedge gclk) begin
    if (sent) begin
      dst_since_event <= '0;
    end else if (dst_rise && dst_since_event != EDGES_W'(2)) begin
      dst_since_event <= dst_since_event + 1'b1;
    end
  end

  // After a source reset the destination holds the pair cleared for a few edges, so a second
  // event waits for HOLD_EDGES destination edges after the first source edge out of the reset.
  logic src_rst_sampled;
  logic [EDGES_W-1:0] dst_since_release;
  logic [1:0] events_since_release;

  initial dst_since_release = EDGES_W'(HOLD_EDGES);
  initial events_since_release = '0;

  always_ff @(posedge gclk) begin
    if (src_rise) begin
      src_rst_sampled <= src_rst_last;
    end
    if (src_rise && src_rst_last) begin
      events_since_release <= '0;
    end else if (src_rise && src_rst_sampled) begin
      dst_since_release <= '0;
      events_since_release <= 2'(sent);
    end else begin
      if (dst_rise && dst_since_release != EDGES_W'(HOLD_EDGES)) begin
        dst_since_release <= dst_since_release + 1'b1;
      end
      if (sent && events_since_release != '1) begin
        events_since_release <= events_since_release + 1'b1;
      end
    end
  end

  always_comb begin
    if (sent) begin
      assume (dst_since_event >= EDGES_W'(2));
      if (events_since_release != '0) begin
        assume (dst_since_release >= EDGES_W'(HOLD_EDGES));
      end
    end
  end

  // the oldest owed event arrives by the LATENCY-th destination edge, counted outside resets
  always_ff @(posedge gclk) begin
    if (owed == '0 || take_owed || src_rst || dst_rst) begin
      waiting <= '0;
    end else if (dst_rise && waiting != EDGES_W'(LATENCY)) begin
      waiting <= waiting + 1'b1;
    end
  end

  always_comb begin
    a_pulse_delivered : assert (waiting < EDGES_W'(LATENCY));
  end

  // every flop, and so the pulse, is independent of the start values
  always_comb begin
    if (known) begin
      a_pulse_known : assert (dst_pulse == twin_pulse);
      a_state_known :
      assert ({
        u_dut.src_reset_last,
        u_dut.src_reset_cross,
        u_dut.src_toggle,
        u_dut.src_reset_caught,
        u_dut.src_reset_stage,
        u_dut.u_sync.stage,
        u_dut.dst_seen
      } == {
        u_twin.src_reset_last,
        u_twin.src_reset_cross,
        u_twin.src_toggle,
        u_twin.src_reset_caught,
        u_twin.src_reset_stage,
        u_twin.u_sync.stage,
        u_twin.dst_seen
      });
    end
  end

  // reachability, for the cover task: owed events sent while the source reset still holds the
  // destination and in the first destination cycle after a destination reset, both delivered
  logic sent_in_clear;
  logic sent_after_dst_reset;
  logic [EDGES_W-1:0] dst_since_reset;

  initial dst_since_reset = EDGES_W'(2);

  always_ff @(posedge gclk) begin
    if (dst_rst) begin
      dst_since_reset <= '0;
    end else if (dst_rise && dst_since_reset != EDGES_W'(2)) begin
      dst_since_reset <= dst_since_reset + 1'b1;
    end
  end

  initial sent_in_clear = 1'b0;
  initial sent_after_dst_reset = 1'b0;

  always_ff @(posedge gclk) begin
    if (src_rst || dst_rst || take_owed) begin
      sent_in_clear <= 1'b0;
      sent_after_dst_reset <= 1'b0;
    end else if (sent && owed == '0) begin
      sent_in_clear <= u_dut.src_in_reset_dst;
      sent_after_dst_reset <= dst_since_reset == EDGES_W'(1);
    end
  end

  always_comb begin
    c_owed_sent_in_source_clear : cover (delivered && take_owed && sent_in_clear);
    c_owed_sent_after_dst_reset : cover (delivered && take_owed && sent_after_dst_reset);
    c_new_masked : cover (masked && take_new);
    c_old_delivered : cover (delivered && take_old);
    c_old_cleared : cover (cleared && old_count != '0);
  end

endmodule
