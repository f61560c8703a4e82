Design review
=============

The plan was reviewed against the requirements before design work, by reviewers
who had no part in it. They worked concrete cases through it and reported the
faults they could show. A second review of the plan added R14 to R17. A review
of release 1.0 as a whole added R26 to R35. The plan of the second release was
reviewed by reading, against the requirements and release 1.0's specification
and constraints, before its design work, and added L1 to L5. A review of the
launch-on-shift, staggered-shift and test-point work as landed, and of a CI run
of it, added L6 to L10. L11 was raised in the design of the shared generator, L12 and L13 in that of
memory BIST. A review of the memory BIST RTL as landed, of its synthesis and of
its gate-level run added L14 to L16. Running the block at its ports against the
specification, and reading its constraints, added L17 to L20, and later L21
to L23. Reading the routed layout's timing against its extracted wiring added
L24.
The table keeps
each failing case, its severity, the fix and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 6 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The slice load seeded the PRPG while the scan-in register still held a bit of
       the previous state, so one slice gave different signatures in KEYON, alone,
       after an abort and in the diagnostic rerun.
     - high
     - The slice load also primes the scan-in register from the new seed. A
       slice's signature depends only on its seed, mask and configuration.
     - Top-level test same_slice: slice 3 alone, last in a KEYON session, after slice 5 and after an aborted slice 5, each equal to the model's signature. Diagnostic half: top-level test diag_no_fail, where the rerun of slice 7 matches all 16 of the model's interval signatures of that slice alone, and diag_keyon, where the rerun of slice 13 after a 32-slice session matches the model's intervals 0 to 4.
   * - R2
     - A diagnostic rerun inside the failing session doubled it: 80,252 cycles for
       one 256 x 150 slice (limit 40,200), 1,323,166 for a KEYON session with one
       failing slice (limit 1,290,000).
     - high
     - A failing slice ends its session on time. The rerun is a diagnostic session
       of its own after the release, with its own quiesce, PREDICT and irq.
     - Top-level test slice_defects: a failing slice keeps CYCLES equal to PREDICT. Top-level tests diag_defects and diag_keyon: the failing session of one 256 x 150 slice ends at 40,122 cycles and that of 32 slices at 1,282,912, with CYCLES, PREDICT and the port count equal, and the diagnostic session follows with its own PREDICT of 40,122, its own quiesce and IRQ_STATUS.DIAG at its edge E.
   * - R3
     - An interval record of 16 signatures could not locate a fault past pattern
       256 at 1024 patterns, and at chain_len 1 its 33 words arrived after the
       first interval boundary.
     - high
     - One three-word record per interval, streamed one interval ahead. RUN refuses
       a diagnostic configuration whose interval is shorter than one record's
       worst case. A late or bad record ends the session with ERR = OTP.
     - Top-level test diag_long: a failure first seen at pattern 335 of 1,024 is located in interval 20, and at CHAIN_LEN 1 with 16 patterns the diagnostic session runs on time and locates interval 0. Top-level test diag_otp: a bad CRC on interval record 3 and a held PREADY on interval record 4, both fetched in mid-session, end the session at the last shift edge of that interval's unload window with ERR = OTP and DIAG.INVALID. The RUN refusal of a short diagnostic interval is in the reference model's configuration check only.
   * - R4
     - A PREADY timeout retried the record, which abandons an open APB4 transfer
       whose late PREADY then completes another transfer.
     - high
     - A PREADY timeout is final. The transfer stays open until PREADY or reset,
       ERR = OTP is set at once and RUN is refused meanwhile.
     - Top-level test otp_pready and the wtn_gold unit bench: ERR = OTP at once, OTP_OPEN until PREADY, RUN refused meanwhile, no later transfer corrupted.
   * - R5
     - COMP_CFG's enable stayed set after an ATE session ended by abort, watchdog,
       QACTIVE or reset, so the domain was quiesced again. An enable written during
       LBIST ran later.
     - high
     - The ATE start is a one-shot request, accepted or refused, and every
       Update-DR of COMP_CFG is delivered at most once. Every ATE end sends an
       'ended' event that resets the framer.
     - Top-level tests ate_abort, ate_abort_parked, ate_overrun, ate_tst_reset, ate_jtag_reset and ate_refused: after every ATE end through ABORT, STOP, an overrun, a tester reset or a JTAG reset, 600 cycles pass with no second quiesce. A start sent during an LBIST session is refused, and no quiesce follows that session. Top-level tests ate_watchdog and ate_qactive end ATE sessions by the watchdog and by QACTIVE with and without WAKE_ABORT. The wtn_seq unit bench ends ATE sessions by the watchdog at the enter and in a capture (ate_watchdog_enter, ate_watchdog_capture) and by QACTIVE (ate_wake), each followed by an LBIST session and no second quiesce.
   * - R6
     - A system reset alone with an unanswered QREQn raised it, which the protocol
       forbids, and a RUN in the first cycle after reset could request while
       QACCEPTn was still low.
     - high
     - Commands are refused after any reset until QACCEPTn is high, QDENY low and
       the domain reset released. The device's Q-Channel interface is reset with
       rst_sys_n.
     - Top-level tests reset_session and reset_handshake: system reset in mid-session and in mid-handshake with the device reset too, and an APB access in the first cycle after the reset.
   * - R7
     - The ATE framer started one tester cycle early or late after an asynchronous
       quiesce, shifting every mask load and injection of the session.
     - high
     - The framer waits for a start code on ate_si after the tester has read
       'entered' through the TAP.
     - Top-level tests ate_session_basic, ate_session_stagger, ate_session_short, ate_session_observe and ate_clock_stop: the start code is sent 0 to 19 tester edges after ENTERED is read through the TAP, ate_so equals the model on every care bit and every shift pulse falls on the tester edge of the framing table. ate_tst_reset sends it four tester edges after ENTERED is read over APB.
   * - R8
     - The abort path kept dom_se high while the domain was reset and clocked, so
       its synchronous reset did nothing, and a programmable settle could push
       isolation release past 24 cycles.
     - high
     - dom_se falls at the pulse boundary with two settle edges before reset. The
       reset settle is fixed. Nothing programmable is on the abort path.
     - Top-level tests abort_phases, abort_capture and abort_early: isolation released 13 cycles after the ABORT write in every phase tried, including every cycle of a capture window, with dom_se low for two edges before reset. ATE half: top-level test ate_abort, ABORT and STOP in the start-code wait, a mask load, a warm-up, a shift and across a capture window (an ABORT completing 1 to 11 edges after dom_se falls, including between the launch and capture pulses) with clk_tst at 32 MHz, all within 24 cycles. ate_abort_parked parks clk_tst 1 and 30 cycles before the abort. The parked and stopping cases are R18.
   * - R9
     - CYCLES counted from the synchronizer output while the limit is measured at
       the ports, so every session was off by the synchronizer depth. An ATE abort
       has no fixed length in clk_sys cycles.
     - high
     - Edge 0 is the first synchronizer stage sampling QACCEPTn low. PREDICT
       applies to LBIST sessions only.
     - Every top-level LBIST test compares the port-measured count with CYCLES, PREDICT and the model's PREDICT.
   * - R10
     - The ATE capture window was shorter than two mux switches and a staggered
       4 x 4 train, and an overrun let the next pattern shift on a switching mux.
     - medium
     - COMP_CFG refuses K below K_MIN. An overrun holds the framer and ends the
       session through the abort path.
     - K_MIN was first 12 + ceil(W / 2). The measured round trip (the framer's synchronizers in make test-unit-ate, the two clock switches of W + 14 to W + 18 clk_sys cycles in make test-unit-occ) did not fit it, so K_MIN is 20 + ceil(W / 2). Top-level tests tap_comp_status (K_MIN for six capture trains against the formula), ate_refused (K below K_MIN refused with K_SMALL) and ate_overrun (clk_tst at about 60 MHz, above the specified range, with K = K_MIN: OVERRUN, the abort path, and no shift pulse after those of pattern 0).
   * - R11
     - The phase-shifter separation was sized for 256 patterns, while RUN accepts
       32 x 1024, which takes 4,920,000 PRPG steps.
     - medium
     - The smallest separation exceeds 4,920,000 steps.
     - Reference-model check in make test-model (discrete logarithms over GF(2^64)), and the table generator's own check.
   * - R12
     - A JTAG reset just after Update-DR could tear the word crossing to the system
       domain.
     - medium
     - A handshake whose source is reset in mid-transfer delivers nothing.
     - wtn_sync_handshake unit bench, src_reset_sweep: a source reset at every offset after an accepted word delivers the whole word or nothing, never twice. The wtn_tap unit bench places trst_n at several offsets after an Update-DR of COMP_CFG (trst_transfer) and of a network segment (net_trst), and Test-Logic-Reset by TMS in mid-transfer (net_tlr): the system side sees the whole word or nothing, never twice. The top-level test ate_jtag_reset resets the JTAG domain in mid-session. The top-level test net_trst pulses trst_n at every clk_sys edge from 0 to 24 after entering Update-DR of a network write, and reaches Test-Logic-Reset by tms 0 to 5 tck cycles after one. The register then holds its old value or the whole word, and a later APB write to it is not overwritten.
   * - R13
     - The forced deselect of a stopped tester clock could cut a runt if the clock
       restarted at that moment.
     - medium
     - The tester parks clk_tst low and, once stopped, keeps it stopped for at
       least 8 clk_sys periods, so the forced deselect happens while the clock is
       parked. The forced deselect is used only when the clock controller leaves
       clk_tst.
     - wtn_occ unit bench, tester_park tests: forced deselect with clk_tst parked, no runt on any dom_clk. Top-level tests ate_clock_stop and ate_abort_parked park clk_tst in and at the end of ATE sessions, and every dom_clk high phase equals a clk_sys or clk_tst half period with no shorter low phase.
   * - R14
     - In the vehicle tck and clk_tst never run, so synchronous resets leave the
       TAP, segment registers and handshake request flops at random values. A
       request flop that powers up set crosses into clk_sys as a random register
       write or ATE start, and tdo_en may be high.
     - high
     - The TAP and the JTAG and tester control flops that feed clk_sys are reset
       asynchronously. The system domain ignores their requests while their
       synchronized reset is asserted.
     - Top-level test tap_trst_static: with tck and clk_tst static from time zero, trst_n and rst_tst_n held and then released, no request reaches the system domain, tdo_en stays 0 and the first scan reads IDCODE. It fails on a copy of rtl/ whose TAP, SIB, register network, handshake source and framer flags lose their asynchronous reset, because tdo_en is then high. The copy is not kept. wtn_sync_handshake and wtn_clk_mux carry the asynchronous source reset. The wtn_sync_handshake bench, async_reset_no_clock, holds the source in reset with no source clock and a request flop set at power-up and sees nothing delivered. It would pass without the asynchronous clear too, because the destination synchronizer also resets to 1. The top-level test net_trst repeats the static power-up and finds no register changed, IDCODE in the first scan, every SIB closed and each segment capturing 0.
   * - R15
     - A system reset in mid-shift released isolation, hold, bypass and test mode
       at once, while the domain still held scan data that its synchronous reset
       had not yet cleared.
     - high
     - Those outputs reset to asserted. Test mode and bypass are released at edge
       r + 10, after eight reset-settle pulses on clk_sys, and isolation and hold
       at r + 11 (R23), with dom_rst_n still asserted.
     - Top-level test reset_session: outputs asserted during the reset, test mode and bypass cleared at r + 10, isolation at r + 11 and dom_rst_n at r + 27.
   * - R16
     - After a forced deselect of a parked tester clock, the tester-side mux
       enable stayed set, and a restarted clk_tst merged pulses into the
       functional dom_clk.
     - high
     - The forced deselect clears the tester enable asynchronously. It is set
       again only through clk_tst synchronizers.
     - wtn_occ unit bench, tester_park tests: clk_tst restarted after a forced deselect puts no pulse on dom_clk.
   * - R17
     - A QACTIVE that rose together with the accept was seen one cycle before the
       session owned the domain, and an edge-triggered wake abort lost it, so the
       session ran for up to 20 ms while the domain was needed.
     - high
     - QACTIVE is a level, acted on in every owned cycle including the first.
     - Top-level test qch_wake: QACTIVE raised together with the accept aborts at the first owned edge.
   * - R18
     - An ABORT with clk_tst parked just before it, or stopping just after it,
       waited for a 16-cycle stopped-clock detector sized for a 4 MHz tester
       clock, so isolation was released 26 to 33 cycles after the ABORT write
       (limit 24).
     - high
     - A running clk_tst must be 24 to 32 MHz in an ATE session. The detector
       counts from the last tester edge at all times and takes the clock for
       stopped at the fourth clk_sys edge without one, so the switch to clk_sys
       is complete by a + 12 and isolation is released by a + 23.
     - wtn_occ unit bench, end_sweep: 24 and 32 MHz, parked before the end cause and stopping 0 to 20 edges after it, in shift, between shifts and in the switch back. Top-level tests ate_abort_parked and ate_end_abort, ate_end_stop, ate_end_wake, ate_end_tst_reset and ate_end_jtag_reset (each end cause against every ATE phase, clk_tst at 32 and 24 MHz, parked, and stopping 0 to 20 cycles after the cause), measured at the ports.
   * - R19
     - A tester reset asserted while clk_tst was high and owned dom_clk reopened the
       clk_sys gate before clk_tst fell, so both gate enables were open together
       and dom_clk could carry a merged pulse.
     - high
     - A tester reset no longer lifts the forced-deselect block, because its
       synchronized copy in clk_sys lags the reset, and the clock range of R18
       bounds the high phase.
     - make formal, wtn_fv_clk_mux tasks fast, slow and tester_reset_slow (abc pdr, unbounded), with the gates exclusive, every output phase whole and no merged pulse. The previous mux fails tester_reset_slow under the same clock model.
   * - R20
     - A source reset shorter than four source edges, with a destination up to four
       times slower, let wtn_sync_handshake take a new word before the cut word's
       delivery had reached the source, so that word was lost.
     - high
     - The source holds every reset internally for four of its own edges, the
       largest clock ratio at which the block uses the wrapper.
     - make formal, wtn_fv_sync_handshake tasks short_reset_slow_dst and async_reset_slow_dst.
   * - R21
     - A trst_n pulse shorter than a clk_sys period reset the TAP asynchronously
       but could be missed by the system domain, so a running ATE session went on.
     - high
     - wtn_rst_sync with CATCH_PULSES catches the pulse in two flops set
       asynchronously and releases it through two plain stages. The rst_tst_n
       synchronizers of the ATE framer have the same catch.
     - wtn_tap unit bench, trst_pulse: pulses of 1 ns, 5 ns and 7.8 ns with tck running and parked, every one seen. Top-level tests ate_trst_short and ate_tst_short end an ATE shift by such trst_n and rst_tst_n pulses within the abort limit.
   * - R22
     - wtn_sync_pulse swallowed an event sent within two destination edges of the
       end of a destination reset.
     - medium
     - The synchronizer and edge detect follow the toggle through every reset and
       a destination reset only masks the output.
     - wtn_sync unit bench, pulse_after_reset (events in the first destination cycles after each reset, clk_tst at 24 MHz and tck), and make formal, wtn_fv_sync_pulse.
   * - R23
     - Isolation, hold, test mode and bypass switched at one edge, so a domain
       output could glitch through an isolation cell whose clamp switched in the
       cycle in which test mode and the memory bypass changed.
     - medium
     - Isolation and hold are set one edge before test mode and bypass and cleared
       one edge after, with dom_rst_n asserted, on entry, exit, abort and after a
       system reset. K_exit grows by one to 11 + RESET_HOLD.
     - Bound checker wtn_xctl_chk in every simulation, the wtn_seq unit bench's ordering check over its whole trace, and the top-level monitor's port-level ordering check at every edge of every top-level test. reset_session adds a reset while idle.
   * - R24
     - wtn_tap kept a COMP_CFG register that nothing read.
     - low
     - Removed with the ended synchronizer that only fed it, and later the
       sequencer's ended strobe toward the access unit, which had no reader
       left. COMP_CFG has no update stage, and every update sends the word of
       its own scan.
     - make lint with no waiver for either, and the wtn_tap and wtn_seq unit benches.
   * - R25
     - A COMP_CFG update taken while the system domain was in reset was dropped
       and flagged in the next Capture-DR, because the handshake read as busy to
       the TAP through its destination reset. The specification has the word
       wait for the end of the reset and be refused in the lockout.
     - medium
     - The busy flag of wtn_sync_handshake follows the request and the
       acknowledge through a destination reset, so the source takes the word
       and the destination delivers it once the reset ends. The network keeps
       its own busy flag through a system reset and until edge r + 7, so a
       network update in that time is still dropped with ERR, as the
       specification now says.
     - Top-level test ate_reset_first, with every START refused and no update dropped from 9 cycles before to 12 after the end of the reset. make formal, the four wtn_fv_sync_handshake proofs, which now track a word accepted during the destination reset, and the cover task cover_dst_reset, which the earlier handshake does not reach. Top-level test net_reset_first for the network.
   * - R26
     - A system reset during an ATE session left the tester-side framer running.
       ate_so carried compacted data after the reset, and the next ATE start
       reached ENTERED but never took its start code, so the session hung in
       PHASE ATE until an ABORT.
     - high
     - The framer, decompressor and compactor take the system reset through a
       tester-domain copy caught asynchronously, so a reset of one clk_sys cycle
       is not missed and the copy acts once clk_tst runs.
     - Top-level tests ate_sys_reset_1, ate_sys_reset_2 and ate_sys_reset_20: a
       system reset of 1, 2 and 20 cycles in the start-code wait, a mask load, a
       warm-up, a shift at 32 and at 24 MHz, a shift with clk_tst parked and a
       capture window, then a RUN_SLICE and an ATE session against the model.
   * - R27
     - With a system reset of one or two cycles qreq_n was still low at edge r,
       so a Q-Channel device reset with rst_sys_n took a request that qreq_n then
       withdrew. With one cycle pready was high at edge r, and otp_psel had the
       same gap.
     - medium
     - Flops set by rst_sys_n hold qreq_n high up to the third edge after the
       reset ends, one edge past the channel's own reset, so qreq_n cannot
       glitch. A flop set by rst_sys_n keeps the APB slave and the OTP master idle
       until the synchronized reset takes over.
     - Top-level tests ate_sys_reset_1 and ate_sys_reset_2, the bound checker
       wtn_qch_inv_chk (a_qreq_high_in_reset, a_hold_ends_high) and wtn_acc_chk
       in every simulation.
   * - R28
     - The monitor expected dom_clk free-running from the fourth edge of every
       system reset, while the specification allows up to the fourteenth when
       the clock mux was on clk_tst, and no test reset the system during an ATE
       session.
     - low
     - The monitor applies the rule of the Resets section, with the mux state
       taken from the ports and from the tester model's session and clk_tst.
     - Top-level tests ate_sys_reset_1, ate_sys_reset_2 and ate_sys_reset_20,
       and every existing reset and ATE test rerun with the new monitor.
   * - R29
     - wtn_sync_pulse had no reset on its toggle, synchronizer and edge detect,
       so a four-valued simulation from X kept them unknown and the framer's
       'ended' and acknowledge inputs could stay unknown in a gate-level run.
     - medium
     - A source reset clears the toggle and, through a flop set asynchronously
       and two plain stages, the destination side, so the pair is 0 and 0 when
       it ends. A destination reset still only masks the output, so R22 holds.
     - make formal, wtn_fv_sync_pulse (unbounded) and its cover task, the wtn_sync
       unit tests pulse_reset_parked and pulse_reset_traffic, and dv/unit/sync/pulse_x.sh
       in make gl (wtn_sync_pulse and wtn_ate as netlists in Icarus from X).
   * - R30
     - The layout flow reads the design with its hierarchy kept. wtn_acc passed
       its control modport to the register file, which did not drive the JTAG
       reset, the ATE request and the COMP_CFG word, so they were tied to unknown
       values in the register file and conflicted with wtn_acc's drivers. The
       netlist of make synth, and so release 1.0's layout, had no path from the
       TAP to the system domain and no ATE function. make elab read the design
       flattened and did not see it.
     - high
     - The register file drives the three signals onto its modport from input
       ports. make elab also reads the design with the layout flow's options and
       fails on any undriven or multiply driven net across a module boundary.
     - make elab (syn/elab_hier.ys). make gl: IDCODE, two register-network reads
       and an ATE session of 4 patterns whose ate_so care bits equal the model's,
       on the synthesized netlist.
   * - R31
     - The block flops of the clock mux (block_b and its counts) had no reset,
       so in a four-valued simulation of the netlist they stayed unknown, the
       switch to clk_tst never completed and the ATE watchdog left FAULT.INF
       unknown.
     - medium
     - The quiet system and tester reset that already saturates the mux's other
       counts also lifts the block.
     - make gl (the ATE session on the netlist from X), make formal
       (wtn_fv_clk_mux, three tasks) and make test-unit-occ.
   * - R32
     - A system reset of one clk_sys cycle from functional mode set isolation
       and hold but left test mode and bypass clear, because the synchronized
       reset was over before they could follow isolation, while the Resets
       section lists them set one edge after isolation.
     - low
     - wtn_xctl sets its entry flag in reset, so test mode and bypass follow
       isolation one edge after the reset however short it is.
     - Top-level test reset_short (resets of one and two cycles while idle), the
       bound checker wtn_xctl_chk, and mutant row 85, which restores the earlier
       line.
   * - R33
     - The constrained-random sessions drew no ABORT before edge 3, no
       disturbance in a diagnostic session, no OTP PREADY hold, no exit timeout,
       and in ATE sessions nothing but the clock stop. One of the new ATE draws
       found R26 again, and one found a bound checker (wtn_occ_chk
       a_force_only_stopped) that judged the clock-stop force one edge late
       when a tester reset cleared the stop count in the edge that set it.
     - medium
     - The generator draws 17 LBIST disturbances and 7 ATE end causes at a
       random phase and tester clock, each with its outcome from the model and
       the specification. The checker now takes the stop seen one edge before
       the force.
     - make test-top, random_lbist_1 to 20 and random_ate_1 to 8. Outside CI,
       make test-top-random SEEDS=200 ATE_SEEDS=40.
   * - R34
     - The mutant table had 30 rows and none in eleven RTL files, among them
       the clock mux, the ATE framer, the TAP, the register network and the
       handshakes.
     - medium
     - Every RTL file of more than 40 lines has at least three rows drawn on
       lines that decide control flow, counts, compares, resets or clock
       enables, each with the shortest test that kills it. Surviving rows got
       new tests (wtn_diag ram_rows, wtn_tap trst_static, reset_short). Rows
       whose mutant does not build left the table and were drawn again.
     - make mutants. One row is waived and eight are proved equivalent, by
       eqy, by the equivalence passes of Yosys or by SymbiYosys from reset (see
       the test plan's mutant section).
   * - R35
     - make ci ran its suites in three slots of half the cores, generated the
       model cases one after another and built every mutant with coverage
       counting, so .ci/run took 51 minutes.
     - medium
     - Every suite starts at once with two jobs each, the mutants run at a
       lower priority on the cores left, model cases are generated side by side
       while the testbench builds, the slow tests start first, and mutant rows
       build without coverage and run one test of a unit bench where one kills
       them.
     - .ci/run on a clean clone with an empty HOME (see the README for the
       time).
   * - L1
     - Memory BIST split a 4,096-word memory into 2,048-word segments, one per
       slice, each with its own March C-. An address-decoder fault with address
       bit 11 stuck at 0 maps segment 1 onto segment 0, and each segment's March
       passes. Coupling between cells of different segments escapes the same way.
     - high
     - A KEYON session runs the March on each memory whole, paused and resumed
       at slice boundaries. A one-slice session adds an address-line test over
       the whole memory, and the specification states that coupling between
       segments is covered only by KEYON.
     - make test-top. mbist_address_keyon, mbist_address_big and
       mbist_address_slice inject an address-decoder fault on every address
       bit of every testbench memory, stuck at 0 and at 1, and each is found
       by KEYON and by one-slice sessions with the model's first-failure
       record. mbist_faults_keyon and mbist_faults_slice inject coupling
       faults between cells of two segments, found by KEYON and, as the model
       says, by no one-slice session.
   * - L2
     - RUN_SLICE at P = 16 and C = 150 has 2,550 shift edges, so a segment has
       at most 255 words and four 4,096-word memories make 68 segments. Slice
       indices 0 to 31 never reach segments 32 to 67.
     - medium
     - One-slice sessions refuse more than 32 segments and report the count.
       KEYON runs whole memories and refuses a session too short for the whole
       March.
     - make test-top. mbist_checks runs 68 configurations through RUN and
       RUN_SLICE: NSEG 33 refused and 32 accepted, a KEYON one shift edge too
       short refused and the exact fit accepted, a one-slice session one edge
       over refused and the exact fit accepted, and every other refusal rule
       with its accepted neighbour. mbist_segments reads
       MBIST_STATUS2.SEGMENT after RUN_SLICE of every slice index 0 to 31 at
       NSEG 32, 5, 17 and 1, and finds i mod NSEG each time. make
       test-unit-seq (mbist_cfg) checks 480 seeded configurations against the
       model's refusal, STATUS.MBIST_SEGS and segment.
   * - L3
     - Staggered shift with PHASE = 0b0010 and a chain passing from a group 1
       flop into a group 0 flop: the chain advances two cells at the crossing
       in each shift and loses a bit, so a good part fails its golden
       signature. The block had no chain-to-group map.
     - high
     - Integration rule: chains 40g to 40g+39 lie wholly in group g. The model
       checks the core under test's netlist against it, and each chain's unload
       is sampled on its group's edge.
     - make test-model: the chain-to-group check of both core-under-test
       netlists, which fails on a planted crossing. make test-top: phase_slice
       and phase_keyon_* give identical signatures, equal to the OTP golden,
       for PHASE 0x0, 0x5, 0xA, 0x3 and 0xF. make test-unit-misr: the unload
       of falling-phase chains sampled on the falling edge (phase_*).
   * - L4
     - The test-point seed record grew unconditionally. A release 1.0 OTP image
       read at the reset configuration takes the signature's upper word as the
       seed record's CRC and fails every session, and the prefetch budget rises
       from 610 to 718 cycles, refusing a KEYON of P = 16, C = 30 that release
       1.0 ran.
     - medium
     - TP_ENABLE, reset 0. Clear, the block keeps release 1.0's 8-word record,
       budget and behaviour. Set, it reads the 10-word record with its budget.
     - make test-top: every release-1.0 test with TP_ENABLE clear, and
       tp_release (release-1.0 cases read with TP_ENABLE written 0); tp_budget
       (the shortest accepted and longest refused KEYON slice at 718, and
       P = 16, C = 30 accepted with TP_ENABLE clear and refused with it set).
       make test-unit-seq tp_budget (the boundaries at three CFG_OTP
       settings both ways) and make test-unit-gold (every test on 8-word and
       10-word images). make test-model: 610 and 718 at and one below each.
   * - L5
     - In launch-on-shift dom_se falls at the launch edge and the domain
       captures one period later, where launch-on-capture leaves two settle
       cycles. A domain scan-enable tree sized for the LOC timing, or a
       multicycle exception on dom_se, would capture with some flops still in
       shift. An exit decided in a LOS window could also leave dom_se high into
       the domain reset.
     - medium
     - The specification states the single-cycle dom_se fall as an integration
       rule, and the block's constraints time dom_se as a single-cycle output
       with no exception. An exit or abort at a LOS window clears dom_se at x0.
     - Top-level tests los_abort (ABORT at every edge from a-2 to a+6 of a LOS
       window, domain reset seen with dom_se low) and the monitor's LOS window
       checks in every LOS session. make synth and make pnr time dom_se as a
       single-cycle output.
   * - L6
     - A clean-clone CI run took 2,990 s on 8 cores and about 363 CPU-minutes
       (mutants 145, top-level tests 129, formal 24, the misr unit bench 21,
       model tests 10). On a 2-core machine it cannot end within the 120
       minutes a run is given.
     - high
     - The cost was cut, no check was dropped. The unit and top-level benches
       count coverage in rtl/ only, the unit benches run their heavy tasks in
       processes of their own instead of inlining them at every call, model
       cases are made in groups by one generator process, the proofs use
       cheaper engines, and the mutant builds go through ccache in folders laid
       out like the repository. Three 32-slice KEYON runs at PHASE 0xA, 0x3 and
       0xF moved to make test-release, run before every release.
     - Clean-clone .ci/run with an empty HOME, 847 passed and 0 failed on 8
       cores (140.0 CPU-minutes, 1,313 s) and on 2 cores (109.0 CPU-minutes,
       3,335 s), with the CPU time per suite in the README.
   * - L7
     - CI failed under its own load. Two 32-slice sessions of the seq unit
       bench were killed by a 600 s wall-clock limit with empty logs, and a
       loaded run had timed out a proof before.
     - high
     - Every wall-clock limit of the tests, proofs and mutant runs is replaced
       by a CPU-time limit far above the measured figure, with a wall-clock
       backstop of 3 hours or more. A hang is judged by the benches' cycle
       watchdogs, and a stop by a limit is a failure with its own line.
     - make test-unit-seq, 83 of 83 with four busy loops beside it. A copy of
       dv/unit/run.sh with a 5 s limit reported the stop as a failure. The
       two clean-clone .ci/run runs of L6, each passing every suite.
   * - L8
     - At the top level a launch-on-shift window was ended only by APB ABORT. A
       wrong abort edge, dom_se left high into the domain reset or a late
       isolation release after QACTIVE, the session watchdog or a system reset
       in a LOS window would not have been seen.
     - medium
     - None in the RTL. All 90 sessions matched the specification. The
       specification does not fix dom_se, dom_rst_n and dom_clk at e1 and
       e1 + 1 of a system reset, which is listed in the README.
     - Top-level tests los_qactive, los_watchdog, los_sys_reset_1,
       los_sys_reset_2 and los_sys_reset_20, each with x0 or e1 at every edge
       from a-2 to a+6 of two LOS windows and a RUN_SLICE against the model
       after.
   * - L9
     - The seq unit bench took the launch-on-capture train length from the
       design's package function, so a wrong function would have passed it.
     - medium
     - The bench computes the train length T from the specification's rule.
     - make test-unit-seq. A wrong train_length (the peak also with stagger),
       applied to a copy of the package, failed 45 of its 83 tests.
   * - L10
     - wtn_occ_inv_chk did not run under the occ unit bench, whose odd clock
       period tripped its high-length check. Bound there, it also missed a
       runt whose two edges fall in one time step, because its concurrent
       length checks sample the last edge's time before the step.
     - medium
     - The occ bench runs at 15,624 ps, the period of the top-level bench, and
       binds wtn_occ_inv_chk. The checker gained a_level_length, which measures
       every dom_clk level at the edge that ends it.
     - make test-unit-occ, 70 of 70 with the checker. A gate latch opened
       while the clock is high, applied to a copy, failed all 70 tests on
       a_level_length.
   * - L11
     - With one generator on clk_sys and clk_tst, a framer left in a warm-up or
       shift cycle by an ATE end, such as an ABORT with clk_tst parked
       mid-shift, keeps its step enable until clk_tst runs again. A generator
       that took it at clk_sys edges would step at every edge of the next
       LBIST session, and its slices would fail their golden signatures.
     - medium
     - The generator takes each side's controls only while the clock mux is on
       that side alone. The LBIST load and shift pass only with the clk_sys
       gate enabled, the clk_tst gate closed and the ATE scan select clear, the
       system reset only with the same two gates, and the framer's clear, step
       and injection only with the clk_tst gate enabled, the clk_sys gate
       closed and the ATE scan select set.
     - make formal, wtn_fv_prpg, proved unbounded with abc pdr: with the mux
       enables, the session kind and both sides' controls free, the state
       moves at a clk_sys edge only under an LBIST control and at a clk_tst
       edge only under an ATE control. Removing either gate term from a copy
       fails it with a counterexample (mutant rows 188 to 196). Its twins in
       the bound checker wtn_prpg_chk (a_sys_edge_lbist_only,
       a_tst_edge_ate_only, a_stale_ate_held, a_stale_lbist_held) run in every
       simulation. make test-top: ate_end_slice_host and ate_end_slice_reset
       end an ATE session by ABORT, STOP, QACTIVE, a tester reset, a JTAG
       reset and a system reset, at a phase and with clk_tst running or parked
       as drawn from the seed, then run a RUN_SLICE against the model.
       ate_parked_slice parks clk_tst mid-shift, ends the session by ABORT and
       runs a RUN_SLICE with clk_tst still parked and another after it
       restarts, both against the model.
   * - L12
     - A wake abort is seen through the QACTIVE synchronizer, so the sequencer
       announces its x0 one edge ahead, where every other exit is announced
       two edges ahead. The engine had by then issued the operation for the
       shift pulse at x0 and counted the compare due at x0, so a memory took
       an operation at x0 and a read at x0 could set MBIST_FAIL, both of which
       the specification forbids.
     - high
     - The sequencer marks such an exit as late (exit_late). The engine then
       drops the operation already issued before any memory samples it,
       clears the select with it, takes no compare in the cycle that ends at
       x0, and records in MBIST_STATUS2 only operations that reach the bus.
     - make test-top: random_mbist_2 and random_mbist_5 end a session by
       QACTIVE with x0 on a latency-2 compare edge and failed before the
       change (MBIST_STATUS0 set where the model has none). They and the
       wake-abort end of mbist_end_wake pass after it. make formal,
       wtn_fv_mbist, proves no operation at or after x0 with the late exit
       free.
   * - L13
     - The segment of a one-slice session was found in one clock cycle from
       the configuration registers: segment counts by shifts, their running
       sums, the compare with n, and the base and bound. make synth put that
       path 1.09 ns over the clk_sys period.
     - medium
     - The counts and sums are registered from the configuration, which holds
       while a command waits, and the base and bound follow the segment by
       one more register. The segment item starts long after the command.
     - make synth (clk_sys setup slack 2.59 ns before placement), make
       test-unit-mbist (slice_segment) and the one-slice top-level tests.
   * - L14
     - Synthesis left the clock path of every falling-edge flop and the clock
       mux's output OR to Yosys and abc. The netlist had clk_sys through a
       buffer and an inverter to 247 falling-edge flops, and the mux output
       through a buffer to 224 flops of the generator. In the zero-delay
       netlist run the enable flop of each falling-phase gate then changed
       before that gate's latch closed at the same falling edge, so dom_clk[0]
       and dom_clk[2] pulsed one cycle early in the PHASE 0x5 slice, the first
       flop to differ was u_misr.so_fall[3], and make gl failed 9 of 217
       checks with a MISR other than the model's.
     - high
     - Every cell on a clock path is a library cell placed by a clock wrapper.
       The falling-edge flops of each clock take the output of one wtn_clk_inv
       (sg13g2_inv_1), and the mux merges its gated clocks in a wtn_clk_or.
       The flow's insbuf pass is off, so nothing is added between a clock
       cell and the dom_clk ports. syn/check_clocks.py in make synth fails on
       any cell between a clock port or clock cell and a clock pin.
     - make synth (syn/check_clocks.py, 0 faults against 491 on the earlier
       netlist). make gl (every check passes, and the netlist's MISR, PRPG,
       scan-out and gate enables equal the RTL run at every clk_sys edge).
   * - L15
     - The library picks abc's wire-load model by the area of the mapped
       logic. Memory BIST took that area past 317,520 um2 into the 100k model,
       which gives every net about three times the wire capacitance of the 50k
       model, and abc's buffer step split nearly every net of two or more
       loads. make synth gave 44,719 buffers in 86,617 cells and 1.33 mm2, and
       global placement found the cells at 133 % of the free core of the
       1,100 um die.
     - medium
     - Synthesis reads a copy of the typical library held at the 50k model,
       the bin of the block before memory BIST. The engine no longer keeps an
       expected word and mask per read in flight, and the configuration checks
       share one multiplier for the word counts and one for the fit and the
       session length.
     - make synth (51,832 cells, 13,210 of them buffers, 1.00 mm2). make pnr
       on the 1,740 x 1,360.82 um die.
   * - L16
     - make gl ran no memory test. It checked only that the memory test bus was
       known and 0 with dom_mb_rdata undriven, so a netlist fault in the XOR of
       the rising and falling bus registers or in the read sampling would have
       passed. Its unknown check also passed a concatenation to $isunknown,
       which Icarus 13 can report as unknown when every bit is known.
     - medium
     - make gl runs a RUN_SLICE and a two-slice KEYON with memory BIST on two
       testbench memories of different PHASE, one of latency 2 with a stuck-at
       cell, driving dom_mb_rdata, and compares STATUS.MBIST_FAIL, FAIL_MAP,
       MBIST_STATUS0 to MBIST_STATUS2 and each memory's operation counts with
       the model. The unknown checks take declared nets only.
     - make gl (gl_mbist).
   * - L17
     - clk_sys at the specified 15,625 ps, high 7,813 ps and low 7,812 ps,
       stopped the run in wtn_occ_inv_chk within the first microsecond,
       because every dom_clk level was held to half the rise-to-rise time
       (7,812.5 ps) in floating point. No test ran the specified period.
     - low
     - Each dom_clk level is held to the clk_sys level in which it starts,
       both measured in whole femtoseconds (see L23), and the gap between a
       rising-phase and a falling-phase pulse to the whole measured period.
     - make test-unit-occ (the _64mhz tests), make test-top (run_slice_64mhz).
   * - L18
     - An ABORT whose x0 fell one or two edges after the last unload of an
       interval in a diagnostic session stopped the run in wtn_gold_chk. The
       cancel cleared the interval record's ready flag while that interval's
       compare was still in the MISR pipeline, and its consume came with the
       flag low. wtn_gold ignores that consume, and the compare uses the held
       record, so the design was right.
     - low
     - The checker allows one such consume in the two cycles after a cancel
       that found a record ready, and none once a new stream starts.
     - make test-top (diag_abort_unload).
   * - L19
     - After a power-up with tck stopped, the tck-side copy of COMP_STATUS
       took a word the system domain never sent. The request synchronizer and
       request_seen kept their power-up values through the reset, and
       tap_reset falls at the first tck edge, so a request level that powered
       up set was taken at the second.
     - medium
     - Where the destination clock can stop through its reset (the
       COMP_STATUS copy and the network answers), a take waits until the
       synchronizer and request_seen hold levels sampled since that reset.
       The checker's own flags are cleared while the destination settles.
     - make test-unit-tap (status_power_up), make test-unit-sync
       (dst_stopped_reset), make formal (wtn_fv_sync_handshake:stopped_dst).
   * - L20
     - tdo and tdo_en were given output delays against the falling tck edge.
       STA then timed a falling-to-falling path of a whole period, where the
       receiving device samples TDO on the rising edge half a period after
       the launch.
     - medium
     - The output delays refer to the rising tck edge, with the 30 % share
       of the period kept.
     - make synth and make pnr (tdo setup slack 11.31 ns slow and 11.96 ns
       fast after routing, on the extracted wiring, against the rising edge).
   * - L21
     - An ATE session requested while clk_tst was parked since a tester or
       system reset never ran. The framer's resets were caught
       asynchronously but passed on through plain clk_tst stages, so the
       framer took them at the first edges after the restart, ran from its
       earlier state for one or two edges (a spurious overrun or done), and
       came out of reset waiting for a fall of ENTERED that the new session
       never had. The start code was ignored until STOP.
     - high
     - The clk_tst copies of rst_tst_n and of the system reset rise at once
       (wtn_rst_sync with ASSERT_AT_ONCE) and still fall on the fourth
       clk_tst edge after the reset. After any reset the framer is armed by
       ENTERED, which the ended session has cleared before the framer leaves
       the reset.
     - make test-unit-ate (power_up_parked, tester_reset_parked,
       system_reset_parked, tester_reset_entered, system_reset_clocked),
       make test-top (ate_parked_reset_1 to ate_parked_reset_16), make formal
       (wtn_fv_rst_sync).
   * - L22
     - The ended event of a session that ended with clk_tst parked reached
       the framer only at the third edge after the restart, so the next
       session saw COMP_STATUS.RUNNING set at ENTERED, and a framer held in a
       capture cycle raised an overrun that ended it. A system reset with
       clk_tst parked likewise left the running flag visible until the
       restart.
     - medium
     - The ended event is taken as a third reset that rises at once, and the
       system domain ignores the framer's flags that the ended event or a
       system reset finds set until it sees them clear.
     - make test-unit-ate (ended_parked, ended_clocked,
       system_reset_running, system_reset_held), make test-top
       (ate_parked_end_abort, ate_parked_end_stop, ate_parked_sys_shift).
   * - L23
     - Built with a time unit of 1 ns, as is usual, wtn_occ_inv_chk stopped a
       legal run at 64 MHz, because $time read the 7,812 and 7,813 ps clk_sys
       levels as 7 or 8 ns.
     - low
     - The checker takes every time from $realtime in whole femtoseconds,
       and refuses to run when the precision cannot resolve 1 ps.
     - make test-unit-occ (the occ bench's _64mhz tests built with the RTL
       on a 1 ns unit).
   * - L24
     - The timing of make pnr extracted the routed wiring but never gave it
       to the timer, so every routed layout was timed with pin loads and no
       wires. The layout of this RTL reported a fast-corner hold miss of
       0.44 ns on clk_mux_sys that its wiring removes, and hid slow-corner
       setup misses of up to 0.72 ns on the dom_si outputs of the
       falling-phase groups.
     - high
     - The timing step writes the extraction to SPEF and reads it back, and
       syn/check_pnr.py fails on any driven net without extracted wiring.
       The repairs keep 0.3 ns of setup and hold margin, repair once more
       after the antenna repairs, and add hold margin of 0.3 ns at the RAM
       macros and 0.15 ns on clk_mux_sys.
     - make pnr (syn/check_pnr.py: 3 setup failures on the earlier layout,
       60,934 driven nets without wiring with the earlier timing step, and a
       pass on the new layout).
