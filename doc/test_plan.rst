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
                                              Launch-on-shift: PREDICT, refusal and register
                                              bit, the one-pulse train, the launch shift on the
                                              scan netlist against the scan-in stream, LOS
                                              responses against single-pulse LOC captures, the
                                              slow defect at the launch, a small LOS case.
                                              Staggered shift: CFG_SHIFT word, refusal with
                                              LAUNCH, expectations equal for PHASE 0 and 0xF,
                                              the chain-to-group rule on both netlists (each
                                              chain traced from dom_si to dom_so) with a planted
                                              crossing and a planted clock move that must fail,
                                              flops per group, the random_phase aims.
                                              Test points: the CFG_TP and ATE_TP words, the
                                              10-word seed record and its CRC with the final
                                              record at words 10 to 12, the prefetch budgets
                                              610 and 718 at and one below each, P = 16 and
                                              C = 30 accepted with TP_ENABLE clear and refused
                                              with it set, the observation compactor table and
                                              its package copy, the observation register's mask
                                              and group rules, slices computed bit by bit from
                                              the specification on a stand-in core (LOC,
                                              stagger, short chain, LOS, KEYON), TP_ENABLE
                                              clear and every point masked both equal to
                                              release 1.0, DIAG_OBS in LOC and LOS, an X on an
                                              unmasked point making the MISR unknown in its
                                              table row's bits and a masked one not, planted
                                              bad records in the new words, the random_tp
                                              family.
ATE model         make test-ate-model         ATE scan-in of the shared PRPG against a
                                              bit-serial LFSR, seed solver
                                              against the GF(2) rank, compactor modes, framing
                                              edge by edge, mask words against X on ate_so, the
                                              encoding figure. An ATE start with PHASE set is
                                              refused with K_SMALL from K alone. ATE_TP
                                              reaches every capture with TP_ENABLE set and 0
                                              with it clear, and all ones changes the
                                              expected ate_so.
MBIST model       make test-mbist-model       The memory BIST reference model, ahead of its
                                              RTL: the reset program is March C-, fault-free
                                              memories pass with every background, latency
                                              and program, each fault kind is found at its
                                              address by KEYON and by one-slice sessions as
                                              specified, cross-segment coupling by KEYON
                                              only, the fit and segment limits both ways, the
                                              worked examples and MATS+ and March X against
                                              hand-expanded operation lists.
core under test   make test-cut               The core under test's RTL against kyupy on its
                                              netlist, 1,536 random patterns in six capture
                                              configurations, with dom_tp_en off, one random
                                              set per batch and one per pattern, every unloaded
                                              bit and every dom_tp_obs sample at its group's
                                              last pulse. One shift edge of the scan netlist
                                              with dom_tp_en 0, all ones and random. On both
                                              netlists: chains in their groups, every
                                              observation point reaching flops of its own
                                              group only, the point table equal to the
                                              recorded choice and on its flops, and three
                                              deliberate netlist edits (a flop of another
                                              group reading a point, a point moved onto
                                              another group's logic, a point on a scan input
                                              only) giving the expected result.
fault coverage    make faultcov               Stuck-at, launch-on-capture and launch-on-shift
                                              transition coverage of the core under test over
                                              8,192 PRPG patterns, without test points and
                                              with the testability analysis' enable sets and
                                              every observation point, each against the
                                              requirements' targets, with the launch-on-shift
                                              pairs clocked shift by shift against the model
                                              and the simulator checked against kyupy with and
                                              without points.
wtn_occ           make test-unit-occ          Pulses per group, phases, trains, masks, stop, mux
                                              switching, parked and restarted tester clock, a
                                              24 MHz tester clock, the stopped-clock threshold,
                                              the end-cause sweep (end_sweep). Launch-on-shift:
                                              every group mask (los_mask_sweep), stop at a to
                                              a+3 (los_stop), windows back to back at the LOS
                                              spacing (los_back_to_back), LOC and LOS trains
                                              alternated (los_alternate). Staggered shift, every
                                              dom_clk edge timed on both clk_sys edges: PHASE
                                              0x0, 0x5, 0xA, 0x3 and 0xF (phase_windows), LOC
                                              trains after falling-phase shift (phase_capture),
                                              x0 at every cycle of three windows with PHASE 0x5
                                              (phase_stop), a system reset at the same places
                                              (phase_reset), PHASE written while idle
                                              (phase_change), and random cycles outside the
                                              sequencer's contract (phase_interlock). Each
                                              test runs again as <test>_64mhz with clk_sys
                                              at 15,625 ps, high for 7,813 ps and low for
                                              7,812 ps, where the others use 15,624 ps.
wtn_occ, 1 ns     make test-unit-occ          The 33 _64mhz tests again, with the RTL and the
                                              bound checkers built on a 1 ns time unit with
                                              1 ps precision, while the testbench keeps its
                                              own 1 ps unit (dv/unit/run.sh occ_ns).
                                              wtn_occ_inv_chk holds every dom_clk level and
                                              the gap between a rising-phase and a
                                              falling-phase pulse to the measured clk_sys
                                              levels in this build as well.
wtn_seq           make test-unit-seq          wtn_seq, wtn_qch and wtn_xctl against the edge-exact
                                              timeline, PREDICT, refusals, aborts, Q-Channel.
                                              Launch-on-shift: windows and PREDICT at C 1 and
                                              150, P 16 and 1024 (los_windows, los_full_slice,
                                              los_full_keyon), x0 at every edge from a-2 to a+4
                                              in three windows (los_abort_edges), LAUNCH with
                                              STAGGER and the prefetch and interval budgets at
                                              W = 3 (los_refuse), ATE start refused with LAUNCH
                                              set and K_MIN the LOC value (los_ate_refuse), LOS
                                              and LOC sessions alternated with an ATE session
                                              between (los_loc_switch), and the session, abort,
                                              wake, OTP and diagnosis tests with LAUNCH set.
                                              Staggered shift: LAUNCH with every PHASE refused
                                              with ERR = CFG, PHASE with LOC and STAGGER
                                              accepted (phase_refuse), ATE starts with PHASE
                                              refused at, below and above K_MIN
                                              (phase_ate_refuse), PREDICT and the timeline
                                              unchanged (phase_session, phase_full_slice).
                                              Test points: the shortest accepted and longest
                                              refused KEYON slice at three CFG_OTP settings
                                              with TP_ENABLE clear and set (610 / 609 and
                                              718 / 717 at reset), P = 16 and C = 30, no budget
                                              check for one slice (tp_budget); sessions with
                                              stop-on-fail, aborts and ATE ends (tp_session)
                                              and a diagnostic rerun (tp_diag) with TP_ENABLE
                                              set. Every row checks the test-point words at
                                              each slice load, tp_clear exactly at x0 and the
                                              ATE level.
wtn_gold          make test-unit-gold         Record order and addresses, CRC, retries, PREADY
                                              timeout, prefetch and interval budgets. Every
                                              test again with TP_ENABLE set on a 10-word image
                                              (tp_*), with the test-point words and the
                                              13-word budget checked; a CRC error and a
                                              PSLVERR in words 7, 8 and 9 retried from word 0,
                                              with exhausted retries and final records read
                                              from word 10 (tp_words); TP_ENABLE clear giving
                                              enables 0 and an all-ones mask in every row.
wtn_misr          make test-unit-misr         wtn_misr and wtn_prpg against an independent MISR,
                                              compactor and PRPG: signatures, masks, final and
                                              interval compares and their timing. With PHASE
                                              0x0, 0x5, 0xA and 0xF the bench changes dom_so
                                              of falling-phase groups at falling edges, and
                                              in half the slices lets rising-phase groups
                                              settle only after the falling edge
                                              (phase_0, phase_5, phase_a, phase_f). PHASE
                                              changed between slices (phase_switch) and a
                                              reset mid-slice (phase_reset). The shared
                                              generator's mux enables, session kind, reset
                                              and both sides' controls at random against its
                                              rule (shared_gen).
handshake         make test-unit-sync         Traffic, source reset at every offset, source held
                                              in asynchronous reset with no clock, destination
                                              resets with words in flight, pulse events in the
                                              first destination cycles after each reset
                                              (pulse_after_reset), source resets with dst_clk
                                              parked (pulse_reset_parked), random resets of
                                              either side with events in flight
                                              (pulse_reset_traffic). A clk_sys to tck copy
                                              whose destination clock stops through its
                                              reset, from power-up values that take a word at
                                              the second edge without settling and at random
                                              points of the traffic, and resets of one to
                                              three edges with the clock running: only words
                                              accepted since the reset are delivered, in
                                              order, the first within 16 edges
                                              (dst_stopped_reset).
wtn_ate           make test-unit-ate          Framer, PRPG controls and compactor against an
                                              independent model of the framing equations: start
                                              code, shift pulse edges, mask modes, capture
                                              handshake, overrun, stopped and reset tester clock.
                                              At every tester edge ate_clear is high on the
                                              mask-load edges only, ate_step on the warm-up and
                                              shift edges only, and ate_inject carries ate_si[k]
                                              at stage 8k on step edges and is 0 otherwise. No
                                              clear or step is issued while the framer holds
                                              after an overrun.
                                              Resets taken with clk_tst parked, from the
                                              random power-up state of each seed: both
                                              resets from power-up (power_up_parked), and a
                                              tester reset of 1 ns to 4 clk_sys cycles
                                              (tester_reset_parked) or a system reset of 1
                                              to 4 cycles (system_reset_parked) in
                                              mid-shift. By seed, the next ENTERED rises
                                              before the restart or after restart edge 1
                                              to 6, and system_reset_running raises it
                                              before the restart. Start codes at the first
                                              four edges after the restart are ignored, and
                                              one at the fifth or later must start the
                                              framer within 8 edges. Every edge after the
                                              restart is checked, the running flag of the
                                              interrupted session is never seen after the
                                              reset, and the only done strobe since the
                                              park is the new session's own. The same holds
                                              for a session aborted with clk_tst parked and
                                              the next one entered before the restart
                                              (ended_parked), and for a system reset before
                                              or after the ended event of a session parked
                                              with its done or overrun flag set, whose
                                              strobe was taken (system_reset_held). With
                                              clk_tst running, a system reset of 1 to 4
                                              cycles in mid-shift or after the done or
                                              overrun strobe (system_reset_clocked), and an
                                              abort early in a shift (ended_clocked), leave
                                              the framer idle from the first edge after the
                                              reset rises or after the clk_sys edge E that
                                              samples the ended event. The next session is
                                              entered at once, its start codes up to the
                                              fourth edge after the reset ends or after
                                              E + 1 are ignored, and the fifth starts it.
                                              A tester reset in a low phase of a running
                                              clk_tst leaves the framer idle from the next
                                              edge, start codes from that edge on are
                                              ignored, one of them sent while ENTERED of
                                              the interrupted session is still high, and
                                              the next session starts
                                              (tester_reset_entered).
wtn_diag          make test-unit-diag         Scheduling, first failing interval, buffer rows and
                                              freeze, NO_FAIL, INVALID, reads at every row and
                                              out of range, reset with a rerun pending, with
                                              the capture buffer on its IHP macro branch and a
                                              model of the macro, and a two-row wtn_ram_1p
                                              against a reference array (ram_rows).
wtn_tap           make test-unit-tap          TAP states, IDCODE, BYPASS, COMP_CFG transfers and
                                              COMP_STATUS capture, the SIB network and its
                                              segments, APB and network meetings, JTAG resets,
                                              trst_n pulses of 1 to 7.8 ns (trst_pulse),
                                              trst_n with tck parked clearing the SIB bits and
                                              segments (trst_static). CFG_TP and ATE_TP in
                                              segment 3 and DIAG_OBS in segment 2, locked while
                                              busy, refused in the other segments (net_tp).
                                              trst_n with the system reset at power-up, and
                                              later with or without it, while tck is parked
                                              at a random point of the status refresh or of a
                                              network answer, then tck started 2 to 40 clk_sys
                                              cycles after the release with tms low at its
                                              first edge: the tck copy of COMP_STATUS holds
                                              only values offered since the reset, no network
                                              answer is taken, the first COMP_CFG capture
                                              after an instruction scan is the current value
                                              (status_power_up).
wtn_mbist         make test-unit-mbist        The engine alone against cases of the memory
                                              BIST model: the bus sampled at every clock edge
                                              of every memory, each change of each line checked
                                              for its launch edge and its period before the
                                              sampling edge, read compares, first failure and
                                              progress. KEYON and one-slice sessions with
                                              rising and falling groups, masked groups, LOS,
                                              MATS+ and March X, each fault kind, STOP_ON_FAIL,
                                              ABORT and reset in an item, and item boundaries
                                              between a rising and a falling memory in both
                                              orders, inside a window, around a capture window
                                              and across a slice boundary (boundary_*). Read
                                              data that settles late in its period
                                              (keyon_settle).
