module wtn_qch
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,

    wtn_ctrl_if.cfg_rd ctrl,
    wtn_qch_if.qch qch,
    wtn_xctl_if.qch xctl,

    input  logic qaccept_n,
    input  logic qdeny,
    input  logic qactive,
    output logic qreq_n,
    output logic dom_rst_n
);

  localparam int unsigned STEP_W = 9;
  localparam int unsigned TIMER_W = 24;
  localparam int unsigned RETRY_W = 4;

  // domain reset sequence steps, counted from x0 (or from the end of a system reset)
  localparam logic [STEP_W-1:0] RESET_ASSERT_STEP = STEP_W'(SE_SETTLE - 1);
  localparam logic [STEP_W-1:0] TEST_RELEASE_STEP = STEP_W'(SE_SETTLE + RESET_SETTLE - 1);
  localparam logic [STEP_W-1:0] ISOLATION_RELEASE_STEP = TEST_RELEASE_STEP + STEP_W'(1);
  // the internal reset ends one edge after rst_sys_n is sampled high, which is step 1
  localparam logic [STEP_W-1:0] POST_RESET_STEP = STEP_W'(1);

  typedef enum logic [3:0] {
    Q_RESET_SEQ,
    Q_LOCKOUT,
    Q_RUN,
    Q_REQUEST,
    Q_DENIED,
    Q_RETRY_WAIT,
    Q_DENY_END,
    Q_STOPPED,
    Q_EXIT,
    Q_RELEASE
  } qch_state_e;

  qch_state_e state;
  logic qreq_n_reg;
  logic dom_rst_n_reg;
  logic [STEP_W-1:0] step;
  logic [7:0] hold_target;
  logic [TIMER_W-1:0] timer;
  logic [RETRY_W-1:0] retry_count;
  logic dropped;
  logic timed_out;
  logic exit_timed_out;
  logic watchdog_fired;
  logic [COUNT_W-1:0] elapsed;

  logic accept_sync_n;
  logic deny_sync;
  logic active_sync;

  logic accepted;
  logic sequencing;
  logic hold_done;
  logic timer_expired;
  logic retry_expired;
  logic owned;
  logic give_up;

  // input synchronizers
  wtn_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_sync_accept (
      .clk(clk),
      .rst(rst),
      .d  (qaccept_n),
      .q  (accept_sync_n)
  );

  wtn_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_deny (
      .clk(clk),
      .rst(rst),
      .d  (qdeny),
      .q  (deny_sync)
  );

  wtn_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_active (
      .clk(clk),
      .rst(rst),
      .d  (qactive),
      .q  (active_sync)
  );

  assign accepted = !accept_sync_n;
  assign sequencing = (state == Q_RESET_SEQ) || (state == Q_EXIT);
  assign hold_done = step == (ISOLATION_RELEASE_STEP + STEP_W'(hold_target));
  assign timer_expired = timer == (ctrl.cfg.qtimeout - TIMER_W'(1));
  assign retry_expired = timer == (TIMER_W'(ctrl.cfg.qch.retry_wait) - TIMER_W'(1));
  assign owned = (state == Q_STOPPED) || (state == Q_EXIT);
  assign give_up = dropped || timed_out;

  // channel state machine
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= Q_RESET_SEQ;
      qreq_n_reg <= 1'b1;
      dom_rst_n_reg <= 1'b0;
      step <= POST_RESET_STEP;
      hold_target <= CFG_QCH_RESET.reset_hold;
      timer <= '0;
      retry_count <= '0;
      dropped <= 1'b0;
      timed_out <= 1'b0;
      exit_timed_out <= 1'b0;
    end else begin
      if (qch.cancel) dropped <= 1'b1;

      unique case (state)
        Q_RESET_SEQ, Q_EXIT: begin
          step <= step + STEP_W'(1);
          if (step == RESET_ASSERT_STEP) dom_rst_n_reg <= 1'b0;
          if (hold_done) begin
            dom_rst_n_reg <= 1'b1;
            if (state == Q_EXIT) begin
              qreq_n_reg <= 1'b1;
              timer <= '0;
              exit_timed_out <= 1'b0;
              state <= Q_RELEASE;
            end else begin
              state <= Q_LOCKOUT;
            end
          end
        end

        Q_LOCKOUT: begin
          if (accept_sync_n && !deny_sync) state <= Q_RUN;
        end

        Q_RUN: begin
          if (qch.request) begin
            qreq_n_reg <= 1'b0;
            timer <= '0;
            retry_count <= '0;
            dropped <= 1'b0;
            timed_out <= 1'b0;
            state <= Q_REQUEST;
          end
        end

        Q_REQUEST: begin
          if (accepted) begin
            if (give_up) begin
              qreq_n_reg <= 1'b1;
              timer <= '0;
              exit_timed_out <= 1'b0;
              state <= Q_RELEASE;
            end else begin
              state <= Q_STOPPED;
            end
          end else if (deny_sync) begin
            qreq_n_reg <= 1'b1;
            if (give_up || (retry_count == ctrl.cfg.qch.retries)) begin
              state <= Q_DENY_END;
            end else begin
              retry_count <= retry_count + RETRY_W'(1);
              state <= Q_DENIED;
            end
          end else if (!timed_out) begin
            timer <= timer + TIMER_W'(1);
            if (timer_expired) timed_out <= 1'b1;
          end
        end

        Q_DENIED: begin
          if (qch.cancel || dropped) begin
            state <= Q_DENY_END;
          end else if (!deny_sync) begin
            timer <= '0;
            if (ctrl.cfg.qch.retry_wait == '0) begin
              qreq_n_reg <= 1'b0;
              state <= Q_REQUEST;
            end else begin
              state <= Q_RETRY_WAIT;
            end
          end
        end

        Q_RETRY_WAIT: begin
          if (qch.cancel || dropped) begin
            state <= Q_RUN;
          end else if (retry_expired) begin
            qreq_n_reg <= 1'b0;
            timer <= '0;
            state <= Q_REQUEST;
          end else begin
            timer <= timer + TIMER_W'(1);
          end
        end

        Q_DENY_END: begin
          if (!deny_sync) state <= Q_RUN;
        end

        Q_STOPPED: begin
          if (qch.exit) begin
            step <= '0;
            hold_target <= ctrl.cfg.qch.reset_hold;
            state <= Q_EXIT;
          end
        end

        Q_RELEASE: begin
          if (accept_sync_n) begin
            state <= Q_RUN;
          end else if (!exit_timed_out) begin
            timer <= timer + TIMER_W'(1);
            if (timer_expired) exit_timed_out <= 1'b1;
          end
        end

        default: state <= Q_RESET_SEQ;
      endcase
    end
  end

  // session watchdog, counting edges from the accept like CYCLES
  always_ff @(posedge clk) begin
    if (rst) begin
      elapsed <= '0;
      watchdog_fired <= 1'b0;
    end else begin
      if (qch.enter) begin
        elapsed <= COUNT_W'(SYNC_STAGES);
        watchdog_fired <= 1'b0;
      end else if (owned) begin
        elapsed <= elapsed + COUNT_W'(1);
      end
      if (qch.watchdog) watchdog_fired <= 1'b1;
    end
  end

  // events
  assign qch.enter = (state == Q_REQUEST) && accepted && !give_up;
  assign qch.finish = ((state == Q_REQUEST) && accepted && give_up) || ((state == Q_EXIT) && hold_done);
  assign qch.denied = (state == Q_REQUEST) && !accepted && deny_sync && !give_up
      && (retry_count == ctrl.cfg.qch.retries);
  assign qch.deny_end = (state == Q_DENY_END) && !deny_sync;
  assign qch.timeout = ((state == Q_REQUEST) && !accepted && !deny_sync && !timed_out && timer_expired)
      || ((state == Q_RELEASE) && !accept_sync_n && !exit_timed_out && timer_expired);
  // an ate session has no prediction (PREDICT 0) and no session watchdog
  assign qch.watchdog = owned && !qreq_n_reg && !watchdog_fired && (qch.predict != '0)
      && (elapsed == qch.predict);
  assign qch.released = (state == Q_RELEASE) && accept_sync_n;

  assign qch.ready = (state == Q_RUN) && accept_sync_n && !deny_sync;
  assign qch.lockout = (state == Q_RESET_SEQ) || (state == Q_LOCKOUT);
  assign qch.deny_wait = (state == Q_DENIED) || (state == Q_RETRY_WAIT) || (state == Q_DENY_END);
  assign qch.wake = active_sync;

  assign xctl.enter = qch.enter;
  assign xctl.release_test = sequencing && (step == TEST_RELEASE_STEP);
  assign xctl.release_isolation = sequencing && (step == ISOLATION_RELEASE_STEP);

  assign qreq_n = qreq_n_reg;
  assign dom_rst_n = dom_rst_n_reg;

endmodule
