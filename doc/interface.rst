Watton-LBIST interface specification
====================================

Watton-LBIST (wtn) is placed between one digital domain and the rest of the chip.
In functional mode it passes the system clock to the domain and stays idle. In a
test session it quiesces the domain through the Q-Channel, isolates it, loads the
160 scan chains from the PRPG, which also serves as the ATE decompressor, clocks
capture through its own clock controller, compacts the unloads into the MISR or
onto the ATE channels, and returns the domain through a functional reset. An
LBIST session is a fixed sequence of counted phases, so its length is computed
before it starts and reported in PREDICT.

This document gives what is seen at the ports and in the registers. It is the
reference for the reference model and the tests. The constant tables are listed
in :doc:`tables`.

Conventions
-----------

Edges are rising edges of clk_sys, numbered from a stated origin. A signal
"sampled at edge e" is the value held in the cycle that ends at edge e. A
register "set at edge e" takes its new value just after edge e, so it is seen
from the next edge on. A dom_clk "pulse at edge e" is a rising edge of
dom_clk[g] that coincides with clk_sys edge e. Bit 0 is the least significant
bit. Values in hexadecimal carry the prefix 0x.

Ports
-----

The three input clocks are asynchronous to each other.

====================  =====  =====  ==========  ==============================================
Port                  Dir    Width  Clock       Description
====================  =====  =====  ==========  ==============================================
clk_sys               in     1      own         System clock, 64 MHz. Also shifts, launches and captures in LBIST.
rst_sys_n             in     1      async       System domain reset, active low.
clk_tst               in     1      own         Tester scan clock, 32 MHz. Parked low when stopped.
rst_tst_n             in     1      async       Tester domain reset, active low.
tck                   in     1      own         JTAG clock, 16 MHz.
trst_n                in     1      async       JTAG reset, active low.
psel                  in     1      clk_sys     APB4 slave select.
penable               in     1      clk_sys     APB4 enable.
pwrite                in     1      clk_sys     APB4 write.
paddr                 in     12     clk_sys     APB4 byte address.
pwdata                in     32     clk_sys     APB4 write data.
pstrb                 in     4      clk_sys     APB4 write strobes.
pprot                 in     3      clk_sys     APB4 protection, not checked.
prdata                out    32     clk_sys     APB4 read data.
pready                out    1      clk_sys     APB4 ready.
pslverr               out    1      clk_sys     APB4 error.
otp_psel              out    1      clk_sys     APB4 master select to the OTP controller.
otp_penable           out    1      clk_sys     APB4 master enable.
otp_pwrite            out    1      clk_sys     Always 0.
otp_paddr             out    32     clk_sys     OTP byte address.
otp_pwdata            out    32     clk_sys     Always 0.
otp_pstrb             out    4      clk_sys     Always 0.
otp_pprot             out    3      clk_sys     Always 0.
otp_prdata            in     32     clk_sys     OTP read data.
otp_pready            in     1      clk_sys     OTP ready.
otp_pslverr           in     1      clk_sys     OTP error.
qreq_n                out    1      clk_sys     Q-Channel quiesce request, active low. Reset value 1.
qaccept_n             in     1      async       Q-Channel accept, active low.
qdeny                 in     1      async       Q-Channel deny.
qactive               in     1      async       Q-Channel activity from the domain's clock controller.
tms                   in     1      tck         JTAG mode select.
tdi                   in     1      tck         JTAG data in.
tdo                   out    1      tck         JTAG data out, changes on the falling edge of tck.
tdo_en                out    1      tck         High while tdo is driven (Shift-IR and Shift-DR).
dom_clk               out    4      generated   Gated capture group clocks of the domain.
dom_se                out    1      clk_sys     Scan enable, 1 = shift.
dom_si                out    160    see text    Scan chain inputs.
dom_so                in     160    see text    Scan chain outputs.
dom_rst_n             out    1      clk_sys     Domain reset, active low, synchronous in the domain.
dom_test_mode         out    1      clk_sys     Domain test mode.
dom_iso_en            out    1      clk_sys     Input isolation of the domain.
dom_hold_en           out    1      clk_sys     Output hold of the domain.
dom_mem_bypass        out    1      clk_sys     Memory output bypass.
dom_tp_en             out    32     clk_sys     Control-point enables of the domain (see Test points).
dom_tp_obs            in     32     see text    Observation-point nets of the domain (see Test points).
dom_mb_sel            out    4      see text    Memory test bus select. See Memory BIST.
dom_mb_addr           out    12     see text    Memory test bus address. See Memory BIST.
dom_mb_wdata          out    32     see text    Memory test bus write data. See Memory BIST.
dom_mb_we             out    1      see text    Memory test bus write. See Memory BIST.
dom_mb_re             out    1      see text    Memory test bus read. See Memory BIST.
dom_mb_rdata          in     32     see text    Memory test bus read data. See Memory BIST.
ate_si                in     8      clk_tst     ATE scan-in channels.
ate_so                out    8      clk_tst     ATE scan-out channels, registered.
fault_det             out    1      clk_sys     Logic fault found (FAULT.DET).
fault_inf             out    1      clk_sys     Test not completed or internal error (FAULT.INF).
irq                   out    1      clk_sys     Interrupt, OR of IRQ_STATUS and IRQ_EN.
====================  =====  =====  ==========  ==============================================

In an ATE session a running clk_tst must be between 24 MHz and 32 MHz, and a
stopped clk_tst must be parked low. It may stop at any point of a session and
restart after at least 8 clk_sys periods (125 ns). A shorter stop could restart
the clock just as the clock controller takes it for stopped and forces the
switch to clk_sys, which can shorten a tester pulse. Outside ATE sessions
clk_tst is not used.

dom_si and dom_so are timed by clk_sys in LBIST and by clk_tst in ATE sessions.
Chain i is dom_si[i] to dom_so[i]. The domain's flip-flops are assigned to the
four capture groups, one per dom_clk bit. Outside a session and during any reset
every dom_clk is a free-running copy of clk_sys.

Clock and reset domains
-----------------------

==========  ========================  ==========================================================
Domain      Reset                     Contents seen at the ports
==========  ========================  ==========================================================
system      rst_sys_n                 APB slave, OTP master, Q-Channel, domain control, dom_clk, fault lines, irq
tester      rst_tst_n                 ate_si, ate_so, the tester half of the clock mux
JTAG        trst_n, Test-Logic-Reset  TAP, tdo, tdo_en, COMP_CFG, the register network
==========  ========================  ==========================================================

Every reset input passes through a two-stage reset synchronizer. Resets are
synchronous inside each domain, except the TAP controller, the JTAG registers
and the tester-domain control flops that feed the system domain, which are reset
asynchronously by trst_n and rst_tst_n. In the vehicle tck and clk_tst do not
run, so a synchronous reset would never take effect there, and a request flop
that powered up set would cross into the system domain as a random register
write or ATE start. The system domain also ignores every request from the JTAG
and tester domains while their synchronized reset is asserted.

Register map
------------

The APB slave decodes paddr[11:0]. Registers are 32 bits at word addresses.
Reserved bits read 0 and are ignored on writes.

===========  ==============  ======  ============  ============================================
Offset       Name            Access  Reset         Description
===========  ==============  ======  ============  ============================================
0x000        ID              RO      0x5754_4E01   Block identification.
0x004        CFG_SESSION     RW      0x9604_0010   Session configuration.
0x008        CFG_CAPTURE     RW      0x0000_2222   Capture trains.
0x00C        CFG_QCH         RW      0x0010_1003   Q-Channel and domain reset.
0x010        CFG_QTIMEOUT    RW      0x0001_0000   Q-Channel timeout in clk_sys cycles, bits [23:0].
0x014        CFG_OTP_BASE    RW      0x0000_0000   OTP byte address of the record sets, bits [31:2].
0x018        CFG_OTP         RW      0x0000_1002   OTP retries and PREADY timeout.
0x01C        CFG_DIAG        RW      0x0000_0000   Bit 0 ENABLE: rerun the first failing slice.
0x020        CMD             WO      0x0000_0000   Command. Reads return 0.
0x024        STATUS          RO      see below     Session status.
0x028        PREDICT         RO      0x0000_0000   Predicted session length in clk_sys cycles.
0x02C        CYCLES          RO      0x0000_0000   Measured session length.
0x030        FAIL_MAP        RO      0x0000_0000   Bit i: slice index i mismatched.
0x034        ERR             RO      0x0000_0000   Error code and slice.
0x038        FAULT           RW1C    0x0000_0000   Bit 0 DET, bit 1 INF. Drive fault_det and fault_inf.
0x03C        IRQ_EN          RW      0x0000_0000   Interrupt enables, layout of IRQ_STATUS.
0x040        IRQ_STATUS      RW1C    0x0000_0000   Bit 0 DONE, bit 1 ERR, bit 2 DIAG.
0x044        DIAG            RO      0x0000_0000   Diagnosis result.
0x048        DIAG_ROW        RW      0x0000_0000   Capture buffer row, bits [7:0], 0 to 149.
0x04C        MISR_LO         RO      0x0000_0000   MISR bits [31:0], live.
0x050        MISR_HI         RO      0x0000_0000   MISR bits [63:32], live.
0x054        COMP_STATUS     RO      0x0000_1700   ATE compression status.
0x058        CFG_SHIFT       RW      0x0000_0000   Shift edge of each clock group.
0x05C        CFG_TP          RW      0x0000_0000   Test points.
0x060-0x070  DIAG_DATA0-4    RO      0x0000_0000   Capture buffer row DIAG_ROW, chains 32k to 32k+31.
0x074        DIAG_OBS        RO      0x0000_0000   Observation register of the captured pattern, bit k = point k.
0x080-0x090  ATE_MASK0-4     RW      0x0000_0000   Static ATE chain mask, chains 32k to 32k+31, 1 = excluded.
0x094        ATE_TP          RW      0x0000_0000   Control-point enables of ATE sessions, bit k = point k.
0x0A0        CFG_MBIST       RW      0x0002_0000   Memory BIST configuration (see Memory BIST).
0x0A4-0x0B0  MBIST_MEM0-3    RW      0x0120_1000   Descriptor of memory m at 0x0A4 + 4m.
0x0B4        MBIST_MARCH     RW      0x0000_0006   March program length and background.
0x0B8-0x0D4  MBIST_ELEM0-7   RW      see text      March element k at 0x0B8 + 4k, March C- after reset.
0x0D8        MBIST_STATUS0   RO      0x0000_0000   First memory test failure.
0x0DC        MBIST_STATUS1   RO      0x0000_0000   Failing bits of the first failure.
0x0E0        MBIST_STATUS2   RO      0x0000_0000   Memory test progress.
===========  ==============  ======  ============  ============================================

CFG_SESSION
^^^^^^^^^^^

=======  ============  ==========================================================
Bits     Field         Description
=======  ============  ==========================================================
[1:0]    MODE          0 SLICE, 1 KEYON. Values 2 and 3 are refused at RUN and RUN_SLICE.
[2]      STOP_ON_FAIL  End a KEYON session at the boundary after a failing slice.
[9:4]    SLICES        Slices of a KEYON session, 1 to 32. Reset 1.
[20:10]  PATS          Patterns per slice P, 16 to 1024 in steps of 16. Reset 256.
[31:24]  CHAIN_LEN     Shift cycles per window C, 1 to 150. Reset 150.
=======  ============  ==========================================================

CFG_CAPTURE
^^^^^^^^^^^

=======  ============  ==========================================================
Bits     Field         Description
=======  ============  ==========================================================
[3:0]    PULSES0       Pulses n_0 of group 0, 1 to 4. Reset 2.
[7:4]    PULSES1       Pulses of group 1. Reset 2.
[11:8]   PULSES2       Pulses of group 2. Reset 2.
[15:12]  PULSES3       Pulses of group 3. Reset 2.
[19:16]  GROUP_MASK    Bit g set: group g gets no capture pulse. 0xF is refused at RUN and RUN_SLICE.
[20]     STAGGER       0: groups pulse together. 1: one group after another.
[21]     LAUNCH        0: launch-on-capture (LOC). 1: launch-on-shift (LOS). Reset 0.
=======  ============  ==========================================================