top level         make test-top               The LBIST, diagnosis, ATE and TAP tests below
                                              against the model.
gate level        make gl (outside CI)        The synthesized netlist in Icarus from X: every
                                              control output known from reset to the end of
                                              the run, one RUN_SLICE against the model, IDCODE
                                              and two register-network reads through the TAP,
                                              and an ATE session of 4 patterns at C = 150
                                              started through COMP_CFG, whose ate_so care bits
                                              are compared with the model, to its normal end,
                                              a LOS RUN_SLICE (32 x 12, group 2 masked) and
                                              a RUN_SLICE with PHASE 0x5 (32 x 12) against
                                              the model, a test-point slice, and a RUN_SLICE
                                              and a two-slice KEYON with memory BIST on two
                                              testbench memories (groups 2 and 3, PHASE 0x4,
                                              one of latency 2 with a stuck-at cell):
                                              STATUS.MBIST_FAIL, FAIL_MAP, MBIST_STATUS0 to
                                              MBIST_STATUS2 and the operation counts of each
                                              memory against the model, the bus and
                                              dom_mb_rdata known from reset. Then wtn_sync_pulse and wtn_ate as netlists from
                                              X with clk_tst running and parked
                                              (dv/unit/sync/pulse_x.sh).
================  ==========================  ================================================

wtn_ate_chk checks the tester-side resets at every clk_tst edge. A tester
reset, a system reset or an ended event asserted at that edge, or seen since the
previous edge, also while clk_tst was parked, must find the framer in reset
(a_tester_reset_taken, a_system_reset_taken, a_ended_taken), and entered_tst
equals ENTERED of two edges before (a_entered_current). In clk_sys, ENTERED must
be low one edge after a system reset or a synchronized tester reset is sampled
(a_entered_low_after_system_reset, a_entered_low_in_tester_reset), which the
ATE unit bench's system model and wtn_seq_ate must meet. Bound to the RTL before
the tester-side copies rose at once, a_tester_reset_taken or
a_system_reset_taken failed each of the 19 earlier ATE unit tests in its
power-up reset.

The running, done and overrun flags that the framer still holds when a system
reset or the ended event comes must not reach the system domain again, and the
bench checks this from the reset, or from edge E, on. The bugs below are
deliberate test bugs. Each was applied to a copy of rtl/ and run against all 78
ATE unit tests.

============================================  ======  ======================================
Bug in the copy of wtn_ate                    Failed  Tests
============================================  ======  ======================================
running not masked while the flags are stale  28      ended_parked, ended_clocked,
                                                      system_reset_*
done not masked                               6       system_reset_held, system_reset_clocked
overrun not masked                            5       system_reset_held, system_reset_clocked
stale flags set by the system reset only      12      ended_parked, ended_clocked,
                                                      system_reset_held
stale flags set by the ended event only       16      system_reset_*
stale flags cleared at the next clk_sys edge  26      ended_parked, ended_clocked,
                                                      system_reset_*
event synchronizer reset by the system reset  17      system_reset_parked,
                                                      system_reset_running,
                                                      system_reset_held
ASSERT_AT_ONCE 0 on u_ended_reset             78      every test, by a_ended_taken
the same, with a_ended_taken removed          7       ended_clocked, ended_parked
============================================  ======  ======================================

The earlier wtn_ate, in which the ended event reached the framer through a pulse
synchronizer, the event synchronizer was reset by the system reset and an ended
event left the framer waiting for ENTERED low, bound with wtn_ate_chk less
a_ended_taken, fails 25 of the 78 tests, every seed of ended_parked,
ended_clocked, system_reset_parked, system_reset_running and system_reset_held.
Its system_reset_clocked seeds pass.

Top-level tests
---------------

=================  ==============================================================
Test               Checks
=================  ==============================================================
run_slice          RUN_SLICE of slice 7 at 256 x 150: PASS, port count, CYCLES,
                   PREDICT and the model's PREDICT equal, MISR equal to the model.
run_slice_64mhz    The run_slice checks with clk_sys at 15,625 ps, high for
                   7,813 ps and low for 7,812 ps, both measured by the test.
slice_defects      A stuck-at and a slow-to-rise defect forced into the core
                   under test: FAIL, fault_det within 8 cycles of the last unload.
x_bound            The same session with different X-source seeds gives one
                   signature.
keyon              KEYON of 32 slices at 256 x 150 against the model's goldens,
                   session length at the ports.
same_slice         One slice index alone, last in KEYON, after another slice and
                   after an aborted slice gives one signature.
abort_phases       ABORT at offsets through fetch, quiesce, enter, shift, capture,
                   slice end and exit, with the timeline checked edge by edge.
abort_capture      ABORT at every cycle of a together and a staggered capture
                   window, including between launch and capture.
abort_early        ABORT in fetch, in quiesce and around the accept.
qch_deny_retry     Denials followed by an accept.
qch_deny_all       Denial until the retries run out, ERR = DENIED, FAULT.INF.
qch_timeouts       Entry and exit timeouts.
qch_wake           QACTIVE with and without WAKE_ABORT, and QACTIVE rising with
                   the accept.
otp_retry          An OTP error on a prefetched seed recovered by retry with no
                   change in timing.
otp_fatal          An unrecoverable record mid-session and before the quiesce.
otp_pready         A held PREADY: ERR at once, OTP_OPEN, RUN refused, later
                   transfers intact.
chain_len          CHAIN_LEN 1 and 150 with all chains but one masked, against the
                   model.
pats_slices        PATS 16 and 1024, SLICES 1 and 32, timing only.
cfg_refused        Invalid configurations refused with PSLVERR and ERR = CFG.
reset_session      System reset in mid-session, outputs during and after it, an
                   APB access in the first cycle after it.
reset_short        A system reset of one and of two clk_sys cycles while idle:
                   isolation and hold set by edge e1 + 2, test mode and bypass one
                   edge after them, the release edges r + 10, r + 11 and
                   r + 11 + RESET_HOLD, no APB completion before r + 2, PHASE
                   LOCKOUT and a RUN refused in the lockout.
reset_handshake    System reset in mid-handshake with the device reset together.
regs_reset         Reset value of every register.
regs_access        Access types and every PSLVERR case, configuration writes
                   during a session.
regs_w1c           W1C against a hardware set in the same cycle.
diag_defects       The stuck-at and the slow-to-rise defect in slice 7 with
                   CFG_DIAG.ENABLE, each in its own pair of sessions. The failing
                   session ends at PREDICT, then the diagnostic session runs with
                   its own PREDICT and DIAG_SESSION. DIAG, IRQ_STATUS.DIAG at edge
                   E and all 150 buffer rows equal the model's, which simulates
                   the same defect with kyupy.
diag_keyon         KEYON of 32 slices at 256 x 150 in which slice 13 fails from
                   interval 5, within its limit, then its diagnostic session.
diag_no_fail       The defect removed between the sessions: DIAG.NO_FAIL and a
                   buffer that reads 0.
diag_long          A failure first seen at pattern 335 of 1,024, and CHAIN_LEN 1
                   with 16 patterns.
diag_otp           A bad interval record CRC and a held PREADY on an interval
                   record in mid-session: ERR = OTP, DIAG.INVALID, the exit at the
                   end of that interval's unload window, OTP_OPEN afterwards.
diag_control       Commands and configuration writes refused while the rerun is
                   scheduled and while it runs, ABORT in the diagnostic session,
                   and a system reset with DIAG_PENDING set followed by a
                   DIAG_DATA read in the first cycle after it.
diag_buffer        DIAG_DATA refused while a session runs, every row against the
                   model with one wait state, rows 150 and 255, reads after CLEAR.
diag_abort_unload  ABORT in the diagnostic session of slice 5 (32 x 10, stuck-at
                   defect failing interval 0) completing from two edges before to
                   one edge after the last unload of interval 0 and of interval
                   1, so that x0 falls from that unload to the end of its compare.
                   The exit timeline, CYCLES and PREDICT, isolation release
                   within 24 cycles, STATUS.ABORTED, FAIL_MAP and FAULT of the
                   failing session, no ERR, and DIAG INVALID with the model's
                   VALID, INTERVAL and PATTERN when the unload of the failing
                   interval came before x0. The bound wtn_gold_chk runs
                   throughout.
diag_short_buffer  The same pair of sessions undisturbed, every buffer row
                   against the model. Known to fail, see Watton-LBIST, Known
                   issues.
watchdog           The sequencer's shift counter held by a testbench force in
                   window 0: the watchdog exit starts at PREDICT + 3, ERR =
                   WATCHDOG, FAULT.INF, then the abort-path exit edge by edge.
capture_trains     One RUN_SLICE of 16 patterns at C = 150 for each capture
                   case: every group mask from 0 to 14 with the groups pulsing
                   together and staggered, and every group with trains of 1
                   to 4 pulses. The MISR equals the model's signature, PASS,
                   CYCLES, PREDICT and the model's PREDICT equal, the timeline
                   edge by edge, and P capture windows with P x n_g pulses on
                   each unmasked group and none on a masked one.
capture_refused    GROUP_MASK 0xF, PULSES 0, 5, 9 and 15 (also on a masked
                   group), PATS 24 and a KEYON slice below the prefetch budget,
                   each refused by the model: PSLVERR, ERR = CFG, IRQ_STATUS.ERR,
                   PREDICT and CYCLES 0, no quiesce request and no OTP read.
                   Then one capture case runs against the model. The refused_los
                   cases add LAUNCH with STAGGER.
los_run_slice      RUN_SLICE of slice 7 at 256 x 150 with LAUNCH = 1: 39,354
                   cycles at the ports, CYCLES, PREDICT and the model's PREDICT
                   equal, MISR equal to the model, 256 LOS windows checked.
los_keyon          LOS KEYON of 32 slices at 256 x 150 against the model's
                   goldens, 1,258,336 cycles at the ports.
los_chain_len      LOS at CHAIN_LEN 1 and 150 with PATS 16 and 1024, all chains
                   but one masked, two X-source seeds each, against the model.
los_masks          LOS RUN_SLICE of 16 patterns at C = 150 for every GROUP_MASK
                   from 0 to 14 with PULSES that differ per group: MISR equal to
                   the model, one capture pulse per window on each unmasked
                   group and none on a masked one.
los_switch         A LOS session, a LOC session on the same records and the LOS
                   session again, each against the model.
los_abort          ABORT with x0 at every edge from a-2 to a+6 of five LOS
                   windows at C = 8 and C = 1: the timeline edge by edge, CYCLES
                   equal to the rewritten PREDICT, domain reset and isolation
                   release within 24 cycles, dom_se low for the two edges before
                   the domain reset, no capture after x0 = a and the capture
                   completed at x0 = a+1.
los_qactive        QACTIVE from the domain with WAKE_ABORT set, first sampled
                   so that x0 falls at every edge from a-2 to a+6 of LOS windows
                   5 and 15 of a 16-pattern slice at C = 1: every port edge by
                   edge, CYCLES, PREDICT and the port count, domain reset and
                   isolation release within 24 cycles of a, dom_se low for the
                   two edges before the domain reset, STATUS.ABORTED without
                   PASS or WAKE_SEEN, FAIL and FAULT.DET only for a compared
                   slice, then los_mask_0 against the model.
los_watchdog       The shift counter held by a testbench force in window 0, so
                   that the watchdog's x0 falls at every edge from a-2 to a+6 of
                   windows 5 and 15 at C = 8: the same abort-path checks on the
                   delayed timeline, ERR = WATCHDOG, FAULT.INF, fault_inf rising
                   between PREDICT and E, IRQ_STATUS.DONE and ERR, then
                   los_mask_0 against the model.
los_sys_reset_1    A system reset of 1, 2 or 20 cycles whose first sampled edge
los_sys_reset_2    e1 falls at every edge from a-2 to a+6 of windows 5 and 15 at
los_sys_reset_20   C = 1: the undisturbed slice up to e1 - 2, qreq_n high and
                   isolation, hold, test mode and bypass set from e1 - 1, dom_se,
                   dom_rst_n, dom_tp_en, the fault lines and irq low from e1 + 2,
                   every dom_clk free-running from e1 + 3, the release edges, the
                   registers at their reset values, then los_mask_0 against the
                   model.
los_diag           A stuck-at and a slow-to-rise testbench defect in a LOS slice
                   with diagnosis: fault_det within 8 cycles of the last unload,
                   DIAG and the capture buffer equal to the model.
los_refused        LAUNCH with STAGGER refused at RUN and RUN_SLICE with ERR =
                   CFG, PULSES and GROUP_MASK still checked, the prefetch and
                   interval budgets with W = 3, and ATE starts with LAUNCH = 1
                   refused with REFUSED, K_SMALL only below K_MIN and K_MIN the
                   LOC value, then taken with LAUNCH cleared.
