import numba
import numpy as np
from kyupy import sim

import cut_kyupy
import wtn_model as wm

# kyupy runs its four-valued c_prop in the interpreter (seconds per clock on the core under
# test), so the same operations on the same bit-parallel planes are compiled here. The gate
# formulas follow kyupy.logic bp4v_*, and test_model.py compares both on one batch.

OP_BUF1 = sim.BUF1
OP_INV1 = sim.INV1
OP_AND2 = sim.AND2
OP_AND3 = sim.AND3
OP_AND4 = sim.AND4
OP_NAND2 = sim.NAND2
OP_NAND3 = sim.NAND3
OP_NAND4 = sim.NAND4
OP_OR2 = sim.OR2
OP_OR3 = sim.OR3
OP_OR4 = sim.OR4
OP_NOR2 = sim.NOR2
OP_NOR3 = sim.NOR3
OP_NOR4 = sim.NOR4
OP_XOR2 = sim.XOR2
OP_XOR3 = sim.XOR3
OP_XOR4 = sim.XOR4
OP_XNOR2 = sim.XNOR2
OP_XNOR3 = sim.XNOR3
OP_XNOR4 = sim.XNOR4
OP_AO21 = sim.AO21
OP_AOI21 = sim.AOI21
OP_OA21 = sim.OA21
OP_OAI21 = sim.OAI21
OP_AO22 = sim.AO22
OP_AOI22 = sim.AOI22
OP_OA22 = sim.OA22
OP_OAI22 = sim.OAI22
OP_AO211 = sim.AO211
OP_AOI211 = sim.AOI211
OP_OA211 = sim.OA211
OP_OAI211 = sim.OAI211
OP_MUX21 = sim.MUX21


@numba.njit(inline='always')
def _not(a0, a1):
    unknown = a0 ^ a1
    return (~a0 | unknown) & 0xFF, (~a1 & ~unknown) & 0xFF


@numba.njit(inline='always')
def _and(a0, a1, b0, b1, c0, c1, d0, d1):
    unknown = (a0 ^ a1) | (b0 ^ b1) | (c0 ^ c1) | (d0 ^ d1)
    zero = (~a0 & ~a1) | (~b0 & ~b1) | (~c0 & ~c1) | (~d0 & ~d1)
    widen = unknown & ~zero
    out0 = (a0 | widen) & (b0 | widen) & (c0 | widen) & (d0 | widen)
    out1 = a1 & b1 & c1 & d1 & ~unknown
    return out0 & 0xFF, out1 & 0xFF


@numba.njit(inline='always')
def _or(a0, a1, b0, b1, c0, c1, d0, d1):
    unknown = (a0 ^ a1) | (b0 ^ b1) | (c0 ^ c1) | (d0 ^ d1)
    one = (a0 & a1) | (b0 & b1) | (c0 & c1) | (d0 & d1)
    out0 = a0 | b0 | c0 | d0 | unknown
    out1 = (a1 | b1 | c1 | d1) & (~unknown | one)
    return out0 & 0xFF, out1 & 0xFF


@numba.njit(inline='always')
def _xor(a0, a1, b0, b1, c0, c1):
    unknown = (a0 ^ a1) | (b0 ^ b1) | (c0 ^ c1)
    return (a0 ^ b0 ^ c0 | unknown) & 0xFF, (a1 ^ b1 ^ c1) & ~unknown & 0xFF


