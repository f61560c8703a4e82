module wtn_regs_dump;
  import wtn_pkg::*;

  localparam int unsigned DATA_W = 32;
  localparam int unsigned FIELD_W = 32;

  logic clk;
  logic rst;
  logic access_valid;
  logic access_write;
  apb_addr_t access_addr;
  logic [DATA_W-1:0] access_wdata;
  logic [3:0] access_strb;
  logic access_ready;
  logic [DATA_W-1:0] access_rdata;
  logic access_error;
  // verilator lint_off UNUSEDSIGNAL
  // the lines are seen through the FAULT and IRQ_STATUS reads
  logic fault_det;
  logic fault_inf;
  logic irq;
  // verilator lint_on UNUSEDSIGNAL

  wtn_ctrl_if ctrl ();
  wtn_diag_if diag_if ();

  // the register network's port stays idle
  // verilator lint_off UNUSEDSIGNAL
  logic net_ready;
  logic [DATA_W-1:0] net_rdata;
  logic net_error;
  // verilator lint_on UNUSEDSIGNAL

  wtn_acc_regs u_regs (
      .clk         (clk),
      .rst         (rst),
      .access_valid(access_valid),
      .access_write(access_write),
      .access_addr (access_addr),
      .access_wdata(access_wdata),
      .access_strb (access_strb),
      .access_ready(access_ready),
      .access_rdata(access_rdata),
      .access_error(access_error),
      .net_valid   (1'b0),
      .net_write   (1'b0),
      .net_addr    ('0),
      .net_wdata   ('0),
      .net_ready   (net_ready),
      .net_rdata   (net_rdata),
      .net_error   (net_error),
      .ate_request (1'b0),
      .ate_cfg     ('0),
      .jtag_reset  (1'b0),
      .ctrl        (ctrl),
      .diag        (diag_if),
      .fault_det   (fault_det),
      .fault_inf   (fault_inf),
      .irq         (irq)
  );

  always #5 clk = !clk;

  int out;

  function automatic void entry(string name, logic [FIELD_W-1:0] value);
    $fdisplay(out, "%s 0x%08x", name, value);
  endfunction

  // a field is printed as its shift and its in-place mask
  function automatic void field(string name, logic [FIELD_W-1:0] mask);
    int shift;
    shift = 0;
    while (shift < FIELD_W - 1 && !mask[shift]) shift++;
    entry({name, "_SHIFT"}, FIELD_W'(shift));
    entry({name, "_MASK"}, mask);
  endfunction

  task automatic access (input logic write, input apb_addr_t addr, input logic [DATA_W-1:0] data,
                         output logic [DATA_W-1:0] read_data);
    @(negedge clk);
    access_valid = 1'b1;
    access_write = write;
    access_addr  = addr;
    access_wdata = data;
    access_strb  = 4'hF;
    #1;
    if (!access_ready || access_error) $fatal(1, "access to 0x%03x refused", addr);
    read_data = access_rdata;
    @(negedge clk);
    access_valid = 1'b0;
  endtask

  task automatic reset_value(string name, apb_addr_t addr);
    logic [DATA_W-1:0] value;
    access (1'b0, addr, '0, value);
    entry({name, "_RESET"}, value);
  endtask

  // bits of a register that take a written one
  task automatic writable(string name, apb_addr_t addr);
    logic [DATA_W-1:0] value;
    access (1'b1, addr, '1, value);
    access (1'b0, addr, '0, value);
    entry({name, "_WRITABLE"}, value);
  endtask

  // bits of CMD that reach one command field
  task automatic command_field(string name, logic use_slice);
    logic [DATA_W-1:0] mask;
    mask = '0;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      @(negedge clk);
      access_valid = 1'b1;
      access_write = 1'b1;
      access_addr  = ADDR_CMD;
      access_wdata = DATA_W'(1) << bit_index;
      access_strb  = 4'hF;
      #1;
      if (!ctrl.cmd_valid) $fatal(1, "CMD write not forwarded");
      if (use_slice ? (ctrl.cmd.slice != '0) : (ctrl.cmd.op != CMD_NOP)) mask[bit_index] = 1'b1;
    end
    access_valid = 1'b0;
    field(name, mask);
  endtask

  // DIAG_OBS reads the capture buffer port's observation word after one wait state
  task automatic diag_obs_read();
    logic [DATA_W-1:0] value;
    @(negedge clk);
    access_valid = 1'b1;
    access_write = 1'b0;
    access_addr  = ADDR_DIAG_OBS;
    access_strb  = 4'hF;
    #1;
    if (access_ready || !diag_if.read || diag_if.read_word != DIAG_OBS_WORD)
      $fatal(1, "DIAG_OBS read without its wait state on word %0d", DIAG_OBS_WORD);
    @(posedge clk);
    diag_if.read_data = 32'hA5C3_0F96;
    @(negedge clk);
    if (!access_ready || access_error) $fatal(1, "DIAG_OBS read not completed");
    value = access_rdata;
    if (value != 32'hA5C3_0F96) $fatal(1, "DIAG_OBS read 0x%08x", value);
    access_valid = 1'b0;
    diag_if.read_data = '0;
    @(negedge clk);
  endtask

  // a register read with every bit of its source set
  task automatic readable(string name, apb_addr_t addr);
    logic [DATA_W-1:0] value;
    access (1'b0, addr, '0, value);
    entry({name, "_READABLE"}, value);
  endtask

  // a write that the register file must refuse, leaving the register as it was
  task automatic refused(string name, apb_addr_t addr);
    logic [DATA_W-1:0] prior;
    logic [DATA_W-1:0] later;
    access (1'b0, addr, '0, prior);
    @(negedge clk);
    access_valid = 1'b1;
    access_write = 1'b1;
    access_addr  = addr;
    access_wdata = ~prior;
    access_strb  = 4'hF;
    #1;
    if (!access_ready || !access_error) $fatal(1, "%s write not refused", name);
    @(negedge clk);
    access_valid = 1'b0;
    access (1'b0, addr, '0, later);
    if (later != prior) $fatal(1, "%s changed by a refused write", name);
  endtask

  // one value for registers of one layout, so the header holds it once
  task automatic same_value(string name, logic [DATA_W-1:0] values[$]);
    foreach (values[n]) begin
      if (values[n] != values[0]) $fatal(1, "%s differs between registers", name);
    end
    entry(name, values[0]);
  endtask

  // bit of a sticky register that one event sets
  task automatic event_bit(string name, apb_addr_t addr, int event_index);
    logic [DATA_W-1:0] value;
    @(negedge clk);
    {ctrl.ev_done, ctrl.ev_err, diag_if.ev_diag, ctrl.ev_fault_det, ctrl.ev_fault_inf} = 5'b10000
        >> event_index;
    @(negedge clk);
    {ctrl.ev_done, ctrl.ev_err, diag_if.ev_diag, ctrl.ev_fault_det, ctrl.ev_fault_inf} = '0;
    access (1'b0, addr, '0, value);
    field(name, value);
    access (1'b1, addr, '1, value);
  endtask

  cfg_session_t session;
  cfg_capture_t capture;
  cfg_shift_t shift;
  cfg_tp_t tp;
  cfg_qch_t qch;
  cfg_otp_t otp;
  status_t status;
  err_t err;
  diag_t diag;
  cfg_mbist_t mbist_cfg;
  mbist_mem_t mbist_mem;
  mbist_march_t mbist_march;
  mbist_elem_t mbist_elem;
  mbist_status0_t first;
  mbist_status2_t progress;
  logic [DATA_W-1:0] row_mask;
  logic [DATA_W-1:0] values[$];

  initial begin
    string path;
    if (!$value$plusargs("out=%s", path)) $fatal(1, "usage: +out=<dump file>");
    out = $fopen(path, "w");
    if (out == 0) $fatal(1, "cannot write %s", path);
    clk = 1'b0;
    rst = 1'b1;
    access_valid = 1'b0;
    access_write = 1'b0;
    access_addr = '0;
    access_wdata = '0;
    access_strb = '0;
    ctrl.cmd_done = 1'b0;
    ctrl.cmd_refused = 1'b0;
    ctrl.status = '0;
    ctrl.err = '0;
    ctrl.predict = '0;
    ctrl.cycles = '0;
    ctrl.fail_map = '0;
    ctrl.misr_value = '0;
    ctrl.comp_status = '0;
    ctrl.mbist_fail = 1'b0;
    ctrl.mbist_segs = '0;
    ctrl.mbist_status0 = '0;
    ctrl.mbist_status1 = '0;
    ctrl.mbist_status2 = '0;
    diag_if.result = '0;
    diag_if.read_data = '0;
    {ctrl.ev_done, ctrl.ev_err, diag_if.ev_diag, ctrl.ev_fault_det, ctrl.ev_fault_inf} = '0;

    // map
    entry("REG_ID", FIELD_W'(ADDR_ID));
    entry("REG_CFG_SESSION", FIELD_W'(ADDR_CFG_SESSION));
    entry("REG_CFG_CAPTURE", FIELD_W'(ADDR_CFG_CAPTURE));
    entry("REG_CFG_QCH", FIELD_W'(ADDR_CFG_QCH));
    entry("REG_CFG_QTIMEOUT", FIELD_W'(ADDR_CFG_QTIMEOUT));
    entry("REG_CFG_OTP_BASE", FIELD_W'(ADDR_CFG_OTP_BASE));
    entry("REG_CFG_OTP", FIELD_W'(ADDR_CFG_OTP));
    entry("REG_CFG_DIAG", FIELD_W'(ADDR_CFG_DIAG));
    entry("REG_CMD", FIELD_W'(ADDR_CMD));
    entry("REG_STATUS", FIELD_W'(ADDR_STATUS));
    entry("REG_PREDICT", FIELD_W'(ADDR_PREDICT));
    entry("REG_CYCLES", FIELD_W'(ADDR_CYCLES));
    entry("REG_FAIL_MAP", FIELD_W'(ADDR_FAIL_MAP));
    entry("REG_ERR", FIELD_W'(ADDR_ERR));
    entry("REG_FAULT", FIELD_W'(ADDR_FAULT));
    entry("REG_IRQ_EN", FIELD_W'(ADDR_IRQ_EN));
    entry("REG_IRQ_STATUS", FIELD_W'(ADDR_IRQ_STATUS));
    entry("REG_DIAG", FIELD_W'(ADDR_DIAG));
    entry("REG_DIAG_ROW", FIELD_W'(ADDR_DIAG_ROW));
    entry("REG_MISR_LO", FIELD_W'(ADDR_MISR_LO));
    entry("REG_MISR_HI", FIELD_W'(ADDR_MISR_HI));
    entry("REG_COMP_STATUS", FIELD_W'(ADDR_COMP_STATUS));
    entry("REG_CFG_SHIFT", FIELD_W'(ADDR_CFG_SHIFT));
    entry("REG_CFG_TP", FIELD_W'(ADDR_CFG_TP));
    entry("REG_DIAG_OBS", FIELD_W'(ADDR_DIAG_OBS));
    entry("REG_ATE_TP", FIELD_W'(ADDR_ATE_TP));
    for (int word = 0; word < MASK_WORDS; word++) begin
      entry($sformatf("REG_DIAG_DATA%0d", word), FIELD_W'(ADDR_DIAG_DATA) + FIELD_W'(4 * word));
      entry($sformatf("REG_ATE_MASK%0d", word), FIELD_W'(ADDR_ATE_MASK) + FIELD_W'(4 * word));
    end
    entry("REG_CFG_MBIST", FIELD_W'(ADDR_CFG_MBIST));
    for (int memory = 0; memory < MB_MEMORIES; memory++) begin
      entry($sformatf("REG_MBIST_MEM%0d", memory), FIELD_W'(ADDR_MBIST_MEM) + FIELD_W'(4 * memory));
    end
    entry("REG_MBIST_MARCH", FIELD_W'(ADDR_MBIST_MARCH));
    for (int element = 0; element < MB_ELEMENTS; element++) begin
      entry($sformatf("REG_MBIST_ELEM%0d", element),
            FIELD_W'(ADDR_MBIST_ELEM) + FIELD_W'(4 * element));
    end
    for (int word = 0; word < MBIST_STATUS_WORDS; word++) begin
      entry($sformatf("REG_MBIST_STATUS%0d", word),
            FIELD_W'(ADDR_MBIST_STATUS) + FIELD_W'(4 * word));
    end
    entry("DIAG_DATA_WORDS", FIELD_W'(NUM_CHAINS / DATA_W));
    entry("ATE_MASK_WORDS", FIELD_W'(MASK_WORDS));
    entry("MBIST_MEMORIES", FIELD_W'(MB_MEMORIES));
    entry("MBIST_ELEMENTS", FIELD_W'(MB_ELEMENTS));
    entry("ID_VALUE", ID_VALUE);

    // fields of the package structs
    session = '0;
    session.mode = '1;
    field("CFG_SESSION_MODE", FIELD_W'(session));
    session = '0;
    session.stop_on_fail = '1;
    field("CFG_SESSION_STOP_ON_FAIL", FIELD_W'(session));
    session = '0;
    session.slices = '1;
    field("CFG_SESSION_SLICES", FIELD_W'(session));
    session = '0;
    session.pats = '1;
    field("CFG_SESSION_PATS", FIELD_W'(session));
    session = '0;
    session.chain_len = '1;
    field("CFG_SESSION_CHAIN_LEN", FIELD_W'(session));
    entry("MODE_SLICE", FIELD_W'(MODE_SLICE));
    entry("MODE_KEYON", FIELD_W'(MODE_KEYON));

    for (int group = 0; group < NUM_GROUPS; group++) begin
      capture = '0;
      capture.pulses[group] = '1;
      field($sformatf("CFG_CAPTURE_PULSES%0d", group), FIELD_W'(capture));
    end
    capture = '0;
    capture.group_mask = '1;
    field("CFG_CAPTURE_GROUP_MASK", FIELD_W'(capture));
    capture = '0;
    capture.stagger = '1;
    field("CFG_CAPTURE_STAGGER", FIELD_W'(capture));
    capture = '0;
    capture.launch = '1;
    field("CFG_CAPTURE_LAUNCH", FIELD_W'(capture));

    shift = '0;
    shift.phase = '1;
    field("CFG_SHIFT_PHASE", FIELD_W'(shift));

    tp = '0;
    tp.enable = '1;
    field("CFG_TP_TP_ENABLE", FIELD_W'(tp));

    qch = '0;
    qch.retries = '1;
    field("CFG_QCH_RETRIES", FIELD_W'(qch));
    qch = '0;
    qch.retry_wait = '1;
    field("CFG_QCH_RETRY_WAIT", FIELD_W'(qch));
    qch = '0;
    qch.reset_hold = '1;
    field("CFG_QCH_RESET_HOLD", FIELD_W'(qch));
    qch = '0;
    qch.wake_abort = '1;
    field("CFG_QCH_WAKE_ABORT", FIELD_W'(qch));

    field("CFG_QTIMEOUT_CYCLES", FIELD_W'({$bits(ctrl.cfg.qtimeout) {1'b1}}));
    field("CFG_OTP_BASE_BASE", FIELD_W'({$bits(ctrl.cfg.otp_base) {1'b1}}) << 2);

    otp = '0;
    otp.retries = '1;
    field("CFG_OTP_RETRIES", FIELD_W'(otp));
    otp = '0;
    otp.pready_timeout = '1;
    field("CFG_OTP_PREADY_TIMEOUT", FIELD_W'(otp));
    field("CFG_DIAG_ENABLE", FIELD_W'({$bits(ctrl.cfg.diag_enable) {1'b1}}));

    entry("CMD_NOP", FIELD_W'(CMD_NOP));
    entry("CMD_RUN", FIELD_W'(CMD_RUN));
    entry("CMD_RUN_SLICE", FIELD_W'(CMD_RUN_SLICE));
    entry("CMD_ABORT", FIELD_W'(CMD_ABORT));
    entry("CMD_CLEAR", FIELD_W'(CMD_CLEAR));

    status = '0;
    status.busy = '1;
    field("STATUS_BUSY", FIELD_W'(status));
    status = '0;
    status.done = '1;
    field("STATUS_DONE", FIELD_W'(status));
    status = '0;
    status.pass = '1;
    field("STATUS_PASS", FIELD_W'(status));
    status = '0;
    status.fail = '1;
    field("STATUS_FAIL", FIELD_W'(status));
    status = '0;
    status.aborted = '1;
    field("STATUS_ABORTED", FIELD_W'(status));
    status = '0;
    status.diag_pending = '1;
    field("STATUS_DIAG_PENDING", FIELD_W'(status));
    status = '0;
    status.ready = '1;
    field("STATUS_READY", FIELD_W'(status));
    status = '0;
    status.otp_open = '1;
    field("STATUS_OTP_OPEN", FIELD_W'(status));
    status = '0;
    status.phase = phase_e'('1);
    field("STATUS_PHASE", FIELD_W'(status));
    status = '0;
    status.slice = '1;
    field("STATUS_SLICE", FIELD_W'(status));
    status = '0;
    status.wake_seen = '1;
    field("STATUS_WAKE_SEEN", FIELD_W'(status));
    status = '0;
    status.diag_session = '1;
    field("STATUS_DIAG_SESSION", FIELD_W'(status));
    status = '0;
    status.ate = '1;
    field("STATUS_ATE", FIELD_W'(status));

    entry("PHASE_IDLE", FIELD_W'(PHASE_IDLE));
    entry("PHASE_FETCH", FIELD_W'(PHASE_FETCH));
    entry("PHASE_QUIESCE", FIELD_W'(PHASE_QUIESCE));
    entry("PHASE_DENY_WAIT", FIELD_W'(PHASE_DENY_WAIT));
    entry("PHASE_ENTER", FIELD_W'(PHASE_ENTER));
    entry("PHASE_SHIFT", FIELD_W'(PHASE_SHIFT));
    entry("PHASE_CAPTURE", FIELD_W'(PHASE_CAPTURE));
    entry("PHASE_SLICE_END", FIELD_W'(PHASE_SLICE_END));
    entry("PHASE_EXIT", FIELD_W'(PHASE_EXIT));
    entry("PHASE_RELEASE", FIELD_W'(PHASE_RELEASE));
    entry("PHASE_ATE", FIELD_W'(PHASE_ATE));
    entry("PHASE_LOCKOUT", FIELD_W'(PHASE_LOCKOUT));

    err = '0;
    err.code = err_code_e'('1);
    field("ERR_CODE", FIELD_W'(err));
    err = '0;
    err.slice = '1;
    field("ERR_SLICE", FIELD_W'(err));
    entry("ERR_NONE", FIELD_W'(ERR_NONE));
    entry("ERR_CFG", FIELD_W'(ERR_CFG));
    entry("ERR_OTP", FIELD_W'(ERR_OTP));
    entry("ERR_DENIED", FIELD_W'(ERR_DENIED));
    entry("ERR_QTIMEOUT", FIELD_W'(ERR_QTIMEOUT));
    entry("ERR_WATCHDOG", FIELD_W'(ERR_WATCHDOG));

    diag = '0;
    diag.valid = '1;
    field("DIAG_VALID", FIELD_W'(diag));
    diag = '0;
    diag.no_fail = '1;
    field("DIAG_NO_FAIL", FIELD_W'(diag));
    diag = '0;
    diag.invalid = '1;
    field("DIAG_INVALID", FIELD_W'(diag));
    diag = '0;
    diag.slice = '1;
    field("DIAG_SLICE", FIELD_W'(diag));
    diag = '0;
    diag.interval = '1;
    field("DIAG_INTERVAL", FIELD_W'(diag));
    diag = '0;
    diag.pattern = '1;
    field("DIAG_PATTERN", FIELD_W'(diag));

    mbist_cfg = '0;
    mbist_cfg.enable = '1;
    field("CFG_MBIST_EN", FIELD_W'(mbist_cfg));
    mbist_cfg = '0;
    mbist_cfg.stop_on_fail = '1;
    field("CFG_MBIST_STOP_ON_FAIL", FIELD_W'(mbist_cfg));
    mbist_cfg = '0;
    mbist_cfg.seg_words = '1;
    field("CFG_MBIST_SEG_WORDS", FIELD_W'(mbist_cfg));

    mbist_mem = '0;
    mbist_mem.words = '1;
    field("MBIST_MEM_WORDS", FIELD_W'(mbist_mem));
    mbist_mem = '0;
    mbist_mem.width = '1;
    field("MBIST_MEM_WIDTH", FIELD_W'(mbist_mem));
    mbist_mem = '0;
    mbist_mem.latency = '1;
    field("MBIST_MEM_LATENCY", FIELD_W'(mbist_mem));
    mbist_mem = '0;
    mbist_mem.group = '1;
    field("MBIST_MEM_GROUP", FIELD_W'(mbist_mem));

    mbist_march = '0;
    mbist_march.elements = '1;
    field("MBIST_MARCH_ELEMENTS", FIELD_W'(mbist_march));
    mbist_march = '0;
    mbist_march.background = '1;
    field("MBIST_MARCH_BACKGROUND", FIELD_W'(mbist_march));

    mbist_elem = '0;
    mbist_elem.order = '1;
    field("MBIST_ELEM_ORDER", FIELD_W'(mbist_elem));
    mbist_elem = '0;
    mbist_elem.ops = '1;
    field("MBIST_ELEM_OPS", FIELD_W'(mbist_elem));
    for (int operation = 0; operation < MB_OPS; operation++) begin
      mbist_elem = '0;
      mbist_elem.codes[operation] = '1;
      field($sformatf("MBIST_ELEM_OP%0d", operation), FIELD_W'(mbist_elem));
    end
    entry("MBIST_OP_R0", FIELD_W'(MB_R0));
    entry("MBIST_OP_R1", FIELD_W'(MB_R1));
    entry("MBIST_OP_W0", FIELD_W'(MB_W0));
    entry("MBIST_OP_W1", FIELD_W'(MB_W1));

    first = '0;
    first.valid = '1;
    field("MBIST_STATUS0_VALID", FIELD_W'(first));
    first = '0;
    first.position.address_test = '1;
    field("MBIST_STATUS0_ADDR_TEST", FIELD_W'(first));
    first = '0;
    first.position.memory = '1;
    field("MBIST_STATUS0_MEMORY", FIELD_W'(first));
    first = '0;
    first.position.step = '1;
    field("MBIST_STATUS0_STEP", FIELD_W'(first));
    first = '0;
    first.position.operation = '1;
    field("MBIST_STATUS0_OPERATION", FIELD_W'(first));
    first = '0;
    first.position.address = '1;
    field("MBIST_STATUS0_ADDRESS", FIELD_W'(first));
    first = '0;
    first.slice = '1;
    field("MBIST_STATUS0_SLICE", FIELD_W'(first));

    progress = '0;
    progress.issued = '1;
    field("MBIST_STATUS2_ISSUED", FIELD_W'(progress));
    progress = '0;
    progress.complete = '1;
    field("MBIST_STATUS2_COMPLETE", FIELD_W'(progress));
    progress = '0;
    progress.position.address_test = '1;
    field("MBIST_STATUS2_ADDR_TEST", FIELD_W'(progress));
    progress = '0;
    progress.position.memory = '1;
    field("MBIST_STATUS2_MEMORY", FIELD_W'(progress));
    progress = '0;
    progress.position.step = '1;
    field("MBIST_STATUS2_STEP", FIELD_W'(progress));
    progress = '0;
    progress.position.operation = '1;
    field("MBIST_STATUS2_OPERATION", FIELD_W'(progress));
    progress = '0;
    progress.position.address = '1;
    field("MBIST_STATUS2_ADDRESS", FIELD_W'(progress));
    progress = '0;
    progress.segment = '1;
    field("MBIST_STATUS2_SEGMENT", FIELD_W'(progress));

    // behaviour of the register file itself
    repeat (2) @(negedge clk);
    rst = 1'b0;
    reset_value("CFG_SESSION", ADDR_CFG_SESSION);
    reset_value("CFG_CAPTURE", ADDR_CFG_CAPTURE);
    reset_value("CFG_QCH", ADDR_CFG_QCH);
    reset_value("CFG_QTIMEOUT", ADDR_CFG_QTIMEOUT);
    reset_value("CFG_OTP_BASE", ADDR_CFG_OTP_BASE);
    reset_value("CFG_OTP", ADDR_CFG_OTP);
    reset_value("CFG_DIAG", ADDR_CFG_DIAG);
    reset_value("CFG_SHIFT", ADDR_CFG_SHIFT);
    reset_value("CFG_TP", ADDR_CFG_TP);
    reset_value("ATE_TP", ADDR_ATE_TP);
    writable("CFG_SESSION", ADDR_CFG_SESSION);
    access (1'b0, ADDR_CFG_SESSION, '0, row_mask);
    if (row_mask != DATA_W'(ctrl.cfg.session)) $fatal(1, "CFG_SESSION differs from cfg.session");
    writable("CFG_CAPTURE", ADDR_CFG_CAPTURE);
    writable("CFG_QCH", ADDR_CFG_QCH);
    writable("CFG_QTIMEOUT", ADDR_CFG_QTIMEOUT);
    writable("CFG_OTP_BASE", ADDR_CFG_OTP_BASE);
    writable("CFG_OTP", ADDR_CFG_OTP);
    writable("CFG_DIAG", ADDR_CFG_DIAG);
    writable("CFG_SHIFT", ADDR_CFG_SHIFT);
    access (1'b0, ADDR_CFG_SHIFT, '0, row_mask);
    if (row_mask != DATA_W'(ctrl.cfg.shift)) $fatal(1, "CFG_SHIFT differs from cfg.shift");
    writable("CFG_TP", ADDR_CFG_TP);
    access (1'b0, ADDR_CFG_TP, '0, row_mask);
    if (row_mask != DATA_W'(ctrl.cfg.tp)) $fatal(1, "CFG_TP differs from cfg.tp");
    writable("ATE_TP", ADDR_ATE_TP);
    access (1'b0, ADDR_ATE_TP, '0, row_mask);
    if (row_mask != ctrl.cfg.ate_tp) $fatal(1, "ATE_TP differs from cfg.ate_tp");
    diag_obs_read();

    // memory bist configuration
    reset_value("CFG_MBIST", ADDR_CFG_MBIST);
    values = {};
    for (int memory = 0; memory < MB_MEMORIES; memory++) begin
      access (1'b0, ADDR_MBIST_MEM + apb_addr_t'(4 * memory), '0, row_mask);
      values.push_back(row_mask);
    end
    same_value("MBIST_MEM_RESET", values);
    reset_value("MBIST_MARCH", ADDR_MBIST_MARCH);
    for (int element = 0; element < MB_ELEMENTS; element++) begin
      reset_value($sformatf("MBIST_ELEM%0d", element), ADDR_MBIST_ELEM + apb_addr_t'(4 * element));
    end

    // each word written alone, so a decode that reaches a neighbour shows in cfg.mbist
    writable("CFG_MBIST", ADDR_CFG_MBIST);
    access (1'b0, ADDR_CFG_MBIST, '0, row_mask);
    if (row_mask != DATA_W'(ctrl.cfg.mbist.cfg)) $fatal(1, "CFG_MBIST differs from cfg.mbist");
    values = {};
    for (int memory = 0; memory < MB_MEMORIES; memory++) begin
      access (1'b1, ADDR_MBIST_MEM + apb_addr_t'(4 * memory), '1, row_mask);
      access (1'b0, ADDR_MBIST_MEM + apb_addr_t'(4 * memory), '0, row_mask);
      values.push_back(row_mask);
      if (row_mask != DATA_W'(ctrl.cfg.mbist.mem[memory]))
        $fatal(1, "MBIST_MEM%0d differs from cfg.mbist", memory);
      for (int other = memory + 1; other < MB_MEMORIES; other++) begin
        if (ctrl.cfg.mbist.mem[other] != MBIST_MEM_RESET)
          $fatal(1, "MBIST_MEM%0d write reached MBIST_MEM%0d", memory, other);
      end
    end
    same_value("MBIST_MEM_WRITABLE", values);
    writable("MBIST_MARCH", ADDR_MBIST_MARCH);
    access (1'b0, ADDR_MBIST_MARCH, '0, row_mask);
    if (row_mask != DATA_W'(ctrl.cfg.mbist.march)) $fatal(1, "MBIST_MARCH differs from cfg.mbist");
    values = {};
    for (int element = 0; element < MB_ELEMENTS; element++) begin
      access (1'b1, ADDR_MBIST_ELEM + apb_addr_t'(4 * element), '1, row_mask);
      access (1'b0, ADDR_MBIST_ELEM + apb_addr_t'(4 * element), '0, row_mask);
      values.push_back(row_mask);
      if (row_mask != DATA_W'(ctrl.cfg.mbist.elem[element]))
        $fatal(1, "MBIST_ELEM%0d differs from cfg.mbist", element);
      for (int other = element + 1; other < MB_ELEMENTS; other++) begin
        if (ctrl.cfg.mbist.elem[other] != mbist_elem_t'(MBIST_ELEM_RESET[other]))
          $fatal(1, "MBIST_ELEM%0d write reached MBIST_ELEM%0d", element, other);
      end
    end
    same_value("MBIST_ELEM_WRITABLE", values);

    // configuration locked by a session, results readable meanwhile
    ctrl.status.busy = 1'b1;
    refused("CFG_MBIST", ADDR_CFG_MBIST);
    refused("MBIST_MEM3", ADDR_MBIST_MEM + apb_addr_t'(4 * (MB_MEMORIES - 1)));
    refused("MBIST_MARCH", ADDR_MBIST_MARCH);
    refused("MBIST_ELEM7", ADDR_MBIST_ELEM + apb_addr_t'(4 * (MB_ELEMENTS - 1)));
    ctrl.mbist_status0 = '1;
    ctrl.mbist_status1 = '1;
    ctrl.mbist_status2 = '1;
    readable("MBIST_STATUS0", ADDR_MBIST_STATUS);
    readable("MBIST_STATUS1", ADDR_MBIST_STATUS + apb_addr_t'(4));
    readable("MBIST_STATUS2", ADDR_MBIST_STATUS + apb_addr_t'(8));
    ctrl.status.busy = 1'b0;
    for (int word = 0; word < MBIST_STATUS_WORDS; word++) begin
      refused($sformatf("MBIST_STATUS%0d", word), ADDR_MBIST_STATUS + apb_addr_t'(4 * word));
    end
    ctrl.mbist_status0 = '0;
    ctrl.mbist_status1 = '0;
    ctrl.mbist_status2 = '0;

    // STATUS bits of the memory test, from the register read
    ctrl.mbist_fail = 1'b1;
    access (1'b0, ADDR_STATUS, '0, row_mask);
    field("STATUS_MBIST_FAIL", row_mask);
    ctrl.mbist_fail = 1'b0;
    ctrl.mbist_segs = '1;
    access (1'b0, ADDR_STATUS, '0, row_mask);
    field("STATUS_MBIST_SEGS", row_mask);
    ctrl.mbist_segs = '0;

    writable("IRQ_EN", ADDR_IRQ_EN);
    writable("DIAG_ROW", ADDR_DIAG_ROW);
    access (1'b0, ADDR_DIAG_ROW, '0, row_mask);
    field("DIAG_ROW_ROW", row_mask);
    command_field("CMD_OP", 1'b0);
    command_field("CMD_SLICE", 1'b1);
    event_bit("IRQ_DONE", ADDR_IRQ_STATUS, 0);
    event_bit("IRQ_ERR", ADDR_IRQ_STATUS, 1);
    event_bit("IRQ_DIAG", ADDR_IRQ_STATUS, 2);
    event_bit("FAULT_DET", ADDR_FAULT, 3);
    event_bit("FAULT_INF", ADDR_FAULT, 4);
    $fclose(out);
    $finish;
  end

endmodule