phase_slice        The RUN_SLICE of slice 7 at 256 x 150 with PHASE 0x0, 0x5,
                   0xA, 0x3 and 0xF: 40,122 cycles each, one signature for all,
                   equal to the model, every shift edge of the right kind. It
                   prints the largest number of domain flops clocked on one
                   clk_sys edge in shift for PHASE 0 and 0x5, from the model's
                   flops per group, and checks that 0x5 gives the larger half.
phase_keyon_5,     The KEYON of keyon_32 (32 slices at 256 x 150) with PHASE
phase_keyon_a,     0x5, 0xA, 0x3 and 0xF: 1,282,912 cycles and every slice
phase_keyon_3,     equal to the model's golden.
phase_keyon_f
phase_cases        STAGGER with PHASE 0x5, GROUP_MASK with 0xA, CHAIN_LEN 1 with
                   0xF and a 4-slice KEYON with 0x3, each against the model with
                   the shift edges checked.
phase_abort        ABORT with x0 at every edge from three before the first shift
                   of a window to three after the first shift of the next, in a
                   2-slice KEYON of PHASE 0x5 at C = 8 and in a RUN_SLICE of 0xF
                   at C = 1: the timeline,
                   CYCLES equal to the rewritten PREDICT, domain reset and
                   isolation release within 24 cycles, dom_se low for the two
                   edges before the domain reset, no falling-phase pulse after
                   x0.
phase_reset,       A system reset of 2 and 5 cycles (phase_reset) and of one
phase_reset_1      cycle (phase_reset_1) at every edge of the same spans: no
                   falling-phase pulse after e1 + 2, every dom_clk on the rising
                   edge from e1 + 3, test mode and isolation cleared at r + 10
                   and r + 11, dom_rst_n at r + 27, CFG_SHIFT back to 0, then
                   the case runs against the model.
phase_diag         One stuck-at defect at PHASE 0 and 0xA: the same DIAG and the
                   same capture buffer, DIAG equal to the model's; a slow-to-rise
                   defect on a rising-phase group at 0xA, against the model.
phase_refused      LAUNCH with every nonzero PHASE tried refused at RUN with
                   ERR = CFG, and the refused_phase cases; ATE starts refused
                   with COMP_STATUS.REFUSED at PHASE set, K_SMALL from K alone
                   and K_MIN unchanged; then an ATE session at PHASE 0 against
                   the model.
tp_keyon,          The KEYON of tp_keyon_32 (32 slices at 256 x 150, each with a
tp_keyon_los,      control-point set of its own and an observation mask of two
tp_keyon_5         points) in LOC, in LOS (tp_los_keyon_32) and at PHASE 0x5:
                   1,282,912 and 1,258,336 cycles, CYCLES = PREDICT, FAIL_MAP 0
                   against goldens equal to the model's signatures, the last
                   MISR the model's, dom_tp_en at every edge from each record.
tp_release         The release 1.0 images of run_slice_7 and keyon_4_short_chain
                   with CFG_TP set and cleared again, ATE_TP set and every
                   observation point random: the model's signatures, words 0 to
                   10 of each record set read once, 11 to 15 never, dom_tp_en 0.
tp_obs             tp_obs against the model with masked points random, held or
                   inverted. Five unmasked points inverted alone and one random
                   make the slice fail. With group 2 masked, group 2's points at
                   random leave the signature the model's.
tp_abort           ABORT in FETCH and QUIESCE (dom_tp_en 0) and at 43 edges of
                   ENTER, SHIFT, CAPTURE, SLICE_END and EXIT of a 2-slice KEYON
                   with TP_ENABLE set: the timeline and dom_tp_en edge by edge.
tp_reset           System resets of 1, 2 and 5 cycles at 12 edges from edge 3 to
                   x0 + 2: dom_tp_en 0 from e1 + 2, CFG_TP and ATE_TP back to 0.
tp_ate             tp_ate against the model's ate_so with dom_tp_en = ATE_TP from
                   edge 3 to x0, CFG_TP and ATE_TP refused while busy, ABORT in
                   ATE. ate_basic with TP_ENABLE clear gives dom_tp_en 0, and
                   the tp_ate stream with TP_ENABLE clear mismatches.
tp_budget          KEYON slices of 718 accepted and 717 refused with TP_ENABLE
                   set, 717 accepted with it clear, 610 accepted clear and
                   refused set, 609 refused clear. Three slices of 718 with
                   every prefetched word held 15 cycles and each record read
                   three times match the model.
tp_otp             PSLVERR and CRC errors on words 7 to 10 and 12 retried, with
                   the model's signatures and words 13 to 15 never read. obs_mask
                   bad on every attempt stops at slice 2 with ERR = OTP and
                   FAULT.INF, and a bad final record ends the fetch without a
                   request.
tp_diag            A stuck-at defect in slice 7 with test points: DIAG, buffer
                   and DIAG_OBS the model's, DIAG_OBS refused while BUSY, one
                   wait state, any DIAG_ROW, through SIB2, 0 before and after
                   CLEAR. diag_stuck with TP_ENABLE clear and points random:
                   VALID with DIAG_OBS 0.
=================  ==============================================================

In a session with LAUNCH = 1 the port monitor checks every LOS window: dom_se
high at the launch edge and low at the capture edge, one pulse on every
unmasked group at a+1 and none on masked groups, none at a+2 and a+3, and the
next shift at a+4. At an exit in a LOS window dom_se is low from x0 to the
domain reset, no capture follows x0 = a, and the capture completes at x0 = a+1.
The register tests regs_access and net_access expect CFG_CAPTURE's writable
mask with bit 21 (LAUNCH), and CFG_TP, ATE_TP and DIAG_OBS with their reset
values, writable masks, lock while busy, the DIAG_OBS wait state and their
network segments. Their lists of unmapped and out-of-segment addresses lost
0x05C, 0x074 and 0x094 and gained 0x078, 0x098 and 0x09C, the only change to a
release-1.0 expectation.

In every session the port monitor checks dom_tp_en: 0 from e1 + 2 in a reset,
outside an owned session, with TP_ENABLE clear and before edge 5 (edge 3 in
ATE), nonzero only with test mode, isolation and dom_rst_n high, changed only
at edge 5, at a slice load or at ATE edge 3 to ATE_TP, and cleared at x0. The
timeline check compares it edge by edge with each slice's seed record.

Memory BIST tests
-----------------

The testbench domain has four memories on the memory test bus, each with its
collar and a fault list that follows the model's fault classes. Memory 0 is the
coefficient memory of the core under test, whose collar and fault hooks are
compiled for simulation only, so the synthesized core that kyupy simulates is
unchanged (make test-cut and make faultcov give the same figures).

======  ===========================  =====  =====  =======  =====
Memory  Instance                     Words  Width  Latency  Group
======  ===========================  =====  =====  =======  =====
0       u_cut.u_coef_ram.u_array     32     4      1        0
1       g_mem[1].u_mem               4096   32     2        1
2       g_mem[2].u_mem               48     16     2        2
3       g_mem[3].u_mem               100    9      1        3
======  ===========================  =====  =====  =======  =====

In every test the testbench checks the bus at each edge: at most one select
bit, the bus 0 with no select, never a write and a read together, a select only
in test mode, and every value a memory samples held for one clk_sys period
before its edge. Each session compares every selected edge of every memory,
falling-phase edges included, with the model's bus trace, and the results
(STATUS, FAIL_MAP, MBIST_STATUS0 to MBIST_STATUS2, FAULT and the fault_det
deadline) with the model's. The bound checker wtn_mbist_chk runs in every test.

===================  ==============================================================
Test                 Checks
===================  ==============================================================
mbist_clean_keyon    No false failure with fault-free memories: both backgrounds,
mbist_clean_slice    both latencies, all 16 PHASE values, LOS and TP_ENABLE, with
mbist_clean_los      the logic signatures the model's.
mbist_clean_tp
mbist_faults_keyon   Each fault kind found at its address with the model's
mbist_faults_slice   first-failure record, by KEYON and by one-slice sessions.
mbist_faults_junk    Coupling between cells of two segments found by KEYON and by
                     no one-slice session. mbist_faults_junk runs with random
                     functional writes between items.
mbist_address_keyon  An address-decoder fault on every address bit of every
mbist_address_big    memory, stuck at 0 and at 1, found by KEYON and by one-slice
mbist_address_slice  sessions.
mbist_march_keyon    MATS+ and March X against the model. MATS+ misses a falling
mbist_march_slice    transition fault that March X finds.
mbist_keyon_limit    KEYON of 32 slices at 256 x 150 with all four memories: CYCLES
                     and PREDICT equal and within the limit, every slice passes.
mbist_slice_limit    RUN_SLICE at 256 x 150 with all four memories, within the limit.
mbist_stop           CFG_MBIST.STOP_ON_FAIL ends a KEYON at the slice boundary with
                     the rewritten PREDICT, a failure in the last slice changes
                     nothing, and CFG_SESSION.STOP_ON_FAIL acts on its own.
mbist_logic_fail     A logic mismatch with memory BIST on: the diagnostic rerun
                     leaves the bus idle and keeps the memory results.
mbist_progress       MBIST_STATUS2 read back to back while two RUN_SLICE sessions,
                     one with PHASE 0x5, and a KEYON of two slices run. Every
                     read equals the model's word at its completion edge, which
                     includes the operations of that edge. COMPLETE may rise
                     from the end of the last item to the deadline of its last
                     compare, because the specification gives it no latency.
mbist_refusals       Memory BIST register writes from APB and the network refused
                     while a diagnostic session is pending or runs, and APB
                     writes refused while a network CLEAR or RUN_SLICE waits for
                     its answer, in one span of offsets. A network write around
                     an APB command is applied after the answer. The registers
                     keep their values and the next sessions match the model.
mbist_net_run        A KEYON RUN and two RUN_SLICE sessions configured, started
                     and read through the register network: MISR, STATUS,
                     FAIL_MAP, FAULT, MBIST_STATUS0 to MBIST_STATUS2, CYCLES and
                     PREDICT the model's.
mbist_reset_op       System resets of 5 and 1 cycles while an operation of a
                     rising-phase or a falling-phase memory is on the bus: the
                     bus 0 from edge e1 + 2, a CFG_MBIST write set up in the
                     first cycle after the reset completing at edge r + 2, reset
                     values, then a RUN_SLICE against the model.
===================  ==============================================================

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
capture_ate_masked    GROUP_MASK 0xF, which the ATE start does not check: the
                      start at K_MIN + 4 is accepted, COMP_STATUS.K_MIN is
                      that of T = 0, and the session of 12 patterns ends
                      normally with only full shift pulses at the tester
                      edges.
ate_end_abort         ABORT in the start-code wait, a mask load, a warm-up, a
                      shift and a capture window of a session with C = 4,
                      with clk_tst at 32 MHz, at 24 MHz, parked 24 cycles
                      before, and stopping 0 to 20 clk_sys cycles after the
                      ABORT. The exit from x0 = a + 2 or later is compared
                      edge by edge at the ports up to qreq_n and dom_rst_n
                      rising at E, with nine pulses of every dom_clk in reset
                      before isolation is released at most 24 cycles after
                      the ABORT write, ABORTED, ENDED, one quiesce.
ate_end_stop          The same sweep with STOP through COMP_CFG.
ate_end_wake,         QACTIVE with WAKE_ABORT, a tester reset (rst_tst_n low
ate_end_tst_reset,    for 6 clk_sys cycles) and a JTAG reset (trst_n low for
ate_end_jtag_reset    two tck cycles) in a shift and a capture window, with
                      clk_tst at 32 MHz and stopping 0 to 20 cycles after the
                      cause, with the checks of ate_end_abort. For the resets
                      a is the first clk_sys edge after the assertion.
ate_watchdog          clk_tst parked before the request, so the switch to
                      clk_tst never completes, and parked in a capture window,
                      so the switch back never completes: the ATE watchdog
                      ends the session 256 edges after edge 3 or after the
                      capture request, ERR = WATCHDOG, FAULT.INF, ABORTED.
ate_qactive           QACTIVE with WAKE_ABORT rising with the accept, in a
                      shift and in a capture window, and without WAKE_ABORT in
                      a shift: WAKE_SEEN and the normal end.
ate_trst_short        trst_n pulses of 1 ns, 5 ns and half a clk_sys period in
                      a shift, with tck running and static: the end through
                      the abort path within the limit, IDCODE selected.
ate_tst_short         rst_tst_n pulses of 1 ns, 5 ns and half a clk_sys period
                      in a shift, with clk_tst running and parked: the end
                      through the abort path within the limit.
ate_jtag_torn         trst_n 0 to 3 tck half periods after the edge that
                      takes an Update-DR of COMP_CFG with START and of a
                      RUN_SLICE through SIB0: one session or none, never two,
                      and segments capturing 0 afterwards.
