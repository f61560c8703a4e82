#!/usr/bin/env python3
# usage: python3 dv/model/cut_netlist.py <out.txt> [netlist.v ...]
#
# Checks the staggered-shift and test-point integration rules on the Yosys netlists of the core under test
# (cut_capture.v and cut_scan.v in build/cut, or in CUT_BUILD, unless others are given) and writes the
# flops on each dom_clk group, one "<key> <group> <hex value>" per line:
#   group_flops <g> <count>        every flop whose clock is dom_clk[g]
#   group_scan_flops <g> <count>   the scan cells of chains 40g to 40g+39
# The exit status is 1 when a netlist breaks a rule or cannot be read.

import os
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CUT_BUILD = ROOT / os.environ.get('CUT_BUILD', 'build/cut')
CAPTURE_NETLIST = CUT_BUILD / 'cut_capture.v'
SCAN_NETLIST = CUT_BUILD / 'cut_scan.v'

GROUPS = 4
CHAINS = 160
CHAIN_LENGTH = 150
GROUP_CHAINS = CHAINS // GROUPS
SCAN_CELLS = CHAINS * CHAIN_LENGTH
TP_PER_GROUP = 8

# bit ids of the constants
ZERO, ONE, UNDEFINED = 0, 1, 2

GATES = {
    '$_BUF_': ('A',), '$_NOT_': ('A',), '$_AND_': ('A', 'B'), '$_NAND_': ('A', 'B'), '$_OR_': ('A', 'B'),
    '$_NOR_': ('A', 'B'), '$_XOR_': ('A', 'B'), '$_XNOR_': ('A', 'B'), '$_MUX_': ('A', 'B', 'S'),
}
FLOP = '$_DFF_P_'

TOKEN = re.compile(r"\\\S+|[A-Za-z_][\w$]*|\d+'[bhdo][0-9a-fA-FxXzZ?_]+|\[\d+(?::\d+)?\]|[{},]")
DECLARATION = re.compile(r'\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[\w$]+)\s*;')
CELL = re.compile(r'\s*(\\\$_\w+_|\$_\w+_)\s+(\\\S+|[\w$]+)\s*(?:/\*.*?\*/)?\s*\($')
PIN = re.compile(r'\s*\.(\w+)\((.*)\),?$')


class NetlistError(Exception):
    pass


def _name(token):
    return token[1:] if token.startswith('\\') else token


def _constant_bits(token):
    width, rest = token.split("'")
    base, digits = rest[0], rest[1:].replace('_', '')
    width = int(width)
    bits_per_digit = {'b': 1, 'o': 3, 'h': 4}.get(base)
    if bits_per_digit is None:
        value = int(digits)
        return [ONE if (value >> bit) & 1 else ZERO for bit in reversed(range(width))]
    bits = []
    for digit in digits:
        if digit in 'xXzZ?':
            bits += [UNDEFINED] * bits_per_digit
        else:
            value = int(digit, 16)
            bits += [ONE if (value >> bit) & 1 else ZERO for bit in reversed(range(bits_per_digit))]
    bits = bits[-width:] if len(bits) >= width else [ZERO] * (width - len(bits)) + bits
    return bits


