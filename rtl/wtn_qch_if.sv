interface wtn_qch_if;
  import wtn_pkg::*;

  // session requests from the sequencer
  logic request;
  logic cancel;
  logic exit;
  logic [COUNT_W-1:0] predict;

  // channel events, one-cycle strobes
  logic enter;
  logic finish;
  logic denied;
  logic deny_end;
  logic timeout;
  logic watchdog;
  logic released;

  // channel state
  logic ready;
  logic lockout;
  logic deny_wait;
  logic wake;

  modport seq(
      output request,
      output cancel,
      output exit,
      output predict,
      input enter,
      input finish,
      input denied,
      input deny_end,
      input timeout,
      input watchdog,
      input released,
      input ready,
      input lockout,
      input deny_wait,
      input wake
  );

  modport qch(
      input request,
      input cancel,
      input exit,
      input predict,
      output enter,
      output finish,
      output denied,
      output deny_end,
      output timeout,
      output watchdog,
      output released,
      output ready,
      output lockout,
      output deny_wait,
      output wake
  );

endinterface
