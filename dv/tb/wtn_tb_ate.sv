module wtn_tb_ate
  import wtn_tb_pkg::*;
(
    output logic       clk_tst,
    output logic [7:0] ate_si,
    input  logic [7:0] ate_so,
    input  logic [3:0] dom_clk
);

  localparam logic [7:0] START_CODE = 8'hA5;

  // clk_tst runs while running is set and parks low otherwise
  bit running = 1'b1;
  bit parked = 1'b0;
  int unsigned half = TST_HALF;
  longint unsigned edges = 0;
  realtime edge_time = 0;

  // stream from the start-code edge: ate_si driven for line n, ate_so expected at the edge of line n
  logic [7:0] stream_si[$];
  logic [7:0] stream_so[$];
  logic [7:0] stream_care[$];
  bit stream_pending = 1'b0;
  bit stream_active = 1'b0;
  bit stream_done = 1'b0;
  int unsigned position = 0;
  longint unsigned start_edge = 0;

  // results of the running stream
  int unsigned mismatches = 0;
  // set by a test that expects the unload to differ, so that mismatches are counted, not failed
  bit mismatch_expected = 1'b0;
  longint unsigned compared = 0;
  logic [3:0] pulses[$];

  // idle ate_si is drawn at random and never equals the start code
  logic [31:0] idle_state = 32'h0A7E_0001;
  bit idle_random = 1'b1;

  realtime rise_time[4];

  initial begin
    clk_tst = 1'b0;
    ate_si  = 8'h00;
    for (int g = 0; g < 4; g++) rise_time[g] = -1.0;
  end

  for (genvar g = 0; g < 4; g++) begin : g_rise
    always @(posedge dom_clk[g]) rise_time[g] = $realtime;
  end

  function automatic logic [7:0] idle_value();
    logic [7:0] value;
    if (!idle_random) return 8'h00;
    do value = 8'(xorshift(idle_state)); while (value == START_CODE);
    return value;
  endfunction

  // rising edges land on odd picoseconds, clear of every clk_sys edge
  function automatic longint unsigned low_time();
    longint unsigned rise;
    rise = longint'($realtime) + half;
    return rise % 2 == 0 ? half + 1 : half;
  endfunction

  initial begin
    if ($test$plusargs("tst_static")) running = 1'b0;
    forever begin
      if (!running) begin
        parked = 1'b1;
        wait (running);
        parked = 1'b0;
      end
      #(low_time());

      // a stop in the low phase takes effect at once, the clock stays low
      if (running) begin
        sample_edge();
        clk_tst   = 1'b1;
        edge_time = $realtime;
        edges++;
        #(half);
        clk_tst = 1'b0;
        drive_next();
      end
    end
  end

  // ate_so as the tester samples it, just before the rising edge
  function automatic void sample_edge();
    logic [7:0] differ;
    if (!stream_active) return;
    differ = (ate_so ^ stream_so[position]) & stream_care[position];
    compared += $countones(stream_care[position]);
    if (differ != 0) begin
      mismatches++;
      if (mismatches <= 10 && !mismatch_expected)
        fail($sformatf(
             "ate: line %0d: ate_so 0x%02h, expected 0x%02h under care 0x%02h",
             position,
             ate_so,
             stream_so[position],
             stream_care[position]
             ));
    end
  endfunction

  // group clock pulses that coincide with a tester edge of the stream
  always @(posedge clk_tst) begin
    #1;
    if (stream_active) begin
      logic [3:0] seen;
      for (int g = 0; g < 4; g++) seen[g] = rise_time[g] == edge_time;
      pulses.push_back(seen);
    end
  end

  function automatic void drive_next();
    if (stream_active) begin
      position++;
      if (position >= stream_si.size()) begin
        stream_active = 1'b0;
        stream_done   = 1'b1;
      end
    end else if (stream_pending) begin
      stream_pending = 1'b0;
      stream_active = 1'b1;
      position = 0;
      start_edge = edges + 1;
    end
    ate_si = stream_active ? stream_si[position] : idle_value();
  endfunction

  // stream file of a model case, one "<ate_si> <ate_so> <care>" line per tester edge
  task automatic load_stream(input string path, output bit ok);
    int file;
    int fields;
    logic [7:0] si;
    logic [7:0] so;
    logic [7:0] care;
    ok = 0;
    stream_si.delete();
    stream_so.delete();
    stream_care.delete();
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("ate: cannot open %s", path));
      return;
    end
    while (!$feof(
        file
    )) begin
      fields = $fscanf(file, "%h %h %h\n", si, so, care);
      if (fields <= 0) break;
      if (fields != 3) begin
        fail($sformatf("ate: %s: unparsed line %0d", path, stream_si.size() + 1));
        $fclose(file);
        return;
      end
      stream_si.push_back(si);
      stream_so.push_back(so);
      stream_care.push_back(care);
    end
    $fclose(file);
    if (stream_si.size() == 0 || stream_si[0] != START_CODE) begin
      fail($sformatf("ate: %s does not begin with the start code", path));
      return;
    end
    ok = 1;
  endtask

  // stimulus only, for tests that judge timing: start code, then random data, nothing compared
  function automatic void random_stream(int unsigned lines, int unsigned seed);
    logic [31:0] state;
    state = seed + 32'h5EED_A7E0;
    stream_si.delete();
    stream_so.delete();
    stream_care.delete();
    for (int unsigned n = 0; n < lines; n++) begin
      stream_si.push_back(n == 0 ? START_CODE : 8'(xorshift(state)));
      stream_so.push_back(8'h00);
      stream_care.push_back(8'h00);
    end
  endfunction

  // the start code goes out at the next falling edge and is sampled at the edge after it
  task automatic send();
    mismatches = 0;
    compared   = 0;
    pulses.delete();
    stream_done = 1'b0;
    stream_pending = 1'b1;
    wait (stream_active);
  endtask

  task automatic wait_stream_done();
    wait (stream_done);
  endtask

  // drop what is left of the stream after an abort
  function automatic void cancel();
    stream_pending = 1'b0;
    stream_active  = 1'b0;
  endfunction

  // park clk_tst low at the end of its high phase, or at once in its low phase, and restart it
  task automatic stop_clock();
    running = 1'b0;
    wait (parked);
  endtask

  task automatic start_clock();
    running = 1'b1;
  endtask

  // tester edge number of stream line n
  function automatic longint unsigned line_edge(int unsigned n);
    return start_edge + n;
  endfunction

endmodule
