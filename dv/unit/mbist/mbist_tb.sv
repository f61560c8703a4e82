module mbist_tb;
  import wtn_pkg::*;

  localparam int MEMORIES = 4;
  localparam int ROWS = 4096;
  localparam int MAX_EDGE = 8192;
  localparam int MAX_FAULTS = 8;
  localparam int MAX_FAILS = 4096;
  localparam int MAX_EVENTS = 16384;
  localparam int HALF_PERIOD = 5000;

  // fault kinds of the case files
  localparam int STUCK = 0;
  localparam int TRANSITION = 1;
  localparam int ADDRESS_BIT = 2;
  localparam int STAGE_STUCK = 3;
  localparam int STAGE_HOLD = 4;

  logic clk = 1'b0;
  logic clk_n;
  logic rst = 1'b1;
  int edge_count = -20;
  int errors = 0;
  string test_name;

  always #(HALF_PERIOD) clk = ~clk;
  assign clk_n = ~clk;

  task automatic error(input string text);
    errors++;
    if (errors < 40) $display("[%0d] error: %s", edge_count, text);
  endtask

  // configuration
  logic [3:0] cfg_enable;
  logic cfg_stop_on_fail;
  logic [12:0] cfg_seg_words;
  logic [3:0][12:0] cfg_words;
  logic [3:0][5:0] cfg_width;
  logic [3:0][1:0] cfg_latency;
  logic [3:0][1:0] cfg_group;
  logic [3:0] cfg_phase;
  logic [3:0] cfg_elements;
  logic cfg_background;
  logic [7:0] cfg_order;
  logic [7:0][2:0] cfg_ops;
  logic [7:0][3:0][1:0] cfg_codes;

  // session schedule
  int keyon;
  int segment;
  int positions;
  int pats;
  int chain_len;
  int window_len;
  int slice_len;
  int x0;
  int reset_edge;
  int slice_indices[MAX_SLICES];
  bit shift_at[MAX_EDGE];
  bit capture_at[NUM_GROUPS][MAX_EDGE];
  bit load_at[MAX_EDGE];
  int load_index[MAX_EDGE];

  // faults
  int fault_count;
  int fault_kind[MAX_FAULTS];
  int fault_memory[MAX_FAULTS];
  int fault_address[MAX_FAULTS];
  int fault_bit[MAX_FAULTS];
  int fault_value[MAX_FAULTS];

  // expected results
  logic [31:0] expect_status0;
  logic [31:0] expect_status1;
  logic [31:0] expect_status2;
  int expect_fail;
  int expect_complete;
  int expect_compares;
  int fail_count;
  int fail_edge[MAX_FAILS];
  int fail_falling[MAX_FAILS];
  int fail_taken;
  int event_count;
  int event_time[MAX_EVENTS];
  int event_memory[MAX_EVENTS];
  int event_sel[MAX_EVENTS];
  int event_we[MAX_EVENTS];
  int event_re[MAX_EVENTS];
  int event_addr[MAX_EVENTS];
  longint event_data[MAX_EVENTS];
  int event_next[MEMORIES];
  int events_checked;
  bit settle;

  // dut
  wtn_mbist_if mbist_if ();
  wtn_occ_if occ_if ();
  wtn_ctrl_if ctrl_if ();
  logic [31:0] status0;
  logic [31:0] status1;
  logic [31:0] status2;
  logic status_fail;
  logic [3:0] dom_mb_sel;
  logic [11:0] dom_mb_addr;
  logic [31:0] dom_mb_wdata;
  logic dom_mb_we;
  logic dom_mb_re;
  logic [31:0] dom_mb_rdata;

  always_comb begin
    cfg_t cfg;
    cfg = '0;
    cfg.shift.phase = cfg_phase;
    cfg.mbist.cfg.enable = cfg_enable;
    cfg.mbist.cfg.stop_on_fail = cfg_stop_on_fail;
    cfg.mbist.cfg.seg_words = cfg_seg_words;
    for (int m = 0; m < MEMORIES; m++) begin
      cfg.mbist.mem[m].words = cfg_words[m];
      cfg.mbist.mem[m].width = cfg_width[m];
      cfg.mbist.mem[m].latency = cfg_latency[m];
      cfg.mbist.mem[m].group = cfg_group[m];
    end
    cfg.mbist.march.elements = cfg_elements;
    cfg.mbist.march.background = cfg_background;
    for (int k = 0; k < MB_ELEMENTS; k++) begin
      cfg.mbist.elem[k].order = cfg_order[k];
      cfg.mbist.elem[k].ops = cfg_ops[k];
      cfg.mbist.elem[k].codes = cfg_codes[k];
    end
    ctrl_if.cfg = cfg;
  end

  assign status0 = ctrl_if.mbist_status0;
  assign status1 = ctrl_if.mbist_status1;
  assign status2 = ctrl_if.mbist_status2;
  assign status_fail = ctrl_if.mbist_fail;

  wtn_mbist u_dut (
      .clk,
      .clk_n,
      .rst,
      .mbist_if(mbist_if.mbist),
      .occ_if(occ_if.mbist),
      .ctrl_if(ctrl_if.mbist),
      .dom_mb_sel,
      .dom_mb_addr,
      .dom_mb_wdata,
      .dom_mb_we,
      .dom_mb_re,
      .dom_mb_rdata
  );

  // case file
  function automatic int next_number(input int fd);
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $display("error: case file ends early");
      $fatal(1);
    end
    return value;
  endfunction

  task automatic read_case(input string path);
    int fd;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("error: no case file %s", path);
      $fatal(1);
    end
    cfg_enable = 4'(next_number(fd));
    cfg_stop_on_fail = 1'(next_number(fd));
    cfg_seg_words = 13'(next_number(fd));
    for (int m = 0; m < MEMORIES; m++) begin
      cfg_words[m] = 13'(next_number(fd));
      cfg_width[m] = 6'(next_number(fd));
      cfg_latency[m] = 2'(next_number(fd));
      cfg_group[m] = 2'(next_number(fd));
    end
    cfg_elements = 4'(next_number(fd));
    cfg_background = 1'(next_number(fd));
    for (int k = 0; k < 8; k++) begin
      cfg_order[k] = 1'(next_number(fd));
      cfg_ops[k] = 3'(next_number(fd));
      for (int o = 0; o < 4; o++) cfg_codes[k][o] = 2'(next_number(fd));
    end
    cfg_phase = 4'(next_number(fd));
    keyon = next_number(fd);
    segment = next_number(fd);
    positions = next_number(fd);
    pats = next_number(fd);
    chain_len = next_number(fd);
    window_len = next_number(fd);
    slice_len = next_number(fd);
    x0 = next_number(fd);
    reset_edge = next_number(fd);
    for (int p = 0; p < positions; p++) slice_indices[p] = next_number(fd);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      int offsets[$];
      count = next_number(fd);
      for (int i = 0; i < count; i++) offsets.push_back(next_number(fd));
      schedule_group(g, offsets);
    end
    fault_count = next_number(fd);
    for (int f = 0; f < fault_count; f++) begin
      fault_kind[f] = next_number(fd);
      fault_memory[f] = next_number(fd);
      fault_address[f] = next_number(fd);
      fault_bit[f] = next_number(fd);
      fault_value[f] = next_number(fd);
    end
    expect_status0 = 32'(next_number(fd));
    expect_status1 = 32'(next_number(fd));
    expect_status2 = 32'(next_number(fd));
    expect_fail = next_number(fd);
    expect_complete = next_number(fd);
    expect_compares = next_number(fd);
    fail_count = next_number(fd);
    for (int i = 0; i < fail_count; i++) begin
      fail_edge[i] = next_number(fd);
      fail_falling[i] = next_number(fd);
    end
    event_count = next_number(fd);
    for (int i = 0; i < event_count; i++) begin
      event_time[i] = next_number(fd);
      event_memory[i] = next_number(fd);
      event_sel[i] = next_number(fd);
      event_we[i] = next_number(fd);
      event_re[i] = next_number(fd);
      event_addr[i] = next_number(fd);
      event_data[i] = longint'(next_number(fd)) & 64'hFFFF_FFFF;
    end
    settle = next_number(fd) != 0;
    $fclose(fd);
  endtask

  // slices of P+1 windows of C shift edges, the capture pulses of a group after every
  // window but the last, up to x0. A shift at x0 still pulses.
  task automatic schedule_group(input int g, input int offsets[$]);
    for (int p = 0; p < positions; p++) begin
      int load = K_ENTER + p * slice_len;
      if (load >= x0) break;
      for (int w = 0; w <= pats; w++) begin
        int last = load + w * (chain_len + window_len) + chain_len;
        for (int c = 0; c < chain_len; c++) begin
          int shift_edge = load + w * (chain_len + window_len) + c + 1;
          if (shift_edge <= x0) shift_at[shift_edge] = 1'b1;
        end
        if (w < pats) begin
          foreach (offsets[i]) begin
            if (last + offsets[i] < x0) capture_at[g][last+offsets[i]] = 1'b1;
          end
        end
      end
      load_at[load] = 1'b1;
      load_index[load] = slice_indices[p];
    end
  endtask

  // sequencer and clock controller strobes, for the cycle that ends at the next edge
  always @(posedge clk) begin
    int now;
    now = edge_count + 1;
    edge_count <= now;
    mbist_if.start <= now + 1 == 1;
    mbist_if.keyon <= keyon != 0;
    mbist_if.segment <= SLICE_W'(segment);
    mbist_if.clear <= now + 1 == x0 + 32;
    mbist_if.shift <= now + 2 > 0 && now + 2 < MAX_EDGE && shift_at[now+2];
    mbist_if.shift_early <= now + 3 > 0 && now + 3 < MAX_EDGE && shift_at[now+3];
    mbist_if.slice_load <= now + 1 > 0 && load_at[now+1];
    mbist_if.slice_index <= SLICE_W'(now + 1 > 0 ? load_index[now+1] : 0);
    mbist_if.exit <= reset_edge == 0 && now + 1 == x0 - 2;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      occ_if.capture_pulse[g] <= now + 1 > 0 && capture_at[g][now+1];
      occ_if.capture_early[g] <= now + 2 > 0 && now + 2 < MAX_EDGE && capture_at[g][now+2];
    end
    if (now == -10) rst <= 1'b0;
    if (reset_edge != 0 && now + 1 == reset_edge) rst <= 1'b1;
    if (reset_edge != 0 && now + 1 == reset_edge + 6) rst <= 1'b0;
  end

  // memories behind their collars
  logic [31:0] cells[MEMORIES][ROWS];
  logic [31:0] stage0[MEMORIES];
  logic [31:0] stage1[MEMORIES];
  logic [31:0] port[MEMORIES];
  int operations[MEMORIES];

  function automatic logic [31:0] mask_of(input int m);
    return cfg_width[m] >= 32 ? 32'hFFFF_FFFF : (32'd1 << cfg_width[m]) - 1;
  endfunction

  function automatic int row_of(input int m, input int address);
    int row = address;
    for (int f = 0; f < fault_count; f++) begin
      if (fault_memory[f] == m && fault_kind[f] == ADDRESS_BIT) begin
        if (fault_value[f] != 0) row = row | (1 << fault_bit[f]);
        else row = row & ~(1 << fault_bit[f]);
      end
    end
    return row;
  endfunction

  function automatic logic [31:0] forced(input int m, input int row, input logic [31:0] value);
    logic [31:0] word = value;
    for (int f = 0; f < fault_count; f++) begin
      if (fault_memory[f] == m && fault_kind[f] == STUCK && fault_address[f] == row) begin
        word[fault_bit[f]] = fault_value[f] != 0;
      end
    end
    return word;
  endfunction

  function automatic logic [31:0] stored(input int m, input int row, input logic [31:0] data);
    logic [31:0] old = forced(m, row, cells[m][row]);
    logic [31:0] word = data & mask_of(m);
    for (int f = 0; f < fault_count; f++) begin
      if (fault_memory[f] == m && fault_kind[f] == TRANSITION && fault_address[f] == row) begin
        if (fault_value[f] != 0 && !old[fault_bit[f]] && word[fault_bit[f]]) word[fault_bit[f]] = 1'b0;
        if (fault_value[f] == 0 && old[fault_bit[f]] && !word[fault_bit[f]]) word[fault_bit[f]] = 1'b1;
      end
    end
    return forced(m, row, word);
  endfunction

  // bits at and above the width are driven 1, so that the compare must mask them
  function automatic logic [31:0] port_of(input int m);
    logic [31:0] word = (cfg_latency[m] == 2 ? stage1[m] : stage0[m]) | ~mask_of(m);
    for (int f = 0; f < fault_count; f++) begin
      if (fault_memory[f] == m && fault_kind[f] == STAGE_STUCK) word[fault_bit[f]] = fault_value[f] != 0;
    end
    return word;
  endfunction

  function automatic bit holds(input int m);
    for (int f = 0; f < fault_count; f++) begin
      if (fault_memory[f] == m && fault_kind[f] == STAGE_HOLD) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Read access time. In a settle case the port shows the inverse of a new word until three
  // quarters of a period after the clock edge that sets it, because the read path may take up to
  // a period and the block must not sample it earlier.
  logic [MEMORIES-1:0] settling = '0;

  always_comb begin
    dom_mb_rdata = '0;
    for (int m = 0; m < MEMORIES; m++) begin
      if (dom_mb_sel[m]) dom_mb_rdata = settling[m] ? ~port_of(m) : port_of(m);
    end
  end

  // the bus as memory m samples it at its clock edge of time (half periods)
  task automatic check_sample(input int m, input int time_now, input int edge_now);
    int i;
    if (edge_now >= x0) begin
      if (dom_mb_sel[m]) error($sformatf("memory %0d selected at edge %0d, x0 %0d", m, edge_now, x0));
      return;
    end
    i = event_next[m];
    while (i < event_count && event_memory[i] != m) i++;
    if (i >= event_count || event_time[i] != time_now) begin
      error($sformatf("memory %0d clock edge at time %0d not expected (next expected %0d)", m, time_now,
                      i < event_count ? event_time[i] : -1));
      return;
    end
    event_next[m] = i + 1;
    events_checked++;
    if (dom_mb_sel[m] != event_sel[i][0]) begin
      error($sformatf("memory %0d time %0d: select %0b, expected %0d", m, time_now, dom_mb_sel[m],
                      event_sel[i]));
    end else if (event_sel[i] != 0) begin
      if (dom_mb_we != event_we[i][0] || dom_mb_re != event_re[i][0] || dom_mb_addr != 12'(event_addr[i]) ||
          dom_mb_wdata != 32'(event_data[i])) begin
        error($sformatf("memory %0d time %0d: we %0b re %0b addr %0d wdata %h, expected %0d %0d %0d %h", m,
                        time_now, dom_mb_we, dom_mb_re, dom_mb_addr, dom_mb_wdata, event_we[i], event_re[i],
                        event_addr[i], 32'(event_data[i])));
      end
    end
  endtask

  // changes of every bus line: dom_mb_sel[m] as line m, then we, re, addr and wdata
  localparam int LINES = MEMORIES + 4;
  localparam int LINE_WE = MEMORIES;
  localparam int LINE_RE = MEMORIES + 1;
  localparam int LINE_ADDR = MEMORIES + 2;
  localparam int LINE_DATA = MEMORIES + 3;
  localparam string LINE_NAMES[4] = '{"we", "re", "addr", "wdata"};

  longint changes[LINES][$];
  int change_next[MEMORIES][LINES];
  longint clock_seen[MEMORIES];
  int launch_errors = 0;
  int launches_checked = 0;
  logic [LINES-1:0][31:0] last_lines = '0;

  function automatic logic [LINES-1:0][31:0] lines_now();
    logic [LINES-1:0][31:0] lines;
    for (int m = 0; m < MEMORIES; m++) lines[m] = 32'(dom_mb_sel[m]);
    lines[LINE_WE] = 32'(dom_mb_we);
    lines[LINE_RE] = 32'(dom_mb_re);
    lines[LINE_ADDR] = 32'(dom_mb_addr);
    lines[LINE_DATA] = dom_mb_wdata;
    return lines;
  endfunction

  // the bus is looked at just after every clk_sys edge, once its registers have settled
  always @(clk) begin
    longint edge_time;
    logic [LINES-1:0][31:0] lines;
    edge_time = $time;
    #1;
    lines = lines_now();
    for (int l = 0; l < LINES; l++) begin
      if (lines[l] != last_lines[l]) changes[l].push_back(edge_time);
    end
    last_lines = lines;
  end

  // Every change of a line between the memory's clock edge before this one and this one must
  // come on an edge of this edge's kind, no earlier than that edge and at least one period before
  // this one.
  task automatic check_launch(input int m, input int line);
    longint now_time = $time;
    int i = change_next[m][line];
    while (i < changes[line].size() && changes[line][i] < clock_seen[m]) i++;
    change_next[m][line] = i;
    if (clock_seen[m] == 0) return;
    for (; i < changes[line].size() && changes[line][i] < now_time; i++) begin
      longint changed = changes[line][i];
      launches_checked++;
      if (((changed / HALF_PERIOD) % 2) != ((now_time / HALF_PERIOD) % 2) || now_time - changed < 2 * HALF_PERIOD) begin
        launch_errors++;
        if (launch_errors < 10) begin
          $display("[%0d] launch: memory %0d %s changed at %0d ps, sampled at %0d ps, its clock edge before at %0d ps",
                   edge_count, m, line < MEMORIES ? $sformatf("select %0d", line) : LINE_NAMES[line-MEMORIES],
                   changed, now_time, clock_seen[m]);
        end
      end
    end
  endtask

  task automatic check_launches(input int m);
    check_launch(m, m);
    if (dom_mb_sel[m]) begin
      for (int l = MEMORIES; l < LINES; l++) check_launch(m, l);
    end
    clock_seen[m] = $time;
  endtask

  for (genvar m = 0; m < MEMORIES; m++) begin : g_memory
    logic [31:0] port_seen = '0;
    int unsigned settle_count = 0;

    always @(clk) begin
      #1;
      if (settle && port_of(m) != port_seen) begin
        settle_count++;
        settling[m] = 1'b1;
        fork
          automatic int unsigned count = settle_count;
          begin
            #(3 * HALF_PERIOD / 2 - 1);
            if (settle_count == count) settling[m] = 1'b0;
          end
        join_none
      end
      port_seen = port_of(m);
    end

    // one clock edge of the memory: the port shows the word of the edge before
    task automatic clock_memory(input bit capture, input int time_now, input int edge_now);
      check_sample(m, time_now, edge_now);
      check_launches(m);
      if (!dom_mb_sel[m]) return;
      if (cfg_latency[m] == 2 && !(capture && holds(m))) stage1[m] <= stage0[m];
      if (dom_mb_re) stage0[m] <= forced(m, row_of(m, int'(dom_mb_addr)), cells[m][row_of(m, int'(dom_mb_addr))]);
      if (dom_mb_we) cells[m][row_of(m, int'(dom_mb_addr))] <= stored(m, row_of(m, int'(dom_mb_addr)), dom_mb_wdata);
      if (dom_mb_we || dom_mb_re) operations[m]++;
    endtask

    always @(posedge clk) begin
      int now;
      int g;
      now = edge_count + 1;
      g = int'(cfg_group[m]);
      if (cfg_enable[m] && now > 0 && now < MAX_EDGE &&
          ((!cfg_phase[g] && shift_at[now]) || capture_at[g][now])) begin
        clock_memory(capture_at[g][now], 2 * now, now);
      end
    end

    always @(negedge clk) begin
      int next;
      int g;
      next = edge_count + 1;
      g = int'(cfg_group[m]);
      if (cfg_enable[m] && next > 0 && next < MAX_EDGE && cfg_phase[g] && shift_at[next]) begin
        clock_memory(1'b0, 2 * next - 1, next);
      end
    end
  end

  // bus rules at every clk_sys edge
  task automatic check_bus(input string where);
    if (!$onehot0(dom_mb_sel)) error($sformatf("%s: select %b", where, dom_mb_sel));
    if (dom_mb_sel == '0 && (dom_mb_we || dom_mb_re || dom_mb_addr != '0 || dom_mb_wdata != '0)) begin
      error($sformatf("%s: bus not 0 with no select", where));
    end
    if (dom_mb_we && dom_mb_re) error($sformatf("%s: write and read together", where));
    if ((edge_count + 1 < K_ENTER + 1 || edge_count + 1 > x0) && dom_mb_sel != '0) begin
      error($sformatf("%s: select %b outside the slices", where, dom_mb_sel));
    end
  endtask

  always @(posedge clk) if (!rst) check_bus("rising edge");
  always @(negedge clk) if (!rst) check_bus("falling edge");

  // failing compares, stop requests, compares and done
  int fails_seen = 0;
  int stops_seen = 0;
  int compares_seen = 0;
  int done_seen = 0;

  always @(posedge clk) begin
    int now;
    now = edge_count + 1;
    if (!rst) begin
      if (mbist_if.fail) begin
        fails_seen++;
        if (fail_taken >= fail_count) begin
          error($sformatf("failing compare event at edge %0d not expected", now));
        end else begin
          if (now <= fail_edge[fail_taken] || now > fail_edge[fail_taken] + 3) begin
            error($sformatf("failing compare event at edge %0d for the compare at edge %0d", now,
                            fail_edge[fail_taken]));
          end
          fail_taken++;
        end
      end
      // first failure recorded by rising edge e + 8, e + 7 for a falling-edge compare
      if (fail_count > 0 && reset_edge == 0 && now == fail_edge[0] + 9 - fail_falling[0]) begin
        if (!status_fail || status0 != expect_status0 || status1 != expect_status1) begin
          error($sformatf("first failure not recorded by edge %0d", now - 1));
        end
      end
      if (mbist_if.stop_request) stops_seen++;
      if (mbist_if.done) done_seen++;
      if (u_dut.diff_valid) compares_seen++;
    end
    if (reset_edge != 0 && now > reset_edge && dom_mb_sel != '0) begin
      error($sformatf("select %b at edge %0d after the reset at %0d", dom_mb_sel, now, reset_edge));
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "keyon_march_c";
    begin
      string dir;
      if (!$value$plusargs("cases=%s", dir)) dir = "build/unit/mbist/cases";
      read_case({dir, "/", test_name, ".txt"});
    end
    for (int m = 0; m < MEMORIES; m++) begin
      stage0[m] = '0;
      stage1[m] = '0;
      event_next[m] = 0;
      clock_seen[m] = 0;
      for (int l = 0; l < LINES; l++) change_next[m][l] = 0;
      operations[m] = 0;
      for (int r = 0; r < ROWS; r++) cells[m][r] = '0;
    end
    fail_taken = 0;
    events_checked = 0;
    wait (edge_count == x0 + 30);
    @(negedge clk);
    for (int m = 0; m < MEMORIES; m++) begin
      for (int i = event_next[m]; i < event_count; i++) begin
        if (event_memory[i] == m) begin
          error($sformatf("memory %0d: clock edge at time %0d never came", m, event_time[i]));
          break;
        end
      end
    end
    if (fail_taken != fail_count) error($sformatf("%0d failing compares, expected %0d", fail_taken, fail_count));
    if (stops_seen != (keyon != 0 && cfg_stop_on_fail ? fail_count : 0)) begin
      error($sformatf("%0d stop requests for %0d failing compares", stops_seen, fail_count));
    end
    if (expect_compares >= 0 && compares_seen != expect_compares) begin
      error($sformatf("%0d compares, expected %0d", compares_seen, expect_compares));
    end
    if (done_seen != expect_complete) error($sformatf("done %0d times, expected %0d", done_seen, expect_complete));
    if (status0 != expect_status0) error($sformatf("status0 %h, expected %h", status0, expect_status0));
    if (status1 != expect_status1) error($sformatf("status1 %h, expected %h", status1, expect_status1));
    if (status2 != expect_status2) error($sformatf("status2 %h, expected %h", status2, expect_status2));
    if (status_fail != (expect_fail != 0)) error($sformatf("mbist_fail %0b, expected %0d", status_fail, expect_fail));
    $display("status0 %h status1 %h status2 %h fail %0b", status0, status1, status2, status_fail);

    // clear
    wait (edge_count == x0 + 34);
    @(negedge clk);
    if (status0 != '0 || status1 != '0 || status2 != '0 || status_fail) error("results not cleared by clear");
    $display("bus samples checked %0d of %0d, line changes checked %0d, compares %0d, failing %0d, operations %0d %0d %0d %0d",
             events_checked, event_count, launches_checked, compares_seen, fails_seen, operations[0], operations[1],
             operations[2], operations[3]);
    if (launch_errors != 0) error($sformatf("%0d bus lines launched on the wrong edge kind or late", launch_errors));
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (MAX_EDGE + 100) @(posedge clk);
    $display("error: cycle watchdog");
    $display("FAIL %s (cycle watchdog)", test_name);
    $finish;
  end

endmodule
