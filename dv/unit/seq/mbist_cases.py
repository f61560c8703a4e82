#!/usr/bin/env python3
"""Writes mbist_cases.txt, the memory BIST configuration cases of the seq bench.

Every expected value comes from the reference model: the refusal of RUN or RUN_SLICE,
STATUS.MBIST_SEGS and the segment n of an accepted one-slice session.
Run again after a model change: dv/unit/seq/mbist_cases.py > dv/unit/seq/mbist_cases.txt
"""
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / 'model'))

import wtn_mbist_model as mb  # noqa: E402
import wtn_model as wm  # noqa: E402

SEED = 20250
CASES = 480
PATS = list(range(16, wm.MAX_PATS + 1, 16))

rng = random.Random(SEED)


def random_element(write_first=False):
    count = rng.randint(1, mb.MAX_OPS)
    codes = [rng.randrange(4) for _ in range(count)]
    if write_first:
        codes[0] = rng.choice((mb.W0, mb.W1))
    return mb.Element(rng.randrange(2), count, tuple(codes) + (mb.R0,) * (mb.MAX_OPS - count))


def valid_program():
    """A random program that meets the read rule: every read expects the last value written."""
    elements = []
    last = None
    for _ in range(rng.randint(1, mb.MAX_ELEMENTS)):
        codes = []
        for _ in range(rng.randint(1, mb.MAX_OPS)):
            if last is None or rng.random() < 0.4:
                last = rng.randrange(2)
                codes.append(mb.W0 + last)
            else:
                codes.append(mb.R0 + last)
        elements.append(mb.Element(rng.randrange(2), len(codes), tuple(codes) + (mb.R0,) * (mb.MAX_OPS - len(codes))))
    return elements


def random_words():
    return rng.choice((1, 2, 3, rng.randint(1, 4096), rng.randint(1, 4096), 4095, 4096, 1 << rng.randint(0, 12)))


def random_mbist():
    memories = [mb.Descriptor(random_words(), rng.randint(1, 32), rng.randint(1, 2), rng.randrange(4))
                for _ in range(mb.MEMORIES)]
    mbist = mb.MbistConfig(enable=rng.randint(1, 15), stop_on_fail=bool(rng.randrange(2)),
                           seg_words=1 << rng.randint(0, 12), memories=memories)
    if rng.random() < 0.3:
        return mbist
    return mbist.with_program(valid_program(), background=rng.randrange(2))


def break_field(mbist):
    """One field out of range, on an enabled memory or on a disabled one."""
    kind = rng.choice(('seg_words', 'words', 'width', 'latency', 'elements', 'ops', 'disabled', 'read'))
    memory = rng.choice(mbist.enabled())
    descriptor = mbist.memories[memory]
    if kind == 'seg_words':
        mbist.seg_words = rng.choice((0, 3, 5, 768, 4097, 8192, 6144, rng.randint(0, 8191)))
    elif kind == 'words':
        descriptor.words = rng.choice((0, 4097, 8191))
    elif kind == 'width':
        descriptor.width = rng.choice((0, 33, 63))
    elif kind == 'latency':
        descriptor.latency = rng.choice((0, 3))
    elif kind == 'elements':
        mbist.elements = rng.choice((0, 9, 15))
    elif kind == 'ops':
        step = rng.randrange(max(mbist.elements, 1))
        element = mbist.program[step]
        mbist.program[step] = mb.Element(element.order, rng.choice((0, 5, 7)), element.codes)
    elif kind == 'disabled':
        off = [index for index in range(mb.MEMORIES) if not (mbist.enable >> index) & 1]
        if off:
            mbist.memories[rng.choice(off)] = mb.Descriptor(rng.choice((0, 8191)), rng.choice((0, 40)),
                                                            rng.choice((0, 3)), rng.randrange(4))
    else:
        mbist.program = [random_element() for _ in range(mb.MAX_ELEMENTS)]
        mbist.elements = rng.randint(1, mb.MAX_ELEMENTS)
    return mbist


def session_near(need, slices):
    """A session whose operation edges are close to need, at it or one either side when possible."""
    target = need + rng.choice((-1, 0, 0, 1))
    found = []
    for pats in PATS:
        per_slice = (pats + 1) * slices
        chain_len = -(-target // per_slice)
        for length in (chain_len - 1, chain_len):
            if 1 <= length <= wm.MAX_CHAIN_LEN:
                found.append((abs(per_slice * length - target), pats, length))
    if not found:
        return rng.choice(PATS), rng.randint(1, wm.MAX_CHAIN_LEN)
    found.sort()
    best = [entry for entry in found if entry[0] == found[0][0]]
    _, pats, length = rng.choice(best)
    return pats, length


def make_case():
    mbist = random_mbist()
    kind = rng.random()
    keyon = rng.random() < 0.4
    op = wm.OP_RUN if keyon or rng.random() < 0.5 else wm.OP_RUN_SLICE
    mode = wm.MODE_KEYON if keyon else rng.choice((wm.MODE_SLICE, wm.MODE_KEYON))
    if not keyon and mode == wm.MODE_KEYON:
        op = wm.OP_RUN_SLICE
    slices = rng.randint(1, wm.MAX_SLICES)
    slice_index = rng.randrange(wm.MAX_SLICES)
    if kind < 0.25:
        mbist = break_field(mbist)
    elif kind < 0.35:
        # segment count around 32
        enabled = mbist.enabled()
        mbist.seg_words = 1 << rng.randint(5, 9)
        share = rng.choice((31, 32, 33, 34)) * mbist.seg_words // len(enabled)
        for memory in enabled:
            mbist.memories[memory].words = max(1, min(4096, share + rng.randint(-mbist.seg_words, mbist.seg_words)))
    elif kind < 0.40:
        # every enable clear: no field is checked
        mbist = break_field(mbist)
        mbist.enable = 0
    session_slices = slices if keyon else 1
    need = mb.keyon_edges(mbist) if keyon else mb.one_slice_edges(mbist)
    if need and rng.random() < 0.8:
        pats, chain_len = session_near(need, session_slices)
    else:
        pats, chain_len = rng.choice(PATS), rng.randint(1, wm.MAX_CHAIN_LEN)
    session = wm.Config(mode=mode, slices=slices, pats=pats, chain_len=chain_len, otp_retries=0,
                        pready_timeout=1)
    return session, mbist, op, slice_index


def main():
    print('# generated by dv/unit/seq/mbist_cases.py from the memory BIST reference model')
    print('# op slice mode slices pats chain_len cfg_mbist mem0-3 march elem0-7 refused segs segment')
    refused_count = 0
    for _ in range(CASES):
        session, mbist, op, slice_index = make_case()
        refused = mb.refusal(session, mbist, op) != wm.ERR_NONE
        refused_count += refused
        segs = mb.mbist_segs(mbist)
        segment = 0
        if not refused and mbist.enable and not mb.is_keyon(session, op):
            segment = mb.segment_for_slice(mbist, slice_index).index
            assert segment == mb.segment_index_by_subtraction(slice_index, mb.segment_count(mbist))
        words = mbist.register_words()
        fields = [op, slice_index, session.mode, session.slices, session.pats, session.chain_len]
        fields += [words['cfg_mbist']] + [words[f'mbist_mem{m}'] for m in range(mb.MEMORIES)]
        fields += [words['mbist_march']] + [words[f'mbist_elem{k}'] for k in range(mb.MAX_ELEMENTS)]
        fields += [int(refused), segs, segment]
        print(' '.join(f'{value:x}' for value in fields))
    print(f'# {CASES} cases, {refused_count} refused', file=sys.stderr)


if __name__ == '__main__':
    main()