ate_reset_first       A START and a STOP whose update is taken from 9 cycles
                      before to 18 after the end of a system reset: no
                      quiesce, no dropped update, REFUSED for every START,
                      also one taken in the reset, and a later START runs once. A
                      start code from the first tester edge after a system
                      reset is ignored. A start code, a STOP and a START in
                      the first cycles after a tester reset that ends a
                      session, and a capture request in the first cycles
                      after a JTAG reset: one end through the abort path, no
                      shift pulse after the tester reset, REFUSED only for
                      the START.
ate_sys_reset_20      rst_sys_n low for 20 clk_sys cycles in an ATE session of
                      C = 4, WARMUP = 2 and 6 patterns with trains of three
                      pulses and RESET_HOLD 5, in the start-code wait, a mask
                      load, a warm-up, a shift with clk_tst at 32 and at
                      24 MHz, a shift with clk_tst parked 24 cycles and one
                      cycle before, and between the first two pulses of a
                      capture train. qreq_n is high from the fall of rst_sys_n
                      and changes once, dom_se is low from edge e1 + 2, test
                      mode and bypass stay set up to r + 10, isolation and
                      hold up to r + 11 and dom_rst_n low up to r + 27.
                      dom_clk runs on clk_sys by the fourteenth edge with
                      clk_tst running, by the fourth or t + 8 with clk_tst
                      parked, and by the fourth in the capture window, and
                      every pulse is one whole high phase of clk_sys or
                      clk_tst. The device's qaccept_n is high from the first
                      edge, STATUS reads LOCKOUT and a RUN_SLICE is refused
                      until dom_rst_n rises, ate_so is 0 from the third
                      tester edge after e1 + 1 and a start code starts
                      nothing, and COMP_STATUS reads 0x1700 through the TAP. A
                      RUN_SLICE of slice 7 then matches the model, and an ATE
                      session of ate_basic unloads to the model's values.
ate_sys_reset_2       The sweep of ate_sys_reset_20 with rst_sys_n low for two
                      cycles, whose edges are counted on past its end.
ate_sys_reset_1       The same sweep with rst_sys_n low for one cycle.
ate_end_slice_host    ATE sessions of C = 4, WARMUP = 2 and 6 patterns ended by
                      ABORT, STOP and QACTIVE with WAKE_ABORT, each in a phase
                      drawn from the seed (start-code wait, mask load, warm-up,
                      shift or capture window) with clk_tst at 32 MHz or
                      parked 24 cycles before the cause, also drawn, and one
                      ended by ABORT with clk_tst parked in a shift. Each end
                      has the checks of ate_end_abort. After each, RUN_SLICE 7
                      of run_slice_7 matches the model's signature and
                      PREDICT, with CYCLES equal to PREDICT and PASS.
ate_end_slice_reset   The same for a tester reset and a JTAG reset, and a
                      system reset of 1, 2 or 20 cycles in one of the eight
                      phases of ate_sys_reset_20, both drawn from the seed,
                      with the checks, the RUN_SLICE and the ATE session of
                      that test.
keyon_ate_slice       A KEYON of keyon_2_pats_16 (two slices of 16 x 150)
                      with FAIL_MAP 0, PASS, PREDICT and the last signature
                      equal to the model, then an ATE session of ate_basic
                      whose ate_so equals the model on every care bit, then
                      RUN_SLICE 7 of run_slice_7 against the model.
ate_parked_slice      clk_tst parked in a shift of period 1 or 2, at a shift
                      drawn from the seed, of a session of C = 24, and left
                      parked. The session still runs 300 to 399 cycles later,
                      because no switch or capture is pending for the ATE
                      watchdog, and an ABORT then ends it with the checks of
                      ate_end_abort and no ERR. RUN_SLICE 7 of run_slice_7
                      with clk_tst still parked, and again 0 to 15 cycles
                      after clk_tst restarts, matches the model both times.
ate_parked_reset_<n>  Seeds 201 to 216 (n = 1 to 16), one random power-up state
                      each, with clk_tst stopped from power-up. The three
                      resets rise for 1 ps at time 0, so that their fall
                      reaches the asynchronously reset flops of the stopped
                      tester domain, which the simulator resets only on an
                      event. Three ATE sessions are requested with clk_tst
                      parked: after the power-up reset, after a tester reset of
                      4 to 23 cycles whose update comes 8 to 27 cycles later
                      (in the idle block or ending a session parked in a shift,
                      from the seed), and after a system reset of 1 to 20
                      cycles and its lockout. The cases are ate_parked_reset
                      (every register at its reset value), ate_parked_stagger,
                      ate_parked_tp and ate_parked_long, all with WARMUP 1, K
                      at K_MIN and 2 patterns, and with a chain length of 4
                      apart from ate_parked_long, whose length of 150 leaves
                      the unload free of X. clk_tst starts 40 or 6 cycles
                      before the update, or 0 to 120 cycles after the device
                      sees qreq_n low, and in some sessions parks again after 2
                      to 9 tester edges for 20 to 49 cycles. ENTERED is read
                      with RUNNING, OVERRUN, ENDED and REQUESTED clear and
                      STATUS in PHASE ATE, ate_so is 0 from the first tester
                      edge after the start up to the start code, which is
                      sampled at the fifth to eleventh tester edge after that
                      read, and RUNNING follows. ate_so equals the model on
                      every care bit, the shift pulses follow the framing
                      table, and the session ends normally as in
                      ate_session_basic, with RUNNING kept and no OVERRUN.
ate_parked_sys_shift  A system reset of 1 to 20 cycles with clk_tst parked in a
                      shift of a session, then after the lockout a request
                      with clk_tst started at each of the ten points of
                      ate_parked_reset_<n>, with the same checks.
ate_parked_end_abort  An ABORT with clk_tst parked in a shift of period 1,
                      with the checks of ate_end_abort, so that the ended
                      event finds clk_tst parked. A new request follows with
                      clk_tst still parked, started at each of the ten
                      points, with the checks of ate_parked_reset_<n>.
ate_parked_end_stop   The same with STOP through COMP_CFG.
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
net_reset_first       The tck edge that leaves Update-DR of a CFG_QTIMEOUT
                      write through SIB0, placed in steps of 2 clk_sys cycles
                      from edge a + 5 to edge r + 24 of system resets of 32
                      and 33 cycles, where a is the first edge that samples
                      rst_sys_n low. An update whose busy sample, two tck
                      edges before it, comes after edge a + 3 and before edge
                      r + 7 is dropped: the register keeps its reset value and
                      the next capture loads ERR. One whose sample comes after
                      edge r + 7 is applied without ERR. Earlier ones may go
                      either way, and the register then holds its reset value
                      or the whole word, as ERR says. The capture after clears
                      ERR and reads the register as APB does, and a later
                      network write is applied.
====================  =========================================================

Constrained-random tests
------------------------

dv/model/gen_random_case.py draws one session from a seed and writes its case
folder with the model's expectations, and the testbench reads it. The LBIST draw
covers RUN in SLICE mode, RUN in KEYON mode with 1 to 4 slices and RUN_SLICE in
either mode, CHAIN_LEN 1 to 150, PATS in steps of 16, the capture trains, group
mask and stagger, STOP_ON_FAIL, RESET_HOLD 1 to 255, the Q-Channel retries and
wait, CFG_QTIMEOUT, the OTP base, retries, PREADY_TIMEOUT and wait states,
CFG_DIAG, IRQ_EN, the device's answer delays, and up to 40 masked chains in each
seed record besides the X chains. A configuration that RUN would refuse is drawn
again. The first session of a seed stays under 24,000 cycles, and below 150
shifts a seed simulates at most 64 patterns in the model, which then steps one
pattern at a time.

Every LBIST seed has at most one disturbance, number n mod 17 of the table
below for seed n, so that any 17 seeds in a row have each of them once. The
defect seeds 9, 43, 77 and so on always have diagnosis enabled, the others in
about 40 percent of the draws. The four diagnostic disturbances draw a defect
with diagnosis and with the defect's capture group and chain unmasked, and a
draw in which the model fails no slice is made again, up to six times. Below 150
shifts they simulate at most 32 patterns in the model. The outcome of a
disturbance is computed by the generator from the model's undisturbed session
and the abort table, Q-Channel, OTP record, diagnosis and reset rules. An abort
or a wake abort gets one expected outcome for every abort edge from 3 before to
12 after the planned one, and the test looks up the edge it measured. An early
abort gets one outcome for each edge 0 to 14 of an accepted request, of which 0
and 1 cancel it, and one for a session that never reaches edge 0, and the test
takes the one the Q-Channel device saw.

The random_los seeds draw the same way from a stream of their own, with LAUNCH
set and STAGGER clear, and take the disturbances in another order (abort,
diag_abort, early_abort, pready_hold, exit_timeout, wake_abort, reset and
diag_wake for seeds 1 to 8). Each edge disturbance is aimed so that its x0 falls
at an offset from -2 to +4 of a drawn window's launch edge a, except one draw in
eight, which is drawn as for random_lbist. Every fourth seed first tries its
command with STAGGER set as well and checks PSLVERR, ERR = CFG,
IRQ_STATUS.ERR, STATUS.READY and that no request and no OTP read follow. The
random_lbist and random_ate cases are the same as before LAUNCH was added.

The random_tp seeds (gen_random_case.py --tp) set TP_ENABLE with random
control-point enables and observation masks per slice, rotate through LOC, LOS
and PHASE, and aim their disturbances at slice loads and at the observation
sample edges. They check DIAG_OBS where the case has a diagnosis. The other
families give the same cases as before.

=========================  ==========================================================
Disturbance                Stimulus
=========================  ==========================================================
none                       The session as drawn.
abort                      An ABORT write planned to complete at a random edge from
                           edge 3 to edge E + 7.
wake_abort                 QACTIVE raised at a random edge with WAKE_ABORT set.
wake_seen                  QACTIVE raised during the slices with WAKE_ABORT clear.
deny                       1 to RETRIES + 2 denials before the accept.
otp_retry                  PSLVERR or a corrupt word on 1 to RETRIES reads of a random
                           word of one slice's seed or final record.
otp_fatal                  A bad CRC or a zero seed in one slice's record set.
reset                      A system reset at a random edge of the session, then the
                           session again.
locked                     A write to a CFG register or ATE_MASK while BUSY.
defect                     The stuck-at or slow-to-rise testbench defect, from edge 3
                           to x0 of each session.
early_abort                An ABORT in the fetch, in the quiesce before the device
                           answers (which then accepts or denies), in the denial
                           wait, or completing from 4 edges before to 2 after edge 0.
pready_hold                otp_pready held low on one word of one slice's record set
                           until the session has ended.
exit_timeout               CFG_QTIMEOUT of 64 to 399 cycles, and the device's exit
                           answer held back until 12 to 67 cycles after it has passed.
diag_abort                 An ABORT in the diagnostic session.
diag_wake                  QACTIVE raised in the diagnostic session with WAKE_ABORT
                           set.
diag_otp                   One word of an interval record of the diagnostic session
                           bad on every attempt (PSLVERR or a corrupt word), or its
                           otp_pready held.
diag_reset                 A system reset in the diagnostic session or, in one draw
                           of five, while it is scheduled.
=========================  ==========================================================

=================  ==============================================================
Test               Checks
=================  ==============================================================
random_lbist_<n>   PREDICT at the command against the model. At the end PREDICT,
                   CYCLES and the port count equal the expected length, the
                   timeline and capture windows edge by edge, isolation released
                   within 24 cycles of an abort, irq at edge E, STATUS in the
                   held release and after it, FAIL_MAP, ERR, FAULT and the fault
                   lines, fault_det within 8 cycles of the first failing
                   slice's last shift, IRQ_STATUS and irq, and the MISR against
                   the last slice's model signature when every slice ran. A
                   refused write changes nothing, and a retried word is read
                   once more than it failed. After a system reset, the release
                   edges, STATUS and the cleared registers. A failing slice
                   with diagnosis enabled is followed into its diagnostic
                   session: PREDICT, CYCLES, timeline, DIAG, IRQ_STATUS and all
                   capture buffer rows against the model. An early abort that
                   cancels the request ends with CYCLES = 2 and no domain output
                   changed, and one before any accept ends with PREDICT and
                   CYCLES 0 and no request after the ABORT, both with DONE and
                   ABORTED. A held OTP transfer leaves OTP_OPEN without READY
                   after the session, a RUN refused without a change of ERR, and
                   READY once the transfer is released. An exit timeout leaves
                   ERR clear 6 cycles before CFG_QTIMEOUT has passed since E,
                   and 8 cycles after it QTIMEOUT, FAULT.INF, fault_inf and
                   IRQ_STATUS.ERR are set with BUSY in PHASE RELEASE. PASS is
                   not judged after an exit timeout. A disturbed diagnostic
                   session is checked for PREDICT, CYCLES, the timeline,
                   isolation within 24 cycles of an abort, STATUS, DIAG, ERR,
                   IRQ_STATUS, FAULT and every buffer row against the model,
                   with DIAG.VALID only when the failing interval's last shift
                   comes before x0. A system reset in or before it is followed
                   by the reset checks, no quiesce and no OTP read for 1,000
                   cycles, and a buffer that reads 0.
