#!/usr/bin/env python3
"""Case files of the memory BIST unit bench from the reference model: gen_cases.py OUT_DIR [case ...]"""
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / 'model'))

import wtn_mbist_model as mb  # noqa: E402
import wtn_model as wm  # noqa: E402

# fault kinds as the bench numbers them
FAULT_KINDS = {mb.StuckAt: 0, mb.Transition: 1, mb.AddressBit: 2, mb.ReadStageStuck: 3, mb.ReadStageHold: 4}

MATS_PLUS = (mb.Element.of(mb.UP, 'w0'), mb.Element.of(mb.UP, 'r0', 'w1'), mb.Element.of(mb.DOWN, 'r1', 'w0'))
MARCH_X = MATS_PLUS + (mb.Element.of(mb.UP, 'r0'),)
# four operations per address in one element, descending first
MARCH_LONG = (mb.Element.of(mb.DOWN, 'w1'), mb.Element.of(mb.UP, 'r1', 'w0', 'r0', 'w1'),
              mb.Element.of(mb.DOWN, 'r1', 'w0', 'w1', 'r1'), mb.Element.of(mb.UP, 'r1'))


def session(**fields):
    # one OTP try with a one-cycle PREADY timeout keeps the prefetch budget below the slice length
    base = {'pats': 16, 'chain_len': 20, 'otp_retries': 0, 'pready_timeout': 1}
    base.update(fields)
    return wm.Config(**base)


def mbist(memories, **fields):
    descriptors = [mb.Descriptor() for _ in range(mb.MEMORIES)]
    enable = 0
    for memory, (words, width, latency, group) in memories.items():
        descriptors[memory] = mb.Descriptor(words, width, latency, group)
        enable |= 1 << memory
    program = fields.pop('program', None)
    background = fields.pop('background', None)
    config = mb.MbistConfig(enable=enable, memories=descriptors, **fields)
    if program is not None:
        config = config.with_program(program, background)
    elif background is not None:
        config.background = background
    return config


TWO_MEMORIES = {0: (24, 13, 1, 1), 2: (17, 32, 2, 2)}
MIXED_PHASE = {0: (12, 8, 1, 0), 1: (10, 16, 1, 1), 3: (9, 21, 2, 3)}
THREE_MEMORIES = {0: (40, 11, 1, 0), 1: (7, 32, 2, 2), 3: (1, 5, 1, 1)}
FALLING_SLICE = {1: (33, 9, 2, 1), 2: (20, 32, 1, 3)}

# Item boundaries between memories of different phase. Memories 0, 1 and 2 are in groups 0, 1
# and 2, so PHASE 0b0010 gives the orders rising-falling and falling-rising, and 0b0101 the
# reverse. With six shift edges a window, the sizes put the boundaries inside a window, a capture
# window after the last tail edge, a capture window after the select edge, or a slice boundary
# after the last tail edge.
BOUNDARY_PROGRAM = (mb.Element.of(mb.UP, 'w0'), mb.Element.of(mb.DOWN, 'r0', 'w1'), mb.Element.of(mb.UP, 'r1'))
BOUNDARY_SIZES = {
    'inside': ((3, 1), (1, 2), 1),
    'after_tail': ((1, 1), (1, 1), 1),
    'after_select': ((2, 2), (4, 1), 1),
    'slice': ((25, 1), (1, 1), 2),
}
BOUNDARY_GAPS = {
    'inside': [('none', 'none'), ('none', 'none')],
    'after_tail': [('window', 'none'), ('window', 'none')],
    'after_select': [('none', 'window'), ('none', 'window')],
    'slice': [('slice', 'none'), ('window', 'none')],
}


def boundary_case(where, phase, group_mask=0):
    (words_a, latency_a), (words_b, latency_b), slices = BOUNDARY_SIZES[where]
    memories = {0: (words_a, 7, latency_a, 0), 1: (words_b, 9, latency_b, 1), 2: (2, 5, 1, 2)}
    return dict(
        mbist=mbist(memories, program=BOUNDARY_PROGRAM),
        session=session(mode=wm.MODE_KEYON, slices=slices, chain_len=6, phase=phase,
                        capture=wm.Capture(pulses=(2, 1, 3, 1), group_mask=group_mask)),
        boundaries=BOUNDARY_GAPS[where])


