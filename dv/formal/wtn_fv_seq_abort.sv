module wtn_fv_seq_abort
  import wtn_pkg::*;
#(
    parameter int unsigned CHAIN_LEN_MAX = 2,
    parameter int unsigned PATTERNS = 16,
    parameter int unsigned MAX_TIMEOUT = 8,
    parameter int unsigned ABORT_FIGURE = 13,
    parameter int unsigned ABORT_LIMIT = 24,
    parameter int unsigned RESET_EDGES = 4
) (
    input logic clk,
    input logic rst_sys_n,
    input logic qaccept_n,
    input logic qdeny,
    input logic qactive,
    input logic cmd_valid,
    input cmd_t cmd,
    input cfg_t cfg
);

  localparam int unsigned AGE_W = 6;
  localparam int unsigned RESET_W = $clog2(RESET_EDGES + 3);

  wtn_ctrl_if ctrl_if ();
  wtn_gold_if gold_if ();
  wtn_prpg_if prpg_if ();
  wtn_misr_if misr_if ();
  wtn_mask_if mask_if ();
  wtn_occ_if occ_if ();
  wtn_qch_if qch_if ();
  wtn_xctl_if xctl_if ();
  wtn_ate_if ate_if ();
  wtn_diag_if diag_if ();
  wtn_mbist_if mbist_if ();

  logic rst;
  logic qreq_n;
  logic dom_rst_n;
  logic dom_se;
  logic dom_iso_en;

  logic [RESET_W-1:0] power_edges;
  logic started;
  logic qreq_n_last;
  logic qaccept_n_last;
  logic qdeny_last;
  logic cmd_valid_last;
  logic cmd_done_last;
  cmd_t cmd_last;
  cfg_t cfg_last;
  logic abort_done;
  logic capture_last;
  logic armed;
  logic [AGE_W-1:0] age;

  // lbist only: no ate request and no jtag reset; otp, misr, clock controller, diagnosis and
  // memory bist answers are left undriven and set free by the script
  assign ctrl_if.cfg = cfg;
  assign ctrl_if.cmd_valid = cmd_valid;
  assign ctrl_if.cmd = cmd;
  assign ctrl_if.ate_request = 1'b0;
  assign ctrl_if.ate_cfg = '0;
  assign ctrl_if.jtag_reset = 1'b0;

  wtn_rst_sync u_rst_sync (
      .clk     (clk),
      .rst_n_in(rst_sys_n),
      .rst     (rst)
  );

  wtn_seq u_seq (
      .clk   (clk),
      .rst   (rst),
      .ctrl  (ctrl_if.seq),
      .gold  (gold_if.seq),
      .prpg  (prpg_if.seq),
      .misr  (misr_if.seq),
      .occ   (occ_if.seq),
      .qch   (qch_if.seq),
      .xctl  (xctl_if.seq),
      .ate   (ate_if.seq),
      .diag  (diag_if.seq),
      .mbist (mbist_if.seq),
      .dom_se(dom_se)
  );

  wtn_qch u_qch (
      .clk      (clk),
      .rst      (rst),
      .ctrl     (ctrl_if.cfg_rd),
      .qch      (qch_if.qch),
      .xctl     (xctl_if.qch),
      .qaccept_n(qaccept_n),
      .qdeny    (qdeny),
      .qactive  (qactive),
      .qreq_n   (qreq_n),
      .dom_rst_n(dom_rst_n)
  );

  wtn_xctl u_xctl (
      .clk           (clk),
      .rst           (rst),
      .ctrl          (ctrl_if.cfg_rd),
      .xctl          (xctl_if.xctl),
      .mask          (mask_if.xctl),
      .dom_test_mode (),
      .dom_iso_en    (dom_iso_en),
      .dom_hold_en   (),
      .dom_mem_bypass(),
      .dom_tp_en     ()
  );

  // power-up reset only
  initial begin
    power_edges = '0;
    armed = 1'b0;
    age = '0;
  end

  always_ff @(posedge clk) begin
    if (!started) power_edges <= power_edges + 1'b1;
  end

  assign started = power_edges == RESET_W'(RESET_EDGES + 2);

  always_ff @(posedge clk) begin
    qreq_n_last <= qreq_n;
    qaccept_n_last <= qaccept_n;
    qdeny_last <= qdeny;
    cmd_valid_last <= cmd_valid;
    cmd_done_last <= ctrl_if.cmd_done;
    cmd_last <= cmd;
    cfg_last <= cfg;
    capture_last <= occ_if.capture;
  end

  // a Q-Channel device, a command held until it is answered, and a small held configuration;
  // CFG_CAPTURE, LAUNCH included, is left free
  always_comb begin
    assume (rst_sys_n == (power_edges >= RESET_W'(RESET_EDGES)));
    if (!rst_sys_n) begin
      assume (qaccept_n && !qdeny);
    end
    assume (!(!qaccept_n && qdeny));
    if (power_edges != '0) begin
      if (!qaccept_n && qaccept_n_last) assume (!qreq_n_last);
      if (qaccept_n && !qaccept_n_last) assume (qreq_n_last);
      if (qdeny && !qdeny_last) assume (!qreq_n_last);
      if (!qdeny && qdeny_last) assume (qreq_n_last);
      if (cmd_valid_last && !cmd_done_last) assume (cmd_valid && cmd == cmd_last);
      assume (cfg == cfg_last);
    end
    assume (cfg.session.chain_len >= 1 && cfg.session.chain_len <= LEN_W'(CHAIN_LEN_MAX));
    assume (cfg.session.pats == PATS_W'(PATTERNS));
    assume (cfg.session.slices <= SLICES_W'(2));
    assume (cfg.qtimeout != '0 && cfg.qtimeout <= 24'(MAX_TIMEOUT));
    assume (cfg.qch.retry_wait <= 8'(2) && cfg.qch.retries <= 4'd1);
    assume (cfg.qch.reset_hold != '0 && cfg.qch.reset_hold <= 8'd2);
    assume (cfg.otp.retries == '0 && cfg.otp.pready_timeout == 8'd1);
  end

  // the ABORT write completes at the edge that samples its answer
  assign abort_done = cmd_valid && ctrl_if.cmd_done && (cmd.op == CMD_ABORT);

  // edges since the first abort whose isolation has not been seen released
  always_ff @(posedge clk) begin
    if (!armed) begin
      armed <= abort_done && started;
      age   <= '0;
    end else if (!dom_iso_en) begin
      armed <= 1'b0;
    end else if (age != '1) begin
      age <= age + 1'b1;
    end
  end

  always_comb begin
    if (armed && dom_iso_en) begin
      a_abort_limit : assert (age < AGE_W'(ABORT_LIMIT));
      a_abort_figure : assert (age < AGE_W'(ABORT_FIGURE));
    end
  end

  // phases in which an abort is checked within the depth; SLICE_END needs a whole slice
  for (genvar phase = 0; phase < 12; phase++) begin : g_phase
    always_comb begin
      if (started && phase != PHASE_ATE && phase != PHASE_SLICE_END) begin
        c_abort : cover (abort_done && ctrl_if.status.phase == 4'(phase));
      end
    end
  end

  // launch-on-shift windows: an abort answered in one, and one answered between the launch edge
  // and the capture pulse
  always_comb begin
    if (started && cfg.capture.launch) begin
      c_abort_los : cover (abort_done && ctrl_if.status.phase == PHASE_CAPTURE);
      c_abort_los_launch : cover (abort_done && capture_last);
    end
  end

endmodule
