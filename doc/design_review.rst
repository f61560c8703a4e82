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
     - TESTS_R1
   * - R2
     - A diagnostic rerun inside the failing session doubled it: 80,252 cycles for
       one 256 x 150 slice (limit 40,200), 1,323,166 for a KEYON session with one
       failing slice (limit 1,290,000).
     - high
     - A failing slice ends its session on time. The rerun is a diagnostic session
       of its own after the release, with its own quiesce, PREDICT and irq.
     - TESTS_R2
   * - R3
     - An interval record of 16 signatures could not locate a fault past pattern
       256 at 1024 patterns, and at chain_len 1 its 33 words arrived after the
       first interval boundary.
     - high
     - One three-word record per interval, streamed one interval ahead. RUN refuses
       a diagnostic configuration whose interval is shorter than one record's
       worst case. A late or bad record ends the session with ERR = OTP.
     - TESTS_R3
   * - R4
     - A PREADY timeout retried the record, which abandons an open APB4 transfer
       whose late PREADY then completes another transfer.
     - high
     - A PREADY timeout is final. The transfer stays open until PREADY or reset,
       ERR = OTP is set at once and RUN is refused meanwhile.
     - TESTS_R4
   * - R5
     - COMP_CFG's enable stayed set after an ATE session ended by abort, watchdog,
       QACTIVE or reset, so the domain was quiesced again. An enable written during
       LBIST ran later.
     - high
     - The ATE start is a one-shot request, accepted or refused. Every ATE end
       sends an 'ended' event that clears the start bit and resets the framer.
     - TESTS_R5
   * - R6
     - A system reset alone with an unanswered QREQn raised it, which the protocol
       forbids, and a RUN in the first cycle after reset could request while
       QACCEPTn was still low.
     - high
     - Commands are refused after any reset until QACCEPTn is high, QDENY low and
       the domain reset released. The device's Q-Channel interface is reset with
       rst_sys_n.
     - TESTS_R6
   * - R7
     - The ATE framer started one tester cycle early or late after an asynchronous
       quiesce, shifting every mask load and injection of the session.
     - high
     - The framer waits for a start code on ate_si after the tester has read
       'entered' through the TAP.
     - TESTS_R7
   * - R8
     - The abort path kept dom_se high while the domain was reset and clocked, so
       its synchronous reset did nothing, and a programmable settle could push
       isolation release past 24 cycles.
     - high
     - dom_se falls at the pulse boundary with two settle edges before reset. The
       reset settle is fixed. Nothing programmable is on the abort path.
     - TESTS_R8
   * - R9
     - CYCLES counted from the synchronizer output while the limit is measured at
       the ports, so every session was off by the synchronizer depth. An ATE abort
       has no fixed length in clk_sys cycles.
     - high
     - Edge 0 is the first synchronizer stage sampling QACCEPTn low. PREDICT
       applies to LBIST sessions only.
     - TESTS_R9
   * - R10
     - The ATE capture window was shorter than two mux switches and a staggered
       4 x 4 train, and an overrun let the next pattern shift on a switching mux.
     - medium
     - COMP_CFG refuses K below K_MIN. An overrun holds the framer and ends the
       session through the abort path.
     - TESTS_R10
   * - R11
     - The phase-shifter separation was sized for 256 patterns, while RUN accepts
       32 x 1024, which takes 4,920,000 PRPG steps.
     - medium
     - The smallest separation exceeds 4,920,000 steps.
     - TESTS_R11
   * - R12
     - A JTAG reset just after Update-DR could tear the word crossing to the system
       domain.
     - medium
     - A handshake whose source is reset in mid-transfer delivers nothing.
     - TESTS_R12
   * - R13
     - The forced deselect of a stopped tester clock could cut a runt if the clock
       restarted at that moment.
     - medium
     - The tester parks clk_tst low and does not restart it while an ATE session
       ends. The forced deselect is used only on that path.
     - TESTS_R13
   * - R14
     - In the vehicle tck and clk_tst never run, so synchronous resets leave the
       TAP, segment registers and handshake request flops at random values. A
       request flop that powers up set crosses into clk_sys as a random register
       write or ATE start, and tdo_en may be high.
     - high
     - The TAP and the JTAG and tester control flops that feed clk_sys are reset
       asynchronously. The system domain ignores their requests while their
       synchronized reset is asserted.
     - TESTS_R14
   * - R15
     - A system reset in mid-shift released isolation, hold, bypass and test mode
       at once, while the domain still held scan data that its synchronous reset
       had not yet cleared.
     - high
     - Those outputs reset to asserted and are released at edge r + 10, after
       eight reset-settle pulses on clk_sys, with dom_rst_n still asserted.
     - TESTS_R15
   * - R16
     - After a forced deselect of a parked tester clock, the tester-side mux
       enable stayed set, and a restarted clk_tst merged pulses into the
       functional dom_clk.
     - high
     - The forced deselect clears the tester enable asynchronously. It is set
       again only through clk_tst synchronizers.
     - TESTS_R16
   * - R17
     - A QACTIVE that rose together with the accept was seen one cycle before the
       session owned the domain, and an edge-triggered wake abort lost it, so the
       session ran for up to 20 ms while the domain was needed.
     - high
     - QACTIVE is a level, acted on in every owned cycle including the first.
     - TESTS_R17
