Test plan
=========

The tests are written from the interface specification. Expected signatures,
PREDICT values and OTP images come from the reference model in dv/model, and
the core under test's responses from kyupy simulating its Yosys netlist. Every
top-level and unit test runs in Verilator with the bound checkers of rtl/chk and
the testbench's protocol checkers, from random initial state. make test runs
every suite below.

Suites
------

================  ==========================  ================================================
Suite             Command                     Contents
================  ==========================  ================================================
register header   make test-regs              Offsets, fields, writable masks and reset values of
                                              sw/wtn_regs.h against a dump of the RTL register file.
reference model   make test-model             CRC vectors, PRPG and MISR properties, table sanity,
                                              phase-shifter separation by discrete logarithms,
                                              PREDICT budgets, four-valued X check of the masks.
core under test   make test-cut               The core under test's RTL against kyupy on its
                                              netlist, 1,536 random patterns in six capture
                                              configurations.
fault coverage    make faultcov               Stuck-at and launch-on-capture transition coverage
                                              of the core under test over 8,192 PRPG patterns.
wtn_occ           make test-unit-occ          Pulses per group, phases, trains, masks, stop, mux
                                              switching, parked and restarted tester clock, a
                                              4 MHz tester clock, the stopped-clock threshold.
wtn_seq           make test-unit-seq          wtn_seq, wtn_qch and wtn_xctl against the edge-exact
                                              timeline, PREDICT, refusals, aborts, Q-Channel.
wtn_gold          make test-unit-gold         Record order and addresses, CRC, retries, PREADY
                                              timeout, prefetch and interval budgets.
wtn_misr          make test-unit-misr         wtn_misr and wtn_prpg against an independent MISR,
                                              compactor and PRPG: signatures, masks, final and
                                              interval compares and their timing.
handshake         make test-unit-sync         Traffic, source reset at every offset, source held
                                              in asynchronous reset with no clock, destination
                                              resets.
top level         make test-top               The LBIST tests below against the model.
================  ==========================  ================================================

Top-level tests
---------------

===============  ==============================================================
Test             Checks
===============  ==============================================================
run_slice        RUN_SLICE of slice 7 at 256 x 150: PASS, port count, CYCLES,
                 PREDICT and the model's PREDICT equal, MISR equal to the model.
slice_defects    A stuck-at and a slow-to-rise defect forced into the core
                 under test: FAIL, fault_det within 8 cycles of the last unload.
x_bound          The same session with different X-source seeds gives one
                 signature.
keyon            KEYON of 32 slices at 256 x 150 against the model's goldens,
                 session length at the ports.
same_slice       One slice index alone, last in KEYON, after another slice and
                 after an aborted slice gives one signature.
abort_phases     ABORT at offsets through fetch, quiesce, enter, shift, capture,
                 slice end and exit, with the timeline checked edge by edge.
abort_capture    ABORT at every cycle of a together and a staggered capture
                 window, including between launch and capture.
abort_early      ABORT in fetch, in quiesce and around the accept.
qch_deny_retry   Denials followed by an accept.
qch_deny_all     Denial until the retries run out, ERR = DENIED, FAULT.INF.
qch_timeouts     Entry and exit timeouts.
qch_wake         QACTIVE with and without WAKE_ABORT, and QACTIVE rising with
                 the accept.
otp_retry        An OTP error on a prefetched seed recovered by retry with no
                 change in timing.
otp_fatal        An unrecoverable record mid-session and before the quiesce.
otp_pready       A held PREADY: ERR at once, OTP_OPEN, RUN refused, later
                 transfers intact.
chain_len        CHAIN_LEN 1 and 150 with all chains but one masked, against the
                 model.
pats_slices      PATS 16 and 1024, SLICES 1 and 32, timing only.
cfg_refused      Invalid configurations refused with PSLVERR and ERR = CFG.
reset_session    System reset in mid-session, outputs during and after it, an
                 APB access in the first cycle after it.
reset_handshake  System reset in mid-handshake with the device reset together.
regs_reset       Reset value of every register.
regs_access      Access types and every PSLVERR case, configuration writes
                 during a session.
regs_w1c         W1C against a hardware set in the same cycle.
===============  ==============================================================

Cover points
------------

The suites above drive these cases. They are checked by the tests named with
them, not by a coverage tool: the coverage target is not built yet.

* Abort in each phase, and between the launch and capture pulses (abort_phases,
  abort_capture, unit seq abort_phases).
* Capture trains of 1 to 4 pulses, every group mask, together and staggered
  (unit occ capture_sweep).
* A record retried, failed after the retries and timed out, each during the
  prefetch (otp_retry, otp_fatal, otp_pready, unit gold).
* Denial then accept, and denial after every retry (qch_deny_retry,
  qch_deny_all).
* CHAIN_LEN 1 and 150, PATS 16 and 1024, SLICES 1 and 32 (chain_len,
  pats_slices).
* System reset in mid-session, in mid-handshake and with a RUN in the first
  cycle after it (reset_session, reset_handshake, unit seq reset).
* The tester clock parked in mid-shift and restarted (unit occ tester_park).

Mutants
-------

dv/mutants/mutants.tsv lists one-line RTL mutants, deliberate test bugs that
are applied only to a copy of rtl/ by make mutants, with the test that must
catch each. The lines were drawn with shuf from each built unit, half of them
in control logic, and the fault comes from a fixed operator list in
scripts/mutants.py. Two rows are waived as equivalent, with the reason in the
table. The three units not built yet (wtn_dec, wtn_cmp, wtn_diag) get their
seven rows when they are built.

Not covered yet
---------------

ATE compression, diagnosis and the TAP are not built, so their tests, the
encoding target and the TAP reset cases of the design review have no test yet.
The diagnosis tests of the wtn_seq bench fail and are listed as known issues.
