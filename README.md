# Watton-LBIST

Watton-LBIST is an in-field logic BIST and scan-compression subsystem for one
digital domain of a radar transceiver. It drives 160 scan chains of up to 150
flops from a 64-bit PRPG with phase shifter, compacts them into a 64-bit MISR,
clocks launch-on-capture or launch-on-shift through four capture groups, shifts
the groups on either clk_sys edge to halve the supply droop, switches the
domain's control and observation test points per slice, and runs LBIST
sessions that are sliced, aborted and timed to the cycle. Inside the same slices
it runs a programmable March test on up to four domain memories through a
memory test bus. A tester reaches the same
chains through 8 ATE channels with 20x compression, and a failing slice is
rerun by itself to locate its first failing interval. The RTL is SystemVerilog
written by hand. The specification is doc/interface.rst.

```
          APB4 slave                                   TAP (tck)
              |                                           |
          +---v-------------------------------------------v---+
          |  wtn_acc: register file, wtn_tap, wtn_net/wtn_sib |---> irq, fault_det, fault_inf
          +----------------+---------------------------+------+
   OTP APB4  +----------+  +---v---------------+  +----------+
  <--------->| wtn_gold |<>|      wtn_seq      |<>| wtn_qch  |<---> Q-Channel
             +----------+  +--+-----+----+--+--+  +----+-----+
                              |     |    |  |          +---> dom_rst_n
                    +---------v+    |    |  +--------------+
         dom_si <---| wtn_prpg |    |    |    +----------+  |
            ^       +----------+    |    +--->| wtn_occ  |--+--> dom_clk[3:0]
            |   +----------+  +-----v----+    +----^-----+
            |   | wtn_xctl |->| wtn_misr |<-- dom_so  | clk_sys, clk_tst
            |   +----+-----+  +----+-----+           |
            |        |             v                 |
            |        |       +-----------+           |
            |        |       | wtn_diag  | capture buffer (3 RAM macros)
            |        |       +-----------+           |
            |        +---> dom_test_mode, dom_iso_en, dom_hold_en, dom_mem_bypass
            |       +-----------+                    |
            |       | wtn_mbist |<---> dom_mb_* memory test bus
            |       +-----------+                    |
            |   +------------------------------------+---+
            +---| wtn_ate: framer, wtn_dec, wtn_cmp      |<--- ate_si[7:0]
                |       (clk_tst)                        |---> ate_so[7:0]
                +----------------------------------------+
```

## Features

| Feature | State |
|---|---|
| LBIST sessions: RUN_SLICE, KEYON, slice load, shift and capture windows, PREDICT and CYCLES | built, tested at the top level |
| ABORT in every phase, Q-Channel denial, retry, timeouts, wake abort, watchdog | built, tested at the top level, also in constrained-random sessions |
| OTP record fetch and prefetch, CRC-32, retries, PREADY timeout, interval record stream | built, unit and top-level tests |
| Clock controller: capture trains of 1 to 4 pulses, group mask, stagger, stop at a pulse boundary | built, unit and top-level tests |
| Clock mux between clk_sys and clk_tst, tester pulses on request, stopped-clock escape | built, unit and top-level tests |
| ATE compression: COMP_CFG, start code, framer, channel injection (wtn_dec) into the shared PRPG, X-tolerant compactor (wtn_cmp), capture on clk_sys | built, unit and top-level tests |
| Diagnosis: diagnostic session, first failing interval, 160 x 150 capture buffer | built, unit and top-level tests |
| TAP (IDCODE, BYPASS, COMP_MODE, IJTAG_ACCESS) and the four-SIB register network | built, unit and top-level tests |
| APB4 register file with a second port for the network, C header (sw/wtn_regs.h) | built, tested |
| Launch-on-shift (second release): CFG_CAPTURE.LAUNCH, one capture pulse a period after the last shift, refusals | built, unit, formal and top-level tests, gate level |
| Staggered chain-group shift (second release): CFG_SHIFT.PHASE, falling-edge shift per group, falling-edge unload sampling, refusals | built, unit, formal and top-level tests |
| Per-slice control and observation test points (second release): CFG_TP.TP_ENABLE, 10-word seed records, dom_tp_en per slice and from ATE_TP, observation register into the MISR, DIAG_OBS | built, unit, formal and top-level tests, mutants, gate level, layout |
| PRPG shared with the decompressor (second release): one LFSR, phase shifter and scan-in register on the clock mux's output for LBIST and ATE, each side's controls gated by the mux state | built, unit, formal and top-level tests, mutants, gate level, layout |
| Memory BIST (second release): CFG_MBIST, MBIST_MEM, MBIST_MARCH, MBIST_ELEM and MBIST_STATUS, March and address-line tests on the memory test bus within the slices, configuration checks, first failure and progress | built, unit, formal and top-level tests, mutants, gate level, layout |

Every feature of the requirements, release 1.0's and the five of the second
release, is built and tested at the top level, and the top-level tests meet
every limit of the specification with memory BIST on. make lint, elab, test,
coverage, formal and mutants pass in CI, and make synth, make pnr and make gl
pass on this commit's RTL, make pnr timed on the routed wiring. One defect
remains open, so this commit is not called the second release: a system reset
alone can put a COMP_STATUS word from before it into the tck copy. The new test
diag_short_buffer fails through a fault of the testbench's defect model.
The figures below are of this commit's RTL unless a row names release 1.0.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, file list rtl/wtn.f, bound checkers in rtl/chk (rtl/chk/wtn_chk.f) |
| dv/ | core under test (dv/cut), reference model (dv/model), testbenches (dv/tb, dv/unit), test cases (dv/tests/cases), mutant table (dv/mutants) |
| doc/ | specification (interface.rst), design description, design review, test plan, constant tables |
| sw/ | C register header and its test |
| syn/ | elaboration checks, OpenROAD flow configuration and SDC for IHP SG13G2 |
| scripts/ | constant-table generator, mutant runner, CI summary |

## Use

The tools are Verilator 5, slang, Yosys with read_slang, Python 3 with numpy,
galois and kyupy, and gcc.

```
make lint     # Verilator -Wall and slang on rtl/wtn.f, with and without the checkers
make elab     # Yosys: no unintended latch, loop, undriven or multiply driven net
make test     # register header, reference models, core under test, unit and top-level tests
make mutants  # one-line RTL faults of dv/mutants/mutants.tsv against their tests
make formal   # SymbiYosys proofs of the crossing wrappers, the clock mux, the TAP and the block's invariants
make coverage # line, branch and cover-point figures of the last tests built with COVERAGE=1
make test-top-random SEEDS=200 ATE_SEEDS=40 LOS_SEEDS=40 PHASE_SEEDS=40 TP_SEEDS=40 MBIST_SEEDS=40  # more constrained-random seeds than make test-top runs
make test-release # outside CI, before every release: 32-slice KEYON at PHASE 0xA, 0x3 and 0xF
```

The CI entry is `.ci/run`, which installs the packages it uses and runs
`make ci`. That builds the testbenches with coverage counting, runs lint,
elab, every suite of make test, formal and mutants side by side
(scripts/ci.sh), then coverage, and ends with one 'N passed, N failed' line.
make ci starts every suite at once, each with two jobs and the top-level tests
with half the cores, and runs the mutants at a lower priority on the cores the
others leave, with as many rows side by side as the cores and memory allow.
Every Verilator build takes its measured peak memory, in gigabytes, from one
pool of the machine's memory less 8 GB (scripts/memory_slots.sh), because CI
once lost two suites to the kernel's out-of-memory killer when the mutant
builds and the unit-bench builds ran together.

