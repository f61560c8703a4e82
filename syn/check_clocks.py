#!/usr/bin/env python3
"""usage: syn/check_clocks.py [netlist, default $BUILD/syn/results/ihp-sg13g2/wtn/base/1_2_yosys.v]"""

import os
import re
import sys
from collections import defaultdict
from pathlib import Path

CLOCK_PORTS = ('clk_sys', 'clk_tst', 'tck')
CLOCK_OUTPUTS = ('dom_clk',)
OUTPUT_PINS = {'X', 'Y', 'Z', 'Q', 'Q_N', 'GCLK', 'L_HI', 'L_LO', 'A_DOUT'}
TIE_CELLS = {'sg13g2_tiehi', 'sg13g2_tielo'}

# clock pins of the sequential cells
SEQUENTIAL = (
    (r'sg13g2_s?df\w+_\d', ('CLK',)),
    (r'sg13g2_dlh\w+_\d', ('GATE',)),
    (r'sg13g2_dll\w+_\d', ('GATE_N',)),
    (r'sg13g2_s?lgcp_\d', ('CLK',)),
    (r'RM_IHPSG13_1P_\w+', ('A_CLK', 'A_BIST_CLK')),
)
# clock pins that may be tied off
UNUSED_CLOCKS = {'A_BIST_CLK'}
COMBINATIONAL = (r'sg13g2_(inv|buf|and[234]|or[234]|nand[234]b?|nor[234]b?|xor2|xnor2|mux[24]|a21oi?'
                 r'|a22oi|a221oi|o21ai|dlygate4sd[123]|ebufn|einvn)_\d+|sg13g2_tiehi|sg13g2_tielo')
# library cells of the clock wrappers, and the data pins of the gate
CLOCK_CELLS = r'sg13g2_(inv|or2)_\d+|sg13g2_slgcp_1'
ENABLE_PINS = {'GATE', 'SCE'}

TOKEN = re.compile(r"\\\S+|[A-Za-z_][\w$]*|\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+|\S")
# a library cell placed by name in a wtn_clk_* wrapper keeps the wrapper's file as its source
WRAPPED = re.compile(r'\(\* hdlname = "[^"]+" \*\)\s*\(\* src = "(?:[^"]*/)?wtn_clk_\w+\.sv:[^"]*" \*\)\s*'
                     r'\w+ \\?(\S+)')


def clock_pins(kind):
    for pattern, pins in SEQUENTIAL:
        if re.fullmatch(pattern, kind):
            return pins
    return ()


def bits(name, msb, lsb):
    step = -1 if msb >= lsb else 1
    return [(name, i) for i in range(msb, lsb + step, step)]


def bit_name(bit):
    return bit[0] if bit[1] is None else f'{bit[0]}[{bit[1]}]'


