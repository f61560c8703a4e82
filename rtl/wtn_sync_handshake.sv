module wtn_sync_handshake #(
    parameter int unsigned WIDTH = 32,
    parameter bit SRC_ASYNC_RESET = 1'b0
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

  // source side
  assign acknowledge_seen = acknowledge_src[SYNC_STAGES-1];
  assign busy_seen = busy_src[SYNC_STAGES-1];
  assign src_ready = ~request & ~acknowledge_seen & ~busy_seen;
  assign accept = src_valid & src_ready;
  assign request_next = accept | (request & ~acknowledge_seen);

  // both return synchronizers reset to 1, so after any reset the source waits until the
  // destination is seen idle before it takes a new word
  if (SRC_ASYNC_RESET) begin : g_src_async
    // asynchronous clear, so the request is low while tck or clk_tst is not running
    always_ff @(posedge src_clk or posedge src_rst) begin
      if (src_rst) begin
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
  wtn_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_request_sync (
      .clk(dst_clk),
      .rst(dst_rst),
      .d  (request),
      .q  (request_dst)
  );

  // a word is taken only on a request seen high on two edges after the synchronizer
  assign take = request_dst & request_seen & ~acknowledge & ~src_in_reset_dst;

  // acknowledge resets to 1, so a request in flight across a destination reset is dropped
  // busy also covers a request still on its way to a take, which a source reset may have cut
  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      request_seen <= 1'b1;
      acknowledge <= 1'b1;
      busy <= 1'b1;
      dst_valid <= 1'b0;
      dst_data <= '0;
    end else begin
      request_seen <= request_dst;
      busy <= acknowledge | request_dst | request_seen;
      dst_valid <= take;
      if (take) begin
        acknowledge <= 1'b1;
        dst_data <= word;
      end else if (!request_dst) begin
        acknowledge <= 1'b0;
      end
    end
  end

endmodule
