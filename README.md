# Watton-LBIST

Watton-LBIST is an in-field logic BIST and scan-compression subsystem for one
digital domain of a radar transceiver. It drives 160 scan chains of up to 150
flops from a 64-bit PRPG with phase shifter, compacts them into a 64-bit MISR,
clocks launch-on-capture through four capture groups, and runs LBIST sessions
that are sliced, aborted and timed to the cycle. The RTL is SystemVerilog
written by hand. The specification is doc/interface.rst.

```
              APB4 slave                 TAP (not built yet)
                  |                            |
              +---v----------------------------v--+
              |              wtn_acc              |---> irq, fault_det, fault_inf
              +----------------+------------------+
   OTP APB4  +----------+  +---v---------------+  +----------+
  <--------->| wtn_gold |<>|      wtn_seq      |<>| wtn_qch  |<---> Q-Channel
             +----------+  +--+-----+-------+--+  +----+-----+
                              |     |       |          +---> dom_rst_n
                    +---------v+    |    +--v-------+
         dom_si <---| wtn_prpg |    |    | wtn_occ  |---> dom_clk[3:0]
                    +----------+    |    +----------+
             +----------+     +-----v----+
             | wtn_xctl |---->| wtn_misr |<--- dom_so
             +----+-----+     +----------+
                  +---> dom_test_mode, dom_iso_en, dom_hold_en, dom_mem_bypass
```

## Features

| Feature | State |
|---|---|
| LBIST sessions: RUN_SLICE, KEYON, slice load, shift and capture windows, PREDICT and CYCLES | built, tested at the top level |
| ABORT in every phase, Q-Channel denial, retry, timeouts, wake abort, watchdog | built, tested at the top level |
| OTP record fetch and prefetch, CRC-32, retries, PREADY timeout | built, unit and top-level tests |
| Clock controller: capture trains of 1 to 4 pulses, group mask, stagger, stop at a pulse boundary | built, unit tests |
| Clock mux between clk_sys and clk_tst with the stopped-clock escape | built, unit tests |
| APB4 register file and C header (sw/wtn_regs.h) | built, tested |
| ATE compression (framer, wtn_dec, wtn_cmp), COMP_CFG | specified, not built yet |
| Diagnosis (wtn_diag, capture buffer) | specified, not built yet |
| TAP and SIB register network | specified, not built yet |

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, file list rtl/wtn.f, bound checkers in rtl/chk (rtl/chk/wtn_chk.f) |
| dv/ | core under test (dv/cut), reference model (dv/model), testbenches (dv/tb, dv/unit), test cases (dv/tests/cases) |
| doc/ | specification (interface.rst), design description, design review, constant tables |
| sw/ | C register header and its test |
| syn/ | elaboration checks, OpenROAD flow configuration and SDC for IHP SG13G2 |
| scripts/ | constant-table generator, mutant runner, CI summary |

## Use

The tools are Verilator 5, slang, Yosys with read_slang, Python 3 with numpy,
galois and kyupy, and gcc.

```
make lint     # Verilator -Wall and slang on rtl/wtn.f, with and without the checkers
make elab     # Yosys: no unintended latch, loop, undriven or multiply driven net
make test     # register header, reference model, core under test, unit and top-level tests
make mutants  # one-line RTL faults of dv/mutants/mutants.tsv against their tests
```

The CI entry is `.ci/run`, which installs the Python packages and runs
`make ci` (lint, elab, test and mutants).

## Measured results

Every figure below was measured by the make target named with it.

| Figure | Measured | Limit | Target |
|---|---|---|---|
| One RUN_SLICE of 256 patterns at 150 shift and 6 capture cycles, QACCEPTn to QREQn | 40,121 cycles | 40,200 | make test-top (run_slice) |
| KEYON session of 32 such slices | 1,282,911 cycles | 1,290,000 | make test-top (keyon) |
| Every LBIST session: port count equal to CYCLES, PREDICT and the model's PREDICT | yes, in every top-level test | equal | make test-top |
| ABORT write to isolation release, every phase tried | 12 cycles | 24 | make test-top (abort_phases, abort_capture) |
| Final unload to fault_det | 3 cycles | 8 | make test-top (slice_defects) |
| Stuck-at coverage of the core under test, 8,192 patterns | 98.35% | at least 95% | make faultcov |
| Launch-on-capture transition coverage, 8,192 patterns | 89.99% | at least 85% | make faultcov |
| Smallest phase-shifter channel separation | 25,993,016,304,283 PRPG steps | above 4,920,000 | make test-model |
| Test cubes encoded into decompressor seeds | not measured, ATE compression not built | at least 98% | none yet |

