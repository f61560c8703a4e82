module wtn_fv_qch
  import wtn_pkg::*;
#(
    parameter int unsigned MAX_TIMEOUT = 6,
    parameter int unsigned MAX_RETRY_WAIT = 3,
    parameter int unsigned MAX_RESET_HOLD = 4,
    parameter int unsigned RESET_EDGES = 4
) (
    input logic                   clk,
    input logic                   rst_sys_n,
    input logic                   qaccept_n,
    input logic                   qdeny,
    input logic                   qactive,
    input logic                   request,
    input logic                   cancel,
    input logic                   exit,
    input logic     [COUNT_W-1:0] predict,
    input cfg_qch_t               cfg_qch,
    input logic     [       23:0] qtimeout
);

  localparam int unsigned RESET_W = $clog2(RESET_EDGES + 3);

  wtn_ctrl_if ctrl_if ();
  wtn_qch_if qch_if ();
  wtn_xctl_if xctl_if ();
  wtn_mask_if mask_if ();

  logic rst;
  logic qreq_n;
  logic dom_rst_n;
  logic dom_test_mode;
  logic dom_iso_en;
  logic dom_hold_en;
  logic dom_mem_bypass;

  logic [RESET_W-1:0] power_edges;
  logic [RESET_W-1:0] low_edges;
  logic started;
  logic rst_last;
  logic rst_sys_n_last;
  logic qreq_n_last;
  logic qaccept_n_last;
  logic qdeny_last;
  logic dom_rst_n_last;
  logic iso_last;
  logic test_last;
  logic answered;
  logic cancelled;
  logic entered;
  logic exited;
  cfg_qch_t cfg_qch_last;
  logic [23:0] qtimeout_last;

  // free configuration and sequencer strobes
  assign ctrl_if.cfg.qch = cfg_qch;
  assign ctrl_if.cfg.qtimeout = qtimeout;
  assign qch_if.request = request;
  assign qch_if.cancel = cancel;
  assign qch_if.exit = exit;
  assign qch_if.predict = predict;

  wtn_rst_sync u_rst_sync (
      .clk     (clk),
      .rst_n_in(rst_sys_n),
      .rst     (rst)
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
      .dom_test_mode (dom_test_mode),
      .dom_iso_en    (dom_iso_en),
      .dom_hold_en   (dom_hold_en),
      .dom_mem_bypass(dom_mem_bypass),
      .dom_tp_en     ()
  );

  // checks start two edges after the power-up reset, and rst_sys_n is held low for at least
  // RESET_EDGES edges
  initial begin
    power_edges = '0;
    low_edges   = '0;
  end

  always_ff @(posedge clk) begin
    if (!started) power_edges <= power_edges + 1'b1;
    if (rst_sys_n) begin
      low_edges <= '0;
    end else if (low_edges != RESET_W'(RESET_EDGES)) begin
      low_edges <= low_edges + 1'b1;
    end
  end

  assign started = power_edges == RESET_W'(RESET_EDGES + 2);

  // history
  always_ff @(posedge clk) begin
    rst_last <= rst;
    rst_sys_n_last <= rst_sys_n;
    qreq_n_last <= qreq_n;
    qaccept_n_last <= qaccept_n;
    qdeny_last <= qdeny;
    dom_rst_n_last <= dom_rst_n;
    iso_last <= dom_iso_en;
    test_last <= dom_test_mode;
    cfg_qch_last <= cfg_qch;
    qtimeout_last <= qtimeout;
  end

  // an answer seen at the port, and a cancel, since qreq_n fell
  always_ff @(posedge clk) begin
    if (qreq_n) begin
      answered  <= 1'b0;
      cancelled <= 1'b0;
    end else begin
      if (!qaccept_n || qdeny) answered <= 1'b1;
      if (cancel) cancelled <= 1'b1;
    end
  end

  // The device follows the Q-Channel and is reset with rst_sys_n, the sequencer never cancels
  // in the cycle of the accept, and the configuration is valid, small and held.
  always_comb begin
    if (power_edges < RESET_W'(RESET_EDGES)) begin
      assume (!rst_sys_n);
    end
    if (rst_sys_n) begin
      assume (low_edges == '0 || low_edges == RESET_W'(RESET_EDGES));
    end
    if (!rst_sys_n) begin
      assume (qaccept_n && !qdeny);
    end
    assume (!(!qaccept_n && qdeny));
    assume (!(cancel && qch_if.enter));
    if (power_edges != '0 && rst_sys_n && rst_sys_n_last) begin
      if (!qaccept_n && qaccept_n_last) assume (!qreq_n_last);
      if (qaccept_n && !qaccept_n_last) assume (qreq_n_last);
      if (qdeny && !qdeny_last) assume (!qreq_n_last);
      if (!qdeny && qdeny_last) assume (qreq_n_last);
    end
    if (power_edges != '0) begin
      assume (cfg_qch == cfg_qch_last && qtimeout == qtimeout_last);
    end
    assume (qtimeout != '0 && qtimeout <= 24'(MAX_TIMEOUT));
    assume (cfg_qch.retry_wait <= 8'(MAX_RETRY_WAIT));
    assume (cfg_qch.reset_hold != '0 && cfg_qch.reset_hold <= 8'(MAX_RESET_HOLD));
  end

  always_comb begin
    if (started && !rst) begin
      // channel
      a_no_rise_unanswered : assert (!(qreq_n && !qreq_n_last) || answered || rst_last);
      a_no_request_in_accept : assert (!(!qreq_n && qreq_n_last) || qaccept_n_last);
      a_cancel_no_entry : assert (!(dom_iso_en && !iso_last) || !cancelled || rst_last);
      a_no_request_in_deny : assert (!(!qreq_n && qreq_n_last) || !qdeny_last);

      // pairs
      a_hold_with_iso : assert (dom_hold_en == dom_iso_en);
      a_bypass_with_test : assert (dom_mem_bypass == dom_test_mode);

      // isolation one edge before test mode and one edge after it
      a_test_inside_iso : assert (!dom_test_mode || dom_iso_en);
      a_test_after_iso : assert (!(dom_test_mode && !test_last) || iso_last);
      a_iso_release_after_test : assert (!(!dom_iso_en && iso_last) || !test_last);

      // releases only inside the domain reset
      a_iso_release_in_reset :
      assert (!(!dom_iso_en && iso_last) || (!dom_rst_n && !dom_rst_n_last));
      a_test_release_in_reset :
      assert (!(!dom_test_mode && test_last) || (!dom_rst_n && !dom_rst_n_last));
      a_reset_release_after_iso : assert (!(dom_rst_n && !dom_rst_n_last) || !iso_last);
      a_qreq_rise_released :
      assert (!(qreq_n && !qreq_n_last) || rst_last ||
          (!dom_iso_en && !dom_test_mode && dom_rst_n));
    end
    if (started) begin
      a_iso_alone_one_edge : assert (!(iso_last && !test_last && dom_iso_en && !dom_test_mode));
    end
  end

  // reachability of the checked sequences
  initial begin
    entered = 1'b0;
    exited  = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (started && dom_iso_en && !iso_last && !rst) entered <= 1'b1;
    if (entered && qreq_n && !qreq_n_last && !rst_last) exited <= 1'b1;
  end

  always_comb begin
    if (started) begin
      c_denied : cover (qdeny && !qreq_n && !rst);
      c_exit : cover (exited);
      c_second_entry : cover (exited && dom_iso_en && !iso_last && !rst);
    end
  end

endmodule
