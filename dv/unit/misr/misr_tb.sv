`timescale 1ps / 1ps

module misr_tb;
  import wtn_pkg::*;
  import wtn_tables_pkg::*;

  localparam int unsigned HIGH_TIME = 7812;
  localparam int unsigned LOW_TIME = 7813;
  localparam int unsigned MIN_WINDOW = 2 * SE_SETTLE + 1;
  localparam int unsigned MAX_WINDOW = 2 * SE_SETTLE + NUM_GROUPS * MAX_PULSES;

  logic clk;
  logic clk_n;
  logic rst;
  logic [NUM_CHAINS-1:0] dom_so;
  logic [NUM_TP-1:0] dom_tp_obs;

  wtn_misr_if misr_if ();
  wtn_mask_if mask_if ();
  wtn_prpg_if prpg_if ();
  wtn_ctrl_if ctrl_if ();
  wtn_occ_if occ_if ();

  wtn_misr u_misr (
      .clk(clk),
      .clk_n(clk_n),
      .rst(rst),
      .dom_so(dom_so),
      .dom_tp_obs(dom_tp_obs),
      .misr_if(misr_if),
      .mask_if(mask_if),
      .occ_if(occ_if),
      .ctrl_if(ctrl_if),
      .cfg_if(ctrl_if)
  );

  wtn_prpg u_prpg (
      .clk(clk),
      .rst(rst),
      .prpg_if(prpg_if)
  );

  initial begin
    clk = 0;
    forever begin
      #LOW_TIME clk = 1;
      #HIGH_TIME clk = 0;
    end
  end

  assign clk_n = ~clk;

  int unsigned cycle;
  int unsigned errors;
  string test_name;

  task automatic error(input string text);
    errors++;
    if (errors < 40) $display("[%0d] error: %s", cycle, text);
  endtask

  // reference functions
  function automatic logic [LFSR_WIDTH-1:0] prpg_step(input logic [LFSR_WIDTH-1:0] state);
    return {state[62:0], state[63] ^ state[62] ^ state[60] ^ state[59]};
  endfunction

  // phase shifter, read from the table in doc/tables.rst
  int unsigned shifter_rows[NUM_CHAINS][3];

  function automatic logic [NUM_CHAINS-1:0] phase_shift(input logic [LFSR_WIDTH-1:0] state);
    logic [NUM_CHAINS-1:0] bits;
    for (int i = 0; i < NUM_CHAINS; i++)
    bits[i] = state[shifter_rows[i][0]] ^ state[shifter_rows[i][1]] ^ state[shifter_rows[i][2]];
    return bits;
  endfunction

  function automatic logic [LFSR_WIDTH-1:0] compact(input logic [NUM_CHAINS-1:0] so,
                                                    input logic [NUM_CHAINS-1:0] mask);
    logic [LFSR_WIDTH-1:0] inputs;
    inputs = '0;
    for (int i = 0; i < NUM_CHAINS; i++) begin
      if (so[i] && !mask[i]) begin
        for (int n = 0; n < 3; n++) inputs[SPACE_COMPACTOR[i][n]] = !inputs[SPACE_COMPACTOR[i][n]];
      end
    end
    return inputs;
  endfunction

  // observation compactor, read from the table in doc/tables.rst
  int unsigned obs_rows[NUM_TP][3];
  int unsigned obs_rows_read;
  int unsigned shifter_rows_read;

  // the phase shifter and observation compactor tables of doc/tables.rst
  task automatic read_tables(input string path);
    int fd;
    int table_id;
    int point;
    int a;
    int b;
    int c;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    table_id = 0;
    point = -1;
    obs_rows_read = 0;
    shifter_rows_read = 0;
    while (!$feof(fd)) begin
      void'($fgets(line, fd));
      if (line == "PRPG phase shifter\n") table_id = 1;
      else if (line == "Space compactor\n") table_id = 0;
      else if (line == "Observation compactor\n") table_id = 2;
      else if (table_id != 0 && $sscanf(line, "   * - %d", a) == 1) point = a;
      else if (table_id != 0 && point >= 0 &&
               $sscanf(line, "     - %d, %d, %d", a, b, c) == 3) begin
        if (table_id == 1 && point < NUM_CHAINS &&
            a < LFSR_WIDTH && b < LFSR_WIDTH && c < LFSR_WIDTH) begin
          shifter_rows[point] = '{a, b, c};
          shifter_rows_read++;
        end else if (table_id == 2 && point < NUM_TP) begin
          obs_rows[point] = '{a, b, c};
          obs_rows_read++;
        end else begin
          error($sformatf("%s row %0d in %s",
                          table_id == 1 ? "phase shifter" : "observation compactor", point, path));
        end
        point = -1;
      end
    end
    $fclose(fd);
    if (shifter_rows_read != NUM_CHAINS)
      error($sformatf("%0d phase shifter rows in %s", shifter_rows_read, path));
    if (obs_rows_read != NUM_TP)
      error($sformatf("%0d observation compactor rows in %s", obs_rows_read, path));
  endtask

  function automatic logic [LFSR_WIDTH-1:0] obs_compact(input logic [NUM_TP-1:0] points);
    logic [LFSR_WIDTH-1:0] inputs;
    inputs = '0;
    for (int k = 0; k < NUM_TP; k++) begin
      if (points[k]) begin
        for (int n = 0; n < 3; n++) inputs[obs_rows[k][n]] = !inputs[obs_rows[k][n]];
      end
    end
    return inputs;
  endfunction

  function automatic logic [LFSR_WIDTH-1:0] misr_step(input logic [LFSR_WIDTH-1:0] value,
                                                      input logic [LFSR_WIDTH-1:0] inputs);
    logic [LFSR_WIDTH-1:0] next;
    next = value << 1;
    if (value[LFSR_WIDTH-1]) next = next ^ 64'h1B;
    return next ^ inputs;
  endfunction

  function automatic logic [LFSR_WIDTH-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [NUM_CHAINS-1:0] random_chains();
    logic [NUM_CHAINS-1:0] bits;
    for (int n = 0; n < NUM_CHAINS; n += 32) bits[n+:32] = $urandom();
    return bits;
  endfunction

  // scan-out as the domain drives it
  // A rising-phase group's dom_so changes after the rising edge, a falling-phase group's after the
  // falling edge half a period earlier, so the latter shows the word of the next rising edge from
  // that falling edge on. With rising_late set, rising-phase groups settle only after the falling
  // edge, as a slow but legal full-period path would.
  logic [NUM_CHAINS-1:0] so_word;
  logic [NUM_CHAINS-1:0] so_next;
  bit so_next_known;
  bit rising_late;

  function automatic logic [NUM_CHAINS-1:0] falling_chains();
    logic [NUM_CHAINS-1:0] chains;
    for (int i = 0; i < NUM_CHAINS; i++) chains[i] = ctrl_if.cfg.shift.phase[i/40];
    return chains;
  endfunction

  // word sampled at the coming rising edge, and the word after it where that is an unload
  task automatic drive_so(input logic [NUM_CHAINS-1:0] word, input bit next_known,
                          input logic [NUM_CHAINS-1:0] next);
    logic [NUM_CHAINS-1:0] falling;
    falling = falling_chains();
    so_word = word;
    so_next = next;
    so_next_known = next_known;
    dom_so = (dom_so & falling) | ((rising_late ? random_chains() : word) & ~falling);
  endtask

  always @(negedge clk) begin
    logic [NUM_CHAINS-1:0] falling;
    #1;
    falling = falling_chains();
    dom_so = ((so_next_known ? so_next : ~so_word) & falling) | (dom_so & ~falling);
    if (rising_late) dom_so = (dom_so & falling) | (so_word & ~falling);
  end

  // edge model, advanced at every falling edge with the inputs the next edge samples
  logic [LFSR_WIDTH-1:0] model_misr;
  logic [LFSR_WIDTH-1:0] model_golden;
  logic [NUM_CHAINS-1:0] model_so;
  logic [NUM_CHAINS-1:0] model_capture;
  bit model_step;
  bit final_stage[2];
  bit interval_stage[2];
  logic [LFSR_WIDTH-1:0] interval_expected[2];
  bit model_final_done;
  bit model_final_fail;
  bit model_interval_done;
  bit model_interval_fail;
  logic [LFSR_WIDTH-1:0] model_state;
  logic [NUM_CHAINS-1:0] model_scan_in;
  bit prpg_known;
  bit lbist_on;
  bit ate_on;
  bit reset_on;
  int unsigned prpg_moves[5];
  int unsigned prpg_held;
  int unsigned interval_hold;
  logic [LFSR_WIDTH-1:0] interval_held;
  logic [NUM_TP-1:0] model_obs_reg;
  logic [NUM_TP-1:0] model_obs_data;
  bit model_obs_step;
  bit model_first;
  int unsigned obs_steps;
  int unsigned obs_steps_nonzero;
  int unsigned obs_data_checks;

  // strobes seen since the driver last looked
  bit final_seen[$];
  bit interval_seen[$];
  int unsigned signature_checks;
  int unsigned capture_checks;
  int unsigned prpg_checks;
  int unsigned finals_checked;
  int unsigned intervals_checked;

  always @(negedge clk) begin
    cycle++;

    // outputs registered at the last edge
    if (misr_if.signature !== model_misr)
      error($sformatf("signature %h, expected %h", misr_if.signature, model_misr));
    if (ctrl_if.misr_value !== model_misr)
      error($sformatf("misr_value %h, expected %h", ctrl_if.misr_value, model_misr));
    signature_checks++;
    if (misr_if.final_done !== model_final_done)
      error($sformatf("final_done %b, expected %b", misr_if.final_done, model_final_done));
    else if (model_final_done && misr_if.final_fail !== model_final_fail)
      error($sformatf("final_fail %b, expected %b", misr_if.final_fail, model_final_fail));
    if (!model_final_done && misr_if.final_fail !== 1'b0) error("final_fail without final_done");
    if (misr_if.interval_done !== model_interval_done)
      error($sformatf("interval_done %b, expected %b", misr_if.interval_done, model_interval_done));
    else if (model_interval_done && misr_if.interval_fail !== model_interval_fail)
      error($sformatf("interval_fail %b, expected %b", misr_if.interval_fail, model_interval_fail));
    if (!model_interval_done && misr_if.interval_fail !== 1'b0)
      error("interval_fail without interval_done");
    if (misr_if.capture_valid !== model_step)
      error($sformatf("capture_valid %b, expected %b", misr_if.capture_valid, model_step));
    else if (model_step && misr_if.capture_data !== model_capture)
      error($sformatf("capture_data %h, expected %h", misr_if.capture_data, model_capture));
    if (model_step) capture_checks++;
    if (misr_if.obs_data !== model_obs_data)
      error($sformatf("obs_data %h, expected %h", misr_if.obs_data, model_obs_data));
    obs_data_checks++;
    if (model_obs_step) begin
      obs_steps++;
      if (model_obs_data != '0) obs_steps_nonzero++;
    end
    if (misr_if.final_done) final_seen.push_back(misr_if.final_fail);
    if (misr_if.interval_done) interval_seen.push_back(misr_if.interval_fail);
    if (model_final_done) finals_checked++;
    if (model_interval_done) intervals_checked++;
    if (prpg_known) begin
      if (prpg_if.state !== model_state)
        error($sformatf("prpg state %h, expected %h", prpg_if.state, model_state));
      if (prpg_if.scan_in !== model_scan_in)
        error($sformatf("scan_in %h, expected %h", prpg_if.scan_in, model_scan_in));
      prpg_checks++;
    end

    // next edge
    if (rst) begin
      model_misr = '0;
      model_step = 0;
      final_stage = '{0, 0};
      interval_stage = '{0, 0};
      model_final_done = 0;
      model_final_fail = 0;
      model_interval_done = 0;
      model_interval_fail = 0;
      interval_hold = 0;
      model_obs_reg = '0;
      model_obs_data = '0;
      model_obs_step = 0;
      model_first = 1;
    end else begin
      model_final_done = final_stage[1];
      model_final_fail = final_stage[1] && model_misr != model_golden;
      model_interval_done = interval_stage[1];
      model_interval_fail = interval_stage[1] && model_misr != interval_expected[1];
      final_stage[1] = final_stage[0];
      final_stage[0] = misr_if.unload && misr_if.slice_last;
      interval_stage[1] = interval_stage[0];
      interval_expected[1] = interval_expected[0];
      interval_stage[0] = misr_if.unload && misr_if.interval_last && misr_if.interval_compare;
      interval_expected[0] = misr_if.interval_sig;
      if (interval_stage[0]) begin
        interval_hold = 3;
        interval_held = misr_if.interval_sig;
      end
      if (misr_if.load) model_misr = '0;
      else if (model_step)
        model_misr = misr_step(model_misr, compact(model_so, mask_if.chain_mask) ^
                               (model_obs_step ? obs_compact(model_obs_data) : '0));

      // observation register: the sample of each group's last capture pulse, taken into the misr
      // with the first unload of the next window
      if (misr_if.load) begin
        model_obs_reg = '0;
        model_obs_data = '0;
        model_obs_step = 0;
        model_first = 1;
      end else begin
        bit take;
        take = misr_if.unload && model_first;
        model_obs_step = take;
        if (take) model_obs_data = model_obs_reg;
        for (int k = 0; k < NUM_TP; k++) begin
          if (occ_if.capture_pulse[k/TP_PER_GROUP])
            model_obs_reg[k] = dom_tp_obs[k] && !mask_if.obs_mask[k];
          else if (take) model_obs_reg[k] = 0;
        end
        if (misr_if.unload) model_first = misr_if.pattern_last;
      end
      if (misr_if.load) model_golden = misr_if.golden;
      model_step = misr_if.unload;
      if (misr_if.unload) begin
        model_so = so_word;
        model_capture = so_word & ~mask_if.chain_mask;
      end
    end

    // Generator: the lbist side moves it only with the mux on clk_sys alone and outside an ate
    // session, the tester side only with the mux on clk_tst alone in one. A system reset needs
    // the clk_sys side alone.
    reset_on = prpg_if.sys_open && !prpg_if.tst_open;
    lbist_on = reset_on && !prpg_if.ate_session;
    ate_on = prpg_if.tst_open && !prpg_if.sys_open && prpg_if.ate_session;
    if (rst && reset_on) begin
      model_state = '0;
      model_scan_in = '0;
      prpg_known = 1;
      prpg_moves[0]++;
    end else if (lbist_on && prpg_if.load) begin
      model_state = prpg_step(prpg_if.seed);
      model_scan_in = phase_shift(prpg_if.seed);
      prpg_known = 1;
      prpg_moves[1]++;
    end else if (lbist_on && prpg_if.shift) begin
      model_scan_in = phase_shift(model_state);
      model_state   = prpg_step(model_state);
      prpg_moves[2]++;
    end else if (ate_on && prpg_if.ate_clear) begin
      model_state = '0;
      model_scan_in = '0;
      prpg_moves[3]++;
    end else if (ate_on && prpg_if.ate_step) begin
      model_scan_in = phase_shift(model_state);
      model_state   = prpg_step(model_state) ^ prpg_if.ate_inject;
      prpg_moves[4]++;
    end else if (rst || prpg_if.load || prpg_if.shift || prpg_if.ate_clear ||
                 prpg_if.ate_step) begin
      prpg_held++;
    end
  end

  // interval_sig must hold for two edges after its interval's last unload
  always @(posedge clk) begin
    if (interval_hold > 0) begin
      if (misr_if.interval_sig !== interval_held)
        error("bench changed interval_sig inside its window");
      interval_hold--;
    end
  end

  // slice plan
  int unsigned pats;
  int unsigned chain_len;
  int unsigned window;
  int unsigned gap_extra;
  bit diag;
  bit golden_match;
  bit interval_match[MAX_INTERVALS];
  logic [LFSR_WIDTH-1:0] seed;
  logic [NUM_CHAINS-1:0] chain_mask;
  logic [NUM_TP-1:0] obs_mask;
  int unsigned no_pulse_percent;
  // per pattern: the register its capture window leaves, and each group's capture pulses
  logic [NUM_TP-1:0] obs_planned[];
  int unsigned obs_pulses[][NUM_GROUPS];
  logic [NUM_CHAINS-1:0] response[];
  logic [LFSR_WIDTH-1:0] snapshot[MAX_INTERVALS];
  logic [LFSR_WIDTH-1:0] final_signature;
  int unsigned slices_run;
  int unsigned slices_failing;
  int unsigned intervals_failing;

  function automatic void compute_plan(input int unsigned pattern_count, input int unsigned length,
                                       input bit diagnostic, input bit match,
                                       input int fail_interval);
    logic [LFSR_WIDTH-1:0] value;
    pats = pattern_count;
    chain_len = length;
    diag = diagnostic;
    golden_match = match;
    do seed = random_word(); while (seed == '0);
    response = new[pats * chain_len];
    foreach (response[n]) response[n] = random_chains();
    obs_planned = new[pats];
    obs_pulses = new[pats];
    foreach (obs_planned[p]) begin
      obs_planned[p] = $urandom() & ~obs_mask;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        obs_pulses[p][g] = $urandom_range(99) < no_pulse_percent ? 0 : $urandom_range(1, MAX_PULSES);
        if (obs_pulses[p][g] == 0) obs_planned[p][g*TP_PER_GROUP+:TP_PER_GROUP] = '0;
      end
    end
    value = '0;
    for (int p = 0; p < pats; p++) begin
      for (int j = 0; j < chain_len; j++) begin
        logic [LFSR_WIDTH-1:0] inputs;
        inputs = compact(response[p*chain_len+j], chain_mask);
        if (j == 0) inputs ^= obs_compact(obs_planned[p]);
        value = misr_step(value, inputs);
      end
      if (p % INTERVAL_PATS == INTERVAL_PATS - 1) snapshot[p/INTERVAL_PATS] = value;
    end
    final_signature = value;
    for (int k = 0; k < MAX_INTERVALS; k++) interval_match[k] = k != fail_interval;
  endfunction

  function automatic logic [LFSR_WIDTH-1:0] corrupt(input logic [LFSR_WIDTH-1:0] value);
    logic [LFSR_WIDTH-1:0] flip;
    do
    flip = $urandom_range(3) == 0 ? random_word() : LFSR_WIDTH'(1) << $urandom_range(63);
    while (flip == '0);
    return value ^ flip;
  endfunction

  // mux held on clk_sys outside an ate session, no tester controls
  task automatic lbist_side();
    prpg_if.sys_open = 1;
    prpg_if.tst_open = 0;
    prpg_if.ate_session = 0;
    prpg_if.ate_clear = 0;
    prpg_if.ate_step = 0;
    prpg_if.ate_inject = '0;
  endtask

  // stimulus, changed just after each rising edge
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // idle cycle: everything outside a sampling window is noise
  bit idle_hold;
  bit idle_busy = 0;

  initial begin
    forever begin
      wait (idle_busy);
      idle_before(idle_hold, 0, 'x);
      idle_busy = 0;
    end
  end

  task automatic idle(input bit hold_interval);
    if (idle_busy) $fatal(1, "bench: two idle cycles at once");
    idle_hold = hold_interval;
    idle_busy = 1;
    wait (!idle_busy);
  endtask

  // Outside a slice the capture pulses and observation nets are noise. Inside one, pulses come
  // only where the plan puts them, and every net moves at every cycle.
  bit slice_active;
  logic [NUM_GROUPS-1:0] planned_pulse;
  logic [NUM_TP-1:0] planned_obs;

  task automatic drive_obs();
    if (slice_active) begin
      occ_if.capture_pulse = planned_pulse;
      dom_tp_obs = planned_obs;
    end else begin
      occ_if.capture_pulse = NUM_GROUPS'($urandom());
      dom_tp_obs = $urandom();
    end
    planned_pulse = '0;
    planned_obs = $urandom();
  endtask

  // one capture window's pulses: each group pulses at its planned count of distinct cycles, and
  // the last of them carries the planned register, with noise on the masked points
  logic [NUM_GROUPS-1:0] gap_pulse[];
  logic [NUM_TP-1:0] gap_obs[];

  task automatic plan_gap(input int unsigned gap, input int unsigned pattern);
    gap_pulse = new[gap];
    gap_obs = new[gap];
    foreach (gap_obs[n]) begin
      gap_pulse[n] = '0;
      gap_obs[n] = $urandom();
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      int unsigned cycles[$];
      for (int n = 0; n < gap; n++) cycles.push_back(n);
      cycles.shuffle();
      while (cycles.size() > obs_pulses[pattern][g]) void'(cycles.pop_back());
      cycles.sort();
      foreach (cycles[n]) gap_pulse[cycles[n]][g] = 1;
      if (cycles.size() > 0) begin
        int unsigned last;
        last = cycles[cycles.size()-1];
        gap_obs[last][g*TP_PER_GROUP+:TP_PER_GROUP] =
            (obs_planned[pattern][g*TP_PER_GROUP+:TP_PER_GROUP] &
             ~obs_mask[g*TP_PER_GROUP+:TP_PER_GROUP]) |
            (gap_obs[last][g*TP_PER_GROUP+:TP_PER_GROUP] & obs_mask[g*TP_PER_GROUP+:TP_PER_GROUP]);
      end
    end
  endtask

  // idle cycle whose next cycle may unload the word next
  task automatic idle_before(input bit hold_interval, input bit next_known,
                             input logic [NUM_CHAINS-1:0] next);
    misr_if.load = 0;
    misr_if.unload = 0;
    misr_if.pattern_last = 0;
    misr_if.interval_last = 0;
    misr_if.slice_last = 0;
    misr_if.golden = random_word();
    if (!hold_interval) misr_if.interval_sig = random_word();
    prpg_if.load = 0;
    prpg_if.shift = 0;
    prpg_if.seed = random_word();
    drive_so(random_chains(), next_known, next);
    drive_obs();
    tick();
  endtask

  // one slice from its load to its last shift edge, with an optional reset after stop_after cycles
  task automatic drive_slice(input int stop_after);
    logic [LFSR_WIDTH-1:0] sequence_state;
    logic [LFSR_WIDTH-1:0] golden;
    int unsigned shifts;
    int unsigned elapsed;
    int unsigned hold;
    bit results_ok;

    golden = golden_match ? final_signature : corrupt(final_signature);
    final_seen.delete();
    interval_seen.delete();
    elapsed = 0;

    // slice load
    misr_if.load = 1;
    misr_if.golden = golden;
    misr_if.interval_compare = diag;
    prpg_if.load = 1;
    prpg_if.seed = seed;
    mask_if.chain_mask = chain_mask;
    mask_if.obs_mask = obs_mask;
    drive_so(random_chains(), 0, 'x);
    drive_obs();
    tick();
    slice_active = 1;
    sequence_state = seed;
    shifts = 0;
    hold = 0;

    for (int w = 0; w <= pats; w++) begin
      int unsigned gap;
      gap = w == 0 ? $urandom_range(0, 2) : window + $urandom_range(0, gap_extra);
      if (w > 0) plan_gap(gap, w - 1);
      for (int n = 0; n < gap; n++) begin
        if (w > 0) begin
          planned_pulse = gap_pulse[n];
          planned_obs = gap_obs[n];
        end
        if (n == gap - 1 && w > 0) idle_before(hold > 0, 1, response[(w-1)*chain_len]);
        else idle(hold > 0);
        if (hold > 0) hold--;
        elapsed++;
        if (stop_after >= 0 && elapsed == stop_after) begin
          slice_active = 0;
          return;
        end
      end

      for (int j = 0; j < chain_len; j++) begin
        bit last;
        int unsigned pattern;
        last = w > 0 && j == chain_len - 1;
        pattern = w - 1;

        // scan-in before the shift edge
        if (prpg_if.scan_in !== phase_shift(sequence_state))
          error($sformatf("scan_in before shift %0d is not PS(S_%0d)", shifts, shifts));
        sequence_state = prpg_step(sequence_state);
        shifts++;

        misr_if.load = 0;
        misr_if.golden = random_word();
        misr_if.unload = w > 0;
        misr_if.pattern_last = last;
        misr_if.interval_last = last && pattern % INTERVAL_PATS == INTERVAL_PATS - 1;
        misr_if.slice_last = last && w == pats;
        if (misr_if.interval_last) begin
          int unsigned k;
          k = pattern / INTERVAL_PATS;
          misr_if.interval_sig = interval_match[k] ? snapshot[k] : corrupt(snapshot[k]);
          hold = 2;
        end else begin
          misr_if.interval_sig = random_word();
        end
        prpg_if.load = 0;
        prpg_if.shift = 1;
        prpg_if.seed = random_word();
        if (w > 0 && j < chain_len - 1)
          drive_so(response[pattern*chain_len+j], 1, response[pattern*chain_len+j+1]);
        else drive_so(w > 0 ? response[pattern*chain_len+j] : random_chains(), 0, 'x);
        drive_obs();
        tick();
        elapsed++;
        if (stop_after >= 0 && elapsed == stop_after) begin
          slice_active = 0;
          return;
        end
      end
    end

    // compare at e_last + 2, seen before the next load at e_last + K_SLICE
    repeat (K_SLICE - 1) begin
      idle(hold > 0);
      if (hold > 0) hold--;
    end
    slice_active = 0;
    slices_run++;
    results_ok = 1;
    if (final_seen.size() != 1) begin
      error($sformatf("%0d final compares for one slice", final_seen.size()));
      results_ok = 0;
    end else if (final_seen[0] != !golden_match) begin
      error(
          $sformatf(
          "final_fail %b with a %s golden", final_seen[0], golden_match ? "matching" : "mismatching"
          ));
      results_ok = 0;
    end
    if (!golden_match) slices_failing++;
    if (!diag && interval_seen.size() != 0) begin
      error("interval compare outside a diagnostic session");
      results_ok = 0;
    end
    if (diag) begin
      if (interval_seen.size() != pats / INTERVAL_PATS) begin
        error($sformatf(
              "%0d interval compares for %0d intervals", interval_seen.size(), pats / INTERVAL_PATS
              ));
        results_ok = 0;
      end else begin
        foreach (interval_seen[k]) begin
          if (interval_seen[k] != !interval_match[k]) begin
            error($sformatf(
                  "interval %0d: interval_fail %b, expected %b",
                  k,
                  interval_seen[k],
                  !interval_match[k]
                  ));
            results_ok = 0;
          end
          if (!interval_match[k]) intervals_failing++;
        end
      end
    end
    if (!results_ok)
      $display(
          "slice %0d: P %0d C %0d W %0d diag %0b mask %h obs_mask %h",
          slices_run - 1,
          pats,
          chain_len,
          window,
          diag,
          chain_mask,
          obs_mask
      );
  endtask

  // Every task call is inlined by the simulator. The tests hand each plan, slice and idle
  // cycle to one process that holds the only copy of its task, which keeps the bench's C++
  // small.
  int slice_stop;
  bit slice_busy = 0;
  int unsigned plan_count;
  int unsigned plan_length;
  bit plan_diagnostic;
  bit plan_match;
  int plan_fail_interval;
  bit plan_busy = 0;

  task automatic plan_slice(input int unsigned pattern_count, input int unsigned length,
                            input bit diagnostic, input bit match, input int fail_interval);
    if (plan_busy) $fatal(1, "bench: two plans at once");
    plan_count = pattern_count;
    plan_length = length;
    plan_diagnostic = diagnostic;
    plan_match = match;
    plan_fail_interval = fail_interval;
    plan_busy = 1;
    wait (!plan_busy);
  endtask

  initial begin
    forever begin
      wait (plan_busy);
      compute_plan(plan_count, plan_length, plan_diagnostic, plan_match, plan_fail_interval);
      plan_busy = 0;
    end
  end

  task automatic run_slice(input int stop_after);
    if (slice_busy) $fatal(1, "bench: two slices at once");
    slice_stop = stop_after;
    slice_busy = 1;
    wait (!slice_busy);
  endtask

  initial begin
    forever begin
      wait (slice_busy);
      drive_slice(slice_stop);
      slice_busy = 0;
    end
  end

  function automatic logic [NUM_CHAINS-1:0] random_mask(input int unsigned percent);
    logic [NUM_CHAINS-1:0] mask;
    for (int i = 0; i < NUM_CHAINS; i++) mask[i] = $urandom_range(99) < percent;
    return mask;
  endfunction

  function automatic int unsigned random_pats(input int unsigned most);
    return INTERVAL_PATS * $urandom_range(1, most / INTERVAL_PATS);
  endfunction

  // one slice with random geometry; fail_interval -1 matches every interval
  task automatic random_slice(input int unsigned most_pats, input int unsigned most_length,
                              input bit diagnostic, input bit match, input int fail_interval,
                              input int unsigned mask_percent);
    int unsigned count;
    count = random_pats(most_pats);
    window = $urandom_range(MIN_WINDOW, MAX_WINDOW);
    chain_mask = random_mask(mask_percent);
    plan_slice(count, $urandom_range(1, most_length), diagnostic, match,
               fail_interval >= 0 ? fail_interval % (count / INTERVAL_PATS) : -1);
    run_slice(-1);
    repeat ($urandom_range(0, 3)) idle(0);
  endtask

  task automatic test_slices(input bit mismatches);
    gap_extra = 6;
    for (int n = 0; n < 24; n++)
      random_slice(64, 24, 0, mismatches ? $urandom_range(1) : 1, -1, $urandom_range(0, 30));
    if (mismatches && slices_failing == 0) begin
      gap_extra = 0;
      random_slice(32, 8, 0, 0, -1, 10);
    end
  endtask

  // every interval compared; one chosen interval of most slices mismatches
  task automatic test_diag();
    gap_extra = 4;
    for (int n = 0; n < 12; n++) begin
      int fail_interval;
      fail_interval = n % 4 == 0 ? -1 : int'($urandom_range(63));
      random_slice(192, 12, 1, $urandom_range(1), fail_interval, $urandom_range(0, 20));
    end
  endtask

  task automatic test_mask();
    int unsigned percents[6] = '{0, 100, 50, 95, 5, 100};
    gap_extra = 3;
    foreach (percents[n]) begin
      random_slice(48, 16, 0, 1, -1, percents[n]);
      random_slice(48, 16, 1, 0, $urandom_range(2), percents[n]);
    end
    // one chain open at a time
    for (int n = 0; n < 8; n++) begin
      window = MIN_WINDOW;
      chain_mask = '1;
      chain_mask[$urandom_range(NUM_CHAINS-1)] = 0;
      plan_slice(16, $urandom_range(1, 10), 0, 1, -1);
      run_slice(-1);
    end
  endtask

  // shortest gaps, single-bit chains and long idle stretches
  task automatic test_gaps();
    for (int n = 0; n < 16; n++) begin
      gap_extra = n % 2 ? 0 : 40;
      window = n % 4 < 2 ? MIN_WINDOW : $urandom_range(MIN_WINDOW, MAX_WINDOW);
      chain_mask = random_mask(10);
      plan_slice(random_pats(64), n % 3 == 0 ? 1 : $urandom_range(1, 4), n % 2, $urandom_range(1),
                 n % 3 == 0 ? -1 : int'($urandom_range(3)));
      run_slice(-1);
      if (n % 2) repeat ($urandom_range(0, 60)) idle(0);
    end
  endtask

  task automatic test_full_slice(input int unsigned count, input int unsigned length);
    gap_extra = 0;
    window = 6;
    chain_mask = random_mask(3);
    plan_slice(count, length, 1, 0, int'($urandom_range(count / INTERVAL_PATS - 1)));
    run_slice(-1);
    chain_mask = random_mask(3);
    plan_slice(count, length, 0, 1, -1);
    run_slice(-1);
  endtask

  // reset anywhere in a slice, then a clean slice
  task automatic test_reset();
    gap_extra = 3;
    for (int n = 0; n < 20; n++) begin
      int unsigned count;
      int unsigned length;
      count = random_pats(48);
      length = $urandom_range(1, 8);
      window = $urandom_range(MIN_WINDOW, MAX_WINDOW);
      chain_mask = random_mask(10);
      plan_slice(count, length, 1, 0, 0);
      run_slice($urandom_range(1, (count + 1) * (length + window + gap_extra) + 4));
      rst = 1;
      idle(0);
      repeat ($urandom_range(0, 3)) idle(0);
      rst = 0;
      if (misr_if.final_done || misr_if.interval_done) error("compare strobe right after reset");
      repeat ($urandom_range(0, 4)) idle(0);
      random_slice(48, 8, 1, $urandom_range(1), $urandom_range(3), 10);
    end
  endtask

  // staggered shift: the same slices as with PHASE = 0, half of them with late rising-phase groups
  task automatic test_phase(input logic [NUM_GROUPS-1:0] phase);
    ctrl_if.cfg.shift.phase = phase;
    for (int n = 0; n < 16; n++) begin
      rising_late = n % 2;
      gap_extra = n % 4 < 2 ? 0 : 6;
      random_slice(64, n % 3 == 0 ? 2 : 24, n % 4 == 1, $urandom_range(1), n % 4 == 1 ? 0 : -1,
                   $urandom_range(0, 20));
    end
    rising_late = 1;
    test_full_slice(256, 150);
    rising_late = 0;
  endtask

  // PHASE changed between slices, as a register write between sessions would
  task automatic test_phase_switch();
    gap_extra = 3;
    for (int n = 0; n < 24; n++) begin
      ctrl_if.cfg.shift.phase = 4'($urandom_range(15));
      rising_late = $urandom_range(1);
      random_slice(48, 12, $urandom_range(1), $urandom_range(1), int'($urandom_range(2)),
                   $urandom_range(0, 20));
    end
  endtask

  // Shared generator: mux enables, session kind, reset and both sides' controls at random. The
  // mux setting and session kind are held for a few cycles at a time, and the session kind
  // mostly matches the side, so that each side runs long stretches. Load and shift, and clear
  // and step, stay exclusive and a load's seed nonzero, as the bound checker requires.
  task automatic test_shared_gen(input int unsigned cycles);
    int unsigned side;
    bit session;
    for (int n = 0; n < cycles; n++) begin
      int unsigned lbist_pick;
      int unsigned ate_pick;
      if (n == 0 || $urandom_range(7) == 0) begin
        side = $urandom_range(9);
        session = (side >= 4 && side < 8) == ($urandom_range(3) != 0);
      end
      misr_if.load = 0;
      misr_if.unload = 0;
      misr_if.pattern_last = 0;
      misr_if.interval_last = 0;
      misr_if.slice_last = 0;
      misr_if.golden = random_word();
      misr_if.interval_sig = random_word();
      drive_so(random_chains(), 0, 'x);
      drive_obs();

      // sides: 0 to 3 clk_sys, 4 to 7 clk_tst, 8 both enables, 9 neither
      rst = $urandom_range(99) < 3;
      prpg_if.sys_open = side < 4 || side == 8;
      prpg_if.tst_open = (side >= 4 && side < 8) || side == 8;
      prpg_if.ate_session = session;
      lbist_pick = $urandom_range(99);
      prpg_if.load = lbist_pick < 10;
      prpg_if.shift = lbist_pick >= 10 && lbist_pick < 65;
      do prpg_if.seed = random_word(); while (prpg_if.seed == '0);
      ate_pick = $urandom_range(99);
      prpg_if.ate_clear = ate_pick < 8;
      prpg_if.ate_step = ate_pick >= 8 && ate_pick < 65;
      prpg_if.ate_inject = $urandom_range(1) ? random_word() : LFSR_WIDTH'($urandom_range(255));
      tick();
    end
    rst = 0;
    lbist_side();
    idle(0);
  endtask

  // random observation mask with about percent of the points masked
  function automatic logic [NUM_TP-1:0] random_obs_mask(input int unsigned percent);
    logic [NUM_TP-1:0] mask;
    for (int k = 0; k < NUM_TP; k++) mask[k] = $urandom_range(99) < percent;
    return mask;
  endfunction

  // test points on: random observation masks and capture pulses, diagnostic slices included
  task automatic test_tp_slices(input bit mismatches);
    gap_extra = 6;
    for (int n = 0; n < 24; n++) begin
      obs_mask = random_obs_mask(n % 4 == 0 ? 0 : $urandom_range(0, 60));
      no_pulse_percent = $urandom_range(0, 40);
      random_slice(64, 24, n % 3 == 0, mismatches ? $urandom_range(1) : 1,
                   n % 3 == 0 ? int'($urandom_range(3)) : -1, $urandom_range(0, 30));
    end
  endtask

  // every observation mask shape: none, all, one point open, one group open, one point masked
  task automatic test_tp_masks();
    gap_extra = 3;
    no_pulse_percent = 10;
    for (int n = 0; n < NUM_TP + 12; n++) begin
      if (n < NUM_TP) begin
        obs_mask = '1;
        obs_mask[n] = 0;
      end else if (n < NUM_TP + 4) begin
        obs_mask = '1;
        obs_mask[(n-NUM_TP)*TP_PER_GROUP+:TP_PER_GROUP] = '0;
      end else if (n < NUM_TP + 8) begin
        obs_mask = '0;
        obs_mask[$urandom_range(NUM_TP-1)] = 1;
      end else begin
        obs_mask = n % 2 ? '0 : '1;
      end
      random_slice(32, 6, n % 2, 1, -1, 10);
    end
  endtask

  // groups that skip capture windows, single-cell chains whose first unload is also the last,
  // and the shortest windows
  task automatic test_tp_gaps();
    for (int n = 0; n < 16; n++) begin
      gap_extra = n % 2 ? 0 : 20;
      window = n % 4 < 2 ? MIN_WINDOW : $urandom_range(MIN_WINDOW, MAX_WINDOW);
      chain_mask = random_mask(10);
      obs_mask = random_obs_mask(20);
      no_pulse_percent = n % 4 == 3 ? 100 : $urandom_range(30, 80);
      plan_slice(random_pats(64), n % 3 == 0 ? 1 : $urandom_range(1, 4), n % 2, $urandom_range(1),
                 n % 3 == 0 ? -1 : int'($urandom_range(3)));
      run_slice(-1);
      if (n % 2) repeat ($urandom_range(0, 30)) idle(0);
    end
  endtask

  // the shared observation compactor table: equal to the one in doc/tables.rst, three distinct
  // inputs per point, no input with more than two points, no triple of another point or a chain
  task automatic check_obs_table();
    int unsigned load[LFSR_WIDTH];
    int unsigned rows[$][3];
    load = '{default: 0};
    for (int i = 0; i < NUM_CHAINS; i++) begin
      int unsigned row[3];
      row = '{SPACE_COMPACTOR[i][0], SPACE_COMPACTOR[i][1], SPACE_COMPACTOR[i][2]};
      row.sort();
      rows.push_back(row);
    end
    for (int k = 0; k < NUM_TP; k++) begin
      int unsigned row[3];
      for (int n = 0; n < 3; n++) begin
        if (OBS_COMPACTOR[k][n] != 6'(obs_rows[k][n]))
          error($sformatf("observation compactor point %0d input %0d: rtl %0d, document %0d", k, n,
                          OBS_COMPACTOR[k][n], obs_rows[k][n]));
        if (obs_rows[k][n] >= LFSR_WIDTH) error($sformatf("point %0d feeds no misr input", k));
        else load[obs_rows[k][n]]++;
      end
      row = obs_rows[k];
      row.sort();
      if (row[0] == row[1] || row[1] == row[2])
        error($sformatf("observation compactor row %0d repeats an input", k));
      foreach (rows[r])
      if (rows[r] == row)
        error($sformatf(
              "observation point %0d feeds the inputs of %s %0d",
              k,
              r < NUM_CHAINS ? "chain" : "point",
              r < NUM_CHAINS ? r : r - NUM_CHAINS
              ));
      rows.push_back(row);
    end
    foreach (load[k])
      if (load[k] > 2) error($sformatf("misr input %0d takes %0d observation points", k, load[k]));
  endtask

  // the shared compactor table as the specification describes it
  task automatic check_compactor_table();
    int unsigned load[LFSR_WIDTH];
    load = '{default: 0};
    for (int i = 0; i < NUM_CHAINS; i++) begin
      logic [5:0] first;
      logic [5:0] second;
      logic [5:0] third;
      first  = SPACE_COMPACTOR[i][0];
      second = SPACE_COMPACTOR[i][1];
      third  = SPACE_COMPACTOR[i][2];
      if (first == second || first == third || second == third)
        error($sformatf("compactor row %0d repeats an input", i));
      for (int n = 0; n < 3; n++) load[SPACE_COMPACTOR[i][n]]++;
    end
    foreach (load[k])
      if (load[k] > 8) error($sformatf("misr input %0d takes %0d chains", k, load[k]));
  endtask

  initial begin
    int unsigned test_seed;
    string obs_table_path;
    errors = 0;
    cycle = 0;
    slices_run = 0;
    slices_failing = 0;
    intervals_failing = 0;
    signature_checks = 0;
    prpg_checks = 0;
    finals_checked = 0;
    intervals_checked = 0;
    model_misr = '0;
    model_golden = '0;
    model_so = '0;
    model_step = 0;
    prpg_known = 0;
    rising_late = 0;
    so_next_known = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "slices";
    if (!$value$plusargs("seed=%d", test_seed)) test_seed = 1;
    if (!$value$plusargs("tables=%s", obs_table_path)) obs_table_path = "doc/tables.rst";
    void'($urandom(test_seed));

    ctrl_if.cfg = '0;
    mask_if.chain_mask = '0;
    mask_if.ate_mask = '0;
    obs_mask = '1;
    mask_if.obs_mask = '1;
    no_pulse_percent = 20;
    slice_active = 0;
    planned_pulse = '0;
    planned_obs = '0;
    occ_if.capture_pulse = '0;
    dom_tp_obs = '0;
    obs_steps = 0;
    obs_steps_nonzero = 0;
    obs_data_checks = 0;
    model_obs_reg = '0;
    model_obs_data = '0;
    model_obs_step = 0;
    model_first = 1;
    misr_if.interval_compare = 0;
    prpg_moves = '{default: 0};
    prpg_held = 0;
    lbist_side();
    rst = 1;
    idle(0);
    idle(0);
    idle(0);
    rst = 0;
    idle(0);
    if (misr_if.signature !== '0 || ctrl_if.misr_value !== '0) error("misr not 0 after reset");
    check_compactor_table();
    read_tables(obs_table_path);
    check_obs_table();

    case (test_name)
      "slices": test_slices(0);
      "slices_fail": test_slices(1);
      "diag": test_diag();
      "mask": test_mask();
      "gaps": test_gaps();
      "full_slice": test_full_slice(256, 150);
      "long_slice": test_full_slice(1024, 150);
      "reset": test_reset();
      "phase_0": test_phase(4'h0);
      "phase_5": test_phase(4'h5);
      "phase_a": test_phase(4'hA);
      "phase_f": test_phase(4'hF);
      "phase_switch": test_phase_switch();
      "phase_reset": begin
        ctrl_if.cfg.shift.phase = 4'h5;
        rising_late = 1;
        test_reset();
      end
      "tp_slices": test_tp_slices(0);
      "tp_slices_fail": test_tp_slices(1);
      "tp_masks": test_tp_masks();
      "tp_gaps": test_tp_gaps();
      "tp_full_slice": begin
        obs_mask = random_obs_mask(25);
        no_pulse_percent = 10;
        test_full_slice(256, 150);
      end
      "tp_reset": begin
        obs_mask = random_obs_mask(25);
        no_pulse_percent = 20;
        test_reset();
      end
      "tp_phase": begin
        obs_mask = random_obs_mask(25);
        test_phase(4'h5);
      end
      "shared_gen": test_shared_gen(6000);
      default: error($sformatf("unknown test %s", test_name));
    endcase

    repeat (6) idle(0);
    $display("slices %0d (%0d failing), intervals failing %0d, finals %0d, intervals %0d",
             slices_run, slices_failing, intervals_failing, finals_checked, intervals_checked);
    $display("signature checks %0d, prpg checks %0d, capture checks %0d", signature_checks,
             prpg_checks, capture_checks);
    $display("observation steps %0d (%0d with a nonzero register), obs_data checks %0d", obs_steps,
             obs_steps_nonzero, obs_data_checks);
    $display("generator resets %0d, loads %0d, shifts %0d, clears %0d, steps %0d, held %0d",
             prpg_moves[0], prpg_moves[1], prpg_moves[2], prpg_moves[3], prpg_moves[4], prpg_held);
    if (test_name == "shared_gen") begin
      if (prpg_checks == 0 || prpg_held == 0) error("nothing compared");
      foreach (prpg_moves[k])
      if (prpg_moves[k] == 0)
        error($sformatf("no generator %s", k == 0 ? "reset" : k == 1 ? "load" : k == 2 ? "shift" :
                        k == 3 ? "clear" : "step"));
    end else begin
      if (slices_run == 0 || finals_checked == 0 || prpg_checks == 0 || capture_checks == 0)
        error("nothing compared");
      if (obs_steps == 0) error("no observation step compared");
    end
    if (test_name.substr(0, 2) == "tp_" && obs_steps_nonzero == 0)
      error("no observation step with a nonzero register");
    if (test_name.substr(0, 2) != "tp_" && obs_steps_nonzero != 0)
      error("an observation register other than 0 with every point masked");
    if (errors == 0) $display("PASS %s seed %0d", test_name, test_seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, test_seed, errors);
    $finish;
  end

  initial begin
    #(longint'(HIGH_TIME + LOW_TIME) * 2_000_000);
    $display("error: cycle watchdog");
    $display("FAIL %s (cycle watchdog)", test_name);
    $finish;
  end

endmodule