class Netlist:
    """One flat Yosys netlist of internal gate cells, with every bit reduced to its net."""

    def __init__(self, text, source='netlist'):
        self.source = source
        self.wires = {}
        self.ports = {}
        self.parent = [ZERO, ONE, UNDEFINED]
        self.flops = []
        self.gates = []
        self._parse(text)
        self.flops = [(name, self.net(clock), self.net(data), self.net(out)) for name, clock, data, out in self.flops]
        self.gates = [(kind, tuple(self.net(bit) for bit in ins), self.net(out)) for kind, ins, out in self.gates]

    @classmethod
    def read(cls, path):
        path = Path(path)
        return cls(path.read_text(), str(path))

    # bits and nets

    def _declare(self, name, msb, lsb):
        if name in self.wires:
            return
        low, width = min(msb, lsb), abs(msb - lsb) + 1
        base = len(self.parent)
        self.parent.extend(range(base, base + width))
        self.wires[name] = (base, low, width, msb, lsb)

    def bit(self, name, index=None):
        base, low, width, msb, _ = self.wires[name]
        index = msb if index is None and width == 1 else index
        if index is None or not 0 <= index - low < width:
            raise NetlistError(f'{self.source}: bit {index} of {name}')
        return base + index - low

    def net(self, bit):
        parent = self.parent
        root = bit
        while parent[root] != root:
            root = parent[root]
        while parent[bit] != root:
            parent[bit], bit = root, parent[bit]
        return root

    def _join(self, first, second):
        first, second = self.net(first), self.net(second)
        if first == second:
            return
        if first <= UNDEFINED and second <= UNDEFINED:
            raise NetlistError(f'{self.source}: constants {first} and {second} tied together')
        if first <= UNDEFINED:
            first, second = second, first
        self.parent[first] = second

    def _bits(self, text):
        """Bits of an expression, most significant first."""
        tokens = TOKEN.findall(text)
        bits = []
        position = 0
        while position < len(tokens):
            token = tokens[position]
            position += 1
            if token in '{},':
                continue
            if "'" in token:
                bits += _constant_bits(token)
                continue
            name = _name(token)
            if name not in self.wires:
                raise NetlistError(f'{self.source}: undeclared net {name}')
            _, _, _, msb, lsb = self.wires[name]
            select = tokens[position] if position < len(tokens) and tokens[position].startswith('[') else None
            if select is not None:
                position += 1
                parts = [int(value) for value in select[1:-1].split(':')]
                msb, lsb = parts[0], parts[-1]
            step = -1 if msb >= lsb else 1
            bits += [self.bit(name, index) for index in range(msb, lsb + step, step)]
        return bits

    def _parse(self, text):
        lines = text.splitlines()
        cell = None
        for number, line in enumerate(lines, 1):
            if cell is not None:
                if line.strip() == ');':
                    self._add_cell(*cell, number)
                    cell = None
                    continue
                match = PIN.match(line)
                if match is None:
                    raise NetlistError(f'{self.source}:{number}: unparsed pin line')
                cell[2][match.group(1)] = self._bits(match.group(2))
                continue
            stripped = line.strip()
            if not stripped or stripped.startswith(('/*', '//', 'module', 'endmodule')):
                continue
            match = DECLARATION.match(line)
            if match:
                kind, msb, lsb, name = match.groups()
                name = _name(name)
                self._declare(name, int(msb or 0), int(lsb or 0))
                if kind != 'wire':
                    self.ports[name] = kind
                continue
            if stripped.startswith('assign '):
                if not stripped.endswith(';') or ' = ' not in stripped:
                    raise NetlistError(f'{self.source}:{number}: unparsed assign')
                left, right = stripped[len('assign '):-1].split(' = ', 1)
                left, right = self._bits(left), self._bits(right)
                if len(left) != len(right):
                    raise NetlistError(f'{self.source}:{number}: {len(left)} bits assigned {len(right)}')
                for target, value in zip(left, right):
                    self._join(target, value)
                continue
            match = CELL.match(line)
            if match:
                cell = (_name(match.group(1)), _name(match.group(2)), {})
                continue
            raise NetlistError(f'{self.source}:{number}: unparsed line')
        if cell is not None:
            raise NetlistError(f'{self.source}: cell {cell[1]} not closed')

    def _add_cell(self, kind, name, pins, number):
        for pin, bits in pins.items():
            if len(bits) != 1:
                raise NetlistError(f'{self.source}:{number}: pin {pin} of {name} has {len(bits)} bits')
        pins = {pin: bits[0] for pin, bits in pins.items()}
        if kind == FLOP:
            if set(pins) != {'C', 'D', 'Q'}:
                raise NetlistError(f'{self.source}:{number}: flop {name} pins {sorted(pins)}')
            self.flops.append((name, pins['C'], pins['D'], pins['Q']))
        elif kind in GATES:
            if set(pins) != set(GATES[kind]) | {'Y'}:
                raise NetlistError(f'{self.source}:{number}: {kind} {name} pins {sorted(pins)}')
            self.gates.append((kind, tuple(pins[pin] for pin in GATES[kind]), pins['Y']))
        else:
            raise NetlistError(f'{self.source}:{number}: cell type {kind} of {name}')

    def port_nets(self, name):
        _, low, width, _, _ = self.wires[name]
        return [self.net(self.bit(name, low + index)) for index in range(width)]

    # scan path

    def literals(self, constants):
        """Net -> value with the given input nets held constant: 0, 1, (net, inverted) of a source, or None."""
        drivers = {}
        for index, (_, _, out) in enumerate(self.gates):
            if out in drivers:
                raise NetlistError(f'{self.source}: net driven by two gates')
            drivers[out] = index
        values = {ZERO: 0, ONE: 1, UNDEFINED: None}
        values.update(constants)
        for _, _, _, out in self.flops:
            if out in drivers:
                raise NetlistError(f'{self.source}: flop output also driven by a gate')
        for start in list(drivers):
            if start in values:
                continue
            stack = [start]
            while stack:
                net = stack[-1]
                if net in values:
                    stack.pop()
                    continue
                kind, ins, _ = self.gates[drivers[net]]
                waiting = [pin for pin in ins if pin not in values and pin in drivers]
                if waiting:
                    stack.extend(waiting)
                    if len(stack) > len(self.gates) + 1:
                        raise NetlistError(f'{self.source}: combinational loop')
                    continue
                values[net] = _evaluate(kind, [values.get(pin, (pin, 0)) for pin in ins])
                stack.pop()
        return values


