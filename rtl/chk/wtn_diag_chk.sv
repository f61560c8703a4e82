module wtn_diag_chk
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic slice_fail,
    input logic released,
    input logic clear,
    input logic session_start,
    input logic session_end,
    input logic request,
    input logic pending,
    input diag_t result,
    input logic ev_diag,
    input logic read,
    input logic [LEN_W-1:0] read_row,
    input logic [DIAG_WORD_W-1:0] read_word,
    input logic [31:0] read_data,

    input logic unload,
    input logic interval_unload,
    input logic pattern_last,
    input logic capture_valid,
    input logic interval_done,
    input logic interval_fail,
    input logic [NUM_TP-1:0] obs_data,

    input logic running,
    input logic located,
    input logic take,
    input logic write,
    input logic [LEN_W-1:0] write_row,
    input logic [LEN_W-1:0] rows_held,
    input logic [NUM_TP-1:0] obs_held
);

  logic [LEN_W:0] rows_in_pattern;
  logic last_row;
  logic [NUM_TP-1:0] obs_captured;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // inputs from the sequencer and the misr
  // a reset of one cycle clears the pending step of an unload taken in that cycle
  a_capture_follows_unload :
  assert property (!$past(rst) |-> capture_valid == $past(unload));

  a_interval_unload_with_unload :
  assert property (interval_unload |-> unload);

  a_start_when_requested :
  assert property (session_start |-> request);

  a_no_read_while_writing :
  assert property (read |-> !write && !running);

  // schedule
  a_pending_from_fail :
  assert property ($rose(pending) |-> $past(slice_fail));

  a_pending_until_end :
  assert property (pending && !session_end |=> pending);

  a_pending_ends_at_end :
  assert property ($fell(pending) |-> $past(session_end));

  a_request_after_release :
  assert property ($rose(request) |-> $past(released) && pending);

  a_request_held :
  assert property (request && !session_start && !session_end |=> request);

  a_request_dropped :
  assert property (session_start |=> !request);

  a_running_is_pending :
  assert property (running |-> pending && !request);

  // capture buffer: one write per capture of an interval's last pattern, none after the freeze
  a_write_per_capture :
  assert property (capture_valid && take |-> write);

  a_write_is_capture :
  assert property (write |-> capture_valid && take);

  a_take_marks_interval :
  assert property (take |-> $past(unload && interval_unload && running));

  a_no_write_after_freeze :
  assert property (located |-> !write);

  a_row_in_range :
  assert property (write |-> write_row < LEN_W'(DIAG_ROWS));

  a_rows_held :
  assert property (write |=> rows_held == $past(write_row) + 1'b1);

  // rows of one pattern, counted apart from the design's row register
  always_ff @(posedge clk) begin
    if (rst) begin
      last_row <= 1'b0;
    end else begin
      last_row <= pattern_last;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || session_start) begin
      rows_in_pattern <= '0;
    end else if (write) begin
      rows_in_pattern <= last_row ? '0 : rows_in_pattern + 1'b1;
    end
  end

  a_row_order :
  assert property (write |-> (LEN_W + 1)'(write_row) == rows_in_pattern);

  // observation register of the captured interval, kept apart from the design register
  always_ff @(posedge clk) begin
    if (rst || session_start) begin
      obs_captured <= '0;
    end else if (capture_valid && take) begin
      obs_captured <= obs_data;
    end
  end

  a_obs_one_per_pattern :
  assert property (write && rows_in_pattern != '0 |-> obs_data == obs_captured);

  a_obs_frozen :
  assert property (located && !session_start |=> $stable(obs_held));

  a_obs_held :
  assert property (obs_held == obs_captured);

  a_obs_read :
  assert property (read && read_word == DIAG_OBS_WORD && result.valid |=> read_data == obs_captured);

  c_obs_read :
  cover property (read && read_word == DIAG_OBS_WORD ##1 read_data != '0);

  // result
  a_result_stable :
  assert property (!(pending && session_end) && !clear |=> $stable(result));

  a_ev_diag_at_end :
  assert property (ev_diag == (pending && session_end));

  a_result_exclusive :
  assert property (!(result.no_fail && (result.valid || result.invalid)));

  a_result_pattern :
  assert property (result.valid |-> result.pattern == {result.interval, 4'hF});

  a_interval_needs_session :
  assert property (interval_done |-> running || !pending);

  // reads
  a_blank_rows :
  assert property (read && read_word != DIAG_OBS_WORD && read_row >= LEN_W'(DIAG_ROWS)
    |=> read_data == '0);

  a_blank_without_location :
  assert property (read && !result.valid |=> read_data == '0);

  a_known :
  assert property (!$isunknown({pending, request, result, ev_diag}));

  c_located :
  cover property (located && interval_done && interval_fail);
  c_back_to_back_rows :
  cover property (write ##1 write);
  c_read_after_session :
  cover property (ev_diag ##[1:$] read);

endmodule

bind wtn_diag wtn_diag_chk u_diag_chk (
    .clk            (clk),
    .rst            (rst),
    .slice_fail     (diag_if.slice_fail),
    .released       (diag_if.released),
    .clear          (diag_if.clear),
    .session_start  (diag_if.session_start),
    .session_end    (diag_if.session_end),
    .request        (diag_if.request),
    .pending        (diag_if.pending),
    .result         (diag_if.result),
    .ev_diag        (diag_if.ev_diag),
    .read           (diag_if.read),
    .read_row       (diag_if.read_row),
    .read_word      (diag_if.read_word),
    .read_data      (diag_if.read_data),
    .unload         (misr_if.unload),
    .interval_unload(misr_if.interval_unload),
    .pattern_last   (misr_if.pattern_last),
    .capture_valid  (misr_if.capture_valid),
    .interval_done  (misr_if.interval_done),
    .interval_fail  (misr_if.interval_fail),
    .obs_data       (misr_if.obs_data),
    .running        (running),
    .located        (located),
    .take           (take),
    .write          (write),
    .write_row      (write_row),
    .rows_held      (rows_held),
    .obs_held       (obs_held)
);
