package wtn_pkg;

  // geometry
  localparam int unsigned NUM_CHAINS = 160;
  localparam int unsigned MAX_CHAIN_LEN = 150;
  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned LFSR_WIDTH = 64;
  localparam int unsigned ATE_CHANNELS = 8;
  localparam int unsigned MAX_SLICES = 32;
  localparam int unsigned MIN_PATS = 16;
  localparam int unsigned MAX_PATS = 1024;
  localparam int unsigned INTERVAL_PATS = 16;
  localparam int unsigned MAX_INTERVALS = MAX_PATS / INTERVAL_PATS;
  localparam int unsigned MAX_PULSES = 4;
  // test points: control point k forced by dom_tp_en[k], observation point k in group k / 8
  localparam int unsigned NUM_TP = 32;
  localparam int unsigned TP_PER_GROUP = NUM_TP / NUM_GROUPS;
  // memory bist: memories on the test bus, march elements and operations, bus widths
  localparam int unsigned MB_MEMORIES = 4;
  localparam int unsigned MB_ELEMENTS = 8;
  localparam int unsigned MB_OPS = 4;
  localparam int unsigned MB_ADDR_W = 12;
  localparam int unsigned MB_DATA_W = 32;
  localparam int unsigned MB_WORDS_W = MB_ADDR_W + 1;
  localparam int unsigned MB_MAX_SEGMENTS = 32;

  localparam int unsigned LEN_W = 8;
  localparam int unsigned SLICE_W = $clog2(MAX_SLICES);
  localparam int unsigned SLICES_W = SLICE_W + 1;
  localparam int unsigned PATS_W = $clog2(MAX_PATS) + 1;
  localparam int unsigned INTERVAL_W = $clog2(MAX_INTERVALS);
  localparam int unsigned PULSE_W = 3;
  localparam int unsigned COUNT_W = 32;

  // polynomials: x^64 + x^4 + x^3 + x + 1 for both
  // prpg is a fibonacci lfsr shifting toward bit 63, new bit 0 = s63^s62^s60^s59
  localparam logic [LFSR_WIDTH-1:0] PRPG_TAPS = 64'hD800_0000_0000_0000;
  // misr is a galois register shifting toward bit 63
  localparam logic [LFSR_WIDTH-1:0] MISR_POLY = 64'h0000_0000_0000_001B;

  // session timing, in clk_sys cycles
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned K_ENTER = 5;
  localparam int unsigned K_SLICE = 4;
  localparam int unsigned K_EXIT_FIXED = 11;
  localparam int unsigned SE_SETTLE = 2;
  // launch-on-shift: one capture pulse at a+1, then LOS_SETTLE edges without pulse before the shift
  localparam int unsigned LOS_TRAIN = 1;
  localparam int unsigned LOS_SETTLE = 2;
  localparam logic LAUNCH_LOC = 1'b0;
  localparam int unsigned RESET_SETTLE = 8;
  // checked by the bound checkers
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned CMD_MAX_WAIT = 16;
  // verilator lint_on UNUSEDPARAM

  // otp record layout, in 32-bit words from the slice's record set
  localparam int unsigned OTP_SET_WORDS = 256;
  localparam int unsigned OTP_SEED_WORD = 0;
  localparam int unsigned OTP_SEED_WORDS = 8;
  localparam int unsigned OTP_FINAL_WORD = 8;
  localparam int unsigned OTP_SIG_WORDS = 3;
  localparam int unsigned OTP_INTERVAL_WORD = 16;
  // with CFG_TP.TP_ENABLE set the seed record carries two more words, the slice's
  // control-point enables and observation mask, and the final signature record follows it
  localparam int unsigned OTP_TP_WORDS = 2;
  localparam int unsigned OTP_TP_EN_WORD = 7;
  localparam int unsigned OTP_TP_MASK_WORD = 8;
  localparam int unsigned OTP_SEED_WORDS_TP = OTP_SEED_WORDS + OTP_TP_WORDS;
  localparam int unsigned OTP_FINAL_WORD_TP = OTP_FINAL_WORD + OTP_TP_WORDS;
  // words of a slice's seed and final signature records, read by the prefetch
  localparam int unsigned OTP_PREFETCH_WORDS = OTP_SEED_WORDS + OTP_SIG_WORDS;
  localparam int unsigned OTP_PREFETCH_WORDS_TP = OTP_SEED_WORDS_TP + OTP_SIG_WORDS;
  localparam logic [31:0] CRC32_POLY = 32'h04C1_1DB7;

  // apb register map
  localparam int unsigned APB_ADDR_W = 12;
  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  localparam apb_addr_t ADDR_ID = 12'h000;
  localparam apb_addr_t ADDR_CFG_SESSION = 12'h004;
  localparam apb_addr_t ADDR_CFG_CAPTURE = 12'h008;
  localparam apb_addr_t ADDR_CFG_QCH = 12'h00C;
  localparam apb_addr_t ADDR_CFG_QTIMEOUT = 12'h010;
  localparam apb_addr_t ADDR_CFG_OTP_BASE = 12'h014;
  localparam apb_addr_t ADDR_CFG_OTP = 12'h018;
  localparam apb_addr_t ADDR_CFG_DIAG = 12'h01C;
  localparam apb_addr_t ADDR_CMD = 12'h020;
  localparam apb_addr_t ADDR_STATUS = 12'h024;
  localparam apb_addr_t ADDR_PREDICT = 12'h028;
  localparam apb_addr_t ADDR_CYCLES = 12'h02C;
  localparam apb_addr_t ADDR_FAIL_MAP = 12'h030;
  localparam apb_addr_t ADDR_ERR = 12'h034;
  localparam apb_addr_t ADDR_FAULT = 12'h038;
  localparam apb_addr_t ADDR_IRQ_EN = 12'h03C;
  localparam apb_addr_t ADDR_IRQ_STATUS = 12'h040;
  localparam apb_addr_t ADDR_DIAG = 12'h044;
  localparam apb_addr_t ADDR_DIAG_ROW = 12'h048;
  localparam apb_addr_t ADDR_MISR_LO = 12'h04C;
  localparam apb_addr_t ADDR_MISR_HI = 12'h050;
  localparam apb_addr_t ADDR_COMP_STATUS = 12'h054;
  localparam apb_addr_t ADDR_CFG_SHIFT = 12'h058;
  localparam apb_addr_t ADDR_CFG_TP = 12'h05C;
  localparam apb_addr_t ADDR_DIAG_DATA = 12'h060;
  localparam apb_addr_t ADDR_DIAG_OBS = 12'h074;
  localparam apb_addr_t ADDR_ATE_MASK = 12'h080;
  localparam apb_addr_t ADDR_ATE_TP = 12'h094;
  localparam apb_addr_t ADDR_CFG_MBIST = 12'h0A0;
  localparam apb_addr_t ADDR_MBIST_MEM = 12'h0A4;
  localparam apb_addr_t ADDR_MBIST_MARCH = 12'h0B4;
  localparam apb_addr_t ADDR_MBIST_ELEM = 12'h0B8;
  localparam apb_addr_t ADDR_MBIST_STATUS = 12'h0D8;
  localparam int unsigned MBIST_STATUS_WORDS = 3;
  localparam int unsigned MASK_WORDS = NUM_CHAINS / 32;

  localparam logic [31:0] ID_VALUE = 32'h5754_4E01;
  localparam logic [31:0] IDCODE_VALUE = 32'h1574_E0A3;

  // tap instructions
  localparam int unsigned IR_W = 4;
  typedef enum logic [IR_W-1:0] {
    IR_IDCODE = 4'h1,
    IR_COMP_MODE = 4'h8,
    IR_IJTAG_ACCESS = 4'h9,
    IR_BYPASS = 4'hF
  } ir_e;
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;

  // register network
  localparam int unsigned SEGMENTS = 4;
  localparam int unsigned SEGMENT_W = 46;

  typedef struct packed {
    logic err;
    logic [31:0] data;
    apb_addr_t addr;
    logic write;
  } segment_t;

  // ate compression
  localparam logic [ATE_CHANNELS-1:0] ATE_START_CODE = 8'hA5;
  localparam int unsigned MASK_LOAD_CYCLES = 4;
  localparam int unsigned MASK_LIST_LEN = 3;
  localparam int unsigned K_MIN_BASE = 20;

  typedef enum logic [1:0] {
    ATE_MASK_NONE = 2'd0,
    ATE_MASK_LISTED = 2'd1,
    ATE_MASK_OBSERVE_FIRST = 2'd2
  } ate_mask_mode_e;

  typedef struct packed {
    logic [5:0] reserved_31_26;
    logic [1:0] mode;
    logic [MASK_LIST_LEN-1:0][7:0] chain;
  } ate_mask_word_t;

  localparam int unsigned COMP_CFG_W = 36;

  typedef struct packed {
    logic stop;
    logic [15:0] patterns;
    logic [5:0] k;
    logic [3:0] warmup;
    logic [LEN_W-1:0] chain_len;
    logic start;
  } comp_cfg_t;

  typedef struct packed {
    logic [7:0] k_min;
    logic reserved_7;
    logic k_small;
    logic ended;
    logic overrun;
    logic refused;
    logic running;
    logic entered;
    logic requested;
  } comp_status_t;

  // diagnosis capture buffer: one row of 160 bits per unloading shift
  // read by the diagnosis checker and benches
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned DIAG_ROWS = MAX_CHAIN_LEN;
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned DIAG_DATA_WORDS = NUM_CHAINS / 32;
  localparam int unsigned DIAG_WORD_W = $clog2(DIAG_DATA_WORDS);
  // diagnosis read word DIAG_DATA_WORDS is DIAG_OBS, the captured pattern's observation register
  localparam logic [DIAG_WORD_W-1:0] DIAG_OBS_WORD = DIAG_WORD_W'(DIAG_DATA_WORDS);

  // register fields
  typedef enum logic [1:0] {
    MODE_SLICE = 2'd0,
    MODE_KEYON = 2'd1
  } mode_e;

  typedef struct packed {
    logic [LEN_W-1:0] chain_len;
    logic [2:0] reserved_23_21;
    logic [PATS_W-1:0] pats;
    logic [SLICES_W-1:0] slices;
    logic reserved_3;
    logic stop_on_fail;
    logic [1:0] mode;
  } cfg_session_t;

  typedef struct packed {
    logic launch;
    logic stagger;
    logic [NUM_GROUPS-1:0] group_mask;
    logic [NUM_GROUPS-1:0][PULSE_W:0] pulses;
  } cfg_capture_t;

  // bit g set: group g shifts on the falling clk_sys edge in lbist sessions
  typedef struct packed {logic [NUM_GROUPS-1:0] phase;} cfg_shift_t;

  typedef struct packed {logic enable;} cfg_tp_t;

  // memory bist
  typedef enum logic [1:0] {
    MB_R0 = 2'd0,
    MB_R1 = 2'd1,
    MB_W0 = 2'd2,
    MB_W1 = 2'd3
  } mb_op_e;

  typedef struct packed {
    logic [11:0] reserved_31_20;
    logic [MB_WORDS_W-1:0] seg_words;
    logic [2:0] reserved_7_5;
    logic stop_on_fail;
    logic [MB_MEMORIES-1:0] enable;
  } cfg_mbist_t;

  typedef struct packed {
    logic [1:0] reserved_31_30;
    logic [1:0] group;
    logic [1:0] reserved_27_26;
    logic [1:0] latency;
    logic [1:0] reserved_23_22;
    logic [5:0] width;
    logic [2:0] reserved_15_13;
    logic [MB_WORDS_W-1:0] words;
  } mbist_mem_t;

  typedef struct packed {
    logic [26:0] reserved_31_5;
    logic background;
    logic [3:0] elements;
  } mbist_march_t;

  typedef struct packed {
    logic [15:0] reserved_31_16;
    logic [MB_OPS-1:0][1:0] codes;
    logic reserved_7;
    logic [2:0] ops;
    logic [2:0] reserved_3_1;
    logic order;
  } mbist_elem_t;

  typedef struct packed {
    cfg_mbist_t cfg;
    mbist_mem_t [MB_MEMORIES-1:0] mem;
    mbist_march_t march;
    mbist_elem_t [MB_ELEMENTS-1:0] elem;
  } cfg_mb_t;

  // first failure and progress, as in MBIST_STATUS0 and MBIST_STATUS2
  typedef struct packed {
    logic [MB_ADDR_W-1:0] address;
    logic [1:0] operation;
    logic [3:0] step;
    logic [1:0] memory;
    logic address_test;
  } mb_position_t;

  typedef struct packed {
    logic [3:0] reserved_31_28;
    logic [SLICE_W-1:0] slice;
    mb_position_t position;
    logic reserved_1;
    logic valid;
  } mbist_status0_t;

  typedef struct packed {
    logic [3:0] reserved_31_28;
    logic [SLICE_W-1:0] segment;
    mb_position_t position;
    logic complete;
    logic issued;
  } mbist_status2_t;

  typedef struct packed {
    logic wake_abort;
    logic [6:0] reserved_30_24;
    logic [7:0] reset_hold;
    logic [7:0] retry_wait;
    logic [3:0] reserved_7_4;
    logic [3:0] retries;
  } cfg_qch_t;

  typedef struct packed {
    logic [7:0] pready_timeout;
    logic [3:0] reserved_7_4;
    logic [3:0] retries;
  } cfg_otp_t;

  typedef struct packed {
    cfg_session_t session;
    cfg_capture_t capture;
    cfg_shift_t shift;
    cfg_qch_t qch;
    logic [23:0] qtimeout;
    logic [29:0] otp_base;
    cfg_otp_t otp;
    logic diag_enable;
    logic [NUM_CHAINS-1:0] ate_mask;
    cfg_tp_t tp;
    logic [NUM_TP-1:0] ate_tp;
    cfg_mb_t mbist;
  } cfg_t;

  localparam cfg_session_t CFG_SESSION_RESET = '{
      chain_len: 8'd150,
      reserved_23_21: '0,
      pats: 11'd256,
      slices: 6'd1,
      reserved_3: 1'b0,
      stop_on_fail: 1'b0,
      mode: MODE_SLICE
  };
  localparam cfg_capture_t CFG_CAPTURE_RESET = '{
      launch: LAUNCH_LOC,
      stagger: 1'b0,
      group_mask: '0,
      pulses: {4'd2, 4'd2, 4'd2, 4'd2}
  };
  localparam cfg_shift_t CFG_SHIFT_RESET = '{phase: '0};
  localparam cfg_tp_t CFG_TP_RESET = '{enable: 1'b0};
  localparam cfg_mbist_t CFG_MBIST_RESET = '{
      reserved_31_20: '0,
      seg_words: 13'd512,
      reserved_7_5: '0,
      stop_on_fail: 1'b0,
      enable: '0
  };
  localparam mbist_mem_t MBIST_MEM_RESET = '{
      reserved_31_30: '0,
      group: 2'd0,
      reserved_27_26: '0,
      latency: 2'd1,
      reserved_23_22: '0,
      width: 6'd32,
      reserved_15_13: '0,
      words: 13'd4096
  };
  localparam mbist_march_t MBIST_MARCH_RESET = '{reserved_31_5: '0, background: 1'b0, elements: 4'd6};
  // march c-: up(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) up(r0)
  localparam logic [MB_ELEMENTS-1:0][31:0] MBIST_ELEM_RESET = {
    32'h0000_0000, 32'h0000_0000, 32'h0000_0010, 32'h0000_0921,
    32'h0000_0C21, 32'h0000_0920, 32'h0000_0C20, 32'h0000_0210
  };
  localparam cfg_qch_t CFG_QCH_RESET = '{
      wake_abort: 1'b0,
      reserved_30_24: '0,
      reset_hold: 8'd16,
      retry_wait: 8'd16,
      reserved_7_4: '0,
      retries: 4'd3
  };
  localparam logic [23:0] CFG_QTIMEOUT_RESET = 24'h01_0000;
  localparam cfg_otp_t CFG_OTP_RESET = '{pready_timeout: 8'd16, reserved_7_4: '0, retries: 4'd2};

  // commands
  typedef enum logic [3:0] {
    CMD_NOP = 4'd0,
    CMD_RUN = 4'd1,
    CMD_RUN_SLICE = 4'd2,
    CMD_ABORT = 4'd3,
    CMD_CLEAR = 4'd4
  } cmd_op_e;

  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    cmd_op_e op;
  } cmd_t;

  // errors
  typedef enum logic [3:0] {
    ERR_NONE = 4'd0,
    ERR_CFG = 4'd1,
    ERR_OTP = 4'd2,
    ERR_DENIED = 4'd3,
    ERR_QTIMEOUT = 4'd4,
    ERR_WATCHDOG = 4'd5
  } err_code_e;

  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    err_code_e code;
  } err_t;

  // session phase as seen in STATUS.PHASE
  typedef enum logic [3:0] {
    PHASE_IDLE = 4'd0,
    PHASE_FETCH = 4'd1,
    PHASE_QUIESCE = 4'd2,
    PHASE_DENY_WAIT = 4'd3,
    PHASE_ENTER = 4'd4,
    PHASE_SHIFT = 4'd5,
    PHASE_CAPTURE = 4'd6,
    PHASE_SLICE_END = 4'd7,
    PHASE_EXIT = 4'd8,
    PHASE_RELEASE = 4'd9,
    PHASE_ATE = 4'd10,
    PHASE_LOCKOUT = 4'd11
  } phase_e;

  typedef struct packed {
    logic ate;
    logic diag_session;
    logic wake_seen;
    logic [SLICE_W-1:0] slice;
    phase_e phase;
    logic otp_open;
    logic ready;
    logic diag_pending;
    logic aborted;
    logic fail;
    logic pass;
    logic done;
    logic busy;
  } status_t;

  typedef struct packed {
    logic [9:0] pattern;
    logic [INTERVAL_W-1:0] interval;
    logic [SLICE_W-1:0] slice;
    logic invalid;
    logic no_fail;
    logic valid;
  } diag_t;

  // launch-on-capture train length T and window W = T + 2 x SE_SETTLE, whatever LAUNCH holds:
  // ate capture windows and K_MIN use these
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [4:0] train_length(cfg_capture_t capture);
    logic [4:0] sum;
    logic [4:0] peak;
    sum  = '0;
    peak = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!capture.group_mask[g]) begin
        sum = sum + 5'(capture.pulses[g]);
        if (5'(capture.pulses[g]) > peak) peak = 5'(capture.pulses[g]);
      end
    end
    return capture.stagger ? sum : peak;
  endfunction

  function automatic logic [5:0] capture_window(cfg_capture_t capture);
    return 6'(train_length(capture)) + 6'(2 * SE_SETTLE);
  endfunction

  // lbist capture train, window and the window step of the first train cycle: in launch-on-shift
  // one pulse one period after the launch edge, T = 1 and W = T + 2
  function automatic logic [4:0] lbist_train_length(cfg_capture_t capture);
    return capture.launch ? 5'(LOS_TRAIN) : train_length(capture);
  endfunction

  function automatic logic [5:0] lbist_window(cfg_capture_t capture);
    return capture.launch ? 6'(LOS_TRAIN + LOS_SETTLE) : capture_window(capture);
  endfunction

  function automatic logic [1:0] lbist_train_start(cfg_capture_t capture);
    return capture.launch ? 2'd0 : 2'(SE_SETTLE);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // smallest ate capture window K_MIN = 20 + ceil(W / 2), in tester cycles
  // every group's train is 1 to MAX_PULSES pulses long
  function automatic logic pulses_valid(logic [NUM_GROUPS-1:0][PULSE_W:0] pulses);
    logic valid;
    valid = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if ((pulses[g] == '0) || (pulses[g] > (PULSE_W + 1)'(MAX_PULSES))) begin
        valid = 1'b0;
      end
    end
    return valid;
  endfunction

  function automatic logic [7:0] ate_k_min(cfg_capture_t capture);
    return 8'(K_MIN_BASE) + 8'((7'(capture_window(capture)) + 7'd1) >> 1);
  endfunction

  // memory bist: A_m, the bit length of WORDS - 1
  function automatic logic [3:0] mb_address_bits(input logic [MB_WORDS_W-1:0] words);
    logic [MB_WORDS_W-1:0] top;
    top = words - MB_WORDS_W'(1);
    mb_address_bits = '0;
    for (int b = 0; b < MB_WORDS_W; b++) begin
      if (top[b]) mb_address_bits = 4'(b + 1);
    end
  endfunction

endpackage