LAUNCH selects the launch of LBIST sessions. In LOS every unmasked group takes
one capture pulse one period after the last shift (see Timeline), and PULSES
and STAGGER do not set the train. The PULSES fields are checked at RUN whatever
LAUNCH holds. ATE sessions are always launch-on-capture and refuse LAUNCH = 1.

CFG_SHIFT
^^^^^^^^^

=======  ============  ==========================================================
Bits     Field         Description
=======  ============  ==========================================================
[3:0]    PHASE         Bit g set: group g shifts on the falling clk_sys edge in
                       LBIST sessions. Reset 0.
=======  ============  ==========================================================

PHASE staggers the shift of the clock groups to lower the supply droop of 24,000
flops switching on one edge. A group with its PHASE bit set shifts on the falling
clk_sys edge half a period before each rising shift edge of the other groups
(see Staggered shift). Capture pulses, functional clocks and ATE sessions stay
on rising edges. PHASE does not change PREDICT, the signatures or the OTP
records. PHASE other than 0 is refused at RUN and RUN_SLICE together with
LAUNCH = 1, and at an ATE start. CFG_SHIFT is written like the other CFG
registers and is reached through the capture and X configuration segment of
the register network.

CFG_TP
^^^^^^

=======  ============  ==========================================================
Bits     Field         Description
=======  ============  ==========================================================
[0]      TP_ENABLE     1: every slice runs the control and observation test
                       points of its seed record, and ATE sessions drive ATE_TP
                       on dom_tp_en. Reset 0.
=======  ============  ==========================================================

With TP_ENABLE clear the block reads release 1.0's 8-word seed records, keeps
release 1.0's prefetch budget, holds dom_tp_en at 0 and observes no point, so
it runs and reads its OTP as a block without test points. With TP_ENABLE set
every seed record carries two more words, the slice's control-point enables
and its observation mask, and the final signature record moves behind it (see
OTP records and Test points). ATE_TP bit k is dom_tp_en[k] during an ATE
session with TP_ENABLE set. CFG_TP and ATE_TP are written like the other CFG
registers and are reached through the capture and X segment of the register
network. DIAG_OBS is read like DIAG_DATA and is reached through the diagnosis
segment.

CFG_QCH
^^^^^^^

=======  ============  ==========================================================
Bits     Field         Description
=======  ============  ==========================================================
[3:0]    RETRIES       Requests repeated after a denial. Reset 3.
[15:8]   RETRY_WAIT    Cycles between QDENY falling and the next request. Reset 16.
[23:16]  RESET_HOLD    Cycles dom_rst_n stays asserted after isolation release, 1 to 255. Reset 16.
[31]     WAKE_ABORT    QACTIVE high during an owned session aborts it.
=======  ============  ==========================================================

CFG_OTP
^^^^^^^

=======  ==============  ========================================================
Bits     Field           Description
=======  ==============  ========================================================
[3:0]    RETRIES         Retries of a record after PSLVERR, CRC mismatch or zero seed. Reset 2.
[15:8]   PREADY_TIMEOUT  Access cycles with otp_pready low before a transfer times out, 1 to 255. Reset 16.
=======  ==============  ========================================================

CMD
^^^

=======  ======  ==============================================================
Bits     Field   Description
=======  ======  ==============================================================
[3:0]    OP      1 RUN, 2 RUN_SLICE, 3 ABORT, 4 CLEAR. Other values are refused and set no ERR.
[12:8]   SLICE   Slice index for RUN in SLICE mode and for RUN_SLICE.
=======  ======  ==============================================================

STATUS
^^^^^^

=======  ============  ==========================================================
Bits     Field         Description
=======  ============  ==========================================================
[0]      BUSY          A session runs, from the accepted command to its release.
[1]      DONE          The last session has ended.
[2]      PASS          The last session ran every slice and every slice matched.
[3]      FAIL          A slice of the last session mismatched.
[4]      ABORTED       The last session was shortened by an abort, a cancel of the
                       request included. In an LBIST session a denial, a Q-Channel
                       timeout or a record error does not set it.
[5]      DIAG_PENDING  A diagnostic session is scheduled or running.
[6]      READY         A RUN would not be refused for busy, lockout or an open OTP transfer.
[7]      OTP_OPEN      An OTP transfer is still open: one that timed out, or one that completes after an abort.
[11:8]   PHASE         0 IDLE, 1 FETCH, 2 QUIESCE, 3 DENY_WAIT, 4 ENTER, 5 SHIFT, 6 CAPTURE, 7 SLICE_END, 8 EXIT, 9 RELEASE, 10 ATE, 11 LOCKOUT.
                       PHASE is not cycle-exact. A read may show the phase of an edge
                       from three before to one after the edge at which it completes.
[16:12]  SLICE         Slice index of the current or last slice.
[17]     WAKE_SEEN     QACTIVE rose during an owned session with WAKE_ABORT clear.
[18]     DIAG_SESSION  The current or last session is a diagnostic session.
[19]     ATE           The current or last session is an ATE session.
[20]     MBIST_FAIL    A memory compare of the last session failed (see Memory BIST).
[26:21]  MBIST_SEGS    Segment count NSEG of the memory test configuration (see Memory BIST).
=======  ============  ==========================================================

After a system reset STATUS reads PHASE = LOCKOUT with READY = 0 until the
lockout of the reset section has ended, then 0x0000_0040.

ERR, DIAG and COMP_STATUS
^^^^^^^^^^^^^^^^^^^^^^^^^

ERR bits [3:0] hold the code and bits [8:4] the slice index of an OTP error.
The codes are 0 NONE, 1 CFG, 2 OTP, 3 DENIED, 4 QTIMEOUT and 5 WATCHDOG. The
first error after a clear is kept until the next CLEAR or accepted RUN.

=======  ==========  ==========================================================
Bits     Field       DIAG description
=======  ==========  ==========================================================
[0]      VALID       A diagnostic session located a failing interval.
[1]      NO_FAIL     A diagnostic session ran to its end without a mismatch.
[2]      INVALID     A diagnostic session ended early (abort or record error).
[7:3]    SLICE       Slice index of the diagnostic session.
[13:8]   INTERVAL    First failing interval, 0 to 63.
[23:14]  PATTERN     Pattern held in the capture buffer, 16 x INTERVAL + 15.
=======  ==========  ==========================================================

=======  ==========  ==========================================================
Bits     Field       COMP_STATUS description
=======  ==========  ==========================================================
[0]      REQUESTED   An ATE start request is pending in the system domain.
[1]      ENTERED     The domain is quiesced and in test mode for ATE.
[2]      RUNNING     The framer has received the start code.
[3]      REFUSED     The last ATE start request was refused.
[4]      OVERRUN     A capture was not acknowledged within K tester cycles. It may
                     also be set when another end cause comes during a capture.
[5]      ENDED       The last ATE session has ended.
[6]      K_SMALL     The last request was refused because K was below its minimum.
[15:8]   K_MIN       Minimum K for the current CFG_CAPTURE, in tester cycles.
=======  ==========  ==========================================================

Access rules
^^^^^^^^^^^^

Every transfer that is not listed below completes in its first access cycle
with pslverr low. A transfer completed with pslverr high changes no register,
except ERR and IRQ_STATUS.ERR of a RUN or RUN_SLICE refused for an invalid
configuration.

* An address outside the map, read or write, gives PSLVERR.
* A write to a read-only register gives PSLVERR.
* A write with pstrb other than 0xF gives PSLVERR.
* A write to CFG_*, ATE_MASK*, ATE_TP or a memory BIST configuration register
  (MBIST_MEM*, MBIST_MARCH, MBIST_ELEM*) while STATUS.BUSY or
  STATUS.DIAG_PENDING is set gives PSLVERR.
* A read of DIAG_DATA* or DIAG_OBS while STATUS.BUSY is set gives PSLVERR. A
  DIAG_DATA or DIAG_OBS read otherwise has one wait state.
* A CMD write holds pready low until the sequencer has answered, at most 16
  cycles, and completes with PSLVERR if the command was refused.
* pready is low whenever rst_sys_n is low and until the system domain has left
  reset. No APB transfer completes during a system reset.

The register network reaches the same registers through a second port of the
register file. Its accesses follow the rules above, with ERR in place of
PSLVERR, and every network write counts as a full-word write. A network access
starts only in a cycle without an APB access phase, so APB is applied first
when both meet. An access that has started, such as a CMD write waiting for
its answer or a DIAG_DATA read in its wait state, runs on beside later APB
transfers. Only an APB CMD write ever waits for the network.

==============================================  ==============================================
Meeting on one register                         Outcome
==============================================  ==============================================
APB and network write in one cycle              The APB write is applied, the network write
                                                in the next cycle. The network's value remains.
Network write one or more cycles before APB     Both are applied in order. The APB value
                                                remains.
APB write and network read in one cycle         The read returns the value after the APB
                                                write.
CFG_*, ATE_MASK* or ATE_TP write while a        Refused (PSLVERR or ERR), because the sequencer
command of either side waits for its answer     checks the configuration meanwhile.
W1C write of either side and a hardware set     The bit stays set.
DIAG_DATA or DIAG_OBS reads of both sides       One read per cycle, APB first. Both sides
                                                read the row of the one DIAG_ROW register.
==============================================  ==============================================

FAULT and IRQ_STATUS bits are set by hardware and cleared by writing 1. When a
hardware set and a clearing write meet in one cycle, the bit stays set. irq is
high while any bit of IRQ_STATUS AND IRQ_EN is set. IRQ_STATUS.DONE is set at
the end of every session, IRQ_STATUS.ERR on every error, also one that ERR does
not record because it holds an earlier one, and IRQ_STATUS.DIAG when a
diagnostic session ends.

Commands
--------

============  =============================================================
Command       Outcome
============  =============================================================
RUN           KEYON mode: slices 0 to SLICES-1 in order, one quiesce for all.
              SLICE mode: slice CMD.SLICE alone.
RUN_SLICE     Slice CMD.SLICE alone, whatever SLICES holds and whether MODE is
              SLICE or KEYON.
ABORT         Never refused. Effect by phase below.
CLEAR         Clears DONE, PASS, FAIL, ABORTED, FAIL_MAP, ERR, DIAG, PREDICT
              and CYCLES.
============  =============================================================

RUN, RUN_SLICE and CLEAR are refused with PSLVERR, and change nothing, while
STATUS.BUSY or STATUS.DIAG_PENDING is set, during the reset lockout, and while
an OTP transfer is open. RUN and RUN_SLICE are also refused when the
configuration is invalid, and then set ERR to CFG. An accepted RUN or RUN_SLICE
clears the fields that CLEAR clears, sets BUSY and writes PREDICT before the CMD
write completes. Commands from APB and from the register network reach one
command port. If both arrive in one cycle the APB command is taken first, and
the network command is answered in the next cycle against the new state. A
command that arrives while the other side's command waits for its answer is
presented to the sequencer in the cycle after that answer, so an APB CMD write
behind a network command can hold pready low for up to 32 cycles. A RUN or
RUN_SLICE accepted from either side starts the session, and RUN, RUN_SLICE and
CLEAR from either side are refused while it runs. ABORT from either side ends
it.

A configuration is invalid when any of these holds:

* MODE is 2 or 3, CHAIN_LEN is 0 or above 150, PATS is below 16, above 1024 or
  not a multiple of 16, or, for a RUN in KEYON mode, SLICES is 0 or above 32.
* A PULSES field is 0 or above 4, or GROUP_MASK is 0xF.
* LAUNCH and STAGGER are both 1. Staggered groups cannot all launch on the one
  last shift edge.
* LAUNCH is 1 and PHASE is not 0. A falling-phase group's last shift would come
  half a period before the launch edge, so launch and capture would not be one
  period apart.
* RESET_HOLD, CFG_QTIMEOUT or PREADY_TIMEOUT is 0.
* A RUN in KEYON mode with SLICES above 1 and a slice length (P+1)C + PW + 4
  below the prefetch budget (RETRIES+1) x R x (PREADY_TIMEOUT+2) + 16, with RETRIES and
  PREADY_TIMEOUT from CFG_OTP and R the words of a slice's seed and final
  signature records: 11 with TP_ENABLE clear and 13 with it set. At the reset
  values of CFG_OTP the budget is 610 cycles, or 718 with TP_ENABLE set, so a
  KEYON of P = 16 and C = 30 (W = 6, slice length 610) is accepted with
  TP_ENABLE clear and refused with it set.
