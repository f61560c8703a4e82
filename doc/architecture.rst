Watton-LBIST design description
===============================

One Watton-LBIST instance serves one digital domain. It is a set of counted
state machines in the system clock domain, a tester-clock half for ATE
compression, and a JTAG half for the TAP and the register network. The domain
sees a scan interface, four gated capture clocks and the test-mode controls.
The rest of the chip sees an APB4 slave, an APB4 master to the OTP controller,
a Q-Channel, two fault lines and an interrupt.

Block diagram
-------------

::

                 APB4 slave            TAP (tck)
                     |                     |
                 +---v---------------------v---+
                 |           wtn_acc           |----> irq, fault_det, fault_inf
                 +--------------+--------------+
                   wtn_ctrl_if  |
   OTP APB4   +-----------+  +--v----------------+  +-----------+
   <--------->| wtn_gold  |<>|      wtn_seq      |<>|  wtn_qch  |<---> Q-Channel
              +-----------+  +--+-----+-----+----+  +-----+-----+
                                |     |     |             |
                    wtn_prpg_if |     |     | wtn_occ_if  +----> dom_rst_n
                        +-------v-+   |   +-v--------+
                        | wtn_prpg|<--|---| wtn_occ  |----> dom_clk[3:0]
                        +----+----+   |   +----^-----+
                             |        |        | clk_sys, clk_tst
                   dom_si <--+        |        |
                                      | wtn_misr_if
                 +-----------+   +----v------+
                 | wtn_xctl  |-->| wtn_misr  |<---- dom_so
                 +-----+-----+   +-----------+
                       |  wtn_mask_if
                       +----> dom_test_mode, dom_iso_en, dom_hold_en, dom_mem_bypass

   wtn_prpg runs on the clock mux output of wtn_occ (the arrow between them);
   tester domain: wtn_ate with its framer, wtn_dec (ate_si into wtn_prpg) and
   wtn_cmp (dom_so -> ate_so); diagnosis: wtn_diag with its capture buffer
   behind wtn_ram_1p.

Units
-----

==========  ========  ==================================================================
Unit        Domain    Function
==========  ========  ==================================================================
wtn_acc     system,   APB4 register file, command port to the sequencer, FAULT and IRQ
            JTAG      registers. The TAP (wtn_tap), the register network (wtn_net
                      with four wtn_sib cells) and their crossings to and from clk_sys.
wtn_seq     system    Session engine: command decoder with the RUN and ATE request
                      checks (wtn_seq_cmd), configuration check and PREDICT
                      (wtn_seq_predict), ATE session control (wtn_seq_ate), slice,
                      pattern, window and shift counters, slice load, abort, the
                      diagnostic rerun, status and errors.
wtn_qch     system    Q-Channel controller, denial and retry, timeouts, watchdog,
                      dom_rst_n sequencing and the reset lockout.
wtn_xctl    system    Test mode, isolation, hold and bypass outputs, per-slice chain mask,
                      static ATE mask.
wtn_prpg    system,   64-bit PRPG, phase shifter and the registered scan-in stage, shared
            tester    by LBIST and ATE decompression. Runs on the clock mux output, and
                      the mux's gate enables decide which side's controls it takes.
wtn_misr    system    Registered scan-out stage, chain mask, space compactor, MISR,
                      interval snapshots, golden and interval compares.
wtn_occ     system,   Glitch-free clock mux, four group clock gates, capture trains,
            tester    stop at a pulse boundary, stopped tester clock detector.
wtn_gold    system    APB4 master to the OTP, record fetch and prefetch, CRC-32, retries.
wtn_diag    system    Diagnostic schedule, first failing interval, DIAG result and the
                      150 x 160-bit capture buffer.
wtn_ate     tester,   ATE framer: start code, pattern periods, tst_shift, capture request
            system    and overrun, and every crossing between clk_tst and clk_sys.
wtn_dec     tester    Injection of the eight ATE channels at stages 8k of the shared PRPG,
                      and the framer's clear and step passed on to it. No state.
wtn_cmp     tester    Pattern mask word, static ATE mask and the 160-to-8 XOR compactor.
wtn_mbist   system    March and address-line tests on the memory test bus.
==========  ========  ==================================================================

The wrappers are wtn_sync (level synchronizer), wtn_sync_pulse (toggle pulse
synchronizer), wtn_sync_handshake (request and acknowledge with a held data
word), wtn_rst_sync (reset synchronizer), wtn_clk_gate (latch-based clock gate,
sg13g2_slgcp_1 on IHP SG13G2), wtn_clk_gate_fall (the same gate on the
inverted clock, sg13g2_inv_1 and sg13g2_slgcp_1), wtn_clk_or (clock merge,
sg13g2_or2_1), wtn_clk_inv (clock inverter, sg13g2_inv_1), wtn_clk_mux
(glitch-free two-clock mux) and wtn_ram_1p (single-port RAM, IHP
RM_IHPSG13_1P_256x64 macros in synthesis). The bound checker of each unit is
wtn_<unit>_chk in rtl/chk.

Every cell on a clock path is a library cell that a clock wrapper places by
name, so no clock logic is left to synthesis. The falling-edge flops of each
clock are written as rising-edge flops on one inverted copy of it from
wtn_clk_inv: clk_sys_n in wtn_top for wtn_misr, wtn_occ, wtn_clk_mux and
wtn_mbist, the inverted clk_tst in wtn_clk_mux, and the inverted tck in wtn_tap
for tdo. The falling-phase group gates keep the inverter of their own wrapper.
wtn_clk_mux merges its two gated clocks in a wtn_clk_or, as wtn_occ merges the
rising and falling gate of each group.

