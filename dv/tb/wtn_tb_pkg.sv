package wtn_tb_pkg;

  // clock periods in ps
  localparam int unsigned SYS_HALF = 7812;
  localparam int unsigned SYS_PERIOD = 2 * SYS_HALF;
  localparam int unsigned TST_HALF = 15625;
  localparam int unsigned TCK_HALF = 31250;

  // clk_sys levels in ps, set at time 0 by the testbench's clock generator
  int unsigned sys_high = SYS_HALF;
  int unsigned sys_low = SYS_HALF;

  // register bits
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_PASS = 2;
  localparam int unsigned ST_FAIL = 3;
  localparam int unsigned ST_ABORTED = 4;
  localparam int unsigned ST_DIAG_PENDING = 5;
  localparam int unsigned ST_READY = 6;
  localparam int unsigned ST_OTP_OPEN = 7;
  localparam int unsigned ST_WAKE_SEEN = 17;
  localparam int unsigned FAULT_DET = 0;
  localparam int unsigned FAULT_INF = 1;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERR = 1;
  localparam int unsigned IRQ_DIAG = 2;

  // session timing
  localparam int unsigned K_ENTER = 5;
  localparam int unsigned K_SLICE = 4;
  localparam int unsigned K_EXIT_FIXED = 11;
  localparam int unsigned ABORT_LIMIT = 24;
  localparam int unsigned FAULT_LIMIT = 8;
  localparam int unsigned SLICE_LIMIT = 40200;
  localparam int unsigned KEYON_LIMIT = 1290000;

  // exit edges from x0, and release edges from r after a system reset
  localparam int EXIT_RESET = 2;
  localparam int EXIT_TEST_OFF = 10;
  localparam int EXIT_ISO_OFF = 11;
  localparam int RESET_TEST_OFF = 10;
  localparam int RESET_ISO_OFF = 11;

  // pulses at x0+3 to x0+11 reach the domain with dom_rst_n asserted and
  // dom_se low while it is still isolated
  localparam int EXIT_RESET_PULSES = EXIT_ISO_OFF - EXIT_RESET;

  // record words with and without test points
  localparam int unsigned NUM_TP = 32;
  localparam int unsigned PREFETCH_WORDS = 11;
  localparam int unsigned PREFETCH_WORDS_TP = 13;
  localparam int unsigned TP_EN_WORD = 7;
  localparam int unsigned OBS_MASK_WORD = 8;
  localparam int unsigned FINAL_WORD = 8;
  localparam int unsigned FINAL_WORD_TP = 10;

  // chains that capture unknown values in the core under test
  localparam int unsigned X_CHAIN0 = 39;
  localparam int unsigned X_CHAIN1 = 119;
  localparam int unsigned X_CHAIN2 = 159;

  typedef struct {
    int unsigned mode;
    bit stop_on_fail;
    int unsigned slices;
    int unsigned pats;
    int unsigned chain_len;
    int unsigned pulses[4];
    int unsigned group_mask;
    bit stagger;
    bit launch;
    int unsigned phase;
    int unsigned qch_retries;
    int unsigned retry_wait;
    int unsigned reset_hold;
    bit wake_abort;
    int unsigned qtimeout;
    int unsigned otp_base;
    int unsigned otp_retries;
    int unsigned pready_timeout;
    bit diag_enable;
    bit tp_enable;
    logic [31:0] ate_tp;
  } session_cfg_t;

  // Port rules start after the first reset has run for a few edges, because
  // the random initial state of the flops is not a reset state.
  bit armed;

  // class methods are not inlined, which keeps the test code small
  class tb_log;
    static int unsigned errors;
    static int unsigned checks;

    static function void fail(string message);
      errors++;
      $display("%t ERROR %s", $realtime, message);
    endfunction

    static function void check(bit condition, string message);
      checks++;
      if (!condition) fail(message);
    endfunction

    static function void check_eq(longint unsigned seen, longint unsigned expected, string what);
      checks++;
      if (seen != expected)
        fail($sformatf("%s: expected 0x%0h (%0d), seen 0x%0h (%0d)", what, expected, expected, seen, seen));
    endfunction
  endclass

  function automatic void fail(string message);
    tb_log::fail(message);
  endfunction

  function automatic void check(bit condition, string message);
    tb_log::check(condition, message);
  endfunction

  function automatic void check_eq(longint unsigned seen, longint unsigned expected, string what);
    tb_log::check_eq(seen, expected, what);
  endfunction

  function automatic session_cfg_t default_cfg();
    session_cfg_t cfg;
    cfg.mode = 0;
    cfg.stop_on_fail = 0;
    cfg.slices = 1;
    cfg.pats = 256;
    cfg.chain_len = 150;
    cfg.pulses = '{2, 2, 2, 2};
    cfg.group_mask = 0;
    cfg.stagger = 0;
    cfg.launch = 0;
    cfg.phase = 0;
    cfg.qch_retries = 3;
    cfg.retry_wait = 16;
    cfg.reset_hold = 16;
    cfg.wake_abort = 0;
    cfg.qtimeout = 32'h1_0000;
    cfg.otp_base = 0;
    cfg.otp_retries = 2;
    cfg.pready_timeout = 16;
    cfg.diag_enable = 0;
    cfg.tp_enable = 0;
    cfg.ate_tp = '0;
    return cfg;
  endfunction

  // register words
  function automatic logic [31:0] session_word(session_cfg_t cfg);
    return 32'(cfg.mode & 3) | (32'(cfg.stop_on_fail) << 2) | (32'(cfg.slices & 63) << 4)
        | (32'(cfg.pats & 2047) << 10) | (32'(cfg.chain_len & 255) << 24);
  endfunction

  function automatic logic [31:0] capture_word(session_cfg_t cfg);
    logic [31:0] word;
    word = (32'(cfg.group_mask & 15) << 16) | (32'(cfg.stagger) << 20) | (32'(cfg.launch) << 21);
    for (int g = 0; g < 4; g++) word |= 32'(cfg.pulses[g] & 15) << (4 * g);
    return word;
  endfunction

  function automatic logic [31:0] qch_word(session_cfg_t cfg);
    return 32'(cfg.qch_retries & 15) | (32'(cfg.retry_wait & 255) << 8)
        | (32'(cfg.reset_hold & 255) << 16) | (32'(cfg.wake_abort) << 31);
  endfunction

  function automatic logic [31:0] otp_word(session_cfg_t cfg);
    return 32'(cfg.otp_retries & 15) | (32'(cfg.pready_timeout & 255) << 8);
  endfunction

  // launch-on-capture train length and window, which ATE sessions and K_MIN
  // use whatever LAUNCH holds
  function automatic int unsigned train_length(session_cfg_t cfg);
    int unsigned sum;
    int unsigned peak;
    sum = 0;
    peak = 0;
    for (int g = 0; g < 4; g++) begin
      if (!cfg.group_mask[g]) begin
        sum += cfg.pulses[g];
        if (cfg.pulses[g] > peak) peak = cfg.pulses[g];
      end
    end
    return cfg.stagger ? sum : peak;
  endfunction

  function automatic int unsigned window_length(session_cfg_t cfg);
    return train_length(cfg) + 4;
  endfunction

  // train and window of an lbist session, one pulse and three cycles in LOS
  localparam int unsigned LOS_TRAIN = 1;
  localparam int unsigned LOS_WINDOW = 3;

  function automatic int unsigned lbist_train(session_cfg_t cfg);
    return cfg.launch ? LOS_TRAIN : train_length(cfg);
  endfunction

  function automatic int unsigned lbist_window(session_cfg_t cfg);
    return cfg.launch ? LOS_WINDOW : window_length(cfg);
  endfunction

  function automatic longint unsigned slice_length(session_cfg_t cfg);
    longint unsigned c;
    longint unsigned p;
    c = cfg.chain_len;
    p = cfg.pats;
    return (p + 1) * c + p * lbist_window(cfg) + K_SLICE;
  endfunction

  function automatic longint unsigned predict(session_cfg_t cfg, int unsigned slices);
    return K_ENTER + slices * slice_length(cfg) + K_EXIT_FIXED + cfg.reset_hold;
  endfunction

  // edge E of an exit that starts at x0
  function automatic longint exit_end(session_cfg_t cfg, longint x0);
    return x0 + K_EXIT_FIXED + cfg.reset_hold;
  endfunction

  // group g pulses in capture train cycle t
  function automatic bit train_pulse(session_cfg_t cfg, int unsigned g, int unsigned t);
    int unsigned length;
    int unsigned start;
    if (cfg.group_mask[g]) return 0;
    if (cfg.launch) return t == 0;
    length = train_length(cfg);
    if (!cfg.stagger) return t >= length - cfg.pulses[g] && t < length;
    start = 0;
    for (int h = 0; h < int'(g); h++) if (!cfg.group_mask[h]) start += cfg.pulses[h];
    return t >= start && t < start + cfg.pulses[g];
  endfunction

  // configuration rules of RUN
  function automatic bit cfg_valid(session_cfg_t cfg, int unsigned slices);
    longint unsigned budget;
    if (cfg.mode > 1) return 0;
    if (cfg.chain_len < 1 || cfg.chain_len > 150) return 0;
    if (cfg.pats < 16 || cfg.pats > 1024 || cfg.pats % 16 != 0) return 0;
    if (cfg.mode == 1 && (cfg.slices < 1 || cfg.slices > 32)) return 0;
    for (int g = 0; g < 4; g++) if (cfg.pulses[g] < 1 || cfg.pulses[g] > 4) return 0;
    if (cfg.group_mask == 15) return 0;
    if (cfg.launch && cfg.stagger) return 0;
    if (cfg.launch && cfg.phase != 0) return 0;
    if (cfg.reset_hold == 0 || cfg.qtimeout == 0 || cfg.pready_timeout == 0) return 0;
    if (slices > 1) begin
      budget = (cfg.otp_retries + 1) * (cfg.tp_enable ? PREFETCH_WORDS_TP : PREFETCH_WORDS)
          * (cfg.pready_timeout + 2) + 16;
      if (slice_length(cfg) < budget) return 0;
    end
    if (cfg.diag_enable) begin
      budget = (cfg.otp_retries + 1) * 3 * (cfg.pready_timeout + 2) + 16;
      if (16 * (cfg.chain_len + lbist_window(cfg)) < budget) return 0;
    end
    return 1;
  endfunction

  // zlib crc-32 over little-endian words
  function automatic logic [31:0] crc32_words(logic [31:0] words[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (words[n]) begin
      for (int b = 0; b < 32; b++) begin
        if (crc[0] ^ words[n][b]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  class tb_records;
    // seed record words 0 to 7 and final record words 8 to 10 of one record set
    static function void record_set(logic [63:0] seed, logic [159:0] mask, logic [63:0] golden,
                                    ref logic [31:0] words[11]);
      logic [31:0] data[$];
      data = {seed[31:0], seed[63:32], mask[31:0], mask[63:32], mask[95:64], mask[127:96], mask[159:128]};
      foreach (data[n]) words[n] = data[n];
      words[7] = crc32_words(data);
      data = {golden[31:0], golden[63:32]};
      words[8] = data[0];
      words[9] = data[1];
      words[10] = crc32_words(data);
    endfunction

    // record set with TP_ENABLE set
    static function void record_set_tp(logic [63:0] seed, logic [159:0] mask, logic [31:0] tp_en,
                                       logic [31:0] obs_mask, logic [63:0] golden, ref logic [31:0] words[13]);
      logic [31:0] data[$];
      data = {seed[31:0], seed[63:32], mask[31:0], mask[63:32], mask[95:64], mask[127:96], mask[159:128], tp_en,
              obs_mask};
      foreach (data[n]) words[n] = data[n];
      words[9] = crc32_words(data);
      data = {golden[31:0], golden[63:32]};
      words[10] = data[0];
      words[11] = data[1];
      words[12] = crc32_words(data);
    endfunction
  endclass

  // memories of the domain: memory 0 is the coefficient memory of the core under test, the
  // others are testbench models, each clocked by dom_clk[MEM_GROUP[m]]
  localparam int unsigned MEMORIES = 4;
  localparam int unsigned MEM_WORDS[MEMORIES] = '{32, 4096, 48, 100};
  localparam int unsigned MEM_WIDTH[MEMORIES] = '{4, 32, 16, 9};
  localparam int unsigned MEM_LATENCY[MEMORIES] = '{1, 2, 2, 1};
  localparam int unsigned MEM_GROUP[MEMORIES] = '{0, 1, 2, 3};

  // fault kinds of the memory models and the case files
  localparam int MF_STUCK = 0;
  localparam int MF_TRANSITION = 1;
  localparam int MF_INVERSION = 2;
  localparam int MF_IDEMPOTENT = 3;
  localparam int MF_STATE = 4;
  localparam int MF_ADDRESS = 5;
  localparam int MF_STAGE_STUCK = 6;
  localparam int MF_STAGE_HOLD = 7;

  // memory bist status bits
  localparam int unsigned ST_MBIST_FAIL = 20;
  localparam logic [31:0] ST_MBIST_MASK = 32'h07F0_0000;

  // march operations and programs
  localparam int unsigned MB_R0 = 0;
  localparam int unsigned MB_R1 = 1;
  localparam int unsigned MB_W0 = 2;
  localparam int unsigned MB_W1 = 3;
  localparam int unsigned MB_UP = 0;
  localparam int unsigned MB_DOWN = 1;

  typedef struct {
    logic [3:0] enable;
    bit stop_on_fail;
    int unsigned seg_words;
    int unsigned words[MEMORIES];
    int unsigned width[MEMORIES];
    int unsigned latency[MEMORIES];
    int unsigned group[MEMORIES];
    int unsigned elements;
    bit background;
    logic [15:0] element[8];
  } mbist_cfg_t;

  function automatic logic [15:0] march_element(int unsigned order, int unsigned ops, int unsigned op0,
                                                int unsigned op1 = 0, int unsigned op2 = 0, int unsigned op3 = 0);
    return 16'(order & 1) | (16'(ops & 7) << 4) | (16'(op0 & 3) << 8) | (16'(op1 & 3) << 10)
        | (16'(op2 & 3) << 12) | (16'(op3 & 3) << 14);
  endfunction

  // reset values, memory descriptors of the domain's memories, every enable clear
  function automatic mbist_cfg_t default_mbist();
    mbist_cfg_t mbist;
    mbist.enable = '0;
    mbist.stop_on_fail = 0;
    mbist.seg_words = 512;
    for (int m = 0; m < MEMORIES; m++) begin
      mbist.words[m] = MEM_WORDS[m];
      mbist.width[m] = MEM_WIDTH[m];
      mbist.latency[m] = MEM_LATENCY[m];
      mbist.group[m] = MEM_GROUP[m];
    end
    mbist.elements = 6;
    mbist.background = 0;
    mbist.element = '{16'h0210, 16'h0C20, 16'h0920, 16'h0C21, 16'h0921, 16'h0010, 16'h0000, 16'h0000};
    return mbist;
  endfunction

  function automatic logic [31:0] cfg_mbist_word(mbist_cfg_t mbist);
    return 32'(mbist.enable) | (32'(mbist.stop_on_fail) << 4) | (32'(mbist.seg_words & 16'h1FFF) << 8);
  endfunction

  function automatic logic [31:0] mbist_mem_word(mbist_cfg_t mbist, int unsigned m);
    return 32'(mbist.words[m] & 16'h1FFF) | (32'(mbist.width[m] & 63) << 16) | (32'(mbist.latency[m] & 3) << 24)
        | (32'(mbist.group[m] & 3) << 28);
  endfunction

  function automatic logic [31:0] mbist_march_word(mbist_cfg_t mbist);
    return 32'(mbist.elements & 15) | (32'(mbist.background) << 4);
  endfunction

  // xorshift stream for bus-functional models
  function automatic logic [31:0] xorshift(inout logic [31:0] state);
    if (state == 0) state = 32'h2545_F491;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

endpackage
