#!/usr/bin/env python3
"""Prints per session the first edge at which a register of a netlist trace of wtn_gl_tb differs
from the RTL trace."""
import argparse
import sys


def read(path):
    samples = []
    session = 'start'
    with open(path) as trace:
        for line in trace:
            if line.startswith('# '):
                session = line[2:].strip()
                continue
            words = line.split()
            if len(words) < 3 or words[0] == 'flops':
                continue
            key = (int(words[0]), int(words[1]))
            samples.append((key, words[2], session, dict(zip(words[3::2], words[4::2]))))
    return samples


# An unknown netlist bit counts as a difference, because the RTL run is two-valued.
def differing_bits(left, right):
    bits = []
    for position in range(max(len(left), len(right))):
        a = left[-1 - position] if position < len(left) else '0'
        b = right[-1 - position] if position < len(right) else '0'
        if a == b and a not in 'xXzZ':
            continue
        if a in 'xXzZ' or b in 'xXzZ':
            bits.extend(range(4 * position, 4 * position + 4))
            continue
        change = int(a, 16) ^ int(b, 16)
        bits.extend(4 * position + k for k in range(4) if change >> k & 1)
    return bits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('netlist')
    parser.add_argument('rtl')
    parser.add_argument('--all', action='store_true', help='compare the power-up samples too')
    args = parser.parse_args()
    netlist = read(args.netlist)
    rtl = {key: (time, values) for key, time, _, values in read(args.rtl)}

    order = []
    first = {}
    counts = {}
    missing = 0
    for key, time, session, values in netlist:
        if session == 'reset' and not args.all:
            continue
        if session not in first:
            order.append(session)
            first[session] = {}
            counts[session] = 0
        if key not in rtl or rtl[key][0] != time:
            missing += 1
            continue
        counts[session] += 1
        for name, value in values.items():
            if name in first[session] or value == rtl[key][1].get(name):
                continue
            bits = differing_bits(value, rtl[key][1].get(name, ''))
            if bits:
                first[session][name] = (key, time, bits, value, rtl[key][1].get(name, ''))

    if missing:
        print(f'{missing} netlist samples have no RTL sample at the same edge and time')
    differs = False
    for session in order:
        if not first[session]:
            print(f'{session}: no difference in {counts[session]} samples')
            continue
        differs = True
        print(f'{session}: {counts[session]} samples, first differences:')
        for name, ((cycle, level), time, bits, value, rtl_value) in sorted(first[session].items(),
                                                                           key=lambda item: item[1][0]):
            edge = 'rising' if level else 'falling'
            shown = ', '.join(str(bit) for bit in bits[:12]) + (' ...' if len(bits) > 12 else '')
            print(f'  {name}: cycle {cycle}, {edge} edge at {time} ns, bits {shown}')
            print(f'    netlist {value}')
            print(f'    rtl     {rtl_value}')
    return 1 if differs else 0


if __name__ == '__main__':
    sys.exit(main())