Clock domains and crossings
---------------------------

clk_sys, clk_tst and tck are asynchronous to each other. Every crossing goes
through a wrapper, except the controls of the shared PRPG, which the state of
the clock mux gates instead (see Shared generator).

==========================  ==========================  =============================
Signal                      Crossing                    Wrapper
==========================  ==========================  =============================
qaccept_n, qdeny, qactive   port to system              wtn_sync, two stages
rst_sys_n, rst_tst_n,       port to each domain         wtn_rst_sync, two stages
trst_n
stopped-clock detect        tester to system            inside wtn_clk_mux
mux select                  system to tester and back   inside wtn_clk_mux
COMP_CFG, segment words     JTAG to system              wtn_sync_handshake
network answers             system to JTAG              wtn_sync_handshake
network busy and its echo   system to JTAG and back     wtn_sync, two stages
JTAG reset (jtag_reset)     JTAG to system              wtn_rst_sync, pulse catching
COMP_STATUS                 system to JTAG              wtn_sync_handshake, refreshed
capture request             tester to system            wtn_sync_handshake
ATE running, done, overrun  tester to system            wtn_sync, edge detected
rst_tst_n as tst_reset      port to system              wtn_rst_sync
entered                     system to tester            wtn_sync
capture_ack, ended          system to tester            wtn_sync_pulse
PRPG load, shift, reset     system to mux clock         none, gated by the mux state
PRPG clear, step, inject    tester to mux clock         none, gated by the mux state
==========================  ==========================  =============================

Configuration that a slower domain writes is quasi-static. It changes only
while the unit that reads it is idle, and the enable that starts that unit
crosses after the data.

A handshake whose source is reset in mid-transfer delivers the whole word or
nothing, never a torn word and never one twice, because the destination takes
a word only on a request that stays valid through its synchronizer and drops a
delivery that meets the synchronized source reset. The source holds its
reset for four of its own edges, the largest ratio of a source clock to its
destination clock (clk_sys to tck), because a shorter reset can end before a
slow destination has seen the cut request, and the source would then take a
new word while the cut one could still be delivered and acknowledged in its
place. A reset of the destination
alone loses nothing. Its acknowledge is not reset and is raised only when a
delivery is sampled outside that reset, so a word pending across the reset is
delivered after it and one already delivered is not delivered again. Its busy
flag follows the request and the acknowledge through that reset, so the source
also takes a new word while the destination is reset, and the word is
delivered once the reset ends.

wtn_sync_pulse clears its toggle and its destination side together on a source
reset, so every flop of it is known after the power-up resets. The source reset
reaches the destination through a flop set asynchronously and two plain stages,
so it is seen while clk_tst is parked. The toggle is cleared one source edge
after the flop that sets the catch, so the synchronized reset is up no later
than the cleared toggle reaches the edge detect. It holds the synchronizer and
the edge detect at 0 and masks the output up to the third destination edge
after the first source edge out of the reset. An event sent from that source
edge on waits in the toggle and arrives at the sixth destination edge after it
at the latest. A second event must wait for the fourth destination edge after
that source edge, since two toggles during the hold would cancel. A destination
reset leaves the pair running and only masks the output, so an event sent in
the first destination cycle after it arrives. An event in flight when either
side is reset may be lost.

The JTAG reset reaches clk_sys through wtn_rst_sync with CATCH_PULSES set, which
catches a trst_n pulse shorter than a clk_sys period in two flops set
asynchronously and releases it through two plain stages. The clk_tst copies
of rst_tst_n, of the system reset and of the ended event in wtn_ate also set
ASSERT_AT_ONCE, which adds the catch flop to the output. They rise at once, so
a framer whose clock was parked through the reset takes it at its first edge
instead of running from the state held before it. The JTAG and tester
control flops that feed the system domain are
reset asynchronously (see the reset section of the interface specification),
and the system domain ignores their requests while their synchronized reset is
asserted.

The tester-side enable of wtn_clk_mux is cleared asynchronously by the forced
deselect, and it can be set again only through clk_tst synchronizers. A tester
clock restarted after a session ended on a parked clock therefore cannot put a
pulse on dom_clk. The forced deselect is taken only while ate_sel_tst is low, so
a capture switch with a running tester clock waits for tester edges. A tester
reset does not lift the block, because its synchronized copy in clk_sys outlasts
the reset by two edges, in which a restarted clk_tst may already have taken the
request that the force cut. The switch counts of the clk_sys side have no reset of their
own. A system reset that comes inside a tester reset, with no request for three
edges, finds the tester gate held closed and saturates them, so the netlist
started from unknown values leaves reset with the clk_sys gate open.

The stopped-clock detector in wtn_occ counts clk_sys edges since the last tester
edge seen through the toggle synchronizer of the mux. It runs at all times, so
for a clock parked before an end cause the count has already expired when the
cause comes. clk_tst is taken for stopped at the fourth edge in a row without a
tester edge. The rising edges of a 24 MHz clk_tst are 2.67 clk_sys cycles apart
and reach the count at most four edges apart when one synchronizer sample
resolves late, so a clock in the specified range is never taken for stopped. A
clk_tst below about 21 MHz would be. The short count is what keeps a clock that
stops in the middle of a switch inside the abort limit. The switch is then
forced no later than r + 8, with r the first clk_sys edge after the last tester
rise, which is a + 12 at the latest.

x0 of an ATE exit stays at the edge that samples on_sys, and the reset-settle
pulses start at x0 + 3 as in LBIST. An earlier x0 would clear dom_se while a
tester pulse can still pass, because the system side learns that the tester gate
has closed only through the synchronizers that also end the switch. The ATE exit
therefore gets the same eight reset pulses with dom_se low as the LBIST exit.

