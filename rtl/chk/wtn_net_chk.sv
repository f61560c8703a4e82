module wtn_net_chk
  import wtn_pkg::*;
(
    input logic tck,
    input logic trst_n,
    input logic tap_reset,
    input logic select,
    input logic capture,
    input logic update,
    input logic [SEGMENTS-1:0] open,
    input segment_t [SEGMENTS-1:0] word,
    input logic send,
    input logic sent,
    input logic pending,
    input logic [SEGMENTS-1:0] sent_mask,
    input logic [SEGMENTS-1:0] dropped,
    input logic busy_sync,

    input logic clk,
    input logic rst,
    input logic jtag_reset,
    input logic request_delivered,
    input logic [1:0] engine,
    input logic [SEGMENTS-1:0] remaining,
    input logic [1:0] slot,
    input logic slot_done,
    input logic answer_offer,
    input logic busy_out,
    input logic net_valid,
    input logic net_write,
    input apb_addr_t net_addr,
    input logic [31:0] net_wdata,
    input logic net_ready
);

  localparam logic [1:0] ENGINE_IDLE = 2'd0;

  logic trst_seen;
  logic reset_seen;
  logic [31:0] word_addr;

  // a trst_n pulse can come and go between two edges, so it is held to the next one
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      trst_seen <= 1'b1;
    end else begin
      trst_seen <= 1'b0;
    end
  end

  assign reset_seen = trst_seen || tap_reset;

  // jtag side
  a_trst_closes :
  assert property (@(posedge tck) trst_seen |-> open == '0 && !pending && dropped == '0
      && word == '0);

  a_tlr_closes :
  assert property (@(posedge tck) disable iff (trst_seen)
      tap_reset |=> open == '0 && !pending && dropped == '0 && word == '0);

  a_send_on_update :
  assert property (@(posedge tck) disable iff (reset_seen)
      send |-> select && update && open != '0 && !pending && !busy_sync);

  a_sent_records :
  assert property (@(posedge tck) disable iff (reset_seen) sent |=> pending && sent_mask == $past(
      open
  ));

  a_closed_segment_holds :
  assert property (@(posedge tck) disable iff (reset_seen) open == '0 |=> $stable(word));

  for (genvar i = 0; i < SEGMENTS; i++) begin : g_capture
    a_waiting_capture_err :
    assert property (@(posedge tck) disable iff (reset_seen)
        select && capture && open[i] && pending && sent_mask[i] |=> word[i].err
        && word[i].data == '0 && !word[i].write);
  end

  // system side
  a_no_delivery_while_busy :
  assert property (@(posedge clk) disable iff (rst) request_delivered |-> engine == ENGINE_IDLE);

  a_no_delivery_in_jtag_reset :
  assert property (@(posedge clk) disable iff (rst) request_delivered |-> !jtag_reset);

  a_access_held :
  assert property (@(posedge clk) disable iff (rst)
      net_valid && !net_ready |=> net_valid && $stable(
      net_write
  ) && $stable(
      net_addr
  ) && $stable(
      net_wdata
  ));

  // SIB order: the slot number only rises while one update is worked off
  a_sib_order :
  assert property (@(posedge clk) disable iff (rst) slot_done |=> remaining == '0 || slot > $past(
      slot
  ));

  a_answer_after_accesses :
  assert property (@(posedge clk) disable iff (rst)
      answer_offer |-> remaining == '0 && !net_valid && !jtag_reset);

  a_busy_covers_engine :
  assert property (@(posedge clk) disable iff (rst) engine != ENGINE_IDLE |=> busy_out);

  // segment address ranges, from the register map
  assign word_addr = 32'(net_addr);

  a_range :
  assert property (@(posedge clk) disable iff (rst)
      net_valid |-> (slot == 2'd0 && ((word_addr >= 32'h004 && word_addr <= 32'h020)
      || (word_addr >= 32'h0A0 && word_addr <= 32'h0D4)))
      || (slot == 2'd1 && ((word_addr >= 32'h024 && word_addr <= 32'h054)
      || (word_addr >= 32'h0D8 && word_addr <= 32'h0E0)))
      || (slot == 2'd2 && (word_addr == 32'h044 || word_addr == 32'h048 || word_addr == 32'h074
      || (word_addr >= 32'h060 && word_addr <= 32'h070)))
      || (slot == 2'd3 && (word_addr == 32'h008 || word_addr == 32'h058 || word_addr == 32'h05C
      || word_addr == 32'h094 || (word_addr >= 32'h080 && word_addr <= 32'h090))));

  c_two_segments :
  cover property (@(posedge clk) disable iff (rst) request_delivered && $countones(
      remaining
  ) == 0 ##1 $countones(
      remaining
  ) > 1);

endmodule

bind wtn_net wtn_net_chk u_net_chk (
    .tck              (tck),
    .trst_n           (trst_n),
    .tap_reset        (tap_reset),
    .select           (select),
    .capture          (capture),
    .update           (update),
    .open             (open),
    .word             (word),
    .send             (send),
    .sent             (sent),
    .pending          (pending),
    .sent_mask        (sent_mask),
    .dropped          (dropped),
    .busy_sync        (busy_sync),
    .clk              (clk),
    .rst              (rst),
    .jtag_reset       (jtag_reset),
    .request_delivered(request_delivered),
    .engine           (engine),
    .remaining        (remaining),
    .slot             (slot),
    .slot_done        (slot_done),
    .answer_offer     (answer_offer),
    .busy_out         (busy_out),
    .net_valid        (net_valid),
    .net_write        (net_write),
    .net_addr         (net_addr),
    .net_wdata        (net_wdata),
    .net_ready        (net_ready)
);
