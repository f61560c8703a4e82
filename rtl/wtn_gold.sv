module wtn_gold
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic rst_sys_n,

    wtn_gold_if.gold   gold,
    wtn_ctrl_if.cfg_rd ctrl,

    output logic        otp_psel,
    output logic        otp_penable,
    output logic        otp_pwrite,
    output logic [31:0] otp_paddr,
    output logic [31:0] otp_pwdata,
    output logic [ 3:0] otp_pstrb,
    output logic [ 2:0] otp_pprot,
    input  logic [31:0] otp_prdata,
    input  logic        otp_pready,
    input  logic        otp_pslverr
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned DEPTH = 2;
  localparam int unsigned SET_WORD_W = $clog2(OTP_SET_WORDS);
  localparam int unsigned RECORD_WORD_W = $clog2(OTP_SEED_WORDS_TP);
  localparam int unsigned SIG_DATA_WORDS = LFSR_WIDTH / WORD_W;
  localparam logic [WORD_W-1:0] CRC_INIT = '1;

  localparam cfg_otp_t OTP_FIELDS = '0;
  localparam int unsigned RETRY_W = $bits(OTP_FIELDS.retries);
  localparam int unsigned TIMEOUT_W = $bits(OTP_FIELDS.pready_timeout);

  typedef logic [RECORD_WORD_W-1:0] record_word_t;
  typedef logic [SET_WORD_W-1:0] set_word_t;

  typedef enum logic [1:0] {
    RECORD_SEED,
    RECORD_FINAL,
    RECORD_INTERVAL
  } record_e;

  typedef enum logic [2:0] {
    ENGINE_IDLE,
    ENGINE_SETUP,
    ENGINE_ACCESS,
    ENGINE_CHECK,
    ENGINE_DRAIN,
    ENGINE_OPEN
  } engine_e;

  // record-set queue
  logic [DEPTH-1:0] set_valid;
  logic [DEPTH-1:0] set_done;
  logic [DEPTH-1:0] set_error;
  logic [SLICE_W-1:0] set_slice[DEPTH];
  logic [LFSR_WIDTH-1:0] set_seed[DEPTH];
  logic [NUM_CHAINS-1:0] set_mask[DEPTH];
  logic [LFSR_WIDTH-1:0] set_golden[DEPTH];
  logic [NUM_TP-1:0] set_tp_en[DEPTH];
  logic [NUM_TP-1:0] set_obs_mask[DEPTH];
  logic set_head;
  logic set_tail;
  logic set_full;
  logic set_fill;
  logic set_pending;
  logic set_pop;
  logic set_push;

  // interval buffer and stream
  logic [DEPTH-1:0] int_valid;
  logic [DEPTH-1:0] int_failed;
  logic [LFSR_WIDTH-1:0] int_buffer[DEPTH];
  logic int_head;
  logic int_tail;
  logic [SLICE_W-1:0] stream_slice;
  logic [INTERVAL_W:0] stream_count;
  logic [INTERVAL_W:0] stream_next;
  logic stream_pending;
  logic stream_first_done;
  logic stream_primed;

  // fetch engine
  engine_e engine_state;
  engine_e engine_next;
  record_e job_record;
  logic job_tp;
  record_e next_record;
  logic job_slot;
  logic [SLICE_W-1:0] job_slice;
  logic [SLICE_W-1:0] next_slice;
  set_word_t job_base;
  set_word_t next_base;
  record_word_t job_word;
  record_word_t next_word;
  record_word_t record_last;
  logic [RETRY_W-1:0] job_attempt;
  logic [TIMEOUT_W-1:0] wait_count;
  logic [RETRY_W-1:0] otp_retries;
  logic [TIMEOUT_W-1:0] otp_timeout;
  logic timeout_reached;
  logic abandon;
  logic start_set;
  logic start_interval;
  logic record_good;
  logic record_retry;
  logic record_fail;
  logic record_ok;
  logic seed_zero;
  logic job_finish;

  // word pipeline and crc
  logic word_valid;
  logic word_error;
  record_word_t word_index;
  logic [WORD_W-1:0] word_data;
  logic [WORD_W-1:0] crc_state;
  logic [WORD_W-1:0] crc_next;

  logic err_strobe;
  logic [SLICE_W-1:0] err_slice_q;

  assign otp_retries = ctrl.cfg.otp.retries;
  assign otp_timeout = ctrl.cfg.otp.pready_timeout;

  // queue pointers
  assign set_full = &set_valid;
  // a full queue only takes a fetch together with a pop, into the freed head slot
  assign set_tail = (set_valid[set_head] && !set_full) ? ~set_head : set_head;
  assign set_pop = gold.consume & set_valid[set_head] & set_done[set_head];
  assign set_push = gold.fetch & (~set_full | set_pop);

  always_comb begin
    set_fill = set_head;
    set_pending = 1'b0;
    if (set_valid[set_head] && !set_done[set_head]) begin
      set_pending = 1'b1;
    end else if (set_valid[~set_head] && !set_done[~set_head]) begin
      set_fill = ~set_head;
      set_pending = 1'b1;
    end
  end

  assign int_tail = int_valid[int_head] ? ~int_head : int_head;
  assign stream_pending = (stream_next != stream_count) & ~&int_valid;

  // record checks
  always_comb begin
    if (job_record != RECORD_SEED) record_last = record_word_t'(OTP_SIG_WORDS - 1);
    else if (job_tp) record_last = record_word_t'(OTP_SEED_WORDS_TP - 1);
    else record_last = record_word_t'(OTP_SEED_WORDS - 1);
  end
  assign seed_zero = (job_record == RECORD_SEED) && (set_seed[job_slot] == '0);
  assign record_ok = !word_error && (word_index == record_last) && (word_data == ~crc_state)
      && !seed_zero;
  assign timeout_reached = ({1'b0, wait_count} + 1'b1) >= {1'b0, otp_timeout};
  assign abandon = gold.cancel | (gold.int_start & (job_record == RECORD_INTERVAL));

  // engine next state
  always_comb begin
    engine_next = engine_state;
    start_set = 1'b0;
    start_interval = 1'b0;
    record_good = 1'b0;
    record_retry = 1'b0;
    record_fail = 1'b0;
    next_record = job_record;
    next_slice = job_slice;
    next_base = job_base;
    next_word = '0;

    case (engine_state)
      ENGINE_IDLE: begin
        if (set_pending && !gold.cancel) begin
          start_set   = 1'b1;
          next_record = RECORD_SEED;
          next_slice  = set_slice[set_fill];
          next_base   = set_word_t'(OTP_SEED_WORD);
          engine_next = ENGINE_SETUP;
        end else if (stream_pending && !gold.cancel && !gold.int_start) begin
          start_interval = 1'b1;
          next_record = RECORD_INTERVAL;
          next_slice = stream_slice;
          next_base = set_word_t'(OTP_INTERVAL_WORD)
              + set_word_t'(stream_next) * set_word_t'(OTP_SIG_WORDS);
          engine_next = ENGINE_SETUP;
        end
      end

      ENGINE_SETUP: engine_next = abandon ? ENGINE_DRAIN : ENGINE_ACCESS;

      ENGINE_ACCESS: begin
        if (abandon) begin
          engine_next = otp_pready ? ENGINE_IDLE : ENGINE_DRAIN;
        end else if (otp_pready) begin
          if (otp_pslverr || job_word == record_last) begin
            engine_next = ENGINE_CHECK;
          end else begin
            next_word   = job_word + 1'b1;
            engine_next = ENGINE_SETUP;
          end
        end else if (timeout_reached) begin
          record_fail = 1'b1;
          engine_next = ENGINE_OPEN;
        end
      end

      ENGINE_CHECK: begin
        if (abandon) begin
          engine_next = ENGINE_IDLE;
        end else if (record_ok) begin
          record_good = 1'b1;
          if (job_record == RECORD_SEED) begin
            next_record = RECORD_FINAL;
            next_base   = set_word_t'(job_tp ? OTP_FINAL_WORD_TP : OTP_FINAL_WORD);
            engine_next = ENGINE_SETUP;
          end else begin
            engine_next = ENGINE_IDLE;
          end
        end else if (job_attempt < otp_retries) begin
          record_retry = 1'b1;
          engine_next  = ENGINE_SETUP;
        end else begin
          record_fail = 1'b1;
          engine_next = ENGINE_IDLE;
        end
      end

      ENGINE_DRAIN, ENGINE_OPEN: begin
        if (otp_pready) engine_next = ENGINE_IDLE;
      end

      default: engine_next = ENGINE_IDLE;
    endcase
  end

  assign job_finish = record_fail | (record_good & (job_record != RECORD_SEED));

  wtn_crc32 u_crc32 (
      .crc_in (crc_state),
      .data   (word_data),
      .crc_out(crc_next)
  );

  // rst follows rst_sys_n only through the synchronizer stages, and after a one-cycle reset it
  // rises only after rst_sys_n is high again, so the raw input and a flop set by it keep the
  // master idle from the first cycle of a system reset until rst has taken over
  logic select;
  logic enable;
  logic reset_pending;

  always_ff @(posedge clk or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      reset_pending <= 1'b1;
    end else begin
      reset_pending <= 1'b0;
    end
  end

  assign otp_psel = select && rst_sys_n && !reset_pending && !rst;
  assign otp_penable = enable && rst_sys_n && !reset_pending && !rst;

  // engine and apb master
  always_ff @(posedge clk) begin
    if (rst) begin
      engine_state <= ENGINE_IDLE;
      select <= 1'b0;
      enable <= 1'b0;
      otp_paddr <= '0;
      job_record <= RECORD_SEED;
      job_tp <= 1'b0;
      job_slot <= 1'b0;
      job_slice <= '0;
      job_base <= '0;
      job_word <= '0;
      job_attempt <= '0;
      wait_count <= '0;
      word_valid <= 1'b0;
      word_error <= 1'b0;
      word_index <= '0;
      word_data <= '0;
      crc_state <= CRC_INIT;
      err_strobe <= 1'b0;
      err_slice_q <= '0;
    end else begin
      engine_state <= engine_next;
      select <= engine_next inside {ENGINE_SETUP, ENGINE_ACCESS, ENGINE_DRAIN, ENGINE_OPEN};
      enable <= engine_next inside {ENGINE_ACCESS, ENGINE_DRAIN, ENGINE_OPEN};

      if (engine_state == ENGINE_ACCESS && !otp_pready) begin
        wait_count <= wait_count + 1'b1;
      end else begin
        wait_count <= '0;
      end

      word_valid <= (engine_state == ENGINE_ACCESS) && otp_pready && !abandon;
      if (engine_state == ENGINE_ACCESS && otp_pready) begin
        word_data  <= otp_prdata;
        word_error <= otp_pslverr;
        word_index <= job_word;
      end

      if (word_valid && word_index != record_last) begin
        crc_state <= crc_next;
      end

      if (engine_next == ENGINE_SETUP) begin
        otp_paddr <= {ctrl.cfg.otp_base, 2'b00}
            + WORD_W'({next_slice, next_base + set_word_t'(next_word), 2'b00});
        job_record <= next_record;
        job_slice <= next_slice;
        job_base <= next_base;
        job_word <= next_word;
      end

      if (start_set || start_interval || record_retry || record_good) begin
        crc_state <= CRC_INIT;
      end
      if (start_set || start_interval || record_good) begin
        job_attempt <= '0;
      end else if (record_retry) begin
        job_attempt <= job_attempt + 1'b1;
      end
      // the record layout of a set follows CFG_TP as its fetch starts
      if (start_set) begin
        job_slot <= set_fill;
        job_tp <= ctrl.cfg.tp.enable;
      end
      if (start_interval) job_slot <= int_tail;

      err_strobe <= record_fail;
      if (record_fail) err_slice_q <= job_slice;
    end
  end

  // queue and interval buffer
  always_ff @(posedge clk) begin
    if (rst) begin
      set_valid <= '0;
      set_done  <= '0;
      set_error <= '0;
      set_head  <= 1'b0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        set_slice[entry]  <= '0;
        set_seed[entry]   <= '0;
        set_mask[entry]   <= '0;
        set_golden[entry] <= '0;
        set_tp_en[entry] <= '0;
        set_obs_mask[entry] <= '1;
        int_buffer[entry] <= '0;
      end
      int_valid <= '0;
      int_failed <= '0;
      int_head <= 1'b0;
      stream_slice <= '0;
      stream_count <= '0;
      stream_next <= '0;
      stream_first_done <= 1'b0;
      stream_primed <= 1'b0;
    end else begin
      // incoming words
      if (word_valid && word_index != record_last) begin
        case (job_record)
          RECORD_SEED: begin
            if (word_index < record_word_t'(SIG_DATA_WORDS)) begin
              set_seed[job_slot][WORD_W*word_index+:WORD_W] <= word_data;
            end else if (word_index < record_word_t'(OTP_TP_EN_WORD)) begin
              set_mask[job_slot][WORD_W*(32'(word_index)-SIG_DATA_WORDS)+:WORD_W] <= word_data;
            end else if (word_index == record_word_t'(OTP_TP_EN_WORD)) begin
              set_tp_en[job_slot] <= word_data;
            end else if (word_index == record_word_t'(OTP_TP_MASK_WORD)) begin
              set_obs_mask[job_slot] <= word_data;
            end
          end
          RECORD_FINAL: set_golden[job_slot][WORD_W*word_index[0]+:WORD_W] <= word_data;
          RECORD_INTERVAL: int_buffer[job_slot][WORD_W*word_index[0]+:WORD_W] <= word_data;
          default: ;
        endcase
      end

      // without test points a set keeps no enables and masks every observation point
      if (start_set) begin
        set_tp_en[set_fill] <= '0;
        set_obs_mask[set_fill] <= '1;
      end

      // record sets
      if (gold.cancel) begin
        set_valid <= '0;
        set_done  <= '0;
        set_error <= '0;
        if (gold.fetch) begin
          set_valid[set_head] <= 1'b1;
          set_slice[set_head] <= gold.fetch_slice;
        end
      end else begin
        if (set_pop) begin
          set_valid[set_head] <= 1'b0;
          set_done[set_head] <= 1'b0;
          set_head <= ~set_head;
        end
        if (set_push) begin
          set_valid[set_tail] <= 1'b1;
          set_done[set_tail]  <= 1'b0;
          set_error[set_tail] <= 1'b0;
          set_slice[set_tail] <= gold.fetch_slice;
        end
        if (job_finish && job_record != RECORD_INTERVAL) begin
          set_done[job_slot]  <= 1'b1;
          set_error[job_slot] <= record_fail;
        end
      end

      // interval records
      if (gold.cancel || gold.int_start) begin
        int_valid <= '0;
        int_failed <= '0;
        stream_next <= '0;
        stream_count <= gold.int_start ? gold.int_count : '0;
        if (gold.int_start) stream_slice <= gold.int_slice;
        stream_first_done <= 1'b0;
        stream_primed <= gold.int_start && gold.int_count == '0;
      end else begin
        if (gold.int_consume && int_valid[int_head]) begin
          int_valid[int_head] <= 1'b0;
          int_head <= ~int_head;
        end
        if (start_interval) stream_next <= stream_next + 1'b1;
        if (job_finish && job_record == RECORD_INTERVAL) begin
          int_valid[job_slot]  <= 1'b1;
          int_failed[job_slot] <= record_fail;
          if (record_fail) stream_next <= stream_count;
          // a failed record ends the stream, so it primes it as well
          stream_first_done <= 1'b1;
          if (record_fail || stream_first_done || stream_count == 1) stream_primed <= 1'b1;
        end
      end
    end
  end

  // outputs
  assign gold.rec_ready = set_valid[set_head] & set_done[set_head];
  assign gold.rec_error = set_error[set_head];
  assign gold.rec_slice = set_slice[set_head];
  assign gold.rec_seed = set_seed[set_head];
  assign gold.rec_mask = set_mask[set_head];
  assign gold.rec_golden = set_golden[set_head];
  assign gold.rec_tp_en = set_tp_en[set_head];
  assign gold.rec_obs_mask = set_obs_mask[set_head];

  assign gold.int_ready = int_valid[int_head];
  assign gold.int_error = int_failed[int_head];
  assign gold.int_primed = stream_primed;
  assign gold.int_sig = int_buffer[int_head];

  assign gold.busy = (engine_state != ENGINE_IDLE) | set_pending | stream_pending;
  assign gold.otp_open = engine_state inside {ENGINE_DRAIN, ENGINE_OPEN};
  assign gold.err_now = err_strobe;
  assign gold.err_slice = err_slice_q;

  assign otp_pwrite = 1'b0;
  assign otp_pwdata = '0;
  assign otp_pstrb = '0;
  assign otp_pprot = '0;

endmodule
