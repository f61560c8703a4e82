module wtn_qch_chk
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic qreq_n,
    input logic dom_rst_n,
    input logic accept_sync_n,
    input logic deny_sync,
    input logic request,
    input logic exit,
    input logic enter,
    input logic finish,
    input logic watchdog,
    input logic released,
    input logic ready,
    input logic release_test,
    input logic release_isolation,
    input logic [COUNT_W-1:0] predict
);

  logic isolation_released;

  always_ff @(posedge clk) begin
    if (rst) begin
      isolation_released <= 1'b0;
    end else if (enter) begin
      isolation_released <= 1'b0;
    end else if (release_isolation) begin
      isolation_released <= 1'b1;
    end
  end

  // a pending request is never withdrawn
  assert property (@(posedge clk) disable iff (rst)
    (!qreq_n && accept_sync_n && !deny_sync) |=> !qreq_n);

  // a new request only starts from the run state of the channel
  assert property (@(posedge clk) disable iff (rst) (qreq_n && !accept_sync_n) |=> qreq_n);

  assert property (@(posedge clk) disable iff (rst) (qreq_n && deny_sync) |=> qreq_n);

  assert property (@(posedge clk) disable iff (rst) request |-> ready);

  assert property (@(posedge clk) disable iff (rst) enter |-> (!qreq_n && !accept_sync_n));

  assert property (@(posedge clk) disable iff (rst) finish |=> qreq_n);

  assert property (@(posedge clk) disable iff (rst) finish |=> dom_rst_n);

  assert property (@(posedge clk) disable iff (rst) released |-> (qreq_n && accept_sync_n));

  assert property (@(posedge clk) disable iff (rst)
    !(enter && release_test) && !(enter && release_isolation));

  // test mode and bypass are released one edge before isolation and hold
  assert property (@(posedge clk) disable iff (rst) release_test |=> release_isolation);

  assert property (@(posedge clk) disable iff (rst) release_isolation |-> $past(release_test));

  // the domain is held in reset while isolation falls
  assert property (@(posedge clk) disable iff (rst) release_isolation |-> !dom_rst_n);

  assert property (@(posedge clk) disable iff (rst) release_isolation |=> !dom_rst_n);

  assert property (@(posedge clk) disable iff (rst) watchdog |-> !qreq_n);

  // an ate session has PREDICT 0 and no session watchdog
  assert property (@(posedge clk) disable iff (rst) watchdog |-> (predict != '0));

  // the domain leaves reset only after isolation is released
  assert property (@(posedge clk) disable iff (rst) $rose(dom_rst_n) |-> isolation_released);

  // the test owns the domain only with the request granted
  assert property (@(posedge clk) disable iff (rst) exit |-> (!qreq_n && !accept_sync_n));

endmodule

bind wtn_qch wtn_qch_chk u_qch_chk (
    .clk(clk),
    .rst(rst),
    .qreq_n(qreq_n),
    .dom_rst_n(dom_rst_n),
    .accept_sync_n(accept_sync_n),
    .deny_sync(deny_sync),
    .request(qch.request),
    .exit(qch.exit),
    .enter(qch.enter),
    .finish(qch.finish),
    .watchdog(qch.watchdog),
    .released(qch.released),
    .ready(qch.ready),
    .release_test(xctl.release_test),
    .release_isolation(xctl.release_isolation),
    .predict(qch.predict)
);