@numba.njit(cache=True)
def prop4(ops, c_locs, c):
    # neutral operands: 1 for and, 0 for or and xor
    nbytes = c.shape[2]
    for row in range(ops.shape[0]):
        op = ops[row, 0]
        o = c_locs[ops[row, 1]]
        i0 = c_locs[ops[row, 2]]
        i1 = c_locs[ops[row, 3]]
        i2 = c_locs[ops[row, 4]]
        i3 = c_locs[ops[row, 5]]
        for byte in range(nbytes):
            a0 = np.int64(c[i0, 0, byte])
            a1 = np.int64(c[i0, 1, byte])
            b0 = np.int64(0)
            b1 = np.int64(0)
            e0 = np.int64(0)
            e1 = np.int64(0)
            f0 = np.int64(0)
            f1 = np.int64(0)
            if op != OP_BUF1 and op != OP_INV1:
                b0 = np.int64(c[i1, 0, byte])
                b1 = np.int64(c[i1, 1, byte])
            if (op == OP_AND3 or op == OP_NAND3 or op == OP_OR3 or op == OP_NOR3 or op == OP_XOR3
                    or op == OP_XNOR3 or op == OP_AO21 or op == OP_AOI21 or op == OP_OA21
                    or op == OP_OAI21 or op == OP_MUX21 or op == OP_AND4 or op == OP_NAND4
                    or op == OP_OR4 or op == OP_NOR4 or op == OP_XOR4 or op == OP_XNOR4
                    or op == OP_AO22 or op == OP_AOI22 or op == OP_OA22 or op == OP_OAI22
                    or op == OP_AO211 or op == OP_AOI211 or op == OP_OA211 or op == OP_OAI211):
                e0 = np.int64(c[i2, 0, byte])
                e1 = np.int64(c[i2, 1, byte])
            if (op == OP_AND4 or op == OP_NAND4 or op == OP_OR4 or op == OP_NOR4 or op == OP_XOR4
                    or op == OP_XNOR4 or op == OP_AO22 or op == OP_AOI22 or op == OP_OA22
                    or op == OP_OAI22 or op == OP_AO211 or op == OP_AOI211 or op == OP_OA211
                    or op == OP_OAI211):
                f0 = np.int64(c[i3, 0, byte])
                f1 = np.int64(c[i3, 1, byte])
            invert = False
            if op == OP_BUF1:
                r0, r1 = a0, a1
            elif op == OP_INV1:
                r0, r1 = _not(a0, a1)
            elif op == OP_AND2 or op == OP_NAND2:
                r0, r1 = _and(a0, a1, b0, b1, 0xFF, 0xFF, 0xFF, 0xFF)
                invert = op == OP_NAND2
            elif op == OP_AND3 or op == OP_NAND3:
                r0, r1 = _and(a0, a1, b0, b1, e0, e1, 0xFF, 0xFF)
                invert = op == OP_NAND3
            elif op == OP_AND4 or op == OP_NAND4:
                r0, r1 = _and(a0, a1, b0, b1, e0, e1, f0, f1)
                invert = op == OP_NAND4
            elif op == OP_OR2 or op == OP_NOR2:
                r0, r1 = _or(a0, a1, b0, b1, 0, 0, 0, 0)
                invert = op == OP_NOR2
            elif op == OP_OR3 or op == OP_NOR3:
                r0, r1 = _or(a0, a1, b0, b1, e0, e1, 0, 0)
                invert = op == OP_NOR3
            elif op == OP_OR4 or op == OP_NOR4:
                r0, r1 = _or(a0, a1, b0, b1, e0, e1, f0, f1)
                invert = op == OP_NOR4
            elif op == OP_XOR2 or op == OP_XNOR2:
                r0, r1 = _xor(a0, a1, b0, b1, 0, 0)
                invert = op == OP_XNOR2
            elif op == OP_XOR3 or op == OP_XNOR3:
                r0, r1 = _xor(a0, a1, b0, b1, e0, e1)
                invert = op == OP_XNOR3
            elif op == OP_XOR4 or op == OP_XNOR4:
                t0, t1 = _xor(a0, a1, b0, b1, e0, e1)
                r0, r1 = _xor(t0, t1, f0, f1, 0, 0)
                invert = op == OP_XNOR4
            elif op == OP_AO21 or op == OP_AOI21:
                t0, t1 = _and(a0, a1, b0, b1, 0xFF, 0xFF, 0xFF, 0xFF)
                r0, r1 = _or(t0, t1, e0, e1, 0, 0, 0, 0)
                invert = op == OP_AOI21
            elif op == OP_OA21 or op == OP_OAI21:
                t0, t1 = _or(a0, a1, b0, b1, 0, 0, 0, 0)
                r0, r1 = _and(t0, t1, e0, e1, 0xFF, 0xFF, 0xFF, 0xFF)
                invert = op == OP_OAI21
            elif op == OP_AO22 or op == OP_AOI22:
                t0, t1 = _and(a0, a1, b0, b1, 0xFF, 0xFF, 0xFF, 0xFF)
                u0, u1 = _and(e0, e1, f0, f1, 0xFF, 0xFF, 0xFF, 0xFF)
                r0, r1 = _or(t0, t1, u0, u1, 0, 0, 0, 0)
                invert = op == OP_AOI22
            elif op == OP_OA22 or op == OP_OAI22:
                t0, t1 = _or(a0, a1, b0, b1, 0, 0, 0, 0)
                u0, u1 = _or(e0, e1, f0, f1, 0, 0, 0, 0)
                r0, r1 = _and(t0, t1, u0, u1, 0xFF, 0xFF, 0xFF, 0xFF)
                invert = op == OP_OAI22
            elif op == OP_AO211 or op == OP_AOI211:
                t0, t1 = _and(a0, a1, b0, b1, 0xFF, 0xFF, 0xFF, 0xFF)
                r0, r1 = _or(t0, t1, e0, e1, f0, f1, 0, 0)
                invert = op == OP_AOI211
            elif op == OP_OA211 or op == OP_OAI211:
                t0, t1 = _or(a0, a1, b0, b1, 0, 0, 0, 0)
                r0, r1 = _and(t0, t1, e0, e1, f0, f1, 0xFF, 0xFF)
                invert = op == OP_OAI211
            elif op == OP_MUX21:
                n0, n1 = _not(e0, e1)
                t0, t1 = _and(a0, a1, n0, n1, 0xFF, 0xFF, 0xFF, 0xFF)
                u0, u1 = _and(b0, b1, e0, e1, 0xFF, 0xFF, 0xFF, 0xFF)
                r0, r1 = _or(t0, t1, u0, u1, 0, 0, 0, 0)
            else:
                raise ValueError('unknown kyupy operation')
            if invert:
                r0, r1 = _not(r0, r1)
            c[o, 0, byte] = np.uint8(r0 & 0xFF)
            c[o, 1, byte] = np.uint8(r1 & 0xFF)