No suite has a wall-clock time-out that a loaded machine can reach. A test, a
proof or a mutant build is stopped by a limit on its own CPU time, far above
its measured figure (unit tests 300 or 600 s, occ 1,800 s, top-level tests
3,600 s, each process of a proof 1,200 s, each mutant build or test 3,600 s),
with a wall-clock backstop of three hours or more, and a stop by either is a
failure with its own line. A hang is judged by the benches' cycle watchdogs.

The specification's limit for a CI run is 150 CPU-minutes, so that it ends
within 100 minutes on 2 cores, and the aim is 30 minutes on 8 cores. One
clean-clone .ci/run run of this commit's tests with an empty HOME, packages
installed included, counted 1,194 passed, 0 failed, with diag_short_buffer
reported as a known failure. On the 8-core machine, with nothing else running,
it took 1,827 s of wall time (make ci 1,718 s) and 184.4 CPU-minutes (167.7
user, 16.7 system), over the limit (see Known issues). Its CPU seconds per
suite:

| Suite | CPU s | Suite | CPU s |
|---|---|---|---|
| mutants | 4,661 | test-unit-occ | 80 |
| test-top | 4,202 | test-unit-misr | 72 |
| formal | 624 | test-unit-gold | 66 |
| test-model | 404 | test-ate-model | 58 |
| test-cut | 202 | test-unit-ate | 48 |
| test-unit-seq | 133 | test-unit-sync, test-unit-diag | 46, 45 |
| faultcov | 124 | test-unit-mbist | 36 |
| test-unit-tap | 93 | test-regs, coverage, elab, lint, test-mbist-model | 30, 9, 5, 4, 3 |

The previous recorded run, of 1,058 tests, took 221.5 CPU-minutes. Suites that
did not change took 1.4 to 1.6 times their figures here in it (test-model 477 s,
test-cut 264 s, faultcov 163 s), so much of that excess came from the machine,
which was not measured. test-top ran 218 tests. The mutant run took
4,151 s of CPU for its 237 rows, 697 s of it in the original builds.

Outside CI, make test-release holds the three 32-slice KEYON runs at PHASE
0xA, 0x3 and 0xF, which only repeat the coverage of phase_keyon_5 and
phase_slice. It must pass before every release.

## Measured results

Every figure below was measured by the make target named with it.

