#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import wtn_mbist_model as mb  # noqa: E402
import wtn_checks  # noqa: E402
import wtn_model as wm  # noqa: E402

checks = []
notes = []


def check(function):
    checks.append(function)
    return function


# small sessions: one OTP try with a one-cycle PREADY timeout keeps the prefetch budget below
# the slice length, so KEYON sessions of a few short slices are accepted
def session(**fields):
    base = {'pats': 16, 'chain_len': 50, 'otp_retries': 0, 'pready_timeout': 1}
    base.update(fields)
    return wm.Config(**base)


def keyon(slices, **fields):
    return session(mode=wm.MODE_KEYON, slices=slices, **fields)


def config(memories, **fields):
    """Memory BIST configuration with the given descriptors enabled, the others at reset."""
    descriptors = [mb.Descriptor() for _ in range(mb.MEMORIES)]
    enable = 0
    for memory, descriptor in memories.items():
        descriptors[memory] = descriptor
        enable |= 1 << memory
    return mb.MbistConfig(enable=enable, memories=descriptors, **fields)


def first_fields(result):
    first = result.first_failure
    assert first is not None, 'no failing compare'
    operation = first.operation
    return (operation.memory, operation.address_test, operation.step, operation.index, operation.address,
            first.fail_bits)


def run_one(mbist, cfg, slice_index, **extra):
    return mb.run_session(mbist, cfg, wm.OP_RUN_SLICE, slice_index, **extra)


MATS_PLUS = (mb.Element.of(mb.UP, 'w0'), mb.Element.of(mb.UP, 'r0', 'w1'), mb.Element.of(mb.DOWN, 'r1', 'w0'))
MARCH_X = MATS_PLUS + (mb.Element.of(mb.UP, 'r0'),)


# configuration words

@check
def reset_program_is_march_c_minus():
    words = mb.MbistConfig().register_words()
    assert words['cfg_mbist'] == 0x0002_0000
    for memory in range(4):
        assert words[f'mbist_mem{memory}'] == 0x0120_1000
    assert words['mbist_march'] == 0x0000_0006
    elements = [0x0210, 0x0C20, 0x0920, 0x0C21, 0x0921, 0x0010, 0x0000, 0x0000]
    assert [words[f'mbist_elem{step}'] for step in range(8)] == elements

    # the element list of march c-, decoded from the register words alone
    decoded = mb.MbistConfig.from_words(words)
    listed = [str(element) for element in decoded.steps()]
    assert listed == ['up(w0)', 'up(r0,w1)', 'up(r1,w0)', 'down(r0,w1)', 'down(r1,w0)', 'up(r0)'], listed
    assert decoded.ops_total() == 10 and decoded.background == mb.SOLID and decoded.enable == 0
    assert decoded == mb.MbistConfig()

    # register map
    offsets = [mb.REGISTER_OFFSETS[name] for name in ['cfg_mbist'] + [f'mbist_mem{m}' for m in range(4)]
               + ['mbist_march'] + [f'mbist_elem{k}' for k in range(8)]]
    assert offsets == list(range(0x0A0, 0x0D8, 4))
    assert list(mb.STATUS_OFFSETS.values()) == [0x0D8, 0x0DC, 0x0E0]

    # every enable clear: no check, no segments, no memory test
    cleared = mb.MbistConfig(seg_words=0, elements=0)
    cleared.memories[0] = mb.Descriptor(words=0, width=0, latency=3)
    assert mb.mbist_errors(cleared, session()) == [] and mb.mbist_segs(cleared) == 0
    result = mb.run_session(cleared, session())
    assert not result.refused and not result.issued and result.status2() == 0 and not result.complete


@check
def register_packing():
    assert mb.Descriptor(words=0x123, width=17, latency=2, group=3).word() == 0x3211_0123
    assert mb.Element.of(mb.DOWN, 'r1', 'w0', 'w1', 'r0').word() == 0x3941
    assert mb.MbistConfig(enable=0xA, stop_on_fail=True, seg_words=0x1FFF).register_words()['cfg_mbist'] \
        == 0x001F_FF1A
    assert mb.MbistConfig(elements=0xF, background=1).register_words()['mbist_march'] == 0x1F

    # every field value that the registers hold comes back unchanged, reserved bits drop out
    rng = np.random.default_rng(7)
    for _ in range(200):
        words = {name: int(rng.integers(0, 1 << 32)) for name in mb.REGISTER_OFFSETS}
        decoded = mb.MbistConfig.from_words(words)
        again = decoded.register_words()
        assert mb.MbistConfig.from_words(again) == decoded
        assert again['cfg_mbist'] == words['cfg_mbist'] & 0x001F_FF1F
        assert again['mbist_mem2'] == words['mbist_mem2'] & 0x333F_1FFF
        assert again['mbist_march'] == words['mbist_march'] & 0x1F
        assert again['mbist_elem5'] == words['mbist_elem5'] & 0xFF71


@check
def checkerboard_words():
    cfg = mb.MbistConfig(background=mb.CHECKERBOARD)
    assert mb.background(cfg, 32, 0) == 0xAAAA_AAAA and mb.background(cfg, 32, 7) == 0x5555_5555
    assert mb.background(cfg, 5, 2) == 0b01010 and mb.background(cfg, 5, 3) == 0b10101
    assert mb.background(mb.MbistConfig(), 32, 3) == 0

    # w1 and r1 take the complement within the width, bits above it stay 0
    mbist = config({0: mb.Descriptor(words=4, width=6)}, background=mb.CHECKERBOARD)
    operations = mb.march_operations(mbist, 0, 0, 4)
    assert [(op.address, op.data) for op in operations[:4]] == [(0, 0x2A), (1, 0x15), (2, 0x2A), (3, 0x15)]
    assert [(op.address, op.write, op.data) for op in operations[4:6]] == [(0, False, 0x2A), (0, True, 0x15)]


# fit rules and segments