* CFG_DIAG.ENABLE set and an interval 16 x (C+W) below (RETRIES+1) x 3 x
  (PREADY_TIMEOUT+2) + 16.

With a memory BIST enable set, the configuration checks of Memory BIST are
made as well.

LBIST session
-------------

Session phases
^^^^^^^^^^^^^^

A session passes through fetch, quiesce, enter, the slices, exit and release.

1. Fetch. The first slice's seed record and final signature record are read
   from the OTP and checked. qreq_n stays high.
2. Quiesce. qreq_n falls and the Q-Channel handshake of its own section runs.
3. Enter. The session owns the domain from the accept on.
4. Slices. Each slice begins with a slice load and runs P+1 shift windows of C
   cycles with a capture window of W cycles between each pair.
5. Exit. Scan stops, dom_se falls, the domain is reset, isolation is released,
   and after RESET_HOLD cycles dom_rst_n and qreq_n rise.
6. Release. BUSY stays set until the synchronized qaccept_n is high again.

Cycle count and PREDICT
^^^^^^^^^^^^^^^^^^^^^^^

Edge 0 of a session is the first clk_sys edge at which qaccept_n is sampled low
by the first stage of its two-stage synchronizer. CYCLES reads 2 after edge 2,
counts one per edge and freezes at edge E, at which qreq_n rises and
IRQ_STATUS.DONE is set. E is the session's measured length. It equals the number
of clk_sys edges from qaccept_n falling at the port to qreq_n rising at the
port, counting edge 0 and not edge E.

With N slices, P patterns, C = CHAIN_LEN, T the capture train length and W
the capture window, W = T + 4 in LOC and W = T + 2 = 3 in LOS, where T = 1,

    PREDICT = K_enter + N x ((P+1) x C + P x W + K_slice) + K_exit

with K_enter = 5, K_slice = 4 and K_exit = 11 + RESET_HOLD. In LOC T is the
largest PULSES value over the unmasked groups when they pulse together, and the
sum of PULSES over the unmasked groups when they are staggered. With every
group masked T is 0. At reset values one slice of 256 patterns at C = 150 and
W = 6 gives PREDICT = 40,122 and a KEYON session of 32 such slices gives
1,282,912. The limits are 40,200 and 1,290,000.
In LOS (W = 3) the same slice gives 39,354 and the same KEYON session 1,258,336.

Every LBIST session ends with CYCLES equal to PREDICT. An undisturbed session
ends at the value written when RUN was accepted. An abort or an error stop
rewrites PREDICT, no later than the exit starts, to the edge at which qreq_n will
rise. A session that never reaches edge 0 (refused by the OTP, denied, or
aborted before the request) ends with PREDICT and CYCLES both 0.

Timeline
^^^^^^^^

The timeline is given in edges from edge 0.

* Edge 2: dom_iso_en and dom_hold_en are set. The group clock enables turn
  off, so the last functional dom_clk pulse is at edge 2.
* Edge 3: dom_test_mode, dom_mem_bypass and dom_se are set. Edges 4 and 5 carry
  no dom_clk pulse.
* Edge s_0 = 5: slice load of the first slice.

For a slice whose load is at edge s:

* Shift window w (w = 0 to P) has a dom_clk pulse on every group at edges
  s + w(C+W) + 1 to s + w(C+W) + C. Window 0 only loads, window P only unloads.
* LOC (LAUNCH = 0). After window w (w = 0 to P-1), with a its last shift edge:
  dom_se is cleared at edge a, edges a+1 and a+2 carry no pulse, capture train
  cycle t (t = 0 to T-1) is at edge a+3+t, dom_se is set at edge a+2+T, and
  edges a+3+T and a+4+T carry no pulse. The next shift is at a+W+1.
* LOS (LAUNCH = 1). After window w (w = 0 to P-1), the last shift edge a of the
  window is the launch. dom_se is cleared at edge a, every unmasked group takes
  one capture pulse at edge a+1, dom_se is set at edge a+1, edges a+2 and a+3
  carry no pulse, and the next shift is at a+4 = a+W+1. Masked groups get no
  capture pulse. Every group, masked or not, shifts at a.
* In LOC train cycle t, when the groups pulse together, unmasked group g pulses if
  t >= T - n_g, so the trains end together. When they are staggered, the
  unmasked groups pulse in the order 0, 1, 2, 3, each for n_g consecutive
  cycles. Masked groups get no capture pulse.
* e_last = s + (P+1)C + PW is the slice's last shift edge. The next slice's load
  is at s + (P+1)C + PW + K_slice. dom_se stays set across the boundary and no
  dom_clk pulses between e_last and that load.

The exit starts at edge x0, which is the boundary after the last slice for an
undisturbed session:

* Edge x0: the scan enables turn off and dom_se is cleared. The dom_clk pulse at
  edge x0, if one was due, still happens, but its unload is not taken into the
  MISR.
* Edges x0+1 and x0+2 carry no pulse. dom_rst_n is cleared at edge x0+2.
* Every dom_clk pulses at every edge from x0+3 on.
* Edge x0+10: dom_test_mode and dom_mem_bypass are cleared.
* Edge x0+11: dom_iso_en and dom_hold_en are cleared.
* Edge E = x0 + 11 + RESET_HOLD: dom_rst_n and qreq_n are set and
  IRQ_STATUS.DONE is set.

Isolation and hold are set one edge before test mode and the memory bypass and
cleared one edge after them, always with dom_rst_n asserted, so a domain output
never changes through an isolation cell whose clamp switches in the same cycle.
The same order holds on the abort path and after a system reset.

Launch-on-shift integration rule. In LOS dom_se falls at the launch edge a and
the domain captures at a+1, so the fall of dom_se must reach every scan-enable
input of the domain within one clk_sys period: a single-cycle path from the
dom_se port through the domain's scan-enable tree to the capture edge, where LOC
leaves it two settle cycles. Its rise at a+1 has three cycles to the next
shift. The block's constraints time dom_se as a single-cycle output against
every dom_clk port, in LOC and LOS alike, with no multicycle exception. The
domain's scan-enable tree is the integrator's to time. A domain whose tree
cannot meet one period may not set LAUNCH.

Staggered shift
^^^^^^^^^^^^^^^

Every edge of the timeline is a rising clk_sys edge. In an LBIST session a group
with PHASE_g = 1 (a falling-phase group) takes each of its shift pulses on the
falling clk_sys edge half a period before the rising edge that the timeline gives
for the shift, so its dom_clk rises at the falling edge and falls at that rising
edge. Every other pulse of the group is on a rising edge, as for a group with
PHASE_g = 0: capture pulses, functional pulses, the exit and the abort path.
Between a falling-phase pulse and a rising-phase pulse of one group, in either
order, dom_clk stays low for at least one whole clk_sys period, so no dom_clk
high or low phase is shorter than half a period and no two pulses merge. A shift
edge x0 of an exit or abort still takes its pulse, on the falling edge before x0
for a falling-phase group. At a system reset no falling-phase pulse ends after
edge e1 + 2, where e1 is the first clk_sys edge that samples rst_sys_n low (see
Resets), and the free-running pulses start at edge e1 + 3, as with PHASE = 0.

Shift j of a falling-phase group samples the same dom_si value as shift j of a
rising-phase group. dom_si changes on rising edges, so for a falling-phase group
it is a half-period path from the block's scan-in register to the domain. The
block samples dom_so of a falling-phase group on the falling clk_sys edge at
which the group's shift pulse rises, before that shift changes it, and registers
the sample again on the next rising edge, so every chain's unload reaches the
MISR in the same cycle as with PHASE = 0. The signatures, PREDICT, the diagnosis
and the OTP records are therefore the same for every PHASE. dom_se has two and a
half cycles from its rise to a falling-phase group's first shift, and its fall
comes half a period after that group's last shift.

Staggered-shift integration rule. Chains 40g to 40g+39 lie wholly in clock group
g: every flop of such a chain is clocked by dom_clk[g], and no chain passes from
one group into another. A chain crossing groups of different PHASE would advance
two cells or none at the crossing. A domain that breaks the rule may not set
PHASE. The domain's path from dom_si to a falling-phase group's first cells is a
half-period path. The path from the group's last cells to dom_so keeps a whole
period, because the block samples it on the next falling edge. The block's
constraints time both against the falling edge at the dom_clk port of the group,
and leave the domain 30 % of the path's period outside the block, as they do for
every other port: 2.3 ns of the half period on dom_si and 4.7 ns on dom_so at
64 MHz.

Test points
^^^^^^^^^^^

The domain has 32 control points and 32 observation points. dom_tp_en[k] = 1
makes control point k force its net to the value that the point's gate fixes
at insertion. dom_tp_obs[k] is the net of observation point k. Points 8g to
8g+7 lie in clock group g. With TP_ENABLE clear dom_tp_en is 0 at all times and
dom_tp_obs is not observed. With TP_ENABLE set dom_tp_en follows this timeline:

* At the slice load edge s of every slice, the edge at which the slice's chain
  mask is taken, dom_tp_en is set to the control-point enables of the slice's
  seed record. It holds them through the slice and across its boundary up to
  the next slice load.
* At edge x0 of every exit, the undisturbed one, the abort path, an error stop
  and the end of an ATE session, dom_tp_en is cleared, so it is 0 ten edges
  before test mode is released.
* In an ATE session dom_tp_en is set to ATE_TP at edge 3 of the enter, together
  with dom_test_mode, and holds it up to x0.
* dom_tp_en is 0 in reset (no later than edge e1 + 2, see Resets), in
  functional mode, in an LBIST session before its first slice load at edge 5,
  and in every session that ends before that load, or before edge 3 for an ATE
  session.

A control point is not on an at-speed path: dom_tp_en changes only at a slice
load, at edge 3 of an ATE enter and at x0, at least one shift window lies
between each of the first two and the next capture pulse, and nothing
captured after x0 is unloaded. The block's constraints still time dom_tp_en as a
single-cycle output against every dom_clk port, as they time dom_se.

Observation. In every capture window of an LBIST slice the block samples
dom_tp_obs[8g+7:8g] at the clk_sys edge at which group g's last capture pulse of
the window rises, before that pulse changes the domain, into bits 8g to 8g+7 of
a 32-bit observation register. A point whose bit of the slice's observation mask
is set takes 0, whatever dom_tp_obs carries, an unknown value included. The bits
of a group that has no capture pulse in the window (GROUP_MASK) are 0. In LOC
group g's last pulse is train cycle T-1 when the groups pulse together and the
last of its n_g cycles when they are staggered; in LOS it is the one capture
pulse at a+1.

Let O_w be the observation register of the capture window that follows shift
window w, the capture of pattern w (w = 0 to P-1). The MISR step of the first
unloading shift of window w+1 takes O_w together with that shift's unload:

    M' = {M[62:0], 0} ^ (M[63] ? 0x1B : 0) ^ D ^ B

with D as in Scan data and B[k] the XOR of O_w[p] over the observation points p
whose row of the observation compactor table contains k. B is 0 at every other
MISR step, and always 0 with TP_ENABLE clear. Every point feeds three distinct
MISR inputs, no input takes more than two points, and no point feeds the same
three inputs as another point or a chain. An error on any odd number of points
of one window therefore reaches the MISR, and so does an error on one point
together with one chain. ATE sessions observe no point. A diagnostic session
observes as its slice does in any other session.

Test-point integration rule. Observation point k is a net of the logic that
group g = floor(k / 8) captures, and its path from every launching flop is a
single-cycle path to group g's capture edge, as a path to a flop of group g is.
The block's constraints time dom_tp_obs[k] as an input against the rising edge
at the dom_clk port of group g and leave the domain 30 % of the period outside
the block, 4.7 ns at 64 MHz, as they do for dom_so. The forced value of a
control point and the polarity of dom_tp_en are the domain's; the block only
drives the enables.

Scan data
^^^^^^^^^

The PRPG is a 64-bit Fibonacci LFSR with the state S[63:0]:

    step(S) = {S[62:0], S[63] ^ S[62] ^ S[60] ^ S[59]}

Its characteristic polynomial is x^64 + x^4 + x^3 + x + 1, which is primitive.
The phase shifter output of chain i is PS_i(S) = S[a_i] ^ S[b_i] ^ S[c_i], with
the three stages of row i of the PRPG phase shifter table. The smallest distance
between the phases of two chains is above the 4,920,000 PRPG steps of the
longest session that RUN accepts.

