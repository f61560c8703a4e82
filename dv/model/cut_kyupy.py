import functools
import os
import pickle
from pathlib import Path

import numpy as np
from kyupy import logic
from kyupy.logic_sim import LogicSim

GROUPS = 4
CHAINS = 160
CHAIN_LENGTH = 150
GROUP_CHAINS = CHAINS // GROUPS
GROUP_CELLS = GROUP_CHAINS * CHAIN_LENGTH
SCAN_CELLS = CHAINS * CHAIN_LENGTH
BATCH = 256
X = 2

FN_IN_WIDTH = 20
MEM_DATA_WIDTH = 4
PROBE_WIDTH = 16
TP_COUNT = 32
TP_PER_GROUP = TP_COUNT // GROUPS

# uncontrolled capture cells (chain, cell), in x_probe bit order
X_CELLS = ([(39, CHAIN_LENGTH - 3 + bit) for bit in range(3)]
           + [(119, CHAIN_LENGTH - 6 + bit) for bit in range(6)]
           + [(159, CHAIN_LENGTH - 7 + bit) for bit in range(7)])
X_CHAINS = (39, 119, 159)

ROOT = Path(__file__).resolve().parents[2]

# CUT_BUILD moves the netlists out of the shared build/cut, for a run on a changed core
CUT_BUILD = ROOT / os.environ.get('CUT_BUILD', 'build/cut')
NETLIST = CUT_BUILD / 'cut_capture.v'
SCAN_NETLIST = CUT_BUILD / 'cut_scan.v'

# yosys gate cells, parsed only when a netlist is read because kyupy.techlib builds its
# cell parsers on import, which costs seconds even when the netlist comes from a pickle
YOSYS_GATE_CELLS = r"""
$_BUF_   input(A)     output(Y) Y=BUF1(A) ;
$_NOT_   input(A)     output(Y) Y=INV1(A) ;
$_AND_   input(A,B)   output(Y) Y=AND2(A,B) ;
$_NAND_  input(A,B)   output(Y) Y=NAND2(A,B) ;
$_OR_    input(A,B)   output(Y) Y=OR2(A,B) ;
$_NOR_   input(A,B)   output(Y) Y=NOR2(A,B) ;
$_XOR_   input(A,B)   output(Y) Y=XOR2(A,B) ;
$_XNOR_  input(A,B)   output(Y) Y=XNOR2(A,B) ;
$_MUX_   input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
$_DFF_P_ input(C,D)   output(Q) Q=DFF(D,C) ;
"""


@functools.cache
def yosys_gates():
    from kyupy.techlib import TechLib
    return TechLib(YOSYS_GATE_CELLS)


def netlist_cell_types(path=NETLIST):
    types = set()
    with open(path) as netlist:
        for line in netlist:
            words = line.split()
            if len(words) >= 3 and words[2] == '(' and words[0].startswith('\\$'):
                types.add(words[0][1:])
            elif len(words) >= 2 and words[0].startswith('\\$_'):
                types.add(words[0][1:])
    return types


def unknown_cell_types(path=NETLIST):
    return sorted(kind for kind in netlist_cell_types(path) if kind not in yosys_gates().cells)


def _flop_of(node):
    while 'dff' not in node.kind.lower():
        node = node.ins[0].driver
    return node


def _remove_dangling(circuit):
    keep = set(circuit.io_nodes) | {node for node in circuit.nodes if 'dff' in node.kind.lower()}
    for node in list(circuit.nodes):
        if node.circuit is None or node in keep:
            continue
        if not any(line is not None for line in node.outs):
            circuit.remove_dangling_nodes(node, keep=keep)


def load_circuit(path=NETLIST):
    """Returns the capture netlist and the flop name of every scan cell in group vector order."""
    path = Path(path)
    cache = path.with_suffix('.pickle')
    if cache.exists() and cache.stat().st_mtime > path.stat().st_mtime:
        with open(cache, 'rb') as file:
            return pickle.load(file)
    unknown = unknown_cell_types(path)
    if unknown:
        raise ValueError(f'kyupy has no model for cell types {unknown}')
    from kyupy import verilog
    circuit = verilog.load(str(path), tlib=yosys_gates())
    circuit.resolve_tlib_cells(yosys_gates())
    cell_flops = [_flop_of(circuit.forks[f'u_top.group_q[{bit}]']).name for bit in range(SCAN_CELLS)]

    # Named aliases without readers would keep kyupy from scheduling the nets that feed them.
    _remove_dangling(circuit)
    with open(cache, 'wb') as file:
        pickle.dump((circuit, cell_flops), file)
    return circuit, cell_flops


