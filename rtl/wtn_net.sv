module wtn_net
  import wtn_pkg::*;
#(
    localparam int unsigned DATA_W = 32
) (
    // jtag side, driven by the tap while IJTAG_ACCESS is selected
    input  logic tck,
    input  logic trst_n,
    // asynchronous source reset of the request handshake, synchronous reset elsewhere
    // verilator lint_off SYNCASYNCNET
    input  logic tap_reset,
    // verilator lint_on SYNCASYNCNET
    input  logic select,
    input  logic capture,
    input  logic shift,
    input  logic update,
    input  logic tdi,
    output logic tdo,

    // system side, second access port of the register file
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   jtag_reset,
    output logic                   net_valid,
    output logic                   net_write,
    output apb_addr_t              net_addr,
    output logic      [DATA_W-1:0] net_wdata,
    input  logic                   net_ready,
    input  logic      [DATA_W-1:0] net_rdata,
    input  logic                   net_error
);

  localparam int unsigned SLOT_W = $clog2(SEGMENTS);
  localparam int unsigned WORD_BYTES = DATA_W / 8;
  localparam int unsigned HOLD_W = 3;
  localparam logic [HOLD_W-1:0] RESET_HOLD = 3'd4;

  typedef struct packed {
    logic write;
    apb_addr_t addr;
    logic [DATA_W-1:0] data;
  } access_t;

  typedef struct packed {
    logic [SEGMENTS-1:0] open;
    access_t [SEGMENTS-1:0] access;
  } request_t;

  typedef struct packed {
    logic err;
    logic [DATA_W-1:0] data;
  } answer_t;

  typedef answer_t [SEGMENTS-1:0] answers_t;

  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_ACCESS,
    ENGINE_ANSWER
  } engine_e;

  localparam apb_addr_t MBIST_CFG_LAST =
      ADDR_MBIST_ELEM + apb_addr_t'(WORD_BYTES * (MB_ELEMENTS - 1));
  localparam apb_addr_t MBIST_STATUS_LAST =
      ADDR_MBIST_STATUS + apb_addr_t'(WORD_BYTES * (MBIST_STATUS_WORDS - 1));

  // segment address ranges, in SIB order
  function automatic logic in_segment(input logic [SLOT_W-1:0] slot, input apb_addr_t addr);
    unique case (slot)
      2'd0:
      return (addr >= ADDR_CFG_SESSION && addr <= ADDR_CMD)
          || (addr >= ADDR_CFG_MBIST && addr <= MBIST_CFG_LAST);
      2'd1:
      return (addr >= ADDR_STATUS && addr <= ADDR_COMP_STATUS)
          || (addr >= ADDR_MBIST_STATUS && addr <= MBIST_STATUS_LAST);
      2'd2:
      return addr == ADDR_DIAG || addr == ADDR_DIAG_ROW || addr == ADDR_DIAG_OBS
          || (addr >= ADDR_DIAG_DATA
          && addr <= ADDR_DIAG_DATA + apb_addr_t'(WORD_BYTES * (DIAG_DATA_WORDS - 1)));
      default:
      return addr == ADDR_CFG_CAPTURE || addr == ADDR_CFG_SHIFT || addr == ADDR_CFG_TP
          || addr == ADDR_ATE_TP || (addr >= ADDR_ATE_MASK
          && addr <= ADDR_ATE_MASK + apb_addr_t'(WORD_BYTES * (MASK_WORDS - 1)));
    endcase
  endfunction

  // jtag side
  logic [SEGMENTS:0] chain;
  logic [SEGMENTS-1:0] open;
  segment_t [SEGMENTS-1:0] word;
  segment_t [SEGMENTS-1:0] capture_word;

  logic update_now;
  logic send;
  logic sent;
  logic request_ready;
  request_t request;
  logic answer_valid;
  answers_t answers;
  logic busy_sync;

  logic pending;
  logic busy_seen;
  logic [SEGMENTS-1:0] sent_mask;
  logic [SEGMENTS-1:0] sent_write;
  logic [SEGMENTS-1:0] dropped;
  apb_addr_t [SEGMENTS-1:0] last_addr;
  logic [SEGMENTS-1:0] result_err;
  logic [SEGMENTS-1:0][DATA_W-1:0] result_data;

  // sib chain, SIB3 next to tdi and SIB0 next to tdo
  assign chain[SEGMENTS] = tdi;

  for (genvar i = 0; i < SEGMENTS; i++) begin : g_sib
    wtn_sib u_sib (
        .tck         (tck),
        .trst_n      (trst_n),
        .clear       (tap_reset),
        .select      (select),
        .capture     (capture),
        .shift       (shift),
        .update      (update),
        .scan_in     (chain[i+1]),
        .scan_out    (chain[i]),
        .open        (open[i]),
        .capture_word(capture_word[i]),
        .word        (word[i])
    );
  end

  assign tdo = chain[0];

  // capture loads the last answer, or ERR while one is outstanding or an update was dropped
  always_comb begin
    for (int i = 0; i < SEGMENTS; i++) begin
      logic waiting;
      waiting = pending && sent_mask[i];
      capture_word[i].write = 1'b0;
      capture_word[i].addr = last_addr[i];
      capture_word[i].data = waiting ? '0 : result_data[i];
      capture_word[i].err = result_err[i] || dropped[i] || waiting;
    end
  end

  // Every segment that was in the chain during the scan sends its word at Update-DR. The
  // words go out together and are taken in SIB order in the system domain.
  assign update_now = select && update;
  assign send = update_now && (|open) && !pending && !busy_sync;
  assign sent = send && request_ready;

  always_comb begin
    request.open = open;
    for (int i = 0; i < SEGMENTS; i++) begin
      request.access[i] = '{write: word[i].write, addr: word[i].addr, data: word[i].data};
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      pending <= 1'b0;
      busy_seen <= 1'b0;
      sent_mask <= '0;
      sent_write <= '0;
      dropped <= '0;
      last_addr <= '0;
      result_err <= '0;
      result_data <= '0;
    end else if (tap_reset) begin
      pending <= 1'b0;
      busy_seen <= 1'b0;
      sent_mask <= '0;
      sent_write <= '0;
      dropped <= '0;
      last_addr <= '0;
      result_err <= '0;
      result_data <= '0;
    end else begin
      if (sent) begin
        pending   <= 1'b1;
        busy_seen <= 1'b0;
        sent_mask <= open;
        for (int i = 0; i < SEGMENTS; i++) begin
          if (open[i]) begin
            last_addr[i]  <= word[i].addr;
            sent_write[i] <= word[i].write;
          end
        end
      end else if (pending) begin
        if (answer_valid) begin
          pending <= 1'b0;
          for (int i = 0; i < SEGMENTS; i++) begin
            if (sent_mask[i]) begin
              result_err[i] <= answers[i].err;
              if (!sent_write[i]) begin
                result_data[i] <= answers[i].data;
              end
            end
          end
        end else if (busy_seen && !busy_sync) begin
          // the system domain went idle without an answer, so a system reset took the words
          pending <= 1'b0;
          for (int i = 0; i < SEGMENTS; i++) begin
            if (sent_mask[i]) begin
              result_err[i] <= 1'b1;
            end
          end
        end
        if (busy_sync) begin
          busy_seen <= 1'b1;
        end
      end

      for (int i = 0; i < SEGMENTS; i++) begin
        if (update_now && open[i] && !sent) begin
          dropped[i] <= 1'b1;
        end else if (select && capture && open[i]) begin
          dropped[i] <= 1'b0;
        end
      end
    end
  end

  // crossings
  request_t request_sys;
  logic request_delivered;
  answers_t answers_sys;
  logic answer_offer;
  logic answer_ready;
  logic answer_src_rst;
  logic busy_out;
  logic busy_echo;

  wtn_sync_handshake #(
      .WIDTH($bits(request_t)),
      .SRC_ASYNC_RESET(1'b1)
  ) u_request_handshake (
      .src_clk         (tck),
      .src_rst         (tap_reset),
      .src_valid       (send),
      .src_data        (request),
      .src_ready       (request_ready),
      .dst_clk         (clk),
      .dst_rst         (rst),
      .src_in_reset_dst(jtag_reset),
      .dst_valid       (request_delivered),
      .dst_data        (request_sys)
  );

  // an answer held across a jtag reset would reach the cleared segments, so the reset drops it
  assign answer_src_rst = rst || jtag_reset;

  wtn_sync_handshake #(
      .WIDTH($bits(answers_t)),
      .DST_CLOCK_STOPS(1'b1),
      .SRC_ASYNC_RESET(1'b0)
  ) u_answer_handshake (
      .src_clk         (clk),
      .src_rst         (answer_src_rst),
      .src_valid       (answer_offer),
      .src_data        (answers_sys),
      .src_ready       (answer_ready),
      .dst_clk         (tck),
      .dst_rst         (tap_reset),
      .src_in_reset_dst(1'b0),
      .dst_valid       (answer_valid),
      .dst_data        (answers)
  );

  wtn_sync #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b1)
  ) u_busy_sync (
      .clk(tck),
      .rst(tap_reset),
      .d  (busy_out),
      .q  (busy_sync)
  );

  wtn_sync #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_busy_echo (
      .clk(clk),
      .rst(rst),
      .d  (busy_sync),
      .q  (busy_echo)
  );

  // system side
  engine_e engine;
  logic [SEGMENTS-1:0] remaining;
  logic [SLOT_W-1:0] slot;
  access_t current;
  logic in_range;
  logic slot_done;
  logic [HOLD_W-1:0] hold;

  always_comb begin
    slot = '0;
    for (int i = SEGMENTS - 1; i >= 0; i--) begin
      if (remaining[i]) begin
        slot = SLOT_W'(i);
      end
    end
  end

  assign current   = request_sys.access[slot];
  assign in_range  = in_segment(slot, current.addr);

  assign net_valid = engine == ENGINE_ACCESS && (|remaining) && in_range;
  assign net_write = current.write;
  assign net_addr  = current.addr;
  assign net_wdata = current.data;
  assign slot_done = engine == ENGINE_ACCESS && (|remaining) && (!in_range || net_ready);

  // words of one update are applied whole, also when a jtag reset comes meanwhile
  always_ff @(posedge clk) begin
    if (rst) begin
      engine <= ENGINE_IDLE;
      remaining <= '0;
      answers_sys <= '0;
    end else begin
      unique case (engine)
        ENGINE_IDLE: begin
          if (request_delivered) begin
            engine <= ENGINE_ACCESS;
            remaining <= request_sys.open;
            answers_sys <= '0;
          end
        end
        ENGINE_ACCESS: begin
          if (remaining == '0) begin
            engine <= ENGINE_ANSWER;
          end else if (slot_done) begin
            remaining[slot] <= 1'b0;
            answers_sys[slot].err <= !in_range || net_error;
            answers_sys[slot].data <= (in_range && !net_error && !current.write) ? net_rdata : '0;
          end
        end
        ENGINE_ANSWER: begin
          if (jtag_reset || answer_ready) begin
            engine <= ENGINE_IDLE;
          end
        end
        default: engine <= ENGINE_IDLE;
      endcase
    end
  end

  assign answer_offer = engine == ENGINE_ANSWER && !jtag_reset;

  // Busy is held until the jtag side has seen it, whatever the clock ratio, so it can tell an
  // access lost to a system reset from one still in flight. The short hold after a system reset
  // covers a request that the handshake delivers just after that reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      busy_out <= 1'b1;
      hold <= RESET_HOLD;
    end else begin
      if (hold != '0) begin
        hold <= hold - HOLD_W'(1);
      end
      busy_out <= request_delivered || engine != ENGINE_IDLE || !answer_ready || hold != '0
          || (busy_out && !busy_echo);
    end
  end

endmodule