@check
def worked_examples():
    # keyon: four memories of 4,096 words at latency 2 and the reset program
    mbist = config({m: mb.Descriptor(latency=2) for m in range(4)})
    assert mb.keyon_edges(mbist) == 4 * (1 + 4096 * 10 + 2) == 163_852
    assert mb.slice_edges(wm.Config()) == 38_550
    assert mb.mbist_errors(mbist, wm.Config(mode=wm.MODE_KEYON, slices=5)) == []
    assert mb.refusal(wm.Config(mode=wm.MODE_KEYON, slices=4), mbist) == wm.ERR_CFG
    assert mb.refusal(wm.Config(mode=wm.MODE_KEYON, slices=5), mbist) == wm.ERR_NONE

    # one-slice: four memories of 4,096 words at latency 1, reset program and session
    mbist = config({m: mb.Descriptor() for m in range(4)})
    assert sum(mb.address_item_edges(mbist, m) for m in range(4)) == 200
    assert mb.march_item_edges(mbist, 0, 512) == 5_122
    assert mb.segment_count(mbist) == 32 and mb.one_slice_edges(mbist) == 5_322
    for op in (wm.OP_RUN, wm.OP_RUN_SLICE):
        assert mb.refusal(wm.Config(), mbist, op) == wm.ERR_NONE
    coarse = config({m: mb.Descriptor() for m in range(4)}, seg_words=4096)
    fine = config({m: mb.Descriptor() for m in range(4)}, seg_words=256)
    assert mb.segment_count(fine) == 64 and mb.mbist_segs(fine) == 63
    assert mb.one_slice_edges(coarse) == 41_162 and mb.segment_count(coarse) == 4
    for refused in (coarse, fine):
        for op in (wm.OP_RUN, wm.OP_RUN_SLICE):
            assert mb.refusal(wm.Config(), refused, op) == wm.ERR_CFG

    # STATUS.MBIST_SEGS follows the configuration
    assert mb.mbist_segs(mbist) == 32 and mb.mbist_segs(coarse) == 4
    assert mb.mbist_segs(config({0: mb.Descriptor()}, seg_words=48)) == 63


@check
def keyon_four_memories_simulated():
    # the worked example run whole: every read compared by the last shift edge of slice 4
    mbist = config({m: mb.Descriptor(latency=2) for m in range(4)})
    result = mb.run_session(mbist, wm.Config(mode=wm.MODE_KEYON, slices=5))
    assert result.complete and not result.mbist_fail() and not result.uncompared
    assert result.items[-1].end() == 163_852
    assert len(result.compares) == 4 * 4096 * 5
    last = result.compares[-1]
    assert last.op_edge == 163_852 and last.slice_index == 4
    assert len(result.issued) == 4 * 4096 * 10
    # last operation: memory 3, element 5 (r0), operation 0, address 4,095
    assert result.status2() == 0b11 | 3 << 3 | 5 << 5 | 4095 << 11


@check
def segment_limit():
    # memory 0 in 32 segments of 128 words, a second enabled memory adds the 33rd
    thirty_two = config({0: mb.Descriptor()}, seg_words=128)
    thirty_three = config({0: mb.Descriptor(), 1: mb.Descriptor(words=100)}, seg_words=128)
    assert mb.segment_count(thirty_two) == 32 and mb.segment_count(thirty_three) == 33
    assert mb.mbist_segs(thirty_three) == 33
    for op, cfg in ((wm.OP_RUN, wm.Config()), (wm.OP_RUN_SLICE, wm.Config()),
                    (wm.OP_RUN_SLICE, wm.Config(mode=wm.MODE_KEYON))):
        assert mb.refusal(cfg, thirty_two, op) == wm.ERR_NONE
        assert mb.refusal(cfg, thirty_three, op) == wm.ERR_CFG
        assert any('33 segments' in reason for reason in mb.config_errors(cfg, thirty_three, op))

    # keyon has no segment limit
    assert mb.refusal(wm.Config(mode=wm.MODE_KEYON, slices=2), thirty_three) == wm.ERR_NONE


@check
def keyon_fit_limit():
    # 10 words at latency 1: 1 + 100 + 1 = 102 edges = 17 x 6, or three slices of 17 x 2
    for slices, chain_len in ((1, 6), (3, 2)):
        cfg = keyon(slices, chain_len=chain_len)
        exact = config({0: mb.Descriptor(words=10)})
        short = config({0: mb.Descriptor(words=10, latency=2)})
        assert mb.keyon_edges(exact) == 102 == slices * mb.slice_edges(cfg)
        assert mb.refusal(cfg, exact) == wm.ERR_NONE
        assert mb.refusal(cfg, short) == wm.ERR_CFG

        result = mb.run_session(exact, cfg)
        assert result.complete and not result.uncompared and result.items[0].end() == 102
        # the last read, at the last operation edge, is compared at the slice's last shift edge
        load, last, _ = wm.slice_edges(cfg, slices - 1)
        assert result.compares[-1].edge == last and result.compares[-1].slice_index == slices - 1


@check
def one_slice_fit_limit():
    # 16 words: address test 1 + 16 + 1, segment of 8 words 1 + 80 + 1, one word 1 + 0 + L
    cfg = session(chain_len=6)
    exact = config({0: mb.Descriptor(words=16), 1: mb.Descriptor(words=1)}, seg_words=8)
    short = config({0: mb.Descriptor(words=16), 1: mb.Descriptor(words=1, latency=2)}, seg_words=8)
    assert mb.one_slice_edges(exact) == 102 == mb.slice_edges(cfg)
    assert mb.one_slice_edges(short) == 103
    for op in (wm.OP_RUN, wm.OP_RUN_SLICE):
        assert mb.refusal(cfg, exact, op) == wm.ERR_NONE
        assert mb.refusal(cfg, short, op) == wm.ERR_CFG

    # the longest segment item ends at the last shift edge, every read compared
    result = run_one(exact, cfg, 1)
    assert result.complete and not result.uncompared and result.items[-1].end() == 102
    assert result.compares[-1].edge == wm.slice_edges(cfg, 0)[1]


