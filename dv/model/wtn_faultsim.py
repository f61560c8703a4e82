import argparse
import json
import os
import re
import sys
import time
from collections import Counter
from pathlib import Path

import numba
import numpy as np

import cut_kyupy
import gen_case
import wtn_model as wm
import wtn_sim4

ROOT = Path(__file__).resolve().parents[2]
SESSION_CASE = ROOT / 'dv' / 'tests' / 'cases' / 'keyon_32.json'
TP_SETS = ROOT / 'dv' / 'cut' / 'cut_tp_sets.json'

OP_AND, OP_NAND, OP_OR, OP_NOR, OP_XOR, OP_XNOR, OP_NOT, OP_BUF, OP_MUX = range(9)
OPS = {'AND2': OP_AND, 'NAND2': OP_NAND, 'OR2': OP_OR, 'NOR2': OP_NOR, 'XOR2': OP_XOR,
       'XNOR2': OP_XNOR, 'INV1': OP_NOT, 'BUF1': OP_BUF, 'MUX21': OP_MUX}

# tied outputs, such as dom_tp_obs of a netlist without test points
CONSTANTS = ('__const0__', '__const1__')

# input values of the capture netlist during an LBIST capture
PORTS_HIGH = ('dom_iso_en', 'dom_mem_bypass', 'dom_hold_en')

STUCK_AT = 0
TRANSITION = 1
MODEL_NAMES = {STUCK_AT: 'stuck-at', TRANSITION: 'transition'}
LOS_NAME = 'launch-on-shift transition'

# coverage targets of the specification, in percent, and the session length they hold at
TARGETS = {STUCK_AT: 95.0, TRANSITION: 85.0}
TARGET_PATTERNS = 8192

WORD = 64
ALL_ONES = np.uint64(0xFFFFFFFFFFFFFFFF)


def _source(line):
    node = line.driver
    while node.kind == '__fork__':
        line = node.ins[0]
        node = line.driver
    if line.driver_pin != 0:
        raise ValueError(f'{node.name} drives from output pin {line.driver_pin}')
    return node


def _region(name):
    match = re.match(r'u_top\.g_cell_reg\[(\d+)\]', name)
    if match:
        return f'cell {int(match.group(1)):2d}'
    match = re.match(r'u_top\.u_(\w+?)\.', name)
    return match.group(1) if match else 'other'