class Netlist:
    """Ports, wires, cells and assign statements of a flat Yosys netlist. A bit is (wire, index),
    (wire, None) for a scalar and (None, value) for a constant."""

    def __init__(self, text):
        text = re.sub(r'\(\*.*?\*\)|/\*.*?\*/|//[^\n]*', ' ', text, flags=re.S)
        self.tokens = TOKEN.findall(text)
        self.position = 0
        self.ranges = {}
        self.directions = {}
        self.cells = []
        self.aliases = []
        self.unparsed = []
        self.modules = 0
        while self.position < len(self.tokens):
            start = self.position
            try:
                self.statement()
            except (ValueError, IndexError) as error:
                self.unparsed.append(f"{' '.join(self.tokens[start:start + 6])} ... ({error})")
                self.position = start + 1
                while self.position < len(self.tokens) and self.tokens[self.position - 1] != ';':
                    self.position += 1

    def next(self):
        token = self.tokens[self.position]
        self.position += 1
        return token

    def peek(self):
        return self.tokens[self.position]

    def expect(self, token):
        found = self.next()
        if found != token:
            raise ValueError(f'expected {token!r}, found {found!r}')

    def name(self):
        token = self.next()
        if token.startswith('\\'):
            return token[1:]
        if not re.fullmatch(r'[A-Za-z_][\w$]*', token):
            raise ValueError(f'unexpected {token!r}')
        return token

    def number(self):
        token = self.next()
        if not token.isdigit():
            raise ValueError(f'unexpected {token!r}')
        return int(token)

    def statement(self):
        keyword = self.peek()
        if keyword == 'module':
            self.modules += 1
            while self.next() != ';':
                pass
        elif keyword == 'endmodule':
            self.next()
        elif keyword in ('input', 'output', 'inout', 'wire'):
            self.next()
            width = None
            if self.peek() == '[':
                self.next()
                msb = self.number()
                self.expect(':')
                width = (msb, self.number())
                self.expect(']')
            while True:
                name = self.name()
                if width:
                    self.ranges[name] = width
                if keyword != 'wire':
                    self.directions[name] = keyword
                if self.next() == ';':
                    break
        elif keyword == 'assign':
            self.next()
            left = self.expression()
            self.expect('=')
            right = self.expression()
            self.expect(';')
            if len(left) != len(right):
                raise ValueError('assign of unequal widths')
            self.aliases.extend(zip(left, right))
        else:
            kind = self.name()
            name = self.name()
            self.expect('(')
            pins = {}
            while self.peek() != ')':
                self.expect('.')
                pin = self.name()
                self.expect('(')
                pins[pin] = self.expression() if self.peek() != ')' else []
                self.expect(')')
                if self.peek() == ',':
                    self.next()
            self.expect(')')
            self.expect(';')
            self.cells.append((kind, name, pins))

    def expression(self):
        if self.peek() == '{':
            self.next()
            found = self.expression()
            while self.peek() == ',':
                self.next()
                found += self.expression()
            self.expect('}')
            return found
        if "'" in self.peek():
            size, value = self.next().split("'")
            return [(None, value)] * int(size or 32)
        name = self.name()
        if self.peek() == '[':
            self.next()
            msb = lsb = self.number()
            if self.peek() == ':':
                self.next()
                lsb = self.number()
            self.expect(']')
            return bits(name, msb, lsb)
        return self.port_bits(name)

    def port_bits(self, name):
        return bits(name, *self.ranges[name]) if name in self.ranges else [(name, None)]


