`timescale 1ps / 1ps

module ate_tb;
  import wtn_pkg::*;

  // clk_sys edges fall on odd and clk_tst edges on even picoseconds, so they never coincide
  localparam int unsigned SYS_HALF = 7813;
  localparam int unsigned SYS_PERIOD = 2 * SYS_HALF;
  localparam int unsigned TST_HALF_MIN = 14000;
  localparam int unsigned TST_HALF_SPREAD = 1500;
  localparam int unsigned TST_HALF_NOMINAL = 15630;
  localparam int unsigned STOP_POLL = 1000;
  localparam int unsigned END_DELAY = 40;
  localparam int CONTROL_LAG = 4;
  localparam int START_LIMIT = 8;

  logic clk_sys;
  logic clk_tst;
  logic rst;
  logic rst_tst_n;
  logic tst_run;
  logic [ATE_CHANNELS-1:0] ate_si;
  logic [ATE_CHANNELS-1:0] ate_so;
  logic [NUM_CHAINS-1:0] dom_so;
  logic [NUM_CHAINS-1:0] ate_mask;

  wtn_ate_if ate_if ();
  wtn_mask_if mask_if ();
  wtn_occ_if occ_if ();
  wtn_prpg_if prpg_if ();

  assign mask_if.ate_mask   = ate_mask;
  assign mask_if.chain_mask = '0;

  wtn_ate u_ate (
      .clk_sys  (clk_sys),
      .rst      (rst),
      .clk_tst  (clk_tst),
      .rst_tst_n(rst_tst_n),
      .ate_if   (ate_if),
      .mask_if  (mask_if),
      .occ_if   (occ_if),
      .ate_si   (ate_si),
      .ate_so   (ate_so),
      .dom_so   (dom_so),
      .prpg_if  (prpg_if)
  );

  int unsigned tst_half;
  string test_name;
  int unsigned seed;
  int unsigned errors;
  int unsigned checks;

  task automatic error(input string text);
    errors++;
    if (errors < 40) $display("[%0t] error: %s", $time, text);
  endtask

  // clocks
  initial begin
    clk_sys = 1'b0;
    forever begin
      #SYS_HALF clk_sys = 1'b1;
      #SYS_HALF clk_sys = 1'b0;
    end
  end

  // the tester parks clk_tst low while tst_run is clear
  int unsigned tst_offset;
  initial begin
    clk_tst = 1'b0;
    wait (tst_half != 0);
    #(2 * tst_offset);
    forever begin
      #tst_half;
      while (!tst_run) #STOP_POLL;
      clk_tst = 1'b1;
      #tst_half clk_tst = 1'b0;
    end
  end

  // reference functions, from the framing rules of the specification
  function automatic logic [LFSR_WIDTH-1:0] spread(input logic [ATE_CHANNELS-1:0] channels);
    logic [LFSR_WIDTH-1:0] stages;
    stages = '0;
    for (int k = 0; k < ATE_CHANNELS; k++) stages[8*k] = channels[k];
    return stages;
  endfunction

  // chains observed under one mask word (1 = observed)
  function automatic logic [NUM_CHAINS-1:0] word_observe(input logic [31:0] word);
    logic [NUM_CHAINS-1:0] observe;
    int unsigned index;
    observe = '1;
    case (word[25:24])
      2'd1: begin
        for (int n = 0; n < 3; n++) begin
          index = word[8*n+:8];
          if (index < NUM_CHAINS) observe[index] = 1'b0;
        end
      end
      2'd2: begin
        observe = '0;
        index   = word[7:0];
        if (index < NUM_CHAINS) observe[index] = 1'b1;
      end
      default: ;
    endcase
    return observe;
  endfunction

  function automatic logic [ATE_CHANNELS-1:0] compact(input logic [NUM_CHAINS-1:0] so,
                                                      input logic [NUM_CHAINS-1:0] observe);
    logic [ATE_CHANNELS-1:0] channels;
    channels = '0;
    for (int i = 0; i < NUM_CHAINS; i++) if (observe[i]) channels[i%ATE_CHANNELS] ^= so[i];
    return channels;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] random_chains();
    logic [NUM_CHAINS-1:0] bits;
    for (int n = 0; n < NUM_CHAINS; n += 32) bits[n+:32] = $urandom();
    return bits;
  endfunction

  // session configuration
  int warmup;
  int chain_len;
  int k;
  int patterns;
  int period_len;
  logic [31:0] mask_word[];

  // tester reference
  int n;
  longint edge_time[int];
  logic [ATE_CHANNELS-1:0] si_at[int];
  logic [NUM_CHAINS-1:0] so_at[int];
  bit started;
  int start_edge;
  int c;
  int period_limit;
  bit limit_from_overrun;
  bit junk_start;
  int start_floor;
  int code_from;
  int code_to;
  int quiet_until;
  longint running_grace;
  logic [31:0] word_now;
  logic [NUM_CHAINS-1:0] observe_at[int];
  int last_pulse_edge[int];
  int unsigned pulses_checked;
  int unsigned so_nonzero;

  // generator controls as each edge takes them, and what the bench expected at that edge
  logic clear_at[int];
  logic step_at[int];
  logic [LFSR_WIDTH-1:0] inject_at[int];
  bit clear_expected[int];
  bit step_expected[int];
  int period_at[int];
  int controls_due[$];
  int unsigned clears_checked;
  int unsigned steps_checked;
  int unsigned held_checked;

  function automatic int period_of(input int e);
    return (e - c - 1) / period_len;
  endfunction

  function automatic int offset_of(input int e);
    return (e - c - 1) % period_len;
  endfunction

  // edge e samples ate_si for a shift
  function automatic bit shift_edge(input int e);
    int o;
    if (!started || e <= c || period_of(e) > period_limit) return 0;
    o = offset_of(e);
    return o >= 4 + warmup && o < 4 + warmup + chain_len;
  endfunction

  // edge e steps the generator with ate_si injected
  function automatic bit step_edge(input int e);
    int o;
    if (!started || e <= c || period_of(e) > period_limit) return 0;
    o = offset_of(e);
    return o >= 4 && o < 4 + warmup + chain_len;
  endfunction

  function automatic bit mask_edge(input int e);
    if (!started || e <= c || period_of(e) > period_limit) return 0;
    return offset_of(e) < 4;
  endfunction

  // per tester edge: check what edge n set, then drive what edge n+1 samples
  always @(posedge clk_tst) begin
    n++;
    edge_time[n] = $time;
    // read before the framer's flops take the edge
    clear_at[n]  = prpg_if.ate_clear;
    step_at[n]   = prpg_if.ate_step;
    inject_at[n] = prpg_if.ate_inject;
  end

  always @(negedge clk_tst) begin
    check_edge(n);
    drive_edge(n + 1);
  end

  task automatic check_edge(input int e);
    logic [ATE_CHANNELS-1:0] expected_so;
    int p;
    int o;
    if (started && e > c && period_of(e) <= period_limit) begin
      p = period_of(e);
      o = offset_of(e);
      if (o < 4) word_now[8*o+:8] = si_at[e];
      if (o == 3) observe_at[p] = word_observe(word_now) & ~ate_mask;
      if (o == 3 + warmup + chain_len) last_pulse_edge[p] = e + 1;
    end
    while (controls_due.size() > 0 && controls_due[0] <= e - CONTROL_LAG)
      check_controls(controls_due.pop_front());
    if (e <= quiet_until) return;
    checks++;

    if (occ_if.tst_shift !== shift_edge(e + 1))
      error($sformatf("edge %0d: tst_shift %b, expected %b", e, occ_if.tst_shift, shift_edge(e + 1)
            ));
    if (shift_edge(e + 1)) pulses_checked++;

    clear_expected[e+1] = mask_edge(e + 1);
    step_expected[e+1]  = step_edge(e + 1);
    period_at[e+1]      = started && e + 1 > c ? period_of(e + 1) : -1;
    controls_due.push_back(e + 1);

    expected_so = '0;
    if (shift_edge(e - 1)) expected_so = compact(so_at[e], observe_at[period_of(e-1)]);
    if (ate_so !== expected_so)
      error($sformatf("edge %0d: ate_so %h, expected %h", e, ate_so, expected_so));
    if (expected_so != '0) so_nonzero++;
  endtask

  // In the round trip sweep the bench learns of an overrun only from its strobe, some clk_sys
  // cycles after the framer took it, so the next period's first mask-load edges are expected
  // before it is known. The controls are therefore compared CONTROL_LAG edges late, and an edge
  // of a period that the overrun cut off is expected to carry neither clear nor step.
  task automatic check_controls(input int e);
    bit clear;
    bit step;
    logic [LFSR_WIDTH-1:0] inject;
    bit held;
    string where;
    where = period_at[e] < 0 ? $sformatf("edge %0d", e) :
        $sformatf("edge %0d, period %0d, offset %0d", e, period_at[e], offset_of(e));
    held   = period_at[e] > period_limit;
    clear  = clear_expected[e] && !held;
    step   = step_expected[e] && !held;
    inject = step ? spread(si_at[e]) : '0;
    if (clear_at[e] !== clear || step_at[e] !== step)
      error($sformatf("%s: ate_clear %b ate_step %b, expected %b %b", where, clear_at[e],
                      step_at[e], clear, step));
    if (inject_at[e] !== inject)
      error($sformatf("%s: ate_inject %h, expected %h", where, inject_at[e], inject));
    if (clear) clears_checked++;
    if (step) steps_checked++;
    if (held) held_checked++;
    clear_at.delete(e);
    step_at.delete(e);
    inject_at.delete(e);
    clear_expected.delete(e);
    step_expected.delete(e);
    period_at.delete(e);
  endtask

  task automatic drive_edge(input int e);
    logic [ATE_CHANNELS-1:0] value;
    int p;
    int o;
    // idle bytes: near misses of the start code, and the code itself where it must be ignored
    case ($urandom_range(
        3
    ))
      0: value = ATE_START_CODE ^ ATE_CHANNELS'(1 << $urandom_range(ATE_CHANNELS - 1));
      1: value = junk_start ? ATE_START_CODE : ~ATE_START_CODE;
      default: value = ATE_CHANNELS'($urandom());
    endcase
    if (!junk_start && value == ATE_START_CODE) value = ATE_START_CODE ^ 8'h01;
    if (e >= code_from && e <= code_to) value = ATE_START_CODE;
    if (!started && e == start_edge) value = ATE_START_CODE;
    if (mask_edge(e)) begin
      p = period_of(e);
      o = offset_of(e);
      value = mask_word[p][8*o+:8];
    end
    si_at[e] = value;
    so_at[e] = random_chains();
    ate_si <= value;
    dom_so <= so_at[e];
    if (!started && e == start_edge) begin
      started = 1;
      c = e;
    end
  endtask

  // system side of wtn_ate_if
  longint sys_cycle;
  int unsigned ack_delay;
  int drop_request;
  longint ack_due[$];
  int requests;
  longint request_time[int];
  int unsigned done_count;
  longint done_time;
  int unsigned overrun_count;
  longint overrun_time;
  int unsigned done_total;
  int unsigned overrun_total;
  int unsigned done_mark;
  int unsigned overrun_mark;
  bit abort_now;
  bit in_session;
  bit end_pending;
  longint end_at;
  bit session_over;
  longint running_rise;
  longint ended_time;

  always @(posedge clk_sys) begin
    sys_cycle++;
    if (rst) begin
      ate_if.capture_ack <= 1'b0;
      ate_if.ended <= 1'b0;
      ate_if.entered <= 1'b0;
      ate_if.scan_select <= 1'b0;
    end else begin
      if (ate_if.capture_req) begin
        request_time[requests] = $time;
        if (requests != drop_request) ack_due.push_back(sys_cycle + ack_delay);
        requests++;
      end
      if (ate_if.done) begin
        done_count++;
        done_total++;
        done_time = $time;
      end
      if (ate_if.overrun) begin
        overrun_count++;
        overrun_total++;
        overrun_time = $time;
        if (limit_from_overrun) period_limit = (n - c - 1 - (4 + warmup + chain_len)) / period_len;
      end
      if (ate_if.running && running_rise == 0) running_rise = $time;
      if (ate_if.running && !started && $time > running_grace)
        error("running without a start code");

      ate_if.capture_ack <= 1'b0;
      if (ack_due.size() > 0 && ack_due[0] == sys_cycle + 1) begin
        void'(ack_due.pop_front());
        ate_if.capture_ack <= 1'b1;
      end

      // the session ends on done, overrun, a tester reset or an abort
      if (in_session && !end_pending &&
          (ate_if.done || ate_if.overrun || ate_if.tst_reset || abort_now)) begin
        end_pending = 1;
        end_at = sys_cycle + END_DELAY;
        ate_if.entered <= 1'b0;
      end
      ate_if.ended <= 1'b0;
      if (end_pending && end_at == sys_cycle + 1) begin
        ate_if.ended <= 1'b1;
        ate_if.scan_select <= 1'b0;
        end_pending  = 0;
        in_session   = 0;
        session_over = 1;
        ended_time   = $time;
      end
    end
  end

  // tester cycles between two times
  function automatic real tester_cycles(input longint from, input longint to);
    return real'(to - from) / real'(2 * tst_half);
  endfunction

  task automatic sys_ticks(input int count);
    repeat (count) @(posedge clk_sys);
  endtask

  task automatic tst_ticks(input int count);
    repeat (count) @(negedge clk_tst);
  endtask

  // new configuration and mask words; mode 0 unless masks is set
  task automatic configure(input int w, input int length, input int window, input int count,
                           input bit masks);
    comp_cfg_t cfg;
    warmup = w;
    chain_len = length;
    k = window;
    patterns = count;
    period_len = 4 + warmup + chain_len + k;
    mask_word = new[count + 1];
    foreach (mask_word[p]) begin
      mask_word[p] = $urandom();
      if (!masks) mask_word[p][25:24] = $urandom_range(1) ? 2'd0 : 2'd3;
      for (int b = 0; b < 3; b++) begin
        case ($urandom_range(
            7
        ))
          0: mask_word[p][8*b+:8] = 8'd255;
          1: mask_word[p][8*b+:8] = 8'($urandom_range(254, 160));
          2: mask_word[p][8*b+:8] = mask_word[p][7:0];
          default: mask_word[p][8*b+:8] = 8'($urandom_range(NUM_CHAINS - 1));
        endcase
      end
    end
    cfg = '0;
    cfg.start = 1'b1;
    cfg.chain_len = LEN_W'(chain_len);
    cfg.warmup = 4'(warmup);
    cfg.k = 6'(k);
    cfg.patterns = 16'(patterns);
    ate_if.cfg = cfg;
  endtask

  // enter, send the start code arm_delay tester edges after the framer must be armed, and wait
  // for the end
  task automatic run_session(input int arm_delay);
    enter_session(arm_delay);
    wait (session_over);
    tst_ticks(8);
    check_session_end();
  endtask

  // the framer must be armed 4 edges after ENTERED, and not before start_floor
  task automatic enter_session(input int arm_delay);
    int entered_edge;
    requests = 0;
    ack_due.delete();
    done_count = 0;
    overrun_count = 0;
    running_rise = 0;
    session_over = 0;
    period_limit = patterns;
    observe_at.delete();
    last_pulse_edge.delete();
    request_time.delete();
    @(posedge clk_sys);
    ate_if.entered <= 1'b1;
    ate_if.scan_select <= 1'b1;
    in_session = 1;
    #1;
    entered_edge = n;
    start_edge   = entered_edge + 4;
    if (start_edge < start_floor) start_edge = start_floor;
    start_edge += arm_delay;
  endtask

  task automatic check_session_end();
    int expected_requests;
    if (!started) return;
    if (running_rise == 0) error("running never rose");
    else if (running_rise < edge_time[c] || tester_cycles(edge_time[c], running_rise) > 3.0)
      error($sformatf(
            "running rose %.2f tester cycles after the start code edge",
            tester_cycles(
                edge_time[c], running_rise
            )
            ));
    expected_requests = period_limit == patterns ? patterns : period_limit + 1;
    if (requests != expected_requests)
      error($sformatf("%0d capture requests, expected %0d", requests, expected_requests));
    for (int p = 0; p < requests; p++) begin
      if (!last_pulse_edge.exists(p) || request_time[p] < edge_time[last_pulse_edge[p]])
        error($sformatf("capture request %0d before the last shift pulse", p));
    end
    if (period_limit == patterns) begin
      if (done_count != 1) error($sformatf("%0d done strobes, expected 1", done_count));
      else if (done_time < edge_time[last_pulse_edge[patterns]])
        error("done before the last shift pulse");
      if (overrun_count != 0) error("overrun in a session with every capture acknowledged");
    end else begin
      if (done_count != 0) error("done after an overrun");
      if (overrun_count != 1) error($sformatf("%0d overrun strobes, expected 1", overrun_count));
    end
    if (ate_if.running) error("running still high after ended");
    started = 0;
    start_edge = -1;
  endtask

  // request latency: last shift pulse edge to capture_req, in tester cycles
  real request_min;
  real request_max;
  task automatic note_request_latency();
    real latency;
    for (int p = 0; p < requests; p++) begin
      if (!last_pulse_edge.exists(p)) continue;
      latency = tester_cycles(edge_time[last_pulse_edge[p]], request_time[p]);
      if (latency < request_min) request_min = latency;
      if (latency > request_max) request_max = latency;
    end
  endtask

  // tests
  task automatic test_stream();
    for (int s = 0; s < 4; s++) begin
      configure($urandom_range(15), s == 3 ? MAX_CHAIN_LEN : $urandom_range(40, 1), $urandom_range(
                24, 15), $urandom_range(6, 2), 0);
      ate_mask = '0;
      for (int m = 0; m < 6; m++) ate_mask[$urandom_range(NUM_CHAINS-1)] = 1'b1;
      run_session($urandom_range(20));
      note_request_latency();
    end
  endtask

  task automatic test_masks();
    for (int s = 0; s < 3; s++) begin
      configure($urandom_range(3), $urandom_range(12, 1), 15, 12, 1);
      // every mode, an unused index and an index above 159
      for (int p = 0; p <= patterns; p++) mask_word[p][25:24] = 2'(p);
      mask_word[1][7:0] = 8'd255;
      mask_word[2][7:0] = 8'd200;
      mask_word[5][15:8] = 8'd255;
      ate_mask = s == 0 ? '0 : random_chains();
      run_session($urandom_range(5));
    end
  endtask

  task automatic test_start_code();
    configure(2, 6, 16, 2, 0);
    // start codes before arming are ignored
    junk_start = 1;
    start_edge = -1;
    tst_ticks(200);
    junk_start = 0;
    // wrong codes after arming are ignored: the start code comes late
    run_session($urandom_range(60, 20));
    // start code on the last edge at which the framer must be armed
    configure(0, 3, 15, 2, 0);
    run_session(0);
    // and after a session, again before arming
    junk_start = 1;
    tst_ticks(100);
    junk_start = 0;
  endtask

  // while the framer holds, the generator sees neither clear nor step
  task automatic test_overrun();
    int unsigned held_before;
    for (int s = 0; s < 2; s++) begin
      configure($urandom_range(4), $urandom_range(20, 1), 15, 5, 0);
      drop_request = s == 0 ? 1 : 0;
      held_before  = held_checked;
      fork
        run_session(2);
        begin
          wait (started);
          period_limit = drop_request;
          // start codes while held are ignored
          junk_start   = 1;
        end
      join
      if (held_checked == held_before) error("no edge checked after the overrun");
      junk_start   = 0;
      drop_request = -1;
    end
  endtask

  task automatic test_clock_stop();
    configure(3, 30, 16, 3, 0);
    fork
      run_session(3);
      begin
        // mid-shift of period 1 and in the capture window of period 1
        wait (started && n == c + 1 + period_len + 4 + warmup + 10);
        hold_check_stopped(60);
        wait (n == c + 1 + period_len + 4 + warmup + chain_len + 2);
        hold_check_stopped(50);
      end
    join
  endtask

  // stop clk_tst after a falling edge, check every output holds, then resume
  task automatic hold_check_stopped(input int sys_cycles);
    logic [ATE_CHANNELS-1:0] so_held;
    logic [LFSR_WIDTH+1:0] controls_held;
    logic shift_held;
    @(negedge clk_tst);
    tst_run = 1'b0;
    #(tst_half / 2);
    so_held = ate_so;
    controls_held = {prpg_if.ate_clear, prpg_if.ate_step, prpg_if.ate_inject};
    shift_held = occ_if.tst_shift;
    repeat (sys_cycles) begin
      @(posedge clk_sys);
      if (ate_so !== so_held || occ_if.tst_shift !== shift_held ||
          {prpg_if.ate_clear, prpg_if.ate_step, prpg_if.ate_inject} !== controls_held)
        error("outputs changed while clk_tst was stopped");
      checks++;
    end
    tst_run = 1'b1;
  endtask

  // the tester domain alone is reset in mid-shift, and a start code follows at once
  task automatic test_tester_reset();
    configure(1, 20, 16, 4, 0);
    fork
      run_session(1);
      begin
        int reset_edge;
        wait (started && n == c + 1 + period_len + 4 + warmup + 7);
        @(posedge clk_tst);
        #(tst_half / 2);
        rst_tst_n = 1'b0;
        reset_edge = n;
        // ate_so is 0 and the framer idle from the third edge that samples the reset
        quiet_until = n + 2;
        started = 0;
        running_grace = $time + 4 * SYS_PERIOD;
        fork
          begin
            tst_ticks(4);
            if (!ate_if.tst_reset) error("tst_reset not high with rst_tst_n low");
          end
          begin
            repeat (3) begin
              @(posedge clk_sys);
              if (ate_if.capture_req || ate_if.done || ate_if.overrun)
                error("event while the tester domain is in reset");
            end
          end
        join
        // start codes from the first edge that samples rst_tst_n high are ignored, because the
        // framer waits for the next session
        @(posedge clk_tst);
        #(tst_half / 2);
        rst_tst_n = 1'b1;
        code_from = n + 1;
        code_to   = n + 4;
        if (n - reset_edge < 3) error("reset shorter than planned");
      end
    join
    junk_start = 0;
    if (running_rise == 0) error("running never rose before the reset");
    tst_ticks(20);
    // a new session runs normally
    configure(2, 8, 15, 3, 0);
    run_session(3);
  endtask

  // a tester reset that no clk_tst edge samples clears the flags at once, and the framer is
  // cleared by ended at its first edges after the clock restarts
  task automatic test_tester_reset_stopped();
    configure(1, 20, 16, 4, 0);
    fork
      run_session(1);
      begin
        wait (started && n == c + 1 + period_len + 4 + warmup + 7);
        @(negedge clk_tst);
        tst_run = 1'b0;
        #(tst_half / 2);
        rst_tst_n = 1'b0;
        started = 0;
        running_grace = $time + 4 * SYS_PERIOD;
        sys_ticks(4);
        if (!ate_if.tst_reset) error("tst_reset not high with rst_tst_n low");
        if (ate_if.running) error("running not cleared with clk_tst stopped");
        sys_ticks(4);
        rst_tst_n = 1'b1;
        wait (session_over);
        sys_ticks(10);
        quiet_until = n + 3;
        junk_start = 1;
        tst_run = 1'b1;
      end
    join
    junk_start = 0;
    configure(0, 6, 15, 2, 0);
    run_session(2);
  endtask

  // ended in mid-shift resets the framer
  task automatic test_ended_reset();
    configure(0, 25, 16, 4, 0);
    fork
      run_session(2);
      begin
        wait (started && n == c + 1 + 2 * period_len + 4 + 12);
        @(posedge clk_sys);
        abort_now = 1;
        @(posedge clk_sys);
        abort_now = 0;
        wait (session_over);
        // the framer is idle no later than five tester edges after ended
        quiet_until = n + 5;
        started = 0;
        running_grace = $time + 6 * 2 * tst_half;
        junk_start = 1;
      end
    join
    tst_ticks(30);
    junk_start = 0;
    configure(1, 5, 15, 2, 0);
    run_session(0);
  endtask

  // capture round trip: the largest system-side delay that avoids an overrun at K
  task automatic test_round_trip();
    int unsigned last_clean;
    int unsigned first_overrun;
    real share;
    cfg_capture_t capture;
    capture = CFG_CAPTURE_RESET;
    last_clean = 0;
    first_overrun = 0;
    limit_from_overrun = 1;
    for (int delay = 16; delay <= 120; delay++) begin
      configure(0, 4, int'(ate_k_min(capture)), 12, 0);
      ack_delay = delay;
      run_session(1);
      note_request_latency();
      if (overrun_count == 0 && first_overrun == 0) last_clean = delay;
      if (overrun_count != 0 && first_overrun == 0) first_overrun = delay;
    end
    limit_from_overrun = 0;
    ack_delay = 10;
    share = real'(k) - real'(last_clean) * SYS_PERIOD / real'(2 * tst_half);
    $display("round trip at K = K_MIN = %0d, clk_tst %0d ps, clk_sys %0d ps:", k, 2 * tst_half,
             SYS_PERIOD);
    $display("  capture_req to capture_ack: no overrun up to %0d clk_sys cycles, first overrun %0d",
             last_clean, first_overrun);
    $display("  framer share (request out, ack back): %.2f tester cycles", share);
    if (last_clean == 0 || first_overrun == 0) error("no overrun threshold found in the sweep");
  endtask


  // Tests of resets taken while clk_tst is parked. Each seed picks where the next session's
  // ENTERED rises: before the restart (entry -1) or after restart edge 1 to 6.
  function automatic int seed_entry();
    return seed % 7 == 0 ? -1 : int'(seed % 7);
  endfunction

  // A start code that the framer ignores, or a start that running does not follow, ends the
  // session by an abort rather than a wait for its done strobe, and the framer is then expected
  // idle. The start is seen at the tester side, by the mask-load clear.
  task automatic run_armed_session(input int arm_delay);
    bit loading;
    fork
      run_session(arm_delay);
      begin
        wait (started);
        loading = 0;
        repeat (START_LIMIT) begin
          @(posedge clk_tst);
          loading |= prpg_if.ate_clear;
        end
        if (!loading || running_rise == 0) begin
          if (!loading) error($sformatf("start code at edge %0d ignored", c));
          else error($sformatf("no running within %0d edges of the start code", START_LIMIT));
          started = 0;
          @(posedge clk_sys);
          abort_now = 1;
          @(posedge clk_sys);
          abort_now = 0;
        end
      end
    join
  endtask

  // strobes from here on belong to the next session
  task automatic mark_strobes();
    done_mark = done_total;
    overrun_mark = overrun_total;
  endtask

  task automatic check_strobes();
    if (overrun_total != overrun_mark)
      error($sformatf("%0d overrun strobes after the reset", overrun_total - overrun_mark));
    if (done_total != done_mark + 1)
      error($sformatf("%0d done strobes after the reset, expected 1", done_total - done_mark));
  endtask

  // With clk_tst parked after a reset, ENTERED rises at entry and clk_tst restarts. Every edge
  // after the restart is checked, and start codes at the first four edges, which the framer
  // takes in reset, are ignored.
  task automatic restart_session(input int entry, input int arm_delay);
    int restart_edge;
    restart_edge = n;
    quiet_until = n;
    si_at[n+1] = ATE_START_CODE;
    ate_si <= ATE_START_CODE;
    code_from = n + 2;
    code_to = n + 4;
    start_floor = restart_edge + 5;
    fork
      begin
        if (entry < 0) begin
          wait (in_session);
          sys_ticks($urandom_range(12, 2));
        end
        tst_run = 1'b1;
      end
      begin
        if (entry > 0) wait (n == restart_edge + entry);
        run_armed_session(arm_delay);
      end
    join
    start_floor = 0;
    check_strobes();
  endtask

  // A system reset of the given clk_sys cycles ends the session without an ended event. The
  // running flag of that session must not be seen from the reset on.
  task automatic system_reset(input int cycles);
    @(posedge clk_sys);
    #2;
    rst = 1'b1;
    if (running_grace > $time) running_grace = $time;
    in_session = 0;
    end_pending = 0;
    ack_due.delete();
    sys_ticks(cycles);
    #2;
    rst = 1'b0;
    session_over = 1;
  endtask

  // a session restarted after a reset, then one more with clk_tst running
  task automatic restart_and_follow(input int entry);
    configure(0, 9, 15, 3, 0);
    restart_session(entry, 0);
    configure(2, 5, 16, 2, 0);
    run_session(2);
  endtask

  // park clk_tst after a falling edge in mid-shift of period 1
  task automatic park_in_shift();
    wait (started && n == c + 1 + period_len + 4 + warmup + 7);
    @(negedge clk_tst);
    tst_run = 1'b0;
    #(tst_half / 2);
    started = 0;
    mark_strobes();
  endtask

  // clk_tst parked from power-up through both resets, so the framer holds its power-up state
  task automatic test_power_up_parked();
    configure($urandom_range(3), $urandom_range(20, 1), 15, 3, 0);
    mark_strobes();
    restart_session(seed_entry(), $urandom_range(2));
    configure(1, 6, 16, 2, 0);
    run_session(1);
  endtask

  // a tester reset of 1 ns to 4 clk_sys cycles in mid-shift with clk_tst parked
  task automatic test_tester_reset_parked();
    configure(1, 20, 16, 4, 0);
    enter_session(1);
    park_in_shift();
    running_grace = $time + 4 * SYS_PERIOD;
    rst_tst_n = 1'b0;
    #(2 * $urandom_range(2 * SYS_PERIOD, 500));
    rst_tst_n = 1'b1;
    wait (session_over);
    sys_ticks($urandom_range(20, 2));
    restart_and_follow(seed_entry());
  endtask

  // a system reset of 1 to 4 clk_sys cycles in mid-shift with clk_tst parked
  task automatic test_system_reset_parked(input int entry);
    configure(1, 20, 16, 4, 0);
    enter_session(1);
    park_in_shift();
    running_grace = 64'h7fff_ffff_ffff_ffff;
    system_reset($urandom_range(4, 1));
    sys_ticks($urandom_range(20, 2));
    restart_and_follow(entry);
  endtask

  // The framer parked holding the done flag (even seeds) or the overrun flag (odd seeds) of a
  // session whose strobe has been taken, and a system reset before that session has ended or
  // after it. The system domain must not take either flag again.
  task automatic test_system_reset_held();
    int unsigned strobes;
    configure(0, 6, 16, 2, 0);
    if (seed % 2 == 1) drop_request = 0;
    enter_session(1);
    if (seed % 2 == 1) period_limit = 0;
    strobes = done_total + overrun_total;
    wait (done_total + overrun_total != strobes);
    @(negedge clk_tst);
    tst_run = 1'b0;
    #(tst_half / 2);
    started = 0;
    drop_request = -1;
    mark_strobes();
    running_grace = 64'h7fff_ffff_ffff_ffff;
    if (seed % 4 >= 2) begin
      wait (session_over);
      running_grace = ended_time + SYS_PERIOD;
      sys_ticks($urandom_range(10, 2));
    end else begin
      sys_ticks($urandom_range(END_DELAY / 2, 1));
    end
    system_reset($urandom_range(4, 1));
    sys_ticks($urandom_range(20, 2));
    restart_and_follow(seed_entry());
  endtask

  // A system reset of 1 to 4 clk_sys cycles with clk_tst running, in mid-shift, after the done
  // strobe or after the overrun strobe, by seed. The framer must be idle from the first edge
  // after the reset rises and ignore start codes up to the fourth edge after it falls. The next
  // session is entered at once and sends its start code at the fifth edge.
  task automatic test_system_reset_clocked();
    int unsigned strobes;
    int kind;
    kind = int'(seed % 3);
    configure(1, 12, 16, kind == 0 ? 4 : 2, 0);
    if (kind == 2) drop_request = 0;
    enter_session(1);
    if (kind == 2) period_limit = 0;
    if (kind == 0) begin
      wait (started && n == c + 1 + period_len + 4 + warmup + 5);
    end else begin
      strobes = done_total + overrun_total;
      wait (done_total + overrun_total != strobes);
    end
    sys_ticks($urandom_range(kind == 0 ? 2 : END_DELAY / 2, 0));
    drop_request = -1;
    mark_strobes();
    fork
      system_reset($urandom_range(4, 1));
      begin
        @(posedge rst);
        started = 0;
        quiet_until = n;
        code_from = n + 2;
      end
    join
    code_to = n + 4;
    start_floor = n + 5;
    run_armed_session(0);
    start_floor = 0;
    check_strobes();
  endtask

  // A tester reset in mid-shift with clk_tst running, asserted in a low phase. Start codes follow
  // from the edge after it while ENTERED of the interrupted session may still be high, and the
  // framer must wait for the next session.
  task automatic test_tester_reset_entered();
    int unsigned stale_codes;
    configure(1, 20, 16, 4, 0);
    enter_session(1);
    wait (started && n == c + 1 + period_len + 4 + warmup + 7);
    @(negedge clk_tst);
    #(2 * $urandom_range(tst_half / 2 - 500, 250));
    started = 0;
    quiet_until = n;
    running_grace = $time + 4 * SYS_PERIOD;
    junk_start = 1;
    si_at[n+1] = ATE_START_CODE;
    ate_si <= ATE_START_CODE;
    code_from = n + 2;
    code_to = n + 12;
    stale_codes = 0;
    fork
      begin
        rst_tst_n = 1'b0;
        if ($urandom_range(1)) #(2 * $urandom_range(SYS_HALF, 250));
        else #(2 * $urandom_range(3 * tst_half, SYS_HALF));
        rst_tst_n = 1'b1;
      end
      repeat (12) begin
        @(posedge clk_tst);
        if (ate_si == ATE_START_CODE && ate_if.entered) stale_codes++;
      end
    join
    wait (session_over);
    if (stale_codes == 0) error("no start code while ENTERED was high");
    tst_ticks(4);
    junk_start = 0;
    configure(0, 9, 15, 3, 0);
    run_session($urandom_range(2));
  endtask

  // A session aborted with clk_tst parked, two edges before an overrun (even seeds) or in
  // mid-shift (odd seeds), and the next session entered before the restart. The ended event
  // resets the framer from the first edge after the restart, and the running flag of the
  // aborted session must not be seen after the event.
  task automatic test_ended_parked();
    configure(0, 12, 16, 3, 0);
    enter_session(1);
    if (seed % 2 == 0) begin
      drop_request = 0;
      wait (started && n == c + period_len - 2);
    end else begin
      wait (started && n == c + 1 + period_len + 4 + warmup + 7);
    end
    @(negedge clk_tst);
    tst_run = 1'b0;
    #(tst_half / 2);
    started = 0;
    mark_strobes();
    running_grace = 64'h7fff_ffff_ffff_ffff;
    @(posedge clk_sys);
    abort_now = 1;
    @(posedge clk_sys);
    abort_now = 0;
    wait (session_over);
    running_grace = ended_time + SYS_PERIOD;
    drop_request = -1;
    sys_ticks($urandom_range(20, 2));
    configure(0, 9, 15, 3, 0);
    restart_session(-1, 0);
  endtask

  // A session aborted early in a shift of period 1 with clk_tst running, so that E, the edge
  // that samples the ended event, comes before the last shift pulse. The framer must be idle from
  // the first edge after E. The next session is entered at E + 2, start codes up to the fourth
  // edge after E + 1 are ignored, and the fifth starts the session. A later abort would leave the
  // period's capture request in flight at E, which the early ENTERED would pass on.
  task automatic test_ended_clocked();
    int abort_offset;
    configure(0, 30, 20, 4, 0);
    abort_offset = 4 + $urandom_range(3);
    enter_session(1);
    wait (started && n == c + 1 + period_len + abort_offset);
    mark_strobes();
    @(posedge clk_sys);
    abort_now = 1;
    @(posedge clk_sys);
    abort_now = 0;
    wait (session_over);
    @(posedge clk_sys);
    started = 0;
    quiet_until = n;
    running_grace = $time;
    @(posedge clk_sys);
    code_from = n + 2;
    code_to = n + 4;
    start_floor = n + 5;
    run_armed_session(0);
    start_floor = 0;
    check_strobes();
  endtask


  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    tst_half = TST_HALF_MIN + 2 * $urandom_range(TST_HALF_SPREAD);
    // the round trip is measured at the specified 32 MHz, drifting slowly through every phase
    if (test_name == "round_trip") tst_half = TST_HALF_NOMINAL;
    tst_offset = $urandom_range(15000);
    request_min = 1.0e9;
    request_max = 0.0;
    ack_delay = 10;
    drop_request = -1;
    start_edge = -1;
    quiet_until = 0;
    code_from = -1;
    code_to = -1;
    running_grace = 0;
    junk_start = 0;
    ate_mask = '0;
    ate_if.cfg = '0;
    // Both resets are asserted 1 ps after time 0 here, so the catch flops of the synchronizers
    // see an edge, as the level sets them in silicon. clk_tst stays parked through the reset.
    if (test_name == "power_up_parked") begin
      rst = 1'b0;
      rst_tst_n = 1'b1;
      #1;
    end
    rst = 1'b1;
    rst_tst_n = 1'b0;
    tst_run = test_name != "power_up_parked";
    ate_si = '0;
    dom_so = '0;
    quiet_until = 4;
    sys_ticks(8);
    rst = 1'b0;
    rst_tst_n = 1'b1;
    sys_ticks(16);

    case (test_name)
      "stream": test_stream();
      "masks": test_masks();
      "start_code": test_start_code();
      "overrun": test_overrun();
      "clock_stop": test_clock_stop();
      "tester_reset": test_tester_reset();
      "tester_reset_stopped": test_tester_reset_stopped();
      "ended_reset": test_ended_reset();
      "round_trip": test_round_trip();
      "power_up_parked": test_power_up_parked();
      "tester_reset_parked": test_tester_reset_parked();
      "system_reset_parked": test_system_reset_parked(seed_entry());
      "system_reset_running": test_system_reset_parked(-1);
      "system_reset_held": test_system_reset_held();
      "system_reset_clocked": test_system_reset_clocked();
      "ended_clocked": test_ended_clocked();
      "tester_reset_entered": test_tester_reset_entered();
      "ended_parked": test_ended_parked();
      default: error($sformatf("unknown test %s", test_name));
    endcase

    tst_ticks(8);
    while (controls_due.size() > 0 && controls_due[0] <= n) check_controls(controls_due.pop_front());
    if (request_max > 0.0)
      $display(
          "last shift pulse to capture_req: %.2f to %.2f tester cycles", request_min, request_max
      );
    $display("%0d edges checked, %0d shift pulses, %0d clear and %0d step edges, %0d nonzero ate_so",
             checks, pulses_checked, clears_checked, steps_checked, so_nonzero);
    if (checks == 0 || pulses_checked == 0 || clears_checked == 0 || steps_checked == 0)
      error("nothing compared");
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

  initial begin
    #(longint'(SYS_PERIOD) * 2000000);
    $display("error: cycle watchdog");
    $display("FAIL %s (cycle watchdog)", test_name);
    $finish;
  end

endmodule