@check
def segment_map():
    # 100 words in 4 segments of 32, memory 1 off, 64 words in 2, one word in 1
    mbist = config({0: mb.Descriptor(words=100), 2: mb.Descriptor(words=64, latency=2),
                    3: mb.Descriptor(words=1, width=3)}, seg_words=32)
    table = [(0, 0, 0, 32), (1, 0, 32, 64), (2, 0, 64, 96), (3, 0, 96, 100), (4, 2, 0, 32), (5, 2, 32, 64),
             (6, 3, 0, 1)]
    assert [tuple(segment) for segment in mb.segments(mbist)] == table
    assert mb.mbist_segs(mbist) == 7

    cfg = session(chain_len=30)
    assert mb.refusal(cfg, mbist, wm.OP_RUN_SLICE) == wm.ERR_NONE
    for slice_index in range(32):
        number, memory, base, bound = table[slice_index % 7]
        result = run_one(mbist, cfg, slice_index)
        march = result.items[-1]
        assert march.memory == memory and not march.address_test
        assert sorted({op.address for op in march.operations}) == list(range(base, bound))
        assert len(march.operations) == (bound - base) * 10
        assert result.segment == number and (result.status2() >> 23) & 0x1F == number
        assert result.complete and not result.mbist_fail()

    # the sequencer's conditional subtractions give i mod S
    for count in range(1, 33):
        for slice_index in range(32):
            assert mb.segment_index_by_subtraction(slice_index, count) == slice_index % count


@check
def every_segment_reached():
    # a stuck cell in each segment, away from address 0 and the powers of two of the address test,
    # is found by exactly the slice indices that test its segment
    mbist = config({0: mb.Descriptor(words=100), 2: mb.Descriptor(words=64, latency=2),
                    3: mb.Descriptor(words=1, width=3)}, seg_words=32)
    cfg = session(chain_len=30)
    cells = [(0, 3), (0, 35), (0, 67), (0, 97), (2, 3), (2, 35), (3, 0)]
    for number, (memory, address) in enumerate(cells):
        fault = mb.StuckAt(memory, address, 1, 1)
        for slice_index in range(32):
            result = run_one(mbist, cfg, slice_index, faults=[fault])
            if slice_index % 7 == number:
                assert first_fields(result) == (memory, False, 1, 0, address, 0b10), (number, slice_index)
                assert result.fail_map() == 1 << slice_index and result.first_failure.slice_index == slice_index
            else:
                assert not result.mbist_fail(), (number, slice_index)


# fault-free memories

@check
def fault_free_memories_pass():
    rng = np.random.default_rng(11)
    memories = {0: mb.Descriptor(words=37, width=7, latency=1, group=0),
                1: mb.Descriptor(words=64, width=32, latency=2, group=1),
                2: mb.Descriptor(words=1, width=1, latency=2, group=2),
                3: mb.Descriptor(words=20, width=13, latency=1, group=3)}
    captures = [wm.Capture(), wm.Capture(launch=True), wm.Capture(stagger=True, pulses=(1, 2, 3, 4)),
                wm.Capture(group_mask=0b0101), wm.Capture(launch=True, group_mask=0b1010)]
    programs = [mb.MARCH_C_MINUS, MATS_PLUS, MARCH_X]
    runs = 0
    for background in (mb.SOLID, mb.CHECKERBOARD):
        for program in programs:
            for number, capture in enumerate(captures):
                phase = 0 if capture.launch else (0b0110 if number % 2 else 0b1001)
                mbist = config(memories, seg_words=16).with_program(program, background)
                initial = {m: rng.integers(0, 1 << 32, 64).tolist() for m in range(4)}
                cfg = keyon(4, chain_len=20, capture=capture, phase=phase)
                result = mb.run_session(mbist, cfg, initial=initial)
                reads = sum(not op.write for item in result.items for op in item.operations)
                assert not result.refused, result.refused
                assert result.complete and not result.mbist_fail() and len(result.compares) == reads
                for slice_index in (0, 3, 9):
                    result = run_one(mbist, session(chain_len=20, capture=capture, phase=phase), slice_index,
                                     initial=initial)
                    assert not result.refused, result.refused
                    assert result.complete and not result.mbist_fail() and result.passed()
                    runs += 1
    notes.append(f'fault-free: {runs} one-slice and {runs // 3} keyon sessions over both backgrounds, '
                 f'three programs, latency 1 and 2, LOC, LOS, stagger, group masks and shift phases')


# faults found by keyon and by one-slice sessions

def small_memory():
    return config({1: mb.Descriptor(words=64, width=8, latency=1, group=2)}, seg_words=16)


@check
def cell_faults_keyon():
    mbist = small_memory()
    cfg = keyon(2, chain_len=20)
    # march c- on a solid background, worked by hand for each fault
    cases = [
        (mb.StuckAt(1, 27, 3, 1), 1, 0, 27, 1 << 3),
        (mb.StuckAt(1, 27, 3, 0), 2, 0, 27, 1 << 3),
        (mb.Transition(1, 45, 6, rising=True), 2, 0, 45, 1 << 6),
        (mb.Transition(1, 45, 6, rising=False), 3, 0, 45, 1 << 6),
        (mb.Coupling(1, (10, 2), (22, 5), 'inversion', rising=True), 1, 0, 22, 1 << 5),
        (mb.Coupling(1, (22, 2), (10, 5), 'inversion', rising=True), 2, 0, 10, 1 << 5),
        (mb.Coupling(1, (10, 2), (22, 5), 'idempotent', rising=True, value=0), 4, 0, 22, 1 << 5),
        (mb.Coupling(1, (10, 2), (22, 5), 'state', state=1, value=0), 2, 0, 22, 1 << 5),
        (mb.Coupling(1, (30, 0), (30, 7), 'inversion', rising=False), 3, 0, 30, 1 << 7),
    ]
    for fault, step, index, address, bits in cases:
        result = mb.run_session(mbist, cfg, faults=[fault])
        assert first_fields(result) == (1, False, step, index, address, bits), (fault, first_fields(result))
        assert result.mbist_fail() and result.complete

    # a falling transition fault shows in an earlier element when the cell starts at 1
    result = mb.run_session(mbist, cfg, faults=[mb.Transition(1, 45, 6, rising=False)], initial=0xFF)
    assert first_fields(result) == (1, False, 1, 0, 45, 1 << 6)
    assert not mb.content_independent(mbist, cfg, faults=[mb.Transition(1, 45, 6, rising=False)])
    assert mb.content_independent(mbist, cfg, faults=[mb.StuckAt(1, 27, 3, 1)])
    notes.append('a falling transition fault is found by element 1 or 3 depending on the cell content '
                 'before the item, so a top-level test must fix that content or accept either element')