def compile_sim(logic_sim):
    if logic_sim.m != 4:
        raise ValueError('only the four-valued simulator is replaced')

    def c_prop(*args, **kwargs):
        if args or kwargs:
            raise ValueError('the compiled c_prop takes no injection')
        prop4(logic_sim.ops, logic_sim.c_locs, logic_sim.c)

    logic_sim.c_prop = c_prop
    return logic_sim


def fast_cut(patterns, netlist=cut_kyupy.NETLIST):
    cut = cut_kyupy.CutSim(netlist, patterns=patterns)
    compile_sim(cut._sim(4))
    return cut


def fast_scan(patterns, netlist=cut_kyupy.SCAN_NETLIST):
    cut = cut_kyupy.ScanSim(netlist, patterns=patterns)
    compile_sim(cut._sim(4))
    return cut


# four-valued misr: value and unknown planes of the signature

def misr4_run(words, unknown, every=None):
    """MISR over words with the unknown bits of each; an unknown input makes its bit unknown, and
    an unknown bit 63 makes the feedback bits unknown. Returns value, unknown and the pair after
    every 'every' steps. Unknown bits read 0 in the value."""
    value = 0
    spread = 0
    snapshots = []
    for count, (data, data_x) in enumerate(zip(np.asarray(words, dtype=np.uint64).tolist(),
                                               np.asarray(unknown, dtype=np.uint64).tolist()), 1):
        top, top_x = value >> 63, spread >> 63
        value = ((value << 1) & wm.WORD_MASK) ^ data ^ (wm.MISR_POLY if top else 0)
        spread = ((spread << 1) & wm.WORD_MASK) | data_x | (wm.MISR_POLY if top_x else 0)
        value &= ~spread
        if every and count % every == 0:
            snapshots.append((value, spread))
    return value, spread, snapshots


def observation4(samples, obs_mask, group_mask=0):
    """MISR inputs B of every pattern and their unknown bits, from dom_tp_obs samples of 0, 1 or X."""
    registers, unknown = wm.observation_registers(samples, obs_mask, group_mask)
    return wm.observation_words(registers), wm.observation_unknown(unknown)


def slice_misr4(unload, mask_bits, length, samples=None, obs_mask=0, group_mask=0, every=None):
    """misr4_run over a slice's unload [shifts, CHAINS] and its observation samples [patterns, 32],
    X included on both."""
    unload = np.asarray(unload, dtype=np.uint8)
    mask_bits = np.asarray(mask_bits, dtype=np.uint8)
    words = wm.compact(np.where(unload == wm.X_VALUE, 0, unload), mask_bits)
    unknown = _reach((unload == wm.X_VALUE) & (mask_bits == 0))
    if samples is not None:
        data, data_x = observation4(samples, obs_mask, group_mask)
        words[::length] ^= data
        unknown[::length] |= data_x
    return misr4_run(words, unknown, every)


def _reach(live):
    """MISR inputs reached by the unknown chains of each shift."""
    matrix = wm.compactor_matrix().astype(np.int32)
    return wm.pack_words(((live.astype(np.int32) @ matrix) > 0).astype(np.uint8))