The force closes the tester gate latch while clk_tst is low. A clk_tst that
restarts within the setup and hold window of that latch at the force can leave a
shortened tester pulse. No clk_sys decision can be made synchronous to a clock
that does not run, so the design narrows the window to the latch and does not
remove it.

Unit interfaces
---------------

The units talk through SystemVerilog interfaces with modports. "Sampled at edge
e" has the meaning of the interface specification.

wtn_ctrl_if
  wtn_acc holds cfg, which changes only while STATUS.BUSY is clear. A CMD write
  raises cmd_valid with cmd from its access phase until cmd_done is sampled.
  cmd_done is a one-cycle strobe with cmd_refused, and wtn_acc completes the APB
  transfer in that cycle. status, err, predict, cycles, fail_map and diag are
  registers of wtn_seq. The ev_* strobes set the sticky FAULT and IRQ_STATUS
  bits at the edge that samples them, so ev_done is sampled at edge E together
  with the rise of qreq_n. wtn_misr drives misr_value.

wtn_gold_if
  fetch with fetch_slice appends one record set (seed and final signature
  record) to a two-entry queue that wtn_gold fills in order. rec_ready marks the
  head as finished, rec_error tells whether it failed, and consume pops it.
  cancel drops the queue while an open transfer still completes. err_now is a
  strobe on every final failure. The interval records of a diagnostic session
  stream through their own two-entry buffer. wtn_gold finishes a record set
  within (RETRIES+1) x 11 x (PREADY_TIMEOUT+2) + 16 cycles of its fetch strobe.

  int_start with int_slice and int_count empties the interval buffer and starts
  a stream of int_count records. wtn_gold fetches record k as soon as a buffer
  entry is free, so it holds records k and k+1 while interval k runs, and a
  record is finished within (RETRIES+1) x 3 x (PREADY_TIMEOUT+2) + 16 cycles of
  its entry becoming free. int_ready, int_error and int_sig show the head
  record, and int_consume pops it. int_primed is sampled low at the edge after
  int_start and rises when the first min(2, int_count) records have finished.
  A record that fails (retries spent, or a PREADY timeout, which is final) ends
  the stream, is delivered with int_error, and also raises int_primed. A late
  record is seen by wtn_seq as int_ready low at its compare. wtn_gold never
  holds the session, and it keeps fetching in order until cancel or the next
  int_start.

wtn_prpg_if
  wtn_prpg runs on the clock mux output, so an edge e below is an edge of that
  output. Which controls it takes at an edge is given in Shared generator.

  ===========  ========  =======  ==================================================
  Signal       From      Clock    Meaning
  ===========  ========  =======  ==================================================
  load         wtn_seq   clk_sys  Sampled at e, sets the PRPG to step(seed) and the scan-in register to PS(seed).
  seed         wtn_seq   clk_sys  The slice's seed, read with load.
  shift        wtn_seq   clk_sys  Sampled at e, sets the scan-in register to PS(state) and steps the PRPG.
  ate_clear    wtn_dec   clk_tst  The framer's mask-load cycles. Sampled at e, clears the PRPG and the scan-in register.
  ate_step     wtn_dec   clk_tst  The framer's warm-up and shift cycles. Sampled at e, sets the scan-in register to PS(state) and the PRPG to step(state) XOR ate_inject.
  ate_inject   wtn_dec   clk_tst  ate_si[k] at stage 8k while ate_step is high, otherwise 0.
  sys_open     wtn_occ   clk_sys  The clk_sys gate enable of the clock mux (on_sys).
  tst_open     wtn_occ   clk_tst  The clk_tst gate enable of the clock mux.
  ate_session  wtn_seq   clk_sys  The ATE scan select, set when the mux first reaches clk_tst in an ATE session, cleared at x0 and by a system reset.
  scan_in      wtn_prpg  mux      The scan-in register. It drives dom_si.
  state        wtn_prpg  mux      The LFSR, read by the bound checker.
  ===========  ========  =======  ==================================================

wtn_misr_if
  load clears the MISR and takes the golden signature. unload sampled at e
  registers dom_so at e, and the MISR steps at e+1. pattern_last,
  interval_last and slice_last come with a pattern's last unload strobe.
  final_done and interval_done are registered at e+2. interval_unload comes with
  every unload strobe of pattern 16k+15. capture_valid is registered at e, so an
  unload sampled at e gives capture_valid sampled at e+1, and capture_data then
  holds the masked dom_so registered at e, which is the word the MISR takes at
  e+1. capture_data keeps that value until the next unload.

wtn_diag_if
  wtn_diag takes interval_done and interval_fail only between session_start and
  session_end. It writes the capture buffer row in the cycle that samples
  capture_valid with its unload marked by interval_unload. The row counter
  restarts after the capture of the unload marked pattern_last and at
  session_start. ev_diag is session_end gated by pending, so IRQ_STATUS.DIAG is
  set at the edge that samples session_end, which also registers result and
  clears pending. read sampled at e registers the
  RAM row and the word select at e, and read_data is valid in the cycle that
  ends at e+1. A read never meets a write, because wtn_acc_regs refuses
  DIAG_DATA while STATUS.BUSY is set.

wtn_mask_if
  The per-slice chain mask, loaded at the slice load, and the static ATE mask.

