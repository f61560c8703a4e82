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

    // register network port, full-word accesses held until net_ready
    input  logic                   net_valid,
    input  logic                   net_write,
    input  apb_addr_t              net_addr,
    input  logic      [DATA_W-1:0] net_wdata,
    output logic                   net_ready,
    output logic      [DATA_W-1:0] net_rdata,
    output logic                   net_error,

    // crossings of wtn_acc, driven onto ctrl here because this module holds its modport
    input logic      ate_request,
    input comp_cfg_t ate_cfg,
    input logic      jtag_reset,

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
  localparam int unsigned WORD_SEL_W = $clog2(MASK_WORDS > MB_ELEMENTS ? MASK_WORDS : MB_ELEMENTS);
  localparam int unsigned WORD_BYTES = DATA_W / 8;
  localparam int unsigned MEM_SEL_W = $clog2(MB_MEMORIES);

  typedef enum logic [5:0] {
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
    REG_CFG_SHIFT,
    REG_DIAG_DATA,
    REG_ATE_MASK,
    REG_CFG_TP,
    REG_DIAG_OBS,
    REG_ATE_TP,
    REG_CFG_MBIST,
    REG_MBIST_MEM,
    REG_MBIST_MARCH,
    REG_MBIST_ELEM,
    REG_MBIST_STATUS
  } reg_e;

  typedef struct packed {
    reg_e sel;
    logic [WORD_SEL_W-1:0] word;
  } decode_t;

  // storage
  cfg_session_t cfg_session;
  cfg_capture_t cfg_capture;
  cfg_shift_t cfg_shift;
  cfg_qch_t cfg_qch;
  logic [QTIMEOUT_W-1:0] cfg_qtimeout;
  logic [OTP_BASE_W-1:0] cfg_otp_base;
  cfg_otp_t cfg_otp;
  logic cfg_diag_enable;
  logic [NUM_CHAINS-1:0] ate_mask;
  cfg_tp_t cfg_tp;
  logic [NUM_TP-1:0] ate_tp;
  cfg_mbist_t cfg_mbist;
  mbist_mem_t [MB_MEMORIES-1:0] mbist_mem;
  mbist_march_t mbist_march;
  mbist_elem_t [MB_ELEMENTS-1:0] mbist_elem;
  logic [LEN_W-1:0] diag_row;
  logic [FAULT_W-1:0] fault;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_status;

  function automatic decode_t decode(input apb_addr_t addr);
    decode_t result;
    result.sel  = REG_NONE;
    result.word = '0;
    case (addr)
      ADDR_ID: result.sel = REG_ID;
      ADDR_CFG_SESSION: result.sel = REG_CFG_SESSION;
      ADDR_CFG_CAPTURE: result.sel = REG_CFG_CAPTURE;
      ADDR_CFG_QCH: result.sel = REG_CFG_QCH;
      ADDR_CFG_QTIMEOUT: result.sel = REG_CFG_QTIMEOUT;
      ADDR_CFG_OTP_BASE: result.sel = REG_CFG_OTP_BASE;
      ADDR_CFG_OTP: result.sel = REG_CFG_OTP;
      ADDR_CFG_DIAG: result.sel = REG_CFG_DIAG;
      ADDR_CMD: result.sel = REG_CMD;
      ADDR_STATUS: result.sel = REG_STATUS;
      ADDR_PREDICT: result.sel = REG_PREDICT;
      ADDR_CYCLES: result.sel = REG_CYCLES;
      ADDR_FAIL_MAP: result.sel = REG_FAIL_MAP;
      ADDR_ERR: result.sel = REG_ERR;
      ADDR_FAULT: result.sel = REG_FAULT;
      ADDR_IRQ_EN: result.sel = REG_IRQ_EN;
      ADDR_IRQ_STATUS: result.sel = REG_IRQ_STATUS;
      ADDR_DIAG: result.sel = REG_DIAG;
      ADDR_DIAG_ROW: result.sel = REG_DIAG_ROW;
      ADDR_MISR_LO: result.sel = REG_MISR_LO;
      ADDR_MISR_HI: result.sel = REG_MISR_HI;
      ADDR_COMP_STATUS: result.sel = REG_COMP_STATUS;
      ADDR_CFG_SHIFT: result.sel = REG_CFG_SHIFT;
      ADDR_CFG_TP: result.sel = REG_CFG_TP;
      ADDR_ATE_TP: result.sel = REG_ATE_TP;
      ADDR_CFG_MBIST: result.sel = REG_CFG_MBIST;
      ADDR_MBIST_MARCH: result.sel = REG_MBIST_MARCH;
      ADDR_DIAG_OBS: begin
        result.sel  = REG_DIAG_OBS;
        result.word = WORD_SEL_W'(DIAG_OBS_WORD);
      end
      default: ;
    endcase
    for (int word = 0; word < DIAG_DATA_WORDS; word++) begin
      if (addr == ADDR_DIAG_DATA + apb_addr_t'(WORD_BYTES * word)) begin
        result.sel  = REG_DIAG_DATA;
        result.word = WORD_SEL_W'(word);
      end
    end
    for (int word = 0; word < MASK_WORDS; word++) begin
      if (addr == ADDR_ATE_MASK + apb_addr_t'(WORD_BYTES * word)) begin
        result.sel  = REG_ATE_MASK;
        result.word = WORD_SEL_W'(word);
      end
    end
    for (int word = 0; word < MB_MEMORIES; word++) begin
      if (addr == ADDR_MBIST_MEM + apb_addr_t'(WORD_BYTES * word)) begin
        result.sel  = REG_MBIST_MEM;
        result.word = WORD_SEL_W'(word);
      end
    end
    for (int word = 0; word < MB_ELEMENTS; word++) begin
      if (addr == ADDR_MBIST_ELEM + apb_addr_t'(WORD_BYTES * word)) begin
        result.sel  = REG_MBIST_ELEM;
        result.word = WORD_SEL_W'(word);
      end
    end
    for (int word = 0; word < MBIST_STATUS_WORDS; word++) begin
      if (addr == ADDR_MBIST_STATUS + apb_addr_t'(WORD_BYTES * word)) begin
        result.sel  = REG_MBIST_STATUS;
        result.word = WORD_SEL_W'(word);
      end
    end
    return result;
  endfunction

  function automatic logic is_read_only(input reg_e sel);
    return sel inside {REG_ID, REG_STATUS, REG_PREDICT, REG_CYCLES, REG_FAIL_MAP, REG_ERR,
        REG_DIAG, REG_MISR_LO, REG_MISR_HI, REG_COMP_STATUS, REG_DIAG_DATA, REG_DIAG_OBS,
        REG_MBIST_STATUS};
  endfunction

  // DIAG_OBS is read through the capture buffer port like a DIAG_DATA word
  function automatic logic is_diag_read(input reg_e sel);
    return sel inside {REG_DIAG_DATA, REG_DIAG_OBS};
  endfunction

  function automatic logic is_config(input reg_e sel);
    return sel inside {REG_CFG_SESSION, REG_CFG_CAPTURE, REG_CFG_QCH, REG_CFG_QTIMEOUT,
        REG_CFG_OTP_BASE, REG_CFG_OTP, REG_CFG_DIAG, REG_CFG_SHIFT, REG_ATE_MASK, REG_CFG_TP,
        REG_ATE_TP, REG_CFG_MBIST, REG_MBIST_MEM, REG_MBIST_MARCH, REG_MBIST_ELEM};
  endfunction

  // decode of both ports
  decode_t apb_decode;
  decode_t net_decode;
  logic config_locked;
  logic apb_refused;
  logic net_refused;

  assign apb_decode = decode(access_addr);
  assign net_decode = decode(net_addr);

  // A command waiting for its answer also locks the configuration, because the sequencer
  // checks it meanwhile. The capture buffer window is refused while a session owns the buffer.
  assign config_locked = ctrl.status.busy || ctrl.status.diag_pending || ctrl.cmd_valid;

  assign apb_refused = (apb_decode.sel == REG_NONE)
      || (access_write && (!(&access_strb) || is_read_only(
      apb_decode.sel
  ) || (is_config(
      apb_decode.sel
  ) && config_locked))) || (!access_write && is_diag_read(apb_decode.sel) && ctrl.status.busy);

  assign net_refused = (net_decode.sel == REG_NONE) || (net_write && (is_read_only(
      net_decode.sel
  ) || (is_config(
      net_decode.sel
  ) && config_locked))) || (!net_write && is_diag_read(net_decode.sel) && ctrl.status.busy);

  // The network starts an access only in a cycle without an APB access, so APB is applied
  // first when both meet. A network access that has started runs to its end beside APB.
  logic net_started;
  logic net_active;

  assign net_active = net_valid && (net_started || !access_valid);

  always_ff @(posedge clk) begin
    if (rst) begin
      net_started <= 1'b0;
    end else begin
      net_started <= net_active && !net_ready;
    end
  end

  // command port, shared
  // A network command that is waiting keeps the port, so an APB command behind it waits too.
  logic apb_cmd_request;
  logic net_cmd_request;
  logic apb_cmd_grant;
  logic net_cmd_grant;
  logic net_cmd_owner;
  cmd_t apb_cmd;
  cmd_t net_cmd;

  assign apb_cmd_request = access_valid && access_write && apb_decode.sel == REG_CMD
      && (&access_strb);
  assign net_cmd_request = net_active && net_write && net_decode.sel == REG_CMD;
  assign apb_cmd_grant = apb_cmd_request && !net_cmd_owner;
  assign net_cmd_grant = net_cmd_request && !apb_cmd_grant;

  always_ff @(posedge clk) begin
    if (rst) begin
      net_cmd_owner <= 1'b0;
    end else begin
      net_cmd_owner <= net_cmd_grant && !ctrl.cmd_done;
    end
  end

  assign apb_cmd = '{
          slice: access_wdata[CMD_SLICE_LSB+:SLICE_W],
          op: cmd_op_e'(access_wdata[CMD_OP_LSB+:$bits(cmd_op_e)])
      };
  assign net_cmd = '{
          slice: net_wdata[CMD_SLICE_LSB+:SLICE_W],
          op: cmd_op_e'(net_wdata[CMD_OP_LSB+:$bits(cmd_op_e)])
      };

  assign ctrl.cmd_valid = apb_cmd_grant || net_cmd_grant;
  assign ctrl.cmd = apb_cmd_grant ? apb_cmd : net_cmd;

  // capture buffer reads take one wait state for the ram, and at most one port reads per cycle
  logic apb_diag_read;
  logic net_diag_read;
  logic apb_diag_waited;
  logic net_diag_waited;

  assign apb_diag_read = access_valid && !access_write && is_diag_read(apb_decode.sel)
      && !apb_refused;
  assign net_diag_read = net_active && !net_write && is_diag_read(net_decode.sel)
      && !net_refused;

  always_ff @(posedge clk) begin
    if (rst) begin
      apb_diag_waited <= 1'b0;
      net_diag_waited <= 1'b0;
    end else begin
      apb_diag_waited <= apb_diag_read && !apb_diag_waited;
      net_diag_waited <= net_diag_read && !net_diag_waited;
    end
  end

  assign diag.read = (apb_diag_read && !apb_diag_waited) || (net_diag_read && !net_diag_waited);
  assign diag.read_row = diag_row;
  assign diag.read_word = DIAG_WORD_W'((apb_diag_read && !apb_diag_waited) ? apb_decode.word
      : net_decode.word);

  // completion
  assign access_ready = (!apb_cmd_request || (apb_cmd_grant && ctrl.cmd_done))
      && (!apb_diag_read || apb_diag_waited);
  assign access_error = apb_refused || (apb_cmd_grant && ctrl.cmd_refused);

  assign net_ready = net_active && (!net_cmd_request || (net_cmd_grant && ctrl.cmd_done))
      && (!net_diag_read || net_diag_waited);
  assign net_error = net_refused || (net_cmd_grant && ctrl.cmd_refused);

  // memory bist results, reserved bits read 0 whatever the engine drives
  function automatic logic [DATA_W-1:0] mbist_status_value(input logic [WORD_SEL_W-1:0] word);
    mbist_status0_t first;
    mbist_status2_t progress;
    first = ctrl.mbist_status0;
    first.reserved_31_28 = '0;
    first.reserved_1 = 1'b0;
    progress = ctrl.mbist_status2;
    progress.reserved_31_28 = '0;
    case (word)
      WORD_SEL_W'(0): return DATA_W'(first);
      WORD_SEL_W'(1): return ctrl.mbist_status1;
      WORD_SEL_W'(2): return DATA_W'(progress);
      default: return '0;
    endcase
  endfunction

  // read mux
  function automatic logic [DATA_W-1:0] read_value(input decode_t selected);
    unique case (selected.sel)
      REG_ID: return ID_VALUE;
      REG_CFG_SESSION: return DATA_W'(cfg_session);
      REG_CFG_CAPTURE: return DATA_W'(cfg_capture);
      REG_CFG_QCH: return DATA_W'(cfg_qch);
      REG_CFG_QTIMEOUT: return DATA_W'(cfg_qtimeout);
      REG_CFG_OTP_BASE: return {cfg_otp_base, 2'b00};
      REG_CFG_OTP: return DATA_W'(cfg_otp);
      REG_CFG_DIAG: return DATA_W'(cfg_diag_enable);
      REG_STATUS: return DATA_W'({ctrl.mbist_segs, ctrl.mbist_fail, ctrl.status});
      REG_PREDICT: return ctrl.predict;
      REG_CYCLES: return ctrl.cycles;
      REG_FAIL_MAP: return ctrl.fail_map;
      REG_ERR: return DATA_W'(ctrl.err);
      REG_FAULT: return DATA_W'(fault);
      REG_IRQ_EN: return DATA_W'(irq_enable);
      REG_IRQ_STATUS: return DATA_W'(irq_status);
      REG_DIAG: return DATA_W'(diag.result);
      REG_DIAG_ROW: return DATA_W'(diag_row);
      REG_MISR_LO: return ctrl.misr_value[0+:DATA_W];
      REG_MISR_HI: return ctrl.misr_value[DATA_W+:DATA_W];
      REG_COMP_STATUS: return DATA_W'(ctrl.comp_status);
      REG_CFG_SHIFT: return DATA_W'(cfg_shift);
      REG_ATE_MASK: return ate_mask[DATA_W*selected.word+:DATA_W];
      REG_DIAG_DATA: return diag.read_data;
      REG_CFG_TP: return DATA_W'(cfg_tp);
      REG_DIAG_OBS: return diag.read_data;
      REG_ATE_TP: return ate_tp;
      REG_CFG_MBIST: return DATA_W'(cfg_mbist);
      REG_MBIST_MEM: return DATA_W'(mbist_mem[selected.word[MEM_SEL_W-1:0]]);
      REG_MBIST_MARCH: return DATA_W'(mbist_march);
      REG_MBIST_ELEM: return DATA_W'(mbist_elem[selected.word]);
      REG_MBIST_STATUS: return mbist_status_value(selected.word);
      default: return '0;
    endcase
  endfunction

  assign access_rdata = (access_valid && !access_write && !apb_refused) ? read_value(
      apb_decode
  ) : '0;
  assign net_rdata = (net_active && !net_write && !net_refused) ? read_value(net_decode) : '0;

  // one write per cycle, from whichever port commits
  logic apb_commit;
  logic net_commit;
  logic write_commit;
  decode_t write_decode;
  logic [DATA_W-1:0] write_data;

  assign apb_commit   = access_valid && access_write && !apb_refused && apb_decode.sel != REG_CMD;
  assign net_commit   = net_active && net_write && !net_refused && net_decode.sel != REG_CMD;
  assign write_commit = apb_commit || net_commit;
  assign write_decode = apb_commit ? apb_decode : net_decode;
  assign write_data   = apb_commit ? access_wdata : net_wdata;

  // write data as register values, reserved bits cleared
  cfg_session_t session_value;
  cfg_qch_t qch_value;
  cfg_otp_t otp_value;
  cfg_mbist_t mbist_cfg_value;
  mbist_mem_t mem_value;
  mbist_march_t march_value;
  mbist_elem_t elem_value;
  logic [FAULT_W-1:0] fault_clear;
  logic [FAULT_W-1:0] fault_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_set;

  always_comb begin
    session_value = cfg_session_t'(write_data);
    session_value.reserved_23_21 = '0;
    session_value.reserved_3 = 1'b0;
    qch_value = cfg_qch_t'(write_data);
    qch_value.reserved_30_24 = '0;
    qch_value.reserved_7_4 = '0;
    otp_value = cfg_otp_t'(write_data[$bits(cfg_otp_t)-1:0]);
    otp_value.reserved_7_4 = '0;
    mbist_cfg_value = cfg_mbist_t'(write_data);
    mbist_cfg_value.reserved_31_20 = '0;
    mbist_cfg_value.reserved_7_5 = '0;
    mem_value = mbist_mem_t'(write_data);
    mem_value.reserved_31_30 = '0;
    mem_value.reserved_27_26 = '0;
    mem_value.reserved_23_22 = '0;
    mem_value.reserved_15_13 = '0;
    march_value = mbist_march_t'(write_data);
    march_value.reserved_31_5 = '0;
    elem_value = mbist_elem_t'(write_data);
    elem_value.reserved_31_16 = '0;
    elem_value.reserved_7 = 1'b0;
    elem_value.reserved_3_1 = '0;
  end

  // a hardware set wins over a write-1-to-clear in the same cycle
  assign fault_clear = (write_commit && write_decode.sel == REG_FAULT) ? write_data[FAULT_W-1:0]
      : '0;
  assign irq_clear = (write_commit && write_decode.sel == REG_IRQ_STATUS) ?
      write_data[IRQ_W-1:0] : '0;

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
      cfg_shift <= CFG_SHIFT_RESET;
      cfg_qch <= CFG_QCH_RESET;
      cfg_qtimeout <= CFG_QTIMEOUT_RESET;
      cfg_otp_base <= '0;
      cfg_otp <= CFG_OTP_RESET;
      cfg_diag_enable <= 1'b0;
      ate_mask <= '0;
      cfg_tp <= CFG_TP_RESET;
      ate_tp <= '0;
      cfg_mbist <= CFG_MBIST_RESET;
      mbist_mem <= {MB_MEMORIES{MBIST_MEM_RESET}};
      mbist_march <= MBIST_MARCH_RESET;
      mbist_elem <= MBIST_ELEM_RESET;
      diag_row <= '0;
      irq_enable <= '0;
      fault <= '0;
      irq_status <= '0;
    end else begin
      if (write_commit) begin
        case (write_decode.sel)
          REG_CFG_SESSION: cfg_session <= session_value;
          REG_CFG_CAPTURE: cfg_capture <= cfg_capture_t'(write_data[$bits(cfg_capture_t)-1:0]);
          REG_CFG_SHIFT: cfg_shift <= cfg_shift_t'(write_data[$bits(cfg_shift_t)-1:0]);
          REG_CFG_QCH: cfg_qch <= qch_value;
          REG_CFG_QTIMEOUT: cfg_qtimeout <= write_data[QTIMEOUT_W-1:0];
          REG_CFG_OTP_BASE: cfg_otp_base <= write_data[DATA_W-1:DATA_W-OTP_BASE_W];
          REG_CFG_OTP: cfg_otp <= otp_value;
          REG_CFG_DIAG: cfg_diag_enable <= write_data[0];
          REG_ATE_MASK: ate_mask[DATA_W*write_decode.word+:DATA_W] <= write_data;
          REG_CFG_TP: cfg_tp <= cfg_tp_t'(write_data[$bits(cfg_tp_t)-1:0]);
          REG_ATE_TP: ate_tp <= write_data;
          REG_CFG_MBIST: cfg_mbist <= mbist_cfg_value;
          REG_MBIST_MEM: mbist_mem[write_decode.word[MEM_SEL_W-1:0]] <= mem_value;
          REG_MBIST_MARCH: mbist_march <= march_value;
          REG_MBIST_ELEM: mbist_elem[write_decode.word] <= elem_value;
          REG_DIAG_ROW: diag_row <= write_data[LEN_W-1:0];
          REG_IRQ_EN: irq_enable <= write_data[IRQ_W-1:0];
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
          shift: cfg_shift,
          qch: cfg_qch,
          qtimeout: cfg_qtimeout,
          otp_base: cfg_otp_base,
          otp: cfg_otp,
          diag_enable: cfg_diag_enable,
          ate_mask: ate_mask,
          tp: cfg_tp,
          ate_tp: ate_tp,
          mbist: '{cfg: cfg_mbist, mem: mbist_mem, march: mbist_march, elem: mbist_elem}
      };

  assign fault_det = fault[FAULT_DET_BIT];
  assign fault_inf = fault[FAULT_INF_BIT];
  assign irq = |(irq_status & irq_enable);

  // crossings toward the sequencer
  assign ctrl.ate_request = ate_request;
  assign ctrl.ate_cfg = ate_cfg;
  assign ctrl.jtag_reset = jtag_reset;

endmodule
