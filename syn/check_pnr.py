#!/usr/bin/env python3
"""Checks a routed layout from the flow's reports, after `syn/flow.sh pnr` and
`syn/flow.sh timing 5_route` (make pnr runs all three).

usage: syn/check_pnr.py [build folder, default $BUILD or build]

Fails, printing every reason, on a missing report or section, a driven net whose extracted
wiring the timing did not read, an unrouted net, a router DRC violation, an antenna violation,
or negative setup, hold, recovery or removal slack of any clock at the slow or fast corner. A
report it cannot parse is a failure, never a pass.
"""

import os
import re
import sys
from pathlib import Path

CORNERS = ('slow', 'fast')
CHECKS = {'max_delay': 'setup', 'min_delay': 'hold', 'recovery': 'recovery', 'removal': 'removal'}
# path groups every corner must report; recovery and removal have the one group of
# asynchronous paths
CLOCKS = ('clk_sys', 'clk_tst', 'tck', 'clk_mux_sys', 'clk_mux_tst')
ASYNC_GROUPS = ('asynchronous',)
DATABASE = '5_route'


def read(path, failures):
    if not path.is_file():
        failures.append(f'missing report {path}')
        return None
    return path.read_text(errors='replace')


def slack_tables(text, failures, figures):
    """Path group slacks of every corner and check from the timing log."""
    sections = {}
    current = None
    for line in text.splitlines():
        match = re.fullmatch(r'corner (\w+) (max_delay|min_delay|recovery|removal)', line.strip())
        if match:
            current = (match.group(1), match.group(2))
            sections[current] = {}
            continue
        if current is None:
            continue
        fields = line.split()
        if not fields:
            if sections[current]:
                current = None
            continue
        if fields[0] in ('Group', 'Slack') or set(line.strip()) == {'-'}:
            continue
        if len(fields) == 2:
            try:
                sections[current][fields[0]] = float(fields[1])
                continue
            except ValueError:
                pass
        # anything else ends the table
        current = None

    for corner in CORNERS:
        for check, name in CHECKS.items():
            table = sections.get((corner, check))
            if table is None:
                failures.append(f'timing: no {check} section for the {corner} corner')
                continue
            expected = CLOCKS if check in ('max_delay', 'min_delay') else ASYNC_GROUPS
            for group in expected:
                if group not in table:
                    failures.append(f'timing: {corner} {name}: no slack for {group}')
            for group, slack in sorted(table.items()):
                figures.append(f'{corner:4} {name:8} {group:12} {slack:8.3f} ns')
                if slack < 0:
                    failures.append(f'timing: {corner} {name} slack of {group} is {slack:.3f} ns')


def count_line(text, pattern, what, failures):
    matches = re.findall(pattern, text, re.MULTILINE)
    if not matches:
        failures.append(f'no {what} figure found')
        return None
    return int(matches[-1])


def main():
    build = Path(sys.argv[1] if len(sys.argv) > 1 else os.environ.get('BUILD', 'build'))
    base = build / 'syn'
    logs = base / 'logs/ihp-sg13g2/wtn/base'
    reports = base / 'reports/ihp-sg13g2/wtn/base'
    results = base / 'results/ihp-sg13g2/wtn/base'
    failures = []
    figures = []

    if not (results / f'{DATABASE}.odb').is_file():
        failures.append(f'missing routed database {results / DATABASE}.odb')

    # timing, unrouted nets and antennas, from syn/flow.sh timing 5_route
    timing = read(logs / f'timing_{DATABASE}.log', failures)
    if timing is not None:
        if 'check timing report complete' not in timing:
            failures.append('timing report did not run to its end')
        for line in timing.splitlines():
            if re.match(r'(\[ERROR|Error:)', line):
                failures.append(f'timing report: {line.strip()}')
        slack_tables(timing, failures, figures)
        # the slacks count only with the extracted wiring on every driven net
        unannotated = count_line(timing, r'^check unannotated drivers (\d+)$',
                                 'extracted-wiring', failures)
        if unannotated:
            failures.append(f'{unannotated} driven nets without extracted wiring in the timing')
        figures.append(f'driven nets without extracted wiring {unannotated}')
        unrouted = count_line(timing, r'^check unrouted nets (\d+)$', 'unrouted net', failures)
        if unrouted:
            failures.append(f'{unrouted} unrouted nets')
        antenna_nets = count_line(timing, r'^check antenna violating nets (\d+)$', 'antenna', failures)
        antenna_pins = count_line(timing, r'Found (\d+) pin violations', 'antenna pin', failures)
        if antenna_nets or antenna_pins:
            failures.append(f'antenna violations: {antenna_nets} nets, {antenna_pins} pins')
        figures.append(f'unrouted nets {unrouted}, antenna violations {antenna_nets} nets {antenna_pins} pins')

    # router DRC: the detailed router's last count and its violation report
    route_log = read(logs / '5_2_route.log', failures)
    if route_log is not None:
        violations = count_line(route_log, r'Number of violations = (\d+)', 'router DRC', failures)
        if violations:
            failures.append(f'{violations} router DRC violations after detailed routing')
        figures.append(f'router DRC violations {violations}')
    drc_report = read(reports / '5_route_drc.rpt', failures)
    if drc_report is not None:
        listed = len(re.findall(r'^\s*violation type', drc_report, re.MULTILINE))
        if listed:
            failures.append(f'{listed} violations listed in 5_route_drc.rpt')
        elif drc_report.strip():
            failures.append('5_route_drc.rpt is not empty but lists no violation it can parse')

    for line in figures:
        print(line)
    for line in failures:
        print(f'FAIL {line}')
    if failures:
        print(f'check_pnr: {len(failures)} failures')
        return 1
    print('check_pnr: routed, no DRC or antenna violation, setup and hold met at slow and fast')
    return 0


if __name__ == '__main__':
    sys.exit(main())
