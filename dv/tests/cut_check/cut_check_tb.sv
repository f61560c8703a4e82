module cut_check_tb;
  import cut_pkg::*;

  localparam int unsigned CONFIG_WIDTH = 96;

  logic clk;
  logic [GROUPS-1:0] clock_enable;
  logic [GROUPS-1:0] dom_clk;
  logic dom_rst_n;
  logic dom_se;
  logic [CHAINS-1:0] dom_si;
  logic [CHAINS-1:0] dom_so;
  logic dom_iso_en;
  logic dom_mem_bypass;
  logic [TP_COUNT-1:0] dom_tp_en;
  logic [TP_COUNT-1:0] dom_tp_obs;
  logic [TP_COUNT-1:0] observed;
  logic [FN_IN_WIDTH-1:0] fn_in;
  logic [FN_OUT_WIDTH-1:0] fn_out;
  logic [WEIGHT_WIDTH-1:0] x_mem_data;
  logic [PROBE_WIDTH-1:0] x_probe;

  int unsigned patterns;
  logic [CHAINS-1:0] load_data[int unsigned];
  logic [CONFIG_WIDTH-1:0] configs[int unsigned];
  int unload_file;
  int obs_file;
  longint unsigned cycles;

  cut_top u_cut (
      .dom_clk       (dom_clk),
      .dom_rst_n     (dom_rst_n),
      .dom_se        (dom_se),
      .dom_si        (dom_si),
      .dom_so        (dom_so),
      .dom_test_mode (1'b1),
      .dom_iso_en    (dom_iso_en),
      .dom_hold_en   (1'b1),
      .dom_mem_bypass(dom_mem_bypass),
      .dom_tp_en     (dom_tp_en),
      .dom_tp_obs    (dom_tp_obs),
      .fn_in         (fn_in),
      .fn_out        (fn_out),
      .x_mem_data    (x_mem_data),
      .x_probe       (x_probe)
  );

  // clock gates, enables change on the falling edge
  initial clk = 1'b0;
  always #5 clk = ~clk;
  assign dom_clk = {GROUPS{clk}} & clock_enable;

  always @(posedge clk) cycles <= cycles + 1;

  // each group's observation points are taken before each of its pulses, so the last one remains
  task automatic run_cycles(input logic [GROUPS-1:0] enable);
    clock_enable = enable;
    #1;
    if (dom_se == 1'b0) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (enable[group]) observed[group*TP_PER_GROUP+:TP_PER_GROUP] = dom_tp_obs[group*TP_PER_GROUP+:TP_PER_GROUP];
      end
    end
    @(posedge clk);
    @(negedge clk);
  endtask

  // shift one pattern in while the previous one comes out
  task automatic shift(input int unsigned pattern, input bit unload);
    dom_se = 1'b1;
    for (int unsigned cycle = 0; cycle < CHAIN_LENGTH; cycle++) begin
      dom_si = pattern < patterns ? load_data[pattern*CHAIN_LENGTH+cycle] : '0;
      if (unload) $fdisplay(unload_file, "%h", dom_so);
      run_cycles('1);
    end
  endtask

  task automatic capture(input logic [CONFIG_WIDTH-1:0] settings);
    logic [GROUPS-1:0][2:0] pulses;
    logic [GROUPS-1:0] mask;
    logic stagger;
    int train;
    pulses = settings[11:0];
    mask = settings[15:12];
    stagger = settings[16];
    dom_se = 1'b0;
    observed = '0;
    run_cycles('0);
    if (stagger) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (!mask[group]) begin
          for (int pulse = 0; pulse < int'(pulses[group]); pulse++) run_cycles(GROUPS'(1) << group);
        end
      end
    end else begin
      train = 0;
      for (int group = 0; group < GROUPS; group++) begin
        if (!mask[group] && int'(pulses[group]) > train) train = pulses[group];
      end
      for (int cycle = 0; cycle < int'(train); cycle++) begin
        logic [GROUPS-1:0] enable;
        for (int group = 0; group < GROUPS; group++) begin
          enable[group] = !mask[group] && cycle >= int'(train) - int'(pulses[group]);
        end
        run_cycles(enable);
      end
    end
    run_cycles('0);
    $fdisplay(obs_file, "%h", observed);
  endtask

  initial begin
    string stimulus_path;
    string config_path;
    string unload_path;
    string obs_path;
    if (!$value$plusargs("patterns=%d", patterns)) $fatal(1, "missing +patterns");
    if (!$value$plusargs("stimulus=%s", stimulus_path)) $fatal(1, "missing +stimulus");
    if (!$value$plusargs("config=%s", config_path)) $fatal(1, "missing +config");
    if (!$value$plusargs("unload=%s", unload_path)) $fatal(1, "missing +unload");
    if (!$value$plusargs("obs=%s", obs_path)) $fatal(1, "missing +obs");
    $readmemh(stimulus_path, load_data);
    $readmemh(config_path, configs);
    unload_file = $fopen(unload_path, "w");
    if (unload_file == 0) $fatal(1, "cannot open %s", unload_path);
    obs_file = $fopen(obs_path, "w");
    if (obs_file == 0) $fatal(1, "cannot open %s", obs_path);

    cycles = 0;
    clock_enable = '1;
    dom_se = 1'b0;
    dom_si = '0;
    dom_iso_en = 1'b1;
    dom_mem_bypass = 1'b1;
    dom_tp_en = '0;
    observed = '0;
    fn_in = '0;
    x_mem_data = '0;
    x_probe = '0;
    dom_rst_n = 1'b0;
    @(negedge clk);
    repeat (4) run_cycles('1);
    dom_rst_n = 1'b1;

    for (int unsigned pattern = 0; pattern <= patterns; pattern++) begin
      shift(pattern, pattern > 0);
      if (pattern < patterns) begin
        dom_iso_en = configs[pattern][17];
        dom_mem_bypass = configs[pattern][18];
        fn_in = configs[pattern][19+:FN_IN_WIDTH];
        x_mem_data = configs[pattern][39+:WEIGHT_WIDTH];
        x_probe = configs[pattern][43+:PROBE_WIDTH];
        dom_tp_en = configs[pattern][64+:TP_COUNT];
        capture(configs[pattern]);
      end
    end
    $fclose(unload_file);
    $fclose(obs_file);
    $display("cut_check_tb: %0d patterns, %0d cycles", patterns, cycles);
    $finish;
  end

endmodule
