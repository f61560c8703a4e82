import numpy as np

import cut_kyupy
import wtn_model as wm

# Netlist flops of the testbench defects in dv/tb/wtn_tb_defects.svh. Bit 95 of a
# cell's state_q is shift[1].valid and bit 86 is shift[0].valid, its functional input.
STUCK_FLOP = 'u_top.g_cell_reg[8].u_cell.state_q[95]'
SLOW_FLOP = 'u_top.g_cell_reg[15].u_cell.state_q[95]'
SLOW_INPUT_FLOP = 'u_top.g_cell_reg[15].u_cell.state_q[86]'
STUCK_GROUP = 1
SLOW_GROUP = 2

DEFECTS = ('stuck', 'slow')


def defect_cells(cut, defect):
    """Scan cell indices of the defect's flop and, for the slow defect, of its input."""
    _, cell_flops = cut_kyupy.load_circuit()
    index = {name: cell for cell, name in enumerate(cell_flops)}
    if defect == 'stuck':
        return index[STUCK_FLOP], None
    if defect == 'slow':
        return index[SLOW_FLOP], index[SLOW_INPUT_FLOP]
    raise ValueError(f'defect {defect}')


def capture_with_defect(cut, state, capture, defect):
    """CutSim.capture with the testbench defect applied after every capture pulse of its group."""
    state = np.asarray(state, dtype=np.uint8)
    count = state.shape[0]
    if state.shape[1:] != (cut_kyupy.CHAINS, cut_kyupy.CHAIN_LENGTH) or count > cut.patterns:
        raise ValueError(f'state shape {state.shape}')
    target, source = defect_cells(cut, defect)
    m = 4
    sim = cut._sim(m)
    mdim = sim.mdim

    # primary inputs as in an lbist capture: isolated, bypassed, x sources unknown
    def sources(value, width):
        if value is None:
            return np.full((width, cut.patterns), cut_kyupy.X, dtype=np.uint8)
        bits = np.zeros((width, cut.patterns), dtype=np.uint8)
        bits[:, :count] = cut_kyupy._bits(value, width, count).T
        return bits

    inputs = {
        'dom_iso_en': sources(1, 1),
        'dom_mem_bypass': sources(1, 1),
        'dom_hold_en': sources(1, 1),
        'fn_in': sources(0, cut_kyupy.FN_IN_WIDTH),
        'x_mem_data': sources(0, cut_kyupy.MEM_DATA_WIDTH),
        'x_probe': sources(None, cut_kyupy.PROBE_WIDTH),
        'dom_si': sources(0, cut_kyupy.CHAINS),
        'dom_clk': sources(0, cut_kyupy.GROUPS),
    }
    sim.s[0, :, :mdim, :] = 0
    for name, values in inputs.items():
        sim.s[0, cut._port_locs(name, values.shape[0]), :mdim] = cut._to_bp(values, m)

    flat = np.zeros((cut_kyupy.SCAN_CELLS, cut.patterns), dtype=np.uint8)
    flat[:, :count] = state.reshape(count, cut_kyupy.SCAN_CELLS).T
    cells = cut._to_bp(flat, m)
    other = cut._to_bp(np.full((len(cut.other_s_locs), cut.patterns), cut_kyupy.X, dtype=np.uint8), m)

    # input of the slow flop after the two edges before the pulse; the edges
    # between the last shift and the first pulse carry no pulse
    before = cells[source].copy() if source is not None else None
    latest = before
    for groups in cut_kyupy.pulse_schedule(capture.pulses, capture.group_mask, capture.stagger):
        sim.s[0, cut.cell_s_locs, :mdim] = cells
        sim.s[0, cut.other_s_locs, :mdim] = other
        sim.s_to_c()
        sim.c_prop()
        sim.c_to_s()
        captured = sim.s[1, cut.cell_s_locs, :mdim]
        for group in groups:
            span = slice(group * cut_kyupy.GROUP_CELLS, (group + 1) * cut_kyupy.GROUP_CELLS)
            cells[span] = captured[span]
        if 3 in groups:
            other = sim.s[1, cut.other_s_locs, :mdim].copy()

        if defect == 'stuck' and STUCK_GROUP in groups:
            cells[target] = 0xFF
        if defect == 'slow' and SLOW_GROUP in groups:
            # planes: [0] one or unknown, [1] one; a known 0 then a known 1 is a rise
            rise = ~before[0] & latest[1]
            cells[target, 0] &= ~rise
            cells[target, 1] &= ~rise
        if source is not None:
            before = latest
            latest = cells[source].copy()

    result = cut._from_bp(cells, m)[:, :count]
    return result.T.reshape(count, cut_kyupy.CHAINS, cut_kyupy.CHAIN_LENGTH).copy()


class DefectModel(wm.ResponseModel):
    """The response model with one testbench defect in the core under test."""

    def __init__(self, defect, cut=None, batch=1024):
        if defect not in DEFECTS:
            raise ValueError(f'defect {defect}, expected one of {DEFECTS}')
        super().__init__(cut, batch)
        self.defect = defect

    def _capture(self, loaded, capture):
        cut = self.cut(loaded.shape[0])
        out = np.empty_like(loaded)
        for start in range(0, loaded.shape[0], cut.patterns):
            part = loaded[start:start + cut.patterns]
            out[start:start + part.shape[0]] = capture_with_defect(cut, part, capture, self.defect)
        return out