def _invert(value):
    if value is None:
        return None
    if isinstance(value, int):
        return 1 - value
    return (value[0], 1 - value[1])


def _evaluate(kind, ins):
    if kind == '$_BUF_':
        return ins[0]
    if kind == '$_NOT_':
        return _invert(ins[0])
    if kind == '$_MUX_':
        low, high, select = ins
        if select == 0:
            return low
        if select == 1:
            return high
        if low == high:
            return low
        if select is not None and (low, high) == (0, 1):
            return select
        if select is not None and (low, high) == (1, 0):
            return _invert(select)
        return None
    first, second = ins
    if kind in ('$_XOR_', '$_XNOR_'):
        flip = kind == '$_XNOR_'
        if isinstance(first, int):
            first, second = second, first
        if isinstance(second, int):
            value = first if not second else _invert(first)
        elif first is not None and first == second:
            value = 0
        elif first is not None and first == _invert(second):
            value = 1
        else:
            value = None
        return _invert(value) if flip else value
    # and, or and their inversions
    dominant = 0 if kind in ('$_AND_', '$_NAND_') else 1
    if first == dominant or second == dominant:
        value = dominant
    elif first == 1 - dominant:
        value = second
    elif second == 1 - dominant:
        value = first
    elif first is not None and first == second:
        value = first
    elif first is not None and first == _invert(second):
        value = dominant
    else:
        value = None
    return _invert(value) if kind in ('$_NAND_', '$_NOR_') else value