def main():
    default = Path(os.environ.get('BUILD', 'build')) / 'syn/results/ihp-sg13g2/wtn/base/1_2_yosys.v'
    path = Path(sys.argv[1]) if len(sys.argv) > 1 else default
    if not path.is_file():
        print(f'check clocks: no netlist {path}')
        return 1
    text = path.read_text(errors='replace')
    netlist = Netlist(text)
    wrapped = {match.group(1) for match in WRAPPED.finditer(text)}

    # faults by reason, each with the pins it concerns
    faults = defaultdict(list)
    for statement in netlist.unparsed:
        faults['unparsed statement'].append(statement)
    if netlist.modules != 1:
        faults['not one flat module'].append(f'{netlist.modules} modules')
    for port in CLOCK_PORTS:
        if netlist.directions.get(port) != 'input':
            faults['no clock input'].append(port)

    # nets joined by assign statements
    parent = {}

    def net(bit):
        parent.setdefault(bit, bit)
        while parent[bit] != bit:
            parent[bit] = parent[parent[bit]]
            bit = parent[bit]
        return bit

    for left, right in netlist.aliases:
        parent[net(left)] = net(right)

    # drivers and loads of every net
    drivers = defaultdict(list)
    loads = defaultdict(list)
    outputs = {}
    for name, direction in netlist.directions.items():
        if direction == 'input':
            for bit in netlist.port_bits(name):
                drivers[net(bit)].append(('port', name, bit_name(bit)))
    flops = 0
    for kind, name, pins in netlist.cells:
        if not clock_pins(kind) and not re.fullmatch(COMBINATIONAL, kind):
            faults[f'unknown cell type {kind}'].append(name)
            continue
        if re.match(r'sg13g2_(s?df|dl[hl])', kind):
            flops += 1
        for pin, connected in pins.items():
            for bit in connected:
                if bit[0] is None:
                    continue
                if pin in OUTPUT_PINS:
                    drivers[net(bit)].append((kind, name, pin))
                    outputs[f'{name}.{pin}'] = bit
                else:
                    loads[net(bit)].append((kind, name, pin))

    intruders = set()

    def source(bit, where, unused=False):
        # the clock input or wrapped cell output that drives a clock, 'tied' or None after a fault
        found = [(None, None, None)] if bit[0] is None else drivers.get(net(bit), [])
        if len(found) != 1:
            faults[f'{len(found)} drivers'].append(where)
            return None
        kind, name, pin = found[0]
        if kind is None or kind in TIE_CELLS:
            if unused:
                return 'tied'
            faults['tied off'].append(where)
            return None
        if kind == 'port':
            if name in CLOCK_PORTS:
                return name
            faults[f'driven by the input {pin}, which is no clock'].append(where)
            return None
        if name in wrapped:
            return f'{name}.{pin}'
        faults[f'driven by {kind} {name}.{pin}, which is no wrapped clock cell'].append(where)
        intruders.add(name)
        return None

    # clock pins, clock outputs and the clock inputs of the wrapped cells
    clock_count = defaultdict(int)
    cell_count = defaultdict(int)
    port_count = defaultdict(int)
    for kind, name, pins in netlist.cells:
        for pin in clock_pins(kind):
            if len(pins.get(pin, [])) != 1:
                faults[f'no single {pin} connection'].append(name)
                continue
            driver = source(pins[pin][0], f'{name}.{pin}', pin in UNUSED_CLOCKS)
            if driver:
                clock_count[driver] += 1
        if name not in wrapped:
            continue
        if not re.fullmatch(CLOCK_CELLS, kind):
            faults[f'{kind} in a clock wrapper'].append(name)
            continue
        for pin, connected in pins.items():
            if pin in OUTPUT_PINS or pin in ENABLE_PINS or pin in clock_pins(kind):
                continue
            for bit in connected:
                driver = source(bit, f'{name}.{pin}')
                if driver:
                    cell_count[driver] += 1
    for port in CLOCK_OUTPUTS:
        if netlist.directions.get(port) != 'output':
            faults['no clock output'].append(port)
            continue
        for bit in netlist.port_bits(port):
            driver = source(bit, f'output {bit_name(bit)}')
            if driver:
                port_count[driver] += 1

    # a clock net reaches clock pins and wrapped clock cells only
    wrapped_outputs = {driver for driver in outputs if driver.rsplit('.', 1)[0] in wrapped}
    clock_nets = sorted((set(clock_count) | set(cell_count) | wrapped_outputs) - {'tied'})
    for driver in clock_nets:
        bit = (driver, None) if driver in CLOCK_PORTS else outputs[driver]
        for kind, name, pin in loads[net(bit)]:
            if name not in wrapped | intruders and pin not in clock_pins(kind):
                faults[f'reached by the clock {driver}'].append(f'{name}.{pin}')
    if flops == 0:
        faults['no flop or latch'].append(str(path))

    for driver in clock_nets + ['tied']:
        counts = (clock_count[driver], cell_count[driver], port_count[driver])
        if driver != 'tied' or any(counts):
            print(f'{driver:42} {counts[0]:5} clock pins {counts[1]:2} clock cell inputs {counts[2]:2} outputs')
    for reason, pins in sorted(faults.items(), key=lambda item: -len(item[1])):
        print(f'fault: {reason}: {len(pins)}, first {pins[0]}')
    total = sum(len(pins) for pins in faults.values())
    clock_pins_total = sum(clock_count[driver] for driver in clock_nets)
    print(f'check clocks: {len(clock_nets)} clock nets, {clock_pins_total} clock pins, {total} faults')
    return 1 if total else 0


if __name__ == '__main__':
    sys.exit(main())