class Graph:
    """Combinational graph between the scan cells of the capture netlist, one net per driving cell."""

    def __init__(self, netlist=cut_kyupy.NETLIST, unobserved='chains'):
        circuit, cell_flops = cut_kyupy.load_circuit(netlist)
        self.circuit = circuit
        scan_index = {name: index for index, name in enumerate(cell_flops)}

        inputs = [node for node in circuit.io_nodes if node.kind == 'input']
        outputs = [node for node in circuit.io_nodes if node.kind == 'output']
        self.flop_nodes = [node for node in circuit.nodes if node.kind == 'DFF']

        # kyupy's topological order changes from run to run, so the gates are sorted by level and
        # name to keep the fault list, and the samples drawn from it, the same for a seed
        depth = {}
        for node in circuit.topological_order():
            if node.kind in OPS:
                depth[node] = 1 + max(depth.get(_source(line), 0) for line in node.ins)
            elif node.kind not in ('__fork__', 'input', 'output', 'DFF') + CONSTANTS:
                raise ValueError(f'no model for cell {node.name} of kind {node.kind}')
        self.gate_nodes = sorted(depth, key=lambda node: (depth[node], node.name))
        if len({node.name for node in self.gate_nodes}) != len(self.gate_nodes):
            raise ValueError('gate names are not unique')

        # nets: 0 is a constant zero for unused gate pins, then inputs, flops and gates
        self.net_of = {}
        self.net_names = ['zero']
        self.net_driver = [None]
        for node in inputs + self.flop_nodes + self.gate_nodes:
            self.net_of[node] = len(self.net_names)
            self.net_names.append(node.outs[0].reader.name if node.outs and node.outs[0] else node.name)
            self.net_driver.append(node)
        nets = len(self.net_names)
        self.input_nets = {node.name: self.net_of[node] for node in inputs}
        self.first_flop_net = 1 + len(inputs)
        self.first_gate_net = self.first_flop_net + len(self.flop_nodes)

        gates = len(self.gate_nodes)
        self.gate_op = np.array([OPS[node.kind] for node in self.gate_nodes], dtype=np.int64)
        self.gate_in = np.zeros((gates, 3), dtype=np.int64)
        self.gate_out = np.array([self.net_of[node] for node in self.gate_nodes], dtype=np.int64)
        net_level = np.zeros(nets, dtype=np.int64)
        self.gate_level = np.zeros(gates, dtype=np.int64)
        for index, node in enumerate(self.gate_nodes):
            for pin, line in enumerate(node.ins):
                self.gate_in[index, pin] = self.net_of[_source(line)]
            level = 1 + net_level[self.gate_in[index, :len(node.ins)]].max()
            self.gate_level[index] = level
            net_level[self.gate_out[index]] = level
        self.levels = int(self.gate_level.max()) + 1

        flops = len(self.flop_nodes)
        self.flop_d = np.array([self.net_of[_source(node.ins[0])] for node in self.flop_nodes], dtype=np.int64)
        self.flop_q = np.array([self.net_of[node] for node in self.flop_nodes], dtype=np.int64)
        self.flop_scan = np.array([scan_index.get(node.name, -1) for node in self.flop_nodes], dtype=np.int64)
        if sorted(self.flop_scan[self.flop_scan >= 0].tolist()) != list(range(cut_kyupy.SCAN_CELLS)):
            raise ValueError('scan cells do not map one to one onto flops')

        # a session masks the whole of every chain with uncontrolled capture cells in the MISR
        chains = np.where(self.flop_scan >= 0, self.flop_scan // cut_kyupy.CHAIN_LENGTH, -1)
        if unobserved == 'chains':
            hidden = np.isin(chains, cut_kyupy.X_CHAINS)
        elif unobserved == 'cells':
            cells = [chain * cut_kyupy.CHAIN_LENGTH + cell for chain, cell in cut_kyupy.X_CELLS]
            hidden = np.isin(self.flop_scan, cells)
        else:
            raise ValueError(f'unobserved {unobserved}')
        self.flop_observed = ((self.flop_scan >= 0) & ~hidden).astype(np.uint8)
        self.cell_flop = np.zeros(cut_kyupy.SCAN_CELLS, dtype=np.int64)
        self.cell_flop[self.flop_scan[self.flop_scan >= 0]] = np.nonzero(self.flop_scan >= 0)[0]

        # readers of every net: gates as 0..gates-1, flop data pins as gates+flop
        readers = [[] for _ in range(nets)]
        self.port_readers = np.zeros(nets, dtype=np.int64)
        for index, node in enumerate(self.gate_nodes):
            for pin in range(len(node.ins)):
                readers[self.gate_in[index, pin]].append((index, pin))
        for index in range(flops):
            readers[self.flop_d[index]].append((gates + index, 0))
        self.output_nets = {}
        for node in outputs:
            source = _source(node.ins[0])
            if source.kind in CONSTANTS:
                continue
            if source not in self.net_of:
                raise ValueError(f'output {node.name} is driven by {source.name} of kind {source.kind}')
            self.output_nets[node.name] = self.net_of[source]
            self.port_readers[self.net_of[source]] += 1
        self.readers = readers
        self.fan_start, self.fan_reader, self.fan_pin = self._fan_out([])

        # control-point enables and observation-point nets, empty on a netlist without them
        count = cut_kyupy.TP_COUNT
        self.tp_en_nets = np.array([self.input_nets[f'dom_tp_en[{k}]'] for k in range(count)
                                    if f'dom_tp_en[{k}]' in self.input_nets], dtype=np.int64)
        self.tp_obs_nets = np.array([self.output_nets[f'dom_tp_obs[{k}]'] for k in range(count)
                                     if f'dom_tp_obs[{k}]' in self.output_nets], dtype=np.int64)
        if len(self.tp_en_nets) not in (0, count) or len(self.tp_obs_nets) not in (0, count):
            raise ValueError('the netlist has part of the test-point ports')
        self._observer_fan = None

        self.net_region = self._regions()

    def _fan_out(self, observers):
        """Reader lists as arrays: gates, then flop data pins as gates+flop, then one pseudo flop
        per observer net as gates+flops+index."""
        gates = len(self.gate_nodes)
        flops = len(self.flop_nodes)
        extra = [[] for _ in self.readers]
        for index, net in enumerate(observers):
            extra[net].append((gates + flops + index, 0))
        entries = [own + more for own, more in zip(self.readers, extra)]
        start = np.zeros(len(entries) + 1, dtype=np.int64)
        start[1:] = np.cumsum([len(entry) for entry in entries])
        flat = [pair for entry in entries for pair in entry]
        return (start, np.array([reader for reader, _ in flat], dtype=np.int64),
                np.array([pin for _, pin in flat], dtype=np.int64))

    def observer_fan_out(self):
        """Reader arrays with the observation-point nets as observed pseudo flops."""
        if len(self.tp_obs_nets) == 0:
            raise ValueError('the netlist has no observation points')
        if self._observer_fan is None:
            self._observer_fan = self._fan_out(list(self.tp_obs_nets))
        return self._observer_fan

    def _regions(self):
        # a gate belongs to the region of the first flop that it feeds
        regions = [''] * len(self.net_names)
        for index, node in enumerate(self.flop_nodes):
            regions[self.flop_q[index]] = _region(node.name)
        gates = len(self.gate_nodes)
        for index in range(gates - 1, -1, -1):
            net = self.gate_out[index]
            entry = self.readers[net]
            if not entry:
                regions[net] = 'output'
                continue
            reader = entry[0][0]
            regions[net] = (_region(self.flop_nodes[reader - gates].name) if reader >= gates
                            else regions[self.gate_out[reader]])
        return regions

    def observed_in_groups(self, group_mask):
        """Observed flops that take a capture pulse with the given group mask."""
        groups = np.where(self.flop_scan >= 0, self.flop_scan // cut_kyupy.GROUP_CELLS, -1)
        pulsed = np.array([not (group_mask >> group) & 1 if group >= 0 else False for group in groups])
        return (self.flop_observed & pulsed).astype(np.uint8)

    def unscanned_reach(self):
        """Scan cell data pins in the fan-out cone of the unscanned flops."""
        gates = len(self.gate_nodes)
        seen = np.zeros(len(self.net_names), dtype=bool)
        pending = list(self.flop_q[self.flop_scan < 0])
        reached = set()
        while pending:
            net = pending.pop()
            if seen[net]:
                continue
            seen[net] = True
            for reader, _ in self.readers[net]:
                if reader < gates:
                    pending.append(self.gate_out[reader])
                elif self.flop_scan[reader - gates] >= 0:
                    reached.add(reader - gates)
        return sorted(reached)

    def excluded_faults(self):
        """Faults on the input ports, which hold constant values in the capture netlist."""
        count = 0
        for net in range(1, self.first_flop_net):
            entry = self.readers[net]
            count += len(entry) + 1 if len(entry) + self.port_readers[net] > 1 else 1
        return 2 * count

    def faults(self):
        """Fault sites (net, reader, pin): stems with reader -1, then fan-out branches."""
        sites = [(net, -1, -1) for net in range(self.first_flop_net, len(self.net_names))]
        for net in range(self.first_flop_net, len(self.net_names)):
            entry = self.readers[net]
            if len(entry) + self.port_readers[net] > 1:
                sites.extend((net, reader, pin) for reader, pin in entry)
        sites = np.array(sites, dtype=np.int64)
        return np.repeat(sites, 2, axis=0), np.tile(np.array([0, 1], dtype=np.int64), len(sites))

    def site_line(self, net, reader, pin):
        """kyupy line index of a fault site, for the cross-check against kyupy's own injection."""
        if reader < 0:
            outs = self.net_driver[net].outs
            return outs[0].index if outs and outs[0] is not None else None
        gates = len(self.gate_nodes)
        node = self.gate_nodes[reader] if reader < gates else self.flop_nodes[reader - gates]
        return node.ins[pin].index


# fault-free simulation

@numba.njit(inline='always')
def _eval(op, a, b, s):
    if op == OP_AND:
        return a & b
    if op == OP_NAND:
        return ~(a & b)
    if op == OP_OR:
        return a | b
    if op == OP_NOR:
        return ~(a | b)
    if op == OP_XOR:
        return a ^ b
    if op == OP_XNOR:
        return ~(a ^ b)
    if op == OP_NOT:
        return ~a
    if op == OP_BUF:
        return a
    return (a & ~s) | (b & s)


@numba.njit(cache=True)
def _good_frame(gate_op, gate_in, gate_out, values):
    for word in range(values.shape[0]):
        row = values[word]
        for gate in range(gate_op.shape[0]):
            row[gate_out[gate]] = _eval(gate_op[gate], row[gate_in[gate, 0]], row[gate_in[gate, 1]],
                                        row[gate_in[gate, 2]])


def pack_patterns(states):
    """Loaded states [patterns, CHAINS, CHAIN_LENGTH] to scan cell words [words, SCAN_CELLS]."""
    patterns = states.shape[0]
    bits = states.reshape(patterns, cut_kyupy.SCAN_CELLS)
    words = -(-patterns // WORD)
    padded = np.zeros((words * WORD, cut_kyupy.SCAN_CELLS), dtype=np.uint8)
    padded[:patterns] = bits
    packed = np.packbits(padded.reshape(words, WORD, -1), axis=1, bitorder='little')
    return np.ascontiguousarray(packed.transpose(0, 2, 1)).view('<u8')[..., 0]


def unpack_words(words, patterns):
    """Words [words, signals] to bits [patterns, signals]."""
    words = np.ascontiguousarray(words)
    bits = np.unpackbits(words.view(np.uint8).reshape(words.shape[0], words.shape[1], 8), axis=2,
                         bitorder='little')
    return bits.transpose(0, 2, 1).reshape(-1, words.shape[1])[:patterns]


def pattern_bits(frame, nets, pattern):
    """Values of nets in one pattern of a frame."""
    word = frame[pattern // WORD, nets]
    return ((word >> np.uint64(pattern % WORD)) & np.uint64(1)).astype(np.uint8)


def valid_words(words, patterns):
    valid = np.full(words, ALL_ONES, dtype=np.uint64)
    if patterns % WORD:
        valid[-1] = np.uint64((1 << (patterns % WORD)) - 1)
    return valid


def enable_words(graph, tp_en, words):
    """dom_tp_en values [words, TP_COUNT] from one enable word for every pattern word or one per word."""
    enables = np.broadcast_to(np.asarray(tp_en, dtype=np.int64), (words,))
    bits = (enables[:, None] >> np.arange(cut_kyupy.TP_COUNT)) & 1
    if bits.any() and len(graph.tp_en_nets) == 0:
        raise ValueError('the netlist has no control points')
    return np.where(bits == 1, ALL_ONES, np.uint64(0)).astype(np.uint64)


def frame_values(graph, cell_words, tp_en=0):
    """Fault-free value of every net with the scan cells at cell_words and the unscanned flops at 0.
    tp_en holds dom_tp_en, one value or one per word of 64 patterns."""
    values = np.zeros((cell_words.shape[0], len(graph.net_names)), dtype=np.uint64)
    for name in PORTS_HIGH:
        values[:, graph.input_nets[name]] = ALL_ONES
    if len(graph.tp_en_nets):
        values[:, graph.tp_en_nets] = enable_words(graph, tp_en, cell_words.shape[0])
    else:
        enable_words(graph, tp_en, cell_words.shape[0])
    scan = graph.flop_scan >= 0
    values[:, graph.flop_q[scan]] = cell_words[:, graph.flop_scan[scan]]
    _good_frame(graph.gate_op, graph.gate_in, graph.gate_out, values)
    return values


class GoodMachine:
    """Launch-on-capture: values of every net in the launch frame and the capture frame, 64 patterns per word."""

    def __init__(self, graph, cell_words, patterns, tp_en=0):
        self.patterns = patterns
        self.valid = valid_words(cell_words.shape[0], patterns)
        self.frame1 = frame_values(graph, cell_words, tp_en)

        # every group pulses twice, so every flop, the unscanned ones too, takes its data pin
        self.frame2 = self.frame1.copy()
        self.frame2[:, graph.flop_q] = self.frame1[:, graph.flop_d]
        _good_frame(graph.gate_op, graph.gate_in, graph.gate_out, self.frame2)

    def captured(self, graph):
        """Scan cell values after the second pulse as [patterns, SCAN_CELLS]."""
        return unpack_words(self.frame2[:, graph.flop_d[graph.cell_flop]], self.patterns)


def launch_states(loaded, tails):
    """Scan states before the last shift edge of each load window. Every cell holds what the shift
    moves into its successor, and the last cell the bit of tails that leaves the chain at that edge."""
    first = np.empty_like(loaded)
    first[:, :, :-1] = loaded[:, :, 1:]
    first[:, :, -1] = tails
    return first


def slice_starts(streams, config):
    """Head cell of every chain before each slice: the reset state, then the previous slice's end,
    which its unload window filled from the stream."""
    heads = [wm.ResponseModel().reset_state()[:, 0]]
    for stream in streams[:-1]:
        end = stream[config.pats * config.chain_len:][::-1].T
        heads.append(end[:, 0])
    return np.array(heads, dtype=np.uint8)


class Frames:
    """Launch and capture frames of some words of a machine."""

    def __init__(self, frame1, frame2, valid):
        self.frame1, self.frame2, self.valid = frame1, frame2, valid


class ShiftLaunchMachine:
    """Launch-on-shift: values of every net under V1, the scan state before the last shift edge of a
    load window, and under V2, the loaded pattern after it, 64 patterns per word."""

    CHUNK = 1024

    def __init__(self, graph, loaded, starts, pats, group_mask, tp_en=0):
        patterns = loaded.shape[0]
        self.patterns = patterns
        self.group_mask = group_mask
        self.frame2 = frame_values(graph, pack_patterns(loaded), tp_en)
        self.valid = valid_words(self.frame2.shape[0], patterns)

        # cell 0 of a response leaves its chain at the launch of the next pattern
        heads = self.captured(graph, loaded, np.arange(cut_kyupy.CHAINS) * cut_kyupy.CHAIN_LENGTH)
        tails = np.empty_like(heads)
        tails[1:] = heads[:-1]
        tails[::pats] = starts
        if tails.max() > 1:
            raise ValueError('an unknown value leaves a chain at a launch')
        words = [pack_patterns(launch_states(loaded[start:start + self.CHUNK], tails[start:start + self.CHUNK]))
                 for start in range(0, patterns, self.CHUNK)]
        self.frame1 = frame_values(graph, np.concatenate(words), tp_en)

    def captured(self, graph, loaded, cells=None, patterns=None):
        """Scan cell values one edge after the launch as [patterns, cells]. Masked groups take no
        pulse and keep the loaded pattern."""
        cells = np.arange(cut_kyupy.SCAN_CELLS) if cells is None else cells
        patterns = self.patterns if patterns is None else patterns
        words = -(-patterns // WORD)
        bits = unpack_words(self.frame2[:words, graph.flop_d[graph.cell_flop[cells]]], patterns)
        held = ((self.group_mask >> (cells // cut_kyupy.GROUP_CELLS)) & 1).astype(bool)
        bits[:, held] = loaded[:patterns].reshape(patterns, -1)[:, cells[held]]
        return bits

    def launch_cells(self, graph, patterns):
        """V1 of the first patterns as [patterns, CHAINS, CHAIN_LENGTH]."""
        words = -(-patterns // WORD)
        bits = unpack_words(self.frame1[:words, graph.flop_q[graph.cell_flop]], patterns)
        return bits.reshape(patterns, cut_kyupy.CHAINS, cut_kyupy.CHAIN_LENGTH)

    def pattern(self, graph, loaded, pattern):
        """V1 and the response of one pattern, each [CHAINS, CHAIN_LENGTH]."""
        shape = (cut_kyupy.CHAINS, cut_kyupy.CHAIN_LENGTH)
        first = pattern_bits(self.frame1, graph.flop_q[graph.cell_flop], pattern).reshape(shape)
        response = pattern_bits(self.frame2, graph.flop_d[graph.cell_flop], pattern)
        held = ((self.group_mask >> (np.arange(cut_kyupy.SCAN_CELLS) // cut_kyupy.GROUP_CELLS)) & 1).astype(bool)
        response[held] = loaded[pattern].reshape(-1)[held]
        return first, response.reshape(shape)


# fault simulation

@numba.njit(inline='always')
def _lowest_bit(value):
    index = 0
    while (value & np.uint64(1)) == 0:
        value >>= np.uint64(1)
        index += 1
    return index


@numba.njit(inline='always')
def _fan_out(net, reader, pin, gates, epoch, net_val, good, fan_start, fan_reader, fan_pin,
             gate_level, gate_mark, bucket, bucket_size, out_flop, out_diff, outs):
    for entry in range(fan_start[net], fan_start[net + 1]):
        target = fan_reader[entry]
        if target == reader and fan_pin[entry] == pin:
            continue
        if target < gates:
            if gate_mark[target] != epoch:
                gate_mark[target] = epoch
                level = gate_level[target]
                bucket[level, bucket_size[level]] = target
                bucket_size[level] += 1
        else:
            out_flop[outs] = target - gates
            out_diff[outs] = net_val[net] ^ good[net]
            outs += 1
    return outs


@numba.njit(inline='always')
def _frame(epoch, good, net, reader, pin, site_value, carry_flop, carry_diff, carries,
           gate_op, gate_in, gate_out, gate_level, fan_start, fan_reader, fan_pin, flop_q,
           net_mark, net_val, gate_mark, bucket, bucket_size, out_flop, out_diff):
    """One capture frame with the fault at (net, reader, pin) and flop output differences
    carried in from the previous frame; returns the count of differing flop data pins."""
    gates = gate_op.shape[0]
    outs = 0

    # state differences from the launch frame
    for index in range(carries):
        q = flop_q[carry_flop[index]]
        if reader < 0 and q == net:
            continue
        net_val[q] = good[q] ^ carry_diff[index]
        net_mark[q] = epoch
        outs = _fan_out(q, reader, pin, gates, epoch, net_val, good, fan_start, fan_reader, fan_pin,
                        gate_level, gate_mark, bucket, bucket_size, out_flop, out_diff, outs)

    # fault site
    if reader < 0:
        if site_value != good[net]:
            net_val[net] = site_value
            net_mark[net] = epoch
            outs = _fan_out(net, reader, pin, gates, epoch, net_val, good, fan_start, fan_reader,
                            fan_pin, gate_level, gate_mark, bucket, bucket_size, out_flop, out_diff, outs)
    elif reader < gates:
        if gate_mark[reader] != epoch:
            gate_mark[reader] = epoch
            level = gate_level[reader]
            bucket[level, bucket_size[level]] = reader
            bucket_size[level] += 1
    elif site_value != good[net]:
        out_flop[outs] = reader - gates
        out_diff[outs] = site_value ^ good[net]
        outs += 1

    # levelized event propagation
    for level in range(1, bucket.shape[0]):
        index = 0
        while index < bucket_size[level]:
            gate = bucket[level, index]
            index += 1
            output = gate_out[gate]
            if reader < 0 and output == net:
                continue
            a = gate_in[gate, 0]
            b = gate_in[gate, 1]
            s = gate_in[gate, 2]
            value_a = net_val[a] if net_mark[a] == epoch else good[a]
            value_b = net_val[b] if net_mark[b] == epoch else good[b]
            value_s = net_val[s] if net_mark[s] == epoch else good[s]
            if gate == reader:
                if pin == 0:
                    value_a = site_value
                elif pin == 1:
                    value_b = site_value
                else:
                    value_s = site_value
            value = _eval(gate_op[gate], value_a, value_b, value_s)
            if value != good[output]:
                net_val[output] = value
                net_mark[output] = epoch
                outs = _fan_out(output, reader, pin, gates, epoch, net_val, good, fan_start, fan_reader,
                                fan_pin, gate_level, gate_mark, bucket, bucket_size, out_flop, out_diff, outs)
        bucket_size[level] = 0
    return outs


@numba.njit(cache=True)
def _simulate(model, fault_net, fault_reader, fault_pin, fault_value, words, valid,
              gate_op, gate_in, gate_out, gate_level, bucket_width, fan_start, fan_reader, fan_pin,
              flop_q, flop_observed, frame1, frame2, first):
    # flop_observed also covers the pseudo flops of observation points, which carry nothing
    # into the capture frame
    nets = frame1.shape[1]
    gates = gate_op.shape[0]
    real_flops = flop_q.shape[0]
    flops = flop_observed.shape[0]
    levels = gate_level.max() + 1
    net_mark = np.zeros(nets, dtype=np.int64)
    net_val = np.zeros(nets, dtype=np.uint64)
    gate_mark = np.zeros(gates, dtype=np.int64)
    bucket = np.zeros((levels, bucket_width), dtype=np.int64)
    bucket_size = np.zeros(levels, dtype=np.int64)
    launch_flop = np.zeros(flops, dtype=np.int64)
    launch_diff = np.zeros(flops, dtype=np.uint64)
    capture_flop = np.zeros(flops, dtype=np.int64)
    capture_diff = np.zeros(flops, dtype=np.uint64)
    epoch = 0
    for fault in range(fault_net.shape[0]):
        first[fault] = -1
        net = fault_net[fault]
        reader = fault_reader[fault]
        pin = fault_pin[fault]
        stuck = ALL_ONES if fault_value[fault] else np.uint64(0)
        for word in range(words):
            launch = frame1[word]
            capture = frame2[word]
            carries = 0
            if model == STUCK_AT:
                site_value = stuck
                epoch += 1
                carries = _frame(epoch, launch, net, reader, pin, site_value, capture_flop, capture_diff, 0,
                                 gate_op, gate_in, gate_out, gate_level, fan_start, fan_reader, fan_pin,
                                 flop_q, net_mark, net_val, gate_mark, bucket, bucket_size,
                                 launch_flop, launch_diff)
                if flops > real_flops:
                    kept = 0
                    for index in range(carries):
                        if launch_flop[index] < real_flops:
                            launch_flop[kept] = launch_flop[index]
                            launch_diff[kept] = launch_diff[index]
                            kept += 1
                    carries = kept
                if carries == 0 and stuck == capture[net]:
                    continue
            else:
                # slow node: it keeps the launch-frame value where the good machine changes it
                active = ~(launch[net] ^ stuck) & (capture[net] ^ stuck) & valid[word]
                if active == 0:
                    continue
                site_value = capture[net] ^ active
            epoch += 1
            outs = _frame(epoch, capture, net, reader, pin, site_value, launch_flop, launch_diff, carries,
                          gate_op, gate_in, gate_out, gate_level, fan_start, fan_reader, fan_pin,
                          flop_q, net_mark, net_val, gate_mark, bucket, bucket_size,
                          capture_flop, capture_diff)
            detected = np.uint64(0)
            for index in range(outs):
                if flop_observed[capture_flop[index]]:
                    detected |= capture_diff[index]
            detected &= valid[word]
            if detected != 0:
                first[fault] = word * WORD + _lowest_bit(detected)
                break


def simulate(graph, machine, model, sites, values, words=None, observed=None, points=False):
    """First detecting pattern of every fault, -1 where undetected. With points the observation
    points are observed too, in the capture frame."""
    words = machine.frame1.shape[0] if words is None else words
    observed = graph.flop_observed if observed is None else observed
    fan_start, fan_reader, fan_pin = graph.fan_start, graph.fan_reader, graph.fan_pin
    if points:
        fan_start, fan_reader, fan_pin = graph.observer_fan_out()
        observed = np.concatenate([observed, np.ones(len(graph.tp_obs_nets), dtype=observed.dtype)])
    first = np.zeros(len(sites), dtype=np.int64)
    width = int(np.bincount(graph.gate_level).max())
    _simulate(model, sites[:, 0].copy(), sites[:, 1].copy(), sites[:, 2].copy(), values, words, machine.valid,
              graph.gate_op, graph.gate_in, graph.gate_out, graph.gate_level, width,
              fan_start, fan_reader, fan_pin, graph.flop_q, observed,
              machine.frame1, machine.frame2, first)
    return first


# patterns

def session_patterns(case_path=SESSION_CASE, slices=None):
    """Loaded scan states of every pattern of a key-on session, slice by slice, and each slice's
    scan-in stream."""
    case, config = gen_case.load_case(case_path)
    if config.chain_len != wm.MAX_CHAIN_LEN:
        raise ValueError('the fault simulation assumes fully reloaded chains')
    seeds = gen_case.slice_seeds(case)
    count = config.slices if slices is None else slices
    model = wm.ResponseModel()
    streams = [wm.scan_in_stream(seeds[index], (config.pats + 1) * config.chain_len) for index in range(count)]
    states = [model.loaded_states(stream, config.pats, config.chain_len) for stream in streams]
    return np.concatenate(states), config, seeds[:count], streams


# cross-checks

def check_good_machine(graph, states, two_valued, four_valued, patterns=cut_kyupy.BATCH):
    """Compares the fault-free capture with CutSim; returns (mismatching bits, X cells outside masked chains)."""
    batch = np.ascontiguousarray(states[:patterns])
    machine = GoodMachine(graph, pack_patterns(batch), patterns)
    mine = machine.captured(graph).reshape(patterns, cut_kyupy.CHAINS, cut_kyupy.CHAIN_LENGTH)
    return _compare_capture(mine, batch, two_valued, four_valued, (2, 2, 2, 2), 0)


def _compare_capture(mine, batch, two_valued, four_valued, pulses, group_mask):
    theirs = two_valued.capture(batch, pulses, group_mask, probe=0)
    mismatches = int((theirs != mine).sum())

    # probes and unscanned flops unknown
    unknown_capture = four_valued.capture(batch, pulses, group_mask, probe=None)
    masked = np.isin(np.arange(cut_kyupy.CHAINS), cut_kyupy.X_CHAINS)
    unknown = unknown_capture == cut_kyupy.X
    x_cells = int(unknown[:, ~masked].sum())
    mismatches += int(((unknown_capture != mine) & ~unknown)[:, ~masked].sum())
    return mismatches, x_cells


def load_sets(path, slices):
    """Control-point enables of each slice from the testability analysis. The observation masks
    must be clear, because the simulation observes every point in every pattern."""
    sets = json.loads(Path(path).read_text())
    enables = [int(value) for value in sets['tp_en']]
    if len(enables) < slices or len(sets['obs_mask']) < slices:
        raise ValueError(f'{path} has sets for {len(enables)} slices, the session has {slices}')
    if any(int(value) for value in sets['obs_mask'][:slices]):
        raise ValueError(f'{path} masks observation points, which the simulation does not model')
    return enables[:slices]


def check_points_machine(graph, machine, batch, enable, cut, pulses):
    """Compares a fault-free machine with test points with CutSim on one batch of patterns with
    one enable set: captured scan cells and the observation ports. Returns mismatching bits."""
    patterns = batch.shape[0]
    if pulses == (2, 2, 2, 2):
        mine = machine.captured(graph)
    else:
        mine = machine.captured(graph, batch, patterns=patterns)
    theirs, obs = cut.capture(batch, pulses, 0, probe=0, tp_en=enable, observe=True)
    words = -(-patterns // WORD)
    mine_obs = unpack_words(machine.frame2[:words, graph.tp_obs_nets], patterns)
    return int((theirs.reshape(patterns, -1) != mine.reshape(patterns, -1)).sum() + (obs != mine_obs).sum())


def check_points_unknown(batch, enable, four_valued, pulses):
    """X on the observation ports, and on the cells of unmasked chains, with the probe inputs and
    the unscanned flops unknown."""
    state, obs = four_valued.capture(batch, pulses, 0, probe=None, tp_en=enable, observe=True)
    masked = np.isin(np.arange(cut_kyupy.CHAINS), cut_kyupy.X_CHAINS)
    return int((obs == cut_kyupy.X).sum()), int((state == cut_kyupy.X)[:, ~masked].sum())


def check_shift_launch(graph, machine, loaded, two_valued, four_valued, patterns=cut_kyupy.BATCH):
    """Compares the launch-on-shift capture of the first patterns with CutSim's single pulse on the
    unmasked groups; returns (mismatching bits, X cells outside masked chains)."""
    batch = np.ascontiguousarray(loaded[:patterns])
    mine = machine.captured(graph, loaded, patterns=patterns)
    mine = mine.reshape(patterns, cut_kyupy.CHAINS, cut_kyupy.CHAIN_LENGTH)
    return _compare_capture(mine, batch, two_valued, four_valued, (1,) * cut_kyupy.GROUPS, machine.group_mask)


def shift_by_shift(two_valued, stream, state, windows, pats, group_mask):
    """Clocks the chains one shift edge at a time through consecutive windows of a slice, from the
    state at the start of the first. Each window gives (window, state before its last shift edge,
    state after it, bits shifted out [CHAIN_LENGTH, CHAINS], response)."""
    length = cut_kyupy.CHAIN_LENGTH
    steps = []
    for window in windows:
        unloaded = np.empty((length, cut_kyupy.CHAINS), dtype=np.uint8)
        for shift in range(length):
            if shift == length - 1:
                first = state.copy()
            unloaded[shift] = state[:, -1]
            state = np.concatenate([stream[window * length + shift][:, None], state[:, :-1]], axis=1)
        loaded = state.copy()
        if window < pats:
            state = two_valued.capture(loaded[None], (1,) * cut_kyupy.GROUPS, group_mask, probe=0)[0]
        steps.append((window, first, loaded, unloaded, state.copy()))
    return steps, state


def check_launch_states(graph, machine, loaded, streams, config, two_valued):
    """Clocks the first windows of the session, and the end of the first slice into the second,
    shift by shift. V2 must equal the model's loaded state, V1 and the response the machine's, and
    each window must unload the state before it tail cell first, as the model's unload does.
    Returns (patterns compared, mismatch descriptions)."""
    pats = config.pats
    runs = [(wm.ResponseModel().reset_state(), [(0, range(0, 4))])]
    if len(streams) > 1:
        # the unknown start state has left the chains by the second launch
        unknown = np.full((cut_kyupy.CHAINS, cut_kyupy.CHAIN_LENGTH), cut_kyupy.X, dtype=np.uint8)
        runs.append((unknown, [(0, range(pats - 3, pats + 1)), (1, range(0, 3))]))
    errors = []
    compared = 0
    for number, (state, parts) in enumerate(runs):
        previous = None
        for slice_index, windows in parts:
            steps, state = shift_by_shift(two_valued, streams[slice_index], state, windows, pats,
                                          machine.group_mask)
            for window, first, after, unloaded, response in steps:
                if previous is not None and not np.array_equal(unloaded, previous[:, ::-1].T):
                    errors.append(f'slice {slice_index} window {window}: the unload is not the state before it, '
                                  f'tail cell first')
                skip = window == pats or (number == 1 and previous is None)
                previous = response
                if skip:
                    continue
                compared += 1
                pattern = slice_index * pats + window
                mine_first, mine_response = machine.pattern(graph, loaded, pattern)
                for label, theirs, mine in (('V2', after, loaded[pattern]), ('V1', first, mine_first),
                                            ('response', response, mine_response)):
                    wrong = int((theirs != mine).sum())
                    if wrong:
                        errors.append(f'pattern {pattern}: {label} differs in {wrong} cells')
    return compared, errors


class KyupyInjection:
    """First detecting pattern of single faults by kyupy's own two-valued simulator, which injects
    a fault on one line of its full-circuit propagation."""

    def __init__(self, graph, patterns=cut_kyupy.BATCH):
        from kyupy.logic_sim import LogicSim
        self.graph = graph
        self.patterns = patterns
        self.cut = cut_kyupy.CutSim(patterns=self.patterns)
        self.sim = LogicSim(graph.circuit, sims=self.patterns, m=2)
        self.nbytes = self.sim.c.shape[-1]
        self.sim.s[0, :, 0, :] = 0
        for name in PORTS_HIGH:
            self.sim.s[0, self.cut.port_s_locs[name], 0, :] = 255
        self.other = np.zeros((len(self.cut.other_s_locs), self.nbytes), dtype=np.uint8)
        self.obs_locs = (self.cut._port_locs('dom_tp_obs', cut_kyupy.TP_COUNT) if self.cut.has_test_points
                         else np.zeros(0, dtype=np.int64))

    def _pack(self, states):
        if states.shape[0] != self.patterns:
            raise ValueError(f'{states.shape[0]} patterns for a simulator of {self.patterns}')
        return np.packbits(states.reshape(self.patterns, -1).T, axis=-1, bitorder='little')

    def load(self, states, first=None, observed=None, tp_en=0, points=False):
        """Fault-free frames: launch-on-capture from the loaded states, or launch-on-shift from the
        states before the launch (first) to the loaded states. tp_en holds dom_tp_en, one value or
        one per pattern, and with points the observation ports count in the capture frame."""
        if self.cut.has_test_points:
            enables = np.broadcast_to(np.asarray(tp_en, dtype=np.int64), (self.patterns,))
            bits = ((enables[None, :] >> np.arange(cut_kyupy.TP_COUNT)[:, None]) & 1).astype(np.uint8)
            self.sim.s[0, self.cut._port_locs('dom_tp_en', cut_kyupy.TP_COUNT), 0, :] = np.packbits(
                bits, axis=-1, bitorder='little')
        elif np.any(np.asarray(tp_en) != 0) or points:
            raise ValueError('the netlist has no test points')
        self.points = points
        self.cells = self._pack(states)
        observed = self.graph.flop_observed if observed is None else observed
        self.observed = np.zeros(cut_kyupy.SCAN_CELLS, dtype=bool)
        self.observed[self.graph.flop_scan[observed == 1]] = True
        self.shift_launch = first is not None
        if self.shift_launch:
            self._frame(self._pack(first), self.other)
            self.launched = (self.cells, self.other)
        else:
            self.launched = self._frame(self.cells, self.other)[:2]
        self.launch_c = self.sim.c.copy()
        self.good, _, self.good_obs = self._frame(*self.launched)
        self.capture_c = self.sim.c.copy()

    def _frame(self, cells, other, **fault):
        """Captured scan cells and unscanned flops, and the observation ports before the pulse."""
        sim = self.sim
        sim.s[0, self.cut.cell_s_locs, 0] = cells
        sim.s[0, self.cut.other_s_locs, 0] = other
        sim.s_to_c()
        sim.c_prop(**fault)
        sim.c_to_s()
        return (sim.s[1, self.cut.cell_s_locs, 0].copy(), sim.s[1, self.cut.other_s_locs, 0].copy(),
                sim.s[1, self.obs_locs, 0].copy())

    def first_detection(self, model, site, value):
        line = self.graph.site_line(*site)
        if model == STUCK_AT:
            if self.shift_launch:
                raise ValueError('no stuck-at model under launch-on-shift')
            fault = dict(fault_line=line, fault_mask=np.full(self.nbytes, 255, dtype=np.uint8),
                         fault_model=int(value))
            bad, _, bad_obs = self._frame(*self._frame(self.cells, self.other, **fault)[:2], **fault)
        else:
            location = self.sim.c_locs[line]
            stuck = np.uint8(255 if value else 0)
            active = ~(self.launch_c[location, 0] ^ stuck) & (self.capture_c[location, 0] ^ stuck)
            bad, _, bad_obs = self._frame(*self.launched, fault_line=line, fault_mask=active, fault_model=2)
        differences = (self.good ^ bad)[self.observed]
        if self.points:
            differences = np.concatenate([differences, self.good_obs ^ bad_obs])
        diff = np.unpackbits(differences, axis=-1, bitorder='little')
        hits = np.nonzero(diff[:, :self.patterns].any(axis=0))[0]
        return int(hits[0]) if len(hits) else -1


def check_injection(graph, machine, reference, models, sites, values, count, rng, words=None, observed=None,
                    points=False):
    """Runs a fault sample through kyupy and through this simulator on one batch. Half of the
    sample is drawn from the faults that this simulator leaves undetected in the batch."""
    # flop outputs without readers have no line in kyupy and cannot be detected
    has_line = np.array([graph.site_line(*site) is not None for site in sites])
    disagreements = []
    detected = 0
    checked = 0
    for model in models:
        everything = simulate(graph, machine, model, sites, values, words, observed, points)
        missed = np.nonzero((everything < 0) & has_line)[0]
        pick = np.concatenate([rng.choice(np.nonzero(has_line)[0], size=count - count // 2, replace=False),
                               rng.choice(missed, size=min(count // 2, len(missed)), replace=False)])
        for fault in pick:
            theirs = reference.first_detection(model, tuple(sites[fault]), values[fault])
            checked += 1
            detected += theirs >= 0
            if theirs != everything[fault]:
                disagreements.append((MODEL_NAMES[model], describe(graph, sites[fault], values[fault]),
                                      int(everything[fault]), theirs))
    return disagreements, detected, checked


# reporting

def describe(graph, site, value):
    net, reader, pin = (int(item) for item in site)
    name = graph.net_names[net]
    if reader < 0:
        return f'{name} stem /{value}'
    gates = len(graph.gate_nodes)
    node = graph.gate_nodes[reader] if reader < gates else graph.flop_nodes[reader - gates]
    return f'{name} -> {node.name} pin {pin} /{value}'


def coverage(first, patterns):
    return 100.0 * np.count_nonzero((first >= 0) & (first < patterns)) / len(first)


def _interval(hits, total, z=1.96):
    # Wilson score interval
    share = hits / total
    centre = (share + z * z / (2 * total)) / (1 + z * z / total)
    half = z * np.sqrt(share * (1 - share) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return 100 * (centre - half), 100 * (centre + half)


def summarize(graph, name, first, sites, values, patterns, seconds, sample):
    """Prints the figures of one fault model; returns its report entry and the coverage that a
    target is judged on, the low end of the confidence interval for a sample."""
    undetected = first < 0
    figure = coverage(first, patterns)
    steps = sorted({count for count in (256, 1024, 4096) if count < patterns} | {patterns})
    curve = ', '.join(f'{count}: {coverage(first, count):.2f}%' for count in steps)
    print(f'{name}: {np.count_nonzero(~undetected)} of {len(first)} detected, {figure:.2f}% '
          f'({curve}) in {seconds:.0f} s')
    bound = figure
    if sample:
        bound, high = _interval(np.count_nonzero(~undetected), len(first))
        print(f'  95% confidence interval {bound:.2f}% to {high:.2f}%')
    on_stems = sites[:, 1] < 0
    print(f'  stems {coverage(first[on_stems], patterns):.2f}%, '
          f'fan-out branches {coverage(first[~on_stems], patterns):.2f}%')
    regions = Counter(graph.net_region[net] for net in sites[undetected, 0])
    totals = Counter(graph.net_region[net] for net in sites[:, 0])
    print('  undetected by region: ' + ', '.join(f'{region.strip()} {regions[region]}/{totals[region]}'
                                                 for region in sorted(regions)))
    entry = {
        'coverage': figure,
        'stem_coverage': coverage(first[on_stems], patterns),
        'detected': int(np.count_nonzero(~undetected)),
        'curve': {str(count): coverage(first, count) for count in steps},
        'undetected_by_region': dict(regions),
        'undetected': [describe(graph, sites[index], values[index]) for index in np.nonzero(undetected)[0]],
    }
    return entry, bound


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--case', default=str(SESSION_CASE))
    parser.add_argument('--slices', type=int, default=None)
    parser.add_argument('--sample', type=int, default=0, help='random fault sample size, 0 for every fault')
    parser.add_argument('--unobserved', choices=('chains', 'cells'), default='chains',
                        help='mask the whole X chains, as a session does, or only their uncontrolled cells')
    parser.add_argument('--check-faults', type=int, default=100, help='kyupy injection sample per model')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--report', default=str(Path(os.environ.get('BUILD', 'build')) / 'faultcov' / 'faultcov.json'))
    parser.add_argument('--sets', default=str(TP_SETS), help='control-point enable set of each slice')
    args = parser.parse_args()
    start = time.time()
    passed = 0
    failed = 0

    def check(ok, text):
        nonlocal passed, failed
        passed += bool(ok)
        failed += not ok
        print(f'{"PASS" if ok else "FAIL"}: {text}')

    graph = Graph(unobserved=args.unobserved)
    sites, values = graph.faults()
    stems = int(np.count_nonzero(sites[:, 1] < 0))
    print(f'netlist: {len(graph.gate_nodes)} gates, {len(graph.flop_nodes)} flops, '
          f'{int(graph.flop_observed.sum())} observed, {graph.levels - 1} levels')
    hidden = 'every cell' if args.unobserved == 'chains' else 'the uncontrolled cells'
    print(f'unobserved: {hidden} of chains {", ".join(map(str, cut_kyupy.X_CHAINS))} and the unscanned flops')
    print(f'faults per model: {len(sites)} ({stems} on stems, {len(sites) - stems} on fan-out branches), '
          f'uncollapsed, {graph.excluded_faults()} on input ports excluded')
    if args.sample:
        rng = np.random.default_rng(args.seed)
        pick = np.sort(rng.choice(len(sites), size=args.sample, replace=False))
        sites, values = sites[pick], values[pick]
        print(f'random sample of {args.sample} faults, seed {args.seed}')

    states, config, seeds, streams = session_patterns(args.case, args.slices)
    patterns = states.shape[0]
    print(f'patterns: {patterns} ({patterns // config.pats} slices of {config.pats}, chain length '
          f'{config.chain_len}, capture pulses {config.capture.pulses})')
    capture = config.capture
    if tuple(capture.pulses) != (2, 2, 2, 2) or capture.group_mask or capture.stagger:
        raise ValueError('the launch-on-capture frames need two pulses on every group, together')

    two_valued = cut_kyupy.CutSim(patterns=cut_kyupy.BATCH)
    four_valued = wtn_sim4.fast_cut(cut_kyupy.BATCH)
    mismatches, x_cells = check_good_machine(graph, states, two_valued, four_valued)
    check(mismatches == 0, f'fault-free capture of {cut_kyupy.BATCH} patterns equals CutSim '
          f'({mismatches} bits differ)')
    check(x_cells == 0, f'no X in unmasked chains with probes and unscanned flops unknown ({x_cells} cells)')

    reference = None
    if args.check_faults:
        batch = np.ascontiguousarray(states[:cut_kyupy.BATCH])
        reference = KyupyInjection(graph)
        reference.load(batch)
        disagreements, detected, checked = check_injection(
            graph, GoodMachine(graph, pack_patterns(batch), cut_kyupy.BATCH), reference, (STUCK_AT, TRANSITION),
            sites, values, args.check_faults, np.random.default_rng(args.seed))
        for entry in disagreements[:10]:
            print('  disagreement:', entry)
        check(not disagreements, f'first detecting pattern of {checked} sampled faults equals kyupy line '
              f'injection over {cut_kyupy.BATCH} patterns ({detected} detected, {len(disagreements)} differ)')

    machine = GoodMachine(graph, pack_patterns(states), patterns)
    print(f'fault-free simulation done at {time.time() - start:.0f} s')

    report = {'patterns': patterns, 'faults': int(len(sites)), 'sample': args.sample, 'seeds': seeds,
              'unobserved': args.unobserved,
              'models': {}}
    print('without test points: dom_tp_en held at 0, dom_tp_obs not observed')
    for model in (STUCK_AT, TRANSITION):
        began = time.time()
        first = simulate(graph, machine, model, sites, values)
        name = MODEL_NAMES[model]
        report['models'][name], bound = summarize(graph, name, first, sites, values, patterns,
                                                  time.time() - began, args.sample)

        # the target holds for the full session, and for a sample at the low end of its interval
        figure = report['models'][name]['coverage']
        check(bound >= TARGETS[model] and patterns >= TARGET_PATTERNS,
              f'{name} coverage {figure:.2f}% at {patterns} patterns, specification {TARGETS[model]:.0f}% '
              f'at {TARGET_PATTERNS}')
    del machine

    # launch-on-shift over the same patterns, with no target of its own
    mask = capture.group_mask
    observed = graph.observed_in_groups(mask)
    assumptions = [
        'V1 is the scan state before the last shift edge of each load window, V2 the loaded pattern after '
        'it. dom_se falls at that edge and every unmasked group takes one capture pulse one period later.',
        f'The fault list is the one above, {len(sites)} faults on the functional nets of the capture '
        'netlist. The scan-path multiplexers and the scan-enable tree are not in that netlist and are '
        'not counted.',
        'dom_se only selects the data of the flops in the core under test, so the functional nets '
        'under V1 take the capture netlist values.',
        'dom_se is assumed to reach every flop within the launch period.',
        'The unscanned flops are 0 in both frames.',
    ]
    print(f'{LOS_NAME}, group mask {mask:#x}:')
    for line in assumptions:
        print(f'  {line}')
    unscanned = int(np.count_nonzero(graph.flop_scan < 0))
    reach = graph.unscanned_reach()
    check(not reach, f'the {unscanned} unscanned flops reach no scan cell ({len(reach)} reached)')

    los = ShiftLaunchMachine(graph, states, slice_starts(streams, config), config.pats, mask)
    compared, errors = check_launch_states(graph, los, states, streams, config, two_valued)
    for entry in errors[:10]:
        print('  difference:', entry)
    check(not errors, f'{compared} patterns clocked shift by shift: V2 equals the model\'s loaded state, V1 and '
          f'the response the launch-on-shift frames, unloads tail cell first ({len(errors)} differences)')
    mismatches, x_cells = check_shift_launch(graph, los, states, two_valued, four_valued)
    check(mismatches == 0, f'launch-on-shift capture of {cut_kyupy.BATCH} patterns equals CutSim with one '
          f'pulse on the unmasked groups ({mismatches} bits differ)')
    check(x_cells == 0, f'no X in unmasked chains after the launch-on-shift capture with probes and '
          f'unscanned flops unknown ({x_cells} cells)')
    if args.check_faults:
        batch = np.ascontiguousarray(states[:cut_kyupy.BATCH])
        reference.load(batch, los.launch_cells(graph, cut_kyupy.BATCH), observed)
        disagreements, detected, checked = check_injection(
            graph, los, reference, (TRANSITION,), sites, values, args.check_faults,
            np.random.default_rng([args.seed, 1]), cut_kyupy.BATCH // WORD, observed)
        for entry in disagreements[:10]:
            print('  disagreement:', entry)
        check(not disagreements, f'first detecting pattern of {checked} sampled launch-on-shift faults equals '
              f'kyupy line injection over {cut_kyupy.BATCH} patterns ({detected} detected, '
              f'{len(disagreements)} differ)')

    began = time.time()
    first = simulate(graph, los, TRANSITION, sites, values, observed=observed)
    report['models'][LOS_NAME], _ = summarize(graph, LOS_NAME, first, sites, values, patterns,
                                              time.time() - began, args.sample)
    report['models'][LOS_NAME]['group_mask'] = mask
    report['models'][LOS_NAME]['assumptions'] = assumptions
    print(f'  {LOS_NAME} coverage {report["models"][LOS_NAME]["coverage"]:.2f}% at {patterns} patterns, '
          f'no target in the specification')
    del los

    # the same session with test points: slice i runs enable set i of the testability analysis, and
    # a fault counts as detected at an observation point when the point's value differs in the frame
    # before its group's last capture pulse, compaction left out
    print(f'with test points: slice i runs control-point set i of {Path(args.sets).name}, every observation '
          f'point observed before its group\'s last capture pulse')
    report['test_points'] = {'sets': Path(args.sets).name, 'models': {}}
    slices = patterns // config.pats
    ready = len(graph.tp_en_nets) == cut_kyupy.TP_COUNT and len(graph.tp_obs_nets) == cut_kyupy.TP_COUNT
    check(ready, f'the netlist has {len(graph.tp_en_nets)} control-point enables and {len(graph.tp_obs_nets)} '
          f'observation points, the specification {cut_kyupy.TP_COUNT} of each')
    if ready:
        enables = load_sets(args.sets, slices)
        report['test_points']['tp_en'] = enables
        on = next((index for index, enable in enumerate(enables) if enable), 0)
        print(f'  enable sets: {", ".join(f"{enable:#010x}" for enable in enables[:8])}, ... '
              f'({sum(bin(enable).count("1") for enable in enables)} point-slices enabled)')
        word_enables = np.repeat(np.array(enables, dtype=np.int64), config.pats // WORD)
        batch = np.ascontiguousarray(states[on * config.pats:on * config.pats + cut_kyupy.BATCH])
        batch_machine = GoodMachine(graph, pack_patterns(batch), cut_kyupy.BATCH, enables[on])
        mismatches = check_points_machine(graph, batch_machine, batch, enables[on], two_valued, (2, 2, 2, 2))
        check(mismatches == 0, f'fault-free capture and observation points of {cut_kyupy.BATCH} patterns of slice '
              f'{on} (enables {enables[on]:#010x}) equal CutSim ({mismatches} bits differ)')
        x_points, x_cells = check_points_unknown(batch, enables[on], four_valued, (2, 2, 2, 2))
        check(x_points == 0 and x_cells == 0, f'no X on the observation points or in unmasked chains with probes '
              f'and unscanned flops unknown ({x_points} point values, {x_cells} cells)')
        if args.check_faults:
            reference.load(batch, tp_en=enables[on], points=True)
            disagreements, detected, checked = check_injection(
                graph, batch_machine, reference, (STUCK_AT, TRANSITION), sites, values, args.check_faults,
                np.random.default_rng([args.seed, 2]), points=True)
            for entry in disagreements[:10]:
                print('  disagreement:', entry)
            check(not disagreements, f'first detecting pattern of {checked} sampled faults with test points equals '
                  f'kyupy line injection over {cut_kyupy.BATCH} patterns of slice {on} ({detected} detected, '
                  f'{len(disagreements)} differ)')
        del batch_machine

        machine = GoodMachine(graph, pack_patterns(states), patterns, word_enables)
        for model in (STUCK_AT, TRANSITION):
            began = time.time()
            first = simulate(graph, machine, model, sites, values, points=True)
            name = MODEL_NAMES[model]
            entry, bound = summarize(graph, f'{name} with test points', first, sites, values, patterns,
                                     time.time() - began, args.sample)
            report['test_points']['models'][name] = entry
            figure = entry['coverage']
            check(bound >= TARGETS[model] and patterns >= TARGET_PATTERNS,
                  f'{name} coverage with test points {figure:.2f}% at {patterns} patterns, specification '
                  f'{TARGETS[model]:.0f}% at {TARGET_PATTERNS}')
        del machine

        los = ShiftLaunchMachine(graph, states, slice_starts(streams, config), config.pats, mask, word_enables)
        lane = slice(on * config.pats, on * config.pats + cut_kyupy.BATCH)
        mine_obs = unpack_words(los.frame2[on * config.pats // WORD:(on * config.pats + cut_kyupy.BATCH) // WORD,
                                           graph.tp_obs_nets], cut_kyupy.BATCH)
        _, obs = two_valued.capture(np.ascontiguousarray(states[lane]), (1,) * cut_kyupy.GROUPS, mask, probe=0,
                                    tp_en=enables[on], observe=True)
        mismatches = int((obs != mine_obs).sum())
        check(mismatches == 0, f'launch-on-shift observation points of {cut_kyupy.BATCH} patterns of slice {on} '
              f'equal CutSim with one pulse on the unmasked groups ({mismatches} bits differ)')
        if args.check_faults:
            first_cells = unpack_words(los.frame1[on * config.pats // WORD:(on * config.pats + cut_kyupy.BATCH) // WORD,
                                                  graph.flop_q[graph.cell_flop]], cut_kyupy.BATCH)
            reference.load(np.ascontiguousarray(states[lane]),
                           first_cells.reshape(cut_kyupy.BATCH, cut_kyupy.CHAINS, cut_kyupy.CHAIN_LENGTH),
                           observed, tp_en=enables[on], points=True)
            words = slice(on * config.pats // WORD, (on * config.pats + cut_kyupy.BATCH) // WORD)
            disagreements, detected, checked = check_injection(
                graph, Frames(los.frame1[words], los.frame2[words], los.valid[words]), reference, (TRANSITION,), sites, values, args.check_faults,
                np.random.default_rng([args.seed, 3]), cut_kyupy.BATCH // WORD, observed, points=True)
            for entry in disagreements[:10]:
                print('  disagreement:', entry)
            check(not disagreements, f'first detecting pattern of {checked} sampled launch-on-shift faults with test '
                  f'points equals kyupy line injection over {cut_kyupy.BATCH} patterns of slice {on} '
                  f'({detected} detected, {len(disagreements)} differ)')
        began = time.time()
        first = simulate(graph, los, TRANSITION, sites, values, observed=observed, points=True)
        entry, _ = summarize(graph, f'{LOS_NAME} with test points', first, sites, values, patterns,
                             time.time() - began, args.sample)
        report['test_points']['models'][LOS_NAME] = entry
        print(f'  {LOS_NAME} coverage with test points {entry["coverage"]:.2f}% at {patterns} patterns, '
              f'no target in the specification')
        for name, entry in report['test_points']['models'].items():
            before = report['models'][name]['coverage']
            print(f'{name}: {before:.2f}% without, {entry["coverage"]:.2f}% with test points '
                  f'({entry["coverage"] - before:+.2f} points)')

    Path(args.report).parent.mkdir(parents=True, exist_ok=True)
    Path(args.report).write_text(json.dumps(report, indent=1))
    print(f'report in {args.report}, {time.time() - start:.0f} s')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
