`timescale 1ps / 1ps

// wtn_sync_pulse netlist from X, with both resets at power-up and then events and resets
module pulse_x_tb;

  localparam int unsigned SRC_HALF = 7812;
  localparam int unsigned DST_HALF = 15625;
  localparam int unsigned PARK_TIME = 300000;

  reg src_clk = 1'b0;
  reg dst_clk = 1'b0;
  reg src_rst;
  reg dst_rst;
  reg src_pulse;
  reg dst_parked = 1'b0;
  reg checking = 1'b0;
  wire dst_pulse;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned pulses = 0;
  int unsigned events = 0;

  wtn_sync_pulse dut (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_pulse(src_pulse),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_pulse(dst_pulse)
  );

  always #SRC_HALF src_clk = ~src_clk;

  initial begin
    #(DST_HALF / 3);
    forever begin
      if (dst_parked) wait (!dst_parked);
      dst_clk = 1'b1;
      #DST_HALF dst_clk = 1'b0;
      #DST_HALF;
    end
  end

  task automatic count_unknown(input bit show, output int unsigned unknown);
    unknown = 0;
    `include "known_nets.vh"
  endtask

  // sampled mid-cycle, clear of the cell models' zero-delay updates
  task automatic check_known();
    int unsigned unknown;
    count_unknown(errors < 3, unknown);
    checks++;
    if (unknown != 0) begin
      errors++;
      if (errors < 10)
        $display("error: %0d flop outputs or ports unknown at %0t ps", unknown, $time);
    end
  endtask

  always @(negedge dst_clk) begin
    if (checking) check_known();
    if (checking && dst_pulse === 1'b1) pulses++;
  end

  always @(negedge src_clk) if (checking) check_known();

  task automatic expect_pulses(input string after);
    if (pulses != events) begin
      errors++;
      $display("error: %0d pulses for %0d events after %s", pulses, events, after);
    end
  endtask

  task automatic send_event();
    @(posedge src_clk);
    #1 src_pulse = 1'b1;
    @(posedge src_clk);
    #1 src_pulse = 1'b0;
    events++;
    repeat (8) @(posedge dst_clk);
    expect_pulses("an event");
  endtask

  task automatic reset_source(input int unsigned edges);
    @(posedge src_clk);
    #1 src_rst = 1'b1;
    repeat (edges) @(posedge src_clk);
    #1 src_rst = 1'b0;
  endtask

  initial begin
    bit parked;
    parked = $test$plusargs("parked");
    $display("wtn_sync_pulse netlist, dst_clk %s during the power-up source reset",
             parked ? "parked" : "running");

    // power-up, every flop and input at X until the resets are applied
    dst_parked = parked;
    #1;
    src_rst   = 1'b1;
    dst_rst   = 1'b1;
    src_pulse = 1'b0;
    repeat (4) @(posedge src_clk);
    #1 src_rst = 1'b0;
    if (parked) begin
      #PARK_TIME;
      dst_parked = 1'b0;
    end
    repeat (4) @(posedge dst_clk);
    #1 dst_rst = 1'b0;
    checking = 1'b1;
    repeat (6) @(posedge dst_clk);
    expect_pulses("the power-up resets");

    send_event();

    // a reset of either side alone
    reset_source(3);
    repeat (10) @(posedge dst_clk);
    expect_pulses("a source reset");
    send_event();
    @(posedge dst_clk);
    #1 dst_rst = 1'b1;
    repeat (3) @(posedge dst_clk);
    #1 dst_rst = 1'b0;
    repeat (10) @(posedge dst_clk);
    expect_pulses("a destination reset");
    send_event();

    // a source reset with dst_clk parked, then an event before it restarts
    #(DST_HALF / 2);
    dst_parked = 1'b1;
    #(4 * DST_HALF);
    reset_source(2);
    @(posedge src_clk);
    #1 src_pulse = 1'b1;
    @(posedge src_clk);
    #1 src_pulse = 1'b0;
    events++;
    #PARK_TIME;
    dst_parked = 1'b0;
    repeat (8) @(posedge dst_clk);
    expect_pulses("a source reset with dst_clk parked");

    $display("%0d checks, %0d pulses for %0d events", checks, pulses, events);
    if (errors == 0) $display("PASS pulse_x");
    else $display("FAIL pulse_x (%0d errors)", errors);
    $finish;
  end

endmodule

// wtn_ate netlist from X, with both resets at power-up and then a reset of each domain alone
module ate_x_tb;

  localparam int unsigned SYS_HALF = 7812;
  localparam int unsigned TST_HALF = 15625;
  localparam int unsigned PARK_TIME = 300000;
  localparam int unsigned NUM_CHAINS = 160;
  localparam int unsigned ATE_CHANNELS = 8;
  localparam int unsigned LFSR_WIDTH = 64;
  localparam int unsigned COMP_CFG_W = 36;

  reg clk_sys = 1'b0;
  reg clk_tst = 1'b0;
  reg rst;
  reg rst_tst_n;
  reg ended;
  reg capture_ack;
  reg [ATE_CHANNELS-1:0] ate_si;
  reg tst_parked = 1'b0;
  reg checking = 1'b0;
  wire running;
  wire capture_req;
  wire done;
  wire overrun;
  wire tst_reset;
  wire tst_shift;
  wire [ATE_CHANNELS-1:0] ate_so;
  wire ate_clear;
  wire ate_step;
  wire [LFSR_WIDTH-1:0] ate_inject;

  int unsigned errors = 0;
  int unsigned checks = 0;

  pulse_x_ate dut (
      .clk_sys    (clk_sys),
      .rst        (rst),
      .clk_tst    (clk_tst),
      .rst_tst_n  (rst_tst_n),
      .cfg        ({COMP_CFG_W{1'b0}}),
      .entered    (1'b0),
      .ended      (ended),
      .capture_ack(capture_ack),
      .scan_select(1'b0),
      .ate_mask   ({NUM_CHAINS{1'b0}}),
      .ate_si     (ate_si),
      .dom_so     ({NUM_CHAINS{1'b0}}),
      .running    (running),
      .capture_req(capture_req),
      .done       (done),
      .overrun    (overrun),
      .tst_reset  (tst_reset),
      .tst_shift  (tst_shift),
      .ate_so     (ate_so),
      .ate_clear  (ate_clear),
      .ate_step   (ate_step),
      .ate_inject (ate_inject)
  );

  always #SYS_HALF clk_sys = ~clk_sys;

  initial begin
    #(TST_HALF / 3);
    forever begin
      if (tst_parked) wait (!tst_parked);
      clk_tst = 1'b1;
      #TST_HALF clk_tst = 1'b0;
      #TST_HALF;
    end
  end

  task automatic count_unknown(input bit show, output int unsigned unknown);
    unknown = 0;
    `include "known_nets.vh"
  endtask

  task automatic check_known();
    int unsigned unknown;
    count_unknown(errors < 3, unknown);
    checks++;
    if (unknown != 0) begin
      errors++;
      if (errors < 10)
        $display("error: %0d flop outputs or ports unknown at %0t ps", unknown, $time);
    end
  endtask

  always @(negedge clk_tst) if (checking) check_known();
  always @(negedge clk_sys) if (checking) check_known();

  task automatic pulse_event(input bit acknowledge);
    @(posedge clk_sys);
    #1;
    if (acknowledge) capture_ack = 1'b1;
    else ended = 1'b1;
    @(posedge clk_sys);
    #1;
    capture_ack = 1'b0;
    ended = 1'b0;
    repeat (8) @(posedge clk_tst);
  endtask

  initial begin
    bit parked;
    parked = $test$plusargs("parked");
    $display("wtn_ate netlist, clk_tst %s during the power-up resets",
             parked ? "parked" : "running");

    // power-up, every flop and input at X until the resets are applied
    tst_parked = parked;
    #1;
    rst = 1'b1;
    rst_tst_n = 1'b0;
    ended = 1'b0;
    capture_ack = 1'b0;
    // ones, so that ate_inject follows ate_step rather than folding to 0 in synthesis
    ate_si = {ATE_CHANNELS{1'b1}};
    repeat (4) @(posedge clk_sys);
    #1 rst = 1'b0;
    #100000 rst_tst_n = 1'b1;
    if (parked) begin
      #PARK_TIME;
      tst_parked = 1'b0;
    end
    repeat (6) @(posedge clk_tst);
    checking = 1'b1;

    pulse_event(1'b0);
    pulse_event(1'b1);

    // a system reset alone, with clk_tst running and parked
    @(posedge clk_sys);
    #1 rst = 1'b1;
    repeat (3) @(posedge clk_sys);
    #1 rst = 1'b0;
    repeat (8) @(posedge clk_tst);
    tst_parked = 1'b1;
    #(4 * TST_HALF);
    @(posedge clk_sys);
    #1 rst = 1'b1;
    repeat (3) @(posedge clk_sys);
    #1 rst = 1'b0;
    #PARK_TIME;
    tst_parked = 1'b0;
    repeat (8) @(posedge clk_tst);

    // a tester reset alone
    #1000 rst_tst_n = 1'b0;
    #20000 rst_tst_n = 1'b1;
    repeat (8) @(posedge clk_tst);
    pulse_event(1'b0);

    if ({running, capture_req, done, overrun, tst_reset} !== 5'b0) begin
      errors++;
      $display("error: framer flags %b with no session", {running, capture_req, done, overrun,
                                                          tst_reset});
    end
    $display("%0d checks", checks);
    if (errors == 0) $display("PASS ate_x");
    else $display("FAIL ate_x (%0d errors)", errors);
    $finish;
  end

endmodule
