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
                        | wtn_prpg|   |   | wtn_occ  |----> dom_clk[3:0]
                        +----+----+   |   +----^-----+
                             |        |        | clk_sys, clk_tst
                   dom_si <--+        |        |
                                      | wtn_misr_if
                 +-----------+   +----v------+
                 | wtn_xctl  |-->| wtn_misr  |<---- dom_so
                 +-----+-----+   +-----------+
                       |  wtn_mask_if
                       +----> dom_test_mode, dom_iso_en, dom_hold_en, dom_mem_bypass

   tester domain (not built yet): ATE framer, wtn_dec (ate_si -> dom_si),
   wtn_cmp (dom_so -> ate_so); diagnosis (not built yet): wtn_diag with its
   capture buffer behind wtn_ram_1p.

Units
-----

==========  ========  ==================================================================
Unit        Domain    Function
==========  ========  ==================================================================
wtn_acc     system    APB4 register file, command port to the sequencer, FAULT and IRQ
                      registers. Later also the TAP and the SIB network.
wtn_seq     system    Session engine: configuration check, PREDICT, slice, pattern,
                      window and shift counters, slice load, abort, status and errors.
wtn_qch     system    Q-Channel controller, denial and retry, timeouts, watchdog,
                      dom_rst_n sequencing and the reset lockout.
wtn_xctl    system    Test mode, isolation, hold and bypass outputs, per-slice chain mask,
                      static ATE mask.
wtn_prpg    system    64-bit PRPG, phase shifter and the registered scan-in stage.
wtn_misr    system    Registered scan-out stage, chain mask, space compactor, MISR,
                      interval snapshots, golden and interval compares.
wtn_occ     system,   Glitch-free clock mux, four group clock gates, capture trains,
            tester    stop at a pulse boundary, stopped tester clock detector.
wtn_gold    system    APB4 master to the OTP, record fetch and prefetch, CRC-32, retries.
==========  ========  ==================================================================

The wrappers are wtn_sync (level synchronizer), wtn_sync_pulse (toggle pulse
synchronizer), wtn_sync_handshake (request and acknowledge with a held data
word), wtn_rst_sync (reset synchronizer), wtn_clk_gate (latch-based clock gate,
sg13g2_slgcp_1 on IHP SG13G2), wtn_clk_mux (glitch-free two-clock mux) and
wtn_ram_1p (single-port RAM, IHP RM_IHPSG13_1P_256x64 macros in synthesis). The
bound checker of each unit is wtn_<unit>_chk in rtl/chk.

Clock domains and crossings
---------------------------

clk_sys, clk_tst and tck are asynchronous to each other. Every crossing goes
through a wrapper.

==========================  ==========================  =============================
Signal                      Crossing                    Wrapper
==========================  ==========================  =============================
qaccept_n, qdeny, qactive   port to system              wtn_sync, two stages
rst_sys_n, rst_tst_n,       port to each domain         wtn_rst_sync, two stages
trst_n
stopped-clock detect        tester to system            wtn_sync
mux select                  system to tester and back   inside wtn_clk_mux
COMP_CFG, segment words     JTAG to system              wtn_sync_handshake
capture request             tester to system            wtn_sync_handshake
==========================  ==========================  =============================

Configuration that a slower domain writes is quasi-static. It changes only
while the unit that reads it is idle, and the enable that starts that unit
crosses after the data.

A handshake whose source is reset in mid-transfer delivers nothing, because the
destination takes a word only on a request that stays valid through its
synchronizer. The JTAG and tester control flops that feed the system domain are
reset asynchronously (see the reset section of the interface specification),
and the system domain ignores their requests while their synchronized reset is
asserted.

The tester-side enable of wtn_clk_mux is cleared asynchronously by the forced
deselect that the stopped-clock detector allows, and it can be set again only
through clk_tst synchronizers. A tester clock restarted after a session ended on
a parked clock therefore cannot put a pulse on dom_clk. The forced deselect is
used only to end a session. A capture switch waits for tester edges.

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

wtn_prpg_if
  load sampled at edge e sets the PRPG to step(seed) and the scan-in register to
  PS(seed). shift sampled at e sets the scan-in register to PS(state) and steps
  the PRPG. The scan-in register drives dom_si.

wtn_misr_if
  load clears the MISR and takes the golden signature. unload sampled at e
  registers dom_so at e, and the MISR steps at e+1. pattern_last,
  interval_last and slice_last come with a pattern's last unload strobe.
  final_done and interval_done are registered at e+2.

wtn_mask_if
  The per-slice chain mask, loaded at the slice load, and the static ATE mask.

wtn_occ_if
  func sampled at e makes every group clock free-running from e+1. shift
  sampled at e gives one pulse on every group at e+1. capture sampled at e
  starts the train, whose cycle t pulses at e+1+t. stop sampled at e allows no
  further pulse from e+1 on, and wins over a shift sampled at the same edge.
  Group enables are registered on the gated clock, so every pulse is a whole
  clk_sys period.

Changes to the plan
-------------------

The design differs from the plan in these points. The reasons are the cases in
:doc:`design_review`.

* K_enter, K_slice and K_exit are 5, 4 and 10 + RESET_HOLD. The plan's bounds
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
  the reset synchronizer, except pready and the OTP master's select and enable,
  which follow rst_sys_n at once. The plan gave no latency.
* rst_tst_n must be asserted with rst_sys_n at power-up, so that a tester half
  that powers up selected cannot hold the clock mux on a parked clk_tst.
* CHAIN_LEN must cover the domain's longest chain for a slice's signature to be
  independent of what ran before it. The plan assumed that without saying so.