wtn_occ_if
  func sampled at e makes every group clock free-running from e+1. shift
  sampled at e gives one pulse on every group at e+1. capture sampled at e
  starts the train, whose cycle t pulses at e+1+t. With CFG_CAPTURE.LAUNCH set
  the train is one cycle with every unmasked group, and wtn_seq raises capture
  in the cycle that ends at the launch edge a, so the one pulse is at a+1.
  stop sampled at e allows no
  further clk_sys pulse from e+1 on, and wins over a shift sampled at the same
  edge. These four act while on_sys is high, and stop does not act on tester
  pulses. Each group enable is registered on its own clock and masked by its
  own side of the mux, so every pulse is a whole period of its clock.

  ate_sel_tst sampled high at e, with no train busy and func and capture low,
  starts the switch to clk_tst, and on_sys falls after e. With clk_tst at
  32 MHz, ate_on_tst is first sampled high between e+6 and e+8. While the mux
  is on clk_tst, tst_shift sampled high at tester edge n gives one pulse on
  every group at tester edge n+1, and no other tester edge pulses.

  ate_sel_tst sampled low at e starts the switch back, also in the middle of a
  switch to clk_tst. A tst_shift sampled before the tester half has seen the
  request fall still pulses, for at most two tester edges. on_sys rises when
  the tester half has been seen closed and two tester edges after the fall
  have been seen, so no tester edge can reach dom_clk any more. With clk_tst at
  24 to 32 MHz, on_sys is first sampled high no later than e+11. When
  ate_sel_tst is low and four clk_sys edges in a row have seen no tester edge,
  the switch is forced. The tester gate is then blocked asynchronously and
  on_sys is set at once, so on_sys is first sampled high no later than r+8,
  with r the first clk_sys edge after the last tester rise. The block is lifted
  through clk_tst synchronizers, after two tester edges have been seen since
  the force. A capture round trip, from ate_sel_tst sampled low to ate_on_tst
  sampled high with ate_sel_tst raised W cycles after on_sys, takes W + 14 to
  W + 18 clk_sys cycles. These figures are measured by make test-unit-occ.

wtn_ate_if
  cfg is held by wtn_seq from the accept until after ended, and the tester
  domain reads it as quasi-static. wtn_ate arms the framer on a rise of entered
  and resets it on ended, and on a system reset through a tester-domain copy of
  the synchronized system reset caught asynchronously, because a system reset
  sends no ended. running is a level, and capture_req, done and overrun
  are one-cycle clk_sys strobes, all dropped while tst_reset is high. The
  capture request leaves the framer at the tester edge of the period's last
  shift pulse, and wtn_seq samples capture_req at the fifth or sixth clk_sys edge
  after it. The framer takes capture_ack at the third or fourth clk_tst edge
  after the clk_sys edge that samples it. With the last capture edge K - 1
  tester cycles after the last shift pulse, the system side has
  K - 5 tester cycles less six clk_sys cycles from capture_req to capture_ack in
  the worst case. At 32 MHz and 64 MHz the unit bench measures 2.0 to 2.5 tester
  cycles from the last shift pulse to capture_req, and at K = 15 it sees no
  overrun with up to 19 clk_sys cycles from capture_req to capture_ack
  (make test-unit-ate).

wtn_occ_if (tester side)
  tst_shift is a clk_tst register of wtn_ate, high in exactly the shift cycles
  of the framing table, so the pulse of shift j follows at the next tester edge.

wtn_seq in ATE and diagnostic sessions
  ate_sel_tst is combinational. It falls in the cycle in which wtn_seq sees an
  end cause or a capture request, so wtn_occ samples it low at the edge a of an
  ABORT, one edge before the register follows. A switch to clk_sys counts as
  complete at an edge that samples on_sys high with ate_sel_tst low, and a switch
  to clk_tst at an edge that samples ate_on_tst high with ate_sel_tst high.
  capture_ack is a strobe in the cycle that ends at that edge. entered falls one
  edge after the end cause, and scan_select one edge after x0. slice_fail comes
  in the cycle of ev_fault_det, released in the last cycle with BUSY set, and
  session_end in the cycle of ev_done. interval_compare is high while a
  diagnostic session is BUSY, and int_consume comes with interval_done.

wtn_tap (inside wtn_acc)
  cfg_valid is high for the tck cycle of Update-DR under COMP_MODE, with
  cfg_word the shifted word, and the update is taken at the edge that leaves
  that state when cfg_ready is high. tap_reset is a tck register, set
  asynchronously by trst_n and high while the controller is in
  Test-Logic-Reset. It is the asynchronous source reset of the COMP_CFG
  handshake and the synchronous reset of the tck side of the COMP_STATUS
  crossing. COMP_CFG has no update stage, since the handshake holds the word
  until it is delivered. In clk_sys, ctrl.ate_request is the handshake's delivery
  strobe with ctrl.ate_cfg, and ctrl.jtag_reset is tap_reset through the pulse-catching
  reset synchronizer, which also resets the COMP_STATUS source so that no copy held
  across a JTAG reset reaches tck afterwards. The COMP_STATUS source offers the
  current value whenever the handshake is idle. The tck side of these two
  crossings is reset only through tck, so with tck stopped it can at most hold
  back a status copy, never issue a request.

