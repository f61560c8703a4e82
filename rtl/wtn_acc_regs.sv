module wtn_acc_regs
  import wtn_pkg::*;
#(
    localparam int unsigned DATA_W = 32,
    localparam int unsigned STRB_W = DATA_W / 8
) (
    input logic clk,
    input logic rst,

    input  logic                   access_valid,
    input  logic                   access_write,
    input  apb_addr_t              access_addr,
    input  logic      [DATA_W-1:0] access_wdata,
    input  logic      [STRB_W-1:0] access_strb,
    output logic                   access_ready,
    output logic      [DATA_W-1:0] access_rdata,
    output logic                   access_error,

    wtn_ctrl_if.acc ctrl,
    wtn_diag_if.acc diag,

    output logic fault_det,
    output logic fault_inf,
    output logic irq
);

  // field positions that the package structs do not give
  localparam int unsigned CMD_OP_LSB = 0;
  localparam int unsigned CMD_SLICE_LSB = 8;
  localparam int unsigned FAULT_DET_BIT = 0;
  localparam int unsigned FAULT_INF_BIT = 1;
  localparam int unsigned FAULT_W = 2;
  localparam int unsigned IRQ_DONE_BIT = 0;
  localparam int unsigned IRQ_ERR_BIT = 1;
  localparam int unsigned IRQ_DIAG_BIT = 2;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned QTIMEOUT_W = 24;
  localparam int unsigned OTP_BASE_W = 30;
  localparam int unsigned WORD_SEL_W = $clog2(MASK_WORDS);
  localparam int unsigned WORD_BYTES = DATA_W / 8;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CFG_SESSION,
    REG_CFG_CAPTURE,
    REG_CFG_QCH,
    REG_CFG_QTIMEOUT,
    REG_CFG_OTP_BASE,
    REG_CFG_OTP,
    REG_CFG_DIAG,
    REG_CMD,
    REG_STATUS,
    REG_PREDICT,
    REG_CYCLES,
    REG_FAIL_MAP,
    REG_ERR,
    REG_FAULT,
    REG_IRQ_EN,
    REG_IRQ_STATUS,
    REG_DIAG,
    REG_DIAG_ROW,
    REG_MISR_LO,
    REG_MISR_HI,
    REG_COMP_STATUS,
    REG_DIAG_DATA,
    REG_ATE_MASK
  } reg_e;

  // storage
  cfg_session_t cfg_session;
  cfg_capture_t cfg_capture;
  cfg_qch_t cfg_qch;
  logic [QTIMEOUT_W-1:0] cfg_qtimeout;
  logic [OTP_BASE_W-1:0] cfg_otp_base;
  cfg_otp_t cfg_otp;
  logic cfg_diag_enable;
  logic [NUM_CHAINS-1:0] ate_mask;
  logic [LEN_W-1:0] diag_row;
  logic [FAULT_W-1:0] fault;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_status;

  // decode
  reg_e reg_sel;
  logic [WORD_SEL_W-1:0] word_sel;
  logic read_only;
  logic config_reg;
  logic strobe_full;
  logic config_locked;
  logic diag_read;
  logic diag_waited;
  logic refused;
  logic cmd_request;
  logic write_commit;
  logic [DATA_W-1:0] read_value;

  // write data as register values, reserved bits cleared
  cfg_session_t session_value;
  cfg_qch_t qch_value;
  cfg_otp_t otp_value;
  logic [FAULT_W-1:0] fault_clear;
  logic [FAULT_W-1:0] fault_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_set;

  always_comb begin
    reg_sel  = REG_NONE;
    word_sel = '0;
    case (access_addr)
      ADDR_ID: reg_sel = REG_ID;
      ADDR_CFG_SESSION: reg_sel = REG_CFG_SESSION;
      ADDR_CFG_CAPTURE: reg_sel = REG_CFG_CAPTURE;
      ADDR_CFG_QCH: reg_sel = REG_CFG_QCH;
      ADDR_CFG_QTIMEOUT: reg_sel = REG_CFG_QTIMEOUT;
      ADDR_CFG_OTP_BASE: reg_sel = REG_CFG_OTP_BASE;
      ADDR_CFG_OTP: reg_sel = REG_CFG_OTP;
      ADDR_CFG_DIAG: reg_sel = REG_CFG_DIAG;
      ADDR_CMD: reg_sel = REG_CMD;
      ADDR_STATUS: reg_sel = REG_STATUS;
      ADDR_PREDICT: reg_sel = REG_PREDICT;
      ADDR_CYCLES: reg_sel = REG_CYCLES;
      ADDR_FAIL_MAP: reg_sel = REG_FAIL_MAP;
      ADDR_ERR: reg_sel = REG_ERR;
      ADDR_FAULT: reg_sel = REG_FAULT;
      ADDR_IRQ_EN: reg_sel = REG_IRQ_EN;
      ADDR_IRQ_STATUS: reg_sel = REG_IRQ_STATUS;
      ADDR_DIAG: reg_sel = REG_DIAG;
      ADDR_DIAG_ROW: reg_sel = REG_DIAG_ROW;
      ADDR_MISR_LO: reg_sel = REG_MISR_LO;
      ADDR_MISR_HI: reg_sel = REG_MISR_HI;
      ADDR_COMP_STATUS: reg_sel = REG_COMP_STATUS;
      default: ;
    endcase
    for (int word = 0; word < DIAG_DATA_WORDS; word++) begin
      if (access_addr == ADDR_DIAG_DATA + apb_addr_t'(WORD_BYTES * word)) begin
        reg_sel  = REG_DIAG_DATA;
        word_sel = WORD_SEL_W'(word);
      end
    end
    for (int word = 0; word < MASK_WORDS; word++) begin
      if (access_addr == ADDR_ATE_MASK + apb_addr_t'(WORD_BYTES * word)) begin
        reg_sel  = REG_ATE_MASK;
        word_sel = WORD_SEL_W'(word);
      end
    end
  end

  assign read_only = reg_sel inside {REG_ID, REG_STATUS, REG_PREDICT, REG_CYCLES, REG_FAIL_MAP,
      REG_ERR, REG_DIAG, REG_MISR_LO, REG_MISR_HI, REG_COMP_STATUS, REG_DIAG_DATA};
  assign config_reg = reg_sel inside {REG_CFG_SESSION, REG_CFG_CAPTURE, REG_CFG_QCH,
      REG_CFG_QTIMEOUT, REG_CFG_OTP_BASE, REG_CFG_OTP, REG_CFG_DIAG, REG_ATE_MASK};
  assign strobe_full = &access_strb;

  // the capture buffer window is refused while a session owns the buffer
  assign config_locked = ctrl.status.busy || ctrl.status.diag_pending;
  assign refused = (reg_sel == REG_NONE)
      || (access_write && (!strobe_full || read_only || (config_reg && config_locked)))
      || (!access_write && reg_sel == REG_DIAG_DATA && ctrl.status.busy);

  // command handshake, held for as long as the access waits
  assign cmd_request = access_valid && access_write && reg_sel == REG_CMD && strobe_full;
  assign ctrl.cmd_valid = cmd_request;
  assign ctrl.cmd = '{
          slice: access_wdata[CMD_SLICE_LSB+:SLICE_W],
          op: cmd_op_e'(access_wdata[CMD_OP_LSB+:$bits(cmd_op_e)])
      };

  // capture buffer reads take one wait state for the ram
  assign diag_read = access_valid && !access_write && reg_sel == REG_DIAG_DATA && !refused;

  always_ff @(posedge clk) begin
    if (rst) begin
      diag_waited <= 1'b0;
    end else begin
      diag_waited <= diag_read && !diag_waited;
    end
  end

  assign access_ready = (!cmd_request || ctrl.cmd_done) && (!diag_read || diag_waited);

  assign diag.read = diag_read && !diag_waited;
  assign diag.read_row = diag_row;
  assign diag.read_word = DIAG_WORD_W'(word_sel);

  assign access_error = refused || (cmd_request && ctrl.cmd_refused);
  assign write_commit = access_valid && access_write && !refused && reg_sel != REG_CMD;

  // read mux
  always_comb begin
    read_value = '0;
    case (reg_sel)
      REG_ID: read_value = ID_VALUE;
      REG_CFG_SESSION: read_value = DATA_W'(cfg_session);
      REG_CFG_CAPTURE: read_value = DATA_W'(cfg_capture);
      REG_CFG_QCH: read_value = DATA_W'(cfg_qch);
      REG_CFG_QTIMEOUT: read_value = DATA_W'(cfg_qtimeout);
      REG_CFG_OTP_BASE: read_value = {cfg_otp_base, 2'b00};
      REG_CFG_OTP: read_value = DATA_W'(cfg_otp);
      REG_CFG_DIAG: read_value = DATA_W'(cfg_diag_enable);
      REG_STATUS: read_value = DATA_W'(ctrl.status);
      REG_PREDICT: read_value = ctrl.predict;
      REG_CYCLES: read_value = ctrl.cycles;
      REG_FAIL_MAP: read_value = ctrl.fail_map;
      REG_ERR: read_value = DATA_W'(ctrl.err);
      REG_FAULT: read_value = DATA_W'(fault);
      REG_IRQ_EN: read_value = DATA_W'(irq_enable);
      REG_IRQ_STATUS: read_value = DATA_W'(irq_status);
      REG_DIAG: read_value = DATA_W'(diag.result);
      REG_DIAG_ROW: read_value = DATA_W'(diag_row);
      REG_MISR_LO: read_value = ctrl.misr_value[0+:DATA_W];
      REG_MISR_HI: read_value = ctrl.misr_value[DATA_W+:DATA_W];
      REG_COMP_STATUS: read_value = DATA_W'(ctrl.comp_status);
      REG_ATE_MASK: read_value = ate_mask[DATA_W*word_sel+:DATA_W];
      REG_DIAG_DATA: read_value = diag.read_data;
      default: read_value = '0;
    endcase
  end

  assign access_rdata = (access_valid && !access_write && !refused) ? read_value : '0;

  // writes
  always_comb begin
    session_value = cfg_session_t'(access_wdata);
    session_value.reserved_23_21 = '0;
    session_value.reserved_3 = 1'b0;
    qch_value = cfg_qch_t'(access_wdata);
    qch_value.reserved_30_24 = '0;
    qch_value.reserved_7_4 = '0;
    otp_value = cfg_otp_t'(access_wdata[$bits(cfg_otp_t)-1:0]);
    otp_value.reserved_7_4 = '0;
  end

  // a hardware set wins over a write-1-to-clear in the same cycle
  assign fault_clear = (write_commit && reg_sel == REG_FAULT) ? access_wdata[FAULT_W-1:0] : '0;
  assign irq_clear   = (write_commit && reg_sel == REG_IRQ_STATUS) ? access_wdata[IRQ_W-1:0] : '0;

  always_comb begin
    fault_set = '0;
    fault_set[FAULT_DET_BIT] = ctrl.ev_fault_det;
    fault_set[FAULT_INF_BIT] = ctrl.ev_fault_inf;
    irq_set = '0;
    irq_set[IRQ_DONE_BIT] = ctrl.ev_done;
    irq_set[IRQ_ERR_BIT] = ctrl.ev_err;
    irq_set[IRQ_DIAG_BIT] = diag.ev_diag;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cfg_session <= CFG_SESSION_RESET;
      cfg_capture <= CFG_CAPTURE_RESET;
      cfg_qch <= CFG_QCH_RESET;
      cfg_qtimeout <= CFG_QTIMEOUT_RESET;
      cfg_otp_base <= '0;
      cfg_otp <= CFG_OTP_RESET;
      cfg_diag_enable <= 1'b0;
      ate_mask <= '0;
      diag_row <= '0;
      irq_enable <= '0;
      fault <= '0;
      irq_status <= '0;
    end else begin
      if (write_commit) begin
        case (reg_sel)
          REG_CFG_SESSION: cfg_session <= session_value;
          REG_CFG_CAPTURE: cfg_capture <= cfg_capture_t'(access_wdata[$bits(cfg_capture_t)-1:0]);
          REG_CFG_QCH: cfg_qch <= qch_value;
          REG_CFG_QTIMEOUT: cfg_qtimeout <= access_wdata[QTIMEOUT_W-1:0];
          REG_CFG_OTP_BASE: cfg_otp_base <= access_wdata[DATA_W-1:DATA_W-OTP_BASE_W];
          REG_CFG_OTP: cfg_otp <= otp_value;
          REG_CFG_DIAG: cfg_diag_enable <= access_wdata[0];
          REG_ATE_MASK: ate_mask[DATA_W*word_sel+:DATA_W] <= access_wdata;
          REG_DIAG_ROW: diag_row <= access_wdata[LEN_W-1:0];
          REG_IRQ_EN: irq_enable <= access_wdata[IRQ_W-1:0];
          default: ;
        endcase
      end
      fault <= (fault & ~fault_clear) | fault_set;
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  assign ctrl.cfg = '{
          session: cfg_session,
          capture: cfg_capture,
          qch: cfg_qch,
          qtimeout: cfg_qtimeout,
          otp_base: cfg_otp_base,
          otp: cfg_otp,
          diag_enable: cfg_diag_enable,
          ate_mask: ate_mask
      };

  assign fault_det = fault[FAULT_DET_BIT];
  assign fault_inf = fault[FAULT_INF_BIT];
  assign irq = |(irq_status & irq_enable);

endmodule
