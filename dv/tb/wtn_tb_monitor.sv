module wtn_tb_monitor
  import wtn_tb_pkg::*;
(
    input logic       clk_sys,
    input logic       rst_sys_n,
    input logic       qreq_n,
    input logic       qaccept_n,
    input logic       qactive,
    input logic [3:0] dom_clk,
    input logic       dom_se,
    input logic       dom_rst_n,
    input logic       dom_test_mode,
    input logic       dom_iso_en,
    input logic       dom_hold_en,
    input logic       dom_mem_bypass,
    input logic       fault_det,
    input logic       fault_inf,
    input logic       irq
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
  logic accept_sampled;
  logic active_sampled;
  longint unsigned active_edge;
  bit seen_active;

  // session measurement from the ports
  longint unsigned edge0;
  longint unsigned edge_end;
  bit seen_accept;
  bit seen_end;
  longint unsigned sessions;

  // clock phase measurement
  realtime rise_time[4];
  realtime fall_time[4];
  int unsigned pulses_total[4];
  int unsigned phase_errors;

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
    if (armed) begin
      trace.push_back(word);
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

  task automatic arm();
    trace.delete();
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

  // first edge at or after from where bit b of the trace equals value
  function automatic longint find(int unsigned b, logic value, longint unsigned from);
    for (longint unsigned e = from; e < trace_start + trace.size(); e++) begin
      logic [15:0] word;
      word = trace[e-trace_start];
      if (word[b] == value) return longint'(e);
    end
    return -1;
  endfunction

  // every dom_clk pulse is one whole clk_sys period
  for (genvar g = 0; g < 4; g++) begin : g_phase
    always @(posedge dom_clk[g]) begin
      realtime low;
      rise_time[g] = $realtime;
      pulses_total[g]++;
      if (wtn_tb_pkg::armed && fall_time[g] > 0) begin
        low = rise_time[g] - fall_time[g];
        if (low < SYS_HALF || (longint'(low) - SYS_HALF) % SYS_PERIOD != 0) begin
          phase_errors++;
          fail($sformatf("dom_clk[%0d] low phase %0t", g, low));
        end
      end
    end
    always @(negedge dom_clk[g]) begin
      realtime high;
      fall_time[g] = $realtime;
      high = fall_time[g] - rise_time[g];
      if (wtn_tb_pkg::armed && rise_time[g] > 0 && high != SYS_HALF) begin
        phase_errors++;
        fail($sformatf("dom_clk[%0d] high phase %0t", g, high));
      end
    end
  end

  // domain outputs in system reset: other outputs from the third edge sampling
  // rst_sys_n low, dom_clk from the fourth, or the eighth at power-up
  int unsigned reset_edges = 0;
  bit powered_up = 0;
  always @(posedge clk_sys) begin
    if (rst_sys_n) begin
      if (reset_edges != 0) powered_up = 1;
      reset_edges = 0;
    end else begin
      reset_edges++;
    end
    if (wtn_tb_pkg::armed && reset_edges >= 3) begin
      #(SYS_HALF / 2);
      if (!(dom_rst_n == 0 && dom_se == 0 && dom_iso_en && dom_hold_en && dom_mem_bypass && dom_test_mode
            && qreq_n && !fault_det && !fault_inf && !irq)
          || (dom_clk != 4'hF && reset_edges >= (powered_up ? 4 : 8)))
        fail($sformatf("outputs in system reset: clk %b rst_n %b se %b iso %b hold %b bypass %b test %b qreq_n %b det %b inf %b irq %b",
                       dom_clk, dom_rst_n, dom_se, dom_iso_en, dom_hold_en, dom_mem_bypass, dom_test_mode, qreq_n,
                       fault_det, fault_inf, irq));
    end
  end

  // expected port values after edge e of the session, edge 0 at the accept
  function automatic logic [9:0] expected(session_cfg_t cfg, int unsigned slices, longint e, longint x0);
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
    w_len = window_length(cfg);
    train = train_length(cfg);
    span = c + w_len;
    slice_len = longint'(slice_length(cfg));
    exit_end = x0 + 10 + cfg.reset_hold;
    word = '0;
    word[T_RST] = !(e >= x0 + 2 && e < exit_end);
    word[T_ISO] = e >= 2 && e < x0 + 10;
    word[T_HOLD] = word[T_ISO];
    word[T_BYPASS] = word[T_ISO];
    word[T_TEST] = word[T_ISO];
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
    if (u <= 1 + train && e < x0) word[T_SE] = 0;
    if (u >= 3 && u < 3 + train) begin
      for (int g = 0; g < 4; g++) word[g] = train_pulse(cfg, g, int'(u - 3));
    end
    return word;
  endfunction

  // compare the recorded ports with the timeline, from edge -4 to E + 4
  function automatic int check_timeline(session_cfg_t cfg, int unsigned slices, longint x0, string what);
    int mismatches;
    longint last;
    logic [9:0] seen;
    logic [9:0] want;
    logic [15:0] word;
    longint index;
    mismatches = 0;
    if (!seen_accept || !seen_end) begin
      fail($sformatf("%s: no session seen at the ports", what));
      return 1;
    end
    last = x0 + 10 + cfg.reset_hold + 4;
    for (longint e = -4; e <= last; e++) begin
      index = longint'(edge0) + e - longint'(trace_start);
      if (index < 0 || index >= longint'(trace.size())) continue;
      word = trace[index];
      seen = word[9:0];
      want = expected(cfg, slices, e, x0);
      if (seen != want) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf("%s: edge %0d: test %b bypass %b hold %b iso %b rst_n %b se %b clk %b, expected test %b bypass %b hold %b iso %b rst_n %b se %b clk %b",
                         what, e, seen[9], seen[8], seen[7], seen[6], seen[5], seen[4], seen[3:0],
                         want[9], want[8], want[7], want[6], want[5], want[4], want[3:0]));
      end
    end
    tb_log::checks++;
    if (mismatches > 8) fail($sformatf("%s: %0d timeline mismatches in all", what, mismatches));
    return mismatches;
  endfunction

  // pulses per group in every capture window of the trace
  function automatic int check_windows(session_cfg_t cfg, string what);
    int windows;
    int count[4];
    bit open;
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
      if (check_windows_only) void'(check_windows(request_cfg, request_what));
      else void'(check_timeline(request_cfg, request_slices, request_x0, request_what));
      check_request = 0;
    end
  end

endmodule