CASES = {
    'keyon_march_c': dict(
        mbist=mbist(TWO_MEMORIES), session=session(mode=wm.MODE_KEYON, slices=2)),
    'keyon_falling': dict(
        mbist=mbist(MIXED_PHASE, background=mb.CHECKERBOARD),
        session=session(mode=wm.MODE_KEYON, slices=3, phase=0b1010,
                         capture=wm.Capture(pulses=(1, 2, 3, 4), stagger=True))),
    # the port shows the inverse of a new word for most of a period after the edge that sets it
    'keyon_settle': dict(
        mbist=mbist(MIXED_PHASE, background=mb.CHECKERBOARD),
        session=session(mode=wm.MODE_KEYON, slices=3, phase=0b1010,
                        capture=wm.Capture(pulses=(1, 2, 3, 4), stagger=True)),
        settle=True),
    'keyon_falling_masked': dict(
        mbist=mbist(MIXED_PHASE, program=MARCH_LONG),
        session=session(mode=wm.MODE_KEYON, slices=4, phase=0b1010, capture=wm.Capture(group_mask=0b0010))),
    # launch-on-shift: the capture pulse comes at the edge after the last shift of a window
    'keyon_los': dict(
        mbist=mbist(TWO_MEMORIES, background=mb.CHECKERBOARD),
        session=session(mode=wm.MODE_KEYON, slices=2, capture=wm.Capture(launch=True)),
        faults=[mb.ReadStageHold(2)]),
    'keyon_march_x': dict(
        mbist=mbist(MIXED_PHASE, program=MARCH_X, background=mb.CHECKERBOARD),
        session=session(mode=wm.MODE_KEYON, slices=2, phase=0b0010)),
    'keyon_masked': dict(
        mbist=mbist(TWO_MEMORIES, program=MARCH_LONG),
        session=session(mode=wm.MODE_KEYON, slices=3, capture=wm.Capture(pulses=(3, 1, 4, 2), group_mask=0b0100))),
    # the first item ends at the last shift edge of a window, so a capture pulse follows it
    'keyon_window_end': dict(
        mbist=mbist({0: (3, 4, 1, 0), 1: (5, 7, 2, 1)}, program=MARCH_X),
        session=session(mode=wm.MODE_KEYON, slices=1, capture=wm.Capture(pulses=(2, 3, 1, 1)))),
    'keyon_window_end_falling': dict(
        mbist=mbist({1: (3, 4, 1, 1), 2: (5, 7, 2, 1)}, program=MARCH_X),
        session=session(mode=wm.MODE_KEYON, slices=1, phase=0b0010, capture=wm.Capture(pulses=(2, 3, 1, 1)))),
    'slice_segment': dict(
        mbist=mbist(THREE_MEMORIES, seg_words=8), session=session(), op=wm.OP_RUN_SLICE, slice_index=3),
    'slice_one_word': dict(
        mbist=mbist(THREE_MEMORIES, seg_words=8), session=session(), op=wm.OP_RUN_SLICE, slice_index=13),
    'slice_falling': dict(
        mbist=mbist(FALLING_SLICE, seg_words=16, program=MARCH_LONG, background=mb.CHECKERBOARD),
        session=session(phase=0b0010, capture=wm.Capture(pulses=(2, 4, 1, 3))), op=wm.OP_RUN_SLICE,
        slice_index=2),
    'slice_keyon_mode': dict(
        mbist=mbist(FALLING_SLICE, seg_words=16), session=session(phase=0b1000), op=wm.OP_RUN, slice_index=3),
    'fault_stuck': dict(
        mbist=mbist(TWO_MEMORIES), session=session(mode=wm.MODE_KEYON, slices=2),
        faults=[mb.StuckAt(2, 5, 30, 1)]),
    'fault_stuck_narrow': dict(
        mbist=mbist(TWO_MEMORIES), session=session(mode=wm.MODE_KEYON, slices=2),
        faults=[mb.StuckAt(0, 23, 12, 0)]),
    'fault_transition': dict(
        mbist=mbist(MIXED_PHASE, background=mb.CHECKERBOARD),
        session=session(mode=wm.MODE_KEYON, slices=3, phase=0b1010,
                        capture=wm.Capture(pulses=(1, 2, 3, 4), stagger=True)),
        faults=[mb.Transition(1, 3, 2, False)]),
    'fault_transition_rise': dict(
        mbist=mbist(TWO_MEMORIES), session=session(mode=wm.MODE_KEYON, slices=2),
        faults=[mb.Transition(0, 9, 4, True)]),
    # the r0 of address 109 is issued at the last shift edge of slice 0 and compared in slice 1
    'fault_slice_boundary': dict(
        mbist=mbist({1: (120, 19, 2, 1)}), session=session(mode=wm.MODE_KEYON, slices=4, phase=0b0010),
        faults=[mb.StuckAt(1, 109, 3, 1)]),
    'fault_address': dict(
        mbist=mbist(THREE_MEMORIES, seg_words=8), session=session(), op=wm.OP_RUN_SLICE, slice_index=2,
        faults=[mb.AddressBit(0, 4, 0)]),
    'fault_address_falling': dict(
        mbist=mbist(FALLING_SLICE, seg_words=16), session=session(phase=0b0010), op=wm.OP_RUN_SLICE,
        slice_index=1, faults=[mb.AddressBit(1, 1, 1)]),
    'fault_stage': dict(
        mbist=mbist(TWO_MEMORIES), session=session(mode=wm.MODE_KEYON, slices=2),
        faults=[mb.ReadStageStuck(2, 7, 1)]),
    'fault_stage_falling': dict(
        mbist=mbist(FALLING_SLICE, seg_words=16), session=session(phase=0b0010), op=wm.OP_RUN_SLICE,
        slice_index=0, faults=[mb.ReadStageStuck(1, 3, 0)]),
    'fault_stage_hold': dict(
        mbist=mbist(TWO_MEMORIES, background=mb.CHECKERBOARD), session=session(mode=wm.MODE_KEYON, slices=2),
        faults=[mb.ReadStageHold(2)]),
    'stop_on_fail': dict(
        mbist=mbist(TWO_MEMORIES, stop_on_fail=True), session=session(mode=wm.MODE_KEYON, slices=3),
        faults=[mb.StuckAt(0, 2, 1, 1)]),
    'abort_in_item': dict(
        mbist=mbist(TWO_MEMORIES), session=session(mode=wm.MODE_KEYON, slices=2), abort=300),
    'abort_at_shift': dict(
        mbist=mbist(MIXED_PHASE), session=session(mode=wm.MODE_KEYON, slices=3, phase=0b1010), abort=61),
    # x0 in a capture window while the falling-phase memory 1 is selected
    'abort_falling_window': dict(
        mbist=mbist(MIXED_PHASE), session=session(mode=wm.MODE_KEYON, slices=3, phase=0b1010), abort=208),
    # a system reset in an item: the engine and its results take their reset values
    'reset_in_item': dict(
        mbist=mbist(MIXED_PHASE), session=session(mode=wm.MODE_KEYON, slices=3, phase=0b1010), reset=140),
    'disabled': dict(
        mbist=mbist({}), session=session(), op=wm.OP_RUN_SLICE, slice_index=4),
    **{f'boundary_{order}_{where}': boundary_case(where, phase)
       for order, phase in (('rising_first', 0b0010), ('falling_first', 0b0101))
       for where in BOUNDARY_SIZES},
    # the falling-phase memory 0 keeps its select over a window in which its group has no pulse
    'boundary_falling_first_after_tail_masked': boundary_case('after_tail', 0b0101, group_mask=0b0001),
}


