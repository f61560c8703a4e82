module wtn_sync_handshake #(
    parameter int unsigned WIDTH = 32,
    parameter bit SRC_ASYNC_RESET = 1'b0,
    parameter bit DST_CLOCK_STOPS = 1'b0
) (
    input  logic             src_clk,
    input  logic             src_rst,
    input  logic             src_valid,
    input  logic [WIDTH-1:0] src_data,
    output logic             src_ready,
    input  logic             dst_clk,
    input  logic             dst_rst,
    input  logic             src_in_reset_dst,
    output logic             dst_valid,
    output logic [WIDTH-1:0] dst_data
);

  localparam int unsigned SYNC_STAGES = 2;
  // source edges a reset is held for inside the block, the largest ratio of the source clock
  // to the destination clock (clk_sys to tck)
  localparam int unsigned RESET_EDGES = 4;

  logic                   request;
  logic                   request_next;
  logic                   accept;
  logic [      WIDTH-1:0] word;
  logic [SYNC_STAGES-1:0] acknowledge_src;
  logic                   acknowledge_seen;
  logic [SYNC_STAGES-1:0] busy_src;
  logic                   busy_seen;
  logic                   busy;
  logic                   request_dst;
  logic                   request_seen;
  logic                   acknowledge;
  logic                   take;
  logic                   delivering;
  logic                   settled;
  logic [RESET_EDGES-2:0] reset_hold;

  // source side
  assign acknowledge_seen = acknowledge_src[SYNC_STAGES-1];
  assign busy_seen = busy_src[SYNC_STAGES-1];
  assign src_ready = ~request & ~acknowledge_seen & ~busy_seen;
  assign accept = src_valid & src_ready;
  assign request_next = accept | (request & ~acknowledge_seen);

  // Both return synchronizers reset to 1, so after any reset the source waits until the
  // destination is seen idle before it takes a new word. The reset is held inside for
  // RESET_EDGES source edges, because a shorter one can end before a slow destination has seen
  // the cut request, and the source would then read idle from before the cut.
  if (SRC_ASYNC_RESET) begin : g_src_async
    // asynchronous clear, so the request is low while tck or clk_tst is not running
    always_ff @(posedge src_clk or posedge src_rst) begin
      if (src_rst) begin
        reset_hold <= '1;
        request <= 1'b0;
        acknowledge_src <= '1;
        busy_src <= '1;
      end else if (reset_hold[0]) begin
        reset_hold <= reset_hold >> 1;
        request <= 1'b0;
        acknowledge_src <= '1;
        busy_src <= '1;
      end else begin
        request <= request_next;
        acknowledge_src <= {acknowledge_src[SYNC_STAGES-2:0], acknowledge};
        busy_src <= {busy_src[SYNC_STAGES-2:0], busy};
      end
    end
  end else begin : g_src_sync
    always_ff @(posedge src_clk) begin
      if (src_rst) begin
        reset_hold <= '1;
      end else begin
        reset_hold <= reset_hold >> 1;
      end
      if (src_rst || reset_hold[0]) begin
        request <= 1'b0;
        acknowledge_src <= '1;
        busy_src <= '1;
      end else begin
        request <= request_next;
        acknowledge_src <= {acknowledge_src[SYNC_STAGES-2:0], acknowledge};
        busy_src <= {busy_src[SYNC_STAGES-2:0], busy};
      end
    end
  end

  // held word, changed only while idle, so a reset never tears it
  always_ff @(posedge src_clk) begin
    if (accept) begin
      word <= src_data;
    end
  end

  // destination side
  // the request synchronizer has no reset, so it carries the real request level through a
  // destination reset
  wtn_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_request_sync (
      .clk(dst_clk),
      .rst(1'b0),
      .d  (request),
      .q  (request_dst)
  );

  // A destination clock that is stopped through its reset (tck) leaves the synchronizer and
  // request_seen at their power-up values. Takes wait until both hold levels sampled since the
  // reset, so a request level that powered up set is never delivered.
  if (DST_CLOCK_STOPS) begin : g_dst_settle
    logic [SYNC_STAGES-1:0] settle;

    always_ff @(posedge dst_clk) begin
      if (dst_rst) begin
        settle <= '0;
      end else begin
        settle <= {settle[SYNC_STAGES-2:0], 1'b1};
      end
    end

    assign settled = settle[SYNC_STAGES-1];
  end else begin : g_dst_running
    assign settled = 1'b1;
  end

  // a word is taken only on a request seen high on two edges after the synchronizer
  assign take = request_dst & request_seen & ~acknowledge & ~delivering & ~dst_rst &
      ~src_in_reset_dst & settled;

  // a delivery that meets the source's reset is dropped, so none is seen while that reset holds
  assign dst_valid = delivering & ~src_in_reset_dst;

  // The acknowledge is raised when the delivery is sampled outside a destination reset, so a
  // delivery that meets the reset is taken again after it. The acknowledge keeps running through
  // a destination reset and is not reset, so a request pending across that reset is taken once
  // it ends and one already delivered is not taken again. A reset acknowledge would be read by
  // the source as the answer to a word it accepted just after the reset. The source's own reset
  // holds the request low, which clears it.
  always_ff @(posedge dst_clk) begin
    request_seen <= request_dst;
    if (dst_valid && !dst_rst) begin
      acknowledge <= 1'b1;
    end else if (!request_dst) begin
      acknowledge <= 1'b0;
    end
  end

  // Busy also covers a request still on its way to a take, which a source reset may have cut.
  // It follows the request and the acknowledge through a destination reset, so the source
  // takes a new word while the destination is in reset and the word is delivered after it.
  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      busy <= acknowledge | request_dst | request_seen;
      delivering <= 1'b0;
      dst_data <= '0;
    end else begin
      busy <= acknowledge | delivering | request_dst | request_seen;
      delivering <= take;
      if (take) begin
        dst_data <= word;
      end
    end
  end

endmodule
