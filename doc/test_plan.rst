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
ATE model         make test-ate-model         Decompressor against a bit-serial LFSR, seed solver
                                              against the GF(2) rank, compactor modes, framing
                                              edge by edge, mask words against X on ate_so, the
                                              encoding figure.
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
                                              resets with words in flight.
wtn_ate           make test-unit-ate          Framer, decompressor and compactor against an
                                              independent model of the framing equations: start
                                              code, shift pulse edges, mask modes, capture
                                              handshake, overrun, stopped and reset tester clock.
wtn_diag          make test-unit-diag         Scheduling, first failing interval, buffer rows and
                                              freeze, NO_FAIL, INVALID, reads at every row and
                                              out of range, reset with a rerun pending.
wtn_tap           make test-unit-tap          TAP states, IDCODE, BYPASS, COMP_CFG transfers and
                                              COMP_STATUS capture, the SIB network and its
                                              segments, APB and network meetings, JTAG resets.
top level         make test-top               The LBIST, diagnosis, ATE and TAP tests below
                                              against the model.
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
diag_defects     The stuck-at and the slow-to-rise defect in slice 7 with
                 CFG_DIAG.ENABLE, each in its own pair of sessions. The failing
                 session ends at PREDICT, then the diagnostic session runs with
                 its own PREDICT and DIAG_SESSION. DIAG, IRQ_STATUS.DIAG at edge
                 E and all 150 buffer rows equal the model's, which simulates
                 the same defect with kyupy.
diag_keyon       KEYON of 32 slices at 256 x 150 in which slice 13 fails from
                 interval 5, within its limit, then its diagnostic session.
diag_no_fail     The defect removed between the sessions: DIAG.NO_FAIL and a
                 buffer that reads 0.
diag_long        A failure first seen at pattern 335 of 1,024, and CHAIN_LEN 1
                 with 16 patterns.
diag_otp         A bad interval record CRC and a held PREADY on an interval
                 record in mid-session: ERR = OTP, DIAG.INVALID, the exit at the
                 end of that interval's unload window, OTP_OPEN afterwards.
diag_control     Commands and configuration writes refused while the rerun is
                 scheduled and while it runs, ABORT in the diagnostic session,
                 and a system reset with DIAG_PENDING set followed by a
                 DIAG_DATA read in the first cycle after it.
diag_buffer      DIAG_DATA refused while a session runs, every row against the
                 model with one wait state, rows 150 and 255, reads after CLEAR.
watchdog         The sequencer's shift counter held by a testbench force in
                 window 0: the watchdog exit starts at PREDICT + 3, ERR =
                 WATCHDOG, FAULT.INF, then the abort-path exit edge by edge.
===============  ==============================================================

ATE and TAP tests
-----------------

These top-level tests drive the TAP through a JTAG driver that tracks the TAP
state and checks tdo_en at every rising tck edge, and the ATE pins through a
tester model that drives ate_si from a stream, compares ate_so just before each
rising clk_tst edge under the stream's care bits, and records which tester
edges carry a dom_clk pulse. The ATE cases (ate_basic, ate_stagger, ate_short,
ate_observe) come from dv/model/gen_ate_case.py. The other ATE tests drive a
random stream after the start code and judge control and timing only. STOP is
prepared in Pause-DR, so that its Update-DR lands at a chosen tester edge, and
its abort time is counted from the first clk_sys edge after the rising tck edge
that leaves Update-DR.

====================  =========================================================
Test                  Checks
====================  =========================================================
tap_idcode_bypass     IDCODE after trst_n, after Test-Logic-Reset by tms and
                      after a second trst_n. The IR capture 0b0001 and the data
                      register length and capture of all 16 codes, BYPASS for
                      the unused ones.
tap_comp_status       COMP_STATUS through Capture-DR of COMP_CFG equals the APB
                      value at reset, for six CFG_CAPTURE values with K_MIN
                      against the formula, and after two refusals.
tap_trst_static       tck and clk_tst never toggle. With trst_n and rst_tst_n
                      held low and then released, qreq_n stays high, tdo_en
                      stays 0 and every configuration register, STATUS,
                      COMP_STATUS, ERR and IRQ_STATUS keep their reset values.
                      The first scan once tck runs reads IDCODE.
ate_session_basic,    One full ATE session of the case: ate_so equal to the
ate_session_stagger,  model on every care bit, a shift pulse at exactly the
ate_session_short,    tester edges of the framing table, ENTERED, RUNNING,
ate_session_observe   ENDED, STATUS.ATE and DONE, no PASS, PREDICT 0, CYCLES
                      equal to the port count, no second quiesce. Then
                      RUN_SLICE 7 of run_slice_7 matches the model.