@check
def cell_faults_one_slice():
    # within one segment a one-slice session finds the fault as keyon does, other segments do not
    mbist = small_memory()
    cfg = session(chain_len=20)
    cases = [
        mb.StuckAt(1, 27, 3, 1),
        mb.Transition(1, 45, 6, rising=True),
        mb.Coupling(1, (21, 2), (22, 5), 'inversion', rising=True),
        mb.Coupling(1, (29, 2), (22, 5), 'idempotent', rising=True, value=0),
        mb.Coupling(1, (40, 1), (44, 1), 'state', state=1, value=0),
    ]
    for fault in cases:
        keyon_first = first_fields(mb.run_session(mbist, keyon(2, chain_len=20), faults=[fault]))
        address = keyon_first[4]
        for slice_index in range(32):
            result = run_one(mbist, cfg, slice_index, faults=[fault])
            if slice_index % 4 == address // 16:
                assert first_fields(result) == keyon_first, (fault, slice_index, first_fields(result))
                assert result.first_failure.slice_index == slice_index
            else:
                assert not result.mbist_fail(), (fault, slice_index)


@check
def cross_segment_coupling():
    # keyon finds coupling between segments, no one-slice session does
    mbist = small_memory()
    faults = [
        (mb.Coupling(1, (5, 3), (21, 3), 'inversion', rising=True), 1, 21),
        (mb.Coupling(1, (40, 0), (9, 0), 'idempotent', rising=True, value=1), 3, 9),
        (mb.Coupling(1, (53, 4), (38, 6), 'inversion', rising=False), 3, 38),
    ]
    for fault, step, victim in faults:
        assert fault.aggressor[0] // 16 != fault.victim[0] // 16
        result = mb.run_session(mbist, keyon(2, chain_len=20), faults=[fault])
        assert first_fields(result) == (1, False, step, 0, victim, 1 << fault.victim[1]), first_fields(result)
        for slice_index in range(32):
            assert not run_one(mbist, session(chain_len=20), slice_index, faults=[fault]).mbist_fail()


@check
def address_bit_faults():
    # every address bit stuck at 0 and at 1: keyon fails at r0 of element 1 at address 2^k, every
    # one-slice session at the read of address 0 of bit k in the address-line test
    for memory, words in ((1, 64), (3, 100)):
        mbist = config({0: mb.Descriptor(words=8), memory: mb.Descriptor(words=words, width=8, latency=2)},
                       seg_words=32)
        segments = mb.segment_count(mbist)
        for bit in range(mb.address_bits(words)):
            for value in (0, 1):
                fault = mb.AddressBit(memory, bit, value)
                result = mb.run_session(mbist, keyon(4, chain_len=30), faults=[fault])
                assert first_fields(result) == (memory, False, 1, 0, 1 << bit, 0xFF), (memory, bit, value)
                for slice_index in range(0, 32, 3):
                    result = run_one(mbist, session(chain_len=30), slice_index, faults=[fault])
                    assert first_fields(result) == (memory, True, bit, mb.ALT_READ_ZERO, 0, 0xFF)
                    assert result.status0() & 0b100 and result.segment == slice_index % segments
    assert mb.address_bits(100) == 7 and mb.address_bits(64) == 6 and mb.address_bits(1) == 0

    # bit 11 of a 4,096-word memory in two segments of 2,048 words
    mbist = config({0: mb.Descriptor(words=4096, width=32)}, seg_words=2048)
    for value in (0, 1):
        for slice_index in (0, 1):
            result = run_one(mbist, wm.Config(), slice_index, faults=[mb.AddressBit(0, 11, value)])
            assert first_fields(result) == (0, True, 11, mb.ALT_READ_ZERO, 0, 0xFFFF_FFFF)


@check
def read_path_faults():
    mbist = config({2: mb.Descriptor(words=16, width=8, latency=2, group=1)}, seg_words=8)
    cfg = keyon(1, chain_len=12)

    # a stuck bit of the second read stage fails the first read that expects the other value
    result = mb.run_session(mbist, cfg, faults=[mb.ReadStageStuck(2, 4, 1)])
    assert first_fields(result) == (2, False, 1, 0, 0, 1 << 4)
    result = mb.run_session(mbist, cfg, faults=[mb.ReadStageStuck(2, 4, 0)])
    assert first_fields(result) == (2, False, 2, 0, 0, 1 << 4)
    result = run_one(mbist, session(chain_len=12), 1, faults=[mb.ReadStageStuck(2, 4, 0)])
    assert first_fields(result) == (2, True, 0, mb.ALT_READ_ONES, 1, 1 << 4)
    result = run_one(mbist, session(chain_len=12), 1, faults=[mb.ReadStageStuck(2, 4, 1)])
    assert first_fields(result) == (2, True, 0, mb.ALT_READ_ZERO, 0, 1 << 4)

    # a second stage that holds at capture pulses fails a read compared at a capture pulse, and
    # with the group masked there is no capture pulse to miss
    checker = mbist.with_program(mb.MARCH_C_MINUS, mb.CHECKERBOARD)
    result = mb.run_session(checker, cfg, faults=[mb.ReadStageHold(2)])
    first = result.first_failure
    assert first is not None and first.op_edge is None and first.time % 2 == 0
    assert first.operation.edge % cfg.chain_len in (0, cfg.chain_len - 1)
    masked = keyon(1, chain_len=12, capture=wm.Capture(group_mask=0b0010))
    assert not mb.run_session(checker, masked, faults=[mb.ReadStageHold(2)]).mbist_fail()
    assert not mb.run_session(checker, cfg).mbist_fail()