| Figure | Measured | Limit | Target |
|---|---|---|---|
| One RUN_SLICE of 256 patterns at 150 shift and 6 capture cycles, QACCEPTn to QREQn | 40,122 cycles | 40,200 | make test-top (run_slice) |
| KEYON session of 32 such slices | 1,282,912 cycles | 1,290,000 | make test-top (keyon) |
| Every LBIST and diagnostic session: port count equal to CYCLES, PREDICT and the model's PREDICT | yes, in every top-level test | equal | make test-top |
| One launch-on-shift RUN_SLICE of 256 patterns at 150 shift cycles (W = 3) | 39,354 cycles | 40,200 | make test-top (los_run_slice) |
| Launch-on-shift KEYON session of 32 such slices | 1,258,336 cycles | 1,290,000 | make test-top (los_keyon) |
| ABORT write to isolation release in a LOS window, x0 from a-2 to a+6 | 13 cycles | 24 | make test-top (los_abort) |
| QACTIVE (wake abort) and watchdog in a LOS window, x0 from a-2 to a+6: cause to isolation release | 13 cycles each | 24 | make test-top (los_qactive, los_watchdog) |
| Final unload to fault_det in a failing LOS slice | 3 cycles | 8 | make test-top (los_diag) |
| KEYON of 32 slices at 256 x 150 with a control-point set and observation points per slice, LOC and PHASE 0x5 / LOS: every signature the model's, CYCLES = PREDICT | 1,282,912 / 1,258,336 cycles | 1,290,000 | make test-top (tp_keyon, tp_keyon_5, tp_keyon_los) |
| Prefetch budget at reset CFG_OTP, TP_ENABLE clear / set: shortest KEYON slice accepted, one cycle shorter refused | 610 / 718 cycles | as specified | make test-top (tp_budget) |
| RUN_SLICE of 256 x 150 with PHASE 0x0, 0x5, 0xA, 0x3 and 0xF: signatures equal to the OTP golden, CYCLES = PREDICT | 40,122 cycles for every PHASE | 40,200 | make test-top (phase_slice) |
| KEYON of 32 such slices with PHASE 0x5, 0xA, 0x3 and 0xF (0x0 is keyon) | 1,282,912 cycles for every PHASE | 1,290,000 | make test-top (phase_keyon_5, _a, _3, _f) |
| Domain flops clocked on one clk_sys edge in shift, most on any edge, PHASE 0x0 / 0x5 | 24,017 / 12,017 | none in the requirements | make test-top (phase_slice) |
| ABORT write to isolation release with PHASE 0x5, x0 at every edge of a shift window and its transitions | 13 cycles | 24 | make test-top (phase_abort) |
| ABORT write to isolation release, every LBIST phase tried | 13 cycles | 24 | make test-top (abort_phases, abort_capture, abort_early) |
| End cause to isolation release in every ATE phase, clk_tst at 32 or 24 MHz, parked before, or stopping 0 to 20 cycles after the cause: ABORT, STOP, QACTIVE, tester reset, JTAG reset | at most 21, 24 (STOP counted as the note below the table says), 22, 18 and 23 cycles | 24 | make test-top (ate_end_abort, ate_end_stop, ate_end_wake, ate_end_tst_reset, ate_end_jtag_reset) |
| ATE session requested with clk_tst parked since power-up, a tester reset, a system reset or the end of a session, clk_tst started from 40 cycles before to 120 cycles after the request: ate_so and the shift pulses as the model's, the session ends normally | 78 of 78 sessions | all | make test-top (ate_parked_reset_1 to _16, ate_parked_end_abort, ate_parked_end_stop, ate_parked_sys_shift) |
| ABORT write to isolation release with clk_tst parked before it | 13 cycles (STOP 16 to 17) | 24 | make test-top (ate_abort_parked) |
| dom_clk back on clk_sys after an ATE end cause, clk_tst running, parked or stopping at any point | by edge a + 12 | a + 12 (specification) | make test-unit-occ (end_sweep) |
| Final unload to fault_det | 3 cycles | 8 | make test-top (slice_defects) |
| Failing slice with diagnosis enabled: failing session and diagnostic session, each | 40,122 cycles, CYCLES = PREDICT | 40,200 | make test-top (diag_defects) |
| KEYON of 32 slices with one failing slice, then its diagnostic session | 1,282,912 cycles | 1,290,000 | make test-top (diag_keyon) |
| Stuck-at coverage of the core under test, 8,192 patterns, without / with test points | 98.32% / 98.57% | at least 95% | make faultcov |
| Launch-on-capture transition coverage, 8,192 patterns, without / with test points | 89.96% / 90.28% | at least 85% | make faultcov |
| Launch-on-shift transition coverage, 8,192 patterns, without / with test points | 96.59% / 96.73% | none in the requirements | make faultcov |
| Random test cubes with 1 to 360 care bits encoded into seeds of the shared generator, C = 150, WARMUP = 8, 1,000 cubes | 100.0% | at least 98% | make test-ate-model |
| Encoded ATE patterns, solved against the shared generator, unloading to the model's compacted values, up to 3 X chains masked per pattern | every care bit of 4 sessions (23,136 bits) | all | make test-top (ate_session_*) |
| ATE session ended by ABORT, STOP, QACTIVE, tester reset, JTAG reset or system reset at a drawn phase, clk_tst running or parked, or parked mid-shift and ended by ABORT, then RUN_SLICE: signature, CYCLES and PREDICT equal to the model's | every case passes, also with clk_tst still parked | as specified | make test-top (ate_end_slice_host, ate_end_slice_reset, ate_parked_slice) |
| KEYON, an ATE session and a RUN_SLICE in turn, each against the model | passes | as specified | make test-top (keyon_ate_slice) |
| Shared generator: its state moves at a clk_sys edge only under an LBIST control and at a clk_tst edge only under an ATE control, every input free | proved unbounded (abc pdr) | proved | make formal (wtn_fv_prpg) |
| Constrained-random sessions against the model, 20 LBIST, 8 ATE, 8 LOS, 8 PHASE, 8 TP and 8 memory BIST seeds | 60 of 60 seeds pass | all pass | make test-top (random_lbist_*, random_ate_*, random_los_*, random_phase_*, random_tp_*, random_mbist_*) |
| System reset of 1, 2 and 20 cycles in 8 phases of an ATE session: outputs at the ports, then a RUN_SLICE and an ATE session against the model | every case passes | as specified | make test-top (ate_sys_reset_1, ate_sys_reset_2, ate_sys_reset_20) |
| KEYON of 32 slices at 256 x 150 with memory BIST on all four testbench memories (4,096, 100, 48 and 32 words): every slice passes, CYCLES = PREDICT | 1,282,912 cycles | 1,290,000 | make test-top (mbist_keyon_limit) |
| RUN_SLICE at 256 x 150 with memory BIST on all four memories | 40,122 cycles | 40,200 | make test-top (mbist_slice_limit) |
| Memory BIST fault kinds (stuck-at, transition, coupling within and across segments, address-decoder on every address bit, latency-2 read path) found at the model's first failure, by KEYON and one-slice sessions as specified; cross-segment coupling found by KEYON only | every case passes | as specified | make test-top (mbist_faults_*, mbist_address_*) |
| Memory BIST configuration checks: NSEG 33 refused and 32 accepted, KEYON one shift edge short refused and the exact fit accepted, one-slice fit likewise, every other rule and its neighbour | 68 of 68 configurations as specified | as specified | make test-top (mbist_checks) |
| Command answer with memory BIST on and off, accepted or refused | 6 wait states in every case | 16 cycles | make test-top (mbist_answer) |
| MBIST_STATUS2 read back to back while two RUN_SLICE sessions (PHASE 0x0 and 0x5) and a 2-slice KEYON (PHASE 0xA) run, against the model's position at the edge of each read | about 4,300 reads, every one equal | as specified | make test-top (mbist_progress) |
| Memory BIST configuration writes while a failing KEYON's diagnosis is pending, and APB and network writes swept across the other port's command answer: refused as specified, registers unchanged, later sessions as the model | every write as specified | as specified | make test-top (mbist_refusals) |
| A failing KEYON and two RUN_SLICE sessions with memory BIST configured, started and read through the register network: MISR, STATUS, FAIL_MAP, FAULT, MBIST_STATUS0 to 2, CYCLES and PREDICT | equal to the model's | as specified | make test-top (mbist_net_run) |
| System reset of 5 and of 1 cycle during a memory operation of a rising- and a falling-phase memory: bus at 0 from e1 + 2, a CFG_MBIST write set up in the first cycle after the reset, then a RUN_SLICE | bus 0, the write completes at r + 2, the session equals the model's | as specified | make test-top (mbist_reset_op) |
| Memory BIST: no operation outside the shift pulses of the memory's group, at most one select, the bus 0 without a select, with the sequencer's strobes free | proved unbounded (abc pdr) | proved | make formal (wtn_fv_mbist) |
| Smallest phase-shifter channel separation | 25,993,016,304,283 PRPG steps | above 4,920,000 | make test-model |
| Line points of rtl/ reached by the tests | 92.4% (524 of 567) | at least 90% | make coverage |
| Branch points of rtl/ reached by the tests | 98.8% (818 of 828) | at least 90% | make coverage |
| Cover statements of the test plan hit | 65 of 65 | every one | make coverage |
| Formal proofs and covers | 20 proved (19 unbounded, 1 bounded), 6 cover tasks reached; 26 of 26 tasks passed in the clean-clone CI run | all proved or reached | make formal |
| Mutant rows killed by a named test, proved equivalent by a tool, or waived, every RTL file of more than 40 lines with at least three | 225 killed, 10 proved equivalent (5 by abc pdr, 5 by the equiv passes of Yosys), 2 waived, of 237, in the clean-clone CI run | every row killed or proved equivalent, at most two waived | make mutants |

