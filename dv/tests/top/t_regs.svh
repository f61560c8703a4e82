  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] writable;
    bit read_only;
  } reg_spec_t;

  function automatic void reg_table(ref reg_spec_t regs[$]);
    regs = '{
        '{A_ID, 32'h5754_4E01, 32'h0, 1},
        '{A_CFG_SESSION, 32'h9604_0010, 32'hFF1F_FFF7, 0},
        '{A_CFG_CAPTURE, 32'h0000_2222, 32'h003F_FFFF, 0},
        '{A_CFG_QCH, 32'h0010_1003, 32'h80FF_FF0F, 0},
        '{A_CFG_QTIMEOUT, 32'h0001_0000, 32'h00FF_FFFF, 0},
        '{A_CFG_OTP_BASE, 32'h0, 32'hFFFF_FFFC, 0},
        '{A_CFG_OTP, 32'h0000_1002, 32'h0000_FF0F, 0},
        '{A_CFG_DIAG, 32'h0, 32'h1, 0},
        '{A_STATUS, 32'h0000_0040, 32'h0, 1},
        '{A_PREDICT, 32'h0, 32'h0, 1},
        '{A_CYCLES, 32'h0, 32'h0, 1},
        '{A_FAIL_MAP, 32'h0, 32'h0, 1},
        '{A_ERR, 32'h0, 32'h0, 1},
        '{A_FAULT, 32'h0, 32'h0, 0},
        '{A_IRQ_EN, 32'h0, 32'h7, 0},
        '{A_IRQ_STATUS, 32'h0, 32'h0, 0},
        '{A_DIAG, 32'h0, 32'h0, 1},
        '{A_DIAG_ROW, 32'h0, 32'hFF, 0},
        '{A_MISR_LO, 32'h0, 32'h0, 1},
        '{A_MISR_HI, 32'h0, 32'h0, 1},
        '{A_CFG_SHIFT, 32'h0, 32'hF, 0},
        '{A_CFG_TP, 32'h0, 32'h1, 0},
        '{A_DIAG_DATA + 12'h0, 32'h0, 32'h0, 1},
        '{A_DIAG_DATA + 12'h4, 32'h0, 32'h0, 1},
        '{A_DIAG_DATA + 12'h8, 32'h0, 32'h0, 1},
        '{A_DIAG_DATA + 12'hC, 32'h0, 32'h0, 1},
        '{A_DIAG_DATA + 12'h10, 32'h0, 32'h0, 1},
        '{A_DIAG_OBS, 32'h0, 32'h0, 1},
        '{A_ATE_MASK + 12'h0, 32'h0, 32'hFFFF_FFFF, 0},
        '{A_ATE_MASK + 12'h4, 32'h0, 32'hFFFF_FFFF, 0},
        '{A_ATE_MASK + 12'h8, 32'h0, 32'hFFFF_FFFF, 0},
        '{A_ATE_MASK + 12'hC, 32'h0, 32'hFFFF_FFFF, 0},
        '{A_ATE_MASK + 12'h10, 32'h0, 32'hFFFF_FFFF, 0},
        '{A_ATE_TP, 32'h0, 32'hFFFF_FFFF, 0}
    };
  endfunction

  task automatic t_regs_reset();
    reg_spec_t regs[$];
    logic [31:0] value;
    logic error;
    session_cfg_t cfg;
    cfg = default_cfg();
    power_on();
    wait_ready(200);
    reg_table(regs);
    foreach (regs[n]) begin
      u_apb.read(regs[n].addr, value, error);
      check(!error, $sformatf("read 0x%03h", regs[n].addr));
      check_eq(value, regs[n].reset, $sformatf("reset value of 0x%03h", regs[n].addr));
      if (regs[n].addr[11:5] != A_DIAG_DATA[11:5])
        check_eq(u_apb.done_edge - u_apb.setup_edge, 1, $sformatf("0x%03h completes in its first access cycle",
                                                                   regs[n].addr));
    end
    reg_read(A_CMD, value);
    check_eq(value, 0, "CMD reads 0");

    // K_MIN of the reset CFG_CAPTURE is 20 + ceil(6 / 2)
    reg_read(A_COMP_STATUS, value);
    check_eq(value[7:0], 0, "COMP_STATUS flags after reset");
    check_eq(value[15:8], 20 + (window_length(cfg) + 1) / 2, "COMP_STATUS.K_MIN after reset");
  endtask

  task automatic t_regs_access();
    reg_spec_t regs[$];
    session_cfg_t cfg;
    logic [31:0] value;
    logic [31:0] pattern;
    logic [31:0] prior;
    logic error;
    logic [11:0] unmapped[$];
    logic [3:0] strobes[$];
    longint unsigned done_edge;
    cfg = short_cfg();
    power_on();
    wait_ready(200);
    reg_table(regs);

    // read-write fields and read-only registers
    for (int round = 0; round < 3; round++) begin
      foreach (regs[n]) begin
        if (regs[n].addr == A_FAULT || regs[n].addr == A_IRQ_STATUS) continue;
        pattern = round == 0 ? 32'hFFFF_FFFF : round == 1 ? 32'h0 : xorshift(x_state);
        reg_read(regs[n].addr, prior);
        u_apb.write(regs[n].addr, pattern, error);
        reg_read(regs[n].addr, value);
        if (regs[n].read_only) begin
          check(error, $sformatf("write to read-only 0x%03h refused", regs[n].addr));
          if (regs[n].addr != A_STATUS && regs[n].addr != A_COMP_STATUS)
            check_eq(value, prior, $sformatf("read-only 0x%03h unchanged", regs[n].addr));
        end else begin
          check(!error, $sformatf("write to 0x%03h accepted", regs[n].addr));
          check_eq(value, pattern & regs[n].writable, $sformatf("read-back of 0x%03h", regs[n].addr));
        end
      end
    end

    // unmapped addresses
    unmapped = '{12'h078, 12'h07C, 12'h098, 12'h09C, 12'h100, 12'h400, 12'hFFC};
    foreach (unmapped[n]) begin
      u_apb.read(unmapped[n], value, error);
      check(error, $sformatf("read of unmapped 0x%03h refused", unmapped[n]));
      u_apb.write(unmapped[n], 32'hFFFF_FFFF, error);
      check(error, $sformatf("write to unmapped 0x%03h refused", unmapped[n]));
    end

    // partial strobes
    power_on();
    wait_ready(200);
    strobes = '{4'h0, 4'h1, 4'h3, 4'h7, 4'hE, 4'h8};
    foreach (strobes[n]) begin
      u_apb.write_strb(A_CFG_SESSION, 32'h0101_0101, strobes[n], error);
      check(error, $sformatf("write with pstrb 0x%h refused", strobes[n]));
      reg_read(A_CFG_SESSION, value);
      check_eq(value, 32'h9604_0010, $sformatf("CFG_SESSION unchanged by pstrb 0x%h", strobes[n]));
      u_apb.write_strb(A_CMD, cmd_word(OP_RUN_SLICE, 1), strobes[n], error);
      check(error, $sformatf("CMD with pstrb 0x%h refused", strobes[n]));
      reg_read(A_STATUS, value);
      check(!value[ST_BUSY], $sformatf("CMD with pstrb 0x%h started nothing", strobes[n]));
    end

    // unknown opcodes
    for (int op = 0; op < 16; op++) begin
      if (op >= 1 && op <= 4) continue;
      u_apb.write(A_CMD, cmd_word(op, 0), error);
      check(error, $sformatf("opcode %0d refused", op));
    end

    // writes and commands during a session
    otp_synthetic(cfg.otp_base, 20);
    apply_cfg(cfg);
    reg_write(A_IRQ_EN, 32'h7);
    u_mon.arm();
    command(OP_RUN, 0, error, done_edge);
    check(!error, "RUN refused");
    wait_accept(done_edge, 10000);
    repeat (30) @(posedge clk_sys);
    u_apb.write(A_CFG_SESSION, 32'h9604_0010, error);
    check(error, "CFG_SESSION write while busy refused");
    u_apb.write(A_CFG_CAPTURE, 32'h0000_1111, error);
    check(error, "CFG_CAPTURE write while busy refused");
    u_apb.write(A_ATE_MASK, 32'h1, error);
    check(error, "ATE_MASK write while busy refused");
    u_apb.write(A_CFG_SHIFT, 32'h5, error);
    check(error, "CFG_SHIFT write while busy refused");
    u_apb.write(A_CFG_TP, 32'h1, error);
    check(error, "CFG_TP write while busy refused");
    u_apb.write(A_ATE_TP, 32'h1, error);
    check(error, "ATE_TP write while busy refused");
    u_apb.read(A_DIAG_DATA, value, error);
    check(error, "DIAG_DATA read while busy refused");
    u_apb.read(A_DIAG_OBS, value, error);
    check(error, "DIAG_OBS read while busy refused");
    u_apb.write(A_CMD, cmd_word(OP_RUN, 0), error);
    check(error, "RUN while busy refused");
    u_apb.write(A_CMD, cmd_word(OP_RUN_SLICE, 2), error);
    check(error, "RUN_SLICE while busy refused");
    u_apb.write(A_CMD, cmd_word(OP_CLEAR, 0), error);
    check(error, "CLEAR while busy refused");
    reg_read(A_CFG_SESSION, value);
    check_eq(value, session_word(cfg), "CFG_SESSION unchanged");
    reg_read(A_CFG_CAPTURE, value);
    check_eq(value, capture_word(cfg), "CFG_CAPTURE unchanged");
    reg_read(A_CFG_SHIFT, value);
    check_eq(value, cfg.phase, "CFG_SHIFT unchanged");
    reg_read(A_CFG_TP, value);
    check_eq(value, 0, "CFG_TP unchanged");
    reg_read(A_ATE_TP, value);
    check_eq(value, 0, "ATE_TP unchanged");
    wait_done(longint'(predict(cfg, 2)) + 1000);
    u_mon.disarm();
    check_cycles(longint'(predict(cfg, 2)), "session with refused writes");
    u_mon.verify_timeline(cfg, 2, K_ENTER + 2 * longint'(slice_length(cfg)), "session with refused writes");

    // diag_data read when idle has one wait state
    u_apb.read(A_DIAG_DATA, value, error);
    check(!error, "DIAG_DATA read when idle");
    check_eq(u_apb.done_edge - u_apb.setup_edge, 2, "DIAG_DATA read has one wait state");
    u_apb.read(A_DIAG_OBS, value, error);
    check(!error, "DIAG_OBS read when idle");
    check_eq(u_apb.done_edge - u_apb.setup_edge, 2, "DIAG_OBS read has one wait state");
    check_eq(value, 0, "DIAG_OBS reads 0 without DIAG.VALID");
  endtask

  // a clearing write and the hardware set of IRQ_STATUS.DONE at the edges around E
  task automatic t_regs_w1c();
    session_cfg_t cfg;
    logic [31:0] value;
    logic error;
    longint unsigned done_edge;
    longint unsigned edge0;
    longint unsigned end_edge;
    int offsets[3];
    offsets = '{1, -1, 0};
    cfg = short_cfg();
    start_test(cfg);
    otp_synthetic(cfg.otp_base, 21);

    // the last clear meets the set, so DONE is left set for the checks below
    foreach (offsets[n]) begin
      int offset;
      offset = offsets[n];
      clear_irq();
      reg_write(A_FAULT, 32'h3);
      command(OP_RUN, 0, error, done_edge);
      wait_accept(edge0, 10000);
      end_edge = edge0 + predict(cfg, 2);
      wait_edge(longint'(end_edge) + offset - 3);
      u_apb.transfer(1'b1, A_IRQ_STATUS, 32'h1, 4'hF, 0, value, error);
      check_eq(u_apb.done_edge, longint'(end_edge) + offset, $sformatf("clearing write placed at E + (%0d)", offset));
      wait_idle(1000);
      reg_read(A_IRQ_STATUS, value);
      check_eq(value[IRQ_DONE], offset <= 0, $sformatf("IRQ_STATUS.DONE after a clear at E + (%0d)", offset));
    end

    // fault bits clear one at a time, irq follows IRQ_EN
    reg_read(A_FAULT, value);
    check_eq(value[1:0], 2'b01, "FAULT.DET from the failing slices");
    reg_write(A_FAULT, 32'h2);
    repeat (2) @(posedge clk_sys);
    reg_read(A_FAULT, value);
    check_eq(value[1:0], 2'b01, "FAULT.DET kept by a write of INF");
    check(fault_det, "fault_det kept");
    reg_write(A_FAULT, 32'h1);
    repeat (2) @(posedge clk_sys);
    reg_read(A_FAULT, value);
    check_eq(value[1:0], 2'b00, "FAULT.DET cleared");
    check(!fault_det, "fault_det cleared");
    reg_write(A_IRQ_EN, 32'h0);
    repeat (2) @(posedge clk_sys);
    reg_read(A_IRQ_STATUS, value);
    check(value[IRQ_DONE], "IRQ_STATUS.DONE still set");
    check(!irq, "irq masked by IRQ_EN");
    reg_write(A_IRQ_EN, 32'h1);
    repeat (2) @(posedge clk_sys);
    check(irq, "irq follows IRQ_EN");
    reg_write(A_IRQ_STATUS, 32'h0);
    repeat (2) @(posedge clk_sys);
    check(irq, "writing 0 clears nothing");
    reg_write(A_IRQ_STATUS, 32'h1);
    repeat (2) @(posedge clk_sys);
    check(!irq, "irq cleared");
  endtask