random_ate_<n>     One session of gen_ate_case.py with a random CFG_CAPTURE,
                   CHAIN_LEN, WARMUP, K from K_MIN to K_MIN + 16, 2 to 6
                   patterns, pattern mask words of every mode, a random static
                   ATE_MASK and random cubes, with clk_tst between 24 and
                   32 MHz. Seed n takes end cause n mod 7. Cause 0 parks
                   clk_tst once at a random stream line and runs the session to
                   its end, checked as in ate_session_basic. The others are
                   ABORT, STOP, QACTIVE with WAKE_ABORT, a tester reset, a JTAG
                   reset or a system reset in the start-code wait, a mask load,
                   a warm-up, a shift or a capture window, at least 16 stream
                   lines before the last shift of the final period, with
                   clk_tst running, parked 24 clk_sys cycles before the cause
                   or stopping 0 to 20 cycles after it. ate_so is compared on
                   every care bit up to the cause. An end through the abort
                   path is checked for the exit timeline from x0, x0 from a + 2
                   (and at most a + 12 for ABORT and QACTIVE), isolation
                   released within 24 cycles of a, STATUS, COMP_STATUS with the
                   model's K_MIN, ERR, FAULT, CYCLES against the port count and
                   no quiesce in the 600 cycles after, and a tester reset also
                   for ate_so 0 from its third tester edge. A system reset is
                   checked edge by edge against the Resets section, then for
                   the release edges, STATUS, COMP_STATUS, the cleared
                   registers, CFG_CAPTURE and ATE_MASK at their reset values,
                   and no quiesce. The whole session then runs again and is
                   checked as in ate_session_basic.
=================  ==============================================================

make test-top runs seeds 1 to 20 of random_lbist and 1 to 8 of random_ate,
random_los, random_phase and random_tp. make test-top-random SEEDS=n
ATE_SEEDS=m LOS_SEEDS=k PHASE_SEEDS=j TP_SEEDS=i runs seeds 1 to n, m, k, j and
i.

Cover points
------------

The suites above drive these cases, and the tests named with them check the
results. Each case is also a cover statement in rtl/chk/wtn_cover.sv, which
is bound into wtn_top, so make coverage reports whether the top-level suite
reached it (see Coverage).

* Abort in each phase, and between the launch and capture pulses (abort_phases,
  abort_capture, unit seq abort_phases).
* A LOS window, an abort between the launch and the capture, an exit in a LOS
  window and both LAUNCH refusals (los_abort, los_refused, los_switch; unit seq
  los_abort_edges, los_refuse, los_ate_refuse).
* Capture trains of 1 to 4 pulses, every group mask, together and staggered
  (capture_trains, capture_ate_masked for GROUP_MASK 0xF, unit occ
  capture_sweep).
* A record retried, failed after the retries and timed out, each during the
  prefetch (otp_retry, otp_fatal, otp_pready, unit gold).
* Denial then accept, and denial after every retry (qch_deny_retry,
  qch_deny_all).
* CHAIN_LEN 1 and 150, PATS 16 and 1024, SLICES 1 and 32 (chain_len,
  pats_slices).
* System reset in mid-session, in mid-handshake and with a RUN in the first
  cycle after it (reset_session, reset_handshake, unit seq reset).
* The tester clock parked in mid-shift for longer than the 16 cycles of the
  stopped-clock detector and restarted, with a shift pulse at the tester edges
  before and after the park (ate_clock_stop, unit occ tester_park).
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
Line points of rtl/    at least 90%    92.9%       make coverage
Branch points of rtl/  at least 90%    98.4%       make coverage
Cover statements       every one hit   55 of 55    make coverage
=====================  ==============  ==========  ===============

Each line of dv/coverage/exclusions.txt names a file, the text of a source
line and the reason, and drops every point that starts on a matching line. An
exclusion without a reason or without a matching line fails the check, as
does missing or unreadable coverage data. A miss listed in dv/known_issues.txt
as "coverage <check>" is reported as known and does not fail the run. No
point is excluded at present: the asynchronous-reset branches are reached by
the tests, and the IHP macro branch of wtn_ram_1p is compiled only in the
wtn_diag unit bench, where the tests reach it.

capture_trains reaches the capture trains of 1 to 4 pulses and the group
masks 0 to 14. GROUP_MASK 0xF is refused by RUN, and capture_ate_masked
reaches it in an ATE session, whose start request does not check CFG_CAPTURE.
The line points that are not hit are mostly the case items of the register read
mux in wtn_acc_regs and of the segment decode in wtn_net. Both are functions
that return from inside a case statement, and Verilator counts none of their
items, not even the ID register that regs_reset reads and checks. This
appears to be a limitation of the tool rather than a gap in the tests, but it
has not been confirmed on a smaller design, so the points stay counted.

The cover statements observe the design at the top level only, so cases that
only the unit benches drive are not counted. The tester clock parked in
mid-shift counts where ate_clock_stop parks it between two shift pulses.
Toggle coverage is not collected.

ATE encoding
------------

ATE decompression runs on the LBIST generator. The PRPG's LFSR and its scan-in
register are cleared on each mask-load edge of a pattern. Counting the warm-up
and shift cycles from t = 0 with S(0) = 0, the edge of cycle t sets S(t + 1) to
step(S(t)) with ate_si[k] of that cycle XORed into stage 8k, and loads the
scan-in register through the PRPG phase shifter from S(t), the state before the
step. Shift j therefore puts PS_i(S(WARMUP + j)) into chain i, where PS_i is the
XOR of the three stages of row i of the PRPG phase-shifter table. The ate_si
bits of the last shift cycle reach no chain of the pattern. With no ate_si after
the warm-up the shifts load the LBIST scan-in stream of seed S(WARMUP), and the
model checks this against its LBIST stream.

The seed solver of the reference model encodes a test cube when the care bits
form a consistent linear system over the 8 x (WARMUP + C) ate_si bits of its
pattern, and every solution is checked by simulating the generator forward.
The cubes have a care count drawn uniformly from 1 to 360 (1.5% of the 24,000
cells), on distinct uniformly drawn cells with random values. The requirement's
target is that at least 98% of them encode.

=====  ======  ======  =======  ============  ===================
C      WARMUP  Cubes   Encoded  Target        Measured by
=====  ======  ======  =======  ============  ===================
150    8       1,000   100.0%   at least 98%  make test-ate-model
150    7       1,000   100.0%   none          make test-ate-model
150    4       1,000   87.1%    none          make test-ate-model
=====  ======  ======  =======  ============  ===================

The figure at WARMUP = 8 is the one that counts. A bit injected at stage 8k
moves up one stage a cycle, so from the eighth cycle on every stage depends on
the channel bits, and the first shift, which sees S(WARMUP), can take any
generator state. Below that some states cannot be reached at the first shifts.
At WARMUP = 7 they did not hurt this set of cubes. At WARMUP = 4 stages 8k + 4
to 8k + 7 are still 0 at the first shift, so a chain whose three stages all lie
there cannot take a 1 at shift 0, and cubes that need one fail.

The model cases ate_basic, ate_stagger, ate_short and ate_observe are written by
dv/model/gen_ate_case.py from encoded cubes. With C = 8 the chain tails start
unknown and stay unknown through the captures of the core under test, so in
ate_short only the channels whose chains are all masked carry known values.

Formal
------

make formal runs the SymbiYosys proofs of dv/formal with abc pdr, where a
proof has several assertions on their OR (abc orpos), and the mask and
capture-train proofs by k-induction with smtbmc and yices at depths 8 and 12,
closed by lemma assertions that tie the two MISR copies together and the train
counters to the harness' reference. Every result is unbounded except
wtn_fv_seq_abort, a bounded model check to 80 edges. Each proof reads one unit and a formal wrapper with
read_slang. The clocks are free inputs under multiclock on, and a clock is
assumed to change at least every so many solver steps, which sets the clock
ratios below. Both sides are reset together at power-up, and afterwards every
reset is free within the rule given for it. A proof that fails, ends in an
error or is stopped by its limit counts as failed. The limit is 1,200 s of CPU
time for each process of the proof, solvers included, with a wall-clock
backstop of 3 hours, so a loaded machine does not stop a proof that a quiet one
finishes. The target runs
four proofs at a time and prints 'N passed, N failed'. Only a counterexample of a
proof listed in dv/known_issues.txt is reported as a known failure.

Steps are solver steps, in which any clock can change. A clock that changes at
least once every n steps has a period of at most 2n steps. The handshake proofs
track every word accepted after the source's power-up reset, also one accepted
while the destination is still in its reset.

=====================  ====================================  =================================  ==========
Proof                  Properties                            Environment                        Result
=====================  ====================================  =================================  ==========
wtn_fv_sync_handshake  No word delivered twice or without    dst_clk 1 to 7 times faster than   proved
async_reset            an accept, every word delivered       src_clk, source reset
                       equal to the word accepted, a word    asynchronous and of any length,
                       owed delivered within 100 steps of    destination reset free.
                       its accept or the last reset. A
                       source reset makes the word in
                       flight optional, never torn.
wtn_fv_sync_handshake  As above.                             dst_clk 1 to 4 times slower,       proved
sync_reset                                                   synchronous source reset held for
                                                             at least 4 source edges.
wtn_fv_sync_handshake  As above.                             As above, source reset of any      proved
short_reset_slow_dst                                         length down to 1 edge.
wtn_fv_sync_handshake  As above.                             dst_clk 1 to 4 times slower,       proved
async_reset_slow_dst                                         source reset asynchronous and of
                                                             any length.
wtn_fv_sync_handshake  Cover: a word accepted after the      As async_reset_slow_dst, 60 steps  reached
cover_dst_reset        destination has been in reset for 8
                       source edges is delivered after that
                       reset.
wtn_fv_sync_handshake  As async_reset, with the              dst_clk 1 to 4 times slower,       proved
stopped_dst            destination's flops at any power-up   stopped for any time while its
                       value and its power-up reset sampled  reset is asserted. Synchronous
                       at one edge.                          source reset of any length,
                                                             rising only within a destination
                                                             reset. src_in_reset_dst low, as
                                                             in the status and answer copies.
wtn_fv_sync_handshake  Cover: a word delivered after a       As stopped_dst, 60 steps           reached
cover_stopped_dst      destination reset through which
                       dst_clk stopped for 8 source edges,
                       and the cover of cover_dst_reset.
wtn_fv_clk_mux fast    The two gate latches never hold an    clk_sys half period 2 steps,       proved
                       open enable together, no output       clk_tst half period 4 steps
                       phase is shorter than a clk_sys half  (32 MHz) or parked low. Tester
                       period, no high phase is longer than  reset free.
                       the longest clk_tst half period, and
                       with both resets held from power-up
                       clk_sys owns the output from the
                       fifth edge.
wtn_fv_clk_mux slow    As above.                             clk_tst half period 4 to 6 steps   proved
                                                             (32 to 21.3 MHz) or parked low,
                                                             tester reset only at power-up.
wtn_fv_clk_mux         As above.                             As above, tester reset free.       proved
tester_reset_slow
wtn_fv_sync_pulse      No pulse without an event             Clock periods within 3:1 of each   proved
                       outstanding, so no reset of either    other, dst_clk also parked low
                       side reads as one. Every event sent   for any time. Resets of either
                       outside a reset delivered by the      side at any edge, a source reset
                       sixth destination edge and never      at least three destination edges
                       masked. Every flop equal to that of   after the last event. Events
                       a second copy from another start      spaced by two destination edges,
                       from the third destination edge       and by four after the first
                       after the second source edge of the   source edge out of a source
                       power-up reset.                       reset.
wtn_fv_sync_pulse      Cover: events sent during the         As above, 60 steps.                reached
cover                  source-reset hold and in the first
                       destination cycle after a
                       destination reset delivered, and a
                       masked event.
wtn_fv_rst_sync        From any start state, rst is high in  wtn_rst_sync with CATCH_PULSES     proved
                       every step with rst_n_in low and up   and ASSERT_AT_ONCE set and STAGES
                       to the fourth rising edge after       2. clk and rst_n_in free in every
                       rst_n_in rises, low from that edge    step, so the clock may stop for
                       on, and falls only in the step of a   any time. An edge in the step
                       rising edge. After a pulse of any     that releases rst_n_in is not
                       length since the last edge, rst is    counted.
                       high in the step before the next
                       edge and in the step of that edge
                       (a_pulse_taken).
wtn_fv_rst_sync        Cover: rst high and rst low in the    As above, 24 steps.                reached
cover                  first step with rst_n_in high, a
                       release, and pulses that end before
                       the next edge, one of them with the
                       clock stopped for 15 steps.
wtn_fv_tap             State equal to a reference 1149.1     tck free, trst_n asserted at       proved
                       controller from the testbench         power-up and free afterwards.
                       package, tap_reset in
                       Test-Logic-Reset only, tdo_en only
                       in Shift-IR and Shift-DR, the
                       network strobes, and trst_n low
                       forcing Test-Logic-Reset at once.
