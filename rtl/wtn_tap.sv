module wtn_tap
  import wtn_pkg::*;
(
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // trst_n or Test-Logic-Reset, from a flop
    output logic tap_reset,

    // COMP_CFG updates towards the system domain
    output logic      cfg_valid,
    output comp_cfg_t cfg_word,
    input  logic      cfg_ready,

    // system domain state, already in the tck domain
    input comp_status_t comp_status,

    // register network
    output logic net_select,
    output logic net_capture,
    output logic net_shift,
    output logic net_update,
    input  logic net_tdo
);

  localparam int unsigned STATE_W = 4;
  localparam int unsigned IDCODE_W = 32;
  localparam int unsigned CAPTURE_PAD_W = COMP_CFG_W - $bits(comp_status_t) - 1;

  typedef enum logic [STATE_W-1:0] {
    EXIT2_DR   = 4'h0,
    EXIT1_DR   = 4'h1,
    SHIFT_DR   = 4'h2,
    PAUSE_DR   = 4'h3,
    SELECT_IR  = 4'h4,
    UPDATE_DR  = 4'h5,
    CAPTURE_DR = 4'h6,
    SELECT_DR  = 4'h7,
    EXIT2_IR   = 4'h8,
    EXIT1_IR   = 4'h9,
    SHIFT_IR   = 4'hA,
    PAUSE_IR   = 4'hB,
    IDLE       = 4'hC,
    UPDATE_IR  = 4'hD,
    CAPTURE_IR = 4'hE,
    RESET      = 4'hF
  } state_e;

  typedef enum logic [1:0] {
    DR_BYPASS,
    DR_IDCODE,
    DR_COMP_CFG,
    DR_NETWORK
  } dr_e;

  state_e state;
  state_e state_next;
  logic [IR_W-1:0] ir;
  logic [IR_W-1:0] ir_shift;
  dr_e dr;
  logic bypass;
  logic [COMP_CFG_W-1:0] dr_shift;
  logic update_dropped;
  logic cfg_update;
  logic shift_out;
  logic tck_n;

  // state machine
  always_comb begin
    unique case (state)
      RESET: state_next = tms ? RESET : IDLE;
      IDLE: state_next = tms ? SELECT_DR : IDLE;
      SELECT_DR: state_next = tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR: state_next = tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: state_next = tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: state_next = tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR: state_next = tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: state_next = tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR: state_next = tms ? SELECT_DR : IDLE;
      SELECT_IR: state_next = tms ? RESET : CAPTURE_IR;
      CAPTURE_IR: state_next = tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: state_next = tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: state_next = tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR: state_next = tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: state_next = tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR: state_next = tms ? SELECT_DR : IDLE;
      default: state_next = RESET;
    endcase
  end

  // trst_n clears the jtag control state without tck
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state <= RESET;
      tap_reset <= 1'b1;
    end else begin
      state <= state_next;
      tap_reset <= state_next == RESET;
    end
  end

  // instruction register
  always_ff @(posedge tck) begin
    if (state == CAPTURE_IR) begin
      ir_shift <= IR_CAPTURE;
    end else if (state == SHIFT_IR) begin
      ir_shift <= {tdi, ir_shift[IR_W-1:1]};
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir <= IR_IDCODE;
    end else if (state == RESET) begin
      ir <= IR_IDCODE;
    end else if (state == UPDATE_IR) begin
      ir <= ir_shift;
    end
  end

  // data register select
  always_comb begin
    unique case (ir)
      IR_IDCODE: dr = DR_IDCODE;
      IR_COMP_MODE: dr = DR_COMP_CFG;
      IR_IJTAG_ACCESS: dr = DR_NETWORK;
      default: dr = DR_BYPASS;
    endcase
  end

  assign net_select  = dr == DR_NETWORK;
  assign net_capture = state == CAPTURE_DR;
  assign net_shift   = state == SHIFT_DR;
  assign net_update  = state == UPDATE_DR;

  // data registers
  always_ff @(posedge tck) begin
    if (state == CAPTURE_DR) begin
      bypass <= 1'b0;
      unique case (dr)
        DR_IDCODE: dr_shift <= COMP_CFG_W'(IDCODE_VALUE);
        DR_COMP_CFG: dr_shift <= {CAPTURE_PAD_W'(0), update_dropped, comp_status};
        default: dr_shift <= dr_shift;
      endcase
    end else if (state == SHIFT_DR) begin
      bypass <= tdi;
      unique case (dr)
        DR_IDCODE: dr_shift[IDCODE_W-1:0] <= {tdi, dr_shift[IDCODE_W-1:1]};
        DR_COMP_CFG: dr_shift <= {tdi, dr_shift[COMP_CFG_W-1:1]};
        default: dr_shift <= dr_shift;
      endcase
    end
  end

  // COMP_CFG update
  // The word goes out at the edge that leaves Update-DR. An update that meets a word still in
  // flight is dropped and reported at the next capture, because 1149.1 cannot stall the tester.
  assign cfg_update = state == UPDATE_DR && dr == DR_COMP_CFG;
  assign cfg_valid  = cfg_update;
  assign cfg_word   = comp_cfg_t'(dr_shift);

  // COMP_CFG has no update stage: the handshake holds the word until it is delivered
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      update_dropped <= 1'b0;
    end else if (state == RESET) begin
      update_dropped <= 1'b0;
    end else if (cfg_update && !cfg_ready) begin
      update_dropped <= 1'b1;
    end else if (state == CAPTURE_DR && dr == DR_COMP_CFG) begin
      update_dropped <= 1'b0;
    end
  end

  // tdo on the falling edge
  always_comb begin
    if (state == SHIFT_IR) begin
      shift_out = ir_shift[0];
    end else if (dr == DR_BYPASS) begin
      shift_out = bypass;
    end else if (dr == DR_NETWORK) begin
      shift_out = net_tdo;
    end else begin
      shift_out = dr_shift[0];
    end
  end

  wtn_clk_inv u_tck_inv (
      .clk  (tck),
      .clk_n(tck_n)
  );

  always_ff @(posedge tck_n or negedge trst_n) begin
    if (!trst_n) begin
      tdo <= 1'b0;
      tdo_en <= 1'b0;
    end else begin
      tdo <= (state == SHIFT_IR || state == SHIFT_DR) && shift_out;
      tdo_en <= state == SHIFT_IR || state == SHIFT_DR;
    end
  end

endmodule