def gap(timeline, op_edge):
    """What lies between operation edges j and j + 1: nothing, a capture window or a slice boundary."""
    position, window, _, _ = timeline.shift_edge(op_edge)
    next_position, next_window, _, _ = timeline.shift_edge(op_edge + 1)
    if next_position != position:
        return 'slice'
    return 'window' if next_window != window else 'none'


def check_boundaries(case, result, timeline):
    """The boundary cases must put each item end where their name says, between memories of
    different phase."""
    cfg = case['session']
    groups = [case['mbist'].memories[item.memory].group for item in result.items]
    for index, expected in enumerate(case.get('boundaries', [])):
        end = result.items[index].end()
        seen = (gap(timeline, end), gap(timeline, end + 1))
        if seen != expected:
            raise ValueError(f'item {index} ends at operation edge {end} with gaps {seen}, expected {expected}')
        if (cfg.phase >> groups[index]) & 1 == (cfg.phase >> groups[index + 1]) & 1:
            raise ValueError(f'items {index} and {index + 1} have the same phase')


def case_lines(case):
    config = case['mbist']
    cfg = case['session']
    op = case.get('op', wm.OP_RUN)
    slice_index = case.get('slice_index', 0)
    faults = case.get('faults', [])
    # R is the first edge that samples the synchronized reset, which rises at R - 1 and holds the
    # bus at 0 from there, so memories sample it as up to an x0 of R
    reset = case.get('reset', 0)
    abort = reset - 2 if reset else case.get('abort')
    result = mb.run_session(config, cfg, op, slice_index, faults=faults, abort=abort, trace=True)
    if result.refused:
        raise ValueError(f'refused: {result.refused}')
    timeline = mb.Timeline(cfg)
    keyon = mb.is_keyon(cfg, op)
    check_boundaries(case, result, timeline)

    lines = [f'{config.enable} {int(config.stop_on_fail)} {config.seg_words}']
    for descriptor in config.memories:
        lines.append(f'{descriptor.words} {descriptor.width} {descriptor.latency} {descriptor.group}')
    lines.append(f'{config.elements} {config.background}')
    for element in config.program:
        lines.append(f'{element.order} {element.count} ' + ' '.join(str(code) for code in element.codes))
    lines.append(f'{cfg.phase} {int(keyon)} {result.segment}')
    lines.append(f'{len(result.slice_indices)} {cfg.pats} {cfg.chain_len} {timeline.window} '
                 f'{timeline.length} {result.x0} {reset}')
    lines.append(' '.join(str(index) for index in result.slice_indices))
    for group in range(wm.GROUPS):
        lines.append(' '.join(str(value) for value in (len(timeline.pulses[group]),) + timeline.pulses[group]))

    lines.append(str(len(faults)))
    for fault in faults:
        kind = FAULT_KINDS[type(fault)]
        address = getattr(fault, 'address', 0)
        bit = getattr(fault, 'bit', 0)
        value = getattr(fault, 'value', int(getattr(fault, 'rising', 0)))
        lines.append(f'{kind} {fault.memory} {address} {bit} {value}')

    failing = [compare for compare in result.compares if compare.fail_bits]
    if reset:
        # reset values, and the compares before the reset are not counted
        lines.append('0 0 0 0 0 -1')
    else:
        lines.append(f'{result.status0()} {result.status1()} {result.status2()} {int(result.mbist_fail())} '
                     f'{int(result.complete)} {len(result.compares)}')
    lines.append(str(len(failing)))
    for compare in failing:
        lines.append(f'{compare.edge} {int(compare.falling())}')

    # every clock edge of every enabled memory up to x0, with the bus of the items' own edges
    samples = {}
    last_data = {}
    for sample in result.bus:
        if sample.sel:
            if not sample.held:
                operation = next(op for op in result.issued if op.edge == sample.op_edge
                                 and op.memory == sample.memory)
                last_data[sample.memory] = operation.data
            data = last_data.get(sample.memory, 0)
            samples[(sample.time, sample.memory)] = (sample.we, sample.re, sample.addr, data)
    events = []
    for memory in config.enabled():
        for time, edge, op_edge, inside in mb.select_samples(config, cfg, result, memory):
            we, re, addr, data = samples.get((time, memory), (0, 0, 0, 0))
            if inside and (time, memory) not in samples:
                raise ValueError(f'memory {memory} selected at {time} without a bus sample')
            events.append((time, memory, inside, we, re, addr, data))
    events.sort()
    lines.append(str(len(events)))
    for event in events:
        lines.append(' '.join(str(value) for value in event))
    lines.append(str(int(case.get('settle', False))))
    return lines, result


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    names = sys.argv[2:] or list(CASES)
    for name in names:
        lines, result = case_lines(CASES[name])
        (out / f'{name}.txt').write_text('\n'.join(lines) + '\n')
        first = result.first_failure
        where = 'none' if first is None else f'edge {first.edge} status0 {result.status0():#010x}'
        at_capture = sum(1 for compare in result.compares if compare.op_edge is None)
        per_slice = mb.slice_edges(CASES[name]['session'])
        across = sum(1 for compare in result.compares
                     if (compare.operation.edge - 1) // per_slice != compare.position)
        falling = sum(1 for compare in result.compares if compare.falling())
        print(f'{name}: x0 {result.x0}, {len(result.issued)} operations, {len(result.compares)} compares '
              f'({at_capture} at capture pulses, {falling} on falling edges, {across} in the next slice), '
              f'first failure {where}, complete {int(result.complete)}')


if __name__ == '__main__':
    main()