# sequences, edges and the bus

@check
def custom_programs_hand_expanded():
    # mats+ on two memories of four 8-bit words, memory 0 at latency 1 and memory 2 at latency 2
    mbist = config({0: mb.Descriptor(words=4, width=8), 2: mb.Descriptor(words=4, width=8, latency=2)})
    mbist = mbist.with_program(MATS_PLUS)
    assert mb.read_rule_errors(mbist) == []
    mats = ([('w', a, 0x00, 0, 0) for a in range(4)]
            + [entry for a in range(4) for entry in (('r', a, 0x00, 1, 0), ('w', a, 0xFF, 1, 1))]
            + [entry for a in (3, 2, 1, 0) for entry in (('r', a, 0xFF, 2, 0), ('w', a, 0x00, 2, 1))])
    cfg = keyon(1)
    result = mb.run_session(mbist, cfg, trace=True)
    items = result.items
    assert [(item.memory, item.start, item.end()) for item in items] == [(0, 1, 22), (2, 23, 45)]
    for item, first_edge in ((items[0], 2), (items[1], 24)):
        listed = [(op.name(), op.address, op.data, op.step, op.index) for op in item.operations]
        assert listed == mats, listed
        assert [op.edge for op in item.operations] == list(range(first_edge, first_edge + 20))

    # the bus as each memory samples it: select edges idle, tails hold the last address and data
    bus = {sample.op_edge: sample for sample in result.bus}
    assert [bus[edge].sel for edge in (1, 2, 21, 22, 23, 24, 43, 44, 45)] == [0, 1, 1, 1, 0, 4, 4, 4, 4]
    assert (bus[1].we, bus[1].re, bus[1].addr, bus[1].wdata) == (0, 0, 0, 0)
    assert (bus[23].we, bus[23].re, bus[23].addr, bus[23].wdata) == (0, 0, 0, 0)
    assert (bus[8].we, bus[8].re, bus[8].addr, bus[8].wdata) == (0, 1, 1, None)
    assert (bus[9].we, bus[9].re, bus[9].addr, bus[9].wdata) == (1, 0, 1, 0xFF)
    assert (bus[21].we, bus[21].addr, bus[21].wdata) == (1, 0, 0x00)
    assert (bus[22].we, bus[22].re, bus[22].addr, bus[22].wdata, bus[22].held) == (0, 0, 0, 0x00, True)
    assert all((bus[edge].we, bus[edge].re, bus[edge].addr, bus[edge].held) == (0, 0, 0, True) for edge in (44, 45))
    for memory, first_edge, last_edge in ((0, 2, 22), (2, 24, 45)):
        samples = mb.select_samples(mbist, cfg, result, memory)
        assert [op_edge for _, _, op_edge, bit in samples if bit] == list(range(first_edge, last_edge + 1))

    # march x on a checkerboard of 4 bits: 0xA at even addresses, 0x5 at odd ones
    mbist = config({1: mb.Descriptor(words=4, width=4)}).with_program(MARCH_X, mb.CHECKERBOARD)
    background = [0xA, 0x5, 0xA, 0x5]
    march_x = ([('w', a, background[a]) for a in range(4)]
               + [entry for a in range(4) for entry in (('r', a, background[a]), ('w', a, background[a] ^ 0xF))]
               + [entry for a in (3, 2, 1, 0) for entry in (('r', a, background[a] ^ 0xF), ('w', a, background[a]))]
               + [('r', a, background[a]) for a in range(4)])
    result = mb.run_session(mbist, cfg)
    assert [(op.name(), op.address, op.data) for op in result.items[0].operations] == march_x
    assert result.items[0].end() == 1 + 24 + 1 and result.complete

    # programs that fail on a good memory are refused
    for bad in ((mb.Element.of(mb.UP, 'r0'),),
                (mb.Element.of(mb.UP, 'w0'), mb.Element.of(mb.UP, 'r1', 'w1')),
                (mb.Element.of(mb.UP, 'w1', 'r1', 'w0', 'r1'),)):
        refused = config({0: mb.Descriptor(words=4)}).with_program(bad)
        assert mb.read_rule_errors(refused) and mb.refusal(cfg, refused) == wm.ERR_CFG


@check
def one_slice_sequence():
    # address-line tests of memories 0, 1 and 3, then segment 3 (memory 3, addresses 4 to 7)
    mbist = config({0: mb.Descriptor(words=4, width=8), 1: mb.Descriptor(words=1, width=8, latency=2),
                    3: mb.Descriptor(words=8, width=8)}, seg_words=4)
    assert mb.segment_count(mbist) == 4 and mb.one_slice_edges(mbist) == 69
    result = run_one(mbist, session(), 3)
    assert [(item.memory, item.address_test, item.start, item.end()) for item in result.items] == \
        [(0, True, 1, 10), (1, True, 11, 13), (3, True, 14, 27), (3, False, 28, 69)]
    expected = [('w', 0, 0x00, 0, 0), ('w', 1, 0xFF, 0, 1), ('r', 0, 0x00, 0, 2), ('r', 1, 0xFF, 0, 3),
                ('w', 0, 0x00, 1, 0), ('w', 2, 0xFF, 1, 1), ('r', 0, 0x00, 1, 2), ('r', 2, 0xFF, 1, 3)]
    assert [(op.name(), op.address, op.data, op.step, op.index) for op in result.items[0].operations] == expected
    assert [op.edge for op in result.items[0].operations] == list(range(2, 10))
    assert [op.address for op in result.items[2].operations[1::4]] == [1, 2, 4]
    assert sorted({op.address for op in result.items[3].operations}) == [4, 5, 6, 7]
    assert result.complete and result.segment == 3
    assert result.status2() == 0b11 | 3 << 3 | 5 << 5 | 7 << 11 | 3 << 23