CHAIN_LEN must be at least the length of the domain's longest chain. Window 0
then replaces the whole scan state, and a slice's signature depends only on its
seed, mask and configuration, whether it runs in KEYON, alone, after an abort or
as a diagnostic rerun. With a shorter CHAIN_LEN the chain tails keep data from
before the slice, so the signature depends on what ran before it, and a
diagnostic rerun compares against goldens of another context.

The slice load primes the scan-in stage from the new seed, so the first bit
that enters each chain in a slice belongs to that slice. Counting the shifts of
a slice from j = 0 across all its windows, shift j puts PS_i(S_j) into chain i,
with S_0 = seed and S_(j+1) = step(S_j). dom_si[i] holds that value before the
shift edge. The PRPG does not step during capture windows or between slices.

The same LFSR, phase shifter and scan-in register load the chains in ATE
sessions, with the ATE channels injected into the LFSR (see Framing), so dom_si
is the scan-in register in every session. The sharing has no configuration bit
and changes no LBIST result. Every signature, PREDICT value and OTP image of
release 1.0 stays the same.

dom_so is sampled at each shift edge of windows 1 to P, so the value seen at
shift j of a window is the chain's last cell before that shift. Window w unloads
the response of pattern w-1. The MISR is cleared at the slice load. It takes one
step per unloaded shift:

    M' = {M[62:0], 0} ^ (M[63] ? 0x1B : 0) ^ D

D[k] is the XOR of so[i] AND NOT mask[i] over the chains i whose row of the
space compactor table contains k. Every chain feeds three distinct MISR inputs,
and no input takes more than eight chains, so an error on any odd number of
chains in one shift reaches the MISR. mask is the slice's chain mask from its
seed record (1 = chain excluded).

With TP_ENABLE set the first unloading shift of each window also takes the
observation register of the window before it (see Test points).

The MISR value after the last shift of pattern 16k+15 is interval snapshot k.
The snapshot after pattern P-1 is the slice's signature, compared with the
golden signature of the final signature record. The live MISR reads in MISR_LO
and MISR_HI.

Slice results
^^^^^^^^^^^^^

A slice whose last shift edge e_last comes before the session's x0 is compared.
A mismatch sets the FAIL_MAP bit of the slice index, STATUS.FAIL and FAULT.DET
(fault_det) no later than edge e_last + 8. A failing slice does not change the
session's timing. With STOP_ON_FAIL set the session exits at the boundary after
the failing slice. STATUS.PASS is set when every slice ran and matched with no
abort and no error. PASS is decided at edge E, so an exit timeout after E
leaves it set.

Abort
^^^^^

Let a be the edge at which the ABORT write completes on APB, or the equivalent
edge of another abort source below.

=========================  =======================================================
Phase at edge a            Outcome
=========================  =======================================================
IDLE                       Nothing.
FETCH, DENY_WAIT           The session ends at once with ABORTED, PREDICT and CYCLES 0,
                           and IRQ_STATUS.DONE. An open OTP transfer completes in
                           the background with STATUS.OTP_OPEN.
QUIESCE (no answer yet)    The request is cancelled and PREDICT is rewritten to 2.
                           On accept, qreq_n is set at edge 2 and the session ends
                           with CYCLES = 2 and no change on the domain outputs.
                           On denial the session ends when QDENY falls, with
                           PREDICT and CYCLES 0.
ENTER, SHIFT, CAPTURE,     x0 = a + 2, or the undisturbed x0 if that is earlier.
SLICE_END                  PREDICT is rewritten to x0 + 11 + RESET_HOLD.
ATE                        x0 is the first edge from a + 2 on at which dom_clk is
                           back on clk_sys (see ATE session). PREDICT stays 0.
EXIT, RELEASE              Nothing.
=========================  =======================================================

STATUS.ABORTED is set when the abort is taken before the exit has started
(a < x0), also where a + 2 equals the undisturbed x0. An ABORT completing at
edge 0 or 1 is a cancel of the request, and one completing at edge 2 or later is
an abort of an owned session. From the completing
APB write to the release of isolation the abort takes at most 13 cycles in every
phase (limit 24), including between the launch and capture pulses, because nothing
programmable is on that path. A pulse already enabled completes, so no dom_clk
pulse is ever shorter than a clk_sys period, and dom_se is low for two edges
before dom_rst_n is asserted.

In LOS the launch is the last shift edge a and the capture is at a+1. An exit
or abort whose x0 falls in a LOS window clears dom_se at x0, whatever the window
would have set at that edge, so the domain reset at x0+2 is always seen with
dom_se low. With x0 = a the shift pulse at a completes, its unload is not
taken, and no capture pulse follows. With x0 = a+1 the capture pulse at a+1,
enabled at a, completes. From x0 = a+2 on no further pulse is due before the
exit's reset pulses at x0+3.

QACTIVE with WAKE_ABORT set acts as an ABORT at edge a = max(k+1, 2), where k is
the first edge at which the first QACTIVE synchronizer stage samples 1 during
the session. It is a level, so a QACTIVE that rises together with the accept
aborts at the first owned edge. With WAKE_ABORT clear, STATUS.WAKE_SEEN is set
instead. The session watchdog acts as an ABORT at a = PREDICT + 1 when qreq_n has
not risen at edge PREDICT, and sets ERR = WATCHDOG and FAULT.INF.

Q-Channel
---------

qaccept_n, qdeny and qactive pass through two-stage synchronizers. qreq_n is a
register. The controller follows the Q-Channel protocol: qreq_n does not rise
between its fall and the device's answer.

* Request. After the fetch, qreq_n is cleared. A session starts at the accept.
* Denial. When the synchronized qdeny is 1, qreq_n is set. When the
  synchronized qdeny returns to 0, RETRY_WAIT cycles pass and qreq_n is cleared
  again. After RETRIES retries (RETRIES + 1 requests in all) the last denial sets
  ERR = DENIED, and FAULT.INF in KEYON mode, not in an ATE session, and the
  session ends when qdeny falls.
* Entry timeout. When neither answer comes within CFG_QTIMEOUT cycles of qreq_n
  falling, ERR = QTIMEOUT and FAULT.INF are set and PREDICT is rewritten to 2.
  qreq_n stays low. An accept then ends the session with qreq_n set at edge 2,
  and a denial ends it with no retry.
* Exit. After edge E the session stays BUSY (PHASE = RELEASE) until the
  synchronized qaccept_n is 1. If that takes more than CFG_QTIMEOUT cycles,
  ERR = QTIMEOUT and FAULT.INF are set and the session stays BUSY until it comes.

Both timeouts count the synchronized answer. With qreq_n changing at edge f, an
answer is in time when the first stage of its synchronizer samples it at edge
f + CFG_QTIMEOUT - 2 or earlier.

The Q-Channel cannot withdraw an unanswered request, so the device's Q-Channel
interface must be reset together with rst_sys_n.

OTP records
-----------

The record set of slice index i starts at byte address BASE + 1024 x i, where
BASE is CFG_OTP_BASE. Word n of the set is at BASE + 1024 x i + 4n. With
CFG_TP.TP_ENABLE clear the set is release 1.0's:

==========  ===========================================================
Words       Content
==========  ===========================================================
0 to 7      Seed record: seed[31:0], seed[63:32], mask[31:0], mask[63:32],
            mask[95:64], mask[127:96], mask[159:128], CRC.
8 to 10     Final signature record: sig[31:0], sig[63:32], CRC.
16+3k to    Interval record k (k = 0 to 63): sig[31:0], sig[63:32], CRC.
18+3k
==========  ===========================================================

With TP_ENABLE set the seed record has ten words and the final signature record
follows it:

==========  ===========================================================
Words       Content
==========  ===========================================================
0 to 9      Seed record: seed[31:0], seed[63:32], mask[31:0], mask[63:32],
            mask[95:64], mask[127:96], mask[159:128], tp_en[31:0],
            obs_mask[31:0], CRC.
10 to 12    Final signature record: sig[31:0], sig[63:32], CRC.
16+3k to    Interval record k (k = 0 to 63): sig[31:0], sig[63:32], CRC.
18+3k
==========  ===========================================================

tp_en bit k enables control point k for the slice. obs_mask bit k set excludes
observation point k from the slice's observation register.

The CRC of a record is CRC-32 with the polynomial 0x04C11DB7 in reflected form,
initial value and final XOR 0xFFFFFFFF (the CRC of zlib), over the record's
data words in the order above, each word taken as four bytes with the least
significant byte first. A seed of zero is an invalid record.

The block issues one read at a time, reading the words of a record in
ascending address order, with otp_pprot, otp_pstrb, otp_pwrite and otp_pwdata
at 0, and keeps address and controls stable while otp_pready is low.
A PSLVERR, a CRC mismatch or a zero seed repeats the whole record, up to
RETRIES times. A record that still fails sets ERR = OTP with the slice index.
A transfer whose otp_pready stays low for PREADY_TIMEOUT access cycles is a
final error: ERR = OTP is set at once, the transfer stays open until
otp_pready rises or the system domain is reset, and STATUS.OTP_OPEN is set
meanwhile.

The first slice's seed and final signature records are fetched before qreq_n
falls, and an error there ends the session without a quiesce. Each later
slice's records are fetched during the slice before it. A record set that is
not complete and correct at its slice load ends the session at that boundary
(x0 is that edge) with ERR = OTP, and with FAULT.INF in KEYON mode, never in a
diagnostic session. A record that is retried successfully changes nothing in
the session's timing.

Diagnosis
---------

When CFG_DIAG.ENABLE is set, the first failing slice of a session is recorded
and STATUS.DIAG_PENDING is set. After the failing session has been released,
the block runs that slice again as a diagnostic session of its own, with its own
fetch, quiesce, PREDICT (N = 1), exit and IRQ_STATUS.DONE. STATUS.DIAG_SESSION is
set during it. Only ABORT is accepted until it ends.

The diagnostic session fetches the interval records one interval ahead of the
compare, the first two before qreq_n falls, and compares interval snapshot k
with interval record k. The unload of the last pattern of each interval (C rows
of 160 bits, the masked dom_so of each unloading shift) is written into the
capture buffer, and the buffer is frozen at the first mismatching interval. Beside the buffer
the block keeps the observation register taken into the MISR with that
unload, O_(16k+15) of the captured interval k (see Test points), which reads in
DIAG_OBS. At
the end DIAG gives the slice, the first failing interval and the captured
pattern, or NO_FAIL, and IRQ_STATUS.DIAG is set. A record that is late or bad
ends the session at the end of that interval's unload window with ERR = OTP and
DIAG.INVALID. The buffer reads through DIAG_ROW and DIAG_DATA0 to DIAG_DATA4 while
no session runs. Row r holds unloading shift r.

DIAG, IRQ_STATUS.DIAG and IRQ_STATUS.DONE are set together at edge E of the
diagnostic session. A late or bad interval record k starts the exit at x0 equal
to the last shift edge of window 16k + 16, and PREDICT is rewritten to
x0 + 11 + RESET_HOLD before the exit starts. This holds for interval records 0
and 1 too, whose errors do not stop the quiesce. An ABORT in the diagnostic
session follows the abort table and sets STATUS.ABORTED and DIAG.INVALID.

The diagnostic session is started once the block is idle, its commands are
answered and a RUN would not be refused for lockout or an open OTP transfer. It
writes PREDICT and CYCLES and clears DONE, ABORTED and WAKE_SEEN, and it keeps
PASS, FAIL, FAIL_MAP and ERR of the failing session. Its own final compare sets
FAIL, FAIL_MAP and FAULT.DET like that of any slice.

SLICE is set in every DIAG result. VALID is set when an interval snapshot
mismatched, and then INTERVAL is the first such interval and PATTERN is
16 x INTERVAL + 15. Otherwise both are 0. NO_FAIL is set when every interval was
compared and matched, and INVALID when the session ended early. A session that
located a failing interval and then ended early sets VALID and INVALID together,
and INTERVAL, PATTERN and the capture buffer still give the first failing
interval, because every earlier interval was compared and matched. Failing
slices after the first one are not recorded. DIAG keeps its value until a
CLEAR, an accepted RUN, RUN_SLICE or ATE start, or a system reset.

