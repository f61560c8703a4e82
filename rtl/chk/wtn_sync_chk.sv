module wtn_sync_chk #(
    parameter int unsigned WIDTH = 32,
    parameter bit SRC_ASYNC_RESET = 1'b0,
    parameter bit DST_CLOCK_STOPS = 1'b0
) (
    input logic             src_clk,
    input logic             src_rst,
    input logic             dst_clk,
    input logic             dst_rst,
    input logic             src_ready,
    input logic             request,
    input logic             acknowledge_seen,
    input logic [WIDTH-1:0] word,
    input logic             take,
    input logic             acknowledge,
    input logic             request_dst,
    input logic             src_in_reset_dst,
    input logic             delivering,
    input logic             settled,
    input logic             dst_valid,
    input logic [WIDTH-1:0] dst_data
);

  logic src_reset_seen;
  logic [WIDTH-1:0] dst_data_last;
  logic dst_rst_last;
  logic delivered;
  logic [1:0] waiting;

  // an asynchronous source reset can come and go between two edges, so it is held to the next one
  if (SRC_ASYNC_RESET) begin : g_async
    always_ff @(posedge src_clk or posedge src_rst) begin
      if (src_rst) begin
        src_reset_seen <= 1'b1;
      end else begin
        src_reset_seen <= 1'b0;
      end
    end
  end else begin : g_sync
    assign src_reset_seen = src_rst;
  end

  // source side
  a_ready_idle :
  assert property (@(posedge src_clk) disable iff (src_reset_seen) src_ready |-> !request);

  a_request_held :
  assert property (@(posedge src_clk) disable iff (src_reset_seen)
      request && !acknowledge_seen |=> request);

  a_word_stable :
  assert property (@(posedge src_clk) disable iff (src_reset_seen) request |=> $stable(word));

  // destination side
  a_valid_single :
  assert property (@(posedge dst_clk) disable iff (dst_rst) dst_valid |=> !dst_valid);

  a_no_valid_in_source_reset :
  assert property (@(posedge dst_clk) disable iff (dst_rst) dst_valid |-> !src_in_reset_dst);

  a_no_take_in_source_reset :
  assert property (@(posedge dst_clk) disable iff (dst_rst) take |-> !src_in_reset_dst);

  always_ff @(posedge dst_clk) begin
    dst_data_last <= dst_data;
    dst_rst_last  <= dst_rst;
  end

  a_data_with_valid :
  assert property (@(posedge dst_clk) disable iff (dst_rst)
      dst_data != dst_data_last |-> delivering || dst_rst_last);

  // acknowledged only after a delivery sampled outside a destination reset, checked through
  // that reset too because the acknowledge is not reset
  a_acknowledge_after_delivery :
  assert property (@(posedge dst_clk) !acknowledge ##1 acknowledge |-> $past(
      dst_valid && !dst_rst
  ));

  // the word was settled for a whole destination cycle when it was taken
  a_word_settled :
  assert property (@(posedge dst_clk) disable iff (dst_rst) take |-> $stable(word));

  // nothing corrupted, nothing duplicated, and a request seen is taken within three cycles
  a_delivered_word :
  assert property (@(posedge dst_clk) disable iff (dst_rst) dst_valid |-> dst_data == word);

  // No reset: like the acknowledge, the flag must outlast a destination reset. It is cleared
  // while the destination settles, because a clock stopped through that reset leaves it at its
  // power-up value. Where the destination clock can stop, the source is reset with the
  // destination, so no request is pending across that reset.
  always_ff @(posedge dst_clk) begin
    if (!request_dst || !settled) begin
      delivered <= 1'b0;
    end else if (dst_valid && !dst_rst) begin
      delivered <= 1'b1;
    end
    if (dst_rst || src_in_reset_dst || !request_dst || acknowledge || delivering || !settled) begin
      waiting <= '0;
    end else if (waiting != '1) begin
      waiting <= waiting + 1'b1;
    end
  end

  a_delivered_once :
  assert property (@(posedge dst_clk) disable iff (dst_rst) dst_valid |-> !delivered);

  a_request_taken :
  assert property (@(posedge dst_clk) disable iff (dst_rst) waiting != '1);

  // A destination clock that stops through its reset leaves the request synchronizer at its
  // power-up value, so nothing is taken before the fourth edge from one that samples the reset.
  if (DST_CLOCK_STOPS) begin : g_dst_stops
    logic [1:0] since_reset;

    always_ff @(posedge dst_clk) begin
      if (dst_rst) begin
        since_reset <= '0;
      end else if (since_reset != 2'd2) begin
        since_reset <= since_reset + 1'b1;
      end
    end

    a_take_after_reset :
    assert property (@(posedge dst_clk) take |-> since_reset == 2'd2);
  end

endmodule

bind wtn_sync_handshake wtn_sync_chk #(
    .WIDTH(WIDTH),
    .SRC_ASYNC_RESET(SRC_ASYNC_RESET),
    .DST_CLOCK_STOPS(DST_CLOCK_STOPS)
) u_sync_chk (
    .src_clk         (src_clk),
    .src_rst         (src_rst),
    .dst_clk         (dst_clk),
    .dst_rst         (dst_rst),
    .src_ready       (src_ready),
    .request         (request),
    .acknowledge_seen(acknowledge_seen),
    .word            (word),
    .take            (take),
    .acknowledge     (acknowledge),
    .request_dst     (request_dst),
    .src_in_reset_dst(src_in_reset_dst),
    .delivering      (delivering),
    .settled         (settled),
    .dst_valid       (dst_valid),
    .dst_data        (dst_data)
);

bind wtn_sync_pulse wtn_sync_pulse_chk u_sync_pulse_chk (
    .src_clk  (src_clk),
    .src_rst  (src_rst),
    .src_pulse(src_pulse),
    .dst_clk  (dst_clk),
    .dst_rst  (dst_rst),
    .dst_pulse(dst_pulse)
);