ate_clock_stop        The ate_basic session with clk_tst parked for 40 to 100
                      clk_sys cycles in a shift, in a capture window and in a
                      mask load: unchanged ate_so and pulse edges.
ate_abort             ABORT and STOP in the start-code wait, a mask load, a
                      warm-up and a shift, and at 24 clk_sys offsets around
                      the capture window of period 2, which place an ABORT 1
                      to 11 edges and a STOP 0 to 12 edges after dom_se falls,
                      with clk_tst at 32 MHz: dom_rst_n asserted and isolation
                      released at most 24 cycles after the abort, dom_se low
                      two edges before dom_rst_n, ABORTED, ENDED, no second
                      quiesce.
ate_abort_parked      The same phases with clk_tst parked 1 and 30 cycles
                      before the abort, against the same limit.
ate_overrun           clk_tst at 80 MHz with K = K_MIN: OVERRUN, ABORTED, and
                      the shift pulses of pattern 0 only.
ate_refused           A start during an LBIST session (which runs on
                      unchanged), K below K_MIN, CHAIN_LEN 0 and 151, PATTERNS
                      0 and a start in the reset lockout: REFUSED, K_SMALL
                      only for K, STATUS unchanged, no quiesce. STOP with no
                      session is ignored, and a valid start is then accepted.
ate_tst_reset         rst_tst_n in a shift: ate_so 0, the end through the abort
                      path. A new session requested as the tester reset
                      ends, with the start code sampled four tester edges
                      after ENTERED is read over APB. An LBIST session with a
                      tester reset in it keeps its timeline.
ate_jtag_reset        trst_n and Test-Logic-Reset by tms in a shift end the
                      session through the abort path. An LBIST session with a
                      trst_n pulse in it keeps its timeline.
net_sibs              IJTAG_ACCESS with each SIB opened and closed alone, in
                      pairs and all four: a marker shifted behind every scan
                      gives 4 bits plus 46 for each SIB open at the start of
                      the scan, and the SIB capture equals the update stages.
                      Test-Logic-Reset closes every SIB, an instruction scan
                      leaves them.
net_access            Through each segment, every writable register written
                      and read back over APB, and written over APB and read
                      back. Read-only registers read as over APB, and writes to
                      them answer ERR and change nothing. Five addresses
                      outside each segment answer ERR. Four segments in one
                      transfer are taken in SIB order. RUN_SLICE 7 of
                      run_slice_7 through SIB0 matches the model, and while it
                      runs APB RUN_SLICE and CLEAR are refused and network
                      commands, configuration writes and DIAG_DATA reads answer
                      ERR. Every answer's WRITE, ADDR and DATA follow the
                      capture rules.
net_diag_read         The stuck-at case of diag_defects, then DIAG and
                      DIAG_DATA0-4 of 14 rows, among them 149, 150 and 255,
                      through SIB2 with DIAG_ROW set alternately by the network
                      and by APB, against the model and the APB reads.
net_meet              APB transfers placed at each clk_sys edge from 7 before
                      the Update-DR edge of a network access to between 17 and
                      41 after it, and at 97 to 103 after it for write against
                      write: write against write and network read
                      against APB write on ATE_MASK0, RUN_SLICE from both
                      sides, and a network CLEAR against APB writes of
                      CFG_QTIMEOUT. Each outcome is one the meeting table gives
                      for some order, an APB transfer that completes before
                      the update comes first, exactly one RUN_SLICE runs, and a
                      refused configuration write changes nothing. The log
                      gives the offsets at which the outcome changes.
net_trst              With tck static, trst_n held low from power-up and then
                      released: no quiesce, registers at their reset values,
                      IDCODE first and every SIB closed. trst_n pulsed 0 to 24
                      clk_sys edges after entering Update-DR of a write through
                      SIB3, and Test-Logic-Reset by tms 0 to 5 tck cycles after
                      one: the register holds its old value or the whole word,
                      and a later APB write stays. Each segment captures 0 the
                      first time after every reset. A scan from the first tck
                      cycle after trst_n ends reads IDCODE.
====================  =========================================================

Cover points
------------

The suites above drive these cases, and the tests named with them check the
results. Each case is also a cover statement in rtl/chk/wtn_cover.sv, which
is bound into wtn_top, so make coverage reports whether the top-level suite
reached it (see Coverage).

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
* A diagnostic session that locates an interval, finds none, ends on a bad or
  late interval record, is aborted, and is dropped by a system reset while
  scheduled and while running (diag_defects, diag_no_fail, diag_otp,
  diag_control).

Coverage
--------