DIAG_DATA reads 0 while DIAG.VALID is clear and while DIAG_ROW is at or above
the CHAIN_LEN of the diagnostic session, rows 150 to 255 included, so it reads
its reset value after a system reset or a CLEAR. DIAG_OBS reads 0 while
DIAG.VALID is clear, and whatever DIAG_ROW holds otherwise. It reads 0 for a
session with TP_ENABLE clear. A system reset clears
STATUS.DIAG_PENDING, so a scheduled or running diagnostic session is dropped.

ATE compression
---------------

An ATE session is started through the TAP. The COMP_MODE instruction selects the
COMP_CFG data register. An Update-DR with START set is a one-shot request that
the system domain accepts or refuses. It is refused while a session runs, when
the fields are invalid, and when K is below K_MIN. An accepted request runs the
fetch-free quiesce and enter of an LBIST session. The ATE session has no
PREDICT. It is timed by the tester.

=======  ==========  =========================================================
Bits     Field       COMP_CFG (36 bits, shifted in from bit 0)
=======  ==========  =========================================================
[0]      START       One-shot start request.
[8:1]    CHAIN_LEN   Shift cycles C per pattern, 1 to 150.
[12:9]   WARMUP      Warm-up cycles before each shift, 0 to 15.
[18:13]  K           Capture window in tester cycles, K_MIN to 63.
[34:19]  PATTERNS    Patterns in the session, 1 to 65535.
[35]     STOP        End the running ATE session through the abort path.
=======  ==========  =========================================================

Capture-DR of COMP_CFG loads COMP_STATUS into bits [15:0], the dropped-update
flag of the TAP section into bit 16 and zeros above.

ATE session
^^^^^^^^^^^

Every Update-DR of COMP_CFG sends the register to the system domain. There an
update with STOP set ends a running ATE session through the abort path and is
otherwise ignored, START included. An update with START set and STOP clear is
a start request. It is refused, with COMP_STATUS.REFUSED set, while STATUS.BUSY
or STATUS.DIAG_PENDING is set, during the reset lockout, while an OTP transfer
is open, when CHAIN_LEN is 0 or above 150 or PATTERNS is 0, when a PULSES field of
CFG_CAPTURE is 0 or above 4, when CFG_CAPTURE.LAUNCH is 1, because the tester
shift clock cannot launch at speed across a clock-mux switch, when
CFG_SHIFT.PHASE is not 0, because a tester clock parked low would hold the
output of an inverted group gate high, and when K is
below K_MIN, which also sets COMP_STATUS.K_SMALL. GROUP_MASK 0xF is accepted in an ATE session, whose capture
windows then carry no pulse. A refusal changes nothing else.

A refused request sets REFUSED and writes K_SMALL with whether its K was below
K_MIN, so both describe the last start request. A start request that arrives
while a RUN or RUN_SLICE command is being checked, or while a diagnostic session
is being started, is refused as busy. RUNNING, OVERRUN and ENDED keep their
values after the session until the next accepted request.

An accepted request clears REFUSED, K_SMALL, OVERRUN, ENDED, ENTERED and
RUNNING, sets REQUESTED, and clears the fields of STATUS and the registers that
an accepted RUN clears. STATUS.BUSY and STATUS.ATE are set, PREDICT stays 0 and
qreq_n falls at once, because an ATE session fetches nothing. The quiesce, its
denial, retries and timeouts, and edges 0 to 3 of the enter are those of an
LBIST session. After edge 3 the clock controller switches dom_clk to clk_tst.
When the switch is complete, REQUESTED is cleared, COMP_STATUS.ENTERED is set
and STATUS.PHASE reads ATE. The PRPG then serves as the decompressor until the
session ends, and dom_se stays high except in capture windows. The switch is
requested at edge 3, and STATUS.PHASE reads ENTER until it is complete. With
CFG_TP.TP_ENABLE set dom_tp_en holds ATE_TP from edge 3 to x0 of the exit, and
no observation point is observed (see Test points).

A capture request of the framer runs the capture window of an LBIST session on
clk_sys. dom_clk is first switched to clk_sys. Let a_w be the first edge at
which that switch is complete. dom_se is cleared at a_w, train cycle t pulses at
a_w + 3 + t, dom_se is set at a_w + 2 + T, and the switch back to clk_tst is
requested at a_w + 3 + T, so edges a_w + 1, a_w + 2, a_w + 3 + T and
a_w + 4 + T carry no pulse. The acknowledgment is sent in the cycle in which
the switch back is complete.

The session ends normally after the final unload period. It ends through the
abort path on ABORT, STOP, an overrun, QACTIVE with WAKE_ABORT set, the ATE
watchdog, a reset of the tester domain and a reset of the JTAG domain. The ATE
watchdog fires when a clock switch or a capture has not completed within 256
clk_sys cycles, and sets ERR = WATCHDOG and FAULT.INF. Every end other than the
normal one sets STATUS.ABORTED.

STOP, an overrun, a reset of the tester domain and a reset of the JTAG domain act
as an ABORT at the first edge a that samples them in the system domain. QACTIVE
acts as in an LBIST session. The ATE watchdog counts clk_sys edges from edge 3
of the enter, or from the edge that samples a capture request, and acts as an
ABORT at the 256th edge after it when dom_clk is not back on clk_tst by then.
An abort source before edge 2 cancels the request as in an LBIST session, and
the session then ends at edge 2 with CYCLES = 2. A denied quiesce and an entry
timeout end an ATE session as they end an LBIST session. PREDICT stays 0 in
every case. Once the framer's final unload has started the end, a later abort
source changes nothing.

At the end the clock controller first returns dom_clk to clk_sys. No dom_clk
pulses while the clock controller switches in either direction, and at least two
clk_sys periods separate the last pulse of one clock from the first pulse of the
other. Let a be the edge that samples the end cause. While clk_tst runs, the
switch to clk_sys is complete no later than a + 11. A stopped clk_tst is
detected by the clock controller, which then forces the switch. With r the first
clk_sys edge after the last rising edge of clk_tst, a forced switch is complete
no later than r + 8. A clock parked before the end cause, or stopping at any
point of the switch, therefore leaves the switch complete no later than a + 12.
The switch times are checked by make test-unit-occ (end_sweep). Edge x0 of the
exit is the edge at which the switch is complete, and never earlier than a + 2
for an end through the abort path, so an abort in a capture window, where
dom_clk is already on clk_sys, has x0 = a + 2. An end cancels the window's train
when its edge a is a_w + 2 or earlier, or a_w + 1 or earlier for QACTIVE, so
no capture pulse follows. From edge a, or a + 1 for QACTIVE, dom_se keeps its
value until it falls at x0. From x0 on the exit timeline of an LBIST session
applies, up to qreq_n rising at E = x0 + 11 + RESET_HOLD, so isolation is
released no later than a + 23. CYCLES counts from edge 0 to E as in
LBIST. At E, STATUS.DONE, IRQ_STATUS.DONE and COMP_STATUS.ENDED are set and the
ended event is sent, which resets the framer and the compactor as a tester reset
does, at the first clk_tst edge after E and also with clk_tst parked, until the
fourth clk_tst edge after E + 1. A refused request also sends it. The framer's
running, done and overrun flags that the ended event or a system reset finds set
are ignored by the system domain until it sees them clear, so a session that
ended with clk_tst parked passes none of them to the next. STATUS.PASS is never
set by an ATE session, because the tester judges the responses.

The framer moves the PRPG only at tester edges of an ATE session. A framer
left in a warm-up or shift cycle by any end of the session, with clk_tst running
or parked, therefore never moves the PRPG at a clk_sys edge, and the next LBIST
session loads the chains as given in Scan data.


Framing
^^^^^^^

All ATE timing is in clk_tst cycles, counted in rising edges of clk_tst. The
framer is armed no later than four tester edges after COMP_STATUS.ENTERED is
set. It then idles until it samples ate_si = 0xA5, so pattern 0 starts on a
known tester edge whatever the quiesce latency. Let c be the edge that samples
the start code, L = 4 + WARMUP + C + K the pattern period and c_p = c + 1 + pL
the first edge of pattern period p. Periods 0 to PATTERNS-1 load patterns, and
period PATTERNS is the final unload period.

============================  ===========================================  =====================
Cycle of period p             Edge that samples ate_si                     Count
============================  ===========================================  =====================
Mask load m                   c_p + m                                      4
Warm-up t                     c_p + 4 + t                                  WARMUP
Shift j                       c_p + 4 + WARMUP + j                         C
Capture                       c_p + 4 + WARMUP + C to c_p + 3 + WARMUP     K, none in the final
                              + C + K                                      period
============================  ===========================================  =====================

* Mask load. Mask-load cycle m carries bits [8m+7:8m] of the pattern's mask
  word. Bits [7:0], [15:8] and [23:16] are chain indices (255 = unused) and bits
  [25:24] the mode: 0 no mask, 1 mask the listed chains, 2 observe only the
  first listed chain and mask every other chain, 3 as 0. Bits [31:26] are
  ignored. An index above 159 other than 255 selects no chain. In mode 2 a
  first index that selects no chain leaves every chain masked.
* Decompression. The PRPG's LFSR and its scan-in register are cleared at
  each mask-load edge, c_p to c_p + 3. Counting the warm-up and shift cycles
  from t = 0, the edge of cycle t sets S(t+1) = step(S(t)) ^ inj(ate_si), where
  inj places ate_si[k] at stage 8k and S(0) = 0, and loads the scan-in register
  with PS(S(t)), the phase shifter output of the state before the step. Shift j
  therefore puts PS_i(S(WARMUP + j)) into chain i, with PS_i as in Scan data.
  The ate_si bits of the last shift cycle reach no chain of the pattern, so of
  the 8 x (WARMUP + C) channel bits that a pattern offers, 8 x (WARMUP + C - 1)
  reach the chains. From the eighth cycle on every stage depends on the
  channel bits, so with WARMUP of 8 or more the first shift can take any LFSR
  state.
* Shift. The shift pulse of shift j is a rising edge of every dom_clk at the
  tester edge c_p + 5 + WARMUP + j, one edge after its ate_si sample. No other
  tester edge pulses dom_clk, and the only other pulses of a period are the
  clk_sys capture trains of its capture window.
* Unload. The shift pulses of period p unload the responses of pattern p-1.
  The value of dom_so just before the pulse of shift j is compacted and
  registered at that edge. ate_so[k] is the XOR of the chains i with
  i mod 8 = k that are neither excluded by ATE_MASK nor masked by period p's
  mask word. It holds the value of shift j from edge c_p + 5 + WARMUP + j to the
  next edge, so the tester samples it at c_p + 6 + WARMUP + j. ate_so is 0 in
  every other cycle, and the unload of period 0 carries the domain's state from
  before the session, which the tester ignores.
* Capture. The framer requests a capture from the system domain after the last
  shift pulse. The clock controller switches dom_clk to clk_sys, issues the
  CFG_CAPTURE trains with the same dom_se settling as in LBIST, switches back
  and acknowledges. K_MIN = 20 + ceil((T + 4) / 2), with T the
  launch-on-capture train of CFG_CAPTURE whatever LAUNCH holds, holds the request and
  acknowledgment synchronizers, both clock switches (up to W + 18 clk_sys
  cycles together with the capture window) and a margin of about two tester
  cycles, with clk_tst at 32 MHz. If the acknowledgment has not reached the
  framer by the last capture edge of the period, the framer holds,
  COMP_STATUS.OVERRUN is set and the session ends through the abort path. A
  faster tester clock can therefore overrun at K_MIN.

After period PATTERNS, which has the final unload and no capture, the session
ends through the exit sequence. Every end of an ATE session sends an 'ended'
event from the system domain that resets the framer, except a system reset,
which resets the framer directly (see Resets). A request is never taken
twice, because every Update-DR of COMP_CFG is delivered at most once. If clk_tst stops, the tester-domain logic holds
its state and resumes on the next edge. The tester must park clk_tst low when it
stops it.

The capture request leaves the framer at the edge of the period's last shift
pulse, c_p + 4 + WARMUP + C. An acknowledgment counts when the framer sees it at
or before the last capture edge c_p + 3 + WARMUP + C + K, and the next period
then starts at c_(p+1) as in the table. The framer reports the end of the final
period at the edge of its last shift pulse. ATE_MASK is taken at the end of
each mask load. It cannot change during a session, because writes to it are
refused while STATUS.BUSY is set.

