  // memory bist: progress while a session runs, refused configuration writes, sessions through the
  // register network and a system reset in a memory operation

  function automatic logic [31:0] mb_writable(int unsigned index);
    return index == 0 ? MB_CFG_WRITABLE : index <= 4 ? MB_MEM_WRITABLE : index == 5 ? MB_MARCH_WRITABLE
        : MB_ELEM_WRITABLE;
  endfunction

  // memory test register n of a run, in the order of mb_reg_addr
  function automatic logic [31:0] mb_case_word(int run, int unsigned index);
    if (!mb_regs.exists(run) || !mb_regs[run].exists(mb_reg_addr(index))) begin
      fail($sformatf("memory BIST case: run %0d has no register 0x%03h", run, mb_reg_addr(index)));
      return '0;
    end
    return mb_regs[run][mb_reg_addr(index)];
  endfunction

  function automatic logic [31:0] mb_progress(int run, longint edge_number);
    return 32'(mb_value(run, $sformatf("progress_%0h", edge_number)));
  endfunction

  task automatic mb_expect_kept(input int run, input string what);
    logic [31:0] value;
    for (int unsigned n = 0; n < 14; n++) begin
      reg_read(mb_reg_addr(n), value);
      check_eq(value, mb_case_word(run, n), $sformatf("%s: 0x%03h holds the case value", what, mb_reg_addr(n)));
    end
  endtask

  // memory contents and faults of a run
  task automatic mb_memories(input int run);
    mem_clear_faults();
    for (int m = 0; m < MEMORIES; m++) mem_fill(m, mb_initial[run][m]);
    foreach (mb_faults[run][n])
      mem_add_fault(mb_faults[run][n].memory, mb_faults[run][n].kind, mb_faults[run][n].row,
                    mb_faults[run][n].bit_index, mb_faults[run][n].victim_row, mb_faults[run][n].victim_bit,
                    mb_faults[run][n].flag, mb_faults[run][n].value);
  endtask

  // session registers, memory contents and faults of a run; kept leaves the memory test registers as
  // they are and reads them back against the run
  task automatic mb_start(input int run, input bit kept, input string what, output session_cfg_t cfg,
                          output int unsigned slices);
    logic error;
    logic [31:0] cmd;
    longint unsigned done_edge;
    cfg = mb_run_cfg(run);
    cmd = mb_run_words[run][0];
    slices = cmd[3:0] == OP_RUN && cfg.mode == 1 ? cfg.slices : 1;
    check_eq(mb_value(run, "refused"), 0, {what, ": the model accepts the run"});
    if (kept) begin
      reg_write(A_CFG_SESSION, mb_run_words[run][1]);
      reg_write(A_CFG_CAPTURE, mb_run_words[run][2]);
      reg_write(A_CFG_SHIFT, mb_run_words[run][3]);
      reg_write(A_CFG_TP, mb_run_words[run][4]);
      reg_write(A_CFG_DIAG, mb_run_words[run][5]);
      mb_expect_kept(run, what);
      mb_memories(run);
    end else begin
      mb_run_setup(run);
    end
    mb_content_rule(run, what);
    clear_irq();
    reg_write(A_FAULT, 32'h3);
    expect_tp_slices(cfg, int'(mb_value(run, "first_slice")), slices);
    u_mon.arm();
    mem_record(1);
    command(cmd[3:0], cmd[12:8], error, done_edge);
    check(!error, {what, ": command refused"});
  endtask

  task automatic mb_finish(input int run, input session_cfg_t cfg, input int unsigned slices, input string what);
    wait_done(longint'(mb_value(run, "predict")) + 100000);
    u_mon.disarm();
    mem_record(0);
    mb_case_results(run, cfg, slices, what);
  endtask

  // MBIST_STATUS2 read back to back, with a gap of one cycle drawn now and then so that both
  // parities of edges are read, from the command to the end of the exit
  task automatic mb_progress_run(input int run);
    string what;
    session_cfg_t cfg;
    int unsigned slices;
    longint unsigned read_edge[$];
    logic [31:0] read_value[$];
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] previous;
    logic error;
    bit finished;
    longint x0;
    longint at;
    longint complete_from;
    longint complete_by;
    int errors;
    int changes;
    int spread;
    what = mb_run_name(run);
    mb_start(run, 0, what, cfg, slices);
    finished = 0;
    fork
      begin
        wait_done(longint'(mb_value(run, "predict")) + 100000);
        finished = 1;
      end
      begin
        while (!finished && !u_mon.seen_end) begin
          u_apb.transfer(1'b0, A_MBIST_STATUS2, '0, 4'h0, int'(xorshift(x_state) % 4 == 0), value, error);
          check(!error, {what, ": MBIST_STATUS2 read while the session runs"});
          read_edge.push_back(u_apb.done_edge);
          read_value.push_back(value);
        end
      end
    join
    u_mon.disarm();
    mem_record(0);

    // Each read against the model's word at its completion edge. COMPLETE may rise anywhere in the
    // model's span, from the end of the last item to the deadline of its last compare.
    x0 = longint'(mb_value(run, "x0"));
    complete_from = longint'(mb_value(run, "complete_from"));
    complete_by = longint'(mb_value(run, "complete_by"));
    errors = 0;
    changes = 0;
    spread = 0;
    previous = 'x;
    foreach (read_edge[n]) begin
      at = longint'(read_edge[n]) - longint'(u_mon.edge0);
      if (at < 0) expected = mb_progress(run, 0);
      else if (at > x0) expected = 32'(mb_value(run, "status2"));
      else expected = mb_progress(run, at);
      if (at >= 0 && at <= x0) spread++;
      if (n > 0 && expected != previous) changes++;
      previous = expected;
      if (read_value[n] !== expected
          && !(at >= complete_from && at < complete_by && read_value[n] === (expected | 32'h2))) begin
        errors++;
        if (errors <= 6)
          fail($sformatf("%s: MBIST_STATUS2 0x%08h read at edge %0d, model 0x%08h", what, read_value[n], at,
                         expected));
      end
    end
    $display("%s: %0d reads of MBIST_STATUS2, %0d of them from edge 0 to x0 = %0d, %0d changes of the model's word",
             what, read_edge.size(), spread, x0, changes);
    check(errors == 0, $sformatf("%s: %0d of %0d MBIST_STATUS2 reads differ from the model", what, errors,
                                 read_edge.size()));
    check(spread >= x0 / 4 && changes >= 20, {what, ": reads spread over the session and its changes"});
    mb_case_results(run, cfg, slices, what);
  endtask

  task automatic t_mbist_progress();
    bit ok;
    start_test(default_cfg());
    need_mbist_case(ok);
    if (!ok) return;
    apply_case_regs();
    for (int run = 0; run < int'(mb_runs); run++) mb_progress_run(run);
  endtask

  // configuration writes refused while a diagnostic session is pending, and while a command waits

  // every memory test register written through APB with all its writable bits turned over
  task automatic mb_apb_refused(input int run, input string what);
    logic error;
    for (int unsigned n = 0; n < 14; n++) begin
      u_apb.write(mb_reg_addr(n), ~mb_case_word(run, n) & mb_writable(n), error);
      check(error, $sformatf("%s: APB write of 0x%03h refused with PSLVERR", what, mb_reg_addr(n)));
    end
  endtask

  // the same through the session control segment, in one sequence of scans
  task automatic mb_net_refused(input int run, input string what);
    seq_words.delete();
    for (int unsigned n = 0; n < 14; n++)
      seq_words.push_back(seg_word(1, mb_reg_addr(n), ~mb_case_word(run, n) & mb_writable(n)));
    net_seq(0);
    foreach (seq_answers[n])
      check_eq(seq_answers[n][45], 1, $sformatf("%s: network write of 0x%03h answers ERR", what, mb_reg_addr(n)));
  endtask

  task automatic t_mbist_refusals();
    bit ok;
    string dir;
    string what;
    session_cfg_t cfg;
    session_cfg_t invalid;
    int unsigned slices;
    int unsigned index;
    int unsigned writes;
    int offset;
    int waits;
    int first;
    int last;
    int offsets[$];
    bit refused[$];
    logic error;
    logic [31:0] value;
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] status;
    logic [11:0] addr;
    longint unsigned done_edge;
    bit finished;
    string name;
    start_test(default_cfg());
    need_mbist_case(ok);
    if (!ok) return;
    void'($value$plusargs("case=%s", dir));
    load_diag_model(dir);
    apply_case_regs();
    net_start();
    for (int n = 0; n <= 28; n++) offsets.push_back(n);
    offsets.push_back(100);

    // the failing KEYON with the memory test on, held in its release with DIAG_PENDING set
    what = mb_run_name(0);
    cfg = mb_run_cfg(0);
    check(cfg.diag_enable && mb_value(0, "fail_map") != 0, {what, ": case schedules a diagnostic session"});
    mb_run_setup(0);
    clear_irq();
    reg_write(A_FAULT, 32'h3);
    reg_write(A_IRQ_EN, 32'h1 << IRQ_DONE);
    u_qdev.hold_exit = 1;
    expect_tp_slices(cfg, 0, cfg.slices);
    u_mon.arm();
    mem_record(1);
    command(OP_RUN, 0, error, done_edge);
    check(!error, {what, ": command refused"});
    wait_port_end(longint'(mb_value(0, "predict")) + 20000, what);
    repeat (4) @(posedge clk_sys);
    mem_record(0);
    reg_read(A_STATUS, status);
    check(status[ST_DIAG_PENDING], $sformatf("%s: STATUS 0x%08h, DIAG_PENDING expected", what, status));
    mb_case_results(0, cfg, cfg.slices, what);
    mb_apb_refused(0, "diagnosis pending");
    mb_net_refused(0, "diagnosis pending");
    mb_expect_kept(0, "after the writes refused while the diagnosis is pending");

    // APB writes from the release to six edges before the end of the diagnostic session, where
    // DIAG_PENDING falls
    clear_irq();
    reg_write(A_IRQ_EN, 32'h1 << IRQ_DIAG);
    cfg.mode = 0;
    cfg.slices = 1;
    expect_tp_slices(cfg, model_diag[7:3], 1);
    release_failing();
    finished = 0;
    writes = 0;
    fork
      begin
        diag_running(cfg, model_diag[7:3], {what, ", diagnostic session"});
        diag_ended(cfg, K_ENTER + longint'(slice_length(cfg)), {what, ", diagnostic session"});
        finished = 1;
      end
      begin
        while (!finished && !(u_mon.seen_accept && u_mon.edge_count + 6 >= u_mon.edge0 + model_diag_predict)) begin
          index = writes % 14;
          u_apb.write(mb_reg_addr(index), ~mb_case_word(0, index) & mb_writable(index), error);
          check(error, $sformatf("diagnostic session: APB write of 0x%03h at edge %0d refused with PSLVERR",
                                 mb_reg_addr(index), u_apb.done_edge - u_mon.edge0));
          writes++;

          // leaves the bus to the checks of the diagnostic session between writes
          @(posedge clk_sys);
        end
      end
    join
    $display("%s: %0d memory test writes refused from the release to the end of the diagnostic session", what,
             writes);
    check(writes >= 28, {what, ": writes over the diagnostic session"});
    expect_diag_model(what);
    reg_write(A_IRQ_EN, 32'h1 << IRQ_DONE);

    // the next session on the registers as they were
    what = mb_run_name(1);
    mb_start(1, 1, what, cfg, slices);
    mb_finish(1, cfg, slices, what);

    // APB writes around a network CLEAR, and around a network RUN_SLICE that CHAIN_LEN 0 refuses
    invalid = mb_run_cfg(2);
    invalid.chain_len = 0;
    apply_cfg(invalid);
    net_select(0);
    for (int kind = 0; kind < 2; kind++) begin
      name = "RUN_SLICE";
      if (kind == 0) name = "CLEAR";
      refused.delete();
      foreach (offsets[n]) begin
        index = (n + 7 * kind) % 14;
        addr = mb_reg_addr(index);
        old_value = mb_case_word(2, index);
        new_value = ~old_value & mb_writable(index);
        net_in[0] = seg_word(1, A_CMD, cmd_word(kind == 0 ? OP_CLEAR : OP_RUN_SLICE, 3));
        meet_at(offsets[n], addr, 1'b1, new_value, value, error);
        offset = meet_offset();
        u_jtag.idle(NET_GAP);
        net_in[0] = seg_word(0, NET_NOP, 0);
        net_scan(net_open, 0);
        u_jtag.idle(NET_GAP);
        check_eq(net_out[0][45], kind, $sformatf("APB write at %0d: network %s answer", offset, name));
        reg_read(addr, value);
        check_eq(value, error ? old_value : new_value, $sformatf(
                 "APB write of 0x%03h at %0d with pslverr %0b: register afterwards", addr, offset, error));
        if (u_apb.done_time < meet_update) check(!error, $sformatf("APB write at %0d before the update accepted",
                                                                   offset));
        if (offsets[n] >= 100) check(!error, $sformatf("APB write at %0d after the answer accepted", offset));
        if (!error) reg_write(addr, old_value);
        refused.push_back(error);
      end

      // the refused writes are one run of neighbouring offsets, the span in which the command waited
      first = -1;
      last = -1;
      foreach (refused[n]) begin
        if (refused[n] && first < 0) first = n;
        if (refused[n]) last = n;
      end
      $display("%s: APB writes around a network %s refused at sweep offsets %0d to %0d", test_name, name, first,
               last);
      check(first >= 0, $sformatf("a write while the network %s waits refused", name));
      for (int n = first; n <= last && first >= 0; n++)
        check(refused[n], $sformatf("network %s: refused writes form one span, offset %0d accepted inside it", name,
                                    offsets[n]));
    end

    // Network writes around an APB CLEAR and a refused APB RUN_SLICE. A network access starts only in
    // a cycle without an APB access phase, so it is applied after the command's answer and accepted.
    for (int kind = 0; kind < 2; kind++) begin
      name = "RUN_SLICE";
      if (kind == 0) name = "CLEAR";
      foreach (offsets[n]) begin
        index = (n + 3 + 7 * kind) % 14;
        addr = mb_reg_addr(index);
        old_value = mb_case_word(2, index);
        new_value = ~old_value & mb_writable(index);
        net_in[0] = seg_word(1, addr, new_value);
        meet_at(offsets[n], A_CMD, 1'b1, cmd_word(kind == 0 ? OP_CLEAR : OP_RUN_SLICE, 3), value, error);
        offset = meet_offset();
        waits = int'(u_apb.done_edge - u_apb.setup_edge) - 1;
        check_eq(error, kind, $sformatf("APB %s at %0d: pslverr", name, offset));
        check(waits <= 16, $sformatf("APB command at %0d: %0d wait states", offset, waits));
        u_jtag.idle(NET_GAP);
        net_in[0] = seg_word(0, NET_NOP, 0);
        net_scan(net_open, 0);
        u_jtag.idle(NET_GAP);
        check_eq(net_out[0][45], 0, $sformatf("network write of 0x%03h around an APB command at %0d: accepted",
                                              addr, offset));
        reg_read(addr, value);
        check_eq(value, new_value, $sformatf("network write of 0x%03h around an APB command at %0d: applied", addr,
                                             offset));
        reg_write(addr, old_value);
      end
    end
    net_select(-1);
    mb_expect_kept(2, "after the meetings");

    // the next session on the registers as they were
    what = mb_run_name(2);
    mb_start(2, 1, what, cfg, slices);
    mb_finish(2, cfg, slices, what);
  endtask

  // sessions configured, started and read through the register network

  function automatic int mb_net_segment(logic [11:0] addr);
    if (addr inside {A_CFG_CAPTURE, A_CFG_SHIFT, A_CFG_TP, A_ATE_TP} || addr >= A_ATE_MASK && addr < A_ATE_TP) return 3;
    if (addr >= A_CFG_SESSION && addr <= A_CMD || addr >= A_CFG_MBIST && addr < A_MBIST_STATUS0) return 0;
    if (addr >= A_STATUS && addr <= A_COMP_STATUS || addr >= A_MBIST_STATUS0 && addr <= A_MBIST_STATUS2) return 1;
    return 2;
  endfunction

  task automatic mb_net_writes(input logic [31:0] values[logic [11:0]], input string what);
    logic [11:0] addrs[$];
    for (int s = 0; s < 4; s++) begin
      addrs.delete();
      seq_words.delete();
      foreach (values[addr]) begin
        if (mb_net_segment(addr) != s) continue;
        addrs.push_back(addr);
        seq_words.push_back(seg_word(1, addr, values[addr]));
      end
      if (addrs.size() == 0) continue;
      net_seq(s);
      foreach (seq_answers[n])
        check_eq(seq_answers[n][45], 0, $sformatf("%s: network write of 0x%03h", what, addrs[n]));
    end
  endtask

  task automatic mb_net_reads(input logic [11:0] addrs[$], output logic [31:0] values[logic [11:0]],
                              input string what);
    values.delete();
    seq_words.delete();
    foreach (addrs[n]) seq_words.push_back(seg_word(0, addrs[n], '0));
    net_seq(mb_net_segment(addrs[0]));
    foreach (seq_answers[n]) begin
      check_eq(seq_answers[n][45], 0, $sformatf("%s: network read of 0x%03h", what, addrs[n]));
      values[addrs[n]] = seq_answers[n][44:13];
    end
  endtask

  task automatic mb_net_session(input int run);
    string what;
    session_cfg_t cfg;
    logic [31:0] values[logic [11:0]];
    logic [31:0] seen[logic [11:0]];
    logic [11:0] status_addrs[$];
    logic [31:0] cmd;
    logic [31:0] value;
    logic error;
    longint unsigned start;
    longint unsigned limit;
    longint x0;
    longint det;
    int unsigned slices;
    int unsigned last_slice;
    what = {mb_run_name(run), " through the network"};
    cfg = mb_run_cfg(run);
    cmd = mb_run_words[run][0];
    slices = cmd[3:0] == OP_RUN && cfg.mode == 1 ? cfg.slices : 1;
    check_eq(mb_value(run, "refused"), 0, {what, ": the model accepts the run"});

    // memories, then every register of the run through the segment that reaches it
    mb_memories(run);
    mb_content_rule(run, what);
    foreach (case_regs[addr]) values[addr] = case_regs[addr];
    values[A_CFG_SESSION] = mb_run_words[run][1];
    values[A_CFG_CAPTURE] = mb_run_words[run][2];
    values[A_CFG_SHIFT] = mb_run_words[run][3];
    values[A_CFG_TP] = mb_run_words[run][4];
    values[A_CFG_DIAG] = mb_run_words[run][5];
    foreach (mb_regs[run][addr]) values[addr] = mb_regs[run][addr];
    values[A_FAULT] = 32'h3;
    values[A_IRQ_STATUS] = 32'h7;
    values[A_IRQ_EN] = 32'h1 << IRQ_DONE;
    mb_net_writes(values, what);

    // The scans end at any point of a clk_sys period. The monitor is armed at a falling edge,
    // because an arm in the quarter period after a rising edge misplaces its trace by one edge.
    expect_tp_slices(cfg, int'(mb_value(run, "first_slice")), slices);
    @(negedge clk_sys);
    u_mon.arm();
    mem_record(1);
    net_write(0, A_CMD, cmd, error);
    check(!error, {what, ": network command answers ERR"});
    limit = longint'(mb_value(run, "predict")) + 100000;
    start = u_mon.edge_count;
    while (!irq && u_mon.edge_count - start < limit) @(posedge clk_sys);
    check(irq, {what, ": irq at the end"});
    do begin
      net_read(1, A_STATUS, value, error);
    end while (value[ST_BUSY] && u_mon.edge_count - start < limit);
    check(!value[ST_BUSY], {what, ": STATUS.BUSY cleared"});
    u_mon.disarm();
    mem_record(0);

    // results through the status segment against the model
    status_addrs = '{A_STATUS, A_PREDICT, A_CYCLES, A_FAIL_MAP, A_FAULT, A_MISR_LO, A_MISR_HI, A_MBIST_STATUS0,
                     A_MBIST_STATUS1, A_MBIST_STATUS2};
    mb_net_reads(status_addrs, seen, what);
    x0 = longint'(mb_value(run, "x0"));
    check_eq(seen[A_STATUS] & ST_MBIST_MASK, mb_value(run, "status") << ST_MBIST_FAIL,
             {what, ": STATUS.MBIST_FAIL and MBIST_SEGS"});
    check_eq(seen[A_STATUS][ST_PASS], mb_value(run, "pass"), {what, ": STATUS.PASS"});
    check_eq(seen[A_STATUS][ST_FAIL], mb_value(run, "fail"), {what, ": STATUS.FAIL"});
    check_eq(seen[A_STATUS][ST_DONE], 1, {what, ": STATUS.DONE"});
    check_eq(seen[A_PREDICT], mb_value(run, "predict"), {what, ": PREDICT"});
    check_eq(seen[A_CYCLES], mb_value(run, "predict"), {what, ": CYCLES"});
    check_eq(u_mon.measured(), mb_value(run, "predict"), {what, ": port count"});
    check_eq(seen[A_FAIL_MAP], mb_value(run, "fail_map"), {what, ": FAIL_MAP"});
    check_eq(seen[A_FAULT][1:0], mb_value(run, "fail"), {what, ": FAULT"});
    check_eq(seen[A_MBIST_STATUS0], mb_value(run, "status0"), {what, ": MBIST_STATUS0"});
    check_eq(seen[A_MBIST_STATUS1], mb_value(run, "status1"), {what, ": MBIST_STATUS1"});
    check_eq(seen[A_MBIST_STATUS2], mb_value(run, "status2"), {what, ": MBIST_STATUS2"});
    last_slice = mb_value(run, "last_slice");
    if (!model_signature.exists(int'(last_slice)))
      fail($sformatf("%s: logic case has no signature of slice %0d", what, last_slice));
    else check_eq({seen[A_MISR_HI], seen[A_MISR_LO]}, model_signature[int'(last_slice)],
                  $sformatf("%s: MISR vs model, slice %0d", what, last_slice));
    if (mb_value(run, "fault_det_by") != 0) begin
      det = u_mon.find(u_mon.T_DET, 1'b1, u_mon.edge0);
      check(det >= longint'(u_mon.edge0 + mb_value(run, "first_edge"))
            && det <= longint'(u_mon.edge0 + mb_value(run, "fault_det_by")), {what, ": fault_det within its deadline"});
    end
    u_mon.verify_timeline(cfg, slices, x0, what);
    if (x0 >= K_ENTER + slices * longint'(slice_length(cfg))) u_mon.verify_windows(cfg, what);
    mb_check_bus(run, what);
  endtask

  task automatic t_mbist_net_run();
    bit ok;
    power_on();
    wait_ready(200);
    need_mbist_case(ok);
    if (!ok) return;
    net_start();
    for (int run = 0; run < int'(mb_runs); run++) mb_net_session(run);
    net_select(-1);
  endtask

  // system reset while an operation is on the memory test bus, runs in pairs: the run that is
  // reset, then the run that follows

  typedef struct {
    longint half;
    mb_bus_t bus;
  } mb_seen_t;

  typedef struct {
    longint half;
    int memory;
  } mb_op_t;

  bit reset_bus_watch;
  mb_seen_t reset_bus_seen[$];

  always @(clk_sys) begin
    longint half;
    half = half_now();
    #(SYS_HALF / 2);
    if (reset_bus_watch) reset_bus_seen.push_back(mb_seen_t'{half, mb_bus_now()});
  end

  task automatic t_mbist_reset_op();
    bit ok;
    string what;
    session_cfg_t cfg;
    mb_op_t ops[$];
    mb_op_t chosen;
    logic error;
    logic [31:0] value;
    logic [31:0] cmd;
    logic [31:0] next_cfg;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint e1;
    longint r;
    longint cleared;
    longint bad;
    int chosen_memory;
    int unsigned prior;
    int unsigned cycles;
    bit before_seen;
    power_on();
    wait_ready(200);
    need_mbist_case(ok);
    if (!ok) return;
    check(mb_runs % 2 == 0, "memory BIST case of run pairs");
    apply_case_regs();
    reg_write(A_IRQ_EN, 32'h1);
    for (int run = 0; run + 1 < int'(mb_runs); run += 2) begin
      cycles = run == 0 ? 5 : 1;
      what = $sformatf("%s, reset of %0d cycles", mb_run_name(run), cycles);
      cfg = mb_run_cfg(run);
      cmd = mb_run_words[run][0];

      // the middle operation of the run's bus trace; the reset is first sampled at the first rising
      // edge after the operation is launched, up to the memory's clock edge that takes it
      ops.delete();
      for (int m = 0; m < MEMORIES; m++)
        foreach (mb_trace[run*MEMORIES+m][n])
          if (mb_trace[run*MEMORIES+m][n].we || mb_trace[run*MEMORIES+m][n].re)
            ops.push_back(mb_op_t'{mb_trace[run*MEMORIES+m][n].half, m});
      ops.sort(x) with (x.half);
      check(ops.size() > 8, {what, ": the model's trace has operations"});
      if (ops.size() <= 8) return;
      chosen = ops[ops.size()/2];
      chosen_memory = chosen.memory;
      e1 = chosen.half % 2 == 0 ? chosen.half / 2 : (chosen.half - 1) / 2;
      $display("%s: operation at half period %0d on memory %0d, reset first sampled at edge %0d", what, chosen.half,
               chosen_memory, e1);

      mb_run_setup(run);
      clear_irq();
      reg_write(A_FAULT, 32'h3);
      expect_tp_slices(cfg, int'(mb_value(run, "first_slice")), 1);
      u_mon.arm();
      prior = u_qdev.accepted;
      command(cmd[3:0], cmd[12:8], error, done_edge);
      check(!error, {what, ": command refused"});
      random_accept(edge0, prior, 100000);
      reset_bus_seen.delete();
      reset_bus_watch = 1;
      // The bus may clear on a rising edge half a period before a falling-phase memory's edge, which
      // the testbench's bus timing rule does not know of, so the rule rests until the reset is over.
      wait_edge(edge0 + e1 - 1);
      mb_timing_check = 0;
      system_reset(cycles);
      r = longint'(u_mon.edge_count) + 1;
      check_eq(r - longint'(cycles) - longint'(edge0), e1, {what, ": reset placed"});

      // a write in the first cycle after the reset, of the memory test enable that the next run uses
      next_cfg = mb_regs[run+1][A_CFG_MBIST];
      u_apb.transfer(1'b1, A_CFG_MBIST, next_cfg, 4'hF, -2, value, error);
      $display("%s: CFG_MBIST write set up at edge r + %0d, completed at r + %0d, pslverr %0b", what,
               longint'(u_apb.setup_edge) - r, longint'(u_apb.done_edge) - r, error);
      check_eq(longint'(u_apb.setup_edge) - r, 0, {what, ": write set up in the first cycle after the reset"});
      check_eq(longint'(u_apb.done_edge) - r, 2, {what, ": write completes at edge r + 2"});
      check(!error, {what, ": write after the reset completes without PSLVERR"});
      mb_timing_check = 1;
      wait_ready(400);
      reset_bus_watch = 0;
      u_mon.disarm();

      // the operation on the bus before the reset, the whole bus 0 from edge e1 + 2 on
      before_seen = 0;
      bad = -1;
      cleared = 2 * (longint'(edge0) + e1 + 2);
      foreach (reset_bus_seen[n]) begin
        if (reset_bus_seen[n].half == 2 * (longint'(edge0) + e1) - 1)
          before_seen = reset_bus_seen[n].bus.sel == 4'(1 << chosen_memory)
              && (reset_bus_seen[n].bus.we || reset_bus_seen[n].bus.re);
        if (reset_bus_seen[n].half >= cleared && reset_bus_seen[n].bus != '0 && bad < 0)
          bad = reset_bus_seen[n].half - 2 * (longint'(edge0) + e1);
      end
      check(before_seen, {what, ": the operation is on the bus half a period before edge e1"});
      check(bad < 0, $sformatf("%s: memory test bus not 0 at half period %0d after edge e1", what, bad));
      check(reset_bus_seen.size() > 0 && reset_bus_seen[$].half > cleared + 40,
            {what, ": bus watched to the end of the lockout"});

      // registers after the reset
      reg_read(A_CFG_MBIST, value);
      check_eq(value, next_cfg & MB_CFG_WRITABLE, {what, ": CFG_MBIST written in the first cycle"});
      for (int unsigned n = 1; n < 17; n++) begin
        reg_read(mb_reg_addr(n), value);
        check_eq(value, n < 14 ? mb_word_at(mb_reset_words(), n) : 32'h0, $sformatf("%s: 0x%03h after the reset",
                                                                                  what, mb_reg_addr(n)));
      end
      expect_status(1 << ST_MBIST_FAIL, 0, {what, ": STATUS.MBIST_FAIL after the reset"});

      // the next run against the model
      apply_case_regs();
      reg_write(A_IRQ_EN, 32'h1);
      mb_case_session(run + 1, mb_run_name(run + 1));
    end
  endtask

  `WTN_TEST(mbist_progress, t_mbist_progress())
  `WTN_TEST(mbist_refusals, t_mbist_refusals())
  `WTN_TEST(mbist_net_run, t_mbist_net_run())
  `WTN_TEST(mbist_reset_op, t_mbist_reset_op())