class GroupCheck:
    """The integration rule on one netlist: clocks of the scan cells and, with dom_se, the scan path."""

    def __init__(self, netlist):
        self.netlist = netlist
        self.violations = []
        clocks = netlist.port_nets('dom_clk')
        self.clock_group = {net: group for group, net in enumerate(clocks)}
        self.flop_by_output = {}
        for index, (name, _, _, out) in enumerate(netlist.flops):
            if out in self.flop_by_output:
                raise NetlistError(f'{netlist.source}: two flops drive one net')
            self.flop_by_output[out] = index
        self.cells = self._model_cells()

    def group_of(self, flop):
        return self.clock_group.get(self.netlist.flops[flop][1])

    def flop_name(self, flop):
        return self.netlist.flops[flop][0]

    def _model_cells(self):
        """Flop of every scan cell in the model's order, chain i cell d at 150i + d of u_top.group_q."""
        cells = []
        for bit in range(SCAN_CELLS):
            net = self.netlist.net(self.netlist.bit('u_top.group_q', bit))
            if net not in self.flop_by_output:
                raise NetlistError(f'{self.netlist.source}: u_top.group_q[{bit}] is not a flop output')
            cells.append(self.flop_by_output[net])
        return cells

    def flop_counts(self):
        counts = [0] * GROUPS
        for flop in range(len(self.netlist.flops)):
            group = self.group_of(flop)
            if group is None:
                self.violations.append(f'flop {self.flop_name(flop)} is not clocked by a dom_clk port')
            else:
                counts[group] += 1
        return counts

    def cell_counts(self):
        counts = [0] * GROUPS
        for cell, flop in enumerate(self.cells):
            group = self.group_of(flop)
            if group is not None:
                counts[group] += 1
        return counts

    def check_clocks(self):
        for cell, flop in enumerate(self.cells):
            chain, position = divmod(cell, CHAIN_LENGTH)
            group = self.group_of(flop)
            if group != chain // GROUP_CHAINS:
                self.violations.append(f'chain {chain} cell {position} ({self.flop_name(flop)}) is clocked by '
                                       f'{"dom_clk[%d]" % group if group is not None else "no dom_clk port"}, '
                                       f'not dom_clk[{chain // GROUP_CHAINS}]')

    def check_outputs(self, values):
        """dom_so[i] is the last cell of chain i."""
        outputs = self.netlist.port_nets('dom_so')
        for chain, net in enumerate(outputs):
            value = values.get(net, (net, 0))
            expected = self.netlist.flops[self.cells[chain * CHAIN_LENGTH + CHAIN_LENGTH - 1]][3]
            if value != (expected, 0):
                self.violations.append(f'dom_so[{chain}] is not the last cell of chain {chain}')

    def trace_chains(self, values):
        """Follows every chain from dom_si[i] through the scan path to dom_so[i]; returns the flops of each."""
        successors = {}
        for index, (_, _, data, _) in enumerate(self.netlist.flops):
            value = values.get(data, (data, 0))
            if isinstance(value, tuple):
                successors.setdefault(value, []).append(index)
        inputs = self.netlist.port_nets('dom_si')
        outputs = [values.get(net, (net, 0)) for net in self.netlist.port_nets('dom_so')]
        chains = []
        for chain in range(CHAINS):
            group = chain // GROUP_CHAINS
            source = (inputs[chain], 0)
            flops = []
            while source != outputs[chain]:
                following = successors.get(source, [])
                if len(following) != 1 or len(flops) > len(self.netlist.flops):
                    where = f'after cell {len(flops) - 1}' if flops else 'at dom_si'
                    self.violations.append(f'chain {chain}: {len(following)} scan successors {where}')
                    break
                flop = following[0]
                flops.append(flop)
                seen = self.group_of(flop)
                if seen != group:
                    self.violations.append(f'chain {chain} cell {len(flops) - 1} ({self.flop_name(flop)}) is in '
                                           f'group {seen}, not group {group}')
                source = (self.netlist.flops[flop][3], 0)
            chains.append(flops)
            ends = [index for index, value in enumerate(outputs) if value == source]
            if flops and source == outputs[chain] and len(flops) != CHAIN_LENGTH:
                self.violations.append(f'chain {chain} has {len(flops)} cells')
            if ends and ends != [chain]:
                self.violations.append(f'chain {chain} from dom_si[{chain}] ends at dom_so{ends}')
        for chain, flops in enumerate(chains):
            expected = self.cells[chain * CHAIN_LENGTH:(chain + 1) * CHAIN_LENGTH]
            if flops != expected:
                self.violations.append(f'chain {chain}: the scan path differs from the model\'s cell order')
        return chains


    def capture_flops(self, net, values):
        """Flops whose data pin the net reaches through the logic with the given values held. A gate
        with a constant output, or a multiplexer input that a constant select leaves out, stops it."""
        if not hasattr(self, '_gate_readers'):
            self._gate_readers = {}
            for index, (_, ins, _) in enumerate(self.netlist.gates):
                for pin, source in enumerate(ins):
                    self._gate_readers.setdefault(source, []).append((index, pin))
            self._flop_readers = {}
            for index, (_, _, data, _) in enumerate(self.netlist.flops):
                self._flop_readers.setdefault(data, []).append(index)
        flops = set()
        seen = {net}
        pending = [net]
        while pending:
            current = pending.pop()
            flops.update(self._flop_readers.get(current, []))
            for index, pin in self._gate_readers.get(current, []):
                kind, ins, out = self.netlist.gates[index]
                if isinstance(values.get(out), int) or out in seen:
                    continue
                if kind == '$_MUX_':
                    select = values.get(ins[2])
                    if isinstance(select, int) and pin != select:
                        continue
                seen.add(out)
                pending.append(out)
        return flops

    def check_observation(self, values):
        """Observation point k drives dom_tp_obs[k] from a net whose capture-mode fan-out holds flops
        of group k // 8 and of no other group."""
        self.observation_flops = []
        if 'dom_tp_obs' not in self.netlist.ports:
            return
        for point, net in enumerate(self.netlist.port_nets('dom_tp_obs')):
            group = point // TP_PER_GROUP
            if net <= UNDEFINED or isinstance(values.get(net), int):
                self.violations.append(f'dom_tp_obs[{point}] is a constant')
                self.observation_flops.append([])
                continue
            flops = sorted(self.capture_flops(net, values))
            self.observation_flops.append(flops)
            if not flops:
                self.violations.append(f'dom_tp_obs[{point}] reaches no flop')
            others = [flop for flop in flops if self.group_of(flop) != group]
            if others:
                seen = sorted({self.group_of(flop) for flop in others}, key=str)
                self.violations.append(f'dom_tp_obs[{point}] reaches group {seen} ({self.flop_name(others[0])} '
                                       f'and {len(others) - 1} more flops), not only group {group}')