TAP and register network
------------------------

The TAP follows IEEE 1149.1 with a 4-bit instruction register that captures
0b0001.

===============  ======  ========  =================================================
Instruction      Code    DR bits   Data register
===============  ======  ========  =================================================
IDCODE           0x1     32        0x1574_E0A3. Selected in Test-Logic-Reset.
COMP_MODE        0x8     36        COMP_CFG.
IJTAG_ACCESS     0x9     variable  The segment-insertion-bit network.
BYPASS           0xF     1         Bypass. Every unused code also selects it.
===============  ======  ========  =================================================

IJTAG_ACCESS selects a chain of four segment insertion bits (SIB), SIB0 nearest
tdo. A SIB is one bit. When its update stage is 1 the segment behind it is
spliced into the chain before the SIB bit. Each segment is a 46-bit register
access word: bit 0 WRITE, bits [12:1] ADDR, bits [44:13] DATA and bit 45 ERR. At
Update-DR an open segment sends its word to the system domain through a
handshake: a write is applied with the rules of an APB write, and a read fetches
the register at ADDR. At Capture-DR the segment loads the data of its last read
and ERR, which reports a refused access. The segments restrict ADDR as follows,
and an address outside the range sets ERR.

=====  ===================  ====================================================
SIB    Segment              Addresses
=====  ===================  ====================================================
0      Session control      CFG_SESSION to CMD (0x004 to 0x020) and
                            CFG_MBIST to MBIST_ELEM7 (0x0A0 to 0x0D4)
1      Status               STATUS to COMP_STATUS (0x024 to 0x054) and
                            MBIST_STATUS0 to MBIST_STATUS2 (0x0D8 to 0x0E0)
2      Diagnosis            DIAG, DIAG_ROW, DIAG_DATA0-4, DIAG_OBS
3      Capture and X        CFG_CAPTURE, CFG_SHIFT, CFG_TP, ATE_MASK0-4, ATE_TP
=====  ===================  ====================================================

APB and the network write one register file. When both write one register in
the same cycle, the APB write is applied first and the network write in the
next cycle, so the network's value remains. Access rules lists every meeting.

TAP timing
^^^^^^^^^^

The TAP controller, the instruction register and the data registers change on
the rising edge of tck. tdo and tdo_en change on the falling edge, so tdo holds
bit 0 of the selected shift stage through the rising edge that shifts it out.
The instruction register is loaded at the rising edge that leaves Update-IR,
and a COMP_CFG or network update is taken at the rising edge that leaves
Update-DR.

COMP_CFG transfers
^^^^^^^^^^^^^^^^^^

Every Update-DR of COMP_CFG hands the shifted word to a handshake into the
system domain, which presents it there as one request. A word is delivered
exactly once, or not at all when a JTAG reset tears it. Updates at least 10 tck
cycles apart are never dropped, so a full 36-bit scan never is. An Update-DR
that comes while the previous word is still in flight is dropped. It changes
neither COMP_CFG nor the system domain, and it sets bit 16 of the next
Capture-DR of COMP_CFG. That capture clears the flag.

Capture-DR of COMP_CFG loads a copy of COMP_STATUS that the system domain
refreshes in the tck domain whenever its handshake is idle. A capture therefore
loads one whole COMP_STATUS value, never a mix of two, and a change of
COMP_STATUS is loaded by every capture that comes 16 or more tck cycles after
it, with clk_sys at 64 MHz and tck at 16 MHz. Both figures are checked by make
test-unit-tap.

COMP_CFG has no update stage. Every update sends the word shifted in by its
own scan, so START and STOP act only through the update that carries them, and
the ended event of the system domain does not reach the JTAG domain.

Register network transfers
^^^^^^^^^^^^^^^^^^^^^^^^^^

Seen from tdo, the chain holds SIB0, the segment of SIB0 when it is open, SIB1,
the segment of SIB1, and so on up to SIB3 and its segment next to tdi. Its
length is 4 bits plus 46 for every open SIB, and a segment shifts bit 0 first.
Capture-DR loads each SIB bit from its update stage, and Update-DR loads the
update stage from the SIB bit. A segment is in the chain for a scan when its SIB
was open at the start of the scan, so the scan that opens a SIB does not reach
its segment and the scan that closes one still does.

Every Update-DR sends the words of all the segments that were in the chain in
one transfer. The system domain takes them in SIB order, one access after the
other, so a later segment sees the outcome of the earlier ones, and returns
the answers of all of them together. A word whose ADDR is outside its segment's
range is not applied and answers ERR. At Capture-DR an open segment loads
WRITE = 0, the ADDR of its last word, the DATA of its last read and ERR, which
is set when its last access was refused. A write leaves DATA unchanged, and a
refused read sets it to 0. A read of an address outside the segment, such as
ID, answers ERR with DATA 0 and changes no register, so it serves where a scan
must send a word without effect.

An answer is loaded by a Capture-DR that follows its Update-DR after at least
24 tck cycles in Run-Test/Idle, with clk_sys at 64 MHz and tck at 16 MHz (make
test-unit-tap). A transfer with a CMD write can need up to 4 tck cycles more,
the 16 clk_sys cycles the sequencer may take to answer, which the unit bench
does not measure. A Capture-DR that comes before the answer loads ERR set and
DATA 0, and a later capture loads the answer. Updates at least 32 tck cycles
apart are never dropped, so a scan that reaches a segment never is. An
Update-DR that comes while a transfer is still outstanding is dropped. It sends
nothing and sets ERR in the next Capture-DR of each segment that was in the
chain, and that capture clears the flag. A system reset that
comes while the system domain works through a transfer drops the words not yet
applied, and the transfer then answers ERR for each of its segments. A transfer
still in its handshake when a system reset comes is applied after that reset.
The system domain reads as busy to the network from the third clk_sys edge
that samples rst_sys_n low until edge r + 7, when the answer path is ready
again, and after that while a transfer held over the reset is applied. The TAP
samples the busy flag through a two-stage synchronizer on tck, so an Update-DR
whose first-stage sample, two tck edges before it, falls in that time is
dropped like one that comes while a transfer is outstanding.

Resets
------

System domain
^^^^^^^^^^^^^

A reset of the system domain alone ends any session at once. pready,
otp_psel and otp_penable are low and qreq_n is high from the moment rst_sys_n is
low. qreq_n stays high without a glitch until the reset lockout ends, so the
domain's Q-Channel device never sees a request from before the reset. Let e1 be
the first clk_sys edge that samples rst_sys_n low. Edges are counted from e1 on,
also past the end of the reset, so for a reset of one or two cycles edge e1 + 2
already samples rst_sys_n high. The other outputs take the values listed below
no later than edge e1 + 2 and keep them until the two-stage synchronizer has
released the system domain. The dom_clk outputs run from edge e1 + 3 when the clock
mux was on clk_sys. At power-up the mux state is unknown, so they may need up to
8 edges (make formal, wtn_fv_clk_mux), and rst_tst_n must be asserted together
with rst_sys_n at power-up, because a tester half that powers up selected with
clk_tst parked would otherwise hold the mux until the system reset ends. When
the mux was on clk_tst, the dom_clk outputs run on clk_sys from edge e1 + 13
at the latest with clk_tst running, and with clk_tst parked from edge e1 + 3 or
edge t + 8, whichever is later, where t is the first clk_sys edge after the
last rising edge of clk_tst (make test-unit-occ,
reset_tester). The
stopped-clock detector is reset only with the tester domain, so it keeps
counting through a system reset. The values are:

* dom_rst_n is 0, dom_se is 0, dom_tp_en is 0, and every dom_clk is
  free-running on clk_sys.
* dom_iso_en, dom_hold_en, dom_mem_bypass and dom_test_mode are 1, so scan data
  never reaches the neighbouring domains as functional output before the domain
  has been reset. Where they were 0 before the reset, dom_test_mode and
  dom_mem_bypass are set one edge after dom_iso_en and dom_hold_en, no later
  than edge e1 + 3.
* qreq_n is 1, pready is 0, otp_psel is 0, fault_det, fault_inf and irq are 0.

Let r be the first edge at which rst_sys_n is sampled 1.
dom_mem_bypass and dom_test_mode are cleared at edge r + 10, dom_iso_en and
dom_hold_en at edge r + 11, and dom_rst_n is set at edge r + 11 + RESET_HOLD,
with RESET_HOLD at its reset value 16. APB transfers complete again from edge
r + 2. Commands are refused (PHASE = LOCKOUT)
until dom_rst_n has been set, the synchronized qaccept_n is 1 and the
synchronized qdeny is 0. All registers take their reset values.

A COMP_CFG update taken while the system domain is in reset is not dropped and
does not set the dropped-update flag. Its word waits in the handshake and is
delivered once the synchronized system reset has been released, so it reaches
the sequencer in the reset lockout. There a START is refused with
COMP_STATUS.REFUSED, and a STOP is ignored because no session runs. A JTAG
reset during the wait tears the word, which is then not delivered.

A system reset also resets the ATE framer and the compactor. The system domain's
synchronized reset is caught asynchronously in the tester domain and acts at
once, so the framer and the compactor take it at the first clk_tst edge after
edge e1 + 1, or at the first edge after clk_tst restarts when it was parked, and
ate_so is 0 from that edge. The framer leaves this reset at the fourth clk_tst
edge after the system domain's synchronized reset ends, and is armed by the next
ENTERED as after a tester reset. A system reset never reaches the framer as an
'ended' event or a capture acknowledgment. Such an event on its way to the
tester domain when the system reset comes may be lost.

The PRPG's LFSR and scan-in register are cleared at every clk_sys edge of the
synchronized system reset at which the clock mux is on clk_sys. A reset that
lasts until the mux has returned to clk_sys therefore clears them. A shorter
reset while the mux is on clk_tst can leave them uncleared, which nothing reads,
because every slice loads its seed and every ATE pattern clears them at its mask
load.

Tester domain
^^^^^^^^^^^^^

A reset of the tester domain alone clears the framer and the compactor and
drives ate_so to 0. It does not clear the PRPG, which the framer stops driving.
The system domain sees the reset through a synchronizer and ends a running ATE
session through the abort path. An LBIST session is not affected.

Inside the tester domain the reset is caught asynchronously and acts at once, so
the framer and the compactor take it at the first clk_tst edge after rst_tst_n
falls, also when clk_tst was parked through the reset, and ate_so is 0 from that
edge. The framer's flags toward the system domain (running, done, overrun and
the capture request) are cleared at once, also with clk_tst stopped. By the time
the framer leaves the reset, the system domain has ended the interrupted session
and cleared ENTERED, so a start code sent while that session ends is ignored.
The next ENTERED arms the framer as usual, also for a session requested while
clk_tst was parked.

Like trst_n, every rst_tst_n pulse reaches the system domain, also one shorter
than a clk_sys period, because the synchronizers of rst_tst_n in both domains
catch it asynchronously and pass it on through two stages. A running ATE
session then ends through the abort path. The synchronized copies are released
at the fourth edge of their clock after rst_tst_n rises. The clk_sys copy is
asserted at a clk_sys edge for at least one cycle, and the clk_tst copy is
asserted at once and released only while clk_tst runs.

JTAG domain
^^^^^^^^^^^

trst_n low, or the TAP reaching Test-Logic-Reset, selects IDCODE, clears the
dropped-update flag of COMP_CFG and closes every SIB. tdo_en is 0. A running ATE session ends through
the abort path, and the PRPG is not cleared. An LBIST session is not affected.
A transfer to the system domain that is torn by the reset is not delivered.

trst_n resets the TAP controller, the instruction register, the dropped-update
flag, tdo_en, the SIBs, the segments and the requests of the COMP_CFG and
network handshakes asynchronously, so they are cleared while tck is stopped.
Test-Logic-Reset reached through tms clears them at the tck edge that enters
it.

