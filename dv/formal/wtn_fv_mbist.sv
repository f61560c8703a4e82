module wtn_fv_mbist
  import wtn_pkg::*;
#(
    parameter int unsigned RESET_STEPS = 4
) (
    input logic                           gclk,
    input logic                           clk,
    input logic                           rst,
    input logic                           start,
    input logic                           keyon,
    input logic         [    SLICE_W-1:0] segment,
    input logic                           clear,
    input logic                           shift,
    input logic                           shift_early,
    input logic                           slice_load,
    input logic         [    SLICE_W-1:0] slice_index,
    input logic                           exit,
    input logic                           exit_late,
    input logic         [ NUM_GROUPS-1:0] capture_pulse,
    input logic         [ NUM_GROUPS-1:0] capture_early,
    input cfg_mb_t                        mbist_cfg,
    input logic         [ NUM_GROUPS-1:0] phase,
    input logic         [  MB_DATA_W-1:0] dom_mb_rdata
);

  localparam int unsigned STEP_W = $clog2(RESET_STEPS + 1);

  wtn_mbist_if mbist_if ();
  wtn_occ_if occ_if ();
  wtn_ctrl_if ctrl_if ();

  logic [MB_MEMORIES-1:0] dom_mb_sel;
  logic [MB_ADDR_W-1:0] dom_mb_addr;
  logic [MB_DATA_W-1:0] dom_mb_wdata;
  logic dom_mb_we;
  logic dom_mb_re;

  typedef struct packed {
    logic rst;
    logic start;
    logic keyon;
    logic [SLICE_W-1:0] segment;
    logic clear;
    logic shift;
    logic shift_early;
    logic slice_load;
    logic [SLICE_W-1:0] slice_index;
    logic exit;
    logic exit_late;
    logic [NUM_GROUPS-1:0] capture_pulse;
    logic [NUM_GROUPS-1:0] capture_early;
    cfg_mb_t mbist_cfg;
    logic [NUM_GROUPS-1:0] phase;
  } inputs_t;

  inputs_t inputs;

  // solver-step history
  logic [STEP_W-1:0] steps = '0;
  logic clk_n;
  logic clk_last;
  inputs_t inputs_last;
  logic checking;

  // cycle history, as the sequencer and the clock controller see it
  logic shift_now;
  logic shift_early_last;
  logic capture_early_last;
  logic exit_last;
  logic x0_now;
  logic session;
  logic exit_given;
  cfg_mb_t cfg_last;
  logic [NUM_GROUPS-1:0] phase_last;

  logic operation;
  logic bus_zero;
  logic [MB_MEMORIES-1:0] rise_bad;
  logic [MB_MEMORIES-1:0] fall_bad;
  logic [MB_MEMORIES-1:0] rise_taken;
  logic [MB_MEMORIES-1:0] fall_taken;
  logic [MB_MEMORIES-1:0] capture_held;

  // design
  assign mbist_if.start = start;
  assign mbist_if.keyon = keyon;
  assign mbist_if.segment = segment;
  assign mbist_if.clear = clear;
  assign mbist_if.shift = shift;
  assign mbist_if.shift_early = shift_early;
  assign mbist_if.slice_load = slice_load;
  assign mbist_if.slice_index = slice_index;
  assign mbist_if.exit = exit;
  assign mbist_if.exit_late = exit_late;
  assign occ_if.capture_pulse = capture_pulse;
  assign occ_if.capture_early = capture_early;

  always_comb begin
    cfg_t cfg;
    cfg = '0;
    cfg.mbist = mbist_cfg;
    cfg.shift.phase = phase;
    ctrl_if.cfg = cfg;
  end

  assign clk_n = ~clk;

  wtn_mbist u_mbist (
      .clk         (clk),
      .clk_n       (clk_n),
      .rst         (rst),
      .mbist_if    (mbist_if.mbist),
      .occ_if      (occ_if.mbist),
      .ctrl_if     (ctrl_if.mbist),
      .dom_mb_sel  (dom_mb_sel),
      .dom_mb_addr (dom_mb_addr),
      .dom_mb_wdata(dom_mb_wdata),
      .dom_mb_we   (dom_mb_we),
      .dom_mb_re   (dom_mb_re),
      .dom_mb_rdata(dom_mb_rdata)
  );

  assign inputs = '{
      rst: rst,
      start: start,
      keyon: keyon,
      segment: segment,
      clear: clear,
      shift: shift,
      shift_early: shift_early,
      slice_load: slice_load,
      slice_index: slice_index,
      exit: exit,
      exit_late: exit_late,
      capture_pulse: capture_pulse,
      capture_early: capture_early,
      mbist_cfg: mbist_cfg,
      phase: phase
  };

  // clk toggles at every step, the first RESET_STEPS steps are in reset, and the inputs change
  // just after a rising clk edge
  always_ff @(posedge gclk) begin
    if (steps != STEP_W'(RESET_STEPS)) steps <= steps + 1'b1;
    clk_last <= clk;
    inputs_last <= inputs;
  end

  assign checking = steps == STEP_W'(RESET_STEPS);

  always_comb begin
    if (steps != '0) begin
      assume (clk != clk_last);
      if (!(clk && !clk_last)) assume (inputs == inputs_last);
    end
    if (!checking) assume (rst);
  end

  // cycle history
  always_ff @(posedge clk) begin
    if (rst) begin
      shift_now <= 1'b0;
      shift_early_last <= 1'b0;
      capture_early_last <= '0;
      exit_last <= 1'b0;
      x0_now <= 1'b0;
      session <= 1'b0;
      exit_given <= 1'b0;
    end else begin
      shift_now <= shift;
      shift_early_last <= shift_early;
      capture_early_last <= capture_early;
      exit_last <= exit && !exit_late;
      x0_now <= exit_last || exit_late;
      if (start) begin
        session <= 1'b1;
        exit_given <= 1'b0;
      end else begin
        if (x0_now) session <= 1'b0;
        if (exit) exit_given <= 1'b1;
      end
    end
    cfg_last <= mbist_cfg;
    phase_last <= phase;
  end

  // Sequencer and clock controller. shift_early is shift one cycle ahead and capture_early
  // capture_pulse. A session runs from start to x0, two edges after its one exit strobe or one
  // edge after a late one, and shifts only inside, the last time at x0. The configuration
  // holds through a session. No
  // capture pulse comes at a shift edge, nor at the edge before a shift edge of a
  // falling-phase group (see Staggered shift).
  always_comb begin
    if (checking) begin
      assume (shift == shift_early_last);
      assume (capture_pulse == capture_early_last);
      if (rst) assume (!start && !shift && !shift_early && !exit && !exit_late && capture_early == '0);
      if (start) assume (!session);
      if (exit) assume (session && !exit_given && !start);
      if (exit_late) assume (exit);
      if (shift) assume (session && !x0_now);
      if (shift_early) assume (session && !exit_given);
      if (session) assume (mbist_cfg == cfg_last && phase == phase_last);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        assume (!(capture_early[g] && shift));
        assume (!(capture_pulse[g] && shift && phase[g]));
      end
    end
  end

  // bus at every step
  assign operation = dom_mb_we || dom_mb_re;
  assign bus_zero = dom_mb_sel == '0 && !operation && dom_mb_addr == '0 && dom_mb_wdata == '0;

  always_comb begin
    if (checking) begin
      a_sel_onehot : assert ((dom_mb_sel & (dom_mb_sel - 1'b1)) == '0);
      a_idle_zero : assert (dom_mb_sel != '0 || bus_zero);
      a_we_re : assert (!(dom_mb_we && dom_mb_re));
    end
  end

  // Operations sampled by a memory, from the bus before the edge. A group pulses at a rising
  // edge for its capture pulses, its rising-phase shifts and, outside a session or in reset,
  // at any edge. It pulses at a falling edge for its falling-phase shifts and in reset.
  always_ff @(posedge clk) begin
    for (int m = 0; m < MB_MEMORIES; m++) begin
      logic [1:0] g;
      logic pulse;
      logic allowed;
      g = mbist_cfg.mem[m].group;
      pulse = rst || !session || capture_pulse[g] || (shift_now && !phase[g]);
      allowed = !rst && session && shift_now && !x0_now && !phase[g];
      rise_bad[m] <= pulse && dom_mb_sel[m] && operation && !allowed;
      rise_taken[m] <= allowed && dom_mb_sel[m] && operation;
      capture_held[m] <= !rst && session && capture_pulse[g] && dom_mb_sel[m];
    end
  end

  always_ff @(negedge clk) begin
    for (int m = 0; m < MB_MEMORIES; m++) begin
      logic [1:0] g;
      logic pulse;
      logic allowed;
      g = mbist_cfg.mem[m].group;
      pulse = rst || (shift_now && phase[g]);
      allowed = !rst && session && shift_now && !x0_now && phase[g];
      fall_bad[m] <= pulse && dom_mb_sel[m] && operation && !allowed;
      fall_taken[m] <= allowed && dom_mb_sel[m] && operation;
    end
  end

  always_comb begin
    if (checking) begin
      a_rise_shift_only : assert (rise_bad == '0);
      a_fall_shift_only : assert (fall_bad == '0);
    end
  end

  // an operation at a rising and at a falling shift pulse, and a memory selected at a capture
  // pulse
  always_comb begin
    if (checking) begin
      c_rise_operation : cover (rise_taken != '0);
      c_fall_operation : cover (fall_taken != '0);
      c_capture_selected : cover (capture_held != '0);
    end
  end

endmodule