@check
def progress_while_running():
    # the one-slice sequence above: operation edge j is shift edge 5 + j in window 0, and 11 + j in
    # window 1 after the 6 capture cycles
    mbist = config({0: mb.Descriptor(words=4, width=8), 1: mb.Descriptor(words=1, width=8, latency=2),
                    3: mb.Descriptor(words=8, width=8)}, seg_words=4)
    cfg = session()
    result = run_one(mbist, cfg, 3)
    words = dict(mb.progress(cfg, result))
    assert sorted(words) == list(range(result.x0 + 1))
    segment = 3 << 23
    assert all(words[edge] == segment for edge in range(7))
    assert words[7] == segment | 0b101
    assert words[8] == segment | 0b101 | 1 << 9 | 1 << 11
    assert words[14] == segment | 0b101 | 1 << 5 | 3 << 9 | 2 << 11

    # memory 1 has one word and no operation, so the position stays on memory 0 until edge 20
    assert words[19] == words[14] and words[20] == segment | 0b101 | 3 << 3

    # the last read (edge 79) is compared at the tail edge 80, so COMPLETE may rise from 80 and must
    # by the compare's deadline 88
    assert mb.complete_window(cfg, result) == (80, 88)
    assert words[87] == result.status2() & ~0b10 and words[88] == result.status2()
    assert all(words[edge] == result.status2() for edge in range(88, result.x0 + 1))

    # every word is the last operation up to the edge, whatever the phase of the group. A session
    # aborted at edge a issues the operations before x0 = a + 2, so it ends with the position of edge
    # a + 1, and with COMPLETE when the last item ended by then
    sessions = [(config({0: mb.Descriptor(words=8, width=8)}), keyon(2, chain_len=4)),
                (config({0: mb.Descriptor(words=8, width=8)}), keyon(2, chain_len=4, phase=0b0001)),
                (config({0: mb.Descriptor(words=6, width=8), 3: mb.Descriptor(words=3, width=8, latency=2, group=1)}),
                 keyon(2, chain_len=4, capture=wm.Capture(pulses=(1, 3, 2, 2)), phase=0b0010))]
    for mbist, cfg in sessions:
        result = mb.run_session(mbist, cfg)
        words = dict(mb.progress(cfg, result))
        timeline = mb.Timeline(cfg)
        issued = [timeline.shift_edge(operation.edge)[3] for operation in result.issued]
        assert issued == sorted(issued) and len(set(issued)) == len(issued)
        assert result.complete and words[result.x0] == result.status2()
        for edge, word in words.items():
            count = sum(1 for issued_edge in issued if issued_edge <= edge)
            if count:
                operation = result.issued[count - 1]
                assert word & 0x7FFFFD == mb.status2_word(True, False, operation, 0), (edge, hex(word))
            else:
                assert word == 0
        first, last = mb.complete_window(cfg, result)
        assert first < last and all(words[edge] & 0b10 == (0b10 if edge >= last else 0) for edge in words)
        for edge in range(2, result.x0 - 2):
            aborted = mb.run_session(mbist, cfg, abort=edge)
            assert aborted.status2() & ~0b10 == words[edge + 1] & ~0b10, (edge, hex(aborted.status2()))
            assert aborted.complete == (edge + 1 >= first), edge

        # between the two slices the position holds
        last_shift = wm.slice_edges(cfg, 0)[1]
        load = wm.slice_edges(cfg, 1)[0]
        assert len({words[edge] for edge in range(last_shift, load + 1)}) == 1

    # a session cut before its last item ends has no window
    mbist, cfg = sessions[0]
    assert mb.complete_window(cfg, mb.run_session(mbist, cfg, abort=20)) is None

    # a refused session has no progress
    assert mb.progress(session(), run_one(config({0: mb.Descriptor(words=0)}), session(), 0)) == []


@check
def compare_edges():
    # 8 words at latency 1 in group 0, P = 16, C = 4, LOC trains of 2 pulses (W = 6)
    mbist = config({0: mb.Descriptor(words=8, width=8)})
    cfg = keyon(2, chain_len=4)
    result = mb.run_session(mbist, cfg)
    compares = {compare.operation.edge: compare for compare in result.compares}

    # r0 of address 1 at operation edge 12, the last shift of window 2 at edge 29, is compared at
    # the first capture pulse, edge 32
    assert compares[12].operation.address == 1 and not compares[12].operation.write
    assert (compares[12].edge, compares[12].time, compares[12].op_edge) == (32, 64, None)
    assert compares[12].deadline() == 40

    # group masked: at the next shift, edge 36. latency 2: at the second pulse, edge 33
    masked = mb.run_session(mbist, keyon(2, chain_len=4, capture=wm.Capture(group_mask=0b0001)))
    assert [(c.edge, c.op_edge) for c in masked.compares if c.operation.edge == 12] == [(36, 13)]
    slow = mb.run_session(config({0: mb.Descriptor(words=8, width=8, latency=2)}), cfg)
    assert [(c.edge, c.op_edge) for c in slow.compares if c.operation.edge == 12] == [(33, None)]

    # falling phase: the read at the falling edge 28.5 is compared at the rising pulse 32, and a
    # read compared at a shift edge samples on the falling edge before it
    falling = mb.run_session(mbist, keyon(2, chain_len=4, phase=0b0001))
    compare = next(c for c in falling.compares if c.operation.edge == 12)
    assert (compare.time, compare.edge) == (64, 32)
    compare = next(c for c in falling.compares if c.operation.edge == 10)
    assert (compare.time, compare.edge, compare.op_edge, compare.deadline()) == (2 * 28 - 1, 28, 11, 35)

    # r1 of address 2 at the last shift edge of slice 0 (edge 169) is compared at the first shift
    # of slice 1 (load 173, edge 174) and belongs to slice 1
    assert compares[68].operation.address == 2 and compares[68].operation.step == 4
    assert (compares[68].edge, compares[68].slice_index, compares[68].op_edge) == (174, 1, 69)
    assert wm.slice_edges(cfg, 0)[1] == 169


