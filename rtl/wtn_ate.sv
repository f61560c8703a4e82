module wtn_ate
  import wtn_pkg::*;
(
    input logic clk_sys,
    input logic rst,
    input logic clk_tst,
    input logic rst_tst_n,

    wtn_ate_if.ate  ate_if,
    wtn_mask_if.cmp mask_if,
    wtn_occ_if.ate  occ_if,

    input  logic [ATE_CHANNELS-1:0] ate_si,
    output logic [ATE_CHANNELS-1:0] ate_so,
    input  logic [  NUM_CHAINS-1:0] dom_so,
    wtn_prpg_if.dec                 prpg_if
);

  comp_cfg_t cfg;

  localparam int unsigned CYCLE_W = LEN_W;
  localparam int unsigned PERIOD_W = $bits(cfg.patterns);
  localparam int unsigned MASK_INDEX_W = $clog2(MASK_LOAD_CYCLES);

  typedef enum logic [2:0] {
    FRAME_IDLE,
    FRAME_MASK,
    FRAME_WARMUP,
    FRAME_SHIFT,
    FRAME_CAPTURE,
    FRAME_DONE,
    FRAME_OVERRUN
  } frame_e;

  typedef logic [CYCLE_W-1:0] cycle_t;

  typedef struct packed {
    logic overrun;
    logic done;
    logic running;
  } framer_events_t;

  logic rst_tst;
  logic tst_clear;
  logic entered_tst;
  logic ended_tst;
  logic ack_tst;
  logic framer_rst;
  logic sys_running;
  logic sys_reset_tst;
  logic ended_sys;
  logic ended_sys_n;

  frame_e state;
  frame_e state_next;
  cycle_t count;
  cycle_t count_next;
  logic [PERIOD_W-1:0] period;
  logic [PERIOD_W-1:0] period_next;
  logic start;
  logic phase_last;
  logic final_period;
  logic tst_shift;
  logic pulse_due;
  logic last_due;
  logic ack_seen;
  logic request_valid;
  logic request_ready;
  logic request_pending;
  framer_events_t events_tst;

  logic dec_clear;
  logic dec_step;
  logic mask_load;

  framer_events_t events_sys;
  framer_events_t events_seen;
  logic events_stale;

  assign cfg = ate_if.cfg;

  // tester-side resets
  // Both rise at once, so the framer and the compactor take them at the first edge of a clock
  // parked through the reset and never run from the state that they held before it.
  wtn_rst_sync #(
      .STAGES(2),
      .CATCH_PULSES(1'b1),
      .ASSERT_AT_ONCE(1'b1)
  ) u_rst_tst (
      .clk     (clk_tst),
      .rst_n_in(rst_tst_n),
      .rst     (rst_tst)
  );

  // A system reset ends the session without an 'ended' event, so the framer takes the system
  // reset through a copy of its own. The copy is caught asynchronously, so a reset of one
  // clk_sys cycle is not missed, and it acts once clk_tst runs.
  wtn_rst_sync #(
      .STAGES(2),
      .CATCH_PULSES(1'b1),
      .ASSERT_AT_ONCE(1'b1)
  ) u_sys_reset_sync (
      .clk     (clk_tst),
      .rst_n_in(sys_running),
      .rst     (sys_reset_tst)
  );

  assign sys_running = ~rst;

  // The ended event is taken as a reset too, so that a framer parked when its session ended is
  // reset at the first edge after the restart, before the next session can arm it.
  always_ff @(posedge clk_sys) begin
    if (rst) begin
      ended_sys <= 1'b0;
    end else begin
      ended_sys <= ate_if.ended;
    end
  end

  assign ended_sys_n = ~ended_sys;

  wtn_rst_sync #(
      .STAGES(2),
      .CATCH_PULSES(1'b1),
      .ASSERT_AT_ONCE(1'b1)
  ) u_ended_reset (
      .clk     (clk_tst),
      .rst_n_in(ended_sys_n),
      .rst     (ended_tst)
  );

  assign tst_clear  = ~rst_tst_n;
  assign framer_rst = rst_tst | ended_tst | sys_reset_tst;

  // session events into clk_tst
  // Not reset, so that entered_tst is current two edges after clk_tst starts, before the framer
  // leaves a reset taken while clk_tst was parked. The session that a reset ends has cleared
  // ENTERED before the framer leaves the reset, so a high entered_tst after it is the next one.
  wtn_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES)
  ) u_entered_sync (
      .clk(clk_tst),
      .rst(1'b0),
      .d  (ate_if.entered),
      .q  (entered_tst)
  );

  wtn_sync_pulse u_ack_sync (
      .src_clk  (clk_sys),
      .src_rst  (rst),
      .src_pulse(ate_if.capture_ack),
      .dst_clk  (clk_tst),
      .dst_rst  (rst_tst),
      .dst_pulse(ack_tst)
  );

  // framer
  assign start = state == FRAME_IDLE && entered_tst && ate_si == ATE_START_CODE;
  assign final_period = period == cfg.patterns;

  always_comb begin
    case (state)
      FRAME_MASK: phase_last = count == cycle_t'(MASK_LOAD_CYCLES - 1);
      FRAME_WARMUP: phase_last = count == cycle_t'(cfg.warmup) - cycle_t'(1);
      FRAME_SHIFT: phase_last = count == cfg.chain_len - cycle_t'(1);
      FRAME_CAPTURE: phase_last = count == cycle_t'(cfg.k) - cycle_t'(1);
      default: phase_last = 1'b0;
    endcase
  end

  always_comb begin
    state_next  = state;
    count_next  = count + cycle_t'(1);
    period_next = period;
    case (state)
      FRAME_IDLE: begin
        count_next  = '0;
        period_next = '0;
        if (start) begin
          state_next = FRAME_MASK;
        end
      end
      FRAME_MASK: begin
        if (phase_last) begin
          count_next = '0;
          state_next = cfg.warmup != '0 ? FRAME_WARMUP : FRAME_SHIFT;
        end
      end
      FRAME_WARMUP: begin
        if (phase_last) begin
          count_next = '0;
          state_next = FRAME_SHIFT;
        end
      end
      FRAME_SHIFT: begin
        if (phase_last) begin
          count_next = '0;
          state_next = final_period ? FRAME_DONE : FRAME_CAPTURE;
        end
      end
      FRAME_CAPTURE: begin
        if (phase_last) begin
          count_next = '0;
          if (ack_seen || ack_tst) begin
            state_next  = FRAME_MASK;
            period_next = period + PERIOD_W'(1);
          end else begin
            state_next = FRAME_OVERRUN;
          end
        end
      end
      default: begin
        count_next = count;
      end
    endcase
  end

  // the capture request leaves at the last shift pulse edge
  assign request_valid = (last_due && state == FRAME_CAPTURE) || request_pending;

  always_ff @(posedge clk_tst) begin
    if (framer_rst) begin
      state <= FRAME_IDLE;
      count <= '0;
      period <= '0;
      tst_shift <= 1'b0;
      pulse_due <= 1'b0;
      last_due <= 1'b0;
      ack_seen <= 1'b0;
      request_pending <= 1'b0;
    end else begin
      state <= state_next;
      count <= count_next;
      period <= period_next;
      tst_shift <= state_next == FRAME_SHIFT;
      pulse_due <= tst_shift;
      last_due <= tst_shift && phase_last;
      ack_seen <= state == FRAME_CAPTURE && (ack_seen || ack_tst);
      request_pending <= request_valid && !request_ready && state_next == FRAME_CAPTURE;
    end
  end

  // asynchronous clear on purpose: clk_tst may be parked, and a flag that powered up set would
  // reach the system domain as a start, a done or an overrun
  always_ff @(posedge clk_tst or posedge tst_clear) begin
    if (tst_clear) begin
      events_tst <= '0;
    end else if (framer_rst) begin
      events_tst <= '0;
    end else begin
      events_tst.running <= events_tst.running | start;
      events_tst.done <= events_tst.done | (last_due && state == FRAME_DONE);
      events_tst.overrun <= events_tst.overrun | (state_next == FRAME_OVERRUN);
    end
  end

  assign occ_if.tst_shift = tst_shift;

  // injection into the shared generator, and the compactor
  assign dec_clear = state == FRAME_MASK;
  assign dec_step = state == FRAME_WARMUP || state == FRAME_SHIFT;
  assign mask_load = state == FRAME_MASK;

  wtn_dec u_dec (
      .clear  (dec_clear),
      .step   (dec_step),
      .ate_si (ate_si),
      .prpg_if(prpg_if)
  );

  wtn_cmp #(
      .MASK_INDEX_W(MASK_INDEX_W)
  ) u_cmp (
      .clk       (clk_tst),
      .rst       (framer_rst),
      .mask_load (mask_load),
      .mask_index(count[MASK_INDEX_W-1:0]),
      .ate_si    (ate_si),
      .ate_mask  (mask_if.ate_mask),
      .unload    (pulse_due),
      .dom_so    (dom_so),
      .ate_so    (ate_so)
  );

  // capture request into clk_sys
  // the handshake carries no data
  // verilator lint_off UNUSEDSIGNAL
  logic request_word;
  // verilator lint_on UNUSEDSIGNAL
  logic capture_take;

  wtn_sync_handshake #(
      .WIDTH(1),
      .SRC_ASYNC_RESET(1'b1)
  ) u_capture_sync (
      .src_clk         (clk_tst),
      .src_rst         (tst_clear),
      .src_valid       (request_valid),
      .src_data        (1'b1),
      .src_ready       (request_ready),
      .dst_clk         (clk_sys),
      .dst_rst         (rst),
      .src_in_reset_dst(ate_if.tst_reset),
      .dst_valid       (capture_take),
      .dst_data        (request_word)
  );

  // a request still in flight when the session's end starts is dropped
  assign ate_if.capture_req = capture_take & ate_if.entered;

  // system side
  wtn_rst_sync #(
      .STAGES(2),
      .CATCH_PULSES(1'b1)
  ) u_tst_reset_sync (
      .clk     (clk_sys),
      .rst_n_in(rst_tst_n),
      .rst     (ate_if.tst_reset)
  );

  // not reset, so that the flags that the tester side still holds are seen through a system reset
  wtn_sync #(
      .WIDTH ($bits(framer_events_t)),
      .STAGES(SYNC_STAGES)
  ) u_events_sync (
      .clk(clk_sys),
      .rst(1'b0),
      .d  (events_tst),
      .q  (events_sys)
  );

  always_ff @(posedge clk_sys) begin
    if (rst) begin
      events_seen <= '0;
    end else begin
      events_seen <= events_sys;
    end
  end

  // Flags that a system reset or the ended event finds set belong to the session that it ended,
  // and with clk_tst parked the framer clears them only when clk_tst restarts. They are dropped
  // until the flags are seen clear.
  always_ff @(posedge clk_sys) begin
    if (rst || ate_if.ended) begin
      events_stale <= 1'b1;
    end else if (events_sys == '0) begin
      events_stale <= 1'b0;
    end
  end

  // events are dropped while the tester domain is in reset
  assign ate_if.running = events_sys.running & ~events_stale & ~ate_if.tst_reset;
  assign ate_if.done = events_sys.done & ~events_seen.done & ~events_stale & ~ate_if.tst_reset;
  assign ate_if.overrun = events_sys.overrun & ~events_seen.overrun & ~events_stale &
      ~ate_if.tst_reset;

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{cfg.start, cfg.stop, ate_if.scan_select, events_seen.running};
  // verilator lint_on UNUSEDSIGNAL

endmodule
