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

  task automatic run_test(input string name);
    case (name)
      "run_slice": t_run_slice();
      "slice_defects": t_slice_defects();
      "x_bound": t_x_bound();
      "keyon": t_keyon();
      "abort_phases": t_abort_phases();
      "abort_capture": t_abort_capture();
      "abort_early": t_abort_early();
      "qch_deny_retry": t_qch_deny_retry();
      "qch_deny_all": t_qch_deny_all();
      "qch_timeouts": t_qch_timeouts();
      "qch_wake": t_qch_wake();
      "otp_retry": t_otp_retry();
      "otp_fatal": t_otp_fatal();
      "otp_pready": t_otp_pready();
      "same_slice": t_same_slice();
      "chain_len": t_chain_len();
      "pats_slices": t_pats_slices();
      "cfg_refused": t_cfg_refused();
      "reset_session": t_reset_session();
      "reset_handshake": t_reset_handshake();
      "regs_reset": t_regs_reset();
      "regs_access": t_regs_access();
      "regs_w1c": t_regs_w1c();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