@check
def operation_edges_follow_timeline():
    # operation edges are the shift edges of the timeline in order, with each group's capture pulses
    # between windows and none between slices
    captures = [wm.Capture(), wm.Capture(launch=True, group_mask=0b0100),
                wm.Capture(stagger=True, pulses=(1, 2, 3, 4), group_mask=0b1000)]
    for capture in captures:
        cfg = keyon(3, chain_len=5, capture=capture, phase=0 if capture.launch else 0b0101)
        timeline = mb.Timeline(cfg)
        total = 3 * mb.slice_edges(cfg)
        window = capture.window()
        for group in range(4):
            edges = list(timeline.clock_edges(group, 1, total))
            times = [clock.time for clock in edges]
            assert times == sorted(set(times))
            assert [clock.op_edge for clock in edges if clock.op_edge is not None] == list(range(1, total + 1))
            falling = (cfg.phase >> group) & 1
            masked = (capture.group_mask >> group) & 1
            if masked:
                pulses = 0
            elif capture.launch:
                pulses = 1
            elif capture.stagger:
                pulses = capture.pulses[group]
            else:
                pulses = min(capture.pulses[group], capture.train_length())
            assert len(edges) - total == 3 * cfg.pats * pulses
            for position in range(3):
                load, last, _ = wm.slice_edges(cfg, position)
                shifts = [clock for clock in edges if clock.op_edge is not None and clock.position == position]
                expected = [load + w * (cfg.chain_len + window) + c + 1 for w in range(cfg.pats + 1)
                            for c in range(cfg.chain_len)]
                assert [clock.edge for clock in shifts] == expected and expected[-1] == last
                assert all(clock.time == 2 * clock.edge - falling for clock in shifts)
                for clock in edges:
                    if clock.op_edge is None and clock.position == position:
                        offset = (clock.edge - load - cfg.chain_len) % (cfg.chain_len + window)
                        assert clock.time % 2 == 0 and 1 <= offset <= window - 1


@check
def random_configurations():
    # every accepted random configuration runs each item whole, compares every read and passes on
    # good memories, and its items add up to the fit counts
    rng = np.random.default_rng(23)
    names = ('w0', 'w1')
    accepted = {True: 0, False: 0}
    for _ in range(60):
        memories = {}
        for memory in range(4):
            if rng.random() < 0.6:
                memories[memory] = mb.Descriptor(words=int(rng.integers(1, 90)), width=int(rng.integers(1, 33)),
                                                 latency=int(rng.integers(1, 3)), group=int(rng.integers(0, 4)))
        if not memories:
            memories[2] = mb.Descriptor(words=5, width=4)
        elements = [mb.Element.of(mb.UP, str(rng.choice(names)))]
        state = elements[0].operations()[0] - mb.W0
        for _ in range(int(rng.integers(0, 7))):
            ops = []
            for _ in range(int(rng.integers(1, 5))):
                if rng.random() < 0.5:
                    ops.append(f'r{state}')
                else:
                    state = int(rng.integers(0, 2))
                    ops.append(f'w{state}')
            elements.append(mb.Element.of(int(rng.integers(0, 2)), *ops))
        mbist = config(memories, seg_words=int(2 ** rng.integers(0, 7))).with_program(
            elements, int(rng.integers(0, 2)))
        assert mb.read_rule_errors(mbist) == []
        cfg = keyon(int(rng.integers(1, 5)), chain_len=int(rng.integers(5, 40)))
        result = mb.run_session(mbist, cfg)
        fits = mb.keyon_edges(mbist) <= cfg.slices * mb.slice_edges(cfg)
        assert bool(result.refused) == (not fits), result.refused
        accepted[fits] += 1
        if fits:
            assert result.items[-1].end() == mb.keyon_edges(mbist)
            assert result.complete and not result.mbist_fail() and not result.uncompared
        slice_index = int(rng.integers(0, 32))
        result = run_one(mbist, session(chain_len=cfg.chain_len), slice_index)
        fits = mb.segment_count(mbist) <= 32 and mb.one_slice_edges(mbist) <= mb.slice_edges(cfg)
        assert bool(result.refused) == (not fits), result.refused
        if fits:
            assert result.items[-1].end() <= mb.one_slice_edges(mbist)
            assert result.complete and not result.mbist_fail() and not result.uncompared
            assert result.segment == slice_index % mb.segment_count(mbist)
    assert accepted[True] >= 10 and accepted[False] >= 10, accepted


