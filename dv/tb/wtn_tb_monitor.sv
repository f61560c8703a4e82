module wtn_tb_monitor
  import wtn_tb_pkg::*;
(
    input logic       clk_sys,
    input logic       rst_sys_n,
    input logic       clk_tst,
    input logic       ate_session,
    input logic       qreq_n,
    input logic       qaccept_n,
    input logic       qactive,
    input logic [3:0] dom_clk,
    input logic [3:0] dom_clk_port,
    input logic       dom_se,
    input logic       dom_rst_n,
    input logic       dom_test_mode,
    input logic       dom_iso_en,
    input logic       dom_hold_en,
    input logic       dom_mem_bypass,
    input logic [31:0] dom_tp_en,
    input logic       fault_det,
    input logic       fault_inf,
    input logic       irq,
    input logic       psel,
    input logic       penable,
    input logic       pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic       pready,
    input logic       pslverr
);

  // trace word of one edge, values just after it
  localparam int unsigned T_SE = 4;
  localparam int unsigned T_RST = 5;
  localparam int unsigned T_ISO = 6;
  localparam int unsigned T_HOLD = 7;
  localparam int unsigned T_BYPASS = 8;
  localparam int unsigned T_TEST = 9;
  localparam int unsigned T_QREQ = 10;
  localparam int unsigned T_QACCEPT = 11;
  localparam int unsigned T_DET = 12;
  localparam int unsigned T_INF = 13;
  localparam int unsigned T_IRQ = 14;

  longint unsigned edge_count = 0;
  bit armed;
  longint unsigned trace_start;
  logic [15:0] trace[$];
  logic [3:0] port_clocks[$];
  logic accept_sampled;
  logic active_sampled;
  longint unsigned active_edge;
  bit seen_active;

  // an ATE session holds the mux on clk_tst, or switches it, from edge 3 on
  // while dom_se is high, so up to a capture window or the exit
  bit owned;
  longint unsigned owned_edge0;
  bit tester_clock;

  // the system reset seen at the ports, from its first edge to r + 27
  bit reset_window;
  longint unsigned reset_first;

  // session measurement from the ports
  longint unsigned edge0;
  longint unsigned edge_end;
  bit seen_accept;
  bit seen_end;
  longint unsigned sessions;

  // control order at the ports, counted so that tests can see the checks ran
  logic [15:0] prior_word;
  logic [15:0] older_word;
  int unsigned samples_out_of_reset = 0;
  int unsigned iso_rises = 0;
  int unsigned iso_falls = 0;
  int unsigned reset_asserts = 0;
  int unsigned order_errors = 0;

  // clock phase measurement
  realtime rise_time[4];
  realtime fall_time[4];
  int unsigned pulses_total[4];
  int unsigned phase_errors;

  // CFG_SHIFT.PHASE as written over APB, and its value when the session was accepted.
  // Tests that write it through the register network report the value with note_phase.
  localparam logic [11:0] CFG_SHIFT_ADDR = 12'h058;
  logic [3:0] shift_phase = '0;
  logic [3:0] session_phase = '0;

  // dom_clk sampled a quarter period after the falling clk_sys edge before each
  // rising edge, kept beside the trace, so a falling-phase pulse is listed under
  // the rising edge that ends it
  logic [3:0] fall_clocks;
  logic [3:0] fall_trace[$];
  logic se_cycle;

  // groups pulsing together on one clk_sys edge in shift, counted per group set
  int unsigned shift_rise_sets[16];
  int unsigned shift_fall_sets[16];
  int unsigned edge_kind_errors;
  int unsigned falling_pulses;
  longint last_fall_edge;

  always @(posedge clk_sys) begin
    if (!rst_sys_n) shift_phase <= '0;
    else if (psel && penable && pready && pwrite && !pslverr && pstrb == 4'hF && paddr == CFG_SHIFT_ADDR)
      shift_phase <= pwdata[3:0];
  end

  function automatic void note_phase(logic [3:0] value);
    shift_phase = value;
  endfunction

  // CFG_TP.TP_ENABLE and ATE_TP as written over APB, and their values when the session was
  // accepted. Tests that write them through the register network report them with note_tp.
  localparam logic [11:0] CFG_TP_ADDR = 12'h05C;
  localparam logic [11:0] ATE_TP_ADDR = 12'h094;
  logic tp_enable = 1'b0;
  logic [31:0] ate_tp = '0;
  logic session_tp_enable = 1'b0;
  logic [31:0] session_ate_tp = '0;
  bit session_ate;

  always @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      tp_enable <= 1'b0;
      ate_tp <= '0;
    end else if (psel && penable && pready && pwrite && !pslverr && pstrb == 4'hF) begin
      if (paddr == CFG_TP_ADDR) tp_enable <= pwdata[0];
      if (paddr == ATE_TP_ADDR) ate_tp <= pwdata;
    end
  end

  function automatic void note_tp(logic enable, logic [31:0] ate_value);
    tp_enable = enable;
    ate_tp = ate_value;
  endfunction

  // dom_tp_en per edge, and the expected enables per slice in session order
  logic [31:0] tp_trace[$];
  logic [31:0] tp_expect[$];

  // configuration-free dom_tp_en rules
  logic [31:0] tp_prior = '0;
  logic [15:0] recent[4];
  logic [3:0] recent_fall[4];
  bit tp_set_in_session;
  longint tp_zero_edge;
  int unsigned tp_errors = 0;
  int unsigned tp_loads = 0;
  int unsigned tp_clears = 0;
  int unsigned tp_ate_sets = 0;
  int unsigned tp_reset_checks = 0;

  function automatic void tp_error(string message);
    tp_errors++;
    fail(message);
  endfunction

  always @(posedge clk_sys) begin
    edge_count <= edge_count + 1;
    accept_sampled <= qaccept_n;
    active_sampled <= qactive;
  end

  // sample a quarter period after every edge, clear of all transitions
  always @(posedge clk_sys) begin
    logic [15:0] word;
    longint unsigned this_edge;
    this_edge = edge_count + 1;
    #(SYS_HALF / 2);
    word = '0;
    word[3:0] = dom_clk;
    word[T_SE] = dom_se;
    word[T_RST] = dom_rst_n;
    word[T_ISO] = dom_iso_en;
    word[T_HOLD] = dom_hold_en;
    word[T_BYPASS] = dom_mem_bypass;
    word[T_TEST] = dom_test_mode;
    word[T_QREQ] = qreq_n;
    word[T_QACCEPT] = accept_sampled;
    word[T_DET] = fault_det;
    word[T_INF] = fault_inf;
    word[T_IRQ] = irq;
    samples_out_of_reset = rst_sys_n ? samples_out_of_reset + 1 : 0;
    // qreq_n rises at once when rst_sys_n falls, which can be before this
    // sample, so the mux state of the session is kept through the reset
    if (qreq_n && rst_sys_n) owned = 0;
    else if (!accept_sampled && !owned) begin
      owned = 1;
      owned_edge0 = this_edge;
      session_phase = shift_phase;
    end
    if (owned && this_edge == owned_edge0) begin
      session_tp_enable = tp_enable;
      session_ate_tp = ate_tp;
      session_ate = ate_session;
      tp_set_in_session = 0;
      tp_zero_edge = -1;
    end
    if (wtn_tb_pkg::armed) check_tp(word, this_edge);
    tp_prior = dom_tp_en;
    for (int n = 0; n < 3; n++) begin
      recent[n] = recent[n+1];
      recent_fall[n] = recent_fall[n+1];
    end
    recent[3] = word;
    recent_fall[3] = fall_clocks;
    if (armed && owned && !ate_session && se_cycle === 1'b1) shift_rise_sets[dom_clk]++;
    se_cycle = dom_se;
    tester_clock = ate_session && owned && this_edge >= owned_edge0 + 3 && dom_se;
    if (wtn_tb_pkg::armed) check_order(word, this_edge);
    older_word = prior_word;
    prior_word = word;
    if (armed) begin
      trace.push_back(word);
      tp_trace.push_back(dom_tp_en);
      port_clocks.push_back(dom_clk_port);
      fall_trace.push_back(fall_clocks);
      if (!seen_active && active_sampled) begin
        seen_active = 1;
        active_edge = this_edge;
      end
      if (!seen_accept && !accept_sampled && !qreq_n) begin
        seen_accept = 1;
        edge0 = this_edge;
      end else if (seen_accept && !seen_end && qreq_n) begin
        seen_end = 1;
        edge_end = this_edge;
        sessions++;
      end
    end
  end

  // dom_tp_en is 0 in reset from edge e1 + 2, outside an owned session, without TP_ENABLE and
  // before the first slice load (edge 3 in ATE). It changes to a nonzero value only at a slice
  // load, found from the ports as the fourth edge without a pulse after a shift with dom_se high,
  // at edge 5, or at edge 3 of an ATE session to ATE_TP. A change to 0 elsewhere must be x0,
  // two edges before dom_rst_n falls.
  function automatic void check_tp(logic [15:0] word, longint unsigned this_edge);
    bit in_reset;
    bit load_edge;
    longint rel;
    in_reset = reset_window && this_edge >= reset_first + 2;
    rel = longint'(this_edge) - longint'(owned_edge0);
    if (in_reset) begin
      tp_reset_checks++;
      if (dom_tp_en !== '0) tp_error($sformatf("dom_tp_en 0x%08h at reset edge %0d, expected 0 from e1 + 2", dom_tp_en,
                                               this_edge - reset_first));
      return;
    end
    // a system reset ends the session at once, and the enables may stay until e1 + 2
    if (reset_window && this_edge < reset_first + 2) return;
    if (dom_tp_en !== '0) begin
      if (!owned || !session_tp_enable || !word[T_TEST] || !word[T_ISO] || !word[T_RST]
          || rel < (session_ate ? 3 : 5))
        tp_error($sformatf("dom_tp_en 0x%08h at edge %0d (owned %b from %0d, TP_ENABLE %b, test %b iso %b rst_n %b)",
                           dom_tp_en, this_edge, owned, owned_edge0, session_tp_enable, word[T_TEST], word[T_ISO],
                           word[T_RST]));
      else if (session_ate && dom_tp_en !== session_ate_tp)
        tp_error($sformatf("dom_tp_en 0x%08h at ATE edge %0d, ATE_TP 0x%08h", dom_tp_en, rel, session_ate_tp));
      tp_set_in_session = 1;
    end
    if (owned && session_ate && rel == 3) begin
      tp_ate_sets++;
      if (dom_tp_en !== (session_tp_enable ? session_ate_tp : '0))
        tp_error($sformatf("dom_tp_en 0x%08h at edge 3 of an ATE session, expected 0x%08h", dom_tp_en,
                           session_tp_enable ? session_ate_tp : '0));
    end
    if (!owned || dom_tp_en === tp_prior) return;
    load_edge = 1;
    for (int n = 1; n < 4; n++)
      if (recent[n][T_SE] !== 1'b1 || recent[n][3:0] !== 4'h0 || recent_fall[n] !== 4'h0) load_edge = 0;
    if (word[T_SE] !== 1'b1 || word[3:0] !== 4'h0 || fall_clocks !== 4'h0) load_edge = 0;
    if ((recent[0][3:0] | recent_fall[0]) === 4'h0) load_edge = 0;
    if (session_ate) begin
      if (dom_tp_en !== '0 && rel != 3)
        tp_error($sformatf("dom_tp_en changed to 0x%08h at ATE edge %0d", dom_tp_en, rel));
    end else if (rel == 5 || load_edge) begin
      tp_loads++;
    end else if (dom_tp_en !== '0) begin
      tp_error($sformatf("dom_tp_en changed to 0x%08h at edge %0d, which is no slice load", dom_tp_en, rel));
    end
    if (dom_tp_en === '0 && !(rel == 5 || (load_edge && !session_ate))) tp_zero_edge = longint'(this_edge);
  endfunction

  // exit domain reset, x0 two edges before
  function automatic void check_tp_clear(longint unsigned this_edge);
    if (!owned) return;
    if (tp_zero_edge >= 0 && tp_zero_edge != longint'(this_edge) - 2)
      tp_error($sformatf("dom_tp_en cleared at edge %0d, x0 is %0d", tp_zero_edge - longint'(owned_edge0),
                         longint'(this_edge) - 2 - longint'(owned_edge0)));
    if (tp_set_in_session) tp_clears++;
    tp_zero_edge = -1;
  endfunction

  // Isolation and hold rise at least one edge before test mode and bypass and
  // fall at least one edge after them, with dom_rst_n asserted when they fall.
  // Outside a system reset dom_se is low for two edges before dom_rst_n falls.
  // A one-cycle reset has ended by its third edge, at which dom_rst_n may still fall.
  function automatic void check_order(logic [15:0] word, longint unsigned this_edge);
    logic controls_now;
    logic controls_prior;
    logic isolated_now;
    logic isolated_prior;
    controls_now = word[T_TEST] | word[T_BYPASS];
    controls_prior = prior_word[T_TEST] | prior_word[T_BYPASS];
    isolated_now = word[T_ISO] & word[T_HOLD];
    isolated_prior = prior_word[T_ISO] & prior_word[T_HOLD];
    if ((controls_now || controls_prior) && !(isolated_now && isolated_prior)) begin
      order_errors++;
      fail($sformatf("order: test %b%b bypass %b%b with iso %b%b hold %b%b (prior, now)", prior_word[T_TEST],
                     word[T_TEST], prior_word[T_BYPASS], word[T_BYPASS], prior_word[T_ISO], word[T_ISO],
                     prior_word[T_HOLD], word[T_HOLD]));
    end
    if (word[T_ISO] != word[T_HOLD]) begin
      order_errors++;
      fail($sformatf("order: dom_iso_en %b and dom_hold_en %b differ", word[T_ISO], word[T_HOLD]));
    end
    if (!prior_word[T_ISO] && word[T_ISO]) iso_rises++;
    if (prior_word[T_ISO] && !word[T_ISO]) begin
      iso_falls++;
      if (word[T_RST] || prior_word[T_RST]) begin
        order_errors++;
        fail($sformatf("order: isolation released with dom_rst_n %b%b (prior, now)", prior_word[T_RST],
                       word[T_RST]));
      end
    end
    if (prior_word[T_RST] && !word[T_RST] && samples_out_of_reset >= 3
        && !(reset_window && this_edge <= reset_first + 2)) begin
      reset_asserts++;
      check_tp_clear(this_edge);
      if (prior_word[T_SE] || older_word[T_SE]) begin
        order_errors++;
        fail($sformatf("order: dom_rst_n asserted with dom_se %b%b in the two edges before", older_word[T_SE],
                       prior_word[T_SE]));
      end
    end
  endfunction

  // test mode and bypass are never set while isolation or hold is clear
  always @(dom_test_mode or dom_mem_bypass or dom_iso_en or dom_hold_en) begin
    #1;
    if (wtn_tb_pkg::armed && (dom_test_mode || dom_mem_bypass) && !(dom_iso_en && dom_hold_en)) begin
      order_errors++;
      fail($sformatf("order: test %b bypass %b while iso %b hold %b", dom_test_mode, dom_mem_bypass, dom_iso_en,
                     dom_hold_en));
    end
  end

  always @(negedge clk_sys) begin
    #(SYS_HALF / 2);
    fall_clocks = dom_clk;
    if (armed && owned && !ate_session && se_cycle === 1'b1) shift_fall_sets[dom_clk]++;
  end

  task automatic arm();
    trace.delete();
    tp_trace.delete();
    port_clocks.delete();
    fall_trace.delete();
    shift_rise_sets = '{default: 0};
    shift_fall_sets = '{default: 0};
    falling_pulses = 0;
    last_fall_edge = -1;
    trace_start = edge_count + 1;
    seen_accept = 0;
    seen_end = 0;
    seen_active = 0;
    armed = 1;
  endtask

  task automatic disarm();
    armed = 0;
  endtask

  function automatic longint measured();
    if (!seen_accept || !seen_end) return -1;
    return longint'(edge_end - edge0);
  endfunction

  function automatic logic [15:0] at(longint unsigned edge_number);
    if (edge_number < trace_start || edge_number - trace_start >= trace.size()) return 'x;
    return trace[edge_number-trace_start];
  endfunction

  function automatic logic [31:0] tp_at(longint unsigned edge_number);
    if (edge_number < trace_start || edge_number - trace_start >= tp_trace.size()) return 'x;
    return tp_trace[edge_number-trace_start];
  endfunction

  function automatic logic [3:0] clocks_at(longint unsigned edge_number);
    if (edge_number < trace_start || edge_number - trace_start >= port_clocks.size()) return 'x;
    return port_clocks[edge_number-trace_start];
  endfunction

  // groups whose pulse rose on the falling edge before edge_number
  function automatic logic [3:0] fall_at(longint unsigned edge_number);
    if (edge_number < trace_start || edge_number - trace_start >= fall_trace.size()) return 'x;
    return fall_trace[edge_number-trace_start];
  endfunction

  // largest flop count clocked on one edge in shift, from the flops of each group
  function automatic longint unsigned shift_edge_peak(longint unsigned flops[4], output bit seen);
    longint unsigned peak;
    longint unsigned sum;
    peak = 0;
    seen = 0;
    for (int set = 1; set < 16; set++) begin
      if (shift_rise_sets[set] == 0 && shift_fall_sets[set] == 0) continue;
      seen = 1;
      sum = 0;
      for (int g = 0; g < 4; g++) if (set[g]) sum += flops[g];
      if (sum > peak) peak = sum;
    end
    return peak;
  endfunction

  // first edge at or after from where bit b of the trace equals value
  function automatic longint find(int unsigned b, logic value, longint unsigned from);
    for (longint unsigned e = from; e < trace_start + trace.size(); e++) begin
      logic [15:0] word;
      word = trace[e-trace_start];
      if (word[b] == value) return longint'(e);
    end
    return -1;
  endfunction

  // Every dom_clk high phase is one clk_sys level, so two pulses never merge. A
  // pulse rises on a rising clk_sys edge and lasts the high level, or on a falling
  // one for the shift of a falling-phase group and lasts the low level. Between
  // pulses of the same kind the low phase is the other level plus whole periods,
  // between a falling-edge and a rising-edge pulse at least one whole period. A
  // low phase that began before the checks were armed, as at power-up, is not
  // measured.
  bit [3:0] fall_armed = '0;
  bit [3:0] rose_on_fall = '0;

  function automatic void kind_error(string message);
    edge_kind_errors++;
    fail(message);
  endfunction

  for (genvar g = 0; g < 4; g++) begin : g_phase
    always @(posedge dom_clk[g]) begin
      realtime low;
      longint unsigned stamp;
      longint unsigned offset;
      longint unsigned next_edge;
      int unsigned period;
      int unsigned lead;
      bit on_fall;
      bit kind_changed;
      rise_time[g] = $realtime;
      pulses_total[g]++;
      stamp = longint'($realtime);

      // place in the clk_sys period, 0 at a rising edge
      period = sys_high + sys_low;
      offset = (stamp + sys_high) % period;
      on_fall = offset >= sys_high;
      lead = on_fall ? sys_high : sys_low;
      kind_changed = on_fall != rose_on_fall[g];
      rose_on_fall[g] = on_fall;
      next_edge = edge_count + 1;
      if (wtn_tb_pkg::armed && fall_armed[g] && fall_time[g] > 0) begin
        low = rise_time[g] - fall_time[g];
        if (low < lead || (!kind_changed && (longint'(low) - lead) % period != 0)
            || (kind_changed && (low < period || longint'(low) % period != 0))) begin
          phase_errors++;
          fail($sformatf("dom_clk[%0d] low phase %0t before a rise on a %s clk_sys edge", g, low,
                         on_fall ? "falling" : "rising"));
        end
      end
      if (wtn_tb_pkg::armed) begin
        if (offset != 0 && offset != sys_high) begin
          kind_error($sformatf("dom_clk[%0d] rose off the clk_sys edges", g));
        end else if (on_fall) begin
          falling_pulses++;
          last_fall_edge = longint'(next_edge);
          // a system reset ends the session at once, and its last shift pulses may still come
          if (!((owned || reset_window) && !ate_session && session_phase[g] && se_cycle === 1'b1))
            kind_error($sformatf("dom_clk[%0d] rose on a falling clk_sys edge before edge %0d outside a falling-phase shift (PHASE 0x%0h, dom_se %b)",
                                 g, next_edge, session_phase, se_cycle));
          else if (reset_window && next_edge > reset_first + 2)
            kind_error($sformatf("dom_clk[%0d] falling-phase pulse ending at reset edge %0d", g,
                                 next_edge - reset_first));
        end else if (owned && !ate_session && session_phase[g] && se_cycle === 1'b1) begin
          kind_error($sformatf("dom_clk[%0d] shift pulse on the rising edge %0d in a falling-phase session", g,
                               next_edge));
        end
      end
    end
    always @(negedge dom_clk[g]) begin
      realtime high;
      fall_time[g] = $realtime;
      fall_armed[g] = wtn_tb_pkg::armed;
      high = fall_time[g] - rise_time[g];
      if (wtn_tb_pkg::armed && rise_time[g] > 0 && high != (rose_on_fall[g] ? sys_low : sys_high)) begin
        phase_errors++;
        fail($sformatf("dom_clk[%0d] high phase %0t", g, high));
      end
    end
  end

  // Domain outputs in system reset: other outputs from the third edge that
  // samples rst_sys_n low, test mode and bypass from the fourth. Edges are
  // counted from the first such edge, also past the end of a shorter reset,
  // and dom_clk is checked up to the edge that sets dom_rst_n again.
  localparam int unsigned RESET_RELEASE = RESET_ISO_OFF + 16;

  int unsigned reset_edges = 0;
  bit powered_up = 0;
  bit power_up_reset;
  bit mux_tester;
  longint unsigned reset_release;
  realtime reset_fall = 0.0;
  realtime tester_rise = -1.0;

  always @(negedge rst_sys_n) reset_fall = $realtime;
  always @(posedge clk_tst) tester_rise = $realtime;

  // dom_clk runs free on clk_sys at edge e: from the fourth edge of the reset
  // (the eighth at power-up) with the mux on clk_sys. With the mux on clk_tst,
  // from the fourteenth with clk_tst running, and with clk_tst parked from the
  // fourth or from r + 8, r the first clk_sys edge after the last tester rise.
  // A clk_tst that stops during the reset is given the later of the two.
  function automatic bit clocks_due(longint unsigned e);
    longint unsigned count;
    longint unsigned tester_edge;
    count = e - reset_first + 1;
    if (!mux_tester) return count >= (power_up_reset ? 8 : 4);
    tester_edge = 0;
    if (tester_rise >= 0) tester_edge = longint'($floor((tester_rise + SYS_HALF) / SYS_PERIOD)) + 1;
    if (tester_rise < reset_fall) return count >= 4 && e >= tester_edge + 8;
    return count >= 14 && ($realtime - tester_rise < 3 * SYS_PERIOD || e >= tester_edge + 8);
  endfunction

  always @(posedge clk_sys) begin
    longint unsigned this_edge;
    bit due;
    this_edge = edge_count + 1;
    if (rst_sys_n) begin
      if (reset_edges != 0) begin
        powered_up = 1;
        reset_release = this_edge;
      end
      reset_edges = 0;
      if (reset_window && this_edge > reset_release + RESET_RELEASE) reset_window = 0;
    end else begin
      if (reset_edges == 0) begin
        mux_tester = tester_clock || (reset_window && mux_tester);
        power_up_reset = !powered_up;
        reset_first = this_edge;
        reset_window = 1;
      end
      reset_edges++;
    end
    due = reset_window && clocks_due(this_edge);
    if (wtn_tb_pkg::armed && (reset_edges >= 3 || due)) begin
      #(SYS_HALF / 2);
      if (reset_edges >= 3 && (!(dom_rst_n == 0 && dom_se == 0 && dom_iso_en && dom_hold_en && qreq_n && !fault_det
                                  && !fault_inf && !irq) || (!(dom_mem_bypass && dom_test_mode) && reset_edges >= 4)))
        fail($sformatf("outputs in system reset: rst_n %b se %b iso %b hold %b bypass %b test %b qreq_n %b det %b inf %b irq %b",
                       dom_rst_n, dom_se, dom_iso_en, dom_hold_en, dom_mem_bypass, dom_test_mode, qreq_n, fault_det,
                       fault_inf, irq));
      if (due && dom_clk_port != 4'hF)
        fail($sformatf("dom_clk %b, not running on clk_sys at reset edge %0d (mux on clk_tst %b)", dom_clk_port,
                       this_edge - reset_first + 1, mux_tester));
      #(SYS_HALF);
      if (due && dom_clk_port != 4'h0)
        fail($sformatf("dom_clk %b high in the low phase of clk_sys at reset edge %0d (mux on clk_tst %b)",
                       dom_clk_port, this_edge - reset_first + 1, mux_tester));
    end
  end

  function automatic longint exit_end_edge(session_cfg_t cfg, longint x0);
    return x0 + K_EXIT_FIXED + cfg.reset_hold;
  endfunction

  // whether the timeline gives a shift pulse at edge e, the exit's x0 included
  function automatic bit shift_edge(session_cfg_t cfg, int unsigned slices, longint e, longint x0);
    longint span;
    longint slice_len;
    longint k;
    longint rel;
    if (e < 6 || e > x0) return 0;
    span = cfg.chain_len + lbist_window(cfg);
    slice_len = longint'(slice_length(cfg));
    k = (e - 5) / slice_len;
    rel = e - 5 - k * slice_len;
    if (k >= slices || rel < 1) return 0;
    return (rel - 1) / span <= cfg.pats && (rel - 1) % span < cfg.chain_len;
  endfunction

  // groups whose shift pulse for edge e rises on the falling edge before it
  function automatic logic [3:0] expected_fall(session_cfg_t cfg, int unsigned slices, longint e, longint x0);
    return shift_edge(cfg, slices, e, x0) ? 4'(cfg.phase) : 4'h0;
  endfunction

  // expected port values after edge e of the session, edge 0 at the accept;
  // dom_clk holds the pulses that rise on edge e itself
  function automatic logic [9:0] expected(session_cfg_t cfg, int unsigned slices, longint e, longint x0);
    logic [9:0] word;
    word = timeline_word(cfg, slices, e, x0);
    word[3:0] &= ~expected_fall(cfg, slices, e, x0);
    return word;
  endfunction

  function automatic logic [9:0] timeline_word(session_cfg_t cfg, int unsigned slices, longint e, longint x0);
    logic [9:0] word;
    longint c;
    longint p;
    longint w_len;
    longint span;
    longint slice_len;
    longint exit_end;
    longint rel;
    longint k;
    longint window;
    longint offset;
    longint u;
    int unsigned train;
    c = cfg.chain_len;
    p = cfg.pats;
    w_len = lbist_window(cfg);
    train = lbist_train(cfg);
    span = c + w_len;
    slice_len = longint'(slice_length(cfg));
    exit_end = exit_end_edge(cfg, x0);
    word = '0;
    word[T_RST] = !(e >= x0 + EXIT_RESET && e < exit_end);
    word[T_ISO] = e >= 2 && e < x0 + EXIT_ISO_OFF;
    word[T_HOLD] = word[T_ISO];
    word[T_TEST] = e >= 3 && e < x0 + EXIT_TEST_OFF;
    word[T_BYPASS] = word[T_TEST];
    if (e <= 2 || e >= x0 + 3) begin
      word[3:0] = 4'hF;
      return word;
    end
    if (e > x0) return word;
    if (e >= 3) word[T_SE] = e < x0;
    if (e < 5) return word;
    k = (e - 5) / slice_len;
    rel = e - 5 - k * slice_len;
    if (k >= slices || rel < 1) return word;
    window = (rel - 1) / span;
    offset = (rel - 1) % span;
    if (window > p) return word;
    if (offset < c) begin
      word[3:0] = 4'hF;
      if (offset == c - 1 && window < p && e < x0) word[T_SE] = 0;
      return word;
    end
    if (window == p) return word;
    u = offset - c + 1;

    // los capture pulse at u = 1, dom_se low after the launch alone
    if (cfg.launch) begin
      if (u == 1)
        for (int g = 0; g < 4; g++) word[g] = !cfg.group_mask[g];
      return word;
    end
    if (u <= 1 + train && e < x0) word[T_SE] = 0;
    if (u >= 3 && u < 3 + train) begin
      for (int g = 0; g < 4; g++) word[g] = train_pulse(cfg, g, int'(u - 3));
    end
    return word;
  endfunction

  // dom_tp_en expected after edge e
  function automatic logic [31:0] expected_tp(session_cfg_t cfg, int unsigned slices, longint e, longint x0);
    longint k;
    if (!cfg.tp_enable || e < 5 || e >= x0) return '0;
    k = (e - 5) / longint'(slice_length(cfg));
    if (k >= slices || k >= tp_expect.size()) return 'x;
    return tp_expect[k];
  endfunction

  // compare the recorded ports with the timeline, from edge -4 to E + 4
  function automatic int check_timeline(session_cfg_t cfg, int unsigned slices, longint x0, string what);
    int mismatches;
    int tp_mismatches;
    logic [31:0] want_tp;
    longint last;
    logic [9:0] seen;
    logic [9:0] want;
    logic [3:0] seen_fall;
    logic [3:0] want_fall;
    logic [15:0] word;
    longint index;
    mismatches = 0;
    tp_mismatches = 0;
    if (!seen_accept || !seen_end) begin
      fail($sformatf("%s: no session seen at the ports", what));
      return 1;
    end
    if (session_tp_enable != cfg.tp_enable) begin
      fail($sformatf("%s: CFG_TP.TP_ENABLE %b at the accept, the test expects %b", what, session_tp_enable,
                     cfg.tp_enable));
      mismatches++;
    end
    if (cfg.tp_enable && tp_expect.size() < slices)
      fail($sformatf("%s: enables of %0d slices given for a session of %0d", what, tp_expect.size(), slices));
    if (session_phase != 4'(cfg.phase)) begin
      fail($sformatf("%s: CFG_SHIFT.PHASE 0x%0h at the accept, the test expects 0x%0h", what, session_phase,
                     cfg.phase));
      mismatches++;
    end
    last = exit_end_edge(cfg, x0) + 4;
    for (longint e = -4; e <= last; e++) begin
      index = longint'(edge0) + e - longint'(trace_start);
      if (index < 0 || index >= longint'(trace.size())) continue;
      word = trace[index];
      seen = word[9:0];
      want = expected(cfg, slices, e, x0);
      seen_fall = fall_trace[index];
      want_fall = expected_fall(cfg, slices, e, x0);
      want_tp = expected_tp(cfg, slices, e, x0);
      if (tp_trace[index] !== want_tp) begin
        tp_mismatches++;
        if (tp_mismatches <= 8)
          fail($sformatf("%s: edge %0d: dom_tp_en 0x%08h, expected 0x%08h", what, e, tp_trace[index], want_tp));
      end
      if (seen != want || seen_fall !== want_fall) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf("%s: edge %0d: test %b bypass %b hold %b iso %b rst_n %b se %b clk %b falling %b, expected test %b bypass %b hold %b iso %b rst_n %b se %b clk %b falling %b",
                         what, e, seen[9], seen[8], seen[7], seen[6], seen[5], seen[4], seen[3:0], seen_fall,
                         want[9], want[8], want[7], want[6], want[5], want[4], want[3:0], want_fall));
      end
    end
    tb_log::checks += 2;
    if (mismatches > 8) fail($sformatf("%s: %0d timeline mismatches in all", what, mismatches));
    if (tp_mismatches > 8) fail($sformatf("%s: %0d dom_tp_en mismatches in all", what, tp_mismatches));
    return mismatches + tp_mismatches;
  endfunction

  // The exit seen at the ports from the first isolation release at or after
  // from, for ends whose x0 is not known beforehand. Returns x0, or -1.
  function automatic longint check_exit(session_cfg_t cfg, longint unsigned from, string what);
    longint iso_off;
    longint x0;
    longint last;
    int mismatches;
    int unsigned pulses[4];
    logic [15:0] word;
    logic [15:0] prior;
    logic [3:0] clocks;
    logic [9:0] seen;
    logic [9:0] want;
    iso_off = find(T_ISO, 1'b0, from);
    if (iso_off < 0) begin
      fail($sformatf("%s: isolation not released at the ports", what));
      return -1;
    end
    x0 = iso_off - EXIT_ISO_OFF;
    last = exit_end_edge(cfg, x0) + 2;
    mismatches = 0;
    pulses = '{0, 0, 0, 0};
    for (longint e = x0; e <= last; e++) begin
      word = at(e);
      prior = at(e - 1);
      clocks = clocks_at(e);
      if ($isunknown(word) || $isunknown(clocks) || $isunknown(prior)) begin
        fail($sformatf("%s: exit edge x0 + %0d not recorded", what, e - x0));
        return -1;
      end
      seen = {word[9:4], clocks};
      want = expected(cfg, 1, e - x0 + 3, 3);
      if (e == x0) want[3:0] = clocks;
      if (seen != want || (e > x0 && fall_at(e) !== 4'h0)) begin
        mismatches++;
        if (mismatches <= 6)
          fail($sformatf("%s: exit edge x0 + %0d: test %b bypass %b hold %b iso %b rst_n %b se %b clk %b falling %b, expected test %b bypass %b hold %b iso %b rst_n %b se %b clk %b",
                         what, e - x0, seen[9], seen[8], seen[7], seen[6], seen[5], seen[4], seen[3:0], fall_at(e),
                         want[9], want[8], want[7], want[6], want[5], want[4], want[3:0]));
      end
      if (e > x0 && e <= iso_off && !prior[T_RST] && !prior[T_SE] && prior[T_ISO])
        for (int g = 0; g < 4; g++) pulses[g] += clocks[g];
    end
    for (int g = 0; g < 4; g++)
      check_eq(pulses[g], EXIT_RESET_PULSES, $sformatf("%s: dom_clk[%0d] pulses in reset before isolation release",
                                                       what, g));
    word = at(exit_end_edge(cfg, x0) - 1);
    check(word[T_QREQ] === 1'b0, {what, ": qreq_n low before E"});
    word = at(exit_end_edge(cfg, x0));
    check(word[T_QREQ] === 1'b1, {what, ": qreq_n rises at E with dom_rst_n"});
    check_eq(mismatches, 0, {what, ": exit timeline from x0 at the ports"});
    return x0;
  endfunction

  // pulses per group in every capture window of the trace
  function automatic int check_windows(session_cfg_t cfg, string what);
    int windows;
    int count[4];
    bit open;
    if (cfg.launch) return check_los_windows(cfg, what);
    windows = 0;
    open = 0;
    for (int n = 1; n < trace.size(); n++) begin
      logic [15:0] word;
      logic [15:0] prior;
      word = trace[n];
      prior = trace[n-1];
      if (!word[T_TEST] || !word[T_RST]) begin
        open = 0;
        continue;
      end
      if (prior[T_SE] && !word[T_SE]) begin
        open = 1;
        count = '{0, 0, 0, 0};
      end else if (open && !prior[T_SE]) begin
        for (int g = 0; g < 4; g++) count[g] += word[g];
        if (word[T_SE]) begin
          open = 0;
          windows++;
          for (int g = 0; g < 4; g++) begin
            check_eq(count[g], cfg.group_mask[g] ? 0 : cfg.pulses[g],
                     $sformatf("%s: window %0d group %0d pulses", what, windows, g));
          end
        end
      end
    end
    return windows;
  endfunction

  // Launch-on-shift windows and exits, found from every fall of dom_se in test
  // mode. A window is a fall at the launch a with a rise at a+1. A fall that
  // stays low is the exit x0, taken two edges before dom_rst_n falls.
  int unsigned los_windows;
  int unsigned los_exits;
  int unsigned los_exit_capture;
  int unsigned los_errors;

  function automatic void los_error(string message);
    los_errors++;
    fail(message);
  endfunction

  function automatic logic [3:0] trace_clocks(int n);
    logic [15:0] word;
    if (n < 0 || n >= trace.size()) return 'x;
    word = trace[n];
    return word[3:0];
  endfunction

  function automatic logic trace_bit(int n, int unsigned b);
    logic [15:0] word;
    if (n < 0 || n >= trace.size()) return 'x;
    word = trace[n];
    return word[b];
  endfunction

  function automatic int check_los_windows(session_cfg_t cfg, string what);
    logic [3:0] capture_groups;
    logic [3:0] clocks;
    longint a;
    longint x0;
    int reset_index;
    int errors_before;
    capture_groups = ~4'(cfg.group_mask);
    errors_before = los_errors;
    los_windows = 0;
    los_exits = 0;
    los_exit_capture = 0;
    for (int n = 1; n < trace.size(); n++) begin
      if (!(trace_bit(n - 1, T_SE) === 1'b1 && trace_bit(n, T_SE) === 1'b0 && trace_bit(n, T_TEST) === 1'b1
            && trace_bit(n, T_RST) === 1'b1))
        continue;
      a = longint'(trace_start) + n - longint'(edge0);

      // capture window, unless an exit starts before the next shift at a+4
      if (trace_bit(n + 1, T_SE) === 1'b1) begin
        los_windows++;
        if (trace_clocks(n) !== 4'hF)
          los_error($sformatf("%s: LOS launch at edge %0d: dom_clk %b, expected a shift on every group", what, a,
                              trace_clocks(n)));
        if (cfg.chain_len > 1 && trace_clocks(n - 1) !== 4'hF)
          los_error($sformatf("%s: LOS launch at edge %0d: edge a-1 dom_clk %b, expected a shift", what, a,
                              trace_clocks(n - 1)));
        if (trace_clocks(n + 1) !== capture_groups)
          los_error($sformatf("%s: LOS capture at edge %0d: dom_clk %b, expected %b", what, a + 1,
                              trace_clocks(n + 1), capture_groups));
        for (int k = 2; k <= 3; k++) begin
          if (trace_clocks(n + k) !== 4'h0)
            los_error($sformatf("%s: LOS window at %0d: dom_clk %b at edge a+%0d, expected no pulse", what, a,
                                trace_clocks(n + k), k));
        end
        if (n + 4 < trace.size()) begin
          clocks = trace_bit(n + 3, T_SE) === 1'b1 ? 4'hF : 4'h0;
          if (trace_clocks(n + 4) !== clocks)
            los_error($sformatf("%s: LOS window at %0d: dom_clk %b at edge a+4, expected %b", what, a,
                                trace_clocks(n + 4), clocks));
        end
        continue;
      end

      // exit, dom_se low from x0 to the domain reset at x0+2
      los_exits++;
      reset_index = -1;
      for (int k = 1; k <= 4 && n + k < trace.size(); k++) begin
        if (trace_bit(n + k, T_RST) === 1'b0) begin
          reset_index = n + k;
          break;
        end
      end
      if (reset_index < 0) begin
        los_error($sformatf("%s: dom_se fell at edge %0d without a capture or a domain reset", what, a));
        continue;
      end
      x0 = a + (reset_index - n) - 2;
      for (int m = n; m <= reset_index; m++) begin
        if (trace_bit(m, T_SE) !== 1'b0)
          los_error($sformatf("%s: exit at %0d: dom_se high at edge %0d before the domain reset", what, x0,
                              longint'(trace_start) + m - longint'(edge0)));
      end

      // x0 = a after a launch takes no capture, x0 = a+1 completes the capture
      if (x0 == a + 1) begin
        los_exit_capture++;
        if (trace_clocks(n + 1) !== capture_groups)
          los_error($sformatf("%s: exit at the LOS capture %0d: dom_clk %b, expected %b", what, x0,
                              trace_clocks(n + 1), capture_groups));
      end else if (x0 == a) begin
        if (trace_clocks(n + 1) !== 4'h0)
          los_error($sformatf("%s: exit at %0d: dom_clk %b at x0+1, expected no pulse", what, x0,
                              trace_clocks(n + 1)));
      end else begin
        los_error($sformatf("%s: dom_se fell at edge %0d, %0d edges before the domain reset", what, a,
                            reset_index - n));
      end
    end
    tb_log::checks++;
    if (los_errors > errors_before + 8)
      fail($sformatf("%s: %0d LOS window errors in all", what, los_errors - errors_before));
    return los_windows;
  endfunction

  // the checks run in one process, so their code exists once
  bit check_request;
  bit check_windows_only;
  session_cfg_t request_cfg;
  int unsigned request_slices;
  longint request_x0;
  string request_what;

  task automatic verify_timeline(input session_cfg_t cfg, input int unsigned slices, input longint x0,
                                 input string what);
    request_cfg = cfg;
    request_slices = slices;
    request_x0 = x0;
    request_what = what;
    check_windows_only = 0;
    check_request = 1;
    wait (!check_request);
  endtask

  longint request_from;
  longint exit_x0;
  bit check_exit_only;

  task automatic verify_exit(input session_cfg_t cfg, input longint unsigned from, input string what,
                             output longint x0);
    request_cfg = cfg;
    request_from = from;
    request_what = what;
    check_windows_only = 0;
    check_exit_only = 1;
    check_request = 1;
    wait (!check_request);
    x0 = exit_x0;
  endtask

  task automatic verify_windows(input session_cfg_t cfg, input string what);
    request_cfg = cfg;
    request_what = what;
    check_windows_only = 1;
    check_request = 1;
    wait (!check_request);
  endtask

  initial begin
    forever begin
      wait (check_request);
      if (check_exit_only) exit_x0 = check_exit(request_cfg, request_from, request_what);
      else if (check_windows_only) void'(check_windows(request_cfg, request_what));
      else void'(check_timeline(request_cfg, request_slices, request_x0, request_what));
      check_exit_only = 0;
      check_request = 0;
    end
  end

endmodule
