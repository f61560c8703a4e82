Design review
=============

The plan was reviewed against the requirements before design work, by reviewers
who had no part in it. They worked concrete cases through it and reported the
faults they could show. A second review of the plan added R14 to R17. The table
keeps each failing case, its severity, the fix and the test or run that covers
it.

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
     - Top-level test same_slice: slice 3 alone, last in a KEYON session, after slice 5 and after an aborted slice 5, each equal to the model's signature. The diagnostic rerun is not built yet.
   * - R2
     - A diagnostic rerun inside the failing session doubled it: 80,252 cycles for
       one 256 x 150 slice (limit 40,200), 1,323,166 for a KEYON session with one
       failing slice (limit 1,290,000).
     - high
     - A failing slice ends its session on time. The rerun is a diagnostic session
       of its own after the release, with its own quiesce, PREDICT and irq.
     - Top-level test slice_defects: a failing slice keeps CYCLES equal to PREDICT. The diagnostic session is not built yet, so its half has no test.
   * - R3
     - An interval record of 16 signatures could not locate a fault past pattern
       256 at 1024 patterns, and at chain_len 1 its 33 words arrived after the
       first interval boundary.
     - high
     - One three-word record per interval, streamed one interval ahead. RUN refuses
       a diagnostic configuration whose interval is shorter than one record's
       worst case. A late or bad record ends the session with ERR = OTP.
     - Not built yet (diagnosis). The RUN refusal of a short diagnostic interval is in the reference model's configuration check only.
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
     - The ATE start is a one-shot request, accepted or refused. Every ATE end
       sends an 'ended' event that clears the start bit and resets the framer.
     - Not built yet (ATE compression).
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
     - Not built yet (ATE compression).
   * - R8
     - The abort path kept dom_se high while the domain was reset and clocked, so
       its synchronous reset did nothing, and a programmable settle could push
       isolation release past 24 cycles.
     - high
     - dom_se falls at the pulse boundary with two settle edges before reset. The
       reset settle is fixed. Nothing programmable is on the abort path.
     - Top-level tests abort_phases, abort_capture and abort_early: isolation released 12 cycles after the ABORT write in every phase tried, including every cycle of a capture window, with dom_se low for two edges before reset. The ATE half is not built yet.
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
     - Not built yet (ATE compression). K_MIN is computed in COMP_STATUS and checked by regs_reset at reset values only.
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
     - wtn_sync_handshake unit bench, src_reset_sweep: a source reset at every offset after an accepted word delivers the whole word or nothing, never twice. The TAP itself is not built yet.
   * - R13
     - The forced deselect of a stopped tester clock could cut a runt if the clock
       restarted at that moment.
     - medium
     - The tester parks clk_tst low and does not restart it while an ATE session
       ends. The forced deselect is used only on that path.
     - wtn_occ unit bench, tester_park tests: forced deselect with clk_tst parked, no runt on any dom_clk.
   * - R14
     - In the vehicle tck and clk_tst never run, so synchronous resets leave the
       TAP, segment registers and handshake request flops at random values. A
       request flop that powers up set crosses into clk_sys as a random register
       write or ATE start, and tdo_en may be high.
     - high
     - The TAP and the JTAG and tester control flops that feed clk_sys are reset
       asynchronously. The system domain ignores their requests while their
       synchronized reset is asserted.
     - Not built yet (TAP, ATE framer). The rule is in the specification, and wtn_sync_handshake and wtn_clk_mux carry the asynchronous source reset. The wtn_sync_handshake bench, async_reset_no_clock, holds the source in reset with no source clock and a request flop set at power-up and sees nothing delivered. It would pass without the asynchronous clear too, because the destination synchronizer also resets to 1.
   * - R15
     - A system reset in mid-shift released isolation, hold, bypass and test mode
       at once, while the domain still held scan data that its synchronous reset
       had not yet cleared.
     - high
     - Those outputs reset to asserted and are released at edge r + 10, after
       eight reset-settle pulses on clk_sys, with dom_rst_n still asserted.
     - Top-level test reset_session: outputs asserted during the reset, isolation cleared at r + 10 and dom_rst_n at r + 26.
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