wtn_net (inside wtn_acc)
  wtn_tap drives select (IJTAG_ACCESS), capture, shift and update from its
  state, and takes tdo from SIB0 in Shift-DR. The SIBs, the segments and the
  tck-side flops of the network are reset asynchronously by trst_n and
  synchronously by tap_reset. At the edge that leaves Update-DR the words of the
  segments that were open go out in one request of a handshake whose source is
  reset asynchronously by tap_reset. The update is dropped while a transfer is
  outstanding or while the synchronized busy level is high. In clk_sys the
  engine takes the words in SIB order, presents each in-range word on the
  network port of wtn_acc_regs (net_valid held with net_write, net_addr and
  net_wdata until net_ready, answered by net_rdata and net_error), and offers
  the answers to a second handshake back to tck. The engine finishes a
  delivered request even when jtag_reset rises, so a command in progress is
  always answered, and drops the answer. Its busy level is set by a delivery,
  by the engine and the answer handshake, for four cycles after a system reset,
  and stays set until its echo from tck has been seen. The tck side therefore
  sees every busy period and ends a transfer with ERR when busy falls without
  an answer, which is how a system reset shows.

  wtn_acc_regs starts a network access only in a cycle with no APB access
  phase, and a started access holds its place. The command port belongs to the
  side that presented a waiting command until cmd_done. One write reaches the
  registers per cycle, and at most one of the two ports strobes diag.read per
  cycle, with read_word of that port. A command waiting at the port locks the
  configuration registers for both ports.

Launch-on-shift
---------------

Launch-on-shift reuses the capture path of launch-on-capture. The package
gives each LBIST window its train length, window length and the window step of
the first train cycle (SE_SETTLE in LOC, 0 in LOS), and wtn_seq latches the
three at the accept of a RUN, so a window's steps, the dom_se rise and PREDICT
come from the same values. wtn_occ builds a one-cycle train with every unmasked
group from the same configuration. ATE windows and K_MIN keep the LOC functions
whatever LAUNCH holds, and wtn_seq_cmd refuses an ATE start with LAUNCH set, so
wtn_occ never sees launch set in an ATE session. The checks at RUN are in
wtn_seq_predict, which refuses LAUNCH with STAGGER.

The abort path needs nothing new. x0 clears dom_se and stops the clock
controller in the same cycle as in LOC, so a capture pulse is issued only when
x0 is later than the launch edge, and a pulse once enabled completes.

Staggered shift
---------------

Each group clock is the OR of two latch-based gates: the release 1.0 gate on the
mux clock, whose enable is registered on the rising clk_sys edge, and a gate on
the inverted mux clock, whose enable is registered on the falling edge. The
falling enable of a shift is the same request that sets the rising enable, taken
half a period into the cycle, so a falling-phase group pulses half a period
before the rising-phase groups and the sequencer's windows, counters and PREDICT
stay as they are. The gap of one whole period between a falling and a rising
pulse of a group is kept by an interlock in wtn_occ, not by the sequencer's
window spacing, so it holds at an exit, an abort and a system reset whatever
the phase. wtn_misr samples the chains of falling-phase groups on the falling
edge and takes the sample into its scan-out register on the next rising edge,
so the MISR, the capture buffer and the diagnosis see the same data for every
PHASE. The refusals are in wtn_seq_predict (with LAUNCH) and wtn_seq_cmd (ATE).

Test points
-----------

The test-point words travel with the chain mask. wtn_gold reads the 10-word
seed record when CFG_TP.TP_ENABLE is set and otherwise gives all-zero enables
and an all-ones observation mask, so with TP_ENABLE clear the observation
register is 0 by construction and the MISR steps as in release 1.0. wtn_seq
hands both words to wtn_xctl with the chain mask at the slice load. wtn_xctl
drives dom_tp_en: the slice's enables from the slice load, ATE_TP from edge 3
of an ATE enter, and 0 from x0 and in reset. wtn_occ reports each group's
capture pulses, and wtn_misr, which already samples dom_so, samples each
group's observation points at its capture pulses (the last one of a train
remains), masks them, and XORs the register through the observation compactor
table into the first MISR step of the next window. wtn_diag keeps the register
of the captured interval beside the capture buffer and returns it as read word
5 (DIAG_OBS). The prefetch budget check in wtn_seq_predict takes 13 words with
TP_ENABLE set.

Shared generator
----------------

One LFSR, the PRPG phase shifter and one scan-in register in wtn_prpg load the
chains in LBIST and in ATE sessions. The decompressor's own LFSR, its
phase-shifter table and the multiplexer at dom_si are gone, so dom_si is always
the scan-in register. wtn_dec keeps the injection of the eight channel bits at
stages 8k and passes on the framer's clear (mask-load cycles) and step (warm-up
and shift cycles). It has no state of its own. The LBIST stream is that of
release 1.0, and no configuration bit brings back the separate decompressor.
ATE channel data encoded for release 1.0's decompressor load other values now
and must be encoded again.

wtn_prpg is clocked by the output of the clock mux, ahead of the group gates,
so it takes the edges that the domain's clock is made from.

================================  =======  ====================================================
Session and phase                 Clock    Generator
================================  =======  ====================================================
Functional mode                   clk_sys  Holds. A system reset clears it.
LBIST, every kind                 clk_sys  Loads the seed at the slice load, steps once per shift edge and holds in capture windows and between slices, as in release 1.0.
ATE quiesce and entry             clk_sys  Holds.
ATE mux switch, either way        none     No edge.
ATE start-code wait               clk_tst  Holds.
ATE mask load                     clk_tst  Cleared at each mask-load edge, the LFSR and the scan-in register to 0.
ATE warm-up and shift             clk_tst  Steps with injection.
ATE capture window                clk_sys  Holds.
ATE exit                          clk_sys  Holds.
================================  =======  ====================================================

