module wtn_tap_chk
  import wtn_pkg::*;
(
    input logic                 tck,
    input logic                 trst_n,
    input logic                 tms,
    input logic      [     3:0] state,
    input logic      [IR_W-1:0] ir,
    input logic      [IR_W-1:0] ir_shift,
    input logic                 tdo_en,
    input logic                 tap_reset,
    input logic                 cfg_valid,
    input logic                 cfg_ready,
    input logic                 update_dropped,
    input logic                 net_select,
    input logic                 net_update
);

  // 1149.1 state codes
  localparam logic [3:0] EXIT2_DR = 4'h0;
  localparam logic [3:0] EXIT1_DR = 4'h1;
  localparam logic [3:0] SHIFT_DR = 4'h2;
  localparam logic [3:0] PAUSE_DR = 4'h3;
  localparam logic [3:0] SELECT_IR = 4'h4;
  localparam logic [3:0] UPDATE_DR = 4'h5;
  localparam logic [3:0] CAPTURE_DR = 4'h6;
  localparam logic [3:0] SELECT_DR = 4'h7;
  localparam logic [3:0] EXIT2_IR = 4'h8;
  localparam logic [3:0] EXIT1_IR = 4'h9;
  localparam logic [3:0] SHIFT_IR = 4'hA;
  localparam logic [3:0] PAUSE_IR = 4'hB;
  localparam logic [3:0] IDLE = 4'hC;
  localparam logic [3:0] UPDATE_IR = 4'hD;
  localparam logic [3:0] CAPTURE_IR = 4'hE;
  localparam logic [3:0] RESET = 4'hF;

  logic shifting;
  logic [3:0] expected;
  logic trst_seen;

  // a trst_n pulse can come and go between two edges, so it is held to the next one
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      trst_seen <= 1'b1;
    end else begin
      trst_seen <= 1'b0;
    end
  end

  assign shifting = state == SHIFT_IR || state == SHIFT_DR;

  // successor for tms = 1 in the upper nibble, tms = 0 in the lower
  always_comb begin
    logic [7:0] pair;
    unique case (state)
      RESET: pair = {RESET, IDLE};
      IDLE: pair = {SELECT_DR, IDLE};
      SELECT_DR: pair = {SELECT_IR, CAPTURE_DR};
      CAPTURE_DR: pair = {EXIT1_DR, SHIFT_DR};
      SHIFT_DR: pair = {EXIT1_DR, SHIFT_DR};
      EXIT1_DR: pair = {UPDATE_DR, PAUSE_DR};
      PAUSE_DR: pair = {EXIT2_DR, PAUSE_DR};
      EXIT2_DR: pair = {UPDATE_DR, SHIFT_DR};
      UPDATE_DR: pair = {SELECT_DR, IDLE};
      SELECT_IR: pair = {RESET, CAPTURE_IR};
      CAPTURE_IR: pair = {EXIT1_IR, SHIFT_IR};
      SHIFT_IR: pair = {EXIT1_IR, SHIFT_IR};
      EXIT1_IR: pair = {UPDATE_IR, PAUSE_IR};
      PAUSE_IR: pair = {EXIT2_IR, PAUSE_IR};
      EXIT2_IR: pair = {UPDATE_IR, SHIFT_IR};
      UPDATE_IR: pair = {SELECT_DR, IDLE};
      default: pair = 'x;
    endcase
    expected = tms ? pair[7:4] : pair[3:0];
  end

  // trst_n
  a_trst_clears :
  assert property (@(posedge tck) trst_seen |-> state == RESET && tap_reset && !tdo_en
      && ir == IR_IDCODE && !update_dropped && !cfg_valid);

  // state machine
  a_state_known :
  assert property (@(posedge tck) disable iff (trst_seen) !$isunknown(state));

  a_state_next :
  assert property (@(posedge tck) disable iff (trst_seen) 1'b1 |=> state == $past(expected));

  a_reset_flag :
  assert property (@(posedge tck) disable iff (trst_seen) tap_reset == (state == RESET));

  // tdo_en is set on the falling edge, so it matches the state at the next rising edge
  a_tdo_en_shift :
  assert property (@(posedge tck) disable iff (trst_seen) tdo_en == shifting);

  // instruction register
  a_ir_capture :
  assert property (@(posedge tck) disable iff (trst_seen)
      state == CAPTURE_IR |=> ir_shift == IR_CAPTURE);

  a_ir_reset :
  assert property (@(posedge tck) disable iff (trst_seen) state == RESET |=> ir == IR_IDCODE);

  a_ir_stable :
  assert property (@(posedge tck) disable iff (trst_seen)
      state != UPDATE_IR && state != RESET |=> $stable(
      ir
  ));

  // COMP_CFG updates
  a_update_only :
  assert property (@(posedge tck) disable iff (trst_seen)
      cfg_valid |-> state == UPDATE_DR && ir == IR_COMP_MODE);

  a_update_single :
  assert property (@(posedge tck) disable iff (trst_seen) cfg_valid |=> !cfg_valid);

  a_update_taken :
  assert property (@(posedge tck) disable iff (trst_seen)
      cfg_valid && cfg_ready |=> $stable(
      update_dropped
  ));

  a_update_dropped :
  assert property (@(posedge tck) disable iff (trst_seen) cfg_valid && !cfg_ready |=> update_dropped);

  // register network
  a_net_select :
  assert property (@(posedge tck) disable iff (trst_seen) net_select == (ir == IR_IJTAG_ACCESS));

  a_net_update :
  assert property (@(posedge tck) disable iff (trst_seen)
      net_update |-> state == UPDATE_DR && !(net_select && cfg_valid));

  a_tlr_clears :
  assert property (@(posedge tck) disable iff (trst_seen)
      state == RESET |=> !update_dropped);

endmodule

bind wtn_tap wtn_tap_chk u_tap_chk (
    .tck           (tck),
    .trst_n        (trst_n),
    .tms           (tms),
    .state         (state),
    .ir            (ir),
    .ir_shift      (ir_shift),
    .tdo_en        (tdo_en),
    .tap_reset     (tap_reset),
    .cfg_valid     (cfg_valid),
    .cfg_ready     (cfg_ready),
    .update_dropped(update_dropped),
    .net_select    (net_select),
    .net_update    (net_update)
);