make coverage reads the coverage data of the last make test-top and make
test-unit runs. The testbenches count line and branch points and cover
statements when they are built with COVERAGE=1 (make ci sets it), and every
test run writes its own data file into the build folder. The points of each
file in rtl/ outside rtl/chk are merged over instances and parameter sets
before they are counted, so a line counts as covered when any test reaches it
in any instance, at the top level or in a unit bench. The target is the
requirements' figure.

=====================  ==============  ==========  ===============
Check                  Target          Measured    Measured by
=====================  ==============  ==========  ===============
Line points of rtl/    at least 90%    92.6%       make coverage
Branch points of rtl/  at least 90%    98.7%       make coverage
Cover statements       every one hit   32 of 49    make coverage
=====================  ==============  ==========  ===============

Each line of dv/coverage/exclusions.txt names a file, the text of a source
line and the reason, and drops every point that starts on a matching line. An
exclusion without a reason or without a matching line fails the check, as
does missing or unreadable coverage data. A miss listed in dv/known_issues.txt
as "coverage <check>" is reported as known and does not fail the run. No
point is excluded at present: the asynchronous-reset branches are reached by
the tests, and the IHP macro branch of wtn_ram_1p is not compiled without
WTN_IHP_MACROS, so it has no points.

The 17 cover statements not hit are the capture trains of 1, 3 and 4 pulses
and every group mask other than 0 and 4, which no top-level test uses. The
line points that are not hit are mostly the case items of the register read
mux in wtn_acc_regs and of the segment decode in wtn_net. Both are functions
that return from inside a case statement, and Verilator counts none of their
items, not even the ID register that regs_reset reads and checks. This
appears to be a limitation of the tool rather than a gap in the tests, but it
has not been confirmed on a smaller design, so the points stay counted.

The cover statements observe the design at the top level only, so the cases
that only the unit benches drive are not counted: the tester clock parked in
mid-shift (unit occ tester_park) has no cover statement, and the capture
trains and group masks of unit occ capture_sweep count only where a top-level
test uses them. Toggle coverage is not collected.

ATE encoding
------------

The seed solver of the reference model encodes a test cube when the care bits
form a consistent linear system over the 8 x (WARMUP + C) ate_si bits of its
pattern, and every solution is checked by simulating the decompressor forward.
The cubes have a care count drawn uniformly from 1 to 360 (1.5% of the 24,000
cells), on distinct uniformly drawn cells with random values. The requirement's
target is that at least 98% of them encode.

=====  ======  ======  =======  ============  ===================
C      WARMUP  Cubes   Encoded  Target        Measured by
=====  ======  ======  =======  ============  ===================
150    7       1,000   100.0%   at least 98%  make test-ate-model
150    4       1,000   95.5%    none          make test-ate-model
=====  ======  ======  =======  ============  ===================

The figure at WARMUP = 7 is the one that counts, because from that warm-up on
the first shift can take any decompressor state. At WARMUP = 4 a chain whose
three decompressor stages are all still empty at the first shift cannot take
a 1 there, and such cubes fail.

The model cases ate_basic, ate_stagger, ate_short and ate_observe are written by
dv/model/gen_ate_case.py from encoded cubes. With C = 8 the chain tails start
unknown and stay unknown through the captures of the core under test, so in
ate_short only the channels whose chains are all masked carry known values.

Formal
------

make formal runs the SymbiYosys proofs of dv/formal with abc pdr, so every
result is unbounded. Each proof reads one unit and a formal wrapper with
read_slang. The clocks are free inputs under multiclock on, and a clock is
assumed to change at least every so many solver steps, which sets the clock
ratios below. Both sides are reset together at power-up, and afterwards every
reset is free within the rule given for it. A proof that fails, ends in an
error or has not finished after 600 s counts as failed. The target prints
'N passed, N failed' and took 65 s on 4 cores. Only a counterexample of a
proof listed in dv/known_issues.txt is reported as a known failure.

Steps are solver steps, in which any clock can change. A clock that changes at
least once every n steps has a period of at most 2n steps.

=====================  ====================================  =================================  ==========
Proof                  Properties                            Environment                        Result
=====================  ====================================  =================================  ==========
wtn_fv_sync_handshake  No word delivered twice or without    dst_clk 1 to 7 times faster than   proved
async_reset            an accept, every word delivered       src_clk, source reset asynchronous
                       equal to the word accepted, a word    and of any length, destination
                       owed delivered within 100 steps of    reset free.
                       its accept or the last reset. A
                       source reset makes the word in
                       flight optional, never torn.
wtn_fv_sync_handshake  As above.                             dst_clk 1 to 4 times slower,       proved
sync_reset                                                   synchronous source reset held for
                                                             at least 4 source edges.
