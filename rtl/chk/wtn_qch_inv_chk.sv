module wtn_qch_inv_chk (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic rst,
    input logic qreq_n,
    input logic qreq_n_port,
    input logic qreq_hold,
    input logic qaccept_n,
    input logic qdeny,
    input logic cancel,
    input logic dom_rst_n,
    input logic dom_test_mode,
    input logic dom_iso_en,
    input logic dom_hold_en,
    input logic dom_mem_bypass
);

  logic answered;
  logic cancelled;
  logic rst_last;

  // an answer seen at the port, and a cancel, since qreq_n fell
  always_ff @(posedge clk_sys) begin
    rst_last <= rst;
    if (qreq_n) begin
      answered  <= 1'b0;
      cancelled <= 1'b0;
    end else begin
      if (!qaccept_n || qdeny) answered <= 1'b1;
      if (cancel) cancelled <= 1'b1;
    end
  end

  // channel
  a_no_rise_unanswered :
  assert property (@(posedge clk_sys) disable iff (rst) $rose(qreq_n) |-> answered || rst_last);

  a_no_request_in_accept :
  assert property (@(posedge clk_sys) disable iff (rst) $fell(qreq_n) |-> $past(qaccept_n));

  a_cancel_no_entry :
  assert property (@(posedge clk_sys) disable iff (rst) $rose(
      dom_iso_en
  ) |-> !cancelled || rst_last);

  a_no_request_in_deny :
  assert property (@(posedge clk_sys) disable iff (rst) $fell(qreq_n) |-> !$past(qdeny));

  // pairs
  a_hold_with_iso :
  assert property (@(posedge clk_sys) disable iff (rst) dom_hold_en == dom_iso_en);

  a_bypass_with_test :
  assert property (@(posedge clk_sys) disable iff (rst) dom_mem_bypass == dom_test_mode);

  // isolation one edge before test mode and one edge after it
  a_test_inside_iso :
  assert property (@(posedge clk_sys) disable iff (rst) dom_test_mode |-> dom_iso_en);

  a_test_after_iso :
  assert property (@(posedge clk_sys) disable iff (rst) $rose(dom_test_mode) |-> $past(dom_iso_en));

  a_iso_release_after_test :
  assert property (@(posedge clk_sys) disable iff (rst) $fell(
      dom_iso_en
  ) |-> !$past(
      dom_test_mode
  ));

  a_iso_alone_one_edge :
  assert property (@(posedge clk_sys) disable iff (rst)
    (dom_iso_en && !dom_test_mode) |=> !(dom_iso_en && !dom_test_mode));

  // releases only inside the domain reset
  a_iso_release_in_reset :
  assert property (@(posedge clk_sys) disable iff (rst) $fell(
      dom_iso_en
  ) |-> (!dom_rst_n && !$past(
      dom_rst_n
  )));

  a_test_release_in_reset :
  assert property (@(posedge clk_sys) disable iff (rst) $fell(
      dom_test_mode
  ) |-> (!dom_rst_n && !$past(
      dom_rst_n
  )));

  a_reset_release_after_iso :
  assert property (@(posedge clk_sys) disable iff (rst) $rose(dom_rst_n) |-> !$past(dom_iso_en));

  a_qreq_rise_released :
  assert property (@(posedge clk_sys) disable iff (rst) $rose(
      qreq_n
  ) |-> (rst_last || (!dom_iso_en && !dom_test_mode && dom_rst_n)));

  // port over a system reset
  a_qreq_high_in_reset :
  assert property (@(posedge clk_sys) !rst_sys_n |-> qreq_n_port);

  a_hold_ends_high :
  assert property (@(posedge clk_sys) $fell(qreq_hold) |-> qreq_n && $past(qreq_n));

endmodule

bind wtn_top wtn_qch_inv_chk u_qch_inv_chk (
    .clk_sys(clk_sys),
    .rst_sys_n(rst_sys_n),
    .rst(rst),
    .qreq_n(qreq_n_channel),
    .qreq_n_port(qreq_n),
    .qreq_hold(qreq_hold),
    .qaccept_n(qaccept_n),
    .qdeny(qdeny),
    .cancel(qch_if.cancel),
    .dom_rst_n(dom_rst_n),
    .dom_test_mode(dom_test_mode),
    .dom_iso_en(dom_iso_en),
    .dom_hold_en(dom_hold_en),
    .dom_mem_bypass(dom_mem_bypass)
);
