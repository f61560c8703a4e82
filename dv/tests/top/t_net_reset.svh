  // time of clk_sys edge k in the numbering of sampling_edge
  function automatic realtime sys_edge_time(longint unsigned k);
    return real'(SYS_HALF) + real'(k - 1) * real'(SYS_PERIOD);
  endfunction

  // the Update-DR of a network write through SIB0 swept across a system reset
  task automatic t_net_reset_first();
    localparam logic [31:0] QTIMEOUT_RESET = 32'h0001_0000;
    localparam logic [31:0] QTIMEOUT_BITS = 32'h00FF_FFFF;
    int lengths[2] = '{32, 33};
    session_cfg_t cfg;
    logic [31:0] word;
    logic [31:0] expected;
    logic [31:0] value;
    logic [31:0] later;
    logic [45:0] first;
    logic [45:0] second;
    logic error;
    longint unsigned updates;
    longint unsigned a;
    longint unsigned r;
    longint unsigned taken;
    longint after;
    longint since;
    realtime update_time;
    realtime sample_time;
    real position;
    bit applied;
    int sure_dropped;
    int sure_applied;
    longint last_dropped;
    longint first_applied;
    string what;
    cfg = default_cfg();
    start_test(cfg);
    net_start();
    net_select(0);

    // every writable bit differs from the reset value, so a partly applied word shows
    word = ~QTIMEOUT_RESET;
    expected = word & QTIMEOUT_BITS;
    later = 32'h0000_1234;
    reg_write(A_CFG_QTIMEOUT, later);
    sure_dropped = 0;
    sure_applied = 0;
    last_dropped = -1000;
    first_applied = 1000;

    foreach (lengths[k]) begin
      for (int d = 4; d <= lengths[k] + 23; d += 2) begin
        net_in[0] = seg_word(1, A_CFG_QTIMEOUT, word);
        net_scan(net_open, 1);

        // the edge that leaves Update-DR comes 19.5 tck cycles (78 clk_sys)
        // after the first negedge, and the reset is placed back from it
        @(negedge tck);
        fork
          begin
            repeat (16) @(negedge tck);
            updates = u_jtag.update_dr_count;
            fork
              u_jtag.pause_to_idle();
              begin
                wait (u_jtag.update_dr_count != updates);
                #(2 * TCK_HALF);
                taken = sampling_edge();
                update_time = $realtime;
              end
            join
          end
          begin
            repeat (77 - d) @(posedge clk_sys);
            #(SYS_HALF / 3);
            rst_sys_n = 1'b0;
            a = sampling_edge();
            repeat (lengths[k]) @(posedge clk_sys);
            #(SYS_HALF / 3);
            rst_sys_n = 1'b1;
            r = sampling_edge();
          end
        join
        after = longint'(taken) - longint'(r);
        since = longint'(taken) - longint'(a);
        position = (update_time - sys_edge_time(r)) / real'(SYS_PERIOD);
        what = $sformatf("reset of %0d, update taken at a + %0d, r %s %0d (%s%.2f cycles from edge r)", lengths[k],
                         since, after < 0 ? "-" : "+", after < 0 ? -after : after, position < 0 ? "-" : "+",
                         position < 0 ? -position : position);

        // a read of the register, and a capture of its answer
        wait_ready(400);
        u_jtag.idle(NET_GAP);
        net_in[0] = seg_word(0, A_CFG_QTIMEOUT, 0);
        net_scan(net_open, 0);
        first = net_out[0];
        u_jtag.idle(NET_GAP);
        net_in[0] = seg_word(0, NET_NOP, 0);
        net_scan(net_open, 0);
        second = net_out[0];
        u_jtag.idle(NET_GAP);
        reg_read(A_CFG_QTIMEOUT, value);

        check(value == QTIMEOUT_RESET || value == expected, $sformatf(
              "%s: CFG_QTIMEOUT 0x%08h is neither its reset value 0x%08h nor the word 0x%08h", what, value,
              QTIMEOUT_RESET, expected));
        applied = value == expected;
        $display("net_reset_first: %s, word %s, next capture ERR %0b", what, applied ? "applied" : "dropped",
                 first[45]);
        check_eq(first[45], !applied, {what, ": ERR of the next capture agrees with CFG_QTIMEOUT"});
        check_eq(first[0], 0, {what, ": captured WRITE"});
        if (applied) begin
          check_eq(first[12:1], A_CFG_QTIMEOUT, {what, ": captured ADDR of the applied write"});
          check_eq(first[44:13], 0, {what, ": DATA of the last refused read kept by the write"});
        end
        check_eq(second[45], 0, {what, ": the capture after clears ERR"});
        check_eq(second[12:1], A_CFG_QTIMEOUT, {what, ": ADDR of the read"});
        check_eq(second[44:13], value, {what, ": network read of CFG_QTIMEOUT vs APB"});

        // The update reads the busy flag sampled by the first tck stage two
        // tck edges earlier. The system domain reads as busy from the third
        // edge that samples rst_sys_n low until edge r + 7.
        sample_time = update_time - 4 * TCK_HALF;
        if (sample_time > sys_edge_time(a + 3) && sample_time < sys_edge_time(r + 7)) begin
          sure_dropped++;
          check(!applied, {what, ": dropped in the reset, CFG_QTIMEOUT keeps its reset value"});
          check(first[45], {what, ": dropped in the reset, ERR in the next capture"});
        end
        if (sample_time > sys_edge_time(r + 7)) begin
          sure_applied++;
          check(applied, {what, ": applied after the reset"});
          check(!first[45], {what, ": applied after the reset, no ERR"});
        end
        if (!applied && after > last_dropped) last_dropped = after;
        if (applied && after >= 0 && after < first_applied) first_applied = after;

        // a normal write afterwards lands; the read of ID in the last scan
        // was refused, so the segment holds DATA 0
        net_last_data[0] = '0;
        later = xorshift(x_state) & QTIMEOUT_BITS;
        if (later == QTIMEOUT_RESET || later == expected) later ^= 32'h1;
        net_write(0, A_CFG_QTIMEOUT, later, error);
        check(!error, {what, ": later network write accepted"});
        reg_read(A_CFG_QTIMEOUT, value);
        check_eq(value, later, {what, ": later network write applied"});
      end
    end

    check(sure_dropped >= 16, $sformatf("%0d updates placed surely inside the busy time", sure_dropped));
    check(sure_applied >= 6, $sformatf("%0d updates placed surely after the busy time", sure_applied));
    $display("net_reset_first: %0d updates surely dropped, %0d surely applied, %s", sure_dropped, sure_applied,
             $sformatf("last dropped at r + %0d, first applied at r + %0d", last_dropped, first_applied));
  endtask
