module wtn_seq_chk
  import wtn_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic cmd_valid,
    input logic cmd_done,
    input logic ev_done,
    input logic busy,
    input logic [COUNT_W-1:0] predict,
    input logic [COUNT_W-1:0] cycles,
    input logic prpg_load,
    input logic prpg_shift,
    input logic misr_load,
    input logic misr_unload,
    input logic pattern_last,
    input logic slice_last,
    input logic occ_shift,
    input logic occ_capture,
    input logic occ_stop,
    input logic occ_func,
    input logic gold_fetch,
    input logic gold_consume,
    input logic gold_cancel,
    input logic rec_ready,
    input logic rec_error,
    input logic dom_se,
    input logic cmd_refused,
    input cmd_op_e cmd_op,
    input logic accept,
    input logic ate_accept,
    input logic ate_session,
    input logic diag_session,
    input logic diag_pending,
    input logic diag_request,
    input logic diag_start,
    input logic diag_end,
    input logic diag_complete,
    input logic diag_invalid,
    input logic exit,
    input logic on_sys,
    input logic on_tst,
    input logic sel_tst,
    input logic entered,
    input logic capture_ack
);

  localparam int unsigned WAIT_W = $clog2(CMD_MAX_WAIT + 2);

  logic [WAIT_W-1:0] cmd_wait;

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_wait <= '0;
    end else if (!cmd_valid || cmd_done) begin
      cmd_wait <= '0;
    end else if (cmd_wait <= WAIT_W'(CMD_MAX_WAIT)) begin
      cmd_wait <= cmd_wait + WAIT_W'(1);
    end
  end

  // command handshake
  assert property (@(posedge clk) disable iff (rst) cmd_done |-> cmd_valid);

  assert property (@(posedge clk) disable iff (rst) cmd_done |=> !cmd_done);

  assert property (@(posedge clk) disable iff (rst) cmd_wait <= WAIT_W'(CMD_MAX_WAIT));

  // lbist and diagnostic sessions end at their prediction, ate sessions have none
  assert property (@(posedge clk) disable iff (rst) (ev_done && !ate_session) |=> (cycles == predict));

  assert property (@(posedge clk) disable iff (rst) ate_session |-> (predict == '0));

  assert property (@(posedge clk) disable iff (rst) ev_done |=> !ev_done);

  assert property (@(posedge clk) disable iff (rst) (!busy && !accept && !cmd_done) |=> $stable(
      cycles
  ));

  // scan strobes
  assert property (@(posedge clk) disable iff (rst) !(prpg_load && prpg_shift));

  assert property (@(posedge clk) disable iff (rst) prpg_load == misr_load);

  assert property (@(posedge clk) disable iff (rst) misr_unload |-> prpg_shift);

  assert property (@(posedge clk) disable iff (rst) pattern_last |-> misr_unload);

  assert property (@(posedge clk) disable iff (rst) slice_last |-> pattern_last);

  // clock requests
  assert property (@(posedge clk) disable iff (rst) !(occ_shift && occ_capture));

  assert property (@(posedge clk) disable iff (rst) occ_stop |-> !(occ_shift || occ_capture));

  assert property (@(posedge clk) disable iff (rst) occ_func |-> !(occ_shift || occ_capture));

  assert property (@(posedge clk) disable iff (rst) occ_capture |-> !dom_se);

  assert property (@(posedge clk) disable iff (rst) occ_shift |-> dom_se);

  // ate sessions start only from an accepted request
  assert property (@(posedge clk) disable iff (rst) (busy && ate_session && !$past(
      busy
  )) |-> $past(
      ate_accept
  ));

  assert property (@(posedge clk) disable iff (rst) (sel_tst || entered) |-> (busy && ate_session));

  // the exit of an ate session starts only on clk_sys
  assert property (@(posedge clk) disable iff (rst) (exit && ate_session) |-> (on_sys && !sel_tst));

  // ate capture window: dom_se low two edges before the train, clock on clk_sys
  assert property (@(posedge clk) disable iff (rst)
    (occ_capture && ate_session) |-> (on_sys && !sel_tst && !dom_se && $past(
      !dom_se
  ) && $past(
      dom_se, 2
  )));

  assert property (@(posedge clk) disable iff (rst) (ate_session && $rose(sel_tst)) |-> dom_se);

  assert property (@(posedge clk) disable iff (rst) capture_ack |-> (on_tst && sel_tst));

  // only ABORT while a diagnostic session is pending
  assert property (@(posedge clk) disable iff (rst)
    (cmd_done && diag_pending && (cmd_op != CMD_ABORT)) |-> cmd_refused);

  assert property (@(posedge clk) disable iff (rst) ate_accept |-> !diag_pending);

  assert property (@(posedge clk) disable iff (rst) diag_start |-> (diag_request && !busy));

  assert property (@(posedge clk) disable iff (rst) diag_end |-> diag_session);

  assert property (@(posedge clk) disable iff (rst) diag_end |-> (diag_complete != diag_invalid));

  // record queue
  assert property (@(posedge clk) disable iff (rst) gold_consume |-> (rec_ready && !rec_error));

  assert property (@(posedge clk) disable iff (rst) !(gold_fetch && gold_cancel));

  assert property (@(posedge clk) disable iff (rst) !(gold_consume && gold_cancel));

endmodule

bind wtn_seq wtn_seq_chk u_seq_chk (
    .clk(clk),
    .rst(rst),
    .cmd_valid(ctrl.cmd_valid),
    .cmd_done(ctrl.cmd_done),
    .ev_done(ctrl.ev_done),
    .busy(busy),
    .predict(predict),
    .cycles(cycles),
    .prpg_load(prpg.load),
    .prpg_shift(prpg.shift),
    .misr_load(misr.load),
    .misr_unload(misr.unload),
    .pattern_last(misr.pattern_last),
    .slice_last(misr.slice_last),
    .occ_shift(occ.shift),
    .occ_capture(occ.capture),
    .occ_stop(occ.stop),
    .occ_func(occ.func),
    .gold_fetch(gold.fetch),
    .gold_consume(gold.consume),
    .gold_cancel(gold.cancel),
    .rec_ready(gold.rec_ready),
    .rec_error(gold.rec_error),
    .dom_se(dom_se),
    .cmd_refused(ctrl.cmd_refused),
    .cmd_op(ctrl.cmd.op),
    .accept(session_accept || ate_accept),
    .ate_accept(ate_accept),
    .ate_session(ate_session),
    .diag_session(diag_session),
    .diag_pending(diag.pending),
    .diag_request(diag.request),
    .diag_start(diag.session_start),
    .diag_end(diag.session_end),
    .diag_complete(diag.session_complete),
    .diag_invalid(diag.session_invalid),
    .exit(qch.exit),
    .on_sys(occ.on_sys),
    .on_tst(occ.ate_on_tst),
    .sel_tst(occ.ate_sel_tst),
    .entered(ate.entered),
    .capture_ack(ate.capture_ack)
);