Which side may move the generator follows from the mux's two gate enables,
sys_open for clk_sys and tst_open for clk_tst. Let sys_side be sys_open AND NOT
tst_open and tst_side be tst_open AND NOT sys_open. The LBIST load and shift
pass only on sys_side with ate_session clear, ate_session being the sequencer's
ATE scan select. The system reset passes only on sys_side. The framer's clear,
step and injection pass only on tst_side with ate_session set.
Each enable is low and still while the other clock drives the mux. A framer
left with a stale step enable by an ATE end (ABORT, STOP, QACTIVE, a tester
reset, a JTAG reset, a system reset or clk_tst parked mid-shift) therefore never
steps the generator on clk_sys, and the LBIST controls never act at a clk_tst
edge. What each reset leaves in the generator is given in the reset section of
the interface specification.

The constraints declare the clk_sys to clk_mux_tst and clk_tst to clk_mux_sys
paths false, because by the gating above they carry no event into the
generator. ate_session changes only while the framer issues no control or the
mux is on clk_sys. A system reset is the exception, because it clears
ate_session at once and may cut a tester step, which the next seed load or
mask-load clear makes harmless. The generator's own paths from one mux clock to
the other are declared false as well, because a switch leaves both gates closed
for at least two edges of each clock. clk_sys to clk_mux_sys and clk_tst to
clk_mux_tst are timed.

Memory BIST
-----------

wtn_mbist is a unit of the system domain, on clk_sys and the synchronized
system reset. It issues the March program and the
address-line tests of the interface specification on the memory test bus and
compares the read data. It takes its timing from the sequencer's shift strobes
and the clock controller's group pulses, so it needs no clock of its own and
no crossing, and it holds no RAM.

==============  ===================  ============================================================
Interface       Units                Carries
==============  ===================  ============================================================
wtn_mbist_if    wtn_seq, wtn_mbist   From wtn_seq the session start with its kind and segment n, the results clear, the shift strobe of each operation edge and an early copy one cycle ahead of it, the slice loads with their index and the exit two edges ahead of x0. Back to it the failing-compare event with its slice, the stop request of STOP_ON_FAIL and the end of the last item.
wtn_occ_if      wtn_occ, wtn_mbist   The capture pulse of each group at the edge that ends the cycle, and the same one cycle earlier (capture_early), so that the compare pipeline counts the capture pulses of the selected memory and the bus of a falling-phase memory is cleared on the rising edge before them.
wtn_ctrl_if     wtn_acc, wtn_mbist   The memory BIST registers and CFG_SHIFT.PHASE in cfg, and back STATUS.MBIST_FAIL and MBIST_STATUS0 to MBIST_STATUS2. wtn_seq gives STATUS.MBIST_SEGS and sets FAULT.DET from the failing-compare event.
==============  ===================  ============================================================

wtn_seq_predict gains the configuration checks. wtn_pkg gains the addresses and
field layouts, wtn_acc_regs and wtn_net the registers and their segment ranges,
and the C header the registers.

The engine walks the list of items with an item counter and counts each item's
select edge, operations and tail on the shift strobes. At the start of an item
it takes the memory's group, phase, width and latency. The address counter runs
up or down between a base and a bound, which for a segment follow from n by
shifts, and the element and operation counters step through MBIST_ELEM0 to
MBIST_ELEM7. The written and expected words come from the background, which for
the checkerboard is address bit 0 XOR bit 0 of the data bit's index. An issue register takes the bus value of an operation edge at the clk_sys edge
two edges before it, from the early shift strobe. Every bus line is the XOR of a
rising-edge and a falling-edge register, and at each edge the register of that
edge's kind either holds or takes the issue register XOR the other one, so
every change of a line is launched by one flop on the edge kind that the launch
rule of the interface specification asks for. The two never change at one
edge, so the XOR does not glitch. For a rising-phase memory the rising register
moves every cycle. For a falling-phase memory the falling register moves one
period before each shift pulse, and the rising register only in the cycle
before a capture pulse of its group (from capture_early) and after the exit, so
over a window without pulses of its group the lines hold. Each select bit makes
the same choice from its memory's phase. A cleared bus keeps the phase and group
of the memory that it deselects, so the select and the shared lines of that
memory fall on the same edge. The shared lines are also forced to 0 at the
outputs while no select bit is set.

Reads in flight sit in a two-entry pipeline with their position only. The
expected word and the width mask are formed again at the compare from that
position and the configuration, which holds through the session. The pipeline
advances at each clock edge of the selected memory's group as
wtn_occ reports it, so a read that straddles a capture window or a slice
boundary is compared at the right edge. At a read's L-th edge dom_mb_rdata is
registered on the edge of that pulse, and a falling-edge sample is registered
again on the next rising edge, as wtn_misr does with dom_so. The XOR and its
reduction are registered, and the failing-compare event reaches wtn_seq within
three edges of the compare edge. A failure at the last shift edge of a slice
therefore still ends a STOP_ON_FAIL session at the next slice load, four edges
later. The first-failure registers and FAULT.DET are set within the eight
cycles that the specification allows. x0 clears the issue enable in the cycle
in which it is decided. The synchronized system reset holds the bus at 0 while
it clears the two bus registers, which it reaches on different edges.

The checks sit in wtn_seq_predict beside the existing ones and use its five
stages, so the verdict comes in the same cycle as before. Stage 1 takes the
fields and checks their ranges, sums the OPS fields, walks the program's
operations for the read rule (a prefix scan of a two-bit state over at most 32
operations) and finds A_m and log2(SEG_WORDS) by priority encoders. Every
item runs OPS_total operations per word, so one multiplier serves both kinds of
session. Stage 2 sums WORDS_m over the enabled memories for a KEYON session, and
for a one-slice session takes the largest min(SEG_WORDS, WORDS_m), the larger
latency breaking a tie, which is the longest segment item whenever the fields
are valid. It also sums the select and tail edges of the items and the
address-line items. Stage 3 multiplies the word count by OPS_total, 15 by 6
bits, adds those edges, and multiplies N into the (P+1) x C of stage 2. Stage 4
compares, and takes N x the slice length for PREDICT from the same N multiplier,
which stage 3 no longer needs. Stage 5 folds the result into cfg_ok. No stage
divides. STATUS.MBIST_SEGS comes from the same shifts and adders on the
registers, registered once.