wtn_fv_occ train       Every capture train gives each        One clk_sys, with the dom_clk      proved
                       unmasked group its PULSES count, in   gates and the mux replaced by
                       the cycles t >= T - n_g when the      stand-ins that pass each enable
                       groups pulse together and in the      to the next edge. Any valid
                       order 0 to 3 when staggered, a        CFG_CAPTURE, held. A capture only
                       masked group none, and no pulse       with no train busy, no shift or
                       after a stop strobe. With LAUNCH      functional clock during a train,
                       set, every unmasked group pulses      reset free. PULSES and STAGGER
                       exactly once, at the edge after the   free with LAUNCH set.
                       capture strobe is taken, masked
                       groups not at all, the train is no
                       longer busy one edge later, and no
                       pulse follows a stop (a_los_capture,
                       a_los_single, a_los_done,
                       a_los_stop).
wtn_fv_occ switch      Every dom_clk level lasts at least    clk_sys half period 2 steps,       proved
                       one clk_sys half period, also at a    clk_tst half period 4 or 5 steps
                       switch between the two clocks.        (32 to 24 MHz) or parked low.
                                                             Source select, tester pulses and
                                                             system reset free, tester reset
                                                             at power-up only.
wtn_fv_occ             As above.                             As above, tester reset free.       proved
switch_tester_reset
wtn_fv_occ phase       The rising and falling gates of a     clk_sys half period 2 steps.       proved
                       group never both hold 1, at least     PHASE may change at any clk_sys
                       one whole clk_sys period low lies     edge. Stop, func, shift, capture,
                       between a pulse of one gate and a     the tester select and the system
                       pulse of the other (a_gates_apart,    reset free.
                       a_fall_after_rise,
                       a_rise_after_fall), and every level
                       lasts at least a half period.
wtn_fv_qch prove       qreq_n never rises before an answer   wtn_qch with wtn_xctl. A           proved
                       was seen at the port and never falls  Q-Channel device that is reset
                       while qaccept_n is low or qdeny is    with rst_sys_n, which is held low
                       high. Isolation and hold are set one  for at least 4 edges. Free
                       edge before test mode and bypass and  request, cancel and exit strobes.
                       cleared one edge after, only while    QTIMEOUT up to 6, RETRY_WAIT up
                       dom_rst_n is asserted. dom_rst_n and  to 3, RESET_HOLD 1 to 4, held.
                       qreq_n rise only with isolation
                       released, and a cancelled request
                       never isolates the domain.
wtn_fv_seq_abort bmc   An APB ABORT releases isolation no    wtn_seq, wtn_qch and wtn_xctl in   proved to
                       later than 13 edges after its write   LBIST sessions. CHAIN_LEN 1 or 2,  80 edges
                       completes (limit 24).                 PATS 16, up to 2 slices, the       (bounded)
                                                             Q-Channel device above. OTP,
                                                             MISR, clock and diagnosis answers
                                                             free. CFG_CAPTURE free, LAUNCH
                                                             included: covers c_abort_los and
                                                             c_abort_los_launch (an abort
                                                             between launch and capture) are
                                                             reached at steps 48 and 49.
wtn_fv_mask            Two wtn_misr copies behind one        Mask loads, unload and boundary    proved
                       wtn_xctl, whose dom_so differ only    strobes and reset free. Both clk
                       on chains the current chain mask      edges, every input but the
                       excludes, have equal compactor        scan-out words changes only at a
                       output, capture-buffer feed,          rising edge, PHASE free.
                       signature and compare results.
wtn_fv_prpg prove      A clk_sys edge changes the state or   wtn_prpg alone. A step is one      proved
                       the scan-in register only under rst,  edge that reaches the generator,
                       or under load or shift with           whose kind is free, with sys_open
                       ate_session and tst_open low          set at a clk_sys edge and
                       (a_sys_edge_lbist_only), and a        tst_open at a clk_tst edge. Both
                       clk_tst edge only under ate_clear or  sides' controls, both enables,
                       ate_step with ate_session high and    ate_session and the initial
                       sys_open low (a_tst_edge_ate_only).   state free.
                       Every clk_sys edge makes the move of
                       a reference that reads the LBIST
                       controls alone, so a stale tester
                       step never moves the generator
                       (a_stale_ate_held), and every
                       clk_tst edge that of a reference
                       that reads the tester controls alone
                       (a_stale_lbist_held). Without the
                       LBIST or the tester move enabled
                       nothing changes
                       (a_no_move_unopened).
wtn_fv_prpg cover      Cover: a reset, load, shift, clear    As above, 4 steps.                 reached
                       and step that each change the
                       generator, a stale step held, a
                       stale step beside a shift, and a
                       step beside a stale shift.
=====================  ====================================  =================================  ==========

Every property also runs in Verilator as concurrent SVA in the unit's bound
checker: a_delivered_word, a_delivered_once and a_request_taken in
wtn_sync_chk (make test-unit-sync), a_pulse_has_source, a_pulse_not_lost and
a_pulse_known in wtn_sync_pulse_chk (make test-unit-sync, test-unit-ate and the
top-level tests; a_pulse_known can fail only in a four-valued simulator), a_latches_exclusive_sys, a_latches_exclusive_tst and
a_returns_to_sys in wtn_occ_chk (make test-unit-occ), a_state_next,
a_tdo_en_shift and a_trst_clears in wtn_tap_chk (make test-unit-tap), and the
five generator properties under their formal names in wtn_prpg_chk (make
test-unit-misr and the top-level tests). The
simulation twins bound time in cycles of one clock rather than in solver
steps, and the pulse twin works at its ports, so it cannot tell a pulse from
an event lost at a reset that it replaces. A simulation does not know which
clock an edge of the generator came from, so the generator twins take an edge
with sys_open set as a clk_sys edge and one with tst_open set as a clk_tst
edge. Both enables may be set at one edge, which the proof allows too. These
twins are not disabled by rst, and they take rst only with tst_open low, as
a_no_move_unopened does.

The proofs wtn_fv_occ train, wtn_fv_qch and wtn_fv_seq_abort have
one clock, so a step there is one clk_sys edge. In wtn_fv_prpg a step is one
edge of the generator's clock, the mux output, and a free input gives its
kind. The generator starts from any state, so every state is reachable and each
property, which relates one edge to the next, closes by induction at the first
frame without an abstraction of the state. wtn_fv_occ train replaces the
gates and the mux by stand-ins in dv/formal/wtn_fv_occ_gate.sv, so dom_clk
holds the enables that the next clk_sys edge pulses, and the switch tasks check
the real gates and mux without the train model. The train proof is unbounded: the
induction closes at depth 12 with lemmas that equate the train counters of
wtn_occ with those of the harness' reference train.
The abort proof starts from the power-up reset, whose lockout lasts about 30
edges, so every ABORT that completes by edge 66 is followed to its isolation
release within the 80 edges. Such an ABORT is reached in every phase but
SLICE_END, which needs a whole slice of 97 edges or more, and ATE, which is
excluded. The cover tasks wtn_fv_seq_abort:cover and wtn_fv_qch:cover, which
make formal does not run, show an ABORT in each of these phases and a
Q-Channel denial, exit and second entry. The mask proof takes any chain mask
through the mask load of wtn_xctl.

These proofs have twins in their own bound checkers: a_train_pulse,
a_high_length, a_low_length and a_level_length in wtn_occ_inv_chk, the Q-Channel and order
properties under their formal names in wtn_qch_inv_chk, a_abort_figure and
a_abort_limit in wtn_seq_inv_chk, and a_feed_masked and a_step_from_feed in
wtn_mask_inv_chk. The occ twin counts the rising edges of each dom_clk and
reads them at the falling clk_sys edge, and it measures the level lengths in
simulated time against the measured clk_sys period. The abort twin checks APB
ABORT writes outside ATE sessions. One simulation cannot compare two copies of
the MISR, so the mask twin checks that the capture-buffer feed holds no bit of
a chain masked at its unload and that every signature step is the compactor
table applied to that feed. The twins were run in the top-level tests
run_slice, abort_phases and abort_capture.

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
wtn_fv_sync_handshake  busy forced to 1 in a destination reset     c_delivered_after_dst_reset
                       (the earlier design)                        not reached
wtn_fv_sync_pulse      output not masked by the synchronized       a_pulse_has_source
                       source reset
wtn_fv_sync_pulse      catch flop without its asynchronous set     a_state_known
wtn_fv_sync_pulse      synchronizer not reset                      a_state_known
wtn_fv_tap             Exit2-DR with tms 0 goes to Pause-DR        a_state_table
wtn_fv_occ train       together trains start at train cycle 0      a_train_pulse
wtn_fv_occ train       masked groups kept on                       a_train_pulse
wtn_fv_occ train       stop strobe ignored by the group enables    a_train_pulse
wtn_fv_occ train       stagger offset counts masked groups         a_train_pulse
wtn_fv_occ train       LOS train end 0                             a_train_pulse, a_los_capture
wtn_fv_occ phase       falling enable without the interlock        a_fall_after_rise
wtn_fv_occ phase       falling enable while the mux is switched    a_gates_apart
wtn_fv_mask            falling samples bypassing the chain mask    fails at step 7
wtn_fv_occ train       LOS branch never taken                      a_train_pulse, a_los_capture
wtn_fv_occ train       LOS train length from the LOC train_length  a_los_done
wtn_fv_occ switch      clk_sys gate kept open while on clk_tst     a_level_length
wtn_fv_qch             test mode set with isolation on entry       a_test_after_iso
wtn_fv_qch             isolation released with test mode           a_iso_release_after_test
wtn_fv_qch             qreq_n raised at the entry timeout          a_no_rise_unanswered
wtn_fv_qch             domain reset released one step early        a_iso_release_in_reset
wtn_fv_qch             entry after a cancel                        a_qreq_rise_released
wtn_fv_seq_abort       isolation released two edges after test     a_abort_figure
wtn_fv_seq_abort       abort not taken in a capture window         a_abort_figure
wtn_fv_mask            dom_so taken without the chain mask         a_compactor_equal
wtn_fv_mask            chain mask shifted by one chain             a_compactor_equal
wtn_fv_prpg            tst_side without ~sys_open                  a_tst_edge_ate_only,
                                                                   a_stale_lbist_held,
                                                                   a_no_move_unopened
wtn_fv_prpg            ate_on without ate_session                  As above.
wtn_fv_prpg            lbist_on without ~ate_session               a_sys_edge_lbist_only,
                                                                   a_stale_ate_held,
                                                                   a_no_move_unopened
wtn_fv_prpg            sys_side without ~tst_open                  a_tst_edge_ate_only,
                                                                   a_stale_lbist_held,
                                                                   a_no_move_unopened
wtn_fv_prpg            reset_now without sys_side                  As above.
wtn_fv_prpg            inject without step_now                     a_stale_ate_held
wtn_fv_rst_sync        ASSERT_AT_ONCE 0, the output of the         a_high_in_reset,
                       earlier design                              a_held_to_fourth_edge
wtn_fv_rst_sync        output from the first catch flop            a_held_to_fourth_edge,
                                                                   a_pulse_taken
wtn_fv_rst_sync        catch flops without their asynchronous set  a_high_in_reset,
                                                                   a_held_to_fourth_edge
wtn_fv_rst_sync        first stage fed from the first catch flop   a_held_to_fourth_edge
wtn_fv_rst_sync        catch flops never cleared                   a_released_at_fourth_edge
wtn_fv_rst_sync        ~rst_n_in in place of the catch flop at     a_held_to_fourth_edge,
                       the output                                  a_pulse_taken
=====================  ==========================================  ========================

The wtn_fv_rst_sync bugs were applied to copies of wtn_rst_sync, the first by
setting ASSERT_AT_ONCE to 0 on a copy of the proof. With a_held_to_fourth_edge
and a_pulse_taken taken out of a copy of the harness, the last bug failed
a_falls_on_edge as well. In that proof a rising edge in the step that releases
rst_n_in is not counted among the four, because the model of the asynchronous
set still takes the set at that edge, as a flop with a removal violation may.

After the move of the mask and train proofs to k-induction and of the
multi-assertion proofs to abc orpos, five of these bugs were applied again to
copies. The stagger offset failed a_train_pulse, the LOS train length from the
LOC train_length failed a_count_equal (a train lemma), the falling enable
without the interlock failed a_gates_apart, and dom_so taken without the chain
mask failed a_compactor_equal. The ignored stop strobe was run at depth 4 only,
where the proof ended undecided, which make formal counts as a failure.

