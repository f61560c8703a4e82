`timescale 1ps / 1ps

module seq_tb;
  import wtn_pkg::*;
  import wtn_unit_pkg::train_pulse;

  localparam int unsigned HIGH_TIME = 7812;
  localparam int unsigned LOW_TIME = 7813;
  localparam int unsigned RING = 64;

  logic clk;
  logic rst;
  logic qaccept_n;
  logic qdeny;
  logic qactive;
  logic qreq_n;
  logic dom_rst_n;
  logic dom_se;
  logic dom_test_mode;
  logic dom_iso_en;
  logic dom_hold_en;
  logic dom_mem_bypass;
  logic [NUM_TP-1:0] dom_tp_en;

  wtn_ctrl_if ctrl_if ();
  wtn_gold_if gold_if ();
  wtn_prpg_if prpg_if ();
  wtn_misr_if misr_if ();
  wtn_occ_if occ_if ();
  wtn_qch_if qch_if ();
  wtn_xctl_if xctl_if ();
  wtn_mask_if mask_if ();
  wtn_ate_if ate_if ();
  wtn_diag_if diag_if ();
  wtn_mbist_if mbist_if ();

  wtn_seq u_seq (
      .clk(clk),
      .rst(rst),
      .ctrl(ctrl_if),
      .gold(gold_if),
      .prpg(prpg_if),
      .misr(misr_if),
      .occ(occ_if),
      .qch(qch_if),
      .xctl(xctl_if),
      .ate(ate_if),
      .diag(diag_if),
      .mbist(mbist_if),
      .dom_se(dom_se)
  );

  wtn_qch u_qch (
      .clk(clk),
      .rst(rst),
      .ctrl(ctrl_if),
      .qch(qch_if),
      .xctl(xctl_if),
      .qaccept_n(qaccept_n),
      .qdeny(qdeny),
      .qactive(qactive),
      .qreq_n(qreq_n),
      .dom_rst_n(dom_rst_n)
  );

  wtn_xctl u_xctl (
      .clk(clk),
      .rst(rst),
      .ctrl(ctrl_if),
      .xctl(xctl_if),
      .mask(mask_if),
      .dom_test_mode(dom_test_mode),
      .dom_iso_en(dom_iso_en),
      .dom_hold_en(dom_hold_en),
      .dom_mem_bypass(dom_mem_bypass),
      .dom_tp_en(dom_tp_en)
  );

  initial begin
    clk = 0;
    forever begin
      #LOW_TIME clk = 1;
      #HIGH_TIME clk = 0;
    end
  end

  int unsigned cycle;
  int unsigned errors;
  string test_name;
  bit verbose;
  bit strict_abort_unload;
  bit force_los;
  bit force_phase;
  bit force_tp;
  logic [NUM_TP-1:0] force_ate_tp;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic error(input string text);
    errors++;
    if (errors < 40) $display("[%0d] error: %s", cycle, text);
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // per-edge trace of the sampled block outputs
  typedef struct packed {
    logic rst;
    logic cmd_valid;
    logic cmd_done;
    logic cmd_refused;
    logic prpg_load;
    logic prpg_shift;
    logic misr_load;
    logic unload;
    logic pattern_last;
    logic interval_last;
    logic slice_last;
    logic func;
    logic shift;
    logic capture;
    logic stop;
    logic [NUM_GROUPS-1:0] pulse;
    logic dom_se;
    logic dom_rst_n;
    logic test_mode;
    logic iso;
    logic hold;
    logic bypass;
    logic qreq_n;
    logic qaccept_n;
    logic qdeny;
    logic qactive;
    logic fetch;
    logic [SLICE_W-1:0] fetch_slice;
    logic consume;
    logic cancel;
    logic otp_err;
    logic ev_done;
    logic ev_err;
    logic ev_fault_det;
    logic ev_fault_inf;
    logic busy;
    logic done;
    logic pass;
    logic fail;
    logic aborted;
    logic ready;
    logic wake_seen;
    logic [3:0] phase;
    logic [3:0] err_code;
    logic [SLICE_W-1:0] err_slice;
    logic [COUNT_W-1:0] predict;
    logic [COUNT_W-1:0] cycles;
    logic [MAX_SLICES-1:0] fail_map;
    logic mask_match;
    logic load_match;
    logic int_start;
    logic int_consume;
    logic interval_compare;
    logic diag_pending;
    logic diag_session;
    logic slice_fail;
    logic [SLICE_W-1:0] fail_slice;
    logic released;
    logic diag_clear;
    logic diag_start;
    logic diag_end;
    logic diag_complete;
    logic diag_invalid;
    logic interval_unload;
    logic interval_done;
    logic interval_fail;
    logic ate_status;
    logic sel_tst;
    logic on_sys;
    logic on_tst;
    logic entered;
    logic scan_select;
    logic capture_req;
    logic capture_ack;
    logic ate_done;
    logic ate_overrun;
    logic ate_ended;
    logic ate_request;
    comp_status_t comp_status;
    logic mask_load;
    logic [NUM_TP-1:0] tp_en;
    logic [NUM_TP-1:0] obs_mask;
    logic tp_clear;
    logic xctl_ate;
    logic [NUM_TP-1:0] dom_tp_en;
  } trace_t;

  trace_t trace[$];

  // gold stub
  typedef struct {
    int slice;
    int unsigned ready_at;
    bit error;
    bit reported;
  } stub_entry_t;

  stub_entry_t stub_queue[$];
  logic [LFSR_WIDTH-1:0] seed_of[MAX_SLICES];
  logic [NUM_CHAINS-1:0] mask_of[MAX_SLICES];
  logic [LFSR_WIDTH-1:0] golden_of[MAX_SLICES];
  logic [NUM_TP-1:0] tp_en_of[MAX_SLICES];
  logic [NUM_TP-1:0] obs_mask_of[MAX_SLICES];
  bit plan_record_error[MAX_SLICES];
  int unsigned plan_record_late[MAX_SLICES];
  bit plan_fail[MAX_SLICES];
  int unsigned stub_latency;
  int unsigned stub_last_ready;
  bit stub_otp_open;

  // interval stream stub
  bit stream_active;
  int stream_slice;
  int unsigned stream_total;
  int unsigned stream_fetched;
  int unsigned stream_head;
  int unsigned stream_last_ready;
  int unsigned stream_ready_at[$];
  int unsigned stream_latency;
  int plan_fail_interval;
  int plan_late_interval;
  int plan_bad_interval;
  int unsigned stream_primed_at;

  // the record's test-point words: 0 and all ones with TP_ENABLE clear, as wtn_gold gives them
  function automatic logic [NUM_TP-1:0] tp_words(input int slice, input bit obs);
    if (!ctrl_if.cfg.tp.enable) return obs ? '1 : '0;
    return obs ? obs_mask_of[slice] : tp_en_of[slice];
  endfunction

  function automatic logic [LFSR_WIDTH-1:0] interval_value(input int slice, input int unsigned k);
    return golden_of[slice] ^ (64'h9E37_79B9_7F4A_7C15 * 64'(k + 1));
  endfunction

  // misr stub
  int unsigned interval_index;
  int unsigned interval_due[$];
  bit interval_due_fail[$];
  int unsigned interval_sig_check_until;
  logic [LFSR_WIDTH-1:0] interval_sig_expected;
  int loaded_slice;
  int unsigned final_due;
  bit final_pending;

  // capture train T and window W of the specification
  function automatic int unsigned loc_train(input cfg_capture_t capture);
    int unsigned peak;
    int unsigned sum;
    peak = 0;
    sum  = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!capture.group_mask[g]) begin
        sum += capture.pulses[g];
        if (capture.pulses[g] > peak) peak = capture.pulses[g];
      end
    end
    return capture.stagger ? sum : peak;
  endfunction

  function automatic int unsigned train_of(input cfg_capture_t capture);
    return capture.launch ? 1 : loc_train(capture);
  endfunction

  function automatic int unsigned window_of(input cfg_capture_t capture);
    return capture.launch ? 3 : loc_train(capture) + 4;
  endfunction

  // occ reference: pulses at future edges from the strobes
  bit future_pulse[NUM_GROUPS][RING];
  logic [NUM_CHAINS-1:0] expected_mask;

  always @(posedge clk) begin
    trace_t entry;
    int n;
    n = cycle;
    entry = '0;

    // occ reference
    for (int g = 0; g < NUM_GROUPS; g++) begin
      entry.pulse[g] = future_pulse[g][n%RING];
      future_pulse[g][n%RING] = 0;
    end
    if (rst) begin
      for (int g = 0; g < NUM_GROUPS; g++) future_pulse[g][(n+1)%RING] = 1;
    end else begin
      if (occ_if.stop)
        for (int g = 0; g < NUM_GROUPS; g++)
        for (int e = n + 1; e < n + RING / 2; e++) future_pulse[g][e%RING] = 0;
      if ((occ_if.func || occ_if.shift) && !occ_if.stop)
        for (int g = 0; g < NUM_GROUPS; g++) future_pulse[g][(n+1)%RING] = 1;
      if (occ_if.capture && !occ_if.stop && ctrl_if.cfg.capture.launch)
        for (int g = 0; g < NUM_GROUPS; g++)
        if (!ctrl_if.cfg.capture.group_mask[g]) future_pulse[g][(n+1)%RING] = 1;
      if (occ_if.capture && !occ_if.stop && !ctrl_if.cfg.capture.launch)
        for (int t = 0; t < loc_train(ctrl_if.cfg.capture); t++)
        for (int g = 0; g < NUM_GROUPS; g++)
        if (train_pulse(ctrl_if.cfg.capture, g, t)) future_pulse[g][(n+1+t)%RING] = 1;
    end

    entry.rst = rst;
    entry.cmd_valid = ctrl_if.cmd_valid;
    entry.cmd_done = ctrl_if.cmd_done;
    entry.cmd_refused = ctrl_if.cmd_refused;
    entry.prpg_load = prpg_if.load;
    entry.prpg_shift = prpg_if.shift;
    entry.misr_load = misr_if.load;
    entry.unload = misr_if.unload;
    entry.pattern_last = misr_if.pattern_last;
    entry.interval_last = misr_if.interval_last;
    entry.slice_last = misr_if.slice_last;
    entry.func = occ_if.func;
    entry.shift = occ_if.shift;
    entry.capture = occ_if.capture;
    entry.stop = occ_if.stop;
    entry.dom_se = dom_se;
    entry.dom_rst_n = dom_rst_n;
    entry.test_mode = dom_test_mode;
    entry.iso = dom_iso_en;
    entry.hold = dom_hold_en;
    entry.bypass = dom_mem_bypass;
    entry.qreq_n = qreq_n;
    entry.qaccept_n = qaccept_n;
    entry.qdeny = qdeny;
    entry.qactive = qactive;
    entry.fetch = gold_if.fetch;
    entry.fetch_slice = gold_if.fetch_slice;
    entry.consume = gold_if.consume;
    entry.cancel = gold_if.cancel;
    entry.otp_err = gold_if.err_now;
    entry.ev_done = ctrl_if.ev_done;
    entry.ev_err = ctrl_if.ev_err;
    entry.ev_fault_det = ctrl_if.ev_fault_det;
    entry.ev_fault_inf = ctrl_if.ev_fault_inf;
    entry.busy = ctrl_if.status.busy;
    entry.done = ctrl_if.status.done;
    entry.pass = ctrl_if.status.pass;
    entry.fail = ctrl_if.status.fail;
    entry.aborted = ctrl_if.status.aborted;
    entry.ready = ctrl_if.status.ready;
    entry.wake_seen = ctrl_if.status.wake_seen;
    entry.phase = ctrl_if.status.phase;
    entry.err_code = ctrl_if.err.code;
    entry.err_slice = ctrl_if.err.slice;
    entry.predict = ctrl_if.predict;
    entry.cycles = ctrl_if.cycles;
    entry.fail_map = ctrl_if.fail_map;
    entry.mask_match = (mask_if.chain_mask == expected_mask);
    entry.load_match = 1;
    entry.int_start = gold_if.int_start;
    entry.int_consume = gold_if.int_consume;
    entry.interval_compare = misr_if.interval_compare;
    entry.diag_pending = ctrl_if.status.diag_pending;
    entry.diag_session = ctrl_if.status.diag_session;
    entry.slice_fail = diag_if.slice_fail;
    entry.fail_slice = diag_if.fail_slice;
    entry.released = diag_if.released;
    entry.diag_clear = diag_if.clear;
    entry.diag_start = diag_if.session_start;
    entry.diag_end = diag_if.session_end;
    entry.diag_complete = diag_if.session_complete;
    entry.diag_invalid = diag_if.session_invalid;
    entry.interval_unload = misr_if.interval_unload;
    entry.interval_done = misr_if.interval_done;
    entry.interval_fail = misr_if.interval_fail;
    entry.ate_status = ctrl_if.status.ate;
    entry.sel_tst = occ_if.ate_sel_tst;
    entry.on_sys = occ_if.on_sys;
    entry.on_tst = occ_if.ate_on_tst;
    entry.entered = ate_if.entered;
    entry.scan_select = ate_if.scan_select;
    entry.capture_req = ate_if.capture_req;
    entry.capture_ack = ate_if.capture_ack;
    entry.ate_done = ate_if.done;
    entry.ate_overrun = ate_if.overrun;
    entry.ate_ended = ate_if.ended;
    entry.ate_request = ctrl_if.ate_request;
    entry.comp_status = ctrl_if.comp_status;
    entry.mask_load = xctl_if.mask_load;
    entry.tp_en = xctl_if.tp_en;
    entry.obs_mask = xctl_if.obs_mask;
    entry.tp_clear = xctl_if.tp_clear;
    entry.xctl_ate = xctl_if.ate;
    entry.dom_tp_en = dom_tp_en;

    // slice load against the stub head
    if (prpg_if.load || misr_if.load) begin
      if (!gold_if.rec_ready || gold_if.rec_error) begin
        entry.load_match = 0;
      end else begin
        if (prpg_if.load && prpg_if.seed != gold_if.rec_seed) entry.load_match = 0;
        if (misr_if.load && misr_if.golden != gold_if.rec_golden) entry.load_match = 0;
        if (prpg_if.load != misr_if.load) entry.load_match = 0;
        expected_mask = gold_if.rec_mask;
        loaded_slice  = gold_if.rec_slice;
      end
    end
    trace.push_back(entry);

    // gold stub state
    if (gold_if.cancel) stub_queue.delete();
    if (gold_if.consume && stub_queue.size() > 0) stub_queue.pop_front();
    if (gold_if.fetch) begin
      stub_entry_t request;
      request.slice = gold_if.fetch_slice;
      request.ready_at = (n > stub_last_ready ? n : stub_last_ready) + stub_latency +
          plan_record_late[gold_if.fetch_slice];
      request.error = plan_record_error[gold_if.fetch_slice];
      request.reported = 0;
      stub_last_ready = request.ready_at;
      stub_queue.push_back(request);
    end
    gold_if.err_now <= 0;
    if (stub_queue.size() > 0 && stub_queue[0].ready_at <= n + 1) begin
      gold_if.rec_ready  <= 1;
      gold_if.rec_error  <= stub_queue[0].error;
      gold_if.rec_slice  <= SLICE_W'(stub_queue[0].slice);
      gold_if.rec_seed   <= seed_of[stub_queue[0].slice];
      gold_if.rec_mask   <= mask_of[stub_queue[0].slice];
      gold_if.rec_golden <= golden_of[stub_queue[0].slice];
      gold_if.rec_tp_en <= tp_words(stub_queue[0].slice, 0);
      gold_if.rec_obs_mask <= tp_words(stub_queue[0].slice, 1);
      if (stub_queue[0].error && !stub_queue[0].reported) begin
        stub_queue[0].reported = 1;
        gold_if.err_now   <= 1;
        gold_if.err_slice <= SLICE_W'(stub_queue[0].slice);
      end
    end else begin
      gold_if.rec_ready <= 0;
      gold_if.rec_error <= 0;
    end
    gold_if.busy <= stub_queue.size() > 0 && stub_queue[stub_queue.size()-1].ready_at > n + 1;
    gold_if.otp_open <= stub_otp_open;

    // misr stub: final result registered two edges after slice_last
    misr_if.final_done <= 0;
    misr_if.final_fail <= 0;
    if (misr_if.slice_last) begin
      final_pending = 1;
      final_due = n + 2;
    end
    if (final_pending && n == final_due) begin
      final_pending = 0;
      misr_if.final_done <= 1;
      misr_if.final_fail <= plan_fail[loaded_slice];
    end

    // interval stream stub, two records ahead
    if (gold_if.int_start) begin
      stream_active = 1;
      stream_slice = gold_if.int_slice;
      stream_total = gold_if.int_count;
      stream_fetched = 0;
      stream_head = 0;
      stream_ready_at.delete();
      stream_last_ready = n;
    end
    if (gold_if.int_consume && stream_ready_at.size() > 0) begin
      stream_ready_at.pop_front();
      stream_head++;
    end
    if (gold_if.cancel) begin
      stream_active = 0;
      stream_ready_at.delete();
    end
    while (stream_active && stream_ready_at.size() < 2 && stream_fetched < stream_total) begin
      stream_last_ready = (n > stream_last_ready ? n : stream_last_ready) + stream_latency;
      if (int'(stream_fetched) == plan_late_interval) stream_last_ready += 1000000;
      stream_ready_at.push_back(stream_last_ready);
      stream_fetched++;
    end
    if (gold_if.int_start) stream_primed_at = stream_ready_at[stream_total > 1 ? 1 : 0];
    gold_if.int_ready <= stream_ready_at.size() > 0 && stream_ready_at[0] <= n + 1;
    gold_if.int_primed <= stream_active && stream_primed_at <= n + 1;
    gold_if.int_error <= stream_ready_at.size() > 0 && stream_ready_at[0] <= n + 1
        && int'(stream_head) == plan_bad_interval;
    gold_if.int_sig   <= interval_value(stream_slice, stream_head);

    // interval compare in the misr stub
    if (misr_if.load) interval_index = 0;
    misr_if.interval_done <= 0;
    misr_if.interval_fail <= 0;
    if (n <= interval_sig_check_until && misr_if.interval_sig != interval_sig_expected)
      error(
          $sformatf(
          "interval_sig %h at edge %0d, expected %h", misr_if.interval_sig, n, interval_sig_expected
          ));
    if (misr_if.interval_last && misr_if.interval_compare) begin
      interval_sig_expected = interval_value(loaded_slice, interval_index);
      interval_sig_check_until = n + 2;
      if (misr_if.interval_sig != interval_sig_expected)
        error($sformatf(
              "interval_sig %h at interval_last %0d, expected %h",
              misr_if.interval_sig,
              n,
              interval_sig_expected
              ));
      interval_due.push_back(n + 2);
      interval_due_fail.push_back(plan_fail_interval == int'(interval_index));
    end
    if (misr_if.interval_last) interval_index++;
    if (interval_due.size() > 0 && interval_due[0] == n) begin
      misr_if.interval_done <= 1;
      misr_if.interval_fail <= interval_due_fail[0];
      interval_due.pop_front();
      interval_due_fail.pop_front();
    end

    if (rst) begin
      stub_queue.delete();
      final_pending = 0;
      stream_active = 0;
      stream_ready_at.delete();
      interval_due.delete();
      interval_due_fail.delete();
    end
  end

  // q-channel device
  int unsigned deny_count;
  int unsigned accept_delay_max;
  int unsigned release_delay_min;
  int unsigned release_delay_max;
  bit device_silent;
  bit device_enable;
  bit answered;

  initial begin
    qaccept_n = 1;
    qdeny = 0;
    qactive = 0;
    forever begin
      tick();
      if (device_enable && !qreq_n && qaccept_n && !qdeny && !device_silent) begin
        repeat ($urandom_range(accept_delay_max)) tick();
        if (!device_enable) continue;
        if (deny_count > 0) begin
          deny_count--;
          qdeny = 1;
          while (!qreq_n && device_enable) tick();
          repeat ($urandom_range(1, 8)) tick();
          qdeny = 0;
        end else begin
          qaccept_n = 0;
          while (!qreq_n && device_enable) tick();
          repeat ($urandom_range(release_delay_min, release_delay_max)) tick();
          qaccept_n = 1;
        end
      end
    end
  end

  // diagnosis side: the first failing slice is rerun once its session has been released
  bit model_pending;
  bit model_wait_release;
  bit model_diag_running;
  bit force_pending;
  int model_diag_slice;
  int model_first_fail;
  int unsigned model_intervals;
  int unsigned diag_end_count;
  bit diag_end_complete;
  bit diag_end_invalid;

  always @(posedge clk) begin
    if (rst) begin
      model_pending = 0;
      model_wait_release = 0;
      model_diag_running = 0;
      diag_if.request <= 0;
    end else begin
      if (diag_if.slice_fail && !model_pending) begin
        model_pending = 1;
        model_wait_release = 1;
        model_diag_slice = diag_if.fail_slice;
      end
      if (diag_if.released && model_wait_release) begin
        model_wait_release = 0;
        diag_if.request <= 1;
      end
      if (diag_if.session_start) begin
        if (!diag_if.request) error("diagnostic session started without a request");
        diag_if.request <= 0;
        model_diag_running = 1;
        model_first_fail = -1;
        model_intervals = 0;
      end
      if (model_diag_running && misr_if.interval_done) begin
        if (misr_if.interval_fail && model_first_fail < 0) model_first_fail = model_intervals;
        model_intervals++;
      end
      if (diag_if.session_end) begin
        if (!model_diag_running) error("session_end without a diagnostic session");
        if (diag_if.session_complete == diag_if.session_invalid)
          error("session_end with complete and invalid equal");
        model_pending = 0;
        model_diag_running = 0;
        diag_end_count++;
        diag_end_complete = diag_if.session_complete;
        diag_end_invalid = diag_if.session_invalid;
      end
    end
    diag_if.pending <= model_pending || force_pending;
    diag_if.slice <= SLICE_W'(model_diag_slice);
  end

  // clock mux: switches after a random number of cycles, or never with mux_hang
  typedef enum {
    MUX_SYS,
    MUX_TO_TST,
    MUX_TST,
    MUX_TO_SYS
  } mux_state_e;

  mux_state_e mux_state;
  int unsigned mux_count;
  int unsigned mux_delay_min;
  int unsigned mux_delay_max;
  bit mux_hang;

  always @(posedge clk) begin
    if ((occ_if.shift || occ_if.capture || occ_if.func) && mux_state != MUX_SYS && !rst)
      error($sformatf("clk_sys request while the mux is in state %s", mux_state.name()));
    if (rst) begin
      mux_state = MUX_SYS;
    end else begin
      case (mux_state)
        MUX_SYS: begin
          if (occ_if.ate_sel_tst) begin
            mux_state = MUX_TO_TST;
            mux_count = $urandom_range(mux_delay_min, mux_delay_max);
          end
        end
        MUX_TO_TST: begin
          if (!occ_if.ate_sel_tst) begin
            mux_state = MUX_TO_SYS;
            mux_count = $urandom_range(mux_delay_min, mux_delay_max);
          end else if (!mux_hang) begin
            if (mux_count <= 1) mux_state = MUX_TST;
            else mux_count--;
          end
        end
        MUX_TST: begin
          if (!occ_if.ate_sel_tst) begin
            mux_state = MUX_TO_SYS;
            mux_count = $urandom_range(mux_delay_min, mux_delay_max);
          end
        end
        default: begin
          if (mux_count <= 1) mux_state = MUX_SYS;
          else mux_count--;
        end
      endcase
    end
    occ_if.on_sys <= mux_state == MUX_SYS;
    occ_if.ate_on_tst <= mux_state == MUX_TST;
  end

  // framer: start code after entered, PATTERNS periods of shifts each closed by a
  // capture request, then the final unload and done; overrun without an ack in time
  typedef enum {
    FRAMER_IDLE,
    FRAMER_ARM,
    FRAMER_SHIFT,
    FRAMER_WAIT_ACK,
    FRAMER_HOLD
  } framer_state_e;

  framer_state_e framer_state;
  int unsigned framer_count;
  int unsigned framer_period;
  int unsigned framer_shift_min;
  int unsigned framer_shift_max;
  int unsigned framer_ack_limit;
  int unsigned framer_start_delay;

  always @(posedge clk) begin
    ate_if.capture_req <= 0;
    ate_if.done <= 0;
    ate_if.overrun <= 0;
    if (ate_if.capture_ack && framer_state != FRAMER_WAIT_ACK && !rst)
      error("capture_ack without a capture request");
    if (rst || ate_if.ended || ate_if.tst_reset) begin
      framer_state = FRAMER_IDLE;
      ate_if.running <= 0;
    end else begin
      case (framer_state)
        FRAMER_IDLE: begin
          if (ate_if.entered) begin
            framer_state = FRAMER_ARM;
            framer_count = framer_start_delay;
          end
        end
        FRAMER_ARM: begin
          if (framer_count <= 1) begin
            ate_if.running <= 1;
            framer_state = FRAMER_SHIFT;
            framer_period = 0;
            framer_count = $urandom_range(framer_shift_min, framer_shift_max);
          end else framer_count--;
        end
        FRAMER_SHIFT: begin
          if (framer_count <= 1) begin
            if (framer_period == ate_if.cfg.patterns) begin
              ate_if.done <= 1;
              framer_state = FRAMER_HOLD;
            end else begin
              ate_if.capture_req <= 1;
              framer_state = FRAMER_WAIT_ACK;
              framer_count = framer_ack_limit;
            end
          end else framer_count--;
        end
        FRAMER_WAIT_ACK: begin
          if (ate_if.capture_ack) begin
            framer_period++;
            framer_state = FRAMER_SHIFT;
            framer_count = $urandom_range(framer_shift_min, framer_shift_max);
          end else if (framer_count <= 1) begin
            ate_if.overrun <= 1;
            framer_state = FRAMER_HOLD;
          end else framer_count--;
        end
        default: ;
      endcase
    end
  end

  // q-channel protocol: no rise of qreq_n before an answer
  logic previous_qreq_n;

  always @(posedge clk) begin
    previous_qreq_n <= qreq_n;
    if (!rst) begin
      if (!qaccept_n || qdeny) answered <= 1;
      if (previous_qreq_n && !qreq_n) answered <= 0;
      if (!previous_qreq_n && qreq_n && !answered && qaccept_n && !qdeny)
        error("qreq_n rose before the device answered");
    end else begin
      answered <= 1;
    end
  end

  // commands
  int unsigned command_edge;
  bit command_refused;

  task automatic command(input cmd_op_e op, input int slice);
    int unsigned waited;
    ctrl_if.cmd_valid = 1;
    ctrl_if.cmd.op = op;
    ctrl_if.cmd.slice = SLICE_W'(slice);
    #1;
    waited = 0;
    while (!ctrl_if.cmd_done && waited < 64) begin
      tick();
      waited++;
    end
    command_edge = cycle;
    command_refused = ctrl_if.cmd_refused;
    if (waited > CMD_MAX_WAIT) error($sformatf("%s answered after %0d cycles", op.name(), waited));
    tick();
    ctrl_if.cmd_valid = 0;
    ctrl_if.cmd.op = CMD_NOP;
    if (ctrl_if.cmd_done) error("cmd_done longer than one cycle");
  endtask

  // configuration
  task automatic default_config();
    ctrl_if.cfg = '0;
    ctrl_if.cfg.session = CFG_SESSION_RESET;
    ctrl_if.cfg.capture = CFG_CAPTURE_RESET;
    ctrl_if.cfg.qch = CFG_QCH_RESET;
    ctrl_if.cfg.qtimeout = CFG_QTIMEOUT_RESET;
    ctrl_if.cfg.otp = CFG_OTP_RESET;
    ctrl_if.cfg.otp.retries = 0;
    ctrl_if.cfg.otp.pready_timeout = 1;
    ctrl_if.cfg.tp.enable = force_tp;
    ctrl_if.cfg.ate_tp = force_ate_tp;
  endtask

  function automatic cfg_capture_t random_capture();
    cfg_capture_t capture;
    capture = '0;
    for (int g = 0; g < NUM_GROUPS; g++) capture.pulses[g] = 4'($urandom_range(1, 4));
    do capture.group_mask = 4'($urandom_range(15)); while (capture.group_mask == 4'hF);
    capture.stagger = 1'($urandom_range(1));
    return capture;
  endfunction

  task automatic set_random_config(input int unsigned max_slices, input int unsigned max_pats,
                                   input int unsigned max_len);
    default_config();
    ctrl_if.cfg.session.mode = $urandom_range(1) ? MODE_KEYON : MODE_SLICE;
    ctrl_if.cfg.session.slices = SLICES_W'($urandom_range(1, max_slices));
    ctrl_if.cfg.session.pats = PATS_W'(16 * $urandom_range(1, max_pats / 16));
    ctrl_if.cfg.session.chain_len = LEN_W'($urandom_range(1, max_len));
    ctrl_if.cfg.capture = random_capture();
    ctrl_if.cfg.qch.reset_hold = 8'($urandom_range(1, 24));
    ctrl_if.cfg.qch.retry_wait = 8'($urandom_range(0, 20));
    if (force_los) begin
      ctrl_if.cfg.capture.launch  = 1;
      ctrl_if.cfg.capture.stagger = 0;
    end
    if (force_phase) ctrl_if.cfg.shift.phase = 4'($urandom_range(1, 15));
  endtask

  // independent prediction
  function automatic int unsigned predict_of(input int unsigned slices);
    int unsigned pats;
    int unsigned length;
    int unsigned window;
    pats   = ctrl_if.cfg.session.pats;
    length = ctrl_if.cfg.session.chain_len;
    window = window_of(ctrl_if.cfg.capture);
    return 5 + slices * ((pats + 1) * length + pats * window + 4) + 11 + ctrl_if.cfg.qch.reset_hold;
  endfunction

  // session plan and checker
  typedef struct {
    int slices[$];
    bit keyon;
    int unsigned run_edge;
    int abort_edge;
    int stop_slice;
    int otp_slice_position;
    bit expect_start;
    bit diag;
    int interval_stop;
  } plan_t;

  plan_t plan;
  int check_exit;
  int check_natural;

  function automatic int first_edge_after(input int unsigned from, input int unsigned to,
                                          input int field);
    for (int unsigned n = from; n < to && n < trace.size(); n++) begin
      case (field)
        0: if (!trace[n].qaccept_n) return n;
        1: if (trace[n].qreq_n == 0) return n;
        2: if (trace[n].ev_done) return n;
        3: if (trace[n].qactive) return n;
        default: ;
      endcase
    end
    return -1;
  endfunction

  // an abort before the accept: the session ends at edge 2 with nothing changed on the domain
  task automatic check_cancelled(input int origin, input int abort_rel);
    if (verbose) $display("cancelled session origin %0d abort %0d", origin, abort_rel);
    for (int r = -2; r <= 6; r++) begin
      trace_t t;
      string  where;
      t = trace[origin+r];
      where = $sformatf("cancelled session edge %0d (abort at %0d)", r, abort_rel);
      if (t.pulse != '1) error($sformatf("%s pulses %b", where, t.pulse));
      if (t.dom_se || t.test_mode || t.iso || t.hold || t.bypass || !t.dom_rst_n)
        error($sformatf("%s domain outputs changed", where));
      if (r >= 0 && t.qreq_n != (r >= 3)) error($sformatf("%s qreq_n %0b", where, t.qreq_n));
      if (t.ev_done != (r == 2)) error($sformatf("%s ev_done %0b", where, t.ev_done));
      if (t.tp_clear || t.mask_load || t.xctl_ate) error($sformatf("%s test-point strobe", where));
      if (t.dom_tp_en != '0) error($sformatf("%s dom_tp_en %h", where, t.dom_tp_en));
      if (r >= 3 && t.cycles != 2) error($sformatf("%s CYCLES %0d", where, t.cycles));
      if (r >= 3 && t.predict != 2) error($sformatf("%s PREDICT %0d", where, t.predict));
      if (r >= 3 && !t.aborted) error($sformatf("%s STATUS.ABORTED clear", where));
      if (r >= 3 && !t.done) error($sformatf("%s STATUS.DONE clear", where));
    end
  endtask

  // a session that ended before edge 0
  task automatic check_no_start(input bit expect_aborted, input bit expect_cancel);
    bit done_seen;
    bit cancel_seen;
    trace_t last_entry;
    done_seen   = 0;
    cancel_seen = 0;
    for (int n = plan.run_edge; n < trace.size(); n++) begin
      if (trace[n].ev_done) done_seen = 1;
      if (trace[n].cancel) cancel_seen = 1;
      if (n > plan.run_edge + 1 && trace[n].pulse != '1)
        error($sformatf("edge %0d pulses %b before the accept", n, trace[n].pulse));
      if (trace[n].dom_se || trace[n].test_mode || trace[n].iso || !trace[n].dom_rst_n)
        error($sformatf("edge %0d domain outputs changed without an accept", n));
      if (trace[n].tp_clear || trace[n].mask_load || trace[n].xctl_ate)
        error($sformatf("edge %0d test-point strobe without an accept", n));
      if (trace[n].dom_tp_en != '0)
        error($sformatf("edge %0d dom_tp_en %h without an accept", n, trace[n].dom_tp_en));
    end
    last_entry = trace[trace.size()-1];
    if (!done_seen) error("no ev_done for a session that ended before the accept");
    if (!last_entry.done) error("STATUS.DONE clear after a session that ended before the accept");
    if (last_entry.predict != 0 || last_entry.cycles != 0)
      error($sformatf("PREDICT %0d CYCLES %0d, expected 0", last_entry.predict, last_entry.cycles));
    if (last_entry.aborted != expect_aborted)
      error($sformatf("STATUS.ABORTED %0b", last_entry.aborted));
    if (expect_cancel && !cancel_seen) error("no cancel to the record fetch");
    if (last_entry.busy) error("still busy");
  endtask

  // checks one LBIST session that reached edge 0, from the trace
  task automatic check_trace(input int unsigned stop_at);
    int origin;
    int unsigned count;
    int unsigned pats;
    int unsigned length;
    int unsigned train;
    int unsigned window;
    int unsigned hold;
    int unsigned slice_span;
    int slice_load[$];
    int natural_exit;
    int exit_edge;
    int end_edge;
    int abort_rel;
    int loaded;
    bit any_fail;
    bit aborted;
    bit otp_stop;
    int unsigned shifts;
    int unsigned shift_index;
    cfg_capture_t capture;
    int mismatches;

    capture = ctrl_if.cfg.capture;
    pats = ctrl_if.cfg.session.pats;
    length = ctrl_if.cfg.session.chain_len;
    train = train_of(capture);
    window = window_of(capture);
    hold = ctrl_if.cfg.qch.reset_hold;
    count = plan.slices.size();
    slice_span = (pats + 1) * length + pats * window;

    origin = first_edge_after(plan.run_edge, stop_at, 0);
    if (origin < 0) begin
      error("no accept seen for the session");
      return;
    end
    if (plan.abort_edge >= 0 && plan.abort_edge - origin <= 1) begin
      check_cancelled(origin, plan.abort_edge - origin);
      return;
    end

    // timeline in edges from the origin
    for (int k = 0; k < count; k++) slice_load.push_back(5 + k * (slice_span + 4));
    natural_exit = slice_load[count-1] + slice_span + 4;
    exit_edge = natural_exit;
    any_fail = 0;
    otp_stop = 0;
    for (int k = 0; k < count; k++) begin
      if (plan.otp_slice_position == k && k > 0 && slice_load[k] < exit_edge) begin
        exit_edge = slice_load[k];
        otp_stop  = 1;
      end
      if (plan_fail[plan.slices[k]] && slice_load[k] + slice_span < exit_edge) begin
        any_fail = 1;
        if (ctrl_if.cfg.session.stop_on_fail && slice_load[k] + slice_span + 4 < exit_edge)
          exit_edge = slice_load[k] + slice_span + 4;
      end
    end
    // a late or bad interval record k stops at the last shift of pattern 16k+15's unload
    if (plan.interval_stop >= 0) begin
      int stop_edge;
      stop_edge = slice_load[0] + (16 * plan.interval_stop + 16) * (length + window) + length;
      if (stop_edge < exit_edge) begin
        exit_edge = stop_edge;
        otp_stop  = 1;
      end
    end
    aborted   = 0;
    abort_rel = plan.abort_edge >= 0 ? plan.abort_edge - origin : -1000;
    // an abort taken before the exit has started sets ABORTED, also where a + 2 is not
    // earlier than the undisturbed x0
    if (plan.abort_edge >= 0 && abort_rel >= 2 && abort_rel < exit_edge) begin
      aborted = 1;
      if (abort_rel + 2 < exit_edge) exit_edge = abort_rel + 2;
    end
    end_edge = exit_edge + 11 + hold;
    check_exit = exit_edge;
    check_natural = natural_exit;
    if (verbose)
      $display(
          "session origin %0d exit %0d end %0d (natural %0d) abort %0d: slices %0d P %0d C %0d T %0d RESET_HOLD %0d",
          origin,
          exit_edge,
          end_edge,
          natural_exit,
          abort_rel,
          count,
          pats,
          length,
          train,
          hold
      );
    if (origin + end_edge + 4 >= trace.size()) begin
      error($sformatf("trace too short for a session ending at %0d", origin + end_edge));
      return;
    end

    // per-edge comparison
    mismatches = 0;
    loaded = -1;
    shift_index = 0;
    shifts = 0;
    for (int r = -2; r <= end_edge + 3; r++) begin
      trace_t t;
      trace_t previous;
      bit want_pulse[NUM_GROUPS];
      bit want_se;
      bit want_isolation;
      bit want_test;
      logic [NUM_TP-1:0] want_tp;
      bit want_unload;
      bit want_pattern_last;
      bit want_interval_last;
      bit want_slice_last;
      bit want_capture;
      bit shift_edge;
      int k;
      int offset;
      string where;

      t = trace[origin+r];
      previous = trace[origin+r-1];
      where = $sformatf("edge %0d (abs %0d)", r, origin + r);

      // slice and window position
      k = -1;
      for (int m = 0; m < count; m++)
      if (r > slice_load[m] && r <= slice_load[m] + slice_span && slice_load[m] < exit_edge) k = m;
      shift_edge = 0;
      want_unload = 0;
      want_pattern_last = 0;
      want_interval_last = 0;
      want_slice_last = 0;
      want_capture = 0;
      for (int g = 0; g < NUM_GROUPS; g++) want_pulse[g] = 0;
      if (k >= 0 && r <= exit_edge) begin
        int unsigned w;
        int unsigned position;
        offset = r - slice_load[k] - 1;
        w = offset / (length + window);
        position = offset % (length + window);
        if (position < length) begin
          shift_edge = 1;
          for (int g = 0; g < NUM_GROUPS; g++) want_pulse[g] = 1;
          if (w >= 1) begin
            want_unload = 1;
            want_pattern_last = (position == length - 1);
            want_interval_last = want_pattern_last && (w % INTERVAL_PATS == 0);
            want_slice_last = want_pattern_last && (w == pats);
          end
        end else if (capture.launch) begin
          if (position == length)
            for (int g = 0; g < NUM_GROUPS; g++) want_pulse[g] = !capture.group_mask[g];
        end else if (position >= length + 2 && position < length + 2 + train) begin
          for (int g = 0; g < NUM_GROUPS; g++)
          want_pulse[g] = train_pulse(capture, g, position - length - 2);
        end

        // the capture request comes one edge ahead of the first pulse, at the launch edge a in
        // launch-on-shift and at a+2 in launch-on-capture, never at x0
        if (w < pats && r < exit_edge)
          want_capture = position == (capture.launch ? length - 1 : length + 1);
      end
      if (t.capture != want_capture && mismatches < 12) begin
        mismatches++;
        error($sformatf("%s capture request %0b, expected %0b", where, t.capture, want_capture));
      end
      if (r <= 2 || r >= exit_edge + 3) for (int g = 0; g < NUM_GROUPS; g++) want_pulse[g] = 1;

      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (t.pulse[g] != want_pulse[g] && mismatches < 12) begin
          mismatches++;
          error($sformatf(
                "%s group %0d pulse %0b, expected %0b", where, g, t.pulse[g], want_pulse[g]));
        end
      end

      // scan enable after edge r-1
      want_se = 0;
      if (r - 1 >= 3 && r - 1 < exit_edge) begin
        want_se = 1;
        for (int m = 0; m < count; m++) begin
          if (r - 1 > slice_load[m] && r - 1 <= slice_load[m] + slice_span) begin
            int unsigned w;
            int unsigned position;
            w = (r - 2 - slice_load[m]) / (length + window);
            position = (r - 2 - slice_load[m]) % (length + window);

            // low from the last shift edge a of a window through a+1+T, and only from a to a+1
            // in launch-on-shift
            if (w < pats && position >= length - 1
                && position <= (capture.launch ? length - 1 : length + train))
              want_se = 0;
          end
        end
      end
      if (t.dom_se != want_se && mismatches < 12) begin
        mismatches++;
        error($sformatf("%s dom_se %0b, expected %0b", where, t.dom_se, want_se));
      end

      // isolation and hold from edge 2 to x0+11, test mode and bypass from edge 3 to x0+10
      want_isolation = (r - 1 >= 2 && r - 1 < exit_edge + 11);
      want_test = (r - 1 >= 3 && r - 1 < exit_edge + 10);
      if ({t.test_mode, t.iso, t.hold, t.bypass} != {want_test, want_isolation, want_isolation, want_test} &&
          mismatches < 12) begin
        mismatches++;
        error($sformatf(
              "%s test_mode/iso/hold/bypass %b, expected %b",
              where,
              {
                t.test_mode, t.iso, t.hold, t.bypass
              },
              {
                want_test, want_isolation, want_isolation, want_test
              }
              ));
      end
      if (t.dom_rst_n != !(r - 1 >= exit_edge + 2 && r - 1 < end_edge) && mismatches < 12) begin
        mismatches++;
        error($sformatf("%s dom_rst_n %0b", where, t.dom_rst_n));
      end
      if (r >= 0 && t.qreq_n != (r - 1 >= end_edge) && mismatches < 12) begin
        mismatches++;
        error($sformatf("%s qreq_n %0b", where, t.qreq_n));
      end

      // scan strobes; the specification takes no unload from the shift at an
      // abort's x0, which its own test checks
      if (plan.interval_stop >= 0 && otp_stop && r == exit_edge) begin
        want_unload = 0;
        want_pattern_last = 0;
        want_interval_last = 0;
        want_slice_last = 0;
      end
      if (aborted && r == exit_edge) begin
        want_unload = strict_abort_unload ? 1'b0 : t.unload;
        want_pattern_last = strict_abort_unload ? 1'b0 : t.pattern_last;
        want_interval_last = strict_abort_unload ? 1'b0 : t.interval_last;
        want_slice_last = strict_abort_unload ? 1'b0 : t.slice_last;
      end
      if ((t.unload != want_unload || t.pattern_last != want_pattern_last || t.slice_last != want_slice_last) &&
          mismatches < 12) begin
        mismatches++;
        error($sformatf(
              "%s unload/pattern_last/slice_last %b, expected %b",
              where,
              {
                t.unload, t.pattern_last, t.slice_last
              },
              {
                want_unload, want_pattern_last, want_slice_last
              }
              ));
      end
      if (t.interval_last != want_interval_last && mismatches < 12) begin
        mismatches++;
        error($sformatf(
              "%s interval_last %0b, expected %0b", where, t.interval_last, want_interval_last));
      end
      for (int m = 0; m < count; m++) begin
        if (r == slice_load[m] && slice_load[m] < exit_edge) begin
          if (!t.prpg_load || !t.misr_load)
            error($sformatf("%s no slice load of slice %0d", where, plan.slices[m]));
          else if (!t.load_match)
            error($sformatf("%s slice load data differ from the record set", where));
          if (!t.consume) error($sformatf("%s record set not consumed at the slice load", where));
          loaded = m;
          shift_index = 0;
          shifts = 0;
        end
      end
      if ((t.prpg_load || t.misr_load) && !(loaded >= 0 && r == slice_load[loaded]))
        error($sformatf("%s unexpected slice load", where));
      if (t.prpg_load && t.prpg_shift) error($sformatf("%s prpg load and shift together", where));

      // the j-th shift edge must see exactly j prpg steps since the load
      if (shift_edge && loaded >= 0 && r > slice_load[loaded]) begin
        if (shifts != shift_index && mismatches < 12) begin
          mismatches++;
          error($sformatf(
                "%s shift %0d of slice position %0d after %0d prpg steps",
                where,
                shift_index,
                loaded,
                shifts
                ));
        end
        shift_index++;
      end
      if (t.prpg_shift && loaded >= 0) shifts++;

      // chain mask during the unload of each loaded slice
      if (loaded >= 0 && r >= slice_load[loaded] + 2 && r <= slice_load[loaded] + slice_span + 1 && r <= exit_edge &&
          !t.mask_match && mismatches < 12) begin
        mismatches++;
        error($sformatf(
              "%s chain mask differs from the record of slice %0d", where, plan.slices[loaded]));
      end

      // cycle counter
      if (r >= 3) begin
        int unsigned want_cycles;
        want_cycles = (r - 1 < end_edge) ? r - 1 : end_edge;
        if (t.cycles != want_cycles && mismatches < 12) begin
          mismatches++;
          error($sformatf("%s CYCLES %0d, expected %0d", where, t.cycles, want_cycles));
        end
      end
      if (t.ev_done != (r == end_edge)) error($sformatf("%s ev_done %0b", where, t.ev_done));

      // test-point words go with the chain mask, and x0 clears the enables
      if (t.tp_clear != (r == exit_edge) || t.xctl_ate)
        error($sformatf("%s tp_clear %0b ate %0b, x0 at %0d", where, t.tp_clear, t.xctl_ate,
                        exit_edge));
      if (t.mask_load != t.prpg_load) error($sformatf("%s mask_load %0b", where, t.mask_load));
      if (t.mask_load && loaded >= 0 && r == slice_load[loaded] &&
          (t.tp_en != tp_words(plan.slices[loaded], 0) || t.obs_mask != tp_words(plan.slices[loaded], 1)))
        error($sformatf("%s tp_en %h obs_mask %h, slice %0d has %h %h", where, t.tp_en, t.obs_mask,
                        plan.slices[loaded], tp_words(plan.slices[loaded], 0),
                        tp_words(plan.slices[loaded], 1)));

      // dom_tp_en after edge r-1 holds the enables of the last slice loaded, and 0 before the
      // first load and from x0 on
      want_tp = '0;
      for (int m = 0; m < count; m++)
      if (slice_load[m] < exit_edge && r - 1 >= slice_load[m] && r - 1 < exit_edge)
        want_tp = tp_words(plan.slices[m], 0);
      if (t.dom_tp_en != want_tp && mismatches < 12) begin
        mismatches++;
        error($sformatf("%s dom_tp_en %h, expected %h", where, t.dom_tp_en, want_tp));
      end
    end

    // prefetch: slice k+1 requested by slice k's load
    for (int k = 0; k + 1 < count; k++) begin
      bit found;
      found = 0;
      for (int n = plan.run_edge; n <= origin + slice_load[k] + 2; n++)
      if (trace[n].fetch && trace[n].fetch_slice == SLICE_W'(plan.slices[k+1])) found = 1;
      if (!found && slice_load[k] < exit_edge)
        error($sformatf("slice %0d not fetched by edge %0d", plan.slices[k+1], slice_load[k] + 2));
    end

    // slice results
    for (int k = 0; k < count; k++) begin
      int last;
      bit detected;
      last = slice_load[k] + slice_span;
      if (last >= exit_edge || slice_load[k] >= exit_edge) continue;
      detected = 0;
      for (int n = origin + last + 1; n <= origin + last + 8; n++)
      if (trace[n].ev_fault_det) detected = 1;
      if (plan_fail[plan.slices[k]]) begin
        if (!detected)
          error($sformatf("slice %0d mismatch not reported by edge e_last+8", plan.slices[k]));
        if (!trace[origin+last+9].fail_map[plan.slices[k]])
          error($sformatf("FAIL_MAP bit %0d not set by edge e_last+8", plan.slices[k]));
        for (int n = origin + last + 1; n <= origin + last + 8; n++)
        if (trace[n].ev_fault_det && n > origin + last + 3)
          $display(
              "note: fault_det for slice %0d sampled at e_last+%0d",
              plan.slices[k],
              n - origin - last
          );
      end else if (detected) begin
        error($sformatf("fault_det for matching slice %0d", plan.slices[k]));
      end
    end

    // prediction and final status
    if (plan.diag) begin
      if (trace[origin].predict != predict_of(count))
        error($sformatf(
              "PREDICT %0d at the diagnostic accept, expected %0d",
              trace[origin].predict,
              predict_of(
                  count
              )
              ));
    end else if (trace[plan.run_edge+1].predict != predict_of(count)) begin
      error($sformatf(
            "PREDICT %0d at RUN, expected %0d", trace[plan.run_edge+1].predict, predict_of(count)));
    end
    if (exit_edge != natural_exit && trace[origin+exit_edge+1].predict != end_edge)
      error($sformatf(
            "PREDICT %0d at x0+1, expected %0d", trace[origin+exit_edge+1].predict, end_edge));
    if (trace[origin+end_edge+2].predict != end_edge)
      error($sformatf(
            "PREDICT %0d at the end, expected %0d", trace[origin+end_edge+2].predict, end_edge));
    begin
      trace_t last_entry;
      last_entry = trace[origin+end_edge+3];
      if (!last_entry.done) error("STATUS.DONE not set at the end");
      if (last_entry.aborted != aborted)
        error($sformatf("STATUS.ABORTED %0b, expected %0b", last_entry.aborted, aborted));
      if (last_entry.fail != any_fail)
        error($sformatf("STATUS.FAIL %0b, expected %0b", last_entry.fail, any_fail));
      if (last_entry.pass != (!any_fail && !aborted && !otp_stop && exit_edge == natural_exit))
        error($sformatf("STATUS.PASS %0b", last_entry.pass));
      if (otp_stop && last_entry.err_code != ERR_OTP)
        error($sformatf("ERR %0d after an OTP stop", last_entry.err_code));
    end
  endtask

  // isolation and hold lead test mode and bypass by an edge on every path, with the
  // domain in reset when isolation falls
  task automatic check_control_order();
    int unsigned first;
    int unsigned falls;
    int unsigned rises;
    first = 0;
    while (first + 1 < trace.size() && !(trace[first].rst && trace[first+1].rst)) first++;
    falls = 0;
    rises = 0;
    for (int unsigned n = first + 3; n < trace.size(); n++) begin
      trace_t t;
      trace_t previous;
      t = trace[n];
      previous = trace[n-1];
      if ((t.test_mode || t.bypass) && !(t.iso && t.hold && previous.iso && previous.hold))
        error($sformatf("edge %0d: test mode or bypass without isolation one edge before", n - 1));
      if (!(t.iso && t.hold) && (previous.test_mode || previous.bypass))
        error($sformatf("edge %0d: isolation released with test mode or bypass set", n - 1));
      if (previous.iso && !t.iso) begin
        falls++;
        if (previous.dom_rst_n || t.dom_rst_n)
          error($sformatf("edge %0d: isolation released with dom_rst_n high", n - 1));
      end
      if (t.test_mode && !previous.test_mode) rises++;
    end
    if (verbose) $display("control order: %0d test mode rises, %0d isolation falls", rises, falls);
  endtask

  // drives one session from RUN to release, with an optional abort at a chosen edge
  task automatic drive_session(input cmd_op_e op, input int slice, input int abort_after,
                               output bit refused);
    int unsigned start;
    int unsigned limit;
    plan.slices = {};
    plan.abort_edge = -1;
    plan.keyon = (op == CMD_RUN && ctrl_if.cfg.session.mode == MODE_KEYON);
    if (plan.keyon) for (int k = 0; k < ctrl_if.cfg.session.slices; k++) plan.slices.push_back(k);
    else plan.slices.push_back(slice);
    start = cycle;
    command(op, slice);
    refused = command_refused;
    plan.run_edge = command_edge;
    if (refused) return;
    limit = predict_of(plan.slices.size()) + 4000;
    fork
      begin
        if (abort_after >= 0) begin
          repeat (abort_after) tick();
          if (ctrl_if.status.busy) begin
            command(CMD_ABORT, 0);
            if (command_refused) error("ABORT refused");
            plan.abort_edge = command_edge;
          end
        end
      end
      begin
        while (!ctrl_if.ev_done && cycle - start < limit) tick();
      end
    join
    while (ctrl_if.status.busy && cycle - start < limit) tick();
    if (ctrl_if.status.busy) error("session still busy at the cycle limit");
    repeat (4) tick();
  endtask

  // Every task call is inlined by the simulator. The tests hand each session, trace check,
  // refusal and random configuration to one process that holds the only copy of its task,
  // which keeps the bench's C++ small.
  cmd_op_e session_op;
  int session_slice;
  int session_abort_after;
  bit session_refused;
  bit session_busy = 0;
  int unsigned check_stop_at;
  bit check_busy = 0;

  task automatic run_session(input cmd_op_e op, input int slice, input int abort_after,
                             output bit refused);
    if (session_busy) $fatal(1, "bench: two sessions at once");
    session_op = op;
    session_slice = slice;
    session_abort_after = abort_after;
    session_busy = 1;
    wait (!session_busy);
    refused = session_refused;
  endtask

  task automatic check_session(input int unsigned stop_at);
    if (check_busy) $fatal(1, "bench: two trace checks at once");
    check_stop_at = stop_at;
    check_busy = 1;
    wait (!check_busy);
  endtask

  initial begin
    forever begin
      wait (session_busy);
      drive_session(session_op, session_slice, session_abort_after, session_refused);
      session_busy = 0;
    end
  end

  initial begin
    forever begin
      wait (check_busy);
      check_trace(check_stop_at);
      check_busy = 0;
    end
  end

  int unsigned ate_check_q;
  int ate_check_cause;
  bit ate_check_natural;
  logic [3:0] ate_check_err;
  bit ate_check_overrun;
  bit ate_check_busy = 0;
  string refusal_name;
  bit refusal_with_err;
  bit refusal_busy = 0;
  int unsigned config_slices;
  int unsigned config_pats;
  int unsigned config_len;
  bit config_busy = 0;

  task automatic check_ate(input int unsigned q, input int cause, input bit natural,
                           input logic [3:0] want_err, input bit want_overrun);
    if (ate_check_busy) $fatal(1, "bench: two ate checks at once");
    ate_check_q = q;
    ate_check_cause = cause;
    ate_check_natural = natural;
    ate_check_err = want_err;
    ate_check_overrun = want_overrun;
    ate_check_busy = 1;
    wait (!ate_check_busy);
  endtask

  task automatic expect_refusal(input string name, input bit with_err);
    if (refusal_busy) $fatal(1, "bench: two refusals at once");
    refusal_name = name;
    refusal_with_err = with_err;
    refusal_busy = 1;
    wait (!refusal_busy);
  endtask

  task automatic random_config(input int unsigned max_slices, input int unsigned max_pats,
                               input int unsigned max_len);
    if (config_busy) $fatal(1, "bench: two configurations at once");
    config_slices = max_slices;
    config_pats = max_pats;
    config_len = max_len;
    config_busy = 1;
    wait (!config_busy);
  endtask

  initial begin
    forever begin
      wait (ate_check_busy);
      check_ate_trace(ate_check_q, ate_check_cause, ate_check_natural, ate_check_err,
                      ate_check_overrun);
      ate_check_busy = 0;
    end
  end

  initial begin
    forever begin
      wait (refusal_busy);
      drive_refusal(refusal_name, refusal_with_err);
      refusal_busy = 0;
    end
  end

  initial begin
    forever begin
      wait (config_busy);
      set_random_config(config_slices, config_pats, config_len);
      config_busy = 0;
    end
  end

  // tests called from several places of the test list
  int unsigned test_sessions;
  int unsigned test_max_slices;
  int unsigned test_max_pats;
  int unsigned test_max_len;
  bit test_with_fail;
  int test_kind;
  bit session_test_busy = 0;
  bit diag_test_busy = 0;
  bit ate_end_test_busy = 0;

  task automatic test_session(input int unsigned sessions, input int unsigned max_slices,
                              input int unsigned max_pats, input int unsigned max_len,
                              input bit with_fail);
    if (session_test_busy) $fatal(1, "bench: two session tests at once");
    test_sessions = sessions;
    test_max_slices = max_slices;
    test_max_pats = max_pats;
    test_max_len = max_len;
    test_with_fail = with_fail;
    session_test_busy = 1;
    wait (!session_test_busy);
  endtask

  task automatic test_diag(input int mode);
    if (diag_test_busy) $fatal(1, "bench: two diagnostic tests at once");
    test_kind = mode;
    diag_test_busy = 1;
    wait (!diag_test_busy);
  endtask

  task automatic test_ate_end(input int kind);
    if (ate_end_test_busy) $fatal(1, "bench: two ate end tests at once");
    test_kind = kind;
    ate_end_test_busy = 1;
    wait (!ate_end_test_busy);
  endtask

  initial begin
    forever begin
      wait (session_test_busy);
      drive_test_session(test_sessions, test_max_slices, test_max_pats, test_max_len,
                         test_with_fail);
      session_test_busy = 0;
    end
  end

  initial begin
    forever begin
      wait (diag_test_busy);
      drive_test_diag(test_kind);
      diag_test_busy = 0;
    end
  end

  initial begin
    forever begin
      wait (ate_end_test_busy);
      drive_test_ate_end(test_kind);
      ate_end_test_busy = 0;
    end
  end

  task automatic wait_ready();
    int unsigned waited;
    waited = 0;
    while (!ctrl_if.status.ready && waited < 2000) begin
      tick();
      waited++;
    end
    if (!ctrl_if.status.ready) error("STATUS.READY not set");
  endtask

  task automatic reset_block(input int unsigned cycles);
    rst = 1;
    device_enable = 0;
    qaccept_n = 1;
    qdeny = 0;
    qactive = 0;
    ctrl_if.cmd_valid = 0;
    repeat (cycles) tick();
    rst = 0;
    device_enable = 1;
  endtask

  // tests
  task automatic drive_test_session(input int unsigned sessions, input int unsigned max_slices,
                                    input int unsigned max_pats, input int unsigned max_len,
                                    input bit with_fail);
    for (int n = 0; n < sessions; n++) begin
      bit refused;
      random_config(max_slices, max_pats, max_len);
      for (int s = 0; s < MAX_SLICES; s++) plan_fail[s] = with_fail && ($urandom_range(3) == 0);
      ctrl_if.cfg.session.stop_on_fail = with_fail && $urandom_range(1);
      plan.otp_slice_position = -1;
      wait_ready();
      run_session($urandom_range(3) == 0 ? CMD_RUN_SLICE : CMD_RUN, $urandom_range(MAX_SLICES - 1),
                  -1, refused);
      if (refused) error("valid configuration refused");
      else check_session(cycle);
    end
  endtask

  task automatic test_full(input int unsigned slices, input bit launch_on_shift);
    bit refused;
    int unsigned figure;
    default_config();
    ctrl_if.cfg.capture.launch = launch_on_shift;
    ctrl_if.cfg.session.mode = slices > 1 ? MODE_KEYON : MODE_SLICE;
    ctrl_if.cfg.session.slices = SLICES_W'(slices);
    ctrl_if.cfg.otp = CFG_OTP_RESET;
    if (force_phase) ctrl_if.cfg.shift.phase = 4'($urandom_range(1, 15));
    plan.otp_slice_position = -1;
    wait_ready();
    run_session(CMD_RUN, 0, -1, refused);
    if (refused) error("reset configuration refused");
    else begin
      // the specification's figures at reset values
      if (launch_on_shift) figure = slices == 1 ? 39354 : 1258336;
      else figure = slices == 1 ? 40122 : 1282912;
      $display("PREDICT %0d", trace[plan.run_edge+1].predict);
      if (trace[plan.run_edge+1].predict != figure)
        error($sformatf("PREDICT %0d, expected %0d", trace[plan.run_edge+1].predict, figure));
      check_session(cycle);
    end
  endtask

  task automatic test_abort(input int unsigned sessions);
    for (int n = 0; n < sessions; n++) begin
      bit refused;
      int unsigned span;
      random_config(3, 32, 12);
      plan.otp_slice_position = -1;
      wait_ready();
      span = predict_of(ctrl_if.cfg.session.mode == MODE_KEYON ? ctrl_if.cfg.session.slices : 1);
      run_session(CMD_RUN, $urandom_range(31), $urandom_range(span + 40), refused);
      if (refused) error("valid configuration refused");
      else if (first_edge_after(plan.run_edge, cycle, 0) >= 0) check_session(cycle);
      else check_no_start(1, 1);
    end
  endtask


  function automatic int unsigned slice_length();
    return (ctrl_if.cfg.session.pats + 1) * ctrl_if.cfg.session.chain_len +
        ctrl_if.cfg.session.pats * window_of(ctrl_if.cfg.capture) + 4;
  endfunction

  function automatic int unsigned prefetch_budget();
    return (ctrl_if.cfg.otp.retries + 1) * (ctrl_if.cfg.tp.enable ? 13 : 11) *
        (ctrl_if.cfg.otp.pready_timeout + 2) + 16;
  endfunction

  function automatic int unsigned interval_budget();
    return (ctrl_if.cfg.otp.retries + 1) * 3 * (ctrl_if.cfg.otp.pready_timeout + 2) + 16;
  endfunction

  // a refused RUN sets ERR = CFG and starts nothing
  task automatic drive_refusal(input string name, input bit with_err);
    int unsigned first_entry;
    bit busy_before;
    logic [3:0] err_before;
    bit fetch_seen;
    bit err_seen;
    first_entry = trace.size();
    busy_before = ctrl_if.status.busy;
    err_before  = ctrl_if.err.code;
    command(CMD_RUN, 0);
    if (!command_refused) begin
      error($sformatf("%s: RUN accepted", name));
      repeat (2) tick();
      command(CMD_ABORT, 0);
      while (ctrl_if.status.busy) tick();
      return;
    end
    repeat (20) tick();
    fetch_seen = 0;
    err_seen   = 0;
    for (int n = first_entry; n < trace.size(); n++) begin
      if (trace[n].fetch) fetch_seen = 1;
      if (trace[n].ev_err) err_seen = 1;
      if (!trace[n].qreq_n || trace[n].busy) fetch_seen = 1;
    end
    if (fetch_seen && !busy_before) error($sformatf("%s: refused RUN started something", name));
    if (with_err && (ctrl_if.err.code != ERR_CFG || !err_seen))
      error($sformatf("%s: ERR %0d ev_err %0b, expected CFG", name, ctrl_if.err.code, err_seen));
    if (!with_err && (ctrl_if.err.code != err_before || err_seen))
      error($sformatf("%s: ERR changed by a refusal without error", name));
  endtask

  // an accepted RUN is ended by an abort in its fetch
  task automatic expect_accept(input string name);
    stub_latency = 200;
    command(CMD_RUN, 0);
    if (command_refused) error($sformatf("%s: RUN refused", name));
    else begin
      repeat (3) tick();
      command(CMD_ABORT, 0);
      while (ctrl_if.status.busy) tick();
    end
    stub_latency = 20;
    repeat (4) tick();
  endtask

  task automatic test_cfg_refuse();
    int unsigned budget;
    wait_ready();

    default_config();
    ctrl_if.cfg.session.mode = 2'd2;
    expect_refusal("MODE 2", 1);
    default_config();
    ctrl_if.cfg.session.mode = 2'd3;
    expect_refusal("MODE 3", 1);
    default_config();
    ctrl_if.cfg.session.chain_len = 0;
    expect_refusal("CHAIN_LEN 0", 1);
    default_config();
    ctrl_if.cfg.session.chain_len = 151;
    expect_refusal("CHAIN_LEN 151", 1);
    default_config();
    ctrl_if.cfg.session.pats = 0;
    expect_refusal("PATS 0", 1);
    default_config();
    ctrl_if.cfg.session.pats = 1040;
    expect_refusal("PATS 1040", 1);
    default_config();
    ctrl_if.cfg.session.pats = 24;
    expect_refusal("PATS 24", 1);
    default_config();
    ctrl_if.cfg.session.pats = 15;
    expect_refusal("PATS 15", 1);
    default_config();
    ctrl_if.cfg.session.mode   = MODE_KEYON;
    ctrl_if.cfg.session.slices = 0;
    expect_refusal("KEYON SLICES 0", 1);
    default_config();
    ctrl_if.cfg.session.mode   = MODE_KEYON;
    ctrl_if.cfg.session.slices = 33;
    expect_refusal("KEYON SLICES 33", 1);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      default_config();
      ctrl_if.cfg.capture.pulses[g] = 0;
      expect_refusal($sformatf("PULSES%0d 0", g), 1);
      default_config();
      ctrl_if.cfg.capture.pulses[g] = 5;
      expect_refusal($sformatf("PULSES%0d 5", g), 1);
    end
    default_config();
    ctrl_if.cfg.capture.group_mask = 4'hF;
    expect_refusal("GROUP_MASK F", 1);
    default_config();
    ctrl_if.cfg.qch.reset_hold = 0;
    expect_refusal("RESET_HOLD 0", 1);
    default_config();
    ctrl_if.cfg.qtimeout = 0;
    expect_refusal("QTIMEOUT 0", 1);
    default_config();
    ctrl_if.cfg.otp.pready_timeout = 0;
    expect_refusal("PREADY_TIMEOUT 0", 1);

    // prefetch budget at its boundary
    default_config();
    ctrl_if.cfg.session.mode = MODE_KEYON;
    ctrl_if.cfg.session.slices = 2;
    ctrl_if.cfg.session.pats = 16;
    ctrl_if.cfg.session.chain_len = 4;
    ctrl_if.cfg.otp = CFG_OTP_RESET;
    ctrl_if.cfg.otp.retries = 4'($urandom_range(0, 3));
    budget = prefetch_budget();
    ctrl_if.cfg.otp.pready_timeout = 8'(((slice_length() - 16) / (11 * (ctrl_if.cfg.otp.retries + 1))) - 2 + 1);
    if (slice_length() >= prefetch_budget()) error("bench: budget case not above the slice");
    else
      expect_refusal($sformatf("KEYON slice %0d below budget %0d", slice_length(), prefetch_budget()
                     ), 1);
    ctrl_if.cfg.otp.pready_timeout = ctrl_if.cfg.otp.pready_timeout - 1;
    if (slice_length() < prefetch_budget()) error("bench: budget case not within the slice");
    else
      expect_accept($sformatf("KEYON slice %0d at budget %0d", slice_length(), prefetch_budget()));
    ctrl_if.cfg.session.slices = 1;
    ctrl_if.cfg.otp.pready_timeout = 8'd255;
    expect_accept("KEYON one slice over budget");
    ctrl_if.cfg.session.mode   = MODE_SLICE;
    ctrl_if.cfg.session.slices = 2;
    expect_accept("SLICE mode over budget");

    // exact boundary of the prefetch rule
    default_config();
    ctrl_if.cfg.session.mode = MODE_KEYON;
    ctrl_if.cfg.session.slices = 3;
    ctrl_if.cfg.session.pats = 16;
    ctrl_if.cfg.otp.retries = 0;
    ctrl_if.cfg.otp.pready_timeout = 8'd40;
    budget = prefetch_budget();
    for (int unsigned c = 1; c <= 150; c++) begin
      ctrl_if.cfg.session.chain_len = LEN_W'(c);
      if (slice_length() >= budget) begin
        expect_accept($sformatf("KEYON slice %0d at or above budget %0d", slice_length(), budget));
        ctrl_if.cfg.session.chain_len = LEN_W'(c - 1);
        expect_refusal($sformatf("KEYON slice %0d below budget %0d", slice_length(), budget), 1);
        break;
      end
    end

    // diagnostic interval budget
    default_config();
    ctrl_if.cfg.diag_enable = 1;
    ctrl_if.cfg.session.chain_len = 1;
    ctrl_if.cfg.otp.retries = 4'd3;
    ctrl_if.cfg.otp.pready_timeout = 8'd200;
    if (16 * (1 + window_of(ctrl_if.cfg.capture)) >= interval_budget())
      error("bench: interval case");
    expect_refusal("DIAG interval below budget", 1);
    ctrl_if.cfg.otp.retries = 0;
    ctrl_if.cfg.otp.pready_timeout = 1;
    expect_accept("DIAG interval above budget");

    // refusals without error
    default_config();
    command(cmd_op_e'(4'd7), 0);
    if (!command_refused) error("unknown opcode accepted");
    command(cmd_op_e'(4'd0), 0);
    if (!command_refused) error("opcode 0 accepted");
    stub_otp_open = 1;
    repeat (2) tick();
    expect_refusal("OTP transfer open", 0);
    stub_otp_open = 0;
    repeat (2) tick();
    stub_latency = 300;
    command(CMD_RUN, 0);
    if (command_refused) error("RUN refused");
    repeat (5) tick();
    expect_refusal("RUN while busy", 0);
    command(CMD_CLEAR, 0);
    if (!command_refused) error("CLEAR accepted while busy");
    command(CMD_RUN_SLICE, 3);
    if (!command_refused) error("RUN_SLICE accepted while busy");
    command(CMD_ABORT, 0);
    if (command_refused) error("ABORT refused");
    while (ctrl_if.status.busy) tick();
    stub_latency = 20;
    command(CMD_ABORT, 0);
    if (command_refused) error("ABORT refused while idle");
    command(CMD_CLEAR, 0);
    if (command_refused) error("CLEAR refused while idle");
    tick();
    if (ctrl_if.status.done || ctrl_if.status.aborted || ctrl_if.err.code != ERR_NONE || ctrl_if.predict != 0 ||
        ctrl_if.cycles != 0)
      error("CLEAR left status fields set");
  endtask

  // a KEYON of two slices whose slice is exactly length cycles long, from P, the train and C
  function automatic bit keyon_of_length(input int unsigned length);
    for (int unsigned p = 16; p <= MAX_PATS; p += 16) begin
      for (int unsigned t = 1; t <= 16; t++) begin
        for (int unsigned c = 1; c <= 150; c++) begin
          if ((p + 1) * c + p * (t + 4) + 4 != length) continue;
          ctrl_if.cfg.session.mode = MODE_KEYON;
          ctrl_if.cfg.session.slices = 2;
          ctrl_if.cfg.session.pats = PATS_W'(p);
          ctrl_if.cfg.session.chain_len = LEN_W'(c);
          ctrl_if.cfg.capture = CFG_CAPTURE_RESET;
          ctrl_if.cfg.capture.stagger = t > 4;
          for (int g = 0; g < NUM_GROUPS; g++)
          ctrl_if.cfg.capture.pulses[g] = 4'(t > 4 ? t / 4 + (g < t % 4) : t);
          if (slice_length() != length) $fatal(1, "bench: slice of %0d cycles", slice_length());
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // the shortest accepted and the longest refused slice at the prefetch budget
  task automatic budget_boundary(input cfg_otp_t otp, input bit tp, input int unsigned figure);
    default_config();
    ctrl_if.cfg.otp = otp;
    ctrl_if.cfg.tp.enable = tp;
    if (prefetch_budget() != figure)
      error($sformatf("bench: budget %0d, expected %0d", prefetch_budget(), figure));
    if (!keyon_of_length(figure)) error($sformatf("bench: no slice of %0d cycles", figure));
    else expect_accept($sformatf("TP_ENABLE %0b slice %0d at budget %0d", tp, figure, figure));
    if (!keyon_of_length(figure - 1)) error($sformatf("bench: no slice of %0d cycles", figure - 1));
    else expect_refusal($sformatf("TP_ENABLE %0b slice %0d below budget %0d", tp, figure - 1, figure), 1);
  endtask

  task automatic test_tp_budget();
    cfg_otp_t otp;
    wait_ready();
    budget_boundary(CFG_OTP_RESET, 0, 610);
    budget_boundary(CFG_OTP_RESET, 1, 718);
    otp = CFG_OTP_RESET;
    otp.retries = 4'd1;
    otp.pready_timeout = 8'd10;
    budget_boundary(otp, 0, 280);
    budget_boundary(otp, 1, 328);
    otp.retries = 4'd15;
    otp.pready_timeout = 8'd255;
    budget_boundary(otp, 0, 45248);
    budget_boundary(otp, 1, 53472);

    // the specification's example: P = 16 and C = 30 at the reset CFG_OTP
    default_config();
    ctrl_if.cfg.otp = CFG_OTP_RESET;
    ctrl_if.cfg.session.mode = MODE_KEYON;
    ctrl_if.cfg.session.slices = 2;
    ctrl_if.cfg.session.pats = 16;
    ctrl_if.cfg.session.chain_len = 30;
    if (slice_length() != 610) error($sformatf("bench: slice of %0d cycles", slice_length()));
    expect_accept("P 16 C 30 without test points");
    ctrl_if.cfg.tp.enable = 1;
    expect_refusal("P 16 C 30 with test points", 1);

    // the budget applies to multi-slice KEYON only
    ctrl_if.cfg.session.slices = 1;
    expect_accept("KEYON of one slice with test points");
    ctrl_if.cfg.session.mode = MODE_SLICE;
    ctrl_if.cfg.session.slices = 2;
    expect_accept("SLICE mode with test points");
  endtask

  // denials: retried RETRIES times after the first request
  task automatic check_retry_timing(input int unsigned from);
    int unsigned denials;
    denials = 0;
    for (int n = from; n + 1 < trace.size(); n++) begin
      if (trace[n].qdeny && !trace[n-1].qdeny) begin
        int rise;
        int fall;
        int low_from;
        denials++;
        rise = -1;
        for (int m = n; m < n + 10 && m < trace.size(); m++)
        if (trace[m].qreq_n && rise < 0) rise = m;
        if (rise != n + 3)
          error($sformatf(
                "qreq_n raised at %0d after qdeny sampled at %0d, expected edge+3", rise, n));
        low_from = n;
        while (low_from < trace.size() && trace[low_from].qdeny) low_from++;
        fall = -1;
        for (int m = low_from; m < low_from + 300 && m < trace.size(); m++)
        if (!trace[m].qreq_n && fall < 0) fall = m;
        if (fall >= 0 && fall != low_from + 3 + ctrl_if.cfg.qch.retry_wait &&
            fall != low_from + 2 + ctrl_if.cfg.qch.retry_wait && fall != low_from + 4 + ctrl_if.cfg.qch.retry_wait)
          error($sformatf(
                "qreq_n cleared at %0d, qdeny low from %0d, RETRY_WAIT %0d",
                fall,
                low_from,
                ctrl_if.cfg.qch.retry_wait
                ));
        if (verbose && fall >= 0)
          $display(
              "retry: qdeny low sampled at %0d, qreq_n low sampled at %0d (RETRY_WAIT %0d)",
              low_from,
              fall,
              ctrl_if.cfg.qch.retry_wait
          );
      end
    end
  endtask

  task automatic test_deny(input bit exhaust);
    for (int n = 0; n < 4; n++) begin
      bit refused;
      int unsigned from;
      random_config(2, 32, 8);
      ctrl_if.cfg.qch.retries = 4'($urandom_range(0, 4));
      deny_count = exhaust ? ctrl_if.cfg.qch.retries + 1 : $urandom_range(ctrl_if.cfg.qch.retries);
      plan.otp_slice_position = -1;
      wait_ready();
      from = trace.size();
      run_session(CMD_RUN, 1, -1, refused);
      if (refused) begin
        error("RUN refused");
        continue;
      end
      check_retry_timing(from);
      if (exhaust) begin
        bit inf_seen;
        bit done_seen;
        int deny_fall;
        inf_seen  = 0;
        done_seen = 0;
        deny_fall = -1;
        for (int m = from; m < trace.size(); m++) begin
          if (trace[m].ev_fault_inf) inf_seen = 1;
          if (trace[m].ev_done) done_seen = 1;
          if (trace[m].ev_done && deny_fall < 0) error("session ended before the last qdeny fell");
          if (m > from && !trace[m].qdeny && trace[m-1].qdeny) deny_fall = m;
        end
        deny_count = 0;
        if (ctrl_if.err.code != ERR_DENIED)
          error($sformatf("ERR %0d after the last denial", ctrl_if.err.code));
        if (inf_seen != plan.keyon)
          error($sformatf(
                "fault_inf %0b after the last denial in %s mode",
                inf_seen,
                plan.keyon ? "KEYON" : "SLICE"
                ));
        if (!done_seen) error("no ev_done after the last denial");
        if (ctrl_if.predict != 0 || ctrl_if.cycles != 0)
          error("PREDICT or CYCLES not 0 after the last denial");
        if (first_edge_after(from, trace.size(), 0) >= 0) error("accept seen in a denied session");
      end else begin
        check_session(cycle);
        if (ctrl_if.err.code != ERR_NONE) error("ERR set by a denial that was retried");
      end
    end
  endtask

  task automatic test_entry_timeout(input bit deny_after);
    for (int n = 0; n < 3; n++) begin
      bit refused;
      int unsigned from;
      int fall;
      int timeout_edge;
      random_config(2, 16, 4);
      ctrl_if.cfg.qtimeout = 24'($urandom_range(1, 60));
      plan.otp_slice_position = -1;
      wait_ready();
      from = trace.size();
      device_silent = 1;
      deny_count = 0;
      command(CMD_RUN, 0);
      if (command_refused) begin
        error("RUN refused");
        device_silent = 0;
        continue;
      end
      plan.run_edge = command_edge;
      while (qreq_n) tick();
      repeat (ctrl_if.cfg.qtimeout + 10 + $urandom_range(20)) tick();
      if (qreq_n) error("qreq_n raised after the entry timeout");
      if (ctrl_if.err.code != ERR_QTIMEOUT)
        error($sformatf("ERR %0d after the entry timeout", ctrl_if.err.code));
      if (ctrl_if.predict != 2)
        error($sformatf("PREDICT %0d after the entry timeout", ctrl_if.predict));
      fall = first_edge_after(from, trace.size(), 1);
      timeout_edge = -1;
      for (int m = from; m < trace.size(); m++)
      if (trace[m].ev_err && timeout_edge < 0) timeout_edge = m;
      if (verbose)
        $display(
            "qreq_n low from %0d, timeout error at %0d, QTIMEOUT %0d",
            fall,
            timeout_edge,
            ctrl_if.cfg.qtimeout
        );
      if (timeout_edge < 0 || timeout_edge < fall + ctrl_if.cfg.qtimeout - 1 || timeout_edge > fall + ctrl_if.cfg.qtimeout + 3)
        error($sformatf(
              "timeout error at %0d, qreq_n low from %0d, QTIMEOUT %0d",
              timeout_edge,
              fall,
              ctrl_if.cfg.qtimeout
              ));
      begin
        bit inf_seen;
        inf_seen = 0;
        for (int m = from; m < trace.size(); m++) if (trace[m].ev_fault_inf) inf_seen = 1;
        if (!inf_seen) error("no fault_inf on the entry timeout");
      end
      device_silent = 0;
      if (deny_after) deny_count = 1;
      while (ctrl_if.status.busy && cycle < from + 4000) tick();
      repeat (4) tick();
      if (deny_after) begin
        int requests;
        requests = 0;
        for (int m = from + 1; m < trace.size(); m++)
        if (!trace[m].qreq_n && trace[m-1].qreq_n) requests++;
        if (requests != 1)
          error($sformatf("%0d requests after a timeout and a denial, expected 1", requests));
        if (ctrl_if.predict != 0 || ctrl_if.cycles != 0)
          error(
              $sformatf(
              "PREDICT %0d CYCLES %0d after a timeout and a denial", ctrl_if.predict, ctrl_if.cycles
              ));
        deny_count = 0;
      end else begin
        int origin;
        origin = first_edge_after(from, trace.size(), 0);
        if (origin < 0) error("no accept after the timeout");
        else begin
          for (int r = 0; r <= 5; r++) begin
            if (trace[origin+r].qreq_n != (r >= 3))
              error($sformatf(
                    "edge %0d after the late accept: qreq_n %0b", r, trace[origin+r].qreq_n));
            if (trace[origin+r].pulse != '1 || trace[origin+r].test_mode || trace[origin+r].dom_se)
              error($sformatf("edge %0d after the late accept: domain outputs changed", r));
            if (trace[origin+r].ev_done != (r == 2))
              error($sformatf("edge %0d after the late accept: ev_done", r));
          end
          if (ctrl_if.cycles != 2)
            error($sformatf("CYCLES %0d after the late accept", ctrl_if.cycles));
        end
      end
      if (ctrl_if.status.busy) error("busy after the timed-out session");
    end
  endtask

  task automatic test_exit_timeout();
    for (int n = 0; n < 3; n++) begin
      bit refused;
      int unsigned from;
      int unsigned end_edge;
      int error_edge;
      random_config(1, 16, 4);
      ctrl_if.cfg.qtimeout = 24'($urandom_range(8, 50));
      accept_delay_max = 0;
      release_delay_min = ctrl_if.cfg.qtimeout + 20;
      release_delay_max = ctrl_if.cfg.qtimeout + 40;
      plan.otp_slice_position = -1;
      wait_ready();
      from = trace.size();
      run_session(CMD_RUN, 2, -1, refused);
      release_delay_min = 0;
      release_delay_max = 10;
      accept_delay_max  = 10;
      if (refused) begin
        error("RUN refused");
        continue;
      end
      check_session(cycle);
      end_edge   = first_edge_after(from, trace.size(), 2);
      error_edge = -1;
      for (int m = end_edge; m < trace.size(); m++)
      if (trace[m].ev_err && error_edge < 0) error_edge = m;
      if (error_edge < 0) error("no QTIMEOUT error on a late release");
      if (ctrl_if.err.code != ERR_QTIMEOUT)
        error($sformatf("ERR %0d after a late release", ctrl_if.err.code));
      for (int m = end_edge; m < trace.size(); m++) begin
        if (!trace[m].busy && trace[m].qaccept_n == 0)
          error($sformatf("busy low at %0d before the release", m));
      end
      if (verbose)
        $display(
            "E at %0d, QTIMEOUT error at %0d, QTIMEOUT %0d",
            end_edge,
            error_edge,
            ctrl_if.cfg.qtimeout
        );
      command(CMD_CLEAR, 0);
    end
  endtask

  task automatic test_wake(input bit wake_abort);
    for (int n = 0; n < 6; n++) begin
      bit refused;
      int unsigned span;
      int unsigned from;
      random_config(2, 32, 10);
      ctrl_if.cfg.qch.wake_abort = wake_abort;
      plan.otp_slice_position = -1;
      wait_ready();
      span = predict_of(ctrl_if.cfg.session.mode == MODE_KEYON ? ctrl_if.cfg.session.slices : 1);
      from = trace.size();
      plan.slices = {};
      plan.abort_edge = -1;
      plan.keyon = ctrl_if.cfg.session.mode == MODE_KEYON;
      if (plan.keyon) for (int k = 0; k < ctrl_if.cfg.session.slices; k++) plan.slices.push_back(k);
      else plan.slices.push_back(5);
      command(CMD_RUN, 5);
      plan.run_edge = command_edge;
      while (qaccept_n) tick();
      if (n == 0) qactive = 1;
      else begin
        repeat ($urandom_range(span - 10)) tick();
        qactive = 1;
      end
      while (!ctrl_if.ev_done && cycle < from + span + 500) tick();
      qactive = 0;
      while (ctrl_if.status.busy && cycle < from + span + 1000) tick();
      repeat (4) tick();
      if (wake_abort) begin
        int k;
        int origin;
        origin = first_edge_after(from, trace.size(), 0);
        k = first_edge_after(from, trace.size(), 3);
        plan.abort_edge = (k + 1 - origin) > 2 ? k + 1 : origin + 2;
        if (verbose)
          $display("qactive sampled at %0d, abort edge %0d", k - origin, plan.abort_edge - origin);
      end else begin
        if (!ctrl_if.status.wake_seen) error("STATUS.WAKE_SEEN not set");
      end
      check_session(cycle);
    end
  endtask

  task automatic test_otp_error(input bit late);
    for (int n = 0; n < 4; n++) begin
      bit refused;
      int unsigned position;
      int unsigned from;
      random_config(4, 32, 8);
      ctrl_if.cfg.session.mode = MODE_KEYON;
      ctrl_if.cfg.session.slices = SLICES_W'($urandom_range(2, 4));
      position = $urandom_range(1, ctrl_if.cfg.session.slices - 1);
      if (late) plan_record_late[position] = 5000;
      else plan_record_error[position] = 1;
      plan.otp_slice_position = position;
      wait_ready();
      from = trace.size();
      run_session(CMD_RUN, 0, -1, refused);
      plan_record_late[position]  = 0;
      plan_record_error[position] = 0;
      if (refused) begin
        error("RUN refused");
        continue;
      end
      check_session(cycle);
      if (ctrl_if.err.slice != SLICE_W'(position))
        error($sformatf("ERR slice %0d, expected %0d", ctrl_if.err.slice, position));

      // a final failure reads as ERR = OTP at once, although the session runs to the boundary
      if (!late) begin
        int strobe;
        strobe = -1;
        for (int m = from; m < trace.size() && strobe < 0; m++) if (trace[m].otp_err) strobe = m;
        if (strobe < 0) error("no err_now from the record stub");
        else if (strobe + 2 >= trace.size() || trace[strobe+2].err_code != ERR_OTP)
          error($sformatf("ERR not OTP two edges after err_now at edge %0d", strobe));
      end
      begin
        bit inf_seen;
        inf_seen = 0;
        for (int m = from; m < trace.size(); m++) if (trace[m].ev_fault_inf) inf_seen = 1;
        if (!inf_seen) error("no fault_inf on an OTP error in KEYON");
      end
      stub_queue.delete();
      stub_last_ready = 0;
    end

    // the first slice fails before the quiesce
    begin
      bit refused;
      random_config(2, 16, 4);
      plan_record_error[9] = 1;
      wait_ready();
      run_session(CMD_RUN_SLICE, 9, -1, refused);
      plan_record_error[9] = 0;
      if (refused) error("RUN refused");
      else begin
        check_no_start(0, 0);
        if (ctrl_if.err.code != ERR_OTP)
          error($sformatf("ERR %0d after an OTP error before the quiesce", ctrl_if.err.code));
      end
    end
  endtask

  task automatic test_reset();
    for (int n = 0; n < 4; n++) begin
      int unsigned release_edge;
      int unsigned reset_edge;
      int unsigned reset_length;
      int unsigned hold;
      bit refused;
      random_config(2, 32, 8);
      ctrl_if.cfg.qch = CFG_QCH_RESET;
      hold = ctrl_if.cfg.qch.reset_hold;
      plan.otp_slice_position = -1;
      wait_ready();
      // the first reset comes before the accept, with the domain functional
      reset_length = $urandom_range(n == 0 ? 2 : 1, 5);
      // disable fork must stop the session's own driver, so it runs here and not in the
      // process behind run_session
      fork
        drive_session(CMD_RUN, 0, -1, refused);
        begin
          repeat (n == 0 ? $urandom_range(1, 8) : $urandom_range(10, 300)) tick();
          reset_edge = cycle;
          reset_block(reset_length);
        end
      join_any
      disable fork;
      ctrl_if.cmd_valid = 0;
      release_edge = cycle;

      // isolation and hold from the first reset edge, test mode and bypass from the second
      if (!trace[reset_edge].rst || trace[reset_edge-1].rst) error("bench: reset edge misplaced");
      if (!trace[reset_edge+1].iso || !trace[reset_edge+1].hold)
        error("isolation and hold not set by the first reset edge");
      if (trace[reset_edge].iso) begin
        if (!trace[reset_edge+1].test_mode || !trace[reset_edge+1].bypass)
          error("test mode and bypass cleared by a reset in the session");
      end else begin
        if (trace[reset_edge+1].test_mode || trace[reset_edge+1].bypass)
          error("test mode and bypass set together with isolation by the reset");
        if (reset_length >= 2 && (!trace[reset_edge+2].test_mode || !trace[reset_edge+2].bypass))
          error("test mode and bypass not set by the second reset edge");
      end
      if (n == 0 && (trace[reset_edge].iso || trace[reset_edge].test_mode))
        error("bench: the first reset did not come with the domain functional");

      // command in the first cycle after reset
      command(CMD_RUN, 0);
      if (!command_refused) error("RUN accepted in the first cycle after reset");
      repeat (hold + 20) tick();
      for (int r = -1; r <= 11 + hold; r++) begin
        trace_t t;
        t = trace[release_edge+r];
        if ({t.test_mode, t.iso, t.hold, t.bypass} != {r <= 8, r <= 9, r <= 9, r <= 8})
          error($sformatf(
                "reset release edge %0d: controls %b", r, {t.test_mode, t.iso, t.hold, t.bypass}));
        if (t.dom_rst_n != (r > 9 + hold))
          error($sformatf("reset release edge %0d: dom_rst_n %0b", r, t.dom_rst_n));
        if (t.pulse != '1) error($sformatf("reset release edge %0d: pulses %b", r, t.pulse));
        if (t.dom_se || !t.qreq_n) error($sformatf("reset release edge %0d: dom_se or qreq_n", r));
        if (t.ready && r <= 9 + hold)
          error($sformatf("reset release edge %0d: READY during the lockout", r));
      end
      for (int m = release_edge - 3; m < release_edge; m++) begin
        if (trace[m].rst && trace[m-1].rst && (trace[m].dom_rst_n || trace[m].dom_se || !trace[m].iso || !trace[m].qreq_n))
          error($sformatf("edge %0d in reset: domain outputs not at reset values", m));
      end
      wait_ready();
      test_session(1, 2, 16, 4, 0);
    end
  endtask

  // resets of one edge with the domain functional
  task automatic test_reset_one_edge();
    for (int n = 0; n < 4; n++) begin
      int unsigned reset_edge;
      default_config();
      wait_ready();
      repeat ($urandom_range(1, 40)) tick();
      reset_edge = cycle;
      reset_block(1);
      repeat (4) tick();

      if (!trace[reset_edge].rst || trace[reset_edge-1].rst || trace[reset_edge+1].rst)
        error("bench: reset edge misplaced");
      if (trace[reset_edge].iso || trace[reset_edge].test_mode || trace[reset_edge].bypass)
        error("bench: the reset did not come with the domain functional");
      if (!trace[reset_edge+1].iso || !trace[reset_edge+1].hold)
        error("isolation and hold not set by the reset edge");
      if (trace[reset_edge+1].test_mode || trace[reset_edge+1].bypass)
        error("test mode and bypass set together with isolation by the reset");
      for (int e = 2; e <= 4; e++) begin
        if (!trace[reset_edge+e].test_mode || !trace[reset_edge+e].bypass)
          error($sformatf("reset edge %0d: test mode or bypass clear after isolation", e));
      end
      wait_ready();
    end
  endtask

  // abort while idle, in fetch, quiesce, deny wait, between launch and capture, and in the exit
  task automatic test_abort_phases();
    bit refused;
    int unsigned latency;
    int unsigned from;

    // idle
    default_config();
    wait_ready();
    from = trace.size();
    command(CMD_ABORT, 0);
    if (command_refused) error("ABORT refused while idle");
    repeat (10) tick();
    if (ctrl_if.status.aborted || ctrl_if.status.busy) error("ABORT while idle changed the status");

    // fetch
    random_config(2, 16, 4);
    stub_latency = 400;
    plan.otp_slice_position = -1;
    run_session(CMD_RUN, 0, 30, refused);
    stub_latency = 20;
    if (!refused) check_no_start(1, 1);
    stub_queue.delete();
    stub_last_ready = 0;

    // quiesce, then accept
    random_config(2, 16, 4);
    accept_delay_max = 0;
    device_silent = 1;
    command(CMD_RUN, 0);
    plan.run_edge = command_edge;
    plan.slices   = {0};
    while (qreq_n) tick();
    repeat (5) tick();
    command(CMD_ABORT, 0);
    plan.abort_edge = command_edge;
    repeat (3) tick();
    if (ctrl_if.predict != 2)
      error($sformatf("PREDICT %0d after an abort in the quiesce", ctrl_if.predict));
    device_silent = 0;
    while (ctrl_if.status.busy) tick();
    repeat (4) tick();
    check_session(cycle);

    // quiesce, then deny
    device_silent = 1;
    command(CMD_RUN, 0);
    plan.run_edge = command_edge;
    while (qreq_n) tick();
    repeat (5) tick();
    command(CMD_ABORT, 0);
    deny_count = 1;
    device_silent = 0;
    while (ctrl_if.status.busy) tick();
    repeat (4) tick();
    if (ctrl_if.predict != 0 || ctrl_if.cycles != 0)
      error("PREDICT or CYCLES not 0 after an abort and a denial");
    if (!ctrl_if.status.aborted) error("STATUS.ABORTED clear after an abort and a denial");
    deny_count = 0;

    // deny wait
    random_config(2, 16, 4);
    ctrl_if.cfg.qch.retry_wait = 8'd200;
    deny_count = 1;
    command(CMD_RUN, 0);
    plan.run_edge = command_edge;
    while (!qdeny) tick();
    while (qdeny) tick();
    repeat (20) tick();
    command(CMD_ABORT, 0);
    repeat (3) tick();
    if (ctrl_if.status.busy) error("busy after an abort in the deny wait");
    if (ctrl_if.predict != 0 || ctrl_if.cycles != 0)
      error("PREDICT or CYCLES not 0 after an abort in the deny wait");
    deny_count = 0;
    accept_delay_max = 10;

    // measure the abort latency, then abort between launch and capture
    for (int n = 0; n < 9; n++) begin
      int unsigned issue;
      int origin;
      int unsigned target;
      int unsigned pats;
      int unsigned length;
      random_config(1, 16, 6);
      ctrl_if.cfg.capture.pulses = {4'd2, 4'd2, 4'd2, 4'd2};
      ctrl_if.cfg.capture.group_mask = '0;
      ctrl_if.cfg.capture.stagger = 0;
      ctrl_if.cfg.session.mode = MODE_SLICE;
      issue = cycle;
      command(CMD_ABORT, 0);
      latency = command_edge - issue;
      wait_ready();
      plan.slices = {4};
      plan.abort_edge = -1;
      command(CMD_RUN, 4);
      plan.run_edge = command_edge;
      while (qaccept_n) tick();
      origin = cycle;
      pats   = ctrl_if.cfg.session.pats;
      length = ctrl_if.cfg.session.chain_len;

      // launch at a+3 of window w, so x0 = launch edge puts the stop between the two pulses
      target = origin + 5 + (n % 3) * (length + 6) + length + 3 - 2 + (n / 3) - 1;
      while (cycle + latency < target) tick();
      command(CMD_ABORT, 0);
      plan.abort_edge = command_edge;
      while (ctrl_if.status.busy) tick();
      repeat (4) tick();
      if (verbose)
        $display(
            "abort latency %0d, abort at %0d, x0 %0d, launch edge %0d",
            latency,
            command_edge - origin,
            command_edge - origin + 2,
            5 + (n % 3) * (length + 6) + length + 3
        );
      check_session(cycle);
    end

    // exit and release
    for (int n = 0; n < 2; n++) begin
      random_config(1, 16, 4);
      release_delay_min = 40;
      release_delay_max = 40;
      plan.slices = {1};
      plan.abort_edge = -1;
      plan.otp_slice_position = -1;
      wait_ready();
      command(CMD_RUN_SLICE, 1);
      plan.run_edge = command_edge;
      while (!dom_rst_n || dom_test_mode || qreq_n) tick();
      while (dom_rst_n) tick();
      if (n == 1) while (!qreq_n) tick();
      repeat (3) tick();
      command(CMD_ABORT, 0);
      if (command_refused) error("ABORT refused in the exit");
      plan.abort_edge = command_edge;
      while (ctrl_if.status.busy) tick();
      repeat (4) tick();
      release_delay_min = 0;
      release_delay_max = 10;
      check_session(cycle);
      if (ctrl_if.status.aborted) error("ABORT in the exit or release marked the session aborted");
    end
  endtask


  // a failing slice with CFG_DIAG.ENABLE reruns as a diagnostic session of its own;
  // mode 0 locates the failing interval, 1 finds none, 2 and 3 stop on a late or
  // bad interval record, 4 aborts the rerun
  task automatic drive_test_diag(input int mode);
    for (int n = 0; n < 3; n++) begin
      bit refused;
      int failing;
      int unsigned from;
      int unsigned diag_from;
      int unsigned run_edge;
      int unsigned intervals;
      int unsigned length;
      int origin;
      int unsigned consumed;
      int unsigned starts;
      int unsigned fail_strobes;
      int unsigned interval_unloads;
      int unsigned interval_lasts;
      int unsigned ends_before;
      int diag_end;
      int stop_k;
      random_config(3, 64, 6);
      ctrl_if.cfg.diag_enable = 1;
      ctrl_if.cfg.session.stop_on_fail = 0;
      if (mode == 2) ctrl_if.cfg.session.pats = PATS_W'(16 * $urandom_range(3, 4));
      intervals = ctrl_if.cfg.session.pats / INTERVAL_PATS;
      length = ctrl_if.cfg.session.chain_len;
      for (int s = 0; s < MAX_SLICES; s++) plan_fail[s] = 0;
      plan.otp_slice_position = -1;
      plan.diag = 0;
      plan.interval_stop = -1;
      wait_ready();
      if (ctrl_if.cfg.session.mode == MODE_KEYON)
        failing = $urandom_range(ctrl_if.cfg.session.slices - 1);
      else failing = 7;
      plan_fail[failing] = 1;
      plan_fail_interval = (mode == 0) ? $urandom_range(intervals - 1) : -1;
      stop_k = -1;
      if (mode == 2) stop_k = $urandom_range(2, intervals - 1);
      if (mode == 3) stop_k = $urandom_range(intervals - 1);
      plan_late_interval = (mode == 2) ? stop_k : -1;
      plan_bad_interval = (mode == 3) ? stop_k : -1;
      from = trace.size();
      ends_before = diag_end_count;
      run_session(CMD_RUN, 7, -1, refused);
      diag_from = trace.size();
      run_edge = plan.run_edge;
      if (refused) begin
        error("RUN refused");
        continue;
      end
      check_session(cycle);
      if (!trace[run_edge].diag_clear) error("no diag clear at the accepted RUN");
      fail_strobes = 0;
      for (int m = from; m < diag_from; m++) begin
        if (trace[m].slice_fail) begin
          fail_strobes++;
          if (trace[m].fail_slice != SLICE_W'(failing))
            error($sformatf("slice_fail for slice %0d, expected %0d", trace[m].fail_slice, failing));
          if (!trace[m].ev_fault_det) error("slice_fail without fault_det");
        end
      end
      if (fail_strobes != 1) error($sformatf("%0d slice_fail strobes, expected 1", fail_strobes));
      if (!ctrl_if.status.diag_pending) error("DIAG_PENDING not set after a failing slice");

      // only ABORT while the rerun is pending
      command(CMD_RUN, 7);
      if (!command_refused) error("RUN accepted while DIAG_PENDING");
      command(CMD_CLEAR, 0);
      if (!command_refused) error("CLEAR accepted while DIAG_PENDING");
      command(CMD_RUN_SLICE, 3);
      if (!command_refused) error("RUN_SLICE accepted while DIAG_PENDING");

      // abort the rerun after its accept
      if (mode == 4) begin
        while (qaccept_n && cycle < diag_from + 2000) tick();
        repeat ($urandom_range(predict_of(1))) tick();
        if (ctrl_if.status.busy) begin
          command(CMD_ABORT, 0);
          plan.abort_edge = command_edge;
        end
      end

      while (diag_end_count == ends_before && cycle < diag_from + predict_of(1) + 4000) tick();
      if (diag_end_count == ends_before) begin
        error("no diagnostic session ended");
        continue;
      end
      while (ctrl_if.status.busy || ctrl_if.status.diag_pending) tick();
      repeat (4) tick();
      plan.slices = {failing};
      plan.keyon = 0;
      plan.diag = 1;
      if (mode != 4) plan.abort_edge = -1;
      plan.run_edge = diag_from;
      plan.interval_stop = stop_k;
      origin = first_edge_after(diag_from, trace.size(), 0);
      if (verbose)
        $display(
            "diagnostic session of slice %0d, origin %0d, failing interval %0d, stop %0d",
            failing,
            origin,
            plan_fail_interval,
            stop_k
        );
      check_session(cycle);
      plan.diag = 0;
      plan.interval_stop = -1;
      consumed = 0;
      starts = 0;
      fail_strobes = 0;
      interval_unloads = 0;
      interval_lasts = 0;
      diag_end = first_edge_after(diag_from, trace.size(), 2);
      for (int m = diag_from; m < trace.size(); m++) begin
        if (trace[m].int_consume) consumed++;
        if (trace[m].slice_fail) fail_strobes++;
        if (trace[m].interval_unload) interval_unloads++;
        if (trace[m].interval_last) interval_lasts++;
        if (trace[m].interval_unload && !trace[m].unload) error("interval_unload without unload");
        if (trace[m].int_start) begin
          starts++;
          if (!trace[m].diag_start) error("interval stream started without session_start");
          if (origin >= 0 && m >= origin) error("interval stream started after the accept");
        end
        if (trace[m].interval_last && !trace[m].interval_compare)
          error("interval_compare low in the diagnostic session");
        if (origin >= 0 && m >= origin && m <= diag_end && !trace[m].diag_session)
          error($sformatf("DIAG_SESSION low at %0d", m));
      end
      if (starts != 1) error($sformatf("%0d interval streams started", starts));
      if (fail_strobes != 0) error("slice_fail sent by the diagnostic session");
      // a record stop takes no unload at x0, the last shift of the stopping window
      if (mode != 4 && interval_unloads != interval_lasts * length + (stop_k >= 0 ? length - 1 : 0))
        error($sformatf(
              "%0d interval_unload strobes for %0d interval ends of %0d shifts",
              interval_unloads,
              interval_lasts,
              length
              ));
      if (mode <= 1) begin
        if (!diag_end_complete || diag_end_invalid) error("diagnostic session not complete");
        if (consumed != intervals)
          error($sformatf("%0d interval records consumed, expected %0d", consumed, intervals));
        if (model_first_fail != plan_fail_interval)
          error($sformatf(
                "first failing interval %0d, expected %0d", model_first_fail, plan_fail_interval));
      end else if (mode <= 3) begin
        if (diag_end_complete || !diag_end_invalid) error("stopped diagnostic session not invalid");
        if (consumed != stop_k)
          error($sformatf("%0d interval records consumed, expected %0d", consumed, stop_k));
        if (ctrl_if.err.code != ERR_OTP || ctrl_if.err.slice != SLICE_W'(failing))
          error($sformatf("ERR %0d slice %0d after a record stop", ctrl_if.err.code,
                          ctrl_if.err.slice));
      end else begin
        if (diag_end_complete != (check_exit == check_natural && !ctrl_if.status.aborted))
          error($sformatf("session_complete %0b after an abort", diag_end_complete));
      end
      for (int m = from; m + 1 < trace.size(); m++)
      if (trace[m].released != (trace[m].busy && !trace[m+1].busy))
        error($sformatf("released %0b at %0d", trace[m].released, m));
      for (int m = diag_end + 1; m < trace.size(); m++)
      if (!trace[m].qreq_n && trace[m-1].qreq_n) error("third session started");
      plan_fail[failing] = 0;
      plan_fail_interval = -1;
      plan_late_interval = -1;
      plan_bad_interval = -1;
      plan.abort_edge = -1;
    end
  endtask


  // ate sessions

  function automatic int unsigned k_min_of(input cfg_capture_t capture);
    return 20 + (loc_train(capture) + 4 + 1) / 2;
  endfunction

  function automatic comp_cfg_t random_ate_cfg();
    comp_cfg_t request;
    request = '0;
    request.start = 1;
    request.chain_len = LEN_W'($urandom_range(1, MAX_CHAIN_LEN));
    request.warmup = 4'($urandom_range(15));
    request.k = 6'($urandom_range(k_min_of(ctrl_if.cfg.capture), 63));
    request.patterns = 16'($urandom_range(1, 5));
    return request;
  endfunction

  int unsigned ate_edge;

  task automatic ate_update(input comp_cfg_t request);
    ctrl_if.ate_cfg = request;
    ctrl_if.ate_request = 1;
    ate_edge = cycle;
    tick();
    ctrl_if.ate_request = 0;
  endtask

  function automatic int first_capture_after(input int unsigned from);
    for (int unsigned n = from; n < trace.size(); n++) if (trace[n].capture_req) return n;
    return -1;
  endfunction

  // one ate session accepted at edge q and ended by a cause sampled at edge cause
  task automatic check_ate_trace(input int unsigned q, input int cause, input bit natural,
                                 input logic [3:0] want_err, input bit want_overrun);
    int origin;
    int entered_edge;
    int x0;
    int end_edge;
    int lower;
    int unsigned hold;
    int unsigned train;
    int unsigned captures;
    int mismatches;
    trace_t last_entry;
    cfg_capture_t capture;
    logic [NUM_TP-1:0] ate_tp_want;

    capture = ctrl_if.cfg.capture;
    hold = ctrl_if.cfg.qch.reset_hold;
    train = loc_train(capture);
    ate_tp_want = ctrl_if.cfg.tp.enable ? ctrl_if.cfg.ate_tp : '0;
    mismatches = 0;
    if (!trace[q].ate_request) error("bench: no request at the accept edge");
    if (trace[q+1].qreq_n) error("qreq_n not low after the accepted request");
    if (!trace[q+1].busy || !trace[q+1].ate_status) error("BUSY or STATUS.ATE not set by the accept");
    if (!trace[q+1].comp_status.requested || trace[q+1].comp_status.refused)
      error("REQUESTED not set or REFUSED set by the accept");
    if (!trace[q].diag_clear) error("no diag clear at the ate accept");
    origin = first_edge_after(q, trace.size(), 0);

    // cancelled before the domain was owned
    if (origin < 0 || cause < origin + 2) begin
      if (verbose) $display("ate session cancelled: origin %0d cause %0d", origin, cause);
      if (origin < 0) begin
        error("no accept after a cancelled ate request");
        return;
      end
      for (int r = 0; r <= 6; r++) begin
        trace_t t;
        t = trace[origin+r];
        if (t.pulse != '1 || t.dom_se || t.test_mode || t.iso || !t.dom_rst_n || t.sel_tst ||
            t.dom_tp_en != '0)
          error($sformatf("cancelled ate session edge %0d: domain outputs changed", r));
        if (t.qreq_n != (r >= 3)) error($sformatf("cancelled ate session edge %0d: qreq_n", r));
        if (t.ev_done != (r == 2) || t.ate_ended != (r == 2))
          error($sformatf("cancelled ate session edge %0d: ev_done or ended", r));
        if (t.tp_clear || t.mask_load || t.xctl_ate != t.busy)
          error($sformatf("cancelled ate session edge %0d: tp_clear %0b mask_load %0b ate %0b", r,
                          t.tp_clear, t.mask_load, t.xctl_ate));
        if (r >= 3 && (t.cycles != 2 || t.predict != 0 || !t.aborted || !t.done || !t.comp_status.ended))
          error($sformatf(
                "cancelled ate session edge %0d: CYCLES %0d PREDICT %0d ABORTED %0b DONE %0b ENDED %0b",
                r,
                t.cycles,
                t.predict,
                t.aborted,
                t.done,
                t.comp_status.ended
                ));
      end
      return;
    end

    // enter
    if (!trace[origin+3].iso || !trace[origin+3].hold || trace[origin+2].iso || trace[origin+2].hold)
      error("isolation and hold not set at edge 2");
    if (!trace[origin+4].test_mode || !trace[origin+4].bypass || trace[origin+3].test_mode ||
        trace[origin+3].bypass)
      error("test mode and bypass not set at edge 3");
    if (cause > origin + 3 && (!trace[origin+4].dom_se || trace[origin+3].dom_se))
      error("dom_se not set at edge 3");
    if (cause > origin + 4 && (!trace[origin+4].sel_tst || trace[origin+3].sel_tst))
      error("ate_sel_tst not set after edge 3");
    entered_edge = -1;
    for (int m = origin + 4; m < cause; m++) begin
      if (trace[m].on_tst && trace[m].sel_tst) begin
        entered_edge = m;
        break;
      end
    end
    for (int m = origin + 3; m <= (entered_edge >= 0 ? entered_edge : cause); m++) begin
      if (trace[m].phase != PHASE_ENTER)
        error($sformatf("PHASE %0d at %0d before the switch", trace[m].phase, m - origin));
      if (trace[m].entered || trace[m].scan_select || trace[m].comp_status.entered)
        error($sformatf("entered before the switch at %0d", m - origin));
      if (!trace[m].comp_status.requested) error("REQUESTED cleared before the switch");
    end
    if (entered_edge >= 0) begin
      trace_t t;
      t = trace[entered_edge+1];
      if (!t.entered || !t.scan_select || !t.comp_status.entered || t.comp_status.requested ||
          t.phase != PHASE_ATE)
        error($sformatf(
              "after the switch: entered %0b scan_select %0b ENTERED %0b REQUESTED %0b PHASE %0d",
              t.entered,
              t.scan_select,
              t.comp_status.entered,
              t.comp_status.requested,
              t.phase
              ));
      if (!trace[cause].entered && cause > entered_edge + 1) error("entered dropped before the end");
    end

    // captures
    captures = 0;
    for (int m = (entered_edge >= 0 ? entered_edge : cause); m < cause; m++) begin
      int a;
      int b;
      int acks;
      if (!trace[m].capture_req) continue;
      if (trace[m+1].sel_tst) error("ate_sel_tst still set after the capture request");
      a = -1;
      for (int n = m + 1; n < cause && n < m + 300; n++) begin
        if (trace[n].on_sys) begin
          a = n;
          break;
        end
      end
      if (a < 0 || a + train + 5 >= cause) break;
      for (int n = m + 1; n <= a + train + 4; n++) begin
        bit want_se;
        want_se = (n <= a) || (n >= a + train + 3);
        if (trace[n].dom_se != want_se && mismatches < 12) begin
          mismatches++;
          error($sformatf("capture window a+%0d: dom_se %0b", n - a, trace[n].dom_se));
        end
        if (trace[n].capture != (n == a + 2) && mismatches < 12) begin
          mismatches++;
          error($sformatf("capture window a+%0d: capture %0b", n - a, trace[n].capture));
        end
        if (trace[n].sel_tst != (n == a + train + 4) && n <= a + train + 4 && mismatches < 12) begin
          mismatches++;
          error($sformatf("capture window a+%0d: ate_sel_tst %0b", n - a, trace[n].sel_tst));
        end
        if (n > a) begin
          for (int g = 0; g < NUM_GROUPS; g++) begin
            bit want;
            want = (n >= a + 3) && (n < a + 3 + train) && train_pulse(capture, g, n - a - 3);
            if (trace[n].pulse[g] != want && mismatches < 12) begin
              mismatches++;
              error($sformatf("capture window a+%0d: group %0d pulse %0b", n - a, g,
                              trace[n].pulse[g]));
            end
          end
        end
      end
      b = -1;
      for (int n = a + train + 4; n < cause && n < a + 300; n++) begin
        if (trace[n].on_tst) begin
          b = n;
          break;
        end
      end
      if (b < 0) break;
      acks = 0;
      for (int n = m; n <= b + 1; n++) if (trace[n].capture_ack) acks++;
      if (!trace[b].capture_ack || acks != 1)
        error($sformatf("capture_ack %0b at the switch back, %0d acks", trace[b].capture_ack, acks));
      captures++;
    end

    // end: the clock returns to clk_sys, then the lbist exit from x0
    lower = natural ? cause + 1 : cause + 2;
    x0 = -1;
    for (int n = lower; n < trace.size() && n < lower + 400; n++) begin
      if (trace[n].on_sys) begin
        x0 = n;
        break;
      end
    end
    if (x0 < 0) begin
      error("clock never back on clk_sys after the end");
      return;
    end
    end_edge = x0 + 11 + hold;
    if (verbose)
      $display(
          "ate session origin %0d entered %0d cause %0d x0 %0d E %0d, %0d captures, natural %0b",
          origin,
          entered_edge - origin,
          cause - origin,
          x0 - origin,
          end_edge - origin,
          captures,
          natural
      );
    if (end_edge + 4 >= trace.size()) begin
      error("trace too short for the ate exit");
      return;
    end
    for (int n = cause + 1; n <= x0; n++) if (trace[n].sel_tst) error("ate_sel_tst set after the end");
    if (entered_edge >= 0 && trace[cause+2].entered) error("entered not cleared when the end starts");
    if (trace[x0+1].dom_se || trace[x0+1].scan_select) error("dom_se or scan_select set after x0");
    for (int r = 1; r <= 2; r++) if (trace[x0+r].pulse != '0) error($sformatf("pulse at x0+%0d", r));
    for (int n = x0 + 3; n <= end_edge + 2; n++)
    if (trace[n].pulse != '1 && mismatches < 12) begin
      mismatches++;
      error($sformatf("x0+%0d: pulses %b", n - x0, trace[n].pulse));
    end
    if (!trace[x0+2].dom_rst_n || trace[x0+3].dom_rst_n || trace[end_edge].dom_rst_n ||
        !trace[end_edge+1].dom_rst_n)
      error("dom_rst_n not low from x0+2 to E");
    if (!trace[x0+10].test_mode || !trace[x0+10].bypass || trace[x0+11].test_mode || trace[x0+11].bypass)
      error("test mode and bypass not released at x0+10");
    if (!trace[x0+11].iso || !trace[x0+11].hold || trace[x0+12].iso || trace[x0+12].hold)
      error("isolation and hold not released at x0+11");
    if (trace[end_edge].qreq_n || !trace[end_edge+1].qreq_n) error("qreq_n not set at E");
    for (int n = q; n <= end_edge + 3; n++) begin
      if (trace[n].ev_done != (n == end_edge) || trace[n].ate_ended != (n == end_edge))
        error($sformatf(
              "edge %0d (E %0d): ev_done %0b ended %0b",
              n - origin,
              end_edge - origin,
              trace[n].ev_done,
              trace[n].ate_ended
              ));
      if (n > q && trace[n].predict != 0) error("PREDICT not 0 in an ate session");
      if (trace[n].tp_clear != (n == x0) || trace[n].mask_load || trace[n].xctl_ate != trace[n].busy)
        error($sformatf("edge %0d (x0 %0d): tp_clear %0b mask_load %0b ate %0b busy %0b",
                        n - origin, x0 - origin, trace[n].tp_clear, trace[n].mask_load,
                        trace[n].xctl_ate, trace[n].busy));
      // ATE_TP from edge 3, with test mode, to x0, and only with TP_ENABLE set
      if (trace[n].dom_tp_en != ((n >= origin + 4 && n <= x0) ? ate_tp_want : '0) && mismatches < 12) begin
        mismatches++;
        error($sformatf("edge %0d (x0 %0d): dom_tp_en %h, ATE_TP %h", n - origin, x0 - origin,
                        trace[n].dom_tp_en, ate_tp_want));
      end
      if (n >= origin + 2 && n <= x0 && (trace[n].shift || trace[n].func))
        error($sformatf("shift or functional clock request at %0d in an ate session", n - origin));
      if (n >= origin + 3 && n <= end_edge && trace[n].cycles != n - origin - 1 && mismatches < 12) begin
        mismatches++;
        error($sformatf("CYCLES %0d at edge %0d", trace[n].cycles, n - origin));
      end
    end
    last_entry = trace[end_edge+3];
    if (last_entry.cycles != end_edge - origin)
      error($sformatf("CYCLES %0d, expected %0d", last_entry.cycles, end_edge - origin));
    if (!last_entry.done || last_entry.pass || last_entry.aborted != !natural || !last_entry.ate_status)
      error($sformatf(
            "STATUS DONE %0b PASS %0b ABORTED %0b ATE %0b",
            last_entry.done,
            last_entry.pass,
            last_entry.aborted,
            last_entry.ate_status
            ));
    if (!last_entry.comp_status.ended || last_entry.comp_status.entered ||
        last_entry.comp_status.requested || last_entry.comp_status.overrun != want_overrun)
      error($sformatf("COMP_STATUS %h after the end", last_entry.comp_status));
    if (last_entry.err_code != want_err)
      error($sformatf("ERR %0d, expected %0d", last_entry.err_code, want_err));
    if (want_err == ERR_WATCHDOG) begin
      bit inf_seen;
      inf_seen = 0;
      for (int n = q; n <= end_edge; n++) if (trace[n].ev_fault_inf) inf_seen = 1;
      if (!inf_seen) error("no FAULT.INF from the ate watchdog");
    end
  endtask

  task automatic ate_config();
    random_config(2, 32, 8);
    ctrl_if.cfg.qch.reset_hold = 8'($urandom_range(1, 24));
    framer_shift_min = $urandom_range(4, 20);
    framer_shift_max = framer_shift_min + $urandom_range(0, 30);
    framer_start_delay = $urandom_range(1, 20);
    framer_ack_limit = 200;
    mux_delay_min = $urandom_range(1, 6);
    mux_delay_max = mux_delay_min + $urandom_range(0, 10);
    mux_hang = 0;
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned start;
    start = cycle;
    while (ctrl_if.status.busy && cycle < start + limit) tick();
    if (ctrl_if.status.busy) error("ate session still busy");
    repeat (4) tick();
  endtask

  // waits for the session to end and checks the framer's normal end against the trace
  task automatic finish_ate(input int unsigned q);
    int done_edge;
    wait_idle(5000);
    done_edge = -1;
    for (int m = q; m < trace.size(); m++) begin
      if (trace[m].ate_done) begin
        done_edge = m;
        break;
      end
    end
    if (done_edge < 0) error("framer never done");
    else check_ate(q, done_edge, 1, ERR_NONE, 0);
  endtask

  // accepted sessions that end after the final unload, each followed by an lbist session
  task automatic test_ate_session();
    for (int n = 0; n < 4; n++) begin
      comp_cfg_t request;
      int unsigned q;
      ate_config();
      request = random_ate_cfg();
      wait_ready();
      ate_update(request);
      q = ate_edge;
      finish_ate(q);
      if (!ctrl_if.comp_status.running) error("COMP_STATUS.RUNNING not set");
      test_session(1, 2, 32, 8, 0);
    end
  endtask

  // every end through the abort path, at random points of the session
  task automatic drive_test_ate_end(input int kind);
    for (int n = 0; n < 6; n++) begin
      comp_cfg_t request;
      int unsigned q;
      int cause;
      int origin;
      bit overrun;
      bit natural;
      logic [3:0] want_err;
      ate_config();
      request = random_ate_cfg();
      request.patterns = 16'($urandom_range(2, 6));
      overrun = 0;
      want_err = ERR_NONE;
      if (kind == 2) framer_ack_limit = $urandom_range(1, 30);
      if (kind == 3) ctrl_if.cfg.qch.wake_abort = 1;
      if (kind == 6) mux_hang = 1;
      if (kind == 7) framer_ack_limit = 400;
      wait_ready();
      ate_update(request);
      q = ate_edge;
      cause = -1;
      case (kind)
        0, 1, 4, 5: begin
          repeat ($urandom_range(0, 300)) tick();
          if (kind == 0) begin
            command(CMD_ABORT, 0);
            cause = command_edge;
          end else if (kind == 1) begin
            comp_cfg_t stop;
            stop = request;
            stop.stop = 1;
            stop.start = $urandom_range(1);
            ate_update(stop);
            cause = ate_edge;
          end else begin
            cause = cycle;
            if (kind == 4) ate_if.tst_reset = 1;
            else ctrl_if.jtag_reset = 1;
          end
        end
        3: begin
          while (qaccept_n && cycle < q + 1000) tick();
          repeat ($urandom_range(0, 300)) tick();
          qactive = 1;
        end
        7: begin
          while (!ate_if.entered && cycle < q + 1000) tick();
          mux_hang = 1;
        end
        default: ;
      endcase
      wait_idle(5000);
      ate_if.tst_reset = 0;
      ctrl_if.jtag_reset = 0;
      qactive = 0;
      mux_hang = 0;
      origin = first_edge_after(q, trace.size(), 0);
      if (kind == 2) begin
        cause = trace.size();
        for (int m = q; m < trace.size(); m++) begin
          if (trace[m].ate_overrun) begin
            cause = m;
            overrun = 1;
            break;
          end
        end
      end
      if (kind == 3) begin
        int k;
        k = first_edge_after(q, trace.size(), 3);
        cause = (k + 1 > origin + 2) ? k + 1 : origin + 2;
      end
      if (kind == 6) begin
        cause = origin + 3 + 256;
        want_err = ERR_WATCHDOG;
      end
      if (kind == 7) begin
        cause = first_capture_after(q) + 256;
        want_err = ERR_WATCHDOG;
      end
      if (cause < 0) begin
        error("bench: no end cause");
        continue;
      end
      // an end after the framer's own end changes nothing
      natural = 0;
      for (int m = q; m < cause && m < trace.size(); m++) begin
        if (trace[m].ate_done) begin
          cause = m;
          natural = 1;
          want_err = ERR_NONE;
          break;
        end
      end
      if (verbose) $display("ate end kind %0d, cause at %0d", kind, cause - origin);
      check_ate(q, cause, natural, want_err, overrun);
    end
  endtask

  // refused start requests change nothing but REFUSED and K_SMALL
  task automatic expect_ate_refusal(input string name, input comp_cfg_t request,
                                    input bit k_small);
    trace_t earlier;
    int unsigned from;
    earlier = trace[trace.size()-1];
    from = trace.size();
    ate_update(request);
    repeat (4) tick();
    if (!ctrl_if.comp_status.refused) error($sformatf("%s: REFUSED not set", name));
    if (ctrl_if.comp_status.k_small != k_small)
      error($sformatf("%s: K_SMALL %0b", name, ctrl_if.comp_status.k_small));
    for (int m = from; m < trace.size(); m++) begin
      if (trace[m].ate_ended || trace[m].diag_clear)
        error($sformatf("%s: ended or diag clear for a refusal", name));
      if (trace[m].qreq_n != earlier.qreq_n || trace[m].busy != earlier.busy ||
          trace[m].ate_status != earlier.ate_status || trace[m].comp_status.requested)
        error($sformatf("%s: session state changed", name));
    end
  endtask

  task automatic test_ate_refuse();
    comp_cfg_t request;
    int unsigned k_min;
    bit refused;
    ate_config();
    wait_ready();
    k_min = k_min_of(ctrl_if.cfg.capture);
    if (ctrl_if.comp_status.k_min != 8'(k_min))
      error($sformatf("K_MIN %0d, expected %0d", ctrl_if.comp_status.k_min, k_min));

    // fields
    request = random_ate_cfg();
    request.chain_len = 0;
    expect_ate_refusal("CHAIN_LEN 0", request, 0);
    request = random_ate_cfg();
    request.chain_len = 151;
    expect_ate_refusal("CHAIN_LEN 151", request, 0);
    request = random_ate_cfg();
    request.patterns = 0;
    expect_ate_refusal("PATTERNS 0", request, 0);
    request = random_ate_cfg();
    request.k = 6'(k_min - 1);
    expect_ate_refusal("K below K_MIN", request, 1);
    request.k = 0;
    expect_ate_refusal("K 0", request, 1);

    // the boundary values are accepted, then cancelled
    request = random_ate_cfg();
    request.k = 6'(k_min);
    request.chain_len = 150;
    request.patterns = 1;
    device_silent = 1;
    ate_update(request);
    tick();
    if (!ctrl_if.status.busy || ctrl_if.comp_status.refused || ctrl_if.comp_status.k_small ||
        !ctrl_if.comp_status.requested)
      error("K = K_MIN, CHAIN_LEN 150 and PATTERNS 1 not accepted");
    command(CMD_ABORT, 0);
    device_silent = 0;
    wait_idle(2000);

    // state
    request = random_ate_cfg();
    request.k = 6'(k_min - 1);
    force_pending = 1;
    repeat (2) tick();
    expect_ate_refusal("DIAG_PENDING", request, 1);
    request = random_ate_cfg();
    expect_ate_refusal("DIAG_PENDING", request, 0);
    force_pending = 0;
    stub_otp_open = 1;
    repeat (2) tick();
    expect_ate_refusal("OTP transfer open", request, 0);
    stub_otp_open = 0;
    repeat (2) tick();
    stub_latency = 300;
    command(CMD_RUN_SLICE, 2);
    if (command_refused) error("RUN_SLICE refused");
    repeat (3) tick();
    expect_ate_refusal("LBIST session running", request, 0);
    command(CMD_ABORT, 0);
    wait_idle(2000);
    stub_latency = 20;
    reset_block(3);
    expect_ate_refusal("reset lockout", request, 0);
    wait_ready();

    // a start request racing a RUN in its check
    command(CMD_RUN_SLICE, 1);
    if (command_refused) error("RUN_SLICE refused");
    repeat (2) tick();
    command(CMD_ABORT, 0);
    wait_idle(2000);

    // STOP while idle and an update without START do nothing
    begin
      int unsigned from;
      from = trace.size();
      request = random_ate_cfg();
      request.stop = 1;
      ate_update(request);
      request.stop = 0;
      request.start = 0;
      ate_update(request);
      repeat (4) tick();
      for (int m = from; m < trace.size(); m++)
      if (trace[m].busy || !trace[m].qreq_n)
        error("STOP while idle or an update without START had an effect");
    end

    // an accepted request clears REFUSED and K_SMALL, and a refused one keeps ENDED
    request = random_ate_cfg();
    request.k = 6'(k_min - 1);
    expect_ate_refusal("K below K_MIN", request, 1);
    request = random_ate_cfg();
    ate_update(request);
    tick();
    if (ctrl_if.comp_status.refused || ctrl_if.comp_status.k_small || ctrl_if.comp_status.ended)
      error("accepted request left REFUSED, K_SMALL or ENDED set");
    wait_idle(5000);
    request.k = 6'(k_min - 1);
    expect_ate_refusal("K below K_MIN after a session", request, 1);
    if (!ctrl_if.comp_status.ended) error("refusal cleared ENDED");

    // ordinary commands still work
    run_session(CMD_RUN_SLICE, 4, -1, refused);
    if (refused) error("RUN_SLICE refused after the refusals");
    else check_session(cycle);
  endtask

  // quiesce outcomes of an ate session
  task automatic test_ate_quiesce();
    comp_cfg_t request;
    int unsigned from;
    for (int n = 0; n < 3; n++) begin
      // cancelled before the accept
      ate_config();
      request = random_ate_cfg();
      wait_ready();
      device_silent = 1;
      ate_update(request);
      repeat ($urandom_range(2, 20)) tick();
      command(CMD_ABORT, 0);
      device_silent = 0;
      wait_idle(2000);
      check_ate(ate_edge, command_edge, 0, ERR_NONE, 0);

      // denied on every retry
      ate_config();
      ctrl_if.cfg.qch.retries = 4'($urandom_range(0, 3));
      deny_count = ctrl_if.cfg.qch.retries + 1;
      request = random_ate_cfg();
      wait_ready();
      from = trace.size();
      ate_update(request);
      wait_idle(4000);
      deny_count = 0;
      if (ctrl_if.err.code != ERR_DENIED) error($sformatf("ERR %0d after the denials", ctrl_if.err.code));
      if (ctrl_if.predict != 0 || ctrl_if.cycles != 0) error("PREDICT or CYCLES not 0 after a denial");
      if (!ctrl_if.comp_status.ended || !ctrl_if.status.aborted)
        error("denied ate session without ENDED or ABORTED");
      begin
        int end_count;
        end_count = 0;
        for (int m = from; m < trace.size(); m++) begin
          if (trace[m].ate_ended) begin
            end_count++;
            if (!trace[m].ev_done) error("ended without ev_done");
          end
          if (trace[m].ev_fault_inf) error("FAULT.INF from a denied ate session");
        end
        if (end_count != 1) error($sformatf("%0d ended strobes after the denials", end_count));
      end
    end
  endtask

  // launch-on-shift

  // window timing and PREDICT at the corners of CHAIN_LEN and PATS, then a short KEYON
  task automatic test_los_windows();
    int unsigned lengths[2] = '{1, 150};
    int unsigned counts[2] = '{16, 1024};
    for (int n = 0; n < 5; n++) begin
      bit refused;
      random_config(1, 16, 1);
      ctrl_if.cfg.capture.launch = 1;
      ctrl_if.cfg.capture.stagger = 0;
      if (n < 4) begin
        ctrl_if.cfg.session.mode = MODE_SLICE;
        ctrl_if.cfg.session.chain_len = LEN_W'(lengths[n%2]);
        ctrl_if.cfg.session.pats = PATS_W'(counts[n/2]);
      end else begin
        ctrl_if.cfg.session.mode = MODE_KEYON;
        ctrl_if.cfg.session.slices = 3;
        ctrl_if.cfg.session.chain_len = 1;
        ctrl_if.cfg.session.pats = 16;
      end
      plan.otp_slice_position = -1;
      wait_ready();
      run_session(CMD_RUN, 6, -1, refused);
      if (refused) begin
        error("launch-on-shift configuration refused");
        continue;
      end
      $display("LOS C %0d P %0d slices %0d mask %b: PREDICT %0d, expected %0d",
               ctrl_if.cfg.session.chain_len, ctrl_if.cfg.session.pats, plan.slices.size(),
               ctrl_if.cfg.capture.group_mask, trace[plan.run_edge+1].predict,
               predict_of(plan.slices.size()));
      check_session(cycle);
    end
  endtask

  // an abort whose x0 is each edge from a-2 to a+4 of a window, a its launch edge
  task automatic test_los_abort_edges();
    for (int n = 0; n < 42; n++) begin
      int unsigned issue;
      int unsigned latency;
      int unsigned pats;
      int unsigned length;
      int unsigned w;
      int origin;
      int launch;
      int x0_aim;
      int x0_seen;
      logic [NUM_GROUPS-1:0] want_pulse;
      random_config(1, 32, 8);
      ctrl_if.cfg.session.mode = MODE_SLICE;
      ctrl_if.cfg.capture.launch = 1;
      ctrl_if.cfg.capture.stagger = 0;
      if (n < 21) ctrl_if.cfg.session.chain_len = 1;
      else ctrl_if.cfg.session.chain_len = LEN_W'($urandom_range(2, 8));
      pats = ctrl_if.cfg.session.pats;
      length = ctrl_if.cfg.session.chain_len;
      case ((n / 7) % 3)
        0: w = 0;
        1: w = $urandom_range(1, pats - 2);
        default: w = pats - 1;
      endcase
      launch = 5 + w * (length + 3) + length;
      x0_aim = launch + (n % 7) - 2;
      plan.otp_slice_position = -1;
      issue = cycle;
      command(CMD_ABORT, 0);
      latency = command_edge - issue;
      wait_ready();
      plan.slices = {2};
      plan.abort_edge = -1;
      plan.keyon = 0;
      command(CMD_RUN_SLICE, 2);
      plan.run_edge = command_edge;
      while (qaccept_n) tick();
      origin = cycle;
      while (cycle + latency < origin + x0_aim - 2) tick();
      command(CMD_ABORT, 0);
      plan.abort_edge = command_edge;
      while (ctrl_if.status.busy) tick();
      repeat (4) tick();
      origin = first_edge_after(plan.run_edge, trace.size(), 0);
      x0_seen = plan.abort_edge - origin + 2;
      if (verbose)
        $display("LOS abort: C %0d P %0d window %0d launch %0d x0 %0d (aimed at %0d)", length,
                 pats, w, launch, x0_seen, x0_aim);
      if (x0_seen != x0_aim) begin
        error($sformatf("bench: abort with x0 %0d, aimed at %0d", x0_seen, x0_aim));
        continue;
      end
      check_session(cycle);

      // the capture request and pulse only when x0 comes after the launch edge, dom_se low from x0
      if (trace[origin+launch].capture != (x0_seen > launch))
        error($sformatf("x0 - a = %0d: capture request %0b at the launch edge", x0_seen - launch,
                        trace[origin+launch].capture));
      if (x0_seen == launch - 2) want_pulse = '1;
      else if (x0_seen > launch) want_pulse = ~ctrl_if.cfg.capture.group_mask;
      else want_pulse = '0;
      if (trace[origin+launch+1].pulse != want_pulse)
        error($sformatf("x0 - a = %0d: pulses %b at a+1, expected %b", x0_seen - launch,
                        trace[origin+launch+1].pulse, want_pulse));
      for (int r = x0_seen + 1; r <= x0_seen + 3; r++)
      if (trace[origin+r].dom_se)
        error($sformatf("x0 - a = %0d: dom_se high after edge x0+%0d", x0_seen - launch, r - x0_seen - 1));
      if (!trace[origin+x0_seen+2].dom_rst_n || trace[origin+x0_seen+3].dom_rst_n)
        error($sformatf("x0 - a = %0d: dom_rst_n not cleared at x0+2", x0_seen - launch));
    end
  endtask

  // LAUNCH with STAGGER is refused with ERR = CFG, and the budgets use W = 3
  task automatic test_los_refuse();
    int unsigned budget;
    wait_ready();

    default_config();
    ctrl_if.cfg.capture.launch  = 1;
    ctrl_if.cfg.capture.stagger = 1;
    expect_refusal("LAUNCH with STAGGER at reset values", 1);
    for (int n = 0; n < 4; n++) begin
      default_config();
      ctrl_if.cfg.capture = random_capture();
      ctrl_if.cfg.capture.launch = 1;
      ctrl_if.cfg.capture.stagger = 1;
      expect_refusal($sformatf("LAUNCH with STAGGER, capture %h", ctrl_if.cfg.capture), 1);
    end
    default_config();
    ctrl_if.cfg.capture.launch = 1;
    expect_accept("LAUNCH alone");

    // the PULSES fields and the mask are checked whatever LAUNCH holds
    for (int g = 0; g < NUM_GROUPS; g++) begin
      default_config();
      ctrl_if.cfg.capture.launch = 1;
      ctrl_if.cfg.capture.pulses[g] = 0;
      expect_refusal($sformatf("LAUNCH with PULSES%0d 0", g), 1);
      default_config();
      ctrl_if.cfg.capture.launch = 1;
      ctrl_if.cfg.capture.pulses[g] = 5;
      expect_refusal($sformatf("LAUNCH with PULSES%0d 5", g), 1);
    end
    default_config();
    ctrl_if.cfg.capture.launch = 1;
    ctrl_if.cfg.capture.group_mask = 4'hF;
    expect_refusal("LAUNCH with GROUP_MASK F", 1);
    default_config();
    ctrl_if.cfg.capture.launch = 1;
    ctrl_if.cfg.capture.group_mask = 4'hE;
    ctrl_if.cfg.capture.pulses = {4'd4, 4'd4, 4'd4, 4'd1};
    expect_accept("LAUNCH with GROUP_MASK E");

    // prefetch budget: the boundary of a LOS slice lies where a LOC slice is still long enough
    default_config();
    ctrl_if.cfg.capture.launch = 1;
    ctrl_if.cfg.session.mode = MODE_KEYON;
    ctrl_if.cfg.session.slices = 3;
    ctrl_if.cfg.session.pats = 16;
    ctrl_if.cfg.otp.retries = 0;
    ctrl_if.cfg.otp.pready_timeout = 8'd40;
    budget = prefetch_budget();
    for (int unsigned c = 1; c <= 150; c++) begin
      ctrl_if.cfg.session.chain_len = LEN_W'(c);
      if (slice_length() >= budget) begin
        expect_accept($sformatf("LOS slice %0d at or above budget %0d", slice_length(), budget));
        ctrl_if.cfg.session.chain_len = LEN_W'(c - 1);
        ctrl_if.cfg.capture.launch = 0;
        if (slice_length() < budget) error("bench: LOC slice below the budget");
        ctrl_if.cfg.capture.launch = 1;
        expect_refusal($sformatf("LOS slice %0d below budget %0d", slice_length(), budget), 1);
        break;
      end
    end

    // diagnostic interval 16 x (C + 3)
    default_config();
    ctrl_if.cfg.capture.launch = 1;
    ctrl_if.cfg.diag_enable = 1;
    ctrl_if.cfg.otp.retries = 0;
    ctrl_if.cfg.otp.pready_timeout = 8'd40;
    budget = interval_budget();
    for (int unsigned c = 1; c <= 150; c++) begin
      ctrl_if.cfg.session.chain_len = LEN_W'(c);
      if (16 * (c + window_of(ctrl_if.cfg.capture)) >= budget) begin
        expect_accept($sformatf("LOS interval of C %0d at or above budget %0d", c, budget));
        ctrl_if.cfg.session.chain_len = LEN_W'(c - 1);
        if (16 * (c - 1 + loc_train(ctrl_if.cfg.capture) + 4) < budget)
          error("bench: LOC interval below the budget");
        expect_refusal($sformatf("LOS interval of C %0d below budget %0d", c - 1, budget), 1);
        break;
      end
    end

    // a refusal while busy sets no error
    default_config();
    stub_latency = 300;
    command(CMD_RUN, 0);
    if (command_refused) error("RUN refused");
    repeat (5) tick();
    ctrl_if.cfg.capture.launch  = 1;
    ctrl_if.cfg.capture.stagger = 1;
    expect_refusal("LAUNCH with STAGGER while busy", 0);
    ctrl_if.cfg.capture = CFG_CAPTURE_RESET;
    command(CMD_ABORT, 0);
    while (ctrl_if.status.busy) tick();
    stub_latency = 20;
  endtask

  // an ate start with LAUNCH set is refused, and K_MIN stays that of the LOC train
  task automatic test_los_ate_refuse();
    comp_cfg_t request;
    int unsigned k_min;
    int unsigned q;
    for (int n = 0; n < 8; n++) begin
      ctrl_if.cfg.capture = random_capture();
      ctrl_if.cfg.capture.launch = 1;
      tick();
      k_min = k_min_of(ctrl_if.cfg.capture);
      if (ctrl_if.comp_status.k_min != 8'(k_min))
        error($sformatf("K_MIN %0d with LAUNCH set, capture %h, expected %0d",
                        ctrl_if.comp_status.k_min, ctrl_if.cfg.capture, k_min));
    end

    ate_config();
    ctrl_if.cfg.capture.launch = 1;
    wait_ready();
    k_min = k_min_of(ctrl_if.cfg.capture);
    request = random_ate_cfg();
    expect_ate_refusal("LAUNCH", request, 0);
    request.k = 6'(k_min);
    expect_ate_refusal("LAUNCH at K_MIN", request, 0);
    request.k = 6'(k_min - 1);
    expect_ate_refusal("LAUNCH below K_MIN", request, 1);
    request.k = 63;
    expect_ate_refusal("LAUNCH at K 63", request, 0);
    if (ctrl_if.comp_status.k_min != 8'(k_min))
      error($sformatf("K_MIN %0d after the refusals, expected %0d", ctrl_if.comp_status.k_min,
                      k_min));

    // the same request runs once LAUNCH is cleared
    ctrl_if.cfg.capture.launch = 0;
    request.k = 6'(k_min);
    ate_update(request);
    q = ate_edge;
    tick();
    if (!ctrl_if.status.busy || ctrl_if.comp_status.refused || ctrl_if.comp_status.k_small)
      error("request not accepted with LAUNCH cleared");
    finish_ate(q);
  endtask

  // LAUNCH with a falling-phase group is refused with ERR = CFG, PHASE alone or with STAGGER is not
  task automatic test_phase_refuse();
    wait_ready();
    for (int phase = 1; phase < 16; phase++) begin
      default_config();
      ctrl_if.cfg.capture.launch = 1;
      ctrl_if.cfg.shift.phase = 4'(phase);
      expect_refusal($sformatf("LAUNCH with PHASE %0h", phase), 1);
    end
    default_config();
    ctrl_if.cfg.capture.launch = 1;
    expect_accept("LAUNCH with PHASE 0");
    for (int n = 0; n < 4; n++) begin
      default_config();
      ctrl_if.cfg.capture = random_capture();
      ctrl_if.cfg.capture.stagger = n[0];
      ctrl_if.cfg.shift.phase = n == 0 ? 4'hF : 4'($urandom_range(1, 15));
      expect_accept($sformatf("PHASE %h, capture %h", ctrl_if.cfg.shift.phase, ctrl_if.cfg.capture));
    end

    // a refusal while busy sets no error
    default_config();
    stub_latency = 300;
    command(CMD_RUN, 0);
    if (command_refused) error("RUN refused");
    repeat (5) tick();
    ctrl_if.cfg.capture.launch = 1;
    ctrl_if.cfg.shift.phase = 4'h5;
    expect_refusal("LAUNCH with PHASE 5 while busy", 0);
    default_config();
    command(CMD_ABORT, 0);
    while (ctrl_if.status.busy) tick();
    stub_latency = 20;
  endtask

  // an ate start with a falling-phase group is refused, K_SMALL from K alone, and the same request
  // runs once PHASE is 0
  task automatic test_phase_ate_refuse();
    comp_cfg_t request;
    int unsigned k_min;
    int unsigned q;
    ate_config();
    wait_ready();
    k_min = k_min_of(ctrl_if.cfg.capture);
    request = random_ate_cfg();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ctrl_if.cfg.shift.phase = 4'(1 << g);
      expect_ate_refusal($sformatf("PHASE %h", ctrl_if.cfg.shift.phase), request, 0);
    end
    ctrl_if.cfg.shift.phase = 4'hF;
    request.k = 6'(k_min);
    expect_ate_refusal("PHASE F at K_MIN", request, 0);
    request.k = 6'(k_min - 1);
    expect_ate_refusal("PHASE F below K_MIN", request, 1);
    request.k = 63;
    expect_ate_refusal("PHASE F at K 63", request, 0);

    ctrl_if.cfg.shift.phase = 4'h0;
    request.k = 6'(k_min);
    ate_update(request);
    q = ate_edge;
    tick();
    if (!ctrl_if.status.busy || ctrl_if.comp_status.refused || ctrl_if.comp_status.k_small)
      error("request not accepted with PHASE 0");
    finish_ate(q);
  endtask

  // LOS and LOC sessions in turn, with an ate session between two of them
  task automatic test_los_loc_switch();
    for (int n = 0; n < 6; n++) begin
      bit refused;
      random_config(2, 32, 10);
      ctrl_if.cfg.capture.launch = (n % 2) == 0;
      if (ctrl_if.cfg.capture.launch) ctrl_if.cfg.capture.stagger = 0;
      plan.otp_slice_position = -1;
      wait_ready();
      run_session($urandom_range(1) ? CMD_RUN : CMD_RUN_SLICE, $urandom_range(MAX_SLICES - 1), -1,
                  refused);
      if (refused) error("valid configuration refused");
      else check_session(cycle);
      if (n == 2) begin
        comp_cfg_t request;
        int unsigned q;
        ate_config();
        request = random_ate_cfg();
        wait_ready();
        ate_update(request);
        q = ate_edge;
        finish_ate(q);
      end
    end
  endtask

  // trace dump for debugging, +dump=first:last
  // memory bist: strobes seen by the engine side
  int unsigned mbist_starts;
  bit mbist_start_keyon;
  bit mbist_start_clear;
  logic [SLICE_W-1:0] mbist_start_segment;
  int unsigned mbist_slice_loads;
  int unsigned fault_det_count;
  int unsigned slice_fail_count;
  int last_slice_fail;

  always @(posedge clk) begin
    if (rst) begin
      mbist_starts = 0;
      mbist_slice_loads = 0;
    end else begin
      if (mbist_if.start) begin
        mbist_starts++;
        mbist_start_keyon = mbist_if.keyon;
        mbist_start_clear = mbist_if.clear;
        mbist_start_segment = mbist_if.segment;
      end
      if (mbist_if.slice_load) mbist_slice_loads++;
      if (ctrl_if.ev_fault_det) fault_det_count++;
      if (diag_if.slice_fail) begin
        slice_fail_count++;
        last_slice_fail = diag_if.fail_slice;
      end
    end
  end

  // configuration checks, STATUS.MBIST_SEGS and the segment index against the reference model's
  // cases in mbist_cases.txt
  task automatic test_mbist_cfg();
    int fd;
    string line;
    logic [31:0] v[23];
    int unsigned cases;
    int unsigned refusals;
    cmd_op_e op;
    wait_ready();
    fd = $fopen("dv/unit/seq/mbist_cases.txt", "r");
    if (fd == 0) begin
      error("cannot open dv/unit/seq/mbist_cases.txt");
      return;
    end
    cases = 0;
    refusals = 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                  v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11], v[12],
                  v[13], v[14], v[15], v[16], v[17], v[18], v[19], v[20], v[21], v[22]) != 23) begin
        error($sformatf("unparsed case line: %s", line));
        continue;
      end
      cases++;
      op = cmd_op_e'(v[0][3:0]);
      default_config();
      ctrl_if.cfg.session.mode = v[2][1:0];
      ctrl_if.cfg.session.slices = SLICES_W'(v[3]);
      ctrl_if.cfg.session.pats = PATS_W'(v[4]);
      ctrl_if.cfg.session.chain_len = LEN_W'(v[5]);
      ctrl_if.cfg.mbist.cfg = cfg_mbist_t'(v[6]);
      for (int m = 0; m < MB_MEMORIES; m++) ctrl_if.cfg.mbist.mem[m] = mbist_mem_t'(v[7+m]);
      ctrl_if.cfg.mbist.march = mbist_march_t'(v[11]);
      for (int k = 0; k < MB_ELEMENTS; k++) ctrl_if.cfg.mbist.elem[k] = mbist_elem_t'(v[12+k]);
      // STATUS.MBIST_SEGS is registered once
      tick();
      if (ctrl_if.mbist_segs != 6'(v[21]))
        error($sformatf("case %0d: MBIST_SEGS %0d, model %0d", cases, ctrl_if.mbist_segs, v[21]));
      command(CMD_CLEAR, 0);
      mbist_starts = 0;
      stub_latency = 200;
      command(op, int'(v[1]));
      if (command_refused != v[20][0]) begin
        error($sformatf("case %0d: %s %s, model %s: %s", cases, op.name(),
                        command_refused ? "refused" : "accepted", v[20][0] ? "refused" : "accepted",
                        line));
      end
      if (command_refused) begin
        refusals++;
        tick();
        if (ctrl_if.err.code != ERR_CFG) error($sformatf("case %0d: ERR %0d", cases, ctrl_if.err.code));
        if (mbist_starts != 0) error($sformatf("case %0d: refused command started the engine", cases));
      end else begin
        tick();
        if (mbist_starts != 1) error($sformatf("case %0d: %0d engine starts", cases, mbist_starts));
        if (!mbist_start_clear) error($sformatf("case %0d: start without clear", cases));
        if (mbist_start_keyon != ((op == CMD_RUN) && (v[2][1:0] == MODE_KEYON)))
          error($sformatf("case %0d: keyon %0b", cases, mbist_start_keyon));
        if (ctrl_if.cfg.mbist.cfg.enable != '0 && !mbist_start_keyon
            && mbist_start_segment != SLICE_W'(v[22]))
          error($sformatf("case %0d: segment %0d, model %0d", cases, mbist_start_segment, v[22]));
        repeat (2) tick();
        command(CMD_ABORT, 0);
        while (ctrl_if.status.busy) tick();
      end
      stub_latency = 20;
      repeat (2) tick();
    end
    $fclose(fd);
    if (cases < 100) error($sformatf("only %0d cases read", cases));
    $display("%0d memory bist configuration cases, %0d refused", cases, refusals);
  endtask

  // Failing compares reported by a stub engine in a KEYON session.
  // mode 0: memory fail, no stop
  // mode 1: memory fail with CFG_MBIST.STOP_ON_FAIL
  // mode 2: as 1, the fail reported at the last boundary cycle before the load
  // mode 3: memory fail with CFG_SESSION.STOP_ON_FAIL only
  // mode 4: memory fail and a logic mismatch in another slice, CFG_DIAG.ENABLE set
  // mode 5: no fail
  task automatic drive_test_mbist_fail(input int mode);
    int unsigned slices;
    int position;
    int logic_position;
    bit stop;
    int unsigned expected_end;
    int unsigned run_cycle;
    int unsigned inject_cycle;
    int unsigned fault_before;
    int unsigned diag_before;
    bit predict_ok;
    default_config();
    ctrl_if.cfg.session.mode = MODE_KEYON;
    slices = $urandom_range(2, 6);
    ctrl_if.cfg.session.slices = SLICES_W'(slices);
    ctrl_if.cfg.session.pats = PATS_W'(16 * $urandom_range(1, 3));
    ctrl_if.cfg.session.chain_len = LEN_W'($urandom_range(2, 12));
    ctrl_if.cfg.qch.reset_hold = 8'($urandom_range(1, 24));
    ctrl_if.cfg.session.stop_on_fail = mode == 3;
    ctrl_if.cfg.diag_enable = mode == 4;
    ctrl_if.cfg.mbist.cfg = CFG_MBIST_RESET;
    ctrl_if.cfg.mbist.cfg.enable = 4'b0001;
    ctrl_if.cfg.mbist.cfg.seg_words = 13'd4;
    ctrl_if.cfg.mbist.cfg.stop_on_fail = (mode == 1) || (mode == 2);
    ctrl_if.cfg.mbist.mem = {MB_MEMORIES{MBIST_MEM_RESET}};
    ctrl_if.cfg.mbist.mem[0].words = 13'd4;
    ctrl_if.cfg.mbist.march = MBIST_MARCH_RESET;
    for (int k = 0; k < MB_ELEMENTS; k++) ctrl_if.cfg.mbist.elem[k] = mbist_elem_t'(MBIST_ELEM_RESET[k]);
    for (int s = 0; s < MAX_SLICES; s++) plan_fail[s] = 0;
    position = $urandom_range(slices - 1);
    logic_position = -1;
    if (mode == 4) begin
      do logic_position = $urandom_range(slices - 1); while (logic_position == position);
      plan_fail[logic_position] = 1;
    end
    stop = (mode == 1 || mode == 2) && (position < int'(slices) - 1);
    expected_end = predict_of(stop ? position + 1 : slices);

    wait_ready();
    command(CMD_CLEAR, 0);
    mbist_slice_loads = 0;
    fault_before = fault_det_count;
    diag_before = slice_fail_count;
    command(CMD_RUN, 0);
    run_cycle = cycle;
    if (command_refused) begin
      error($sformatf("mode %0d: RUN refused", mode));
      return;
    end
    if (ctrl_if.predict != predict_of(slices)) error($sformatf("mode %0d: PREDICT %0d", mode, ctrl_if.predict));

    // the stub engine reports one failing compare in slice position
    inject_cycle = 0;
    if (mode != 5) begin
      while (mbist_slice_loads < position + 1 && ctrl_if.status.busy) tick();
      if (mode == 2) begin
        while (!misr_if.slice_last) tick();
        repeat (3) tick();
      end else begin
        repeat ($urandom_range(1, slice_length() - 4)) tick();
      end
      mbist_if.fail = 1;
      mbist_if.fail_slice = SLICE_W'(position);
      mbist_if.stop_request = ctrl_if.cfg.mbist.cfg.stop_on_fail;
      inject_cycle = cycle;
      #1;
      if (!ctrl_if.ev_fault_det) error($sformatf("mode %0d: no FAULT.DET event with the failing compare", mode));
      tick();
      mbist_if.fail = 0;
      mbist_if.stop_request = 0;
    end

    // PREDICT is rewritten before x0
    predict_ok = 1;
    while (!occ_if.stop && ctrl_if.status.busy) tick();
    if (ctrl_if.predict != expected_end) predict_ok = 0;
    while (!ctrl_if.ev_done && ctrl_if.status.busy) tick();
    tick();
    if (!predict_ok) error($sformatf("mode %0d: PREDICT not %0d at x0", mode, expected_end));
    if (ctrl_if.cycles != expected_end || ctrl_if.predict != expected_end)
      error($sformatf("mode %0d slices %0d position %0d: CYCLES %0d PREDICT %0d, expected %0d", mode,
                      slices, position, ctrl_if.cycles, ctrl_if.predict, expected_end));
    if (mbist_slice_loads != (stop ? position + 1 : slices))
      error($sformatf("mode %0d: %0d slices loaded", mode, mbist_slice_loads));
    if (mode == 5) begin
      if (!ctrl_if.status.pass || ctrl_if.status.fail || ctrl_if.fail_map != '0)
        error("mode 5: a passing session did not pass");
    end else begin
      if (ctrl_if.status.pass) error($sformatf("mode %0d: PASS with a failing compare", mode));
      if (!ctrl_if.status.fail) error($sformatf("mode %0d: FAIL clear", mode));
      if (ctrl_if.fail_map != ((MAX_SLICES'(1) << position)
          | (logic_position >= 0 ? MAX_SLICES'(1) << logic_position : '0)))
        error($sformatf("mode %0d: FAIL_MAP %h, position %0d", mode, ctrl_if.fail_map, position));
      if (fault_det_count == fault_before) error($sformatf("mode %0d: FAULT.DET never set", mode));
    end
    if (ctrl_if.status.aborted || ctrl_if.err.code != ERR_NONE)
      error($sformatf("mode %0d: ABORTED %0b ERR %0d", mode, ctrl_if.status.aborted, ctrl_if.err.code));
    // only a logic mismatch schedules the rerun, and the rerun starts no memory test
    if (slice_fail_count - diag_before != (mode == 4 ? 1 : 0))
      error($sformatf("mode %0d: %0d rerun requests", mode, slice_fail_count - diag_before));
    if (mode == 4) begin
      if (last_slice_fail != logic_position)
        error($sformatf("mode 4: rerun of slice %0d, expected %0d", last_slice_fail, logic_position));
      mbist_starts = 0;
      while ((ctrl_if.status.diag_pending || ctrl_if.status.busy) && cycle - run_cycle < 200000) tick();
      if (ctrl_if.status.diag_pending || ctrl_if.status.busy) error("mode 4: rerun did not end");
      if (mbist_starts != 0) error("mode 4: the rerun started the memory test");
    end
    repeat (4) tick();
  endtask

  int mbist_fail_mode;
  bit mbist_fail_busy = 0;

  task automatic test_mbist_fail(input int mode);
    mbist_fail_mode = mode;
    mbist_fail_busy = 1;
    wait (!mbist_fail_busy);
  endtask

  initial begin
    forever begin
      wait (mbist_fail_busy);
      drive_test_mbist_fail(mbist_fail_mode);
      mbist_fail_busy = 0;
    end
  end

  task automatic dump_trace(input int unsigned first, input int unsigned last);
    for (int unsigned n = first; n <= last && n < trace.size(); n++) begin
      trace_t t;
      t = trace[n];
      $display(
          "%0d: rst %0b cmd %0b%0b%0b busy %0b ready %0b phase %0d qreq_n %0b qaccept_n %0b qdeny %0b err %0d predict %0d cycles %0d fetch %0b consume %0b cancel %0b pulse %b se %0b ctl %0b rst_n %0b ev_done %0b",
          n, t.rst, t.cmd_valid, t.cmd_done, t.cmd_refused, t.busy, t.ready, t.phase, t.qreq_n,
          t.qaccept_n, t.qdeny, t.err_code, t.predict, t.cycles, t.fetch, t.consume, t.cancel,
          t.pulse, t.dom_se, t.test_mode, t.dom_rst_n, t.ev_done);
    end
  endtask

  final begin
    string range;
    int unsigned first;
    int unsigned last;
    if ($value$plusargs("dump=%s", range) && $sscanf(range, "%d:%d", first, last) == 2)
      dump_trace(first, last);
  end

  initial begin
    int unsigned seed;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "session";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    strict_abort_unload = 0;
    force_los = 0;
    force_phase = 0;
    force_tp = 0;
    force_ate_tp = '0;
    void'($urandom(seed));
    for (int s = 0; s < MAX_SLICES; s++) begin
      seed_of[s] = {$urandom, $urandom} | 64'h1;
      mask_of[s] = {$urandom, $urandom, $urandom, $urandom, $urandom};
      golden_of[s] = {$urandom, $urandom};
      // from the values above, so the random stream of every test stays as it was
      tp_en_of[s] = NUM_TP'((seed_of[s] * 64'h9E37_79B9_7F4A_7C15) >> 32);
      obs_mask_of[s] = NUM_TP'((golden_of[s] * 64'hC2B2_AE3D_27D4_EB4F) >> 29);
      plan_record_error[s] = 0;
      plan_record_late[s] = 0;
      plan_fail[s] = 0;
    end
    stub_latency = 20;
    stub_last_ready = 0;
    stream_active = 0;
    stream_latency = 8;
    stream_slice = 0;
    plan_fail_interval = -1;
    plan_late_interval = -1;
    plan_bad_interval = -1;
    stream_primed_at = 0;
    interval_index = 0;
    interval_sig_check_until = 0;
    plan.diag = 0;
    plan.interval_stop = -1;
    stub_otp_open = 0;
    deny_count = 0;
    accept_delay_max = 10;
    release_delay_min = 0;
    release_delay_max = 10;
    device_silent = 0;
    device_enable = 0;
    loaded_slice = 0;
    final_pending = 0;
    expected_mask = '0;
    force_pending = 0;
    model_diag_slice = 0;
    diag_end_count = 0;
    mux_state = MUX_SYS;
    mux_delay_min = 2;
    mux_delay_max = 12;
    mux_hang = 0;
    framer_state = FRAMER_IDLE;
    framer_shift_min = 8;
    framer_shift_max = 40;
    framer_ack_limit = 120;
    framer_start_delay = 10;
    ctrl_if.ate_request = 0;
    ctrl_if.ate_cfg = '0;
    ctrl_if.jtag_reset = 0;
    ate_if.tst_reset = 0;
    ate_if.running = 0;
    ate_if.capture_req = 0;
    ate_if.done = 0;
    ate_if.overrun = 0;
    occ_if.on_sys = 1;
    occ_if.ate_on_tst = 0;
    occ_if.train_busy = 0;
    diag_if.request = 0;
    diag_if.pending = 0;
    diag_if.slice = '0;
    gold_if.int_primed = 0;
    gold_if.rec_ready = 0;
    gold_if.rec_error = 0;
    gold_if.rec_tp_en = '0;
    gold_if.rec_obs_mask = '1;
    gold_if.busy = 0;
    gold_if.otp_open = 0;
    gold_if.err_now = 0;
    gold_if.int_ready = 0;
    gold_if.int_error = 0;
    gold_if.int_sig = '0;
    misr_if.final_done = 0;
    mbist_if.fail = 0;
    mbist_if.fail_slice = '0;
    mbist_if.stop_request = 0;
    mbist_if.done = 0;
    misr_if.final_fail = 0;
    misr_if.interval_done = 0;
    misr_if.interval_fail = 0;
    misr_if.signature = '0;
    ctrl_if.cmd_valid = 0;
    ctrl_if.cmd = '0;
    default_config();
    rst = 1;
    repeat (4) tick();
    rst = 0;
    device_enable = 1;

    case (test_name)
      "session": test_session(6, 3, 48, 12, 0);
      "session_fail": test_session(6, 4, 32, 8, 1);
      "session_long": test_session(2, 2, 256, 40, 0);
      "full_slice": test_full(1, 0);
      "full_keyon": test_full(32, 0);
      "abort": test_abort(10);
      "abort_x0_unload": begin
        strict_abort_unload = 1;
        test_abort(10);
      end
      "abort_phases": test_abort_phases();
      "cfg_refuse": test_cfg_refuse();
      "deny_retry": test_deny(0);
      "deny_exhaust": test_deny(1);
      "entry_timeout": test_entry_timeout(0);
      "entry_timeout_deny": test_entry_timeout(1);
      "exit_timeout": test_exit_timeout();
      "wake_abort": test_wake(1);
      "wake_seen": test_wake(0);
      "otp_error": test_otp_error(0);
      "otp_late": test_otp_error(1);
      "reset": test_reset();
      "reset_one_edge": test_reset_one_edge();
      "diag": test_diag(0);
      "diag_no_fail": test_diag(1);
      "diag_late": test_diag(2);
      "diag_bad": test_diag(3);
      "diag_abort": test_diag(4);
      "ate_session": test_ate_session();
      "ate_refuse": test_ate_refuse();
      "ate_quiesce": test_ate_quiesce();
      "ate_abort": test_ate_end(0);
      "ate_stop": test_ate_end(1);
      "ate_overrun": test_ate_end(2);
      "ate_wake": test_ate_end(3);
      "ate_tst_reset": test_ate_end(4);
      "ate_jtag_reset": test_ate_end(5);
      "ate_watchdog_enter": test_ate_end(6);
      "ate_watchdog_capture": test_ate_end(7);
      "los_windows": test_los_windows();
      "los_full_slice": test_full(1, 1);
      "los_full_keyon": test_full(32, 1);
      "los_abort_edges": begin
        strict_abort_unload = 1;
        test_los_abort_edges();
      end
      "los_refuse": test_los_refuse();
      "los_ate_refuse": test_los_ate_refuse();
      "los_loc_switch": test_los_loc_switch();
      "los_session": begin
        force_los = 1;
        test_session(6, 3, 48, 12, 0);
      end
      "los_session_fail": begin
        force_los = 1;
        test_session(6, 4, 32, 8, 1);
      end
      "los_abort": begin
        force_los = 1;
        strict_abort_unload = 1;
        test_abort(10);
      end
      "los_wake_abort": begin
        force_los = 1;
        test_wake(1);
      end
      "los_otp_late": begin
        force_los = 1;
        test_otp_error(1);
      end
      "los_diag": begin
        force_los = 1;
        test_diag(0);
      end
      "los_diag_late": begin
        force_los = 1;
        test_diag(2);
      end
      "los_diag_abort": begin
        force_los = 1;
        test_diag(4);
      end
      "phase_refuse": test_phase_refuse();
      "phase_ate_refuse": test_phase_ate_refuse();
      "phase_session": begin
        force_phase = 1;
        test_session(6, 3, 48, 12, 0);
      end
      "phase_full_slice": begin
        force_phase = 1;
        test_full(1, 0);
      end
      "tp_budget": test_tp_budget();
      "tp_session": begin
        force_tp = 1;
        test_session(4, 3, 48, 12, 1);
        // check_session takes a failing slice as reported before it applies an abort
        for (int s = 0; s < MAX_SLICES; s++) plan_fail[s] = 0;
        test_abort(6);
        test_ate_end(0);
      end
      "tp_diag": begin
        force_tp = 1;
        test_diag(0);
      end
      "tp_ate_tp": begin
        // ATE_TP set in lbist sessions and ate sessions, with TP_ENABLE set and then clear
        do force_ate_tp = $urandom(); while (force_ate_tp == '0 || force_ate_tp == '1);
        force_tp = 1;
        test_session(3, 3, 32, 8, 0);
        test_abort(4);
        test_ate_end(0);
        force_tp = 0;
        test_session(2, 2, 32, 8, 0);
        test_ate_end(0);
      end
      "mbist_cfg": test_mbist_cfg();
      "mbist_fail": for (int n = 0; n < 12; n++) test_mbist_fail(n % 6);
      default: error($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) tick();
    check_control_order();
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

  initial begin
    int unsigned limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 3000000;
    wait (cycle >= limit);
    $display("[%0d] error: cycle watchdog", cycle);
    $display("FAIL %s (cycle watchdog)", test_name);
    $finish;
  end

endmodule