wtn_fv_sync_handshake  As above.                             As above, source reset of 1 edge.  fails,
short_reset_slow_dst                                                                            known
wtn_fv_clk_mux fast    The two gate latches never hold an    clk_b period 1 to 4 clk_a          proved
                       open enable together. With sel_b low  periods, parked low only.
                       and clk_b running, the clk_a gate     force_a raised after 32 steps
                       opens within 60 steps.                with clk_b parked. Tester reset
                                                             free.
wtn_fv_clk_mux slow    As above.                             clk_b period up to 8 clk_a         proved
                                                             periods, tester reset only at
                                                             power-up.
wtn_fv_clk_mux         As above.                             clk_b period up to 8 clk_a         fails,
tester_reset_slow                                            periods, tester reset free.        known
wtn_fv_sync_pulse      Never more destination pulses than    Clock periods within 3:1 of each   proved
                       source pulses, at most two in         other. Source pulses spaced by at
                       flight, the oldest delivered within   least two destination edges, the
                       24 steps.                             first two destination edges after
                                                             the reset.
wtn_fv_tap             State equal to a reference 1149.1     tck free, trst_n asserted at       proved
                       controller written in the wrapper,    power-up and free afterwards.
                       tap_reset in Test-Logic-Reset only,
                       tdo_en only in Shift-IR and Shift-DR,
                       the network strobes, and trst_n low
                       forcing Test-Logic-Reset at once.
=====================  ====================================  =================================  ==========

Every property also runs in Verilator as concurrent SVA in the unit's bound
checker: a_delivered_word, a_delivered_once and a_request_taken in
wtn_sync_chk (make test-unit-sync), a_pulse_has_source and a_pulse_not_lost in
wtn_sync_pulse_chk (make test-unit-tap and test-unit-ate, where wtn_sync_pulse
is instantiated), a_latches_exclusive_sys, a_latches_exclusive_tst and
a_returns_to_sys in wtn_occ_chk (make test-unit-occ), and a_state_next,
a_tdo_en_shift and a_trst_clears in wtn_tap_chk (make test-unit-tap). The
simulation twins bound time in cycles of one clock rather than in solver
steps, and the pulse twin counts a pulse lost at a reset once, so it catches
only a second loss.

The two failing proofs are listed in dv/known_issues.txt and show limits of the
design, not of the proof. A handshake whose source reset lasts one source edge,
with a slower destination, can take a new word while the cut word is still on
its way. The cut word is then delivered late, and its acknowledge ends the new
word, which is lost. This applies to the COMP_STATUS and network answer
handshakes from clk_sys to tck. A tester reset asserted while clk_tst is high
and owns the output reopens the clk_sys gate about three clk_sys cycles later,
before clk_tst has fallen when its high phase is three clk_sys cycles or longer
(about 10 MHz or slower). The unit benches do not
reach either case.

Each proof was shown to fail on a deliberate test bug applied to a copy of the
RTL, which was then deleted:

=====================  ==========================================  ========================
Proof                  Deliberate test bug                         Failed assertion
=====================  ==========================================  ========================
wtn_fv_sync_handshake  take without ~acknowledge                   a_nothing_duplicated
wtn_fv_clk_mux         QUIET_EDGES of 1                            a_gates_exclusive
wtn_fv_clk_mux         edge_count never counts                     a_back_to_a
wtn_fv_sync_handshake  take only while delivering                  a_delivered_in_time
wtn_fv_sync_pulse      dst_pulse on the toggle level               a_pulses_in_flight
wtn_fv_sync_pulse      dst_armed never fills                       a_pulses_in_flight
wtn_fv_tap             Exit2-DR with tms 0 goes to Pause-DR        a_state_table
=====================  ==========================================  ========================

Mutants
-------

dv/mutants/mutants.tsv lists 30 one-line RTL mutants, deliberate test bugs that
are applied only to a copy of rtl/ by make mutants, with the test that must
catch each. The lines were drawn with shuf from each unit, half of them in
control logic, and the fault comes from a fixed operator list in
scripts/mutants.py. Two rows are waived as equivalent, with the reason in the
table. A row whose line was removed from the RTL leaves the table, and a new
row is drawn for its unit.

Not covered yet
---------------

The top-level net tests place an APB transfer only relative to the tck edge of
an Update-DR, so they cannot tell which offset puts the network access in the
same clk_sys cycle as the APB transfer. The write and command rows of the
meeting table are checked to the cycle in the wtn_tap unit bench
(net_meet_write, net_meet_cmd). The top-level
ATE tests do not end a session by the ATE watchdog or by QACTIVE, which the
wtn_seq unit bench does. The encoding figure is measured on the reference model,
and the top-level ATE sessions use patterns encoded by it.