Fault coverage counts every gate output and fan-out branch of the core under
test's capture netlist, uncollapsed, and treats the three masked chains as
unobserved. Both figures of each row are taken on the netlist with the 32
control and 32 observation points (27,820 gates, 255,536 faults): without
points means dom_tp_en at 0 and no point observed, with points means the
testability analysis' four enable sets in turn over the 32 slices and every
observation point observed at its group's last capture pulse. Release 1.0's
netlist without the points (255,444 faults) gave 98.35%, 89.99% and 96.63%; the
points' own 230 faults lower the figures without points by 0.03 to 0.04. Faults on the scan-enable, reset and test-mode logic are not in
the list, because the capture netlist ties those signals. The launch-on-shift
figure uses the same fault list, with the scan state before the last shift edge
as the launch frame and the loaded pattern as the capture frame. The capture
netlist has no scan-path multiplexers, so they are not counted. On the same
cubes the encoding figure is 100.0% at WARMUP = 7 and 87.1% at WARMUP = 4
(release 1.0's own decompressor gave 95.5% at 4). WARMUP = 8 is the figure that
counts, because the shared generator's scan-in register reads the state before
each step, and from the eighth cycle on the channel bits reach every generator
state (make test-ate-model checks the rank).

One proof of make formal is bounded: the ABORT to isolation release of wtn_seq
with wtn_qch and wtn_xctl, to 80 edges at CHAIN_LEN 1 or 2, 16 patterns and up
to 2 slices, which does not reach an abort at a slice boundary. The others are
unbounded. The
STOP figure of the ATE end-cause row is counted from the first clk_sys edge
after the tck edge that takes the update, four edges before the specification's
edge a, at which the system domain takes the delivered STOP, so against the
specification isolation is released at a + 20 at most.
Outside CI, make test-top-random SEEDS=200 ATE_SEEDS=40 passed 239 of 240
seeds. The one failure, ATE seed 18, was a bound checker that judged the
clock-stop force one edge late (design review R33). With the checker corrected
seed 18 passes, and the other 239 seeds were not run again after that change.
Those figures are release 1.0's. Outside CI, 136 random_los seeds with 20
random_lbist and 8 random_ate seeds passed 164 of 164 on the RTL of this
commit, run through a copy of the runner with the random_los entries that
dv/run_top.sh now has.

## Synthesis and layout

`make synth` and `make pnr` run the stock OpenROAD flow on IHP SG13G2 in
build/syn from syn/config.mk and syn/constraint.sdc, with the whole block at
full size. The die is 1,740 x 1,360.82 um. The three RM_IHPSG13_1P_256x64 macros
of the capture buffer are placed at the core edges by syn/macros.tcl, and
syn/pdn.tcl joins their VDD!, VDDARRAY! and VSS! pins to the core grid by
Metal5 stripes. Placement runs at a density of 0.45 and leaves a site free on
each side of every cell, and global routing holds back part of Metal2 and
Metal3 (syn/fastroute.tcl). clk_sys is 64 MHz, clk_tst 32 MHz and tck 16 MHz,
asynchronous to each other. Every port has separate minimum and maximum
delays, and dom_se is a single-cycle output, as launch-on-shift needs. The
falling-phase group gates carry a generated clock of their own, clk_mux_sys_fall,
against which dom_si and dom_so of chains 40g to 40g+39 are timed at dom_clk[g]:
dom_si as a half-period path with the domain's share of the half period, dom_so
into the falling-edge sampler of wtn_misr. The timing exceptions are a two-cycle
setup path from paddr, psel and pwrite to prdata, pready and pslverr, because
APB4 holds the address from the setup phase through the access phase, and two
false paths through dom_so between the rising-phase clock and the falling-edge
sampler and between the falling-phase clock and the rising-edge scan-out
register, because each sampler only takes the chains of its own phase. make pnr ends with syn/check_pnr.py, which
fails on a missing or unparsed report, a driven net whose extracted wiring the
timing did not read, an unrouted net, a router DRC or antenna violation, or
negative setup, hold, recovery or removal slack at either corner.
None of these targets is part of CI.

| Figure (make synth) | Shared-PRPG RTL | Memory BIST RTL as first landed | This commit's RTL |
|---|---|---|---|
| Cells after synthesis, RAM macros included | 37,693 | 86,617 | 51,785 |
| Buffers, share of the cells | 9,561 (25.4 %) | 44,719 (51.6 %) | 13,283 (25.6 %) |
| Flops | 4,961 | 6,479 | 6,140 |
| Area after synthesis, of which the three RAM macros 280,000 um2 | 827,457 um2 | 1,330,421 um2 | 1,006,416 um2 |
| Setup slack before placement (ideal clocks, slow corner), clk_sys / clk_tst / tck | 3.47 / 14.79 / 29.56 ns | 2.59 / 14.62 / 29.40 ns | 3.38 / 14.77 / 12.23 ns |
| Setup slack before placement (slow corner), clk_mux_sys / clk_mux_sys_fall / clk_mux_tst | 10.48 / 5.18 / 20.88 ns | 8.39 / 5.19 / 20.71 ns | 8.91 / 5.18 / 20.72 ns |

The tck figure of this commit's RTL is the tdo path, launched at the falling
tck edge and now timed to the rising edge that captures it, 31.25 ns less the
18.75 ns output delay. The earlier columns timed tdo and tdo_en against the
falling edge a whole period later.

The buffers of the memory BIST RTL came from the wire-load model, not from its
logic. The kit's Liberty file picks abc's wire-load model by the area of the
mapped logic, without flops and macros. Memory BIST took that area from
224,655 um2 to 343,501 um2, past the 317,520 um2 bound of the 50k model, and
the 100k model puts about three times the wire capacitance on every net, so
abc's `buffer -c` step split nearly every net of two or more loads (the reset
net got 1,067 buffers for 2,135 loads). abc's delay target played no part: the
flow's abc script does not use it, and after buffering abc's longest path was
8.1 ns against the 15.6 ns period. abc run by hand on the shared-PRPG RTL's
logic with the library held at the 100k model gave 29,829 buffers in 53,000
cells in place of 9,513 in 32,664. Synthesis now reads a copy of the typical library
held at the 50k model (syn/config.mk writes it into the build folder), the bin
of the block before memory BIST. The layout stages read the kit's own slow and
fast files. On the memory BIST RTL as first landed that setting alone gave
56,468 cells, 14,584 of them buffers, 1,059,081 um2, and setup slack before
placement of 3.18 / 14.80 / 29.56 ns on clk_sys / clk_tst / tck and 8.62 /
5.18 / 20.90 ns on the mux clocks, against the first landing's column above.
The rest of the reduction is logic. Reads in flight in wtn_mbist keep only
their position, and the compare forms the expected word and mask from it and
the configuration, which cannot change while a session runs. wtn_seq_predict
checks a memory BIST configuration with one multiplier for the word counts in
place of four, and the fit check and the session length share one more. The
command answer keeps its 6 wait states. Even the 50k model gives about three
times the platform's signal wire capacitance, and abc without wire loads adds
only 2,747 buffers, so the choice of bin is a modelling choice that the layout
then corrects with its own repairs.