Three deliberate test bugs in the clock path were not caught by
a_level_length: the group gate latch replaced by an AND, the group enables no
longer masked by their own side of the mux, and QUIET_EDGES of 1. A solver step
is the finest time in the proof, and an enable that changes at a clk_sys edge
changes in the same step as the clock, so a glitch shorter than a step cannot
be seen. At clk_tst periods of 2 to 2.67 clk_sys periods QUIET_EDGES of 1 did
not shorten a level, and wtn_fv_clk_mux catches it as overlapping gates. A
toggle of wtn_sync_pulse cleared in the same source edge as the catch was not
caught by wtn_fv_sync_pulse, because the proof has no metastability, so the
one-cycle lead of the catch is argued, not proved.

Mutants
-------

dv/mutants/mutants.tsv lists one-line RTL mutants, deliberate test bugs that
make mutants applies only to a copy of rtl/, each with the test that must catch
it. Every RTL file of more than 40 lines has at least three rows. The first 30
were drawn with shuf from each unit, half of them in control logic, and the
later ones with shuf from each file, on lines that decide control flow, counts,
compares, resets or clock enables (scripts/mutants.py fill). The fault comes
from a fixed operator list in scripts/mutants.py. The interfaces (rtl/\*_if.sv)
hold declarations only and have no rows. Each row names the shortest test that
kills it, a single test of a unit bench where one reaches the line
(unit-<bench>:<test>) and a top-level test otherwise. A failing test, checker
or cycle watchdog kills a row, but a build error or a wall-clock time-out does
not. A row that no test can kill names a tool proof instead, and a row that no
tool decides is waived with its reason in the table. At most two rows of the
table may be waived, and make mutants fails with more. A row leaves the table
only when its mutant does not build under lint or no line of the RTL does its
job any more.

=====================  =====================================================
Test column            Proof
=====================  =====================================================
eqy:<module>           eqy, the mutated module against the original
equiv:<module>         Yosys on both modules flattened, nets paired by name,
                       identical cells merged by equiv_struct and the rest
                       proved by equiv_simple and equiv_induct, which is
                       equivalence from every pair of equal states
pdr:<module>           SymbiYosys on a miter of both modules started in
                       reset, with two engines side by side, abc scorr and
                       abc &scorr, each followed by pdr
pdr-macros:<module>    as pdr, with WTN_IHP_MACROS defined and the kit's
                       functional model of RM_IHPSG13_1P_256x64 read beside
                       the RTL, as synthesis reads the design
formal:<proof>         the SymbiYosys proof <proof> of dv/formal, its
                       default tasks or <proof>:<task>, on the mutated copy
                       of rtl/
=====================  =====================================================

scripts/mutants.py writes every proof file from the row itself, and the
original side is a copy of rtl/ taken together with the mutated one. In a pdr
proof the wrapper holds every input whose name contains rst or reset asserted
(low where the name ends in _n) until every clock input, found by its name
(clk, tck, clk_sys, a_clk and the like), has risen once from low, and from then
on asserts that the outputs of the two copies agree. With more than one clock,
or a flop on the falling edge, the proof runs with multiclock on. A flop without a reset starts at zero in
both copies, and an x of the RTL reads as zero in both. In a trial run an x
left in the miter was taken for a don't-care by the optimizer and hid a real
difference, so every x is removed before any optimization that is not -keepdc.
Each engine of a pdr proof may take MUTANT_PROOF_LIMIT seconds of CPU time
(300). A counterexample, an error or a stop by a limit leaves the row not
proved, and make mutants counts it as failed.

A formal row is a test, not an equivalence proof. The runner copies the proof
file with every entry of its file list that lies in rtl/ pointed at the mutated
copy, and first runs the proof on the original copy, where it must pass. The
row is killed only by a failed assertion with a counterexample trace. A passing
proof leaves it not killed, and an error, a time-out, an undecided engine or a
missed cover point is reported as such and counted as failed, never as a kill.
Each process of the proof may take MUTANT_FORMAL_LIMIT seconds of CPU time
(1,200).

Each proof kind was first run on rows that tests kill, to show that it finds a
difference: pdr on rows 40 (wtn_ate), 50 (wtn_net) and 62 (wtn_seq_cmd),
pdr-macros on row 56 (wtn_diag) and equiv on row 90 (wtn_top). Each ended not
proved, the pdr kinds with a counterexample and equiv with qreq_n unproven.

The rows that no test can kill are these.

=====  ====================  ==================================================
Row    Test                  Why no test can kill it
=====  ====================  ==================================================
20     waived                job_slot is written when every job starts and read
                             only while a job runs. pdr:wtn_gold did not decide
                             it in 300 s, nor in a trial of 1,200 s.
25     equiv:wtn_dec         the widened loop's extra pass writes nothing
41     pdr:wtn_ate           last_due is read only in FRAME_CAPTURE and
                             FRAME_DONE, which follow FRAME_SHIFT at phase_last,
                             and tst_shift is high exactly in FRAME_SHIFT
54     equiv:wtn_prpg        the widened loop's extra pass writes nothing
78     equiv-top:wtn_top     unused_strobes has no reader
83     pdr:wtn_net           busy_seen is read only while pending is set, and
                             the send that sets pending clears it
87     pdr-macros:wtn_diag   A_BIST_EN is tied low, so the macro takes A_REN and
                             ignores A_BIST_REN
99     pdr:wtn_seq_cmd       refused is read only in CMD_ANSWER, and every path
                             there writes it first
131    waived                job_tp is written when every record-set fetch
                             starts and read only while that fetch runs.
                             pdr:wtn_gold did not decide it in 300 s.
142    pdr:wtn_misr          the reset and the slice load also clear obs_data,
                             so the compactor input is 0 whatever obs_step holds
143    equiv:wtn_misr        the widened loop's extra pass reads past the end of
                             obs_data
=====  ====================  ==================================================

Rows 2, 4, 15, 16, 17, 21 and 22 had left the table when their lines were
rewritten, moved to another file or removed, while the logic they faulted stayed
in the design. Each is back under a new id with its original fault, taken from
the first table, on the line that now does the same job.

====  ====  ======================================================  ======================
Old   New   Line that now does the job                              Test
====  ====  ======================================================  ======================
2     98    wtn_seq.sv, the PREDICT update at an early end, which    unit-seq:session
            now also excludes ATE sessions
4     99    wtn_seq_cmd.sv, the reset value of refused, the flop     pdr:wtn_seq_cmd
            behind cmd_refused, which moved there from wtn_seq
15    100   wtn_acc_regs.sv, the ATE_MASK match in the address       unit-tap:net_access
            decode that APB and the network share (the line of
            row 32)
16    101   wtn_acc_regs.sv, config_locked, which now also holds     unit-tap:net_access
            while a command waits
17    102   wtn_acc.sv, access_valid, which now also waits for the   unit-tap:net_meet_write
            bus reset flop
21    103   wtn_clk_mux.sv, open_a, which returns the domain to      unit-occ:mux_switch
            clk_sys once the tester request is gone and clk_tst is
            off, a decision of wtn_occ's state machine before
22    104   wtn_occ.sv, sys_owned, now taken from the mux. The       unit-occ:functional
            compare it held is gone, so the fault is the negation
            that the == to != swap made of it
====  ====  ======================================================  ======================

When those rows left, rows 31 to 35 were drawn for the files of rows 2, 15, 16,
21 and 22, row 36 for row 4 and row 92 for row 17. The commit that dropped rows
48, 55 and 79 added rows 80 to 83, 85 and 87. Every drawn row stays, and no
row's fault has been rewritten. Row 79 set wtn_xctl's entry flag in reset and
found a real bug (design review R32). The fix rewrote its line, and row 85,
which restores the old line, is killed by reset_short (now by the seq unit
test reset_one_edge, see below), so row 79 has no new
row. Rows 48 and 55 each widen a generate loop by one pass, which selects past
the end of a vector (row 55 only where WTN_IHP_MACROS is defined), and
Verilator -Wall rejects that, so their mutants do not build.

The staggered-shift lines got rows 105 to 119 and 121 from the 'new' command.
Two rows it drew left at once: row 112 widens the generate loop of the falling
enables by one pass, which slang rejects as an index past the end of a vector,
and row 120 sets the test enable of the kit's gate cell, on a line that only
the WTN_IHP_MACROS netlist has and that only make gl simulates. Row 105 widens
a loop whose extra pass writes past the end of the chain vector and is proved
equivalent by eqy, now by equiv:wtn_misr (see below). The other rows are killed by the occ, misr, seq and tap
unit tests named with them.

The test-point lines got rows 122 to 186 from the 'new' command. Row 139 left
at once, because its mutant does not pass lint. Row 131 is waived, which with
row 20 makes the two that the requirements allow. Row 142 is proved by
pdr:wtn_misr, which needs multiclock on for wtn_misr's falling-edge flops, and
rows 140 and 147, which tests kill, end not proved under the same proof. Row
143 is proved by equiv:wtn_misr. The others are killed by the misr, gold, diag,
tap, seq and occ unit tests named with them. Row 32 has the same line and fault
as row 100, and both stay.

When the PRPG became the generator of ATE decompression too, rows 10, 11, 25,
54 and 78 were moved to their new line numbers with their tests unchanged. The
line of row 10 was rewritten to take the gated controls and the ATE step, and
the row keeps its fault there, the first || made &&, so that no load or shift
moves the generator. The decompressor's own LFSR, its phase shifter and that
shifter's table are gone, because wtn_dec now injects ate_si into the PRPG and
the chains are loaded through the PRPG phase shifter. Rows 24, 47 and 72 to 74
left with them. The fault of row 24, the first XOR of the phase shifter made an
OR, is back as row 199 on the PRPG phase shifter, and the faults of rows 72 to
74 as rows 200 to 202 on the PRPG phase-shifter entries of the same chains (20,
112 and 99). Row 47 widened the phase-shifter loop by one pass, which row 54
already does on the PRPG's loop, so it has no new row.

The lines of this change got rows 187 to 198 from the 'new' command. The
changed lines of wtn_top, wtn_occ and wtn_ate hold no operator of the list, so
they have no rows, and the change adds no top-level row. Like every row of the
table, these are deliberate test bugs applied only to a copy of rtl/.

==========  ==================================================  ====================
Row         Line                                                Test
==========  ==================================================  ====================
187         wtn_dec.sv, ate_si[k] into stage 8k on a step       unit-ate:stream
188 to 191  wtn_prpg.sv, the side and session gates (sys_side,  formal:wtn_fv_prpg
            tst_side, lbist_on, ate_on)
192 to 196  wtn_prpg.sv, each gated control (reset_now to       formal:wtn_fv_prpg
            step_now)
197         wtn_prpg.sv, a gated reset or clear empties the     unit-misr:shared_gen
            generator
198         wtn_prpg.sv, the injection of an ATE step           unit-misr:shared_gen
199         wtn_prpg.sv, the phase shifter (row 24 before)      unit-misr:shared_gen
200 to 202  wtn_tables_pkg.sv, PRPG_SHIFTER entries of chains   unit-misr:shared_gen
            20, 112 and 99 (rows 72 to 74 before)
==========  ==================================================  ====================

The misr unit test shared_gen drives the mux enables, the session kind, the
system reset and both sides' controls at random for 6,000 cycles a seed, and
compares the generator's state and scan_in at every cycle with the bench's own
model of the specification's rule. Its model takes the phase shifter from the
constant tables of the documentation, which is how it catches rows 200 to 202.
Run against rows 188 to 196 it also failed each of them on both seeds with the
bench's own compare, though those rows name the proof. wtn_fv_prpg passed on
the mutant of row 54, which is equivalent, so the formal kind tells the two
apart. Row 187 ends not proved under equiv:wtn_dec, and rows 10 and 11 under
equiv:wtn_prpg.

Every row from 187 to 202 is killed, and rows 10 and 11 still are. Rows 25, 54
and 78 are still proved by the equiv passes. Rows 187 to 202 took 197 s of CPU
time together, measured by scripts/mutants.py run on these rows, the command
behind make mutants, with MUTANT_WORKERS=2. Each formal row took 2 to 3 s and
the proof on the original 7 s. Each misr row took 24 to 27 s and row 187 24 s,
almost all of it the mutant's build.

The memory BIST lines got rows 203 to 228. wtn_mbist.sv is a new file, so the
'new' command offers every line of it, and the rows were picked by hand from
its offer, at least one for each part of the engine, each with the fault that
the operator list gives its line. Twelve rows are in wtn_mbist, six in
wtn_seq_predict, six in wtn_seq and two in wtn_acc_regs, and 13 of them are on
control lines. The line of wtn_mbist that drops the operation of a late exit
(launch) holds no operator of the list, so the late exit is faulted where
wtn_seq makes exit_late (row 228). The changed lines of wtn_occ and wtn_seq_cmd
hold no operator of the list either, and the new address ranges of wtn_net have
no row.

