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


cell_index = {}


def defect_cells(cut, defect):
    """Scan cell indices of the defect's flop and, for the slow defect, of its input."""
    if not cell_index:
        _, cell_flops = cut_kyupy.load_circuit()
        cell_index.update({name: cell for cell, name in enumerate(cell_flops)})
    index = cell_index
    if defect == 'stuck':
        return index[STUCK_FLOP], None
    if defect == 'slow':
        return index[SLOW_FLOP], index[SLOW_INPUT_FLOP]
    raise ValueError(f'defect {defect}')


def capture_with_defect(cut, state, capture, defect, first=None, tp_en=None):
    """CutSim.capture with the testbench defect applied after every capture pulse of its group.

    In launch-on-shift, state is the launch state and first the state before the launch. With tp_en
    the control points are driven and the dom_tp_obs samples are returned too, each taken before
    the last pulse of its group as the block samples them.
    """
    state = cut._check_state(state)
    count = state.shape[0]
    target, source = defect_cells(cut, defect)
    m = 4
    sim = cut._sim(m)
    mdim = sim.mdim

    # primary inputs as in an lbist capture: isolated, bypassed, x sources unknown
    inputs = cut._inputs(count, True, True, 0, 0, None, **({} if tp_en is None else {'tp_en': tp_en}))
    if tp_en is not None:
        obs_locs = cut._port_locs('dom_tp_obs', wm.TEST_POINTS)
        samples = np.zeros((wm.TEST_POINTS, cut.patterns), dtype=np.uint8)
    cells = cut._load(sim, m, inputs, state)
    other = cut._to_bp(np.full((len(cut.other_s_locs), cut.patterns), cut_kyupy.X, dtype=np.uint8), m)

    # input of the slow flop after the two edges before the pulse: in LOC both follow the
    # last shift and carry no pulse, in LOS they are the edge before the launch and the launch
    before = cells[source].copy() if source is not None else None
    if source is not None and first is not None:
        flat = np.zeros((cut.patterns,), dtype=np.uint8)
        flat[:count] = np.asarray(first, dtype=np.uint8).reshape(count, cut_kyupy.SCAN_CELLS)[:, source]
        before = cut._to_bp(flat[None], m)[0]
    latest = cells[source].copy() if source is not None else None
    for groups in capture.schedule():
        sim.s[0, cut.cell_s_locs, :mdim] = cells
        sim.s[0, cut.other_s_locs, :mdim] = other
        sim.s_to_c()
        sim.c_prop()
        sim.c_to_s()
        captured = sim.s[1, cut.cell_s_locs, :mdim]
        if tp_en is not None:
            observed = cut._from_bp(sim.s[1, obs_locs, :mdim], m)
            for group in groups:
                span = slice(group * wm.TP_PER_GROUP, (group + 1) * wm.TP_PER_GROUP)
                samples[span] = observed[span]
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
    result = result.T.reshape(count, cut_kyupy.CHAINS, cut_kyupy.CHAIN_LENGTH).copy()
    if tp_en is None:
        return result
    return result, samples[:, :count].T.copy()


class DefectModel(wm.ResponseModel):
    """The response model with one testbench defect in the core under test."""

    reads_first = True

    def __init__(self, defect, cut=None, batch=1024, scan=None):
        if defect not in DEFECTS:
            raise ValueError(f'defect {defect}, expected one of {DEFECTS}')
        super().__init__(cut, batch, scan)
        self.defect = defect

    def _defect_capture(self, cut, state, capture, first, tp_en):
        out = np.empty_like(state)
        samples = self._samples(tp_en, state.shape[0])
        for start in range(0, state.shape[0], cut.patterns):
            stop = min(start + cut.patterns, state.shape[0])
            before = None if first is None else first[start:stop]
            enables = None if tp_en is None else tp_en[start:stop]
            result = capture_with_defect(cut, state[start:stop], capture, self.defect, before, enables)
            if tp_en is None:
                out[start:stop] = result
            else:
                out[start:stop], samples[start:stop] = result
        return out, samples

    def _capture(self, loaded, capture, tp_en=None):
        return self._defect_capture(self.cut(loaded.shape[0]), loaded, capture, None, tp_en)

    def _los_capture(self, first, launched, capture, tp_en=None):
        return self._defect_capture(self.scan_cut(launched.shape[0]), launched, capture, first, tp_en)