def pulse_schedule(pulses, mask=0, stagger=False):
    """Groups pulsed in each capture cycle, as a list of tuples."""
    active = [group for group in range(GROUPS) if not (mask >> group) & 1]
    for group in active:
        if not 1 <= pulses[group] <= 4:
            raise ValueError(f'pulse count {pulses[group]} for group {group}')
    if stagger:
        return [(group,) for group in active for _ in range(pulses[group])]
    if not active:
        return []
    length = max(pulses[group] for group in active)
    return [tuple(group for group in active if cycle >= length - pulses[group])
            for cycle in range(length)]


def schedule_observation(schedule):
    """Index of the last cycle of a schedule that pulses each group, None for a group never pulsed."""
    last = [None] * GROUPS
    for cycle, groups in enumerate(schedule):
        for group in groups:
            last[group] = cycle
    return last


def _bits(value, width, patterns):
    value = np.broadcast_to(np.asarray(value, dtype=np.int64), (patterns,))
    return ((value[:, None] >> np.arange(width)) & 1).astype(np.uint8)


class CutSim:

    def __init__(self, netlist=NETLIST, patterns=BATCH):
        self.circuit, cell_flops = load_circuit(netlist)
        self.patterns = patterns
        self.sims = {}
        s_index = {node.name: index for index, node in enumerate(self.circuit.s_nodes)}

        # scan cell k of the group vectors, in group k // GROUP_CELLS
        self.cell_s_locs = np.array([s_index[name] for name in cell_flops], dtype=np.int64)
        if len(set(self.cell_s_locs.tolist())) != SCAN_CELLS:
            raise ValueError('scan cells do not map to distinct flops')
        scan = set(self.cell_s_locs.tolist())
        self.other_s_locs = np.array([index for index, node in enumerate(self.circuit.s_nodes)
                                      if 'dff' in node.kind.lower() and index not in scan], dtype=np.int64)

        self.port_s_locs = {}
        for index, node in enumerate(self.circuit.io_nodes):
            self.port_s_locs[node.name] = index
        self.has_test_points = 'dom_tp_en[0]' in self.port_s_locs and 'dom_tp_obs[0]' in self.port_s_locs

    def _sim(self, m):
        if m not in self.sims:
            self.sims[m] = LogicSim(self.circuit, sims=self.patterns, m=m)
        return self.sims[m]

    def _port_locs(self, name, width):
        return np.array([self.port_s_locs[f'{name}[{bit}]'] if width > 1 or f'{name}[0]' in self.port_s_locs
                         else self.port_s_locs[name] for bit in range(width)])

    @staticmethod
    def _to_bp(values, m):
        # values [signals, patterns] of 0, 1 or X
        ones = np.packbits(values == 1, axis=-1, bitorder='little')
        if m == 2:
            return ones[:, None, :]
        unknown = np.packbits(values == X, axis=-1, bitorder='little')
        return np.stack([ones | unknown, ones], axis=1)

    def _from_bp(self, bp, m):
        patterns = self.patterns
        plane0 = np.unpackbits(bp[:, 0, :], axis=-1, bitorder='little')[:, :patterns]
        if m == 2:
            return plane0
        plane1 = np.unpackbits(bp[:, 1, :], axis=-1, bitorder='little')[:, :patterns]
        values = plane1.copy()
        values[plane0 != plane1] = X
        return values

    def capture(self, state, pulses, mask=0, stagger=False, iso=True, bypass=True,
                fn_in=None, mem_data=None, probe=None, tp_en=0, observe=False):
        return self.clock(state, pulse_schedule(pulses, mask, stagger), iso, bypass, fn_in, mem_data, probe,
                          tp_en, observe)

    def _inputs(self, count, iso, bypass, fn_in, mem_data, probe, scan_in=None, tp_en=0):
        if iso:
            fn_in = 0
        if bypass:
            mem_data = 0

        def sources(value, width):
            if value is None:
                return np.full((width, self.patterns), X, dtype=np.uint8)
            bits = np.zeros((width, self.patterns), dtype=np.uint8)
            bits[:, :count] = _bits(value, width, count).T
            return bits

        inputs = {
            'dom_iso_en': sources(int(iso), 1),
            'dom_mem_bypass': sources(int(bypass), 1),
            'dom_hold_en': sources(1, 1),
            'fn_in': sources(fn_in, FN_IN_WIDTH),
            'x_mem_data': sources(mem_data, MEM_DATA_WIDTH),
            'x_probe': sources(probe, PROBE_WIDTH),
            'dom_si': sources(0, CHAINS),
            'dom_clk': sources(0, GROUPS),
        }
        if scan_in is not None:
            inputs['dom_si'][:, :count] = np.asarray(scan_in, dtype=np.uint8).T
        if self.has_test_points:
            inputs['dom_tp_en'] = sources(tp_en, TP_COUNT)
        elif tp_en is None or np.any(np.asarray(tp_en) != 0):
            raise ValueError('the netlist has no test points')
        return inputs

    def _load(self, sim, m, inputs, state):
        count = state.shape[0]
        sim.s[0, :, :sim.mdim, :] = 0
        for name, values in inputs.items():
            sim.s[0, self._port_locs(name, values.shape[0]), :sim.mdim] = self._to_bp(values, m)
        flat = np.zeros((SCAN_CELLS, self.patterns), dtype=np.uint8)
        flat[:, :count] = state.reshape(count, SCAN_CELLS).T
        return self._to_bp(flat, m)

    def _check_state(self, state):
        state = np.asarray(state, dtype=np.uint8)
        if state.shape[1:] != (CHAINS, CHAIN_LENGTH) or state.shape[0] > self.patterns:
            raise ValueError(f'state shape {state.shape}')
        return state

    def clock(self, state, schedule, iso=True, bypass=True, fn_in=None, mem_data=None, probe=None,
              tp_en=0, observe=False):
        """Scan state after capture cycles, each a tuple of the groups pulsed in it. tp_en is held on
        dom_tp_en in every cycle, one int for all patterns or one per pattern. With observe the call
        returns (state, obs), obs [patterns, TP_COUNT] holding dom_tp_obs[k] before the last cycle
        that pulses group k // TP_PER_GROUP, and 0 for a group that no cycle pulses."""
        state = self._check_state(state)
        count = state.shape[0]
        schedule = list(schedule)
        unknown_source = (fn_in is None and not iso) or (mem_data is None and not bypass) or probe is None
        m = 4 if unknown_source or tp_en is None or (state == X).any() else 2
        sim = self._sim(m)
        mdim = sim.mdim
        cells = self._load(sim, m, self._inputs(count, iso, bypass, fn_in, mem_data, probe, tp_en=tp_en), state)
        other = self._to_bp(np.full((len(self.other_s_locs), self.patterns), X if m == 4 else 0, dtype=np.uint8), m)
        if observe:
            if not self.has_test_points:
                raise ValueError('the netlist has no test points')
            obs_locs = self._port_locs('dom_tp_obs', TP_COUNT)
            obs = np.zeros((TP_COUNT, self.patterns), dtype=np.uint8)
            last = schedule_observation(schedule)

        for cycle, groups in enumerate(schedule):
            sim.s[0, self.cell_s_locs, :mdim] = cells
            sim.s[0, self.other_s_locs, :mdim] = other
            sim.s_to_c()
            sim.c_prop()
            sim.c_to_s()
            if observe:
                sampled = [group for group in groups if last[group] == cycle]
                if sampled:
                    values = self._from_bp(sim.s[1, obs_locs, :mdim], m)
                    for group in sampled:
                        span = slice(group * TP_PER_GROUP, (group + 1) * TP_PER_GROUP)
                        obs[span] = values[span]
            captured = sim.s[1, self.cell_s_locs, :mdim]
            for group in groups:
                span = slice(group * GROUP_CELLS, (group + 1) * GROUP_CELLS)
                cells[span] = captured[span]
            if 3 in groups:
                other = sim.s[1, self.other_s_locs, :mdim].copy()

        result = self._from_bp(cells, m)[:, :count]
        result = result.T.reshape(count, CHAINS, CHAIN_LENGTH).copy()
        if observe:
            return result, obs[:, :count].T.copy()
        return result