The segment index n = i mod NSEG of a one-slice session is formed while its
command is checked, by five conditional subtractions of 16, 8, 4, 2 and 1 times
NSEG from the slice index i, which is below 32. MBIST_STATUS2.SEGMENT takes n
when the command is accepted, so that it holds n also after a session that
issues no operation. The segment's memory follows from comparing n with the
running sums B_m, and its base and bound from shifts.

The constraints will time the six bus ports against clk_mux_sys and
clk_mux_sys_fall at every dom_clk port with the 30 % share of the other ports,
because GROUP and PHASE choose the clock at run time. Paths between a
falling-phase shift pulse and a capture pulse of the same group, in either
order, are at least two and a half periods long, since whole periods without a
pulse separate the two kinds (see Staggered shift). They get a multicycle
exception with that reason and are not declared false, because they are real
paths.

Where the plan is silent, the specification chooses as follows.

* A read whose data would come after the last shift edge of a KEYON slice is
  compared in the next slice, because no dom_clk pulse reaches the memory
  between slices and every shift edge stays usable. A one-slice session counts
  the tail in its fit check instead, because the domain is reset after it.
* A read is compared at the memory's L-th clock edge, capture pulses included,
  because a memory's read path moves at every edge of its clock.
* The memory under test stays selected, with no operation, through capture
  windows and slice boundaries, because an unselected memory takes its
  functional port, whose scan data could write over the cells under test at a
  capture pulse.
* Every item starts with a select edge, at which no memory is selected, so
  that a falling-phase memory's first operation is launched a whole period
  ahead inside the slice and two memories are never selected together.
* Every item ends with a tail of L_m edges, because all memories return their
  data on one port through the domain's select.
* The one-slice fit check takes the largest segment of the configuration, so
  that acceptance does not depend on the slice index and firmware checks a
  configuration once.
* The address-line test writes all zeros at address 0 and all ones at 2^k,
  rewrites address 0 for each bit and reads both, so that every data bit sees
  both values and a decoder fault is found in either direction.
* The checkerboard is logical, because the block does not know how the
  memories scramble their bits and rows.
* RUN refuses a program with a read that does not expect the last value
  written, because it would fail on a good memory.
* The memory BIST fields are checked only with an enable set, and a descriptor
  only with its own enable, so that with memory BIST off RUN checks what it
  checked before and unused descriptors need no setting.
* An ATE start ignores the enables, because an ATE session never runs the
  memory test and so runs nothing half right.
* STATUS.MBIST_SEGS follows the configuration, as COMP_STATUS.K_MIN does, so
  that firmware can plan its slice indices before the first RUN.
* A failing compare fails its slice in FAIL_MAP, STATUS.FAIL and STATUS.PASS,
  and STATUS.MBIST_FAIL tells it from a logic mismatch, so that firmware that
  reads only FAIL and FAIL_MAP still sees a memory fault.
* A compare belongs to the slice in which it comes, because a KEYON read can be
  compared in the slice after the one that issued it.
* CFG_MBIST has a STOP_ON_FAIL of its own, so that a session can stop on a
  memory fault and run on after a logic mismatch, or the reverse.
* The registers join the session control and status segments of the register
  network, not a fifth SIB, so that the chain at reset keeps the length that
  existing tester scans expect.
* LATENCY is a count with 1 and 2 valid, and SEG_WORDS a word count checked for
  a power of two, so that the registers read as plain numbers.
* SEG_WORDS resets to 512, the smallest size that puts four 4,096-word memories
  into 32 segments, and each descriptor resets to 4,096 words of 32 bits at
  latency 1 in group 0, so that every reset value is valid.
* MBIST_STATUS2 gives the last operation issued and COMPLETE, which firmware
  can hold against the schedule after a stop.
* The bus lines are 0 while dom_mb_sel is 0 and keep the address and data of
  the last operation in edges without one, so that the bus is quiet when idle.
* dom_mb_wdata carries the expected word at a read, because the written and
  expected words come from one data path and every bus value is then defined.
* An item without operations, the address-line test of a one-word memory, keeps
  its select edge and tail, so that the fit rule has one form for every item.
* A read whose compare edge would come at or after x0 is not compared, because
  the exit resets the domain.