====  ========================================================  ==========================
Row   Line                                                      Test
====  ========================================================  ==========================
203   wtn_mbist.sv, the next item of the address-line test      unit-mbist:keyon_march_c
204   wtn_mbist.sv, the last item of the session (item_final)   unit-mbist:stop_on_fail
205   wtn_mbist.sv, the address counter                         unit-mbist:keyon_march_c
206   wtn_mbist.sv, the read strobe of a march code             unit-mbist:keyon_march_c
207   wtn_mbist.sv, the data of a code over the background      unit-mbist:keyon_falling
208   wtn_mbist.sv, a read due for its compare                  unit-mbist:keyon_march_c
209   wtn_mbist.sv, the edge kind of a compare                  unit-mbist:keyon_settle
210   wtn_mbist.sv, the first failure kept in MBIST_STATUS0     unit-mbist:fault_stuck
211   wtn_mbist.sv, the bus clear after the last tail edge      unit-mbist:keyon_window_end
212   wtn_mbist.sv, the rising-edge bus register                unit-mbist:keyon_falling
213   wtn_mbist.sv, the MBIST_STATUS2 update from launch        unit-mbist:keyon_march_c
214   wtn_mbist.sv, the memory of the segment                   unit-mbist:slice_segment
215   wtn_seq_predict.sv, the LATENCY range check               unit-seq:mbist_cfg
216   wtn_seq_predict.sv, the elements whose OPS are checked    unit-seq:mbist_cfg
217   wtn_seq_predict.sv, the read rule                         unit-seq:mbist_cfg
218   wtn_seq_predict.sv, the fit of the operation edges        unit-seq:mbist_cfg
219   wtn_seq_predict.sv, MBIST_SEGS saturated by a bad          unit-seq:mbist_cfg
      SEG_WORDS
220   wtn_seq_predict.sv, a subtraction of the segment index    unit-seq:mbist_cfg
221   wtn_seq.sv, the keyon strobe to the engine                unit-seq:mbist_cfg
222   wtn_seq.sv, abort_go_next, behind the early shift strobe   unit-seq:session
      and exit_late
223   wtn_seq.sv, a memory stop request                         unit-seq:mbist_fail
224   wtn_seq.sv, the FAIL_MAP bit of a memory failure          unit-seq:mbist_fail
225   wtn_seq.sv, FAULT.DET (fault_det) of a memory failure     unit-seq:mbist_fail
226   wtn_acc_regs.sv, reserved bit 1 of MBIST_STATUS0          top:mbist_regs
227   wtn_acc_regs.sv, reserved bit 7 of an MBIST_ELEM write    top:mbist_regs
228   wtn_seq.sv, exit_late                                     top:mbist_end_abort
====  ========================================================  ==========================

At first no test of the mbist bench killed row 209. Its mutant takes
every compare at a shift edge, and every compare of a falling-phase memory at a
capture pulse, from the falling-edge sample. The bench's memories changed their
read port only at their own clock edges, so both samples held the same word,
although the read path may take a whole period to the memory's next clock edge.
The mbist bench test keyon_settle was added for it. Its case is keyon_falling
with a settle flag, which makes the port show the inverse of each new word for
three quarters of a period after the edge that sets it, and its expected results
still come from the model. The original passes it, and the mutant fails it with
failing compare events that the model does not expect. The mutant of row 222 is
stopped by the a_mbist_shift_early assertion of wtn_seq_chk, so the test's own
checks are not shown to catch it. Row 228 survived the top-level tests
mbist_slice_limit, mbist_clean_slice, mbist_stop and mbist_address_slice in a
trial, and mbist_end_abort fails it on MBIST_STATUS2 after an ABORT.

Every row from 203 to 228 is killed, and none is waived or proved equivalent.
They took 573 s of CPU time together, 130 s of it in the original builds,
measured by scripts/mutants.py run on these rows with MUTANT_WORKERS=3 and a
warm ccache. Each mbist row took 5 to 7 s (row 204 18 s), each seq row 13 to
16 s, rows 226 and 227 about 85 s each and row 228 30 s, almost all of it the
mutant's build. Row 228's mutant had been built once before in the trial, so
its build took 27 s against about 80 s for the wtn_acc_regs rows.

The memory BIST change rewrote the PASS condition of wtn_seq, so row 3 left the
table. Its fault, the AND before !qch.watchdog made an OR, is back as row 229 on
the line that now ends the condition, and otp_error still kills it (18 s of CPU
time). The change moved the lines of 41 other rows, whose line numbers were
updated with their faults unchanged.

Ten rows moved to cheaper tests with their faults unchanged, each after the
new test was run on the mutant and failed it, and passed on the original. Five
top-level rows are killed in the tap unit bench and one in the seq bench, so
make mutants builds the top-level bench for rows 39, 53, 89, 90 and 226 to 228 only. The eqy proofs of rows 25, 47, 54 and 105 took 240 to 784 s
of CPU time each, and the equiv passes prove the same rows in 1 to 3 s. The
equiv proofs of wtn_dec, wtn_prpg and wtn_misr each end not proved on rows
that tests kill (rows 187, 10, 11, 106 and 13). The new seq unit test
reset_one_edge checks the system-domain reset rule for a one-edge reset with
the domain functional. Two tap tests written for rows 39 and 53 (register reset
values, and the answer to an APB CMD write within 16 cycles) killed their
mutants but were taken out again: the code they added to the tap bench moved
the random power-up values of its seeds, and trst_static seed 12 then failed
(see the README's known issues).

====  =======================  ====================================
Row   Old test                 New test
====  =======================  ====================================
25    eqy:wtn_dec              equiv:wtn_dec
32    top:regs_reset           unit-tap:apb_tp
33    top:regs_reset           unit-tap:net_access
37    top:tap_comp_status      unit-tap:status_after_reset
38    top:tap_comp_status      unit-tap:tlr
47    eqy:wtn_dec              equiv:wtn_dec
54    eqy:wtn_prpg             equiv:wtn_prpg
85    top:reset_short          unit-seq:reset_one_edge
92    top:tap_comp_status      unit-tap:status_after_reset
105   eqy:wtn_misr             equiv:wtn_misr
====  =======================  ====================================

The row 85 mutant is stopped by an assertion of wtn_xctl_chk before
reset_one_edge reaches its own checks, so the test's own checks are not shown
to catch it.

Row 36 named unit-seq:ate_wake until the seq bench's heavy tasks moved into
processes of their own. That changed the order of the random draws within a
time step, so each seed now draws other stimulus, and ate_wake seed 48 no
longer reaches the fault. Run against the whole seq bench, the mutant failed
ate_overrun, ate_watchdog_enter, ate_watchdog_capture, tp_session and
tp_ate_tp, and the row now names ate_overrun.

make mutants builds each bench once from the original RTL first, runs every
test the rows name on it, and fails a row whose test does not pass there. Each
mutant is then built in a folder laid out like the repository, with its copy of
rtl/ and links to everything else, so the generated C++ is the original's but
for the mutated module, and ccache compiles only what differs. The builds have
no coverage counting and their C++ is compiled at -O0 (MUTANT_OPT_FAST).
MUTANT_WORKERS rows run side by side with MUTANT_JOBS make jobs each, and a
worker takes a row whose bench is already built before one that would wait for
a build. A row counts as killed only when the test's own log shows a bench,
checker or cycle-watchdog failure, so a crash or a stop by a limit is never a
kill. Each process of a build or test may take MUTANT_CPU_LIMIT seconds of CPU
time (3,600), with a wall-clock backstop of MUTANT_WALL_LIMIT (21,600 s) per
command. The runner prints each row's build and test CPU time. The ATE unit
bench reads no constant table. The misr unit bench takes the PRPG phase shifter
and the observation compactor from the constant tables of the documentation, so
an error in either RTL table is caught there. It takes the space compactor from
the RTL package, so only the model-based top-level tests catch an error in that
table.

When the tester-side copies of rst_tst_n and the system reset in wtn_ate came
to rise at once, the 'new' command gave the changed lines rows 238 to 242. The
new output of wtn_rst_sync holds no operator of the list, so it has no row.
wtn_rst_sync.sv grew to 48 lines and got rows 243 to 245 from 'fill', whose
draw was taken with the runner's own shuf. When the ended event became a reset
of the framer and the system domain came to drop stale flags, 'new 5a6c962'
gave rows 246 to 260 to the added lines that had no row. None of rows 238 to
245 is on a line that this change removed. Rows 40 to 42 moved to lines 167,
238 and 261 and rows 238 to 242 to lines 87, 88, 100, 101 and 144, with their
faults unchanged.

====  ========================================================  ===============================
Row   Line                                                      Test
====  ========================================================  ===============================
238   wtn_ate.sv, CATCH_PULSES of u_rst_tst                     unit-ate:tester_reset_parked
239   wtn_ate.sv, ASSERT_AT_ONCE of u_rst_tst                   unit-ate:tester_reset_parked
240   wtn_ate.sv, CATCH_PULSES of u_sys_reset_sync              unit-ate:system_reset_parked
241   wtn_ate.sv, ASSERT_AT_ONCE of u_sys_reset_sync            unit-ate:system_reset_parked
242   wtn_ate.sv, u_entered_sync held in reset                  unit-ate:power_up_parked
243   wtn_rst_sync.sv, the sampled reset without CATCH_PULSES   formal:wtn_fv_clk_mux:fast
244   wtn_rst_sync.sv, the asynchronous set of the catch flops  unit-ate:power_up_parked
245   wtn_rst_sync.sv, the catch flops cleared by the clock     formal:wtn_fv_rst_sync
246   wtn_ate.sv, ended_sys set in a system reset               unit-ate:system_reset_clocked
247   wtn_ate.sv, ended_sys_n not inverted                      unit-ate:ended_clocked
248   wtn_ate.sv, CATCH_PULSES of u_ended_reset                 unit-ate:ended_parked
249   wtn_ate.sv, ASSERT_AT_ONCE of u_ended_reset               unit-ate:ended_clocked
250   wtn_ate.sv, tst_clear not inverted                        unit-ate:tester_reset_parked
251   wtn_ate.sv, start taken outside FRAME_IDLE                unit-ate:ended_parked
252   wtn_ate.sv, u_events_sync held in reset                   unit-ate:ended_parked
253   wtn_ate.sv, stale flags set by both ends together         unit-ate:system_reset_parked
254   wtn_ate.sv, stale flags never set                         unit-ate:system_reset_parked
255   wtn_ate.sv, stale flags cleared on nonzero events         unit-ate:system_reset_parked
256   wtn_ate.sv, stale flags never cleared                     unit-ate:ended_parked
257   wtn_ate.sv, running OR-ed with the stale mask             unit-ate:system_reset_running
258   wtn_ate.sv, done OR-ed with its masks                     unit-ate:system_reset_held
259   wtn_ate.sv, overrun OR-ed with its masks                  unit-ate:system_reset_held
260   wtn_ate.sv, overrun passed only in a tester reset         unit-ate:overrun
====  ========================================================  ===============================

Row 243 is on the branch without CATCH_PULSES, which wtn_fv_rst_sync does not
read, and wtn_fv_clk_mux fails it through the tester reset of its harness.
The mutant of row 244 tests rst_n_in high in a block whose event is its falling
edge. make lint takes it, but the slang front end of Yosys refuses it, so
wtn_fv_rst_sync ended in a proof error and the row names a unit test. The
mutants of rows 238 to 242 are stopped by a_tester_reset_taken,
a_system_reset_taken or a_entered_current of wtn_ate_chk. Run again with the
earlier wtn_ate_chk, each failed every seed of its test on the bench's own
checks. Rows 248 and 249 are stopped by a_ended_taken, row 250 by
a_tester_reset_taken, rows 258 and 259 by a_done_strobe and a_overrun_strobe,
row 260 by the cycle watchdog, because no overrun ends the session, and the
others by the bench's own checks.

The mutant of row 246 holds the ended copy one clk_sys cycle past a system
reset, which delays the framer's release by one clk_tst edge when an edge falls
in that cycle. system_reset_clocked, whose next session is entered at once,
failed 5 of its 9 seeds. In the product the reset lockout keeps ENTERED low for
far longer than four clk_tst edges. The mutants of rows 251, 252 and 256 never
let a session end with a done strobe. The tests first named for them reached
only the cycle watchdog, after 300 to 660 s of CPU time, so the rows name
ended_parked, whose last session is aborted when running does not follow its
start code.

Every row from 238 to 260 is killed, rows 40 and 42 are still killed by
unit-ate:overrun, and row 41 is still proved equivalent by pdr:wtn_ate. The 26
rows took 791 s of CPU time, 42 s of it in the original builds, measured by
scripts/mutants.py run on these rows with MUTANT_WORKERS=3.

Not covered yet
---------------

The top-level net tests place an APB transfer only relative to the tck edge of
an Update-DR, so they cannot tell which offset puts the network access in the
same clk_sys cycle as the APB transfer. The write and command rows of the
meeting table are checked to the cycle in the wtn_tap unit bench
(net_meet_write, net_meet_cmd). The encoding figure is measured on the reference model,
and the top-level ATE sessions use patterns encoded by it.