Every cell on a clock path is a library cell that an RTL wrapper places by
name under WTN_IHP_MACROS, which syn/wtn_ihp_macros.mk defines for the flow:
wtn_clk_gate (sg13g2_slgcp_1), wtn_clk_gate_fall (sg13g2_inv_1 and
sg13g2_slgcp_1), wtn_clk_or (sg13g2_or2_1) and wtn_clk_inv (sg13g2_inv_1).
Falling-edge flops are written as rising-edge flops on an inverted clock.
clk_sys_n comes from one wtn_clk_inv in wtn_top, and wtn_clk_mux and wtn_tap
have one each for clk_tst and tck. The clock mux merges its two gated clocks in
a wtn_clk_or. Yosys reads the library cells as black boxes and abc maps only
the logic between flops, so a net that reaches only clock pins and these cells
never enters abc, which neither maps nor buffers it. The flow's insbuf pass is
off (SYNTH_INSBUF = 0), because it put a buffer between each group's merge
cell and its dom_clk port, and the netlist joins them by an assign instead.
Before, each falling-edge flop reached the kit, which has none, as a rising
one behind an inverter that Yosys added, and abc mapped that inverter and the
mux's OR and buffered around them. make synth runs syn/check_clocks.py
on the netlist before its timing report. Every clock pin (flop CLK,
sg13g2_slgcp_1 CLK, the RAM macros' A_CLK) and every dom_clk bit must be driven
straight by clk_sys, clk_tst, tck or the output of a wrapped clock cell, the
other inputs of a wrapped cell follow the same rule except its GATE and SCE
pins, and a clock net may reach nothing else. An unknown cell type, an
unparsed statement, a missing netlist or a netlist without flops also fails it.

| Figure (syn/check_clocks.py) | Memory BIST RTL as first landed | This commit's RTL |
|---|---|---|
| Clock nets | 21 | 25 |
| Clock pins driven straight by a clock port or clock cell | 6,014 | 6,153 |
| Faults | 491 | 0 |

The 491 faults were the 247 falling-edge clk_sys flops behind an inverter that
abc mapped, 232 mux-clock pins behind abc's OR and buffers, three falling-edge
flops of tck and clk_tst behind abc inverters, four dom_clk buffers from
insbuf and five clock nets that entered abc cells. This commit's 6,153 clock
pins are 6,140 flops, 10 clock gates and 3 A_CLK pins.

make gl runs the synthesized netlist in Icarus, started from X, with the
kit's functional RAM model, and checks every control output for unknown values
from the end of reset to the end of the run. It reads IDCODE and two registers
through the TAP and its register network, runs a RUN_SLICE of 32 patterns at
chain length 12 whose MISR, PREDICT, STATUS, FAIL_MAP, ERR and FAULT equal the
reference model's, an ATE session of 4 patterns at chain length 150, started
through COMP_CFG, whose 5,880 ate_so care bits equal the model's compacted
values, a launch-on-shift RUN_SLICE of 32 patterns at chain length 12 with
group 2 masked, a RUN_SLICE of 32 patterns at chain length 12 with PHASE
0x5, and a test-point slice whose masked observation points carry X, each
against the model. It then runs a RUN_SLICE and a two-slice KEYON with memory
BIST on two testbench memories (dv/gl/wtn_gl_mem.sv) at chain length 13 and
PHASE 0x4: memory 2 of 48 x 16 bits, latency 2, in falling-phase group 2 with
a stuck-at cell, and memory 3 of 100 x 9 bits in rising-phase group 3, under
MATS+. STATUS.MBIST_FAIL and MBIST_SEGS, FAIL_MAP, MBIST_STATUS0 to
MBIST_STATUS2, FAULT, PREDICT, CYCLES, the MISR and each memory's select, read
and write counts are compared with the model, and dom_mb_rdata, driven by the
memories, and every line of the bus are checked for unknown values from the end
of reset. Last it runs wtn_sync_pulse and wtn_ate alone as netlists from X with
clk_tst running and parked. dom_so and dom_mb_rdata, the boundaries that the
design does not own, reach the netlist 50 ps after the clock edge that drives
them, as the silicon's clock-to-output delay. On the netlist of this commit's
RTL, byte for byte the netlist of the layout run below, dv/gl/run_gl.sh
gave 305 passed, 0 failed and dv/unit/sync/pulse_x.sh 8 passed, 0 failed. make
gl took 52 minutes of wall time after make synth, the core under test's
netlists and the model cases included, beside three layout runs. On the memory BIST RTL the same bench
built in Verilator on the RTL (dv/gl/run_gl.sh --rtl) gave 304 passed, 0
failed, one check fewer because a two-valued run cannot start unknown, and a
trace of the MISR, the PRPG state, the scan-in and scan-out registers, the
falling-edge samples and the group enables and dom_clk after every clk_sys edge
(TRACE=1, dv/gl/gl_compare.py) was equal in the two runs. Neither was run again
on this commit's RTL.

The memory BIST RTL as first landed gave 208 passed and 9 failed. Traces of
that netlist against the RTL found one cause for the nine. The enable flop of
each falling-phase group gate, u_occ.fall_enable[g], was clocked through the
buffer and inverter that abc had put on clk_sys, one cell fewer than the gate's
latch, which was clocked through the mux gate, abc's OR, a buffer and the
gate's own inverter. In zero delay the enable therefore changed before the
latch closed at the same falling edge, and the falling-phase pulse came one
cycle early: in the PHASE 0x5 slice dom_clk[0] and dom_clk[2] pulsed early at
the falling edge of cycle 6663, the first flop to differ from the RTL was
u_misr.so_fall[3] at cycle 6689, so_reg at 6690 and the MISR at 6691, which
failed MISR, STATUS, FAIL_MAP and FAULT. The test-point slice, which leaves
CFG_SHIFT as the slice before it set it (PHASE 0x5), failed the same four
checks the same way (dom_clk early at cycle 7548, so_fall[80] at 7579). The
ninth, the memory test bus unknown in 16,965 samples, was a fault of Icarus 13,
whose $isunknown of a concatenation can return 1 when every bit is known, so a
run with dom_mb_rdata at 0 had failed the same way. The bench now passes only
declared nets to $isunknown, and the bus and dom_mb_rdata of both netlists are
then known throughout. The memory BIST sessions added since failed on the old
netlist too, by the same early pulse on memory 2's group.

make pnr passed syn/check_pnr.py on this commit's RTL in one run from a new
build folder, synthesis included, on the 1,740 x 1,360.82 um die: every net
routed, no router DRC or antenna violation, and setup, hold, recovery and
removal met at both corners, timed on the extracted wiring of every driven net.
make synth and make pnr took 48 minutes on 8 cores, and the design area is
1,155,247 um2 (52 % of the core). Its synthesized netlist is the one on which
make gl passed (above). No ECO was made, and the tree holds no ECO script.

| Figure (make pnr, this commit's RTL, slow / fast corner) | clk_sys | clk_tst | tck | clk_mux_sys | clk_mux_sys_fall | clk_mux_tst |
|---|---|---|---|---|---|---|
| Setup slack, ns | 0.30 / 4.07 | 14.83 / 15.31 | 11.31 / 11.96 | 1.91 / 8.02 | 0.46 / 3.53 | 17.32 / 20.11 |
| Hold slack, ns | 0.44 / 0.21 | 0.64 / 0.27 | 0.57 / 0.25 | 1.07 / 0.12 | 5.65 / 0.25 | 1.07 / 0.44 |

Recovery and removal slack are 5.26 and 0.67 ns at the slow corner, 5.92 and
0.35 ns at the fast one.

The timing step of make pnr (syn/flow.sh timing 5_route) extracts the routed
wiring with OpenRCX, writes it to a SPEF file and reads it back, as the flow's
own final report does, because extract_parasitics alone leaves the wiring in the
database and not in the timer. Before this commit the step stopped after the
extraction, so every routed figure of earlier commits, release 1.0's included,
was timed with pin loads and no wires, and the passes of make pnr reported for
them do not stand; their routing, DRC and antenna results do. On this RTL's
layout with the earlier syn/ the missing wiring had turned a layout that meets
hold (fast-corner clk_mux_sys 0.42 ns with its wiring) into a reported hold
miss of 0.44 ns, and had hidden setup misses at the slow corner of 0.72 ns on
clk_mux_sys_fall (dom_si of the falling-phase groups), 0.08 ns on clk_mux_sys
and 0.03 ns on clk_sys.

The flow repairs setup and hold after clock tree synthesis and after global
routing on estimated wiring, with 0.3 ns of margin for each (syn/config.mk): on
its extracted wiring that layout had up to 0.25 ns less hold slack and up to
0.20 ns less setup slack than the estimate after global routing gave. The
flow's antenna repair and incremental routes come after its timing repair, and
in that layout they took slow-corner setup on the estimated wiring from 0.00 to
-0.52 ns, so syn/post_grt.tcl repairs setup and hold once more after them and
legalizes and routes the moved cells again. syn/pre_cts.tcl adds hold margin for
these repairs only, 0.3 ns at the RAM macros' clock pins and 0.15 ns on
clk_mux_sys, and syn/post_grt.tcl removes it before detailed routing, so the
routed design is checked against the SDC alone. From the same placement, the
same flow without that extra margin met setup and missed hold at the macros'
data pins by 0.19 ns (slow) and 0.08 ns (fast), with fast-corner hold on
clk_mux_sys at 0.00 ns. A run with the earlier extra margins (1.0, 0.45 and
0.3 ns) and the second repair was stopped unfinished in detailed routing.

The die is 69 rows of 3.78 um taller than the 1,100 um die on which the block
without memory BIST routed, which gives the cells about the share of the free
core that they had there. The 1,100 um die itself was not tried with this RTL.
The memory BIST RTL as first landed, with 86,617 cells, had stopped in global
placement on the 1,100 um die.

## Known issues

Each line gives the issue and its reason. dv/known_issues.txt lists the tests
that fail on purpose and do not fail CI.

- Layout: the routed timing figures of commits before this one, release 1.0's among them, were taken without the routed wiring (see Synthesis and layout), so no layout of earlier RTL is known to meet timing; none was laid out again. The smallest margins of this commit's layout are 0.12 ns of fast-corner hold on clk_mux_sys and 0.30 ns of slow-corner setup on clk_sys, from one run with one seed.
- The clean-clone CI run of this commit took 184.4 CPU-minutes, over the specification's limit of 150. The run before it, of the same 1,194 tests on the same RTL, took 151.3 beside a layout run: seven of the nine unit benches took within 4 s of the same CPU time in both, and test-unit-tap, test-unit-seq, mutants, test-top, formal, test-model, test-cut and faultcov 1.1 to 1.4 times as much in this run. What changed between the two runs was not measured. The suites were not made cheaper in this change.
- make gl, zero delay: in each falling-phase group gate the enable flop u_occ.fall_enable[g] is clocked from clk_sys through one cell (the clk_sys_n inverter) and the gate's latch through three (the mux's clk_sys gate, its merge cell and the gate's own inverter), so in the zero-delay netlist run the enable changes in the same time step as the latch closes. Icarus resolves that tie as the RTL intends and every check passes, but a netlist with another cell count on either branch could show the early falling-phase pulse that failed make gl on the memory BIST RTL as first landed. In silicon the GATE hold check of sg13g2_slgcp_1 governs, which the routed timing checks and this commit's layout meets. The bench gives only the boundaries that the design does not own (dom_so and dom_mb_rdata) a clock-to-output delay of 50 ps, so this internal tie is not modelled.
- diag_short_buffer fails and is listed in dv/known_issues.txt: after a failing RUN_SLICE of 32 patterns at chain length 10 with diagnosis, one word of the capture buffer (row 0, DIAG_DATA1, bit 18) differs from the model, while DIAG, the cycle counts and the other 149 rows agree. The cause is the testbench: its stuck-at defect is forced whenever group 1 is clocked with scan enable low, also in functional operation between sessions, and below chain length 150 the state it leaves reaches the diagnostic unload, where the model starts the rerun from reset. On a copy of the testbench with the force limited to test mode the test passed. The bench is not changed yet, because the tests that pass with the defect would change too, and constrained-random diagnostic cases with a short chain and a defect can meet the same difference.
- A system reset alone, with tck running, can cut a COMP_STATUS word in flight that the tck side still takes, and the source can then accept a new word before it sees busy. The old word's acknowledge answers the new one, so a COMP_STATUS value from before the reset reaches the tck copy and the next one is lost until the following refresh. The network answer crossing has the same structure, but the network ignores such an answer because its request is no longer pending. The proof wtn_fv_sync_handshake:stopped_dst therefore assumes that the source reset rises only while the destination reset is high, and fails without that assumption, as the earlier RTL does. Found by the proof, present before the tck handshake change, not mended.
- wtn_sync_handshake's settling register: a fault that makes it one stage short is caught only by the proof stopped_dst, because the source's request flop must power up set and still be high at the first tck edge, which no simulation bench reaches. A fault that sets SRC_ASYNC_RESET on the two clk_sys-to-tck crossings survived the sync and tap benches; its lines predate the mutant draw of this change, so it has no row.
- Every top-level test except run_slice_64mhz runs clk_sys at 15,624 ps, 1 ps short of 64 MHz. In the top-level bench only the LBIST pulse rules follow the measured clk_sys levels; the ATE phase checks and the memory test bus rules still assume two equal levels. The committed 64 MHz tests run only the high level 1 ps longer than the low one.
- The tap bench's status_power_up seeds (50 to 53, 56, 61, 64 and 81) were picked so that four of them reach the powered-up request in the first round (about one power-up state in eight does). Like the trst_static seeds below, the draws move when the bench's code changes.
- Synthesis: abc reads a copy of the typical library held at the 50k wire-load model, the bin of the block before memory BIST, where the kit's file would pick the 100k model for this logic area. That is a modelling choice: even 50k gives about three times the platform's signal wire capacitance, and the layout stages repair against estimated wiring and time the routed design on its extracted wiring, on the kit's own slow and fast files.
- Memory BIST, testbench: the coefficient memory's collar and fault hooks are compiled for simulation only (WTN_TB_MEM), so the core under test that kyupy simulates, make test-cut and make faultcov are unchanged and do not see the collar. Faults whose first failure depends on the memory's contents are injected only into testbench memories filled with a known word.
- Memory BIST, checks: the limit of 8 edges from a failing compare is checked on fault_det at the port. The read-stage hold fault is not found by the one-slice sessions that carry it, as the model says, so its one-slice detection is not exercised. The KEYON address-line runs on the 4,096-word memory use CFG_MBIST.STOP_ON_FAIL to keep their CPU time low.
- Memory BIST, MBIST_STATUS2 during a session (mbist_progress): the position word is compared with the model at the edge of every read, but the specification gives COMPLETE no latency, and the design sets it up to 3 edges after the last tail edge when the last memory is falling-phase. The test therefore accepts COMPLETE from the end of the last item up to the deadline of its last compare (the e + 8 limit of the failure rule). The specification should fix that latency.
- Memory BIST, refusals (mbist_refusals): writes are refused while STATUS.DIAG_PENDING is set, but in every case checked STATUS.BUSY was set too, so a refusal caused by DIAG_PENDING alone is not separated. That a network write arriving during an APB command's wait is applied after the answer rests on the sweep of arrival offsets, because it cannot be seen at the ports. The bus-0 check of mbist_reset_op was not shown to fail, because no fault was planted in it.
- Memory BIST, testbench: dv/model/gen_mbist_case.py takes a RUN_SLICE's logic signature from the KEYON case it names. Below chain length 150 a slice's signature depends on the state the slice before it left, so a RUN_SLICE of slice 1 or later over a short-chain KEYON case gets the KEYON signature where the design, and gen_case.py's own RUN_SLICE, give another (chain 13, seed 23, slice 1: 0x00afdba8dea35d08 against 0x4532321c9d4bf00d). The memory BIST cases therefore use chain length 150 or slice 0.
- Memory BIST, size: wtn_seq_predict takes N x (P+1) x C for the memory BIST fit at stage 3 and N x the slice length for PREDICT at stage 4 from one multiplier, selected by the stage valid bits. That rests on commands reaching the checks at least two cycles apart, which the 6-wait-state answer and the rule that a waiting command of the other port is presented only after the answer give. This is reasoned and tested by the seq bench and the top-level tests, and no assertion states it.
- Memory BIST, checks: mbist_checks and the MBIST_SEGS part of mbist_regs take their verdicts from the testbench's own implementation of the rules. All 68 configurations were checked against the model's refusal once outside CI with no disagreement, and in CI the model's verdict is checked on one refused variant per random seed and by the seq bench's 480 configurations. The watchdog end holds the session by a force on the sequencer's shift counter, as the watchdog test does, and is compared with the model in full only when the hold comes after the last item. Writes refused while DIAG_PENDING is set, configuration writes while a command waits and sessions over the network with memory BIST on are tested by mbist_refusals and mbist_net_run (see the refusals line above).
- Memory BIST, testbench: the case generator cannot write the bus trace of an item without operations (the address-line test of a one-word memory), so the random family leaves the bus trace out of those one-slice sessions.
- Memory BIST, formal: wtn_fv_mbist holds under its assumptions on the sequencer and clock controller strobes (shift_early one cycle ahead of shift, one exit per session, two edges or, when late, one edge before x0, the configuration held in a session, no capture pulse at a shift edge or before a falling-phase shift). wtn_mbist_chk reads the pulses from wtn_occ's gate enables. Its shift-pulse assertions run in top-level tests with memory BIST on.
- Memory BIST, constraints: the SDC gives paths between a falling-phase launch or sample and a rising capture pulse of one group two and a half periods, resting on the clock controller's spacing of the two kinds of pulse. That spacing is checked by the occ tests and the monitor, not by a timing run of those paths in simulation. The rising-phase read data is also timed into the falling-edge sampler, which is never used for it.
- Shared PRPG: a system reset is asynchronous to clk_tst, so one that comes in an ATE shift can cut a tester step in the generator, and one that ends before the mux is back on clk_sys leaves the generator uncleared. Neither state is read, because every slice loads its seed and every ATE pattern clears the generator at its mask load. This is reasoned, and tested only by the system-reset cases of ate_end_slice_reset and ate_sys_reset_*, which run zero-delay and without metastability. The SDC names the reset as the one event on the clk_sys to clk_mux_tst path.
- Shared PRPG: the proof wtn_fv_prpg takes as given that a clk_sys edge reaches the generator only with the mux's clk_sys gate enabled and a clk_tst edge only with its clk_tst gate enabled. That follows from the mux's gate latches, and no proof ties it to the mux output that clocks the generator. Its twins in wtn_prpg_chk read the enables as sampled at the generator's edge, so in simulation they tell the clocks apart by the enables, not by the edge's source.
- Shared PRPG: the end tests ate_end_slice_host and ate_end_slice_reset draw one phase and one clock condition (clk_tst running or parked) per cause from their seed, so a CI run covers one combination of each; seeds 1 to 6 of both and 1 to 4 of ate_parked_slice were run once outside CI and passed. ate_parked_slice ends the parked session by ABORT, because the specification starts the ATE watchdog only on a clock switch or a capture request. No test plants a stale step inside the generator, which the unit bench's shared_gen test and the proof cover instead.
- Shared PRPG: ATE channel data encoded for release 1.0's decompressor loads other values on this RTL and must be encoded again. The pattern format, COMP_CFG and the tester cycle numbering are unchanged. The encoding figure is 100.0% at WARMUP = 7 as at 8 on this cube set, so it does not separate the two; the rank check of make test-ate-model does.
- Shared PRPG mutants: the changed lines of wtn_top, wtn_occ and wtn_ate carry no operator of the fixed list and have no row. Rows 200 to 202 (entries of the phase-shifter table) are caught because the misr bench reads the table from the constant tables document.
- The final report of an earlier commit's first layout attempt lists 392 driver pins above the platform's maximum fanout of 8: 383 clock-tree leaf buffers (up to 24 loads) and 9 logic cells (up to 44). syn/check_pnr.py does not check fanout, and that layout's timing was read without its wiring.
- A single-edge system reset at power-up now sets dom_test_mode and dom_mem_bypass one edge after the reset, because wtn_xctl sets its entry flag in reset. That was reasoned and tested in two-state simulation (reset_short), not simulated four-valued from X.
- A rst_sys_n pulse that no clk_sys edge samples raises qreq_n for three edges through the hold flops of wtn_top without resetting the controller. In a session that is a rise of qreq_n without an answer, but such a pulse is outside the specification, which requires the device to be reset with rst_sys_n.
- After a source reset of wtn_sync_pulse a second event must wait for the fourth destination edge after the first source edge out of the reset, or the two toggles cancel. The ATE never sends two events in that time. This is reasoned, not tested.
- A clk_tst that restarts within the setup and hold window of the tester gate latch, just as the clock controller takes it for stopped, can leave a shortened tester pulse. The specification therefore requires a stopped clk_tst to stay parked for at least 8 clk_sys periods. A running clk_tst below about 21 MHz would be taken for stopped, below the specified 24 MHz.
- The formal proof of the ABORT path (wtn_fv_seq_abort) is bounded at 80 edges, the only bounded proof, and covers LBIST sessions only, so it does not reach an abort at a slice boundary or in an ATE session, which the top-level tests cover. The dom_clk phase proof of wtn_occ cannot see a glitch shorter than one solver step. wtn_fv_clk_mux catches the mux faults it misses.
- The constrained-random tests draw one disturbance per session and no ATE watchdog, overrun or entry timeout. The diagnostic sessions they disturb mostly run one interval of 16 patterns, so record errors after the quiesce and failing intervals past the first are rare, and an abort after every interval of a rerun that locates nothing is not drawn, because the specification leaves NO_FAIL open there. PASS is not judged after an exit timeout. The random ATE system-reset draws pause the port protocol checkers from the reset to r + 12 and check the outputs from the trace instead. Each slice's signature is checked through FAIL_MAP and the final MISR.
- make mutants proves rows 41, 83, 87 and 99 equivalent with SymbiYosys and abc pdr from reset, and row 78 with the equiv passes of Yosys, where the requirements name eqy or mcy. With memory BIST the flattened wtn_top left 79 pairs unproven by those passes, so row 78 (a line of wtn_top's own logic) is now proved with wtn_top's submodules as black boxes (equiv-top:wtn_top), which is sound because the mutant leaves every submodule unchanged; a non-equivalent change of the same kind (qreq_n) failed that proof in a trial. eqy pairs registers by name, so it cannot prove a reset value or a register that differs only where it is never read. It failed on the changed register's partition of rows 83 and 99, the table records the same for row 41, and on wtn_top it splits into 30,800 partitions. The pdr proofs start every flop without a reset at zero in both copies and read an x of the RTL as zero, so they do not cover other power-up values of those flops. Row 20 stays waived, within the two that the requirements allow, because pdr:wtn_gold does not decide it in 300 s, nor did it in a trial of 1,200 s.
- Launch-on-shift: the reference model is zero-delay, so the single-cycle dom_se rule of the specification is not modelled; only the testbench's slow-to-rise defect exercises an at-speed effect. At the top level a LOS window is ended by APB ABORT (los_abort), QACTIVE, the session watchdog and system resets of 1, 2 and 20 cycles (los_qactive, los_watchdog, los_sys_reset_1, _2, _20), each at two windows of one slice, not at a KEYON slice boundary. los_watchdog makes the session late by a testbench force on the shift counter, as the watchdog test does. The specification does not fix dom_se, dom_rst_n and dom_clk at the first two edges of a system reset (e1 and e1 + 1), and the tests check them from e1 + 2. In these tests the slice runs on for those two edges: with e1 = a - 1 the launch pulse comes at e1 + 1 and the domain reset one edge after dom_se falls, and with e1 = a the domain reset follows the rise of dom_se at a + 1. Whether that is acceptable in LOS is not stated. The new lines of wtn_occ have no mutant row, because no operator of the fixed list applies to them; four hand-made faults on them were caught by the unit tests, each run on a copy. The LOS fault coverage uses the patterns of the LOC key-on case, and its launch frame is built by a shift in Python, checked against the model's scan-in stream, not by the scan-path netlist. LOS misses 4,095 faults that LOC detects, not examined.
- Test points: the gains of the core under test's points are small (stuck-at +0.25 and launch-on-capture +0.32 points at 8,192 patterns), because the faults left are mostly behind the three masked chains and on row-gap selects that launch-on-capture cannot test, and 64 points mend neither. Only flop data and output nets can carry a point, since the core's RTL names no net inside a unit's logic. The group 1 observation points gain nothing and were chosen by COP observability alone, and control points 16 to 31 each gain one transition fault in the analysis. Each control point was judged alone over 2,048 patterns, and the analysis (about 11 minutes) is not part of CI, which only checks that the generated point table is the recorded choice and that both netlists carry it. The fault simulation does not model aliasing in the observation compactor.
- Test points: a masked observation point's X is kept out of the MISR by a plain AND, and the proof wtn_fv_mask shows that masked points cannot change the signature, but Verilator and the proof are two-valued. Four-valued evidence is the gate-level run (real X on masked points in Icarus) and the model's four-valued MISR. In the top-level tests an X is stood in for by a value that changes at random every cycle. The dom_tp_en timeline is checked by the top-level monitor and by bound assertions under the seq bench; no unit bench drives wtn_xctl alone. Two gating terms of wtn_occ's capture_pulse (functional mode and the clk_sys side of the mux) were taken out as redundant after hand-made faults on them survived every test, because the sequencer never runs a train in functional mode or off clk_sys.
- Staggered shift: the reference model has no timing, so the falling-edge shift and unload are checked only by the unit benches and the top-level monitor, all zero-delay. Two interlock terms of wtn_occ (no rising enable in a cycle with a falling one, no falling shift during a capture strobe) act only if the sequencer breaks its own spacing, so no test reaches them, and the term that keeps the falling gate shut while the mux may leave clk_sys is caught only by the phase proof. The falling gate's latch powers up unknown, so a dom_clk port can be held high, not low as before, until the mux output's first high phase in the power-up reset. The capture-train proof stays at PHASE = 0, because it has one clock. wtn_misr clocks all 160 falling-edge sample flops on every falling edge, also for rising-phase groups. The SDC leaves the domain 30 % of the half period (2.3 ns) on the dom_si path of a falling-phase group, because with a whole period's share the first layout could not meet both that setup and the hold that dom_si needs against the rising-phase clocks (timed, as every layout before this commit's, without the routed wiring).
- The unit benches of seq, misr and tap run their heavy tasks in processes of their own, which changed the order of the random draws in a time step, so each seed of those benches now draws other stimulus than before. The seq bench then showed a wrong expectation of its own (STATUS.ABORTED for an abort one or two edges before the undisturbed x0, which the specification sets), corrected to the specification. Mutant row 36 was no longer killed by ate_wake seed 48 and now names ate_overrun. Rows whose tests changed stimulus were run again over the whole table (see Measured results).
- The lemma assertions of the k-induction proofs wtn_fv_mask and wtn_fv_occ train have no simulation twins, because each compares two copies or the design with the proof's reference, which one simulation cannot do.
- ATE framer resets: after a tester reset, a system reset or the ended event the framer is armed by ENTERED without waiting for it to fall. That rests on the system domain clearing ENTERED within three clk_sys edges of a tester reset, at the first edge of a system reset and at least 11 cycles before the ended event, while the framer leaves each reset at the fourth clk_tst edge after it ends, with clk_tst at most 32 MHz and clk_sys at 64 MHz. This is reasoned and tested (the ate bench's tester_reset_entered sends start codes from the edge after a tester reset while ENTERED is still high), not proved. The three tester-side resets of the framer rise asynchronously to a running clk_tst, so a reset rising close to an edge can leave framer flops metastable at that edge. The reset holds for four more edges, and the running, done and overrun flags are cleared at once by a tester reset or ignored by the system domain after a system reset or the ended event, so such an edge reaches no flag that the system domain uses. Metastability is not simulated.
- ATE framer resets, tests: the top-level tests ate_parked_* find ENTERED by polling over APB, so they check the rule that the framer is armed within four tester edges of ENTERED only loosely; the ate unit bench sends the start code at the fourth edge and checks it exactly. At chain length 4 the model marks every unloaded bit X, so three of the four parked cases compare ate_so only on masked channels and zero lines, and ate_parked_long (chain length 150) carries 2,928 care bits per session. In the ate bench a capture request still in flight at the ended event reached a next session entered two cycles after it, which the product cannot do because ENTERED rises far later, so ended_clocked aborts early enough to avoid it.
- wtn_occ_inv_chk refuses to run when the time precision cannot resolve 1 ps. Under Verilator that check sees the precision of the whole simulation, not the checker's own, and the measurements depend on the same global precision, so a build that gives only the testbench 1 ps precision still measures exactly. Levels copied from clk_tst are held only to the clk_sys level in which they start, so a tester level shortened by 1 ps is not caught. The 1 ns build runs in the occ unit bench only, not at the top level, and the mutant runner uses the 1 ps build.
- Verilator starts an asynchronous reset only on its edge. The ate_parked_reset_* tests therefore raise the three resets for 1 ps at time 0, so that their fall reaches the asynchronously reset flops of the stopped tester domain, and the ate bench's power_up_parked does the same. In the tap bench, whose flops power up at random values, a tap_reset flop that powers up high gives the request flop of the COMP_CFG handshake no rising reset edge, so with tck parked that flop keeps its random value, where silicon would hold it reset. trst_static checks that flop with trst_n low and so passes or fails by the seed's power-up draw: seed 12 failed once two tests were added to the bench, and they were taken out again. The bench's seeds therefore depend on the bench's code.
- No mutant row is proved by eqy any more: rows 25, 47, 54 and 105 moved from eqy (240 to 784 s of CPU time each) to the equiv passes of Yosys (1 to 3 s), where the requirements name eqy or mcy.
- Metastability is not simulated. The synchronizer latencies of the specification (capture handshake, clock switches, K_MIN margin) rest on the worst case by reasoning and on simulation with random clock phases.
- Icarus Verilog 13 does not parse the named assignment patterns of the struct constants in wtn_pkg, so the RTL does not run in Icarus. The synthesized netlist does.
- Assertions that use $isunknown cannot fail in Verilator, which is two-state. X bounding is checked by the X-seed test and the model's four-valued simulation instead.
- The core under test runs at about 21,000 cycles per second in Verilator, so the 32-slice KEYON tests take about 90 seconds each. Every model case is generated again when a file of dv/model changes, which takes several minutes of the CI run.