def check_netlist(netlist):
    """The integration rules on a netlist: violations, flops and scan cells per group, traced chains
    and the flops that each observation point reaches."""
    check = GroupCheck(netlist)
    check.counts = check.flop_counts()
    check.scan_counts = check.cell_counts()
    check.check_clocks()
    check.chains = None
    if 'dom_se' in netlist.ports:
        se = netlist.net(netlist.bit('dom_se'))
        values = netlist.literals({se: 1})
        check.chains = check.trace_chains(values)
        capture = netlist.literals({se: 0})
    else:
        values = netlist.literals({})
        capture = values
    check.check_outputs(values)
    check.check_observation(capture)
    return check


def count_lines(counts, scan_counts):
    lines = [f'group_flops {group:x} {count:x}' for group, count in enumerate(counts)]
    lines += [f'group_scan_flops {group:x} {count:x}' for group, count in enumerate(scan_counts)]
    return lines


def main(argv):
    if len(argv) < 2:
        print('usage: cut_netlist.py <out.txt> [netlist.v ...]', file=sys.stderr)
        return 2
    paths = argv[2:] or [CAPTURE_NETLIST, SCAN_NETLIST]
    results = []
    failed = False
    for path in paths:
        try:
            check = check_netlist(Netlist.read(path))
        except (OSError, NetlistError) as error:
            print(f'cut_netlist: {error}', file=sys.stderr)
            return 1
        for violation in check.violations:
            print(f'cut_netlist: {path}: {violation}', file=sys.stderr)
        failed |= bool(check.violations)
        results.append((check.counts, check.scan_counts))
    if any(result != results[0] for result in results):
        print(f'cut_netlist: the netlists differ in their flops per group: {results}', file=sys.stderr)
        return 1
    Path(argv[1]).write_text('\n'.join(count_lines(*results[0])) + '\n')
    return int(failed)


if __name__ == '__main__':
    sys.exit(main(sys.argv))
