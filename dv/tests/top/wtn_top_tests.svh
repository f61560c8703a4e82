  // one lbist session from the command to the end of release, served by one process
  bit session_request;
  session_cfg_t session_cfg;
  int unsigned session_op;
  int unsigned session_slice;
  int unsigned session_slices;
  string session_what;

  task automatic run_session(input session_cfg_t cfg, input int unsigned op, input int unsigned slice,
                             input int unsigned slices, input string what);
    session_cfg = cfg;
    session_op = op;
    session_slice = slice;
    session_slices = slices;
    session_what = what;
    session_request = 1;
    wait (!session_request);
  endtask

  initial begin
    forever begin
      wait (session_request);
      session_body(session_cfg, session_op, session_slice, session_slices, session_what);
      session_request = 0;
    end
  end

  task automatic session_body(input session_cfg_t cfg, input int unsigned op, input int unsigned slice,
                              input int unsigned slices, input string what);
    logic error;
    longint unsigned done_edge;
    longint x0;
    expect_tp_slices(cfg, op == OP_RUN && cfg.mode == 1 ? 0 : slice, slices);
    u_mon.arm();
    command(op, slice, error, done_edge);
    check(!error, {what, ": command refused"});
    wait_done(longint'(predict(cfg, slices)) + 100000);
    u_mon.disarm();
    check_cycles(longint'(predict(cfg, slices)), what);
    x0 = K_ENTER + slices * longint'(slice_length(cfg));
    u_mon.verify_timeline(cfg, slices, x0, what);
    u_mon.verify_windows(cfg, what);
  endtask

  // edge 0 of the running session, from the device's accept
  task automatic wait_accept(output longint unsigned edge0, input longint unsigned limit);
    int unsigned prior;
    longint unsigned start;
    prior = u_qdev.accepted;
    start = u_mon.edge_count;
    while (u_qdev.accepted == prior && u_mon.edge_count - start < limit) @(posedge clk_sys);
    check(u_qdev.accepted != prior, "device accept");
    edge0 = u_qdev.accept_edge + 1;
  endtask

  // slices that end prior x0 are compared
  function automatic logic [31:0] compared_slices(session_cfg_t cfg, int unsigned first, int unsigned slices,
                                                  longint x0);
    logic [31:0] slice_map;
    longint e_last;
    slice_map = '0;
    for (int unsigned k = 0; k < slices; k++) begin
      e_last = K_ENTER + k * longint'(slice_length(cfg)) + longint'(slice_length(cfg)) - K_SLICE;
      if (e_last < x0) slice_map[first+k] = 1'b1;
    end
    return slice_map;
  endfunction

  `include "t_slice.svh"
  `include "t_keyon.svh"
  `include "t_abort.svh"
  `include "t_qch.svh"
  `include "t_otp.svh"
  `include "t_same_slice.svh"
  `include "t_limits.svh"
  `include "t_reset.svh"
  `include "t_regs.svh"
  `include "t_diag.svh"
  `include "t_watchdog.svh"
  `include "t_tap.svh"
  `include "t_ate.svh"
  `include "t_ate_end.svh"
  `include "t_ate_reset.svh"
  `include "t_net.svh"
  `include "t_net_reset.svh"
  `include "t_capture.svh"
  `include "t_mutant_cmd.svh"
  `include "t_random.svh"
  `include "t_los.svh"
  `include "t_los_end.svh"
  `include "t_phase.svh"
  `include "t_tp.svh"
  `include "t_ate_slice.svh"
  `include "t_ate_parked_reset.svh"

  // one process per test, so that every test compiles into a function of its own
  bit test_go;
  bit test_claimed;

`define WTN_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == `"NAME`") begin \
      test_claimed = 1; \
      CALL; \
      finish_test(); \
    end \
  end

// tests that share a call share its process, so that the call compiles once
`define WTN_TESTS(NAMES, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name inside NAMES) begin \
      test_claimed = 1; \
      CALL; \
      finish_test(); \
    end \
  end

  `WTN_TEST(run_slice, t_run_slice())
  `WTN_TEST(run_slice_64mhz, t_run_slice_64mhz())
  `WTN_TEST(slice_defects, t_slice_defects())
  `WTN_TEST(x_bound, t_x_bound())
  `WTN_TEST(keyon, t_keyon())
  `WTN_TEST(abort_phases, t_abort_phases())
  `WTN_TEST(abort_capture, t_abort_capture())
  `WTN_TEST(abort_early, t_abort_early())
  `WTN_TEST(qch_deny_retry, t_qch_deny_retry())
  `WTN_TEST(qch_deny_all, t_qch_deny_all())
  `WTN_TEST(qch_timeouts, t_qch_timeouts())
  `WTN_TEST(qch_wake, t_qch_wake())
  `WTN_TEST(otp_retry, t_otp_retry())
  `WTN_TEST(otp_fatal, t_otp_fatal())
  `WTN_TEST(otp_pready, t_otp_pready())
  `WTN_TEST(same_slice, t_same_slice())
  `WTN_TEST(chain_len, t_chain_len())
  `WTN_TEST(pats_slices, t_pats_slices())
  `WTN_TEST(cfg_refused, t_cfg_refused())
  `WTN_TEST(reset_session, t_reset_session())
  `WTN_TEST(reset_short, t_reset_short())
  `WTN_TEST(reset_handshake, t_reset_handshake())
  `WTN_TEST(regs_reset, t_regs_reset())
  `WTN_TEST(regs_access, t_regs_access())
  `WTN_TEST(regs_w1c, t_regs_w1c())
  `WTN_TEST(diag_defects, t_diag_defects())
  `WTN_TEST(diag_keyon, t_diag_keyon())
  `WTN_TEST(diag_no_fail, t_diag_no_fail())
  `WTN_TEST(diag_long, t_diag_long())
  `WTN_TEST(diag_otp, t_diag_otp())
  `WTN_TEST(diag_control, t_diag_control())
  `WTN_TEST(diag_buffer, t_diag_buffer())
  `WTN_TEST(diag_abort_unload, t_diag_abort_unload())
  `WTN_TEST(diag_short_buffer, t_diag_short_buffer())
  `WTN_TEST(watchdog, t_watchdog())
  `WTN_TEST(tap_idcode_bypass, t_tap_idcode_bypass())
  `WTN_TEST(tap_comp_status, t_tap_comp_status())
  `WTN_TEST(tap_trst_static, t_tap_trst_static())
  `WTN_TESTS({"ate_session_basic", "ate_session_stagger", "ate_session_short", "ate_session_observe"},
             t_ate_session())
  `WTN_TEST(ate_clock_stop, t_ate_clock_stop())
  `WTN_TEST(ate_abort, t_ate_abort())
  `WTN_TEST(ate_abort_parked, t_ate_abort_parked())
  `WTN_TEST(ate_overrun, t_ate_overrun())
  `WTN_TEST(ate_refused, t_ate_refused())
  `WTN_TEST(ate_tst_reset, t_ate_tst_reset())
  `WTN_TEST(ate_jtag_reset, t_ate_jtag_reset())
  `WTN_TEST(ate_end_abort, t_ate_end_abort())
  `WTN_TEST(ate_end_stop, t_ate_end_stop())
  `WTN_TEST(ate_end_wake, t_ate_end_wake())
  `WTN_TEST(ate_end_tst_reset, t_ate_end_tst_reset())
  `WTN_TEST(ate_end_jtag_reset, t_ate_end_jtag_reset())
  `WTN_TEST(ate_watchdog, t_ate_watchdog())
  `WTN_TEST(ate_qactive, t_ate_qactive())
  `WTN_TEST(ate_trst_short, t_ate_trst_short())
  `WTN_TEST(ate_tst_short, t_ate_tst_short())
  `WTN_TEST(ate_jtag_torn, t_ate_jtag_torn())
  `WTN_TEST(ate_reset_first, t_ate_reset_first())
  `WTN_TEST(ate_sys_reset_1, t_ate_sys_reset_1())
  `WTN_TEST(ate_sys_reset_2, t_ate_sys_reset_2())
  `WTN_TEST(ate_sys_reset_20, t_ate_sys_reset_20())
  `WTN_TEST(ate_end_slice_host, t_ate_end_slice_host())
  `WTN_TEST(ate_end_slice_reset, t_ate_end_slice_reset())
  `WTN_TEST(keyon_ate_slice, t_keyon_ate_slice())
  `WTN_TEST(ate_parked_slice, t_ate_parked_slice())
  `WTN_TESTS({"ate_parked_end_abort", "ate_parked_end_stop"}, t_ate_parked_end())
  `WTN_TEST(ate_parked_sys_shift, t_ate_parked_sys_shift())
  `WTN_TEST(net_sibs, t_net_sibs())
  `WTN_TEST(net_access, t_net_access())
  `WTN_TEST(net_diag_read, t_net_diag_read())
  `WTN_TEST(net_meet, t_net_meet())
  `WTN_TEST(net_trst, t_net_trst())
  `WTN_TEST(net_reset_first, t_net_reset_first())
  `WTN_TEST(capture_trains, t_capture_trains())
  `WTN_TEST(capture_refused, t_capture_refused())
  `WTN_TEST(capture_ate_masked, t_capture_ate_masked())
  `WTN_TEST(cmd_answer, t_cmd_answer())
  `WTN_TEST(los_run_slice, t_los_run_slice())
  `WTN_TEST(los_keyon, t_los_keyon())
  `WTN_TEST(los_chain_len, t_los_chain_len())
  `WTN_TEST(los_masks, t_los_masks())
  `WTN_TEST(los_switch, t_los_switch())
  `WTN_TEST(los_abort, t_los_abort())
  `WTN_TEST(los_qactive, t_los_qactive())
  `WTN_TEST(los_watchdog, t_los_watchdog())
  `WTN_TESTS({"los_sys_reset_1", "los_sys_reset_2", "los_sys_reset_20"}, t_los_sys_reset())
  `WTN_TEST(los_diag, t_los_diag())
  `WTN_TEST(los_refused, t_los_refused())
  `WTN_TEST(phase_slice, t_phase_slice())
  `WTN_TESTS({"phase_keyon_5", "phase_keyon_a", "phase_keyon_3", "phase_keyon_f"},
             t_phase_keyon())
  `WTN_TEST(phase_cases, t_phase_cases())
  `WTN_TEST(phase_abort, t_phase_abort())
  `WTN_TESTS({"phase_reset", "phase_reset_1"}, t_phase_reset())
  `WTN_TEST(phase_diag, t_phase_diag())
  `WTN_TEST(phase_refused, t_phase_refused())
  `WTN_TEST(tp_release, t_tp_release())
  `WTN_TEST(tp_obs, t_tp_obs())
  `WTN_TEST(tp_abort, t_tp_abort())
  `WTN_TEST(tp_reset, t_tp_reset())
  `WTN_TEST(tp_ate, t_tp_ate())
  `WTN_TEST(tp_budget, t_tp_budget())
  `WTN_TEST(tp_otp, t_tp_otp())
  `WTN_TEST(tp_diag, t_tp_diag())

  // the test-point KEYON variants share one call
  initial begin
    wait (test_go);
    if (test_name inside {"tp_keyon", "tp_keyon_los", "tp_keyon_5"}) begin
      test_claimed = 1;
      t_tp_keyon();
      finish_test();
    end
  end

  // constrained-random sessions, one test name per seed; the LBIST families share one call, so
  // that its code exists once
  function automatic bit name_has_prefix(string prefix);
    return test_name.len() > prefix.len() && test_name.substr(0, prefix.len() - 1) == prefix;
  endfunction

  initial begin
    wait (test_go);
    if (name_has_prefix("random_lbist_") || name_has_prefix("random_los_") || name_has_prefix("random_phase_")
        || name_has_prefix("random_tp_")) begin
      test_claimed = 1;
      t_random_lbist();
      finish_test();
    end else if (name_has_prefix("random_ate_")) begin
      test_claimed = 1;
      t_random_ate();
      finish_test();
    end
  end

  // ATE requests with clk_tst parked through a reset, one test name per power-up state
  initial begin
    wait (test_go);
    if (name_has_prefix("ate_parked_reset_")) begin
      test_claimed = 1;
      t_ate_parked_reset();
      finish_test();
    end
  end

  // memory bist
  `include "t_mbist.svh"
  `include "t_mbist_ctl.svh"
  `include "t_mbist_access.svh"

`undef WTN_TEST
