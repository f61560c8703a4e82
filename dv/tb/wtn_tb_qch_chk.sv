module wtn_tb_qch_chk (
    input logic clk,
    input logic rst_n,
    input logic qreq_n,
    input logic qaccept_n,
    input logic qdeny
);

  // the specification gives the outputs three edges of reset to settle
  logic [2:0] reset_history = '1;

  always @(posedge clk) reset_history <= {reset_history[1:0], rst_n};

  // controller
  a_request_from_run :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qreq_n) |-> $past(qaccept_n && !qdeny))
  else wtn_tb_pkg::fail("qch: qreq_n fell outside Q_RUN");

  a_no_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qreq_n) |-> $past(!qaccept_n || qdeny))
  else wtn_tb_pkg::fail("qch: qreq_n rose before the device answered");

  a_high_in_reset :
  assert property (@(posedge clk) wtn_tb_pkg::armed && !rst_n && reset_history == 3'b000 |-> qreq_n)
  else wtn_tb_pkg::fail("qch: qreq_n low during reset");

  // device
  a_accept_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qaccept_n) |-> $past(!qreq_n && !qdeny))
  else wtn_tb_pkg::fail("qch: qaccept_n fell without a request");

  a_exit_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qaccept_n) |-> $past(qreq_n))
  else wtn_tb_pkg::fail("qch: qaccept_n rose while qreq_n was low");

  a_deny_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> $past(!qreq_n && qaccept_n))
  else wtn_tb_pkg::fail("qch: qdeny rose without a request");

  a_deny_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qdeny) |-> $past(qreq_n))
  else wtn_tb_pkg::fail("qch: qdeny fell while qreq_n was low");

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(qdeny && !qaccept_n))
  else wtn_tb_pkg::fail("qch: accept and deny together");

endmodule