Every trst_n pulse that resets the TAP reaches the system domain, also one
shorter than a clk_sys period with tck running, and a running ATE session then
ends through the abort path. The system domain catches the JTAG reset
asynchronously and passes it on through two clk_sys stages, so its
synchronized JTAG reset rises and falls on clk_sys edges. It is asserted from
the second or third edge after the TAP is reset, for at least one cycle, and
released at the fourth edge after the TAP leaves Test-Logic-Reset. The system
domain takes no COMP_CFG or network request while it is asserted. A word in
flight when the reset comes is delivered whole or not at all, never twice. The
reset also clears the tck-side copy of COMP_STATUS and restarts its refresh, so
the first Capture-DR of COMP_CFG after the reset, which follows an instruction
scan, loads the current value.

The words of a network transfer in flight when a JTAG reset comes are applied
all together or not at all, and never twice. Words that have reached the
system domain are applied, but their answer is dropped, so every segment
captures 0 the first time it is in the chain after the reset.

Memory BIST
-----------

The block tests up to four memories of the domain through a memory test bus to
their collars. It runs a programmable March test at the shift edges of LBIST
slices, so the memory test takes no cycle of its own, and PREDICT, CYCLES and
the logic signatures are the same with it as without it. The memory outputs are
bypassed in LBIST (dom_mem_bypass), so the logic test does not see the
memories. Every memory enable resets to 0. With all of them clear the block
runs, checks its configuration and reads its OTP records as it does without
memory BIST. ATE sessions and diagnostic sessions run no memory test.

Memory test bus
^^^^^^^^^^^^^^^

=============  =====  =====  ==========  ===============================================
Port           Dir    Width  Clock       Description
=============  =====  =====  ==========  ===============================================
dom_mb_sel     out    4      see text    Bit m selects memory m.
dom_mb_addr    out    12     see text    Word address.
dom_mb_wdata   out    32     see text    Write data.
dom_mb_we      out    1      see text    Write.
dom_mb_re      out    1      see text    Read.
dom_mb_rdata   in     32     see text    Read data of the selected memory.
=============  =====  =====  ==========  ===============================================

Memory m is clocked by dom_clk[g], where g is the GROUP field of MBIST_MEMm, and
its clock edges are the rising edges of that dom_clk. At a clock edge that
samples its bit of dom_mb_sel set, a memory takes only the test bus. It writes
dom_mb_wdata to the word at dom_mb_addr when dom_mb_we is 1, reads that word
when dom_mb_re is 1 and makes no access when both are 0. The block never sets
both.

dom_mb_sel never has more than one bit set. It is 0 in reset, in functional
mode, in ATE and diagnostic sessions and in LBIST sessions with every enable
clear. In an LBIST session it is 0 up to the first slice load at edge 5 and is
cleared no later than edge x0 of the exit, on the abort path as well, so it is 0
ten edges before test mode is released. Between the first slice load and x0,
the span of the session's slices, it follows the schedule below and keeps its
value across slice boundaries, where no dom_clk pulses. dom_mb_addr,
dom_mb_wdata, dom_mb_we and dom_mb_re are 0 while dom_mb_sel is 0.

Memory BIST registers
^^^^^^^^^^^^^^^^^^^^^

The memory test is configured in CFG_MBIST, MBIST_MEM0 to MBIST_MEM3 (memory m
at 0x0A4 + 4m), MBIST_MARCH and MBIST_ELEM0 to MBIST_ELEM7 (element k at
0x0B8 + 4k). It reports in STATUS and in MBIST_STATUS0 to MBIST_STATUS2.

=======  ============  ==========================================================
Bits     Field         CFG_MBIST description
=======  ============  ==========================================================
[3:0]    EN            Bit m set: memory m is tested in LBIST sessions. Reset 0.
[4]      STOP_ON_FAIL  End a KEYON session at the end of the slice with a failing compare. Reset 0.
[20:8]   SEG_WORDS     Words per segment of a one-slice session, a power of two from 1 to 4096. Reset 512.
=======  ============  ==========================================================

=======  ============  ==========================================================
Bits     Field         MBIST_MEMm description
=======  ============  ==========================================================
[12:0]   WORDS         Words of the memory, 1 to 4096. Reset 4096.
[21:16]  WIDTH         Data bits W of the memory, 1 to 32. Reset 32.
[25:24]  LATENCY       Read latency L_m in clock edges of the memory, 1 or 2. Reset 1.
[29:28]  GROUP         Clock group g. The memory is clocked by dom_clk[g]. Reset 0.
=======  ============  ==========================================================

=======  ============  ==========================================================
Bits     Field         MBIST_MARCH description
=======  ============  ==========================================================
[3:0]    ELEMENTS      Elements of the March program, 1 to 8. Reset 6.
[4]      BACKGROUND    0 solid, 1 checkerboard. Reset 0.
=======  ============  ==========================================================

=======  ============  ==========================================================
Bits     Field         MBIST_ELEMk description
=======  ============  ==========================================================
[0]      ORDER         0 ascending addresses, 1 descending.
[6:4]    OPS           Operations at each address, 1 to 4.
[9:8]    OP0           First operation: 0 r0, 1 r1, 2 w0, 3 w1.
[11:10]  OP1           Second operation, coded as OP0.
[13:12]  OP2           Third operation, coded as OP0.
[15:14]  OP3           Fourth operation, coded as OP0.
=======  ============  ==========================================================

=======  ============  ==========================================================
Bits     Field         STATUS description
=======  ============  ==========================================================
[20]     MBIST_FAIL    A memory compare of the last session failed.
[26:21]  MBIST_SEGS    The segment count NSEG of the current configuration (see
                       One-slice sessions), formed from the WORDS fields of
                       the enabled memories whether they are valid or not, so
                       that a WORDS of 0 adds no segment. 63 for 63 or more and
                       while SEG_WORDS is invalid, 0 with every EN bit clear.
=======  ============  ==========================================================

=======  ============  ==========================================================
Bits     Field         MBIST_STATUS0 description (first failure)
=======  ============  ==========================================================
[0]      VALID         A compare has failed, and the fields below describe the first one.
[2]      ADDR_TEST     The failing read belongs to an address-line test.
[4:3]    MEMORY        Memory of the failing read.
[8:5]    STEP          Element 0 to 7 of the program, or bit k of an address-line test.
[10:9]   OPERATION     Operation 0 to 3 of the element, or of bit k of an address-line test.
[22:11]  ADDRESS       Address of the failing read.
[27:23]  SLICE         Slice index of the slice in which the compare came.
=======  ============  ==========================================================

MBIST_STATUS1 holds the failing bits of the first failure, the read data XOR
the expected data, with the bits at and above the memory's width at 0.

=======  ============  ==========================================================
Bits     Field         MBIST_STATUS2 description (progress)
=======  ============  ==========================================================
[0]      ISSUED        The last session issued at least one memory operation.
[1]      COMPLETE      The last session had a memory test, and every item of it ended before x0, every read compared.
[2]      ADDR_TEST     The last operation issued belongs to an address-line test.
[4:3]    MEMORY        Memory of the last operation issued.
[8:5]    STEP          Element or address bit of the last operation issued.
[10:9]   OPERATION     Operation 0 to 3 of the last operation issued.
[22:11]  ADDRESS       Address of the last operation issued.
[27:23]  SEGMENT       Segment n of the last one-slice session with a memory test, also when it issued no operation. 0 after any other session.
=======  ============  ==========================================================

CFG_MBIST, MBIST_MEM0 to MBIST_MEM3, MBIST_MARCH and MBIST_ELEM0 to MBIST_ELEM7
follow the access rules and the meeting outcomes of the CFG_* registers.
MBIST_STATUS0 to MBIST_STATUS2 are read-only and can be read while a session
runs, and MBIST_STATUS2 then shows the position reached so far.
STATUS.MBIST_SEGS follows the configuration registers, and every access that
starts after a write to them has completed reads the new value. CLEAR and an
accepted RUN, RUN_SLICE or ATE start clear STATUS.MBIST_FAIL and MBIST_STATUS0
to MBIST_STATUS2. An accepted RUN or RUN_SLICE of a one-slice session with a
memory test sets MBIST_STATUS2.SEGMENT to its segment n at the same time. In
the register network the configuration registers (0x0A0 to 0x0D4) belong to the
session control segment and MBIST_STATUS0 to MBIST_STATUS2 (0x0D8 to 0x0E0) to
the status segment. The network keeps its four SIBs, so its chain at reset is
unchanged.

March program
^^^^^^^^^^^^^

Let W be the WIDTH of the memory under test and B(a) the background word of
address a over bits 0 to W-1. With BACKGROUND = 0 (solid) B(a) is 0. With
BACKGROUND = 1 (checkerboard) bit b of B(a) is (a + b) mod 2, so within the
width even addresses hold 0xAAAA_AAAA and odd addresses 0x5555_5555. The
checkerboard is logical and does not follow the memory's physical bit and row
order. w0 writes B(a) and w1 its complement. r0 reads and expects B(a), r1 its
complement. Bits at and above W are written 0 and are not compared.

The program runs elements 0 to ELEMENTS-1 in order over the address range of
the item. Element k visits the range in ascending order when its ORDER is 0 and
in descending order when it is 1. At each address it performs OP0 to
OP(OPS-1) in order before it moves to the next address. Operation fields from
OPS on, and elements from ELEMENTS on, are ignored. With OPS_total the sum of
the OPS fields of elements 0 to ELEMENTS-1, the March over a range of G words
has G x OPS_total operations.

The reset program is March C- on a solid background, 10 operations per word.
Its two elements of free address order run ascending.

===========  ===========  ======================
Register     Reset        Element
===========  ===========  ======================
MBIST_ELEM0  0x0000_0210  ascending (w0)
MBIST_ELEM1  0x0000_0C20  ascending (r0, w1)
MBIST_ELEM2  0x0000_0920  ascending (r1, w0)
MBIST_ELEM3  0x0000_0C21  descending (r0, w1)
MBIST_ELEM4  0x0000_0921  descending (r1, w0)
MBIST_ELEM5  0x0000_0010  ascending (r0)
MBIST_ELEM6  0x0000_0000  not used
MBIST_ELEM7  0x0000_0000  not used
===========  ===========  ======================

Operation timing
^^^^^^^^^^^^^^^^

Number the shift edges of an LBIST session 1 to Q in time order, through all
its windows and slices, with Q = N x (P+1) x C for N slices. These are the
session's operation edges. Every group shifts at every shift edge, so every
memory has the same Q operation edges. For a memory in group g, operation edge
j is its clock edge at shift edge j. That is the rising clk_sys edge of the
shift when PHASE_g is 0, and the falling edge half a period earlier when
PHASE_g is 1 (see Staggered shift). The other clock edges of a memory in a session are the
capture pulses of its group, which are rising edges. Operations are issued at
operation edges only, so the block never operates in a capture window, at a
settle edge, between slices, in an exit, in an ATE session or in functional
mode.

The memory test of a session is a list of items, each on one memory. The first
item starts at operation edge 1, and each later item at the operation edge after
the last one of the item before it. An item of K operations on memory m takes
1 + K + L_m operation edges, where L_m is the LATENCY of the memory:

* The first, the select edge, carries no operation.
* The next K carry the operations of the item in order, one at each edge.
* The last L_m, the tail, carry no operation.

An item without operations still takes its select edge and its tail. An
operation occupies one operation edge, and a read is compared while the later
operations go on, so the memory test adds no clk_sys cycle to a session.

Memory m of an item is selected from the operation edge after the select edge
to the last tail edge of the item. It samples dom_mb_sel[m] = 1 at each of its
clock edges in that span, capture pulses included, and 0 at every other clock
edge. At the select edge, and at any capture pulse between the select edge and
the next operation edge, no memory is selected and the whole bus is 0. The
select of one memory is therefore cleared before that of the next is set,
whatever their phases.

At an operation edge the memory samples the operation on dom_mb_we, dom_mb_re,
dom_mb_addr and dom_mb_wdata. dom_mb_wdata carries the word written at a write
and the word expected at a read, with the bits at and above W at 0. At the
other edges of the span it samples dom_mb_we and dom_mb_re at 0, with
dom_mb_addr and dom_mb_wdata as at the last operation of the item. In an item
without operations they are 0 over the whole tail.

Every bus line is launched on the kind of clk_sys edge at which the memory it
serves samples it next, the falling edge for a shift pulse of a falling-phase
group and the rising edge otherwise. Let k be a clock edge of memory m and k'
the clock edge of m before it. Between k' and k, dom_mb_sel[m] changes only on
clk_sys edges of the kind of k, no earlier than k' and at least one clk_sys
period before k. When memory m samples its select bit set at k, the same holds
for dom_mb_we, dom_mb_re, dom_mb_addr and dom_mb_wdata. A change at k' itself is
launched by that edge.