@check
def failures_stop_and_abort():
    mbist = config({0: mb.Descriptor(words=8, width=8)})
    cfg = keyon(2, chain_len=4)
    fault = [mb.StuckAt(0, 2, 0, 0)]

    # cell 2.0 stuck at 0 fails r1 of element 2 (operation edge 30, compared at 31, edge 78) in
    # slice 0 and r1 of element 4 (operation edge 68, compared in slice 1)
    result = mb.run_session(mbist, cfg, faults=fault)
    first = result.first_failure
    assert (first.operation.edge, first.edge, first.slice_index, first.deadline()) == (30, 78, 0, 86)
    assert sorted(result.failed_slices) == [0, 1] and result.fail_map() == 0b11
    assert result.failed_slices[1].operation.edge == 68
    assert result.status0() == 0x1041 and result.status1() == 1
    assert result.status_bits() == mb.STATUS_MBIST_FAIL | 1 << 21 and result.complete and not result.passed()
    assert result.predict == wm.predict(cfg) and result.slices_run == [0, 1]

    # stop on fail: x0 at the load of slice 1, the read at edge 169 is never compared
    stop = mb.run_session(config({0: mb.Descriptor(words=8, width=8)}, stop_on_fail=True), cfg, faults=fault)
    assert stop.x0 == 173 and stop.predict == 173 + 11 + 16 and stop.slices_run == [0]
    assert stop.fail_map() == 0b01 and not stop.complete
    assert [read.edge for read in stop.uncompared] == [68]
    assert stop.issued[-1].edge == 68
    assert stop.status2() == 0b01 | 4 << 5 | 2 << 11

    # a failure first seen in the last slice changes nothing: memory 1 runs wholly after memory 0
    two = config({0: mb.Descriptor(words=6, width=8), 1: mb.Descriptor(words=4, width=8)}, stop_on_fail=True)
    late = mb.run_session(two, cfg, faults=[mb.StuckAt(1, 3, 0, 1)])
    assert late.items[1].start == 63 and late.first_failure.operation.edge == 74
    assert late.fail_map() == 0b10 and late.x0 == late.undisturbed_x0 and late.complete

    # a logic mismatch in slice 0 with CFG_SESSION.STOP_ON_FAIL ends the memory test there
    logic = mb.run_session(mbist, keyon(2, chain_len=4, stop_on_fail=True), logic_fail=(0,))
    assert logic.x0 == 173 and not logic.complete and not logic.mbist_fail() and not logic.passed((0,))

    # abort at edge 50: x0 = 52 is a capture pulse, the read of operation edge 20 (edge 49) is issued
    # and not compared
    aborted = mb.run_session(mbist, cfg, abort=50)
    assert aborted.x0 == 52 and aborted.predict == 52 + 11 + 16 and not aborted.complete
    assert aborted.issued[-1].edge == 20 and [read.edge for read in aborted.uncompared] == [20]
    assert aborted.status2() == 0b01 | 1 << 5 | 5 << 11
    assert not mb.run_session(mbist, cfg, abort=3).issued

    # one-slice sessions ignore STOP_ON_FAIL
    one = run_one(config({0: mb.Descriptor(words=8, width=8)}, stop_on_fail=True), session(chain_len=6),
                  5, faults=fault)
    assert one.mbist_fail() and one.complete and one.fail_map() == 1 << 5 and one.first_failure.slice_index == 5


@check
def bus_inside_items():
    # capture pulses inside an item keep the memory selected with the address and data held;
    # before the first operation edge and after the last tail edge it is deselected
    mbist = config({0: mb.Descriptor(words=8, width=8), 3: mb.Descriptor(words=3, width=8, latency=2, group=1)})
    cfg = keyon(2, chain_len=4, capture=wm.Capture(pulses=(1, 3, 2, 2)), phase=0b0010)
    result = mb.run_session(mbist, cfg, trace=True)
    assert result.complete
    captures = [sample for sample in result.bus if sample.op_edge is None]
    assert captures
    previous = {}
    for sample in result.bus:
        if sample.sel:
            assert sample.sel == 1 << sample.memory
            if sample.held:
                assert (sample.we, sample.re) == (0, 0)
                assert (sample.addr, sample.wdata) == previous[sample.memory], sample
            previous[sample.memory] = (sample.addr, sample.wdata)
        else:
            assert (sample.we, sample.re, sample.addr, sample.wdata) == (0, 0, 0, 0)
    for memory in (0, 3):
        item = next(item for item in result.items if item.memory == memory)
        samples = mb.select_samples(mbist, cfg, result, memory)
        traced = [(sample.time, 1) for sample in result.bus if sample.memory == memory and sample.sel]
        assert [(time, 1) for time, _, _, bit in samples if bit] == traced
        group = mbist.memories[memory].group
        pulses = len(mb.Timeline(cfg).pulses[group])
        assert len(traced) == item.length() - 1 + pulses * sum(
            1 for op in range(item.start + 1, item.end()) if op % cfg.chain_len == 0
            and (op % mb.slice_edges(cfg)) != 0)
    assert any(sample.time % 2 for sample in result.bus if sample.memory == 3)


@check
def configuration_refusals():
    cfg = session()
    base = {0: mb.Descriptor(words=16, width=8)}

    def refused(mbist, op=wm.OP_RUN_SLICE, cfg=cfg):
        return mb.refusal(cfg, mbist, op) == wm.ERR_CFG

    assert not refused(config(base))
    for seg_words in (0, 3, 96, 6000):
        assert refused(config(base, seg_words=seg_words))
        assert refused(config(base, seg_words=seg_words), wm.OP_RUN, keyon(1))
        assert mb.mbist_segs(config(base, seg_words=seg_words)) == 63
    for seg_words in (1, 4096):
        assert not refused(config(base, seg_words=seg_words), wm.OP_RUN, keyon(1))
    for words, width, latency in ((0, 8, 1), (4097, 8, 1), (16, 0, 1), (16, 33, 1), (16, 8, 0), (16, 8, 3)):
        assert refused(config({0: mb.Descriptor(words=words, width=width, latency=latency)}))
    for words, width, latency in ((1, 1, 1), (16, 32, 2)):
        assert not refused(config({0: mb.Descriptor(words=words, width=width, latency=latency)}))

    # a disabled descriptor is never checked
    loose = config(base)
    loose.memories[2] = mb.Descriptor(words=0, width=40, latency=0)
    assert not refused(loose)

    # elements and their operation counts, only below ELEMENTS
    for count in (0, 9, 15):
        assert refused(config(base, elements=count))
    eight = config(base).with_program([mb.Element.of(mb.UP, 'w0', 'r0', 'w1', 'r1')] * 8)
    assert eight.ops_total() == 32 and not refused(eight, cfg=session(chain_len=150))
    for ops in (0, 5, 7):
        program = list(mb.MARCH_C_MINUS) + [mb.Element(count=ops), mb.Element(count=ops)]
        assert refused(config(base, elements=8, program=program))
        assert not refused(config(base, elements=6, program=program))

    # the refusal is ERR = CFG for RUN and RUN_SLICE, and nothing for the other commands
    bad = config(base, seg_words=0)
    assert mb.mbist_errors(bad, cfg, wm.OP_ABORT) == [] and mb.mbist_errors(bad, cfg, wm.OP_CLEAR) == []
    result = mb.run_session(bad, cfg, wm.OP_RUN_SLICE)
    assert result.err() == wm.ERR_CFG and not result.items and not result.issued


def main(argv):
    return wtn_checks.run(checks, notes, set(argv[1:]))


if __name__ == '__main__':
    sys.exit(main(sys.argv))
