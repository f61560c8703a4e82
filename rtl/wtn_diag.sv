module wtn_diag
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,

    wtn_diag_if.diag diag_if,
    wtn_misr_if.diag misr_if
);

  localparam int unsigned BUFFER_DEPTH = 1 << LEN_W;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned PATTERN_LOW_W = $clog2(INTERVAL_PATS);

  // schedule
  logic pending;
  logic waiting;
  logic request;
  logic running;
  logic [SLICE_W-1:0] slice;
  logic first_fail;
  logic release_now;

  // intervals of the running session
  logic [INTERVAL_W-1:0] interval_count;
  logic located;
  logic [INTERVAL_W-1:0] fail_interval;

  // result
  diag_t result;
  diag_t result_next;

  // capture buffer
  logic take;
  logic take_last;
  logic write;
  logic [LEN_W-1:0] write_row;
  logic [LEN_W-1:0] rows_held;
  logic [NUM_CHAINS-1:0] buffer_data;
  logic [NUM_TP-1:0] obs_held;
  // not a state machine: yosys fsm extraction asserts on this register
  (* fsm_encoding = "none" *) logic [DIAG_WORD_W-1:0] read_word;
  logic read_blank;
  logic [WORD_W-1:0] read_value;

  // schedule
  assign first_fail  = diag_if.slice_fail && !pending;
  // a release in the failure's own cycle belongs to the failing session
  assign release_now = diag_if.released && (waiting || first_fail);

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= 1'b0;
      waiting <= 1'b0;
      request <= 1'b0;
      running <= 1'b0;
      slice   <= '0;
    end else if (pending && diag_if.session_end) begin
      pending <= 1'b0;
      waiting <= 1'b0;
      request <= 1'b0;
      running <= 1'b0;
    end else begin
      if (first_fail) begin
        pending <= 1'b1;
        slice   <= diag_if.fail_slice;
      end
      if (release_now) begin
        waiting <= 1'b0;
        request <= 1'b1;
      end else if (first_fail) begin
        waiting <= 1'b1;
      end
      if (pending && diag_if.session_start) begin
        request <= 1'b0;
        running <= 1'b1;
      end
    end
  end

  // first failing interval
  always_ff @(posedge clk) begin
    if (rst) begin
      interval_count <= '0;
      located <= 1'b0;
      fail_interval <= '0;
    end else if (diag_if.session_start) begin
      interval_count <= '0;
      located <= 1'b0;
      fail_interval <= '0;
    end else if (running && misr_if.interval_done) begin
      interval_count <= interval_count + 1'b1;
      if (misr_if.interval_fail && !located) begin
        located <= 1'b1;
        fail_interval <= interval_count;
      end
    end
  end

  // result at the session end
  always_comb begin
    result_next = '0;
    result_next.slice = slice;
    result_next.valid = located;
    result_next.invalid = diag_if.session_invalid || !diag_if.session_complete;
    result_next.no_fail = !located && !result_next.invalid;
    if (located) begin
      result_next.interval = fail_interval;
      result_next.pattern  = {fail_interval, {PATTERN_LOW_W{1'b1}}};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      result <= '0;
    end else if (pending && diag_if.session_end) begin
      result <= result_next;
    end else if (diag_if.clear) begin
      result <= '0;
    end
  end

  // capture of the interval's last pattern, aligned with the misr step
  always_ff @(posedge clk) begin
    if (rst) begin
      take <= 1'b0;
      take_last <= 1'b0;
    end else begin
      take <= running && !located && misr_if.unload && misr_if.interval_unload;
      take_last <= misr_if.pattern_last;
    end
  end

  assign write = take && misr_if.capture_valid;

  // rows of the held pattern, and the observation register taken into the misr with them
  always_ff @(posedge clk) begin
    if (rst) begin
      write_row <= '0;
      rows_held <= '0;
      obs_held  <= '0;
    end else if (diag_if.session_start) begin
      write_row <= '0;
      rows_held <= '0;
      obs_held  <= '0;
    end else if (write) begin
      write_row <= take_last ? '0 : write_row + 1'b1;
      rows_held <= write_row + 1'b1;
      obs_held  <= misr_if.obs_data;
    end
  end

  wtn_ram_1p #(
      .WIDTH(NUM_CHAINS),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk  (clk),
      .en   (write || diag_if.read),
      .we   (write),
      .addr (write ? write_row : diag_if.read_row),
      .wdata(misr_if.capture_data),
      .rdata(buffer_data)
  );

  // read: 0 without a located interval, and a buffer word outside the rows written for it.
  // DIAG_OBS ignores the row. A word past DIAG_OBS selects nothing in the mux below.
  always_ff @(posedge clk) begin
    if (rst) begin
      read_word  <= '0;
      read_blank <= 1'b1;
    end else if (diag_if.read) begin
      read_word  <= diag_if.read_word;
      read_blank <= !result.valid ||
          ((diag_if.read_word != DIAG_OBS_WORD) && (diag_if.read_row >= rows_held));
    end
  end

  always_comb begin
    read_value = '0;
    for (int word = 0; word < DIAG_DATA_WORDS; word++) begin
      if (read_word == DIAG_WORD_W'(word)) read_value = buffer_data[WORD_W*word+:WORD_W];
    end
    if (read_word == DIAG_OBS_WORD) read_value = obs_held;
  end

  assign diag_if.read_data = read_blank ? '0 : read_value;
  assign diag_if.pending = pending;
  assign diag_if.request = request;
  assign diag_if.slice = slice;
  assign diag_if.result = result;
  // irq_status.diag is set at edge e together with done
  assign diag_if.ev_diag = pending && diag_if.session_end;

  // verilator lint_off UNUSEDSIGNAL
  // the interval and slice marks are implied by interval_unload and pattern_last
  logic unused;
  assign unused = ^{misr_if.interval_last, misr_if.slice_last};
  // verilator lint_on UNUSEDSIGNAL

endmodule