The shared lines (dom_mb_we, dom_mb_re, dom_mb_addr and dom_mb_wdata) therefore
follow the memory of the current item. Within the item they change on the edge
kind of its memory's next clock edge. For a falling-phase memory, dom_mb_we and
dom_mb_re return to 0 on a rising edge before the first capture pulse of its
group in a window, and its next operation is launched on a falling edge after
the last one. In a window in which the group has no capture pulse the lines may
hold their values over the window. At the end of an item the shared lines return
to 0 with the select of its memory, on the edge kind of that memory's next clock
edge, be it an operation edge or a capture pulse. The next item sets its select
and the shared lines of its first operation together, on the edge kind of its
first operation edge. The select edge between the two items leaves room for
both, whatever the phases of the two memories and whether a capture window or a
slice boundary lies between. The exit clears the bus in the same way, so a
falling-phase memory whose group shifts at x0 sees it cleared on the falling
edge one period before that pulse, and every other memory on the rising edge
before x0.

A read issued at clock edge k of memory m is compared at its clock edge
k + L_m, which can be an operation edge, a tail edge or a capture pulse. The
block samples dom_mb_rdata at that edge, on the falling clk_sys edge for a
shift pulse of a falling-phase group and on the rising edge otherwise. The
compare fails when any of bits 0 to W-1 differs from the expected data.

No dom_clk pulse reaches the domain between two slices of a KEYON session, so
the read pipeline of a memory holds there. The schedule continues across the
boundary. The memory test pauses after the last shift edge of one slice and
resumes at the first shift edge of the next, and a read issued in the last L_m
operation edges of a slice is compared at the first clock edges of the next
slice. A one-slice session hands the domain back after its slice, so its items
must end by the last shift edge of the slice, which RUN and RUN_SLICE check.

No operation is issued at the dom_clk pulse of edge x0 or later, and a read
whose compare edge would come at or after that pulse is not compared.

In LOS the launch edge a is an operation edge and the capture pulse at a+1 is
a clock edge without an operation. The capture trains, STAGGER and GROUP_MASK
set only which capture pulses the group of a memory gets, and so where a read
issued near the end of a window is compared. A masked group gives its memories
no capture pulse. By the integration rules below, test points neither act on
nor observe the memory test, so TP_ENABLE changes no memory test result.

KEYON sessions
^^^^^^^^^^^^^^

A RUN in KEYON mode tests every enabled memory whole. Its items are the March
over addresses 0 to WORDS-1 of each enabled memory, in the order memory 0 to 3,
and the March of one memory can span several slices. RUN refuses a KEYON
session in which

    sum over enabled m of (1 + WORDS_m x OPS_total + L_m)  >  N x (P+1) x C

so an accepted session completes the March of every enabled memory, every read
compared, by the last shift edge of its last slice. Four memories of 4,096
words at latency 2 with the reset program need 163,852 operation edges. At
P = 256 and C = 150 a slice has 38,550, so a KEYON session of 5 slices is
accepted and one of 4 slices is refused.

One-slice sessions
^^^^^^^^^^^^^^^^^^

RUN_SLICE, and RUN in SLICE mode, run one slice of index i. The domain is reset
after the slice, so the memory contents do not survive into a later session,
and each one-slice session tests a part of the memories. Its items are, in
order:

1. the address-line test of each enabled memory, in the order memory 0 to 3,
2. the March over segment n = i mod NSEG.

Address-line test. Let A_m be the address width of memory m, the smallest A
with 2^A at or above WORDS_m (0 for a memory of one word). For each address bit
k from 0 to A_m - 1 in ascending order, the test issues four operations at
consecutive operation edges. Numbered 0 to 3 in this order, they are a write of
all zeros to address 0, a write of all ones to address 2^k, a read of address 0
that expects all zeros and a read of address 2^k that expects all ones. The
data is taken over the memory's width, whatever BACKGROUND holds. The test has
4 x A_m operations. An address-decoder fault that makes address 2^k reach the
word of address 0, or address 0 reach that of 2^k, fails operation 2, the read
of address 0. Every one-slice session therefore checks each address bit of
every enabled memory whole.

Segments. Enabled memory m is split into NSEG_m = ceil(WORDS_m / SEG_WORDS)
segments of SEG_WORDS words, the last one shorter when WORDS_m is not a
multiple of SEG_WORDS. The segments are numbered from 0 across the enabled
memories in memory order, and the segment count NSEG is the sum of NSEG_m. With
B_m the number of segments of the enabled memories below m, segment n lies in
memory m when B_m <= n < B_m + NSEG_m. It covers the addresses from
(n - B_m) x SEG_WORDS up to one less than the smaller of
(n - B_m + 1) x SEG_WORDS and WORDS_m. Slice index i tests segment i mod NSEG,
so slice indices 0 to 31 reach every segment when NSEG is 32 or less. The March
of a segment covers the cells of that segment only, so coupling between cells
of different segments is covered only by a KEYON session.

RUN and RUN_SLICE refuse a one-slice session when NSEG is above 32, or when

    sum over enabled m of (1 + 4 x A_m + L_m)
        + max over enabled m of (1 + min(SEG_WORDS, WORDS_m) x OPS_total + L_m)  >  (P+1) x C

The second term is the longest segment item that the configuration can give, so
whether a configuration is accepted does not depend on the slice index. With
four memories of 4,096 words at latency 1, the reset program and the reset
session (P = 256, C = 150, 38,550 shift edges), SEG_WORDS = 512 gives NSEG = 32
and 200 + 5,122 = 5,322 operation edges and is accepted. SEG_WORDS = 256 gives
NSEG = 64 and SEG_WORDS = 4,096 gives 41,162 operation edges, and both are
refused.

Configuration checks
^^^^^^^^^^^^^^^^^^^^

With any EN bit set, RUN and RUN_SLICE are also refused, with ERR = CFG, when
any of these holds:

* SEG_WORDS is 0, above 4096 or not a power of two.
* WORDS of an enabled memory is 0 or above 4096, its WIDTH is 0 or above 32, or
  its LATENCY is 0 or 3.
* ELEMENTS is 0 or above 8, or the OPS field of an element below ELEMENTS is 0
  or above 4.
* A read of the program, taking the operations of elements 0 to ELEMENTS-1 in
  order, does not expect the value of the last write before it, or comes before
  any write. Such a program fails on a good memory. March C- meets this rule.
* A RUN in KEYON mode breaks the rule of KEYON sessions.
* A one-slice session has NSEG above 32 or breaks the rule of one-slice
  sessions.

With every EN bit clear none of these is checked. The fields of a memory whose
EN bit is clear are never checked. The sequencer evaluates these rules beside
its other RUN checks, in the same pipeline of adders, multipliers, shifts and
comparators, without a divider, and has their verdict in the same cycle as the
others. A RUN or RUN_SLICE is therefore answered in the same cycle whether the
memory test is enabled or not, within the 16 cycles of the access rules. The
diagnostic session runs no memory test and makes none of these checks, and an
ATE start does not look at the enables.

Memory test results
^^^^^^^^^^^^^^^^^^^

A slice passes only if its logic signature matches and none of its memory
compares fails, and a slice with a failing compare counts as mismatched for
FAIL_MAP, STATUS.FAIL and STATUS.PASS. A compare belongs to the slice in whose
span it comes, from the slice load to the next slice load or to x0.

==================================  ==========================================================
Event                               Outcome
==================================  ==========================================================
A compare fails                     STATUS.MBIST_FAIL, STATUS.FAIL, the FAIL_MAP bit of the slice index and FAULT.DET (fault_det) are set no later than rising clk_sys edge e + 8 after a compare at rising edge e, and e + 7 after a compare at the falling edge half a period before edge e. The first failing compare after a CLEAR or an accepted command also sets MBIST_STATUS0 and MBIST_STATUS1 by that edge, and later ones leave them unchanged.
A compare fails, STOP_ON_FAIL set   A KEYON session exits at the end of that slice, with x0 at the next slice load edge, as a logic mismatch does with CFG_SESSION.STOP_ON_FAIL. PREDICT is rewritten to x0 + 11 + RESET_HOLD before x0. A failure in the last slice changes nothing.
Last item ends before x0            MBIST_STATUS2.COMPLETE is set.
Session ends                        STATUS.PASS is set under the rule of Slice results and only if no compare of the session failed.
Logic signature mismatch            As in Slice results. With CFG_DIAG.ENABLE set the diagnostic session is scheduled for the first slice with a logic mismatch, and a slice that failed only its memory test is not rerun.
==================================  ==========================================================

CFG_MBIST.STOP_ON_FAIL and CFG_SESSION.STOP_ON_FAIL act independently. The
diagnostic session runs no memory test and keeps STATUS.MBIST_FAIL and
MBIST_STATUS0 to MBIST_STATUS2 of the failing session.

Memory test ends and resets
^^^^^^^^^^^^^^^^^^^^^^^^^^^

ABORT, QACTIVE with WAKE_ABORT set and the session watchdog end the memory test
at the x0 that the abort table gives, a + 2 at the latest. No operation is
issued from the pulse of x0 on, dom_mb_sel is cleared no later than x0, and
isolation is released at x0 + 11 as before, no later than 13 cycles after the
ABORT write (limit 24). A session that ends at a slice boundary, through an OTP
error or either STOP_ON_FAIL, ends its memory test there. After any of these
ends MBIST_STATUS2 shows the last operation issued, and COMPLETE is set when
every item ended before x0, as in an undisturbed session. A session that ends
before its first slice load runs no memory test.

A system reset stops the memory test at once. The bus outputs are 0 no later
than edge e1 + 2, like the other outputs in Resets, so the free-running dom_clk
pulses from e1 + 3 find every memory deselected. A clock edge of a memory before
e1 + 3 may still take an operation set before the reset. The bus is cleared at
once on a rising clk_sys edge, the only exception to the launch rule of
Operation timing, so a falling-phase memory can see it cleared half a period
before a clock edge. STATUS.MBIST_FAIL,
MBIST_STATUS0 to MBIST_STATUS2 and the configuration registers take their reset
values, so the memory test is off after a system reset. A reset of the tester or
the JTAG domain alone does not affect an LBIST session, and its memory test runs
on.

Memory BIST integration rules
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

* Memory m and its collar are clocked by dom_clk[GROUP] alone.
* At a clock edge that samples its select bit set, the memory performs the bus
  operation and ignores its functional port. With the bit clear it takes its
  functional port, which carries scan data in LBIST. On a fault-free memory
  the memory test passes whatever the memory holds before an item, because
  every accepted program writes each cell before reading it and the
  address-line test writes before it reads. With a fault whose effect depends
  on the stored value, the first failure recorded can still depend on it. A
  cell that cannot fall, for example, is found at element 1 of March C- when it
  starts at 1 and at element 3 when it starts at 0.
* dom_mb_rdata carries the read data of the memory whose select bit is set in
  bits 0 to WIDTH-1. The data of a read sampled at clock edge k must be at the
  port at clock edge k + LATENCY, whatever the bus carries at edges k + 1 to
  k + LATENCY, capture pulses included. A read path that advances only at read
  operations, or that needs more than two edges, is not supported.
* While dom_mem_bypass is set, no memory output and no part of the collar's
  test-bus logic reaches a scan cell, dom_so or an observation point, and no
  control point acts on the test bus, the select or the read data. Memory BIST
  then changes no signature, and the test points and capture trains change no
  memory test result.
* The bus outputs are launched on the kind of clk_sys edge of the next clock
  edge of the memory they serve, the falling edge for the shift pulses of a
  falling-phase group and the rising edge otherwise (see Operation timing), and
  dom_mb_rdata is sampled on the same kind of edge.
  The domain's paths from the bus ports to the memory inputs, and from the
  memory clock to dom_mb_rdata, must meet one clk_sys period to the memory's
  next clock edge. The block's constraints time the bus outputs and
  dom_mb_rdata against the rising and the falling clock at every dom_clk port,
  because a register field chooses the group, and leave the domain 30 % of the
  period, 4.7 ns at 64 MHz, as they do for the other ports.