class ScanSim(CutSim):
    """The core under test with its scan path, dom_se an input."""

    def __init__(self, netlist=SCAN_NETLIST, patterns=BATCH):
        super().__init__(netlist, patterns)
        if 'dom_se' not in self.port_s_locs:
            raise ValueError(f'{netlist} has no dom_se port')

    def _inputs(self, count, iso, bypass, fn_in, mem_data, probe, scan_in=None, tp_en=0, scan_enable=0):
        inputs = super()._inputs(count, iso, bypass, fn_in, mem_data, probe, scan_in, tp_en)
        inputs['dom_se'] = np.full((1, self.patterns), scan_enable, dtype=np.uint8)
        return inputs

    def shift(self, state, scan_in, probe=None, tp_en=0):
        """Scan state after one shift edge with dom_se = 1, every group pulsed; scan_in is [patterns, CHAINS]."""
        state = self._check_state(state)
        count = state.shape[0]
        scan_in = np.asarray(scan_in, dtype=np.uint8)
        if scan_in.shape != (count, CHAINS):
            raise ValueError(f'scan-in shape {scan_in.shape}')
        m = 4
        sim = self._sim(m)
        inputs = self._inputs(count, True, True, 0, 0, probe, scan_in, tp_en, scan_enable=1)
        sim.s[0, self.cell_s_locs, :sim.mdim] = self._load(sim, m, inputs, state)
        sim.s[0, self.other_s_locs, :sim.mdim] = self._to_bp(
            np.full((len(self.other_s_locs), self.patterns), X, dtype=np.uint8), m)
        sim.s_to_c()
        sim.c_prop()
        sim.c_to_s()
        result = self._from_bp(sim.s[1, self.cell_s_locs, :sim.mdim], m)[:, :count]
        return result.T.reshape(count, CHAINS, CHAIN_LENGTH).copy()