Fault coverage counts every gate output and fan-out branch of the core under
test's capture netlist, uncollapsed, and treats the three masked chains as
unobserved. Faults on the scan-enable, reset and test-mode logic are not in
the list, because the capture netlist ties those signals.

## Synthesis and layout

`make synth` and `make pnr` run the stock OpenROAD flow on IHP SG13G2 in
build/syn from syn/config.mk and syn/constraint.sdc, with the whole block at
full size. clk_sys is 64 MHz, clk_tst 32 MHz and tck 16 MHz, asynchronous to
each other. Every port has separate minimum and maximum delays. The clock
gates are sg13g2_slgcp_1 cells, and the two gated outputs of the clock mux are
generated clocks. `make gl` starts the synthesized netlist from X in Icarus
with the kit's cell models and checks that every control output is known after
reset (17 checks). Neither target is part of CI.

| Figure | Value | Measured by |
|---|---|---|
| Cells after synthesis | 18,419 | make synth |
| Cell area after synthesis | 273,133 um2 | make synth |
| Setup slack before placement (ideal clocks), slow / fast | 2.31 / 4.60 ns | make synth |
| Router DRC violations at the end of detailed routing | 0 | make pnr |
| Antenna violations after detailed routing | 4 | make pnr |
| Setup slack after routing, slow / fast | 1.99 / 4.46 ns | make pnr |
| Hold slack after routing, slow / fast | 0.12 / 0.09 ns | make pnr |
| Netlist from X: control outputs known after reset | 17 of 17 checks | make gl |

The layout figures are from the current RTL with a hold margin of 0.3 ns. A
first layout with a margin of 0.2 ns, on the RTL before the last fixes of this
release, missed hold by 0.03 ns at the fast corner after routing, because the
routed wiring took 0.23 ns off the clock-mux paths after repair. The netlist
check ran on that earlier synthesized netlist and has not been run again. The
finish stage, KLayout DRC and LVS and a top-level test on the routed netlist
have not been run.

## Known issues

Each line gives the issue and its reason. dv/known_issues.txt lists the tests
that fail on purpose and do not fail CI.

- ATE compression (framer, wtn_dec, wtn_cmp, COMP_CFG) is not built yet. ate_so is held at 0, COMP_STATUS reports only K_MIN, and the encoding target is not measured.
- Diagnosis (wtn_diag, capture buffer, diagnostic session) is not built yet. DIAG and DIAG_DATA read 0, and the tests diag and diag_no_fail of the wtn_seq bench fail for that reason.
- The TAP and the SIB register network are not built yet. tdo and tdo_en are held at 0. Review cases R12 and R14 have no test.
- The interval compare of wtn_misr is reached only by a diagnostic session, which is not built, so only the wtn_misr unit bench exercises it.
- The coverage and formal targets of the requirements are not set up yet. They join CI once every unit runs at the top level.
- The session watchdog cannot be triggered by a correct design, so no test has made it fire.
- In ATE mode, not built yet, a system reset while the tester clock owns the domain with clk_tst parked brings the group clocks back only about 21 cycles after the reset ends, and a stop takes two to three tester pulses. The ATE abort time has not been measured.
- The routed layout has 4 antenna violations after detailed routing, which the flow's antenna repair before detailed routing did not foresee. make pnr does not repair them yet.
- wtn_sync_handshake, which the TAP and the ATE framer will use, loses a word that its source accepts in the first cycles after a reset of the destination alone, and the source is not told. The test dst_reset_no_loss of its bench fails for that reason.
- Icarus Verilog 13 does not parse the named assignment patterns of the struct constants in wtn_pkg, so the RTL does not run in Icarus. The synthesized netlist does.
- Assertions that use $isunknown cannot fail in Verilator, which is two-state. X bounding is checked by the X-seed test and the model's four-valued simulation instead.
- CI (.ci/run) took 19 to 22 minutes on 8 cores, against an aim of ten. The reference model's checks, the fault simulation and the core under test's netlist check take about 8 of them.
- The core under test runs at about 21,000 cycles per second in Verilator, so the 32-slice KEYON test takes about 90 seconds.
