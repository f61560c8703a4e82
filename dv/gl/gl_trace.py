#!/usr/bin/env python3
"""Writes the trace nets of wtn_gl_tb, for a netlist or for the RTL."""
import argparse
import re
import sys

# trace name, width, netlist prefix, RTL path below the top. The netlist keeps the RTL register
# names in its flop instances, so a register is gathered bit by bit from the Q pins of its flops.
REGISTERS = [
    ('misr', 64, 'u_misr.ctrl_if.misr_value', 'u_misr.misr'),
    ('prpg', 64, 'u_prpg.prpg_if.state', 'u_prpg.state'),
    ('scan_in', 160, 'u_prpg.prpg_if.scan_in', 'u_prpg.scan_in'),
    ('so_reg', 160, 'u_misr.misr_if.capture_data', 'u_misr.so_reg'),
    ('so_fall', 160, 'u_misr.so_fall', 'u_misr.so_fall'),
    ('sys_enable', 4, 'u_occ.sys_enable', 'u_occ.sys_enable'),
    ('fall_enable', 4, 'u_occ.fall_enable', 'u_occ.fall_enable'),
]

INSTANCE = re.compile(r'^\s*(sg13g2_\w+)\s+(\\\S+|\w+)\s*\(')
PIN = re.compile(r'\.(\w+)\s*\(\s*([^()]*?)\s*\)')


def flops(path):
    """Yields (cell, instance, output pin) for every flop and latch of the netlist."""
    with open(path) as netlist:
        cell = name = None
        pins = {}
        for line in netlist:
            match = INSTANCE.match(line)
            if match:
                cell, name, pins = match.group(1), match.group(2), {}
                continue
            if cell is None:
                continue
            for pin, net in PIN.findall(line):
                pins[pin] = net
            if ');' in line:
                if re.match(r'sg13g2_(df|sdf|dlh|dll)', cell):
                    output = 'Q' if 'Q' in pins else 'Q_N' if 'Q_N' in pins else None
                    if output is not None:
                        yield cell, name, output
                cell = None


def reference(name, output):
    value = f'u_dut.{name} .{output}' if name.startswith('\\') else f'u_dut.{name}.{output}'
    return f'~{value}' if output == 'Q_N' else value


def netlist_include(path, all_flops):
    found = {}
    listed = []
    for cell, name, output in flops(path):
        plain = name.lstrip('\\')
        listed.append((plain, name, output))
        for trace, width, prefix, _ in REGISTERS:
            match = re.match(re.escape(prefix) + r'\[(\d+)\]', plain)
            if match:
                found.setdefault(trace, {})[int(match.group(1))] = reference(name, output)
    lines = []
    for trace, width, prefix, _ in REGISTERS:
        bits = found.get(trace, {})
        missing = [bit for bit in range(width) if bit not in bits]
        if missing:
            sys.exit(f'{prefix}: no flop for bits {missing[:8]} in {path}')
        concat = ',\n    '.join(bits[bit] for bit in reversed(range(width)))
        lines.append(f'wire [{width - 1}:0] trace_{trace} = {{\n    {concat}\n}};')
    if all_flops:
        lines.append(f'localparam int unsigned TRACE_FLOPS = {len(listed)};')
        lines.append(f'wire [TRACE_FLOPS-1:0] trace_flops = {{')
        lines.append(',\n'.join(f'    {reference(name, output)}' for _, name, output in reversed(listed)))
        lines.append('};')
    return '\n'.join(lines) + '\n', [plain for plain, _, _ in listed]


def rtl_include():
    lines = [f'wire [{width - 1}:0] trace_{trace} = u_dut.{path};' for trace, width, _, path in REGISTERS]
    return '\n'.join(lines) + '\n'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlist')
    parser.add_argument('--flops', help='also list every flop, names written to this file')
    parser.add_argument('out')
    args = parser.parse_args()
    if args.netlist:
        text, names = netlist_include(args.netlist, args.flops is not None)
        if args.flops:
            with open(args.flops, 'w') as listing:
                listing.write('\n'.join(names) + '\n')
    else:
        text = rtl_include()
    with open(args.out, 'w') as include:
        include.write(text)


if __name__ == '__main__':
    main()