Verification is planned as follows. The testbench domain gains four memory
models behind collars, one of them the coefficient memory of the core under
test, with different sizes, widths, latencies and clock groups. Their models can
inject stuck-at cells and bits, transition faults in both directions, coupling
faults (inversion, idempotent and state) between cells of one segment and of
different segments, address-decoder faults that force each address bit to 0 or
1, and read-path faults of latency-2 memories (a stuck bit of the second read
stage, and a second stage that does not advance at capture pulses and so keeps
an old word). The reference model runs the schedule edge by edge from the
configuration, with the operation edges, capture pulses and slice boundaries,
simulates the March and the address-line tests on the memory models and gives
the expected compares, first failure, progress, NSEG, segment map and both fit
checks. The top-level tests show each fault found at its memory, address,
element and operation, address-bit faults found by one-slice sessions as well,
coupling between segments found by KEYON, no false failure on fault-free
memories across PHASE, LOS, STAGGER, GROUP_MASK and TP_ENABLE settings and
both latencies, and KEYON and RUN_SLICE with the same PREDICT, CYCLES and
signatures with memory BIST enabled as with it off. They check RUN and
RUN_SLICE refused at NSEG = 33, a KEYON one operation edge too short refused
and both accepted at the limits, every other refusal both ways, each segment
reached by its slice index, STOP_ON_FAIL, ABORT, QACTIVE, the watchdog and a
system reset during an item (bus idle and isolation within the abort limit), a
diagnostic rerun started by a logic mismatch only and running no memory test,
and the tests of the earlier releases with every enable clear. A bound checker,
wtn_mbist_chk, asserts at both clk_sys edges that dom_mb_sel has at most one
bit set, that the bus is 0 while it is 0, in reset, in functional mode, in ATE
and diagnostic sessions and outside the span of an LBIST session's slices, that
dom_mb_we and dom_mb_re are never set together, and that no memory samples an
operation except at a shift pulse of its group before x0. It takes the pulses
from the gate enables of wtn_occ and checks that capture_early leads
capture_pulse by one cycle.

The formal target wtn_fv_mbist proves unbounded (abc pdr) that dom_mb_sel has at
most one bit set, that the bus is 0 while it is, that dom_mb_we and dom_mb_re
are never set together and that no memory samples an operation at a clock edge
other than a shift pulse of its group before x0. The widths are those of the
design. The sequencer strobes, the capture pulses, the configuration and the
reset are free, under these assumptions: shift_early leads shift and
capture_early leads capture_pulse by one cycle, a session runs from its start
to x0 two edges after its single exit strobe and shifts only inside it, the
last time at x0, the configuration holds through a session, and no capture
pulse of a group comes at a shift edge or, for a falling-phase group, at the
edge before one. Outside a session and in reset every group is taken to pulse
at every rising edge. A cover task shows an operation at a rising and at a
falling shift pulse and a memory selected at a capture pulse. The bus is forced
to 0 while no select is set, so the second property holds by construction.

Changes to the plan
-------------------

The design differs from the plan in these points. The reasons are the cases in
:doc:`design_review`.

* K_enter, K_slice and K_exit are 5, 4 and 11 + RESET_HOLD. The plan's bounds
  were 16, 8 and 48.
* The isolation, hold, bypass and test-mode outputs reset to asserted and are
  released 8 edges after a system reset ends, with dom_rst_n still asserted. The
  plan released them at once.
* QACTIVE is acted on as a level in every owned cycle, the first one included.
  The plan acted on a rise during an owned session.
* The TAP, the JTAG registers and the tester control flops that feed the system
  domain are reset asynchronously, an exception to the synchronous-reset rule.
* The capture buffer reads through a row register and five data registers,
  because 750 words do not fit the 12-bit APB window next to the registers.
* A system reset takes effect on the outputs within three clk_sys edges, through
  the reset synchronizer, except pready, the OTP master's select and enable and
  qreq_n, which follow rst_sys_n at once. Flops set by rst_sys_n hold them until
  the synchronized reset has taken over, also after a reset of one cycle that is
  over before the synchronizer passes it on. qreq_n must not fall back to a
  request that a device reset with rst_sys_n would then see withdrawn. The plan
  gave no latency.
* rst_tst_n must be asserted with rst_sys_n at power-up, so that a tester half
  that powers up selected cannot hold the clock mux on a parked clk_tst.
* CHAIN_LEN must cover the domain's longest chain for a slice's signature to be
  independent of what ran before it. The plan assumed that without saying so.
* The ATE framer is a unit of its own, wtn_ate, in the tester domain, with
  wtn_dec and wtn_cmp below it. The plan placed the framer in wtn_seq. Every
  crossing between clk_tst and clk_sys of an ATE session is then inside
  wtn_ate, and wtn_seq stays a clk_sys unit.
* wtn_seq is split into wtn_seq (session engine), wtn_seq_cmd (command decoder
  and request checks) and wtn_seq_ate (ATE session), and the register network
  of wtn_acc into wtn_tap, wtn_net and wtn_sib, so that no file grows past
  about 600 lines of logic.
* K_MIN is 20 + ceil(W / 2) tester cycles. The plan named its terms but gave no
  figure, and the first figure, 12 + ceil(W / 2), was shorter than the measured
  round trip of the capture handshake and the two clock switches.
* The stopped-clock detector takes clk_tst for stopped after four clk_sys edges
  without a tester edge. The plan gave no tester clock range, and a detector
  sized for a 4 MHz clk_tst made an ABORT on a parked clock miss the limit of
  24 cycles. The specification now limits a running clk_tst to 24 to 32 MHz.
* The system reset of the shared generator passes only while the mux is on
  clk_sys, like the LBIST controls. The plan said nothing about the generator's
  reset. An ungated reset would act at clk_tst edges in ATE shift, so the
  clk_sys to clk_mux_tst paths into the generator would carry events. Gated, a
  short reset during ATE shift can leave the generator uncleared, which is
  harmless because every slice loads its seed and every ATE pattern clears the
  generator before it is read.
* In ATE sessions the chains take the PRPG's scan-in register, loaded with the
  phase shifter output of the state before each step, where the separate
  decompressor drove dom_si from its state through its own phase shifter. The
  plan said nothing about it. The register is the one LBIST needs, so dom_si
  needs no multiplexer and is a flop output in both kinds of session. It moves
  the ATE law by one step, shift j taking S(WARMUP + j) in place of
  S(WARMUP + j + 1), so the first shift can take any state from WARMUP = 8 on,
  not 7, and the encoding figure in the ATE encoding section of the test plan
  is taken at a warm-up of 8.
