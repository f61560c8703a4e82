`timescale 1ps / 1ps

module sync_lane #(
    parameter bit SRC_ASYNC_RESET = 1'b0,
    parameter int unsigned LANE = 0
) (
    input logic dst_clk
);

  localparam int unsigned WIDTH = 32;
  localparam int unsigned DST_PERIOD = 15625;
  localparam int unsigned TCK_PERIOD = 62500;
  localparam int unsigned TST_PERIOD = 31250;
  localparam int unsigned READY_TIMEOUT = 400;
  localparam int unsigned TRAFFIC_WORDS = 3000;
  localparam int unsigned DST_RESET_WORDS = 2000;
  localparam int unsigned SWEEP_OFFSETS = 9;
  localparam int unsigned SWEEP_REPEATS = 60;

  typedef logic [WIDTH-1:0] word_t;

  typedef struct {
    word_t data;
    bit droppable;
    bit in_window;
    longint unsigned accepted_at;
  } entry_t;

  logic  src_clk = 1'b0;
  logic  src_rst = 1'b0;
  logic  src_valid = 1'b0;
  word_t src_data = '0;
  logic  src_ready;
  logic  dst_rst = 1'b1;
  logic  src_in_reset_dst;
  logic  dst_valid;
  word_t dst_data;

  wtn_sync_handshake #(
      .WIDTH(WIDTH),
      .SRC_ASYNC_RESET(SRC_ASYNC_RESET)
  ) u_dut (
      .src_clk(src_clk),
      .src_rst(src_rst),
      .src_valid(src_valid),
      .src_data(src_data),
      .src_ready(src_ready),
      .dst_clk(dst_clk),
      .dst_rst(dst_rst),
      .src_in_reset_dst(src_in_reset_dst),
      .dst_valid(dst_valid),
      .dst_data(dst_data)
  );

  string name;
  string test_name;
  bit done = 1'b0;
  bit stuck = 1'b0;
  int unsigned errors = 0;
  int unsigned src_period = TCK_PERIOD;
  longint unsigned src_cycle = 0;
  longint unsigned dst_cycle = 0;

  // source reset seen by the destination
  // both edges go through two plain flops, so the request can reach the destination before
  // src_in_reset_dst rises, which is the late case the handshake has to tolerate
  logic [1:0] reset_sync = 2'b11;
  bit reset_dst_direct = 1'b0;
  logic reset_dst_value = 1'b1;

  always_ff @(posedge dst_clk) reset_sync <= {reset_sync[0], src_rst};
  assign src_in_reset_dst = reset_dst_direct ? reset_dst_value : reset_sync[1];

  task automatic error(input string text);
    errors++;
    if (errors < 40)
      $display("[%s] dst cycle %0d src cycle %0d error: %s", name, dst_cycle, src_cycle, text);
  endtask

  // scoreboard
  entry_t pending[$];
  bit offered[word_t];
  bit delivered_words[word_t];
  bit dropped_words[word_t];
  int unsigned accepted_count = 0;
  int unsigned delivered_count = 0;
  int unsigned dropped_count = 0;

  // from a destination reset to the next delivery, words the source accepts may be lost
  bit dst_reset_window = 1'b0;
  bit tolerate_window = 1'b0;
  int unsigned window_accepts = 0;
  int unsigned window_losses = 0;

  function automatic word_t fresh_word();
    word_t word;
    do word = $urandom(); while (offered.exists(word));
    offered[word] = 1'b1;
    return word;
  endfunction

  function automatic void mark_droppable();
    foreach (pending[i]) pending[i].droppable = 1'b1;
  endfunction

  always @(posedge src_clk) begin
    src_cycle++;
    if (src_valid && src_ready) begin
      pending.push_back('{data: src_data,
                        droppable: src_rst || (tolerate_window && dst_reset_window),
                        in_window: dst_reset_window, accepted_at: src_cycle});
      accepted_count++;
      if (dst_reset_window) window_accepts++;
    end
  end

  always @(posedge dst_clk) begin
    int index;
    dst_cycle++;
    if (dst_valid && !dst_rst) begin
      index = -1;
      foreach (pending[i]) begin
        if (pending[i].data == dst_data) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        if (delivered_words.exists(dst_data)) error($sformatf("word %h delivered twice", dst_data));
        else if (dropped_words.exists(dst_data))
          error($sformatf("word %h delivered after a later word", dst_data));
        else if (offered.exists(dst_data))
          error($sformatf("word %h was on src_data but never accepted", dst_data));
        else if (pending.size() > 0)
          error($sformatf(
                "torn word, expected %h, seen %h (differs in %h)",
                pending[0].data,
                dst_data,
                pending[0].data ^ dst_data
                ));
        else error($sformatf("word %h delivered with none pending", dst_data));
      end else begin
        repeat (index) begin
          dropped_words[pending[0].data] = 1'b1;
          if (pending[0].in_window) window_losses++;
          if (pending[0].droppable) dropped_count++;
          else
            error($sformatf(
                  "word %h accepted at src cycle %0d skipped, seen %h next",
                  pending[0].data,
                  pending[0].accepted_at,
                  dst_data
                  ));
          void'(pending.pop_front());
        end
        void'(pending.pop_front());
        delivered_words[dst_data] = 1'b1;
        delivered_count++;
        dst_reset_window = 1'b0;
      end
    end
  end

  // source side
  // inputs change 1 ps after a source edge through blocking writes, because the simulator
  // does not keep the order of two nonblocking writes to one variable from a suspended task
  task automatic src_step();
    @(posedge src_clk);
    #1;
  endtask

  task automatic src_idle(input int unsigned cycles);
    repeat (cycles) begin
      src_step();
      src_data = fresh_word();
    end
  endtask

  // offer a word until it is accepted; the data may change while src_ready is low
  task automatic send_word(input int unsigned change_odds, output word_t accepted);
    int unsigned waited;
    bit taken;
    accepted = 'x;
    if (stuck) return;
    waited = 0;
    src_valid = 1'b1;
    src_data = fresh_word();
    forever begin
      @(posedge src_clk);
      taken = src_valid && src_ready;
      #1;
      if (taken) begin
        accepted = src_data;
        break;
      end
      waited++;
      if (waited > READY_TIMEOUT) begin
        error($sformatf("src_ready low for %0d source cycles", READY_TIMEOUT));
        stuck = 1'b1;
        break;
      end
      if (change_odds > 0 && $urandom_range(change_odds - 1) == 0) src_data = fresh_word();
    end
    src_valid = 1'b0;
    src_data  = fresh_word();
  endtask

  task automatic wait_ready();
    int unsigned waited;
    waited = 0;
    while (!stuck && !src_ready) begin
      src_step();
      waited++;
      if (waited > READY_TIMEOUT) begin
        error($sformatf("src_ready low for %0d source cycles while idle", READY_TIMEOUT));
        stuck = 1'b1;
      end
    end
  endtask

  task automatic random_gap();
    int unsigned draw;
    draw = $urandom_range(9);
    if (draw >= 8) src_idle($urandom_range(4, 40));
    else if (draw >= 5) src_idle($urandom_range(1, 3));
  endtask

  // asserted anywhere in the source cycle, released just after a source edge
  task automatic pulse_src_reset(input int unsigned hold);
    #($urandom_range(1, src_period - 3));
    src_rst = 1'b1;
    mark_droppable();
    repeat (hold) src_step();
    src_rst = 1'b0;
  endtask

  task automatic dst_step();
    @(posedge dst_clk);
    #1;
  endtask

  task automatic drain();
    src_valid = 1'b0;
    wait_ready();
    repeat (16) dst_step();
    foreach (pending[i]) begin
      if (pending[i].in_window) window_losses++;
      if (pending[i].droppable) dropped_count++;
      else
        error($sformatf(
              "word %h accepted at src cycle %0d never delivered",
              pending[i].data,
              pending[i].accepted_at
              ));
    end
    pending.delete();
  endtask

  task automatic start_up();
    src_rst = 1'b1;
    dst_rst = 1'b1;
    repeat (4) src_step();
    repeat (2) dst_step();
    dst_rst = 1'b0;
    src_step();
    src_rst = 1'b0;
    wait (!src_in_reset_dst);
    wait_ready();
  endtask

  // tests
  task automatic test_traffic();
    word_t word;
    start_up();
    repeat (TRAFFIC_WORDS) begin
      random_gap();
      send_word(4, word);
    end
    drain();
    if (delivered_count < TRAFFIC_WORDS)
      error($sformatf("only %0d words delivered", delivered_count));
  endtask

  int unsigned sweep_in_flight[SWEEP_OFFSETS];
  int unsigned sweep_delivered[SWEEP_OFFSETS];
  int unsigned sweep_dropped  [SWEEP_OFFSETS];

  task automatic test_src_reset_sweep();
    int unsigned order[SWEEP_OFFSETS];
    word_t word;
    start_up();
    for (int i = 0; i < SWEEP_OFFSETS; i++) begin
      sweep_in_flight[i] = 0;
      sweep_delivered[i] = 0;
      sweep_dropped[i]   = 0;
    end
    repeat (SWEEP_REPEATS) begin
      for (int i = 0; i < SWEEP_OFFSETS; i++) order[i] = i;
      order.shuffle();
      foreach (order[k]) begin
        src_idle($urandom_range(2));
        send_word(0, word);
        if (stuck) return;
        repeat (order[k]) @(posedge src_clk);
        fork
          pulse_src_reset($urandom_range(2, 5));
        join_none
        wait (src_rst);
        if (!delivered_words.exists(word)) sweep_in_flight[order[k]]++;
        wait (!src_rst);
        wait (!src_in_reset_dst);
        wait_ready();
        repeat (8) dst_step();
        if (delivered_words.exists(word)) sweep_delivered[order[k]]++;
        else sweep_dropped[order[k]]++;

        // a clean word now and then shows the source is usable again
        if ($urandom_range(3) == 0) begin
          send_word(0, word);
          wait_ready();
        end
      end
    end
    drain();
    for (int i = 0; i < SWEEP_OFFSETS; i++)
      $display(
          "[%s] offset %0d: reset in flight %0d, delivered %0d, dropped %0d",
          name,
          i,
          sweep_in_flight[i],
          sweep_delivered[i],
          sweep_dropped[i]
      );
    if (sweep_in_flight[0] == 0) error("no reset hit a word in flight at offset 0");
  endtask

  task automatic test_dst_reset(input bit tolerate, input bit keep_all);
    bit traffic_done;
    int unsigned resets;
    word_t word;
    start_up();
    tolerate_window = tolerate;
    traffic_done = 1'b0;
    resets = 0;
    fork
      begin
        repeat (DST_RESET_WORDS) begin
          random_gap();
          send_word(4, word);
          if (stuck) break;
        end
        traffic_done = 1'b1;
      end
      while (!traffic_done && !stuck) begin
        // random or just after a delivery, while the acknowledge is on its way back
        if ($urandom_range(1)) repeat ($urandom_range(10, 150)) dst_step();
        else begin
          do dst_step(); while (!dst_valid && !traffic_done);
          repeat ($urandom_range(10)) dst_step();
        end
        dst_rst = 1'b1;
        dst_reset_window = 1'b1;
        if (!keep_all) mark_droppable();
        repeat ($urandom_range(1, 6)) dst_step();
        dst_rst = 1'b0;
        if (!keep_all) mark_droppable();
        resets++;
      end
    join
    drain();
    $display("[%s] %0d destination resets, %0d words accepted before the next delivery", name,
             resets, window_accepts);
    $display("[%s] %0d of those words lost", name, window_losses);
    if (resets < 10) error($sformatf("only %0d destination resets", resets));
  endtask

  task automatic test_async_reset_no_clock();
    int unsigned settle;
    // src_clk stays low from time 0
    reset_dst_direct = 1'b1;
    reset_dst_value = 1'b1;
    dst_rst = 1'b1;
    $display("[%s] request flop at power-up: %b", name, u_dut.request);
    // set the request flop as well, so every seed starts from the hazardous power-up value
    u_dut.request = 1'b1;
    #($urandom_range(1, 2 * DST_PERIOD));
    src_rst = 1'b1;
    repeat (4) dst_step();
    dst_rst = 1'b0;
    settle  = $urandom_range(50, 200);
    repeat (settle) dst_step();
    reset_dst_value = 1'b0;
    repeat (500) dst_step();
    if (src_cycle != 0) error($sformatf("src_clk toggled %0d times", src_cycle));
    if (delivered_count != 0 || accepted_count != 0)
      error($sformatf("%0d words delivered with src_rst high and src_clk stopped", delivered_count
            ));
    $display("[%s] %0d destination cycles with src_in_reset_dst high, 500 after it fell", name,
             settle + 4);
  endtask

  initial begin
    int unsigned seed;
    int unsigned phase;
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 2 + LANE));

    // tck or clk_tst with a small frequency offset, so the phase to clk_sys drifts
    src_period = ((seed + LANE) % 2) ? TST_PERIOD : TCK_PERIOD;
    src_period += $urandom_range(src_period / 200) - src_period / 400;
    phase = $urandom_range(1, src_period - 1);
    name = $sformatf("%s reset, %s", SRC_ASYNC_RESET ? "async" : "sync",
                     src_period > 45000 ? "tck" : "clk_tst");
    $display("[%s] source period %0d ps, first edge at %0d ps", name, src_period, phase);

    if (test_name == "async_reset_no_clock") begin
      if (SRC_ASYNC_RESET) test_async_reset_no_clock();
      else $display("[%s] takes no part in this test", name);
    end else begin
      fork
        begin
          #phase;
          forever begin
            src_clk = 1'b1;
            #(src_period / 2) src_clk = 1'b0;
            #(src_period - src_period / 2);
          end
        end
      join_none
      case (test_name)
        "traffic": test_traffic();
        "src_reset_sweep": test_src_reset_sweep();
        "dst_reset": test_dst_reset(1'b1, 1'b0);
        "dst_reset_no_loss": test_dst_reset(1'b0, 1'b0);
        "dst_reset_in_flight": test_dst_reset(1'b0, 1'b1);
        "pulse_after_reset", "pulse_reset_parked", "pulse_reset_traffic", "dst_stopped_reset": begin
          // held in reset, so that its checker does not judge flops left at power-up values
          src_rst = 1'b1;
          $display("[%s] takes no part in this test", name);
        end
        default: error($sformatf("unknown test %s", test_name));
      endcase
    end
    $display("[%s] accepted %0d, delivered %0d, dropped %0d", name, accepted_count,
             delivered_count, dropped_count);
    done = 1'b1;
  end

endmodule

module sync_pulse_lane #(
    parameter int unsigned DST_PERIOD = 31250,
    parameter int unsigned LANE = 0
) (
    input logic src_clk
);

  localparam int unsigned EVENTS = 400;
  localparam int unsigned PARKED_ROUNDS = 100;
  // destination edges from the first source edge out of a source reset to a second event
  localparam int unsigned HOLD_EDGES = 4;
  localparam int unsigned SETTLE_EDGES = 8;

  logic dst_clk = 1'b0;
  bit dst_parked = 1'b0;
  int unsigned period;
  logic src_rst = 1'b1;
  logic dst_rst = 1'b1;
  logic src_pulse = 1'b0;
  logic dst_pulse;

  wtn_sync_pulse u_dut (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_pulse(src_pulse),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_pulse(dst_pulse)
  );

  string name;
  bit done = 1'b0;
  int unsigned errors = 0;
  int unsigned received = 0;

  always_ff @(posedge dst_clk) if (dst_pulse && !dst_rst) received <= received + 1;

  task automatic error(input string text);
    errors++;
    if (errors < 40) $display("[%s] error: %s", name, text);
  endtask

  task automatic src_step();
    @(posedge src_clk);
    #1;
  endtask

  task automatic dst_step();
    @(posedge dst_clk);
    #1;
  endtask

  // one event from the source, then enough time for it to arrive
  task automatic send_and_check(input string after);
    int unsigned earlier;
    earlier = received;
    src_pulse = 1'b1;
    src_step();
    src_pulse = 1'b0;
    repeat (6) dst_step();
    if (received != earlier + 1)
      error($sformatf("event sent in the first cycle after %s gave %0d pulses", after,
                      received - earlier));
  endtask

  // events in the first destination cycle after a destination reset and in the first source
  // cycle after a source reset, each reset 1 to 8 edges long
  task automatic test_pulse_after_reset();
    repeat (8) src_step();
    src_rst = 1'b0;
    repeat (8) dst_step();
    dst_rst = 1'b0;
    repeat (4) dst_step();
    repeat (EVENTS) begin
      int unsigned earlier;
      if ($urandom_range(1)) begin
        dst_rst = 1'b1;
        repeat ($urandom_range(1, 8)) dst_step();
        earlier = received;
        dst_rst = 1'b0;
        // first destination cycle after the reset, at any source edge in it
        #($urandom_range(0, DST_PERIOD - 2));
        send_and_check("a destination reset");
      end else begin
        src_step();
        src_rst = 1'b1;
        repeat ($urandom_range(1, 8)) src_step();
        src_rst = 1'b0;
        send_and_check("a source reset");
      end
      // a reset alone gives no pulse
      earlier = received;
      repeat (4) dst_step();
      if (received != earlier) error("pulse with no event");
    end
    $display("[%s] %0d events after resets, %0d pulses", name, EVENTS, received);
  endtask

  task automatic send_one();
    src_pulse = 1'b1;
    src_step();
    src_pulse = 1'b0;
  endtask

  task automatic start_up();
    repeat (8) src_step();
    src_rst = 1'b0;
    repeat (8) dst_step();
    dst_rst = 1'b0;
    repeat (4) dst_step();
  endtask

  // Source resets while dst_clk is parked low, as clk_tst may be during a system reset, with the
  // toggle at either level. An event sent after the reset, still with the clock parked, arrives
  // once the clock restarts, and the reset alone gives no pulse.
  task automatic test_pulse_reset_parked();
    int unsigned expected;
    int unsigned earlier;
    int unsigned spurious;
    start_up();
    spurious = 0;
    repeat (PARKED_ROUNDS) begin
      if ($urandom_range(1)) begin
        send_one();
        repeat (SETTLE_EDGES) dst_step();
      end
      earlier = received;
      dst_parked = 1'b1;
      #(2 * period);
      repeat ($urandom_range(0, 4)) src_step();
      src_rst = 1'b1;
      repeat ($urandom_range(1, 8)) src_step();
      src_rst  = 1'b0;
      expected = $urandom_range(1);
      repeat ($urandom_range(0, 6)) src_step();
      if (expected != 0) send_one();
      repeat ($urandom_range(0, 20)) src_step();
      dst_parked = 1'b0;
      repeat (SETTLE_EDGES) dst_step();
      if (received != earlier + expected) begin
        error($sformatf(
              "%0d events sent with dst_clk parked after a source reset gave %0d pulses",
              expected,
              received - earlier
              ));
        if (expected == 0) spurious++;
      end
    end
    $display("[%s] %0d source resets with dst_clk parked, %0d pulses, %0d without an event", name,
             PARKED_ROUNDS, received, spurious);
  endtask

  // Random resets of either side at any phase, some with an event in flight, each followed by
  // one to three events. The first event after a source reset goes in its first source cycle at
  // the earliest and later ones wait HOLD_EDGES destination edges, as wtn_sync_pulse requires.
  task automatic test_pulse_reset_traffic();
    int unsigned burst;
    int unsigned in_flight;
    int unsigned earlier;
    int unsigned lost;
    int unsigned source_resets;
    lost = 0;
    source_resets = 0;
    start_up();
    repeat (EVENTS / 2) begin
      bit source_reset;
      source_reset = $urandom_range(1);
      earlier = received;
      in_flight = $urandom_range(1);
      if (in_flight != 0) begin
        send_one();
        repeat ($urandom_range(0, 3)) src_step();
      end
      if (source_reset) begin
        source_resets++;
        #($urandom_range(1, 15000));
        src_step();
        src_rst = 1'b1;
        repeat ($urandom_range(1, 8)) src_step();
        src_rst = 1'b0;
      end else begin
        dst_step();
        dst_rst = 1'b1;
        repeat ($urandom_range(1, 8)) dst_step();
        dst_rst = 1'b0;
      end
      burst = $urandom_range(1, 3);
      repeat ($urandom_range(0, 3)) src_step();
      send_one();
      for (int i = 1; i < burst; i++) begin
        repeat (i == 1 && source_reset ? HOLD_EDGES : $urandom_range(2, 4)) dst_step();
        send_one();
      end
      repeat (SETTLE_EDGES) dst_step();
      if (received < earlier + burst || received > earlier + burst + in_flight)
        error($sformatf(
              "%0d events after a %s reset and %0d in flight gave %0d pulses",
              burst,
              source_reset ? "source" : "destination",
              in_flight,
              received - earlier
              ));
      else if (received < earlier + burst + in_flight) lost++;
    end
    $display("[%s] %0d resets, %0d of the source, %0d events in flight lost, %0d pulses", name,
             EVENTS / 2, source_resets, lost, received);
  endtask

  initial begin
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 2 + LANE + 7));
    period = DST_PERIOD + $urandom_range(DST_PERIOD / 200);
    name = $sformatf("pulse to a %0d ps clock", period);
    fork
      begin
        #($urandom_range(1, period - 1));
        forever begin
          if (dst_parked) wait (!dst_parked);
          dst_clk = 1'b1;
          #(period / 2) dst_clk = 1'b0;
          #(period - period / 2);
        end
      end
    join_none
    case (test_name)
      "pulse_after_reset": test_pulse_after_reset();
      "pulse_reset_parked": test_pulse_reset_parked();
      "pulse_reset_traffic": test_pulse_reset_traffic();
      default: ;
    endcase
    done = 1'b1;
  end

endmodule

module sync_stop_lane (
    input logic src_clk
);

  localparam int unsigned WIDTH = 32;
  localparam int unsigned TCK_PERIOD = 62500;
  localparam int unsigned ROUNDS = 40;
  localparam int unsigned RESET_CYCLES = 14;
  // destination edges from the first one after a reset to the first delivery
  localparam int unsigned FIRST_DELIVERY = 16;

  typedef logic [WIDTH-1:0] word_t;

  logic  dst_clk = 1'b0;
  bit    dst_running = 1'b0;
  int unsigned period;
  logic  src_rst = 1'b1;
  logic  src_valid = 1'b0;
  word_t src_data = '0;
  logic  src_ready;
  logic  dst_rst = 1'b1;
  logic  dst_valid;
  word_t dst_data;

  // clk_sys to tck with the destination reset as tap_reset drives it, as in the status copy
  wtn_sync_handshake #(
      .WIDTH(WIDTH),
      .SRC_ASYNC_RESET(1'b0),
      .DST_CLOCK_STOPS(1'b1)
  ) u_dut (
      .src_clk(src_clk),
      .src_rst(src_rst),
      .src_valid(src_valid),
      .src_data(src_data),
      .src_ready(src_ready),
      .dst_clk(dst_clk),
      .dst_rst(dst_rst),
      .src_in_reset_dst(1'b0),
      .dst_valid(dst_valid),
      .dst_data(dst_data)
  );

  string name = "clk_sys to a stopping tck";
  bit done = 1'b0;
  int unsigned errors = 0;
  longint unsigned dst_edges = 0;

  task automatic error(input string text);
    errors++;
    if (errors < 40) $display("[%s] dst edge %0d error: %s", name, dst_edges, text);
  endtask

  // scoreboard: words accepted since the last reset, in order, and those cut by a reset
  word_t pending[$];
  bit stale[word_t];
  int unsigned delivered_count = 0;
  int unsigned stale_count = 0;

  always @(posedge src_clk) begin
    if (src_valid && src_ready && !src_rst) pending.push_back(src_data);
  end

  always @(posedge dst_clk) begin
    dst_edges++;
    if (dst_valid && !dst_rst) begin
      delivered_count++;
      if (pending.size() > 0 && pending[0] == dst_data) begin
        void'(pending.pop_front());
      end else if (stale.exists(dst_data)) begin
        stale_count++;
        error($sformatf("word %h accepted before the reset delivered after it", dst_data));
      end else if (dst_data inside {pending}) begin
        error($sformatf("word %h delivered ahead of %h", dst_data, pending[0]));
      end else begin
        error($sformatf("word %h delivered, never accepted", dst_data));
      end
    end
  end

  // source as the status refresh drives it: a word offered in every cycle
  task automatic drive_source();
    forever begin
      @(posedge src_clk);
      #1;
      src_valid = !src_rst;
      src_data  = $urandom();
    end
  endtask

  initial begin
    forever begin
      wait (dst_running);
      #(period - period / 2) dst_clk = 1'b1;
      #(period / 2) dst_clk = 1'b0;
    end
  end

  task automatic src_step();
    @(posedge src_clk);
    #1;
  endtask

  task automatic dst_step();
    @(posedge dst_clk);
    #1;
  endtask

  task automatic park_dst();
    dst_running = 1'b0;
    #(period + 1);
  endtask

  // the source reset follows the destination's by two or three source edges, as jtag_reset
  // follows tap_reset, and words accepted before it are stale from then on
  task automatic reset_src();
    repeat ($urandom_range(2, 3)) src_step();
    src_rst = 1'b1;
    foreach (pending[i]) stale[pending[i]] = 1'b1;
    pending.delete();
  endtask

  // tap_reset falls at a destination edge and jtag_reset three or four source edges later
  task automatic release_at_dst_edge(output longint unsigned release_edge);
    dst_step();
    dst_rst = 1'b0;
    release_edge = dst_edges;
    repeat ($urandom_range(3, 4)) src_step();
    src_rst = 1'b0;
  endtask

  // Round 0 starts from power-up with the request synchronizer and request_seen set and the
  // acknowledge low, the state that takes a word at the second edge. Later rounds either stop
  // the clock at a random point of the refresh, before or after the destination reset, or keep
  // it running through a reset of one to three edges, as Test-Logic-Reset does.
  task automatic test_dst_stopped_reset();
    int unsigned left_set;
    int unsigned first_longest;
    int unsigned stopped;
    left_set = 0;
    first_longest = 0;
    stopped = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned release_edge;
      int unsigned earlier;
      earlier = delivered_count;
      if (round == 0 || $urandom_range(2) != 0) begin
        stopped++;
        if (round > 0) begin
          repeat ($urandom_range(20, 200)) dst_step();
          #($urandom_range(1, period));
          if ($urandom_range(1)) begin
            park_dst();
            #($urandom_range(1, period));
            dst_rst = 1'b1;
          end else begin
            dst_rst = 1'b1;
            repeat ($urandom_range(0, 3)) dst_step();
            park_dst();
          end
          reset_src();
        end
        repeat (RESET_CYCLES) src_step();
        repeat ($urandom_range(2, 40)) src_step();
        dst_running = 1'b1;
        release_at_dst_edge(release_edge);
        if (u_dut.request_dst === 1'b1 && u_dut.request_seen === 1'b1 && u_dut.acknowledge === 1'b0)
          left_set++;
      end else begin
        repeat ($urandom_range(20, 200)) dst_step();
        dst_rst = 1'b1;
        fork
          reset_src();
          repeat ($urandom_range(0, 2)) dst_step();
        join
        release_at_dst_edge(release_edge);
      end

      while (delivered_count == earlier && dst_edges - release_edge < FIRST_DELIVERY) dst_step();
      if (delivered_count == earlier)
        error($sformatf("nothing delivered in %0d edges after the reset", FIRST_DELIVERY));
      else if (dst_edges - release_edge > first_longest) first_longest = dst_edges - release_edge;
    end
    $display("[%s] %0d resets, %0d with the clock stopped, %0d of those with a request level",
             name, ROUNDS, stopped, left_set);
    $display("[%s] %0d words delivered, %0d stale, the first after a reset by edge %0d", name,
             delivered_count, stale_count, first_longest);
  endtask

  initial begin
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // no random draw in other tests, which would change their stimulus
    if (test_name == "dst_stopped_reset") begin
      void'($urandom(seed * 2 + 11));
      period = TCK_PERIOD + $urandom_range(TCK_PERIOD / 200);
      // power-up values that take a word at the second edge in a destination without settling
      u_dut.u_request_sync.stage = '1;
      u_dut.request_seen = 1'b1;
      u_dut.acknowledge = 1'b0;
      fork
        drive_source();
      join_none
      test_dst_stopped_reset();
    end
    done = 1'b1;
  end

endmodule

module sync_tb;

  localparam int unsigned DST_HIGH = 7812;
  localparam int unsigned DST_LOW = 7813;

  logic dst_clk = 1'b0;

  always begin
    #DST_LOW dst_clk = 1'b1;
    #DST_HIGH dst_clk = 1'b0;
  end

  sync_lane #(
      .SRC_ASYNC_RESET(1'b0),
      .LANE(0)
  ) u_sync_reset (
      .dst_clk(dst_clk)
  );

  sync_lane #(
      .SRC_ASYNC_RESET(1'b1),
      .LANE(1)
  ) u_async_reset (
      .dst_clk(dst_clk)
  );

  // clk_sys to clk_tst at 24 MHz and to tck, the destinations of the pulse synchronizer
  sync_pulse_lane #(
      .DST_PERIOD(41667),
      .LANE(0)
  ) u_pulse_tst (
      .src_clk(dst_clk)
  );

  sync_pulse_lane #(
      .DST_PERIOD(62500),
      .LANE(1)
  ) u_pulse_tck (
      .src_clk(dst_clk)
  );

  // clk_sys to tck, whose clock stops through its reset
  sync_stop_lane u_stop_tck (.src_clk(dst_clk));

  initial begin
    string test_name;
    int unsigned seed;
    int unsigned errors;
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    wait (u_sync_reset.done && u_async_reset.done && u_pulse_tst.done && u_pulse_tck.done &&
          u_stop_tck.done);
    errors = u_sync_reset.errors + u_async_reset.errors + u_pulse_tst.errors + u_pulse_tck.errors +
        u_stop_tck.errors;
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

  initial begin
    #(64'd15625 * 2000000);
    $display("error: cycle watchdog");
    $display("FAIL (cycle watchdog)");
    $finish;
  end

endmodule
