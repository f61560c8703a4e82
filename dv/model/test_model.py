#!/usr/bin/env python3
import functools
import json
import random
import re
import subprocess
import sys
import tempfile
import zlib
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import wtn_gf as gf  # noqa: E402
import wtn_checks  # noqa: E402
import wtn_model as wm  # noqa: E402

SESSION_STEPS = 32 * 1025 * 150
SLICE_LIMIT = 40200
KEYON_LIMIT = 1290000
LOS_SLICE_PREDICT = 39354
LOS_KEYON_PREDICT = 1258336

checks = []
notes = []


def check(function):
    checks.append(function)
    return function


def bitwise_crc32(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


# crc and records

@check
def crc_known_vectors():
    assert zlib.crc32(b'123456789') == 0xCBF43926
    assert bitwise_crc32(b'123456789') == 0xCBF43926
    assert wm.crc32_words([]) == 0
    assert wm.crc32_words([0x34333231, 0x38373635]) == bitwise_crc32(b'12345678')
    rng = random.Random(5)
    for _ in range(50):
        words = [rng.getrandbits(32) for _ in range(rng.randint(1, 7))]
        data = b''.join(word.to_bytes(4, 'little') for word in words)
        assert wm.crc32_words(words) == bitwise_crc32(data)


@check
def otp_record_layout():
    mask = np.zeros(wm.CHAINS, dtype=np.uint8)
    mask[[0, 31, 32, 159]] = 1
    words = wm.record_set(0x0123456789ABCDEF, mask, 0xFEDCBA9876543210, [0x1111222233334444, 5])
    assert [words[offset] for offset in range(8)][:7] == [
        0x89ABCDEF, 0x01234567, 0x80000001, 0x00000001, 0, 0, 0x80000000]
    assert words[7] == bitwise_crc32(b''.join(words[offset].to_bytes(4, 'little') for offset in range(7)))
    assert words[8] == 0x76543210 and words[9] == 0xFEDCBA98
    assert words[10] == bitwise_crc32(bytes.fromhex('10325476' '98badcfe'))
    assert words[16] == 0x33334444 and words[17] == 0x11112222 and words[19] == 5 and words[20] == 0
    assert max(words) < 256 and len(words) == 17

    with tempfile.TemporaryDirectory() as folder:
        path = Path(folder) / 'otp.hex'
        wm.write_image(path, 0x400, {3: words})
        image = {}
        address = None
        for line in path.read_text().split():
            if line.startswith('@'):
                address = int(line[1:], 16)
            else:
                image[address] = int(line, 16)
                address += 1
    start = 0x100 + 3 * wm.OTP_SET_WORDS
    assert all(image[start + offset] == value for offset, value in words.items())
    assert len(image) == len(words)


# prpg

@check
def prpg_polynomial_primitive():
    assert gf.PRPG_POLY.is_primitive()
    matrix = gf.prpg_matrix()
    identity = np.eye(64, dtype=np.uint8)
    assert np.array_equal(gf.matrix_power(matrix, gf.ORDER), identity)
    product = 1
    for prime in gf.ORDER_PRIMES:
        product *= prime
        assert not np.array_equal(gf.matrix_power(matrix, gf.ORDER // prime), identity)
    assert product == gf.ORDER


@check
def prpg_step_matches_matrix():
    rng = random.Random(9)
    matrix = gf.prpg_matrix()
    for _ in range(4):
        seed = rng.getrandbits(64) | 1
        count = rng.randint(1, 3000)
        state = seed
        for _ in range(count):
            state = wm.prpg_step(state)
        bits = np.array([(seed >> bit) & 1 for bit in range(64)], dtype=np.int64)
        after = (gf.matrix_power(matrix, count).astype(np.int64) @ bits) & 1
        assert state == sum(int(value) << bit for bit, value in enumerate(after))


@check
def prpg_period_reduced():
    # order of the step map on a state, from the factors of 2^64-1 by repeated squaring
    matrix = gf.prpg_matrix()
    seed = 0x8000_0000_0000_0001
    bits = np.array([(seed >> bit) & 1 for bit in range(64)], dtype=np.int64)
    assert np.array_equal((gf.matrix_power(matrix, gf.ORDER).astype(np.int64) @ bits) & 1, bits)
    for prime in gf.ORDER_PRIMES:
        assert not np.array_equal((gf.matrix_power(matrix, gf.ORDER // prime).astype(np.int64) @ bits) & 1, bits)


@check
def scan_in_stream_bits():
    table = wm.tables()['prpg']
    seed = 0xC0FF_EE12_3456_789A
    stream = wm.scan_in_stream(seed, 300)
    state = seed
    for step in range(300):
        for chain in (0, 1, 77, 159):
            a, b, c = (int(stage) for stage in table[chain])
            assert stream[step, chain] == ((state >> a) ^ (state >> b) ^ (state >> c)) & 1
        state = wm.prpg_step(state)


# misr

@check
def misr_linearity():
    rng = np.random.default_rng(3)
    first = rng.integers(0, 1 << 63, 500, dtype=np.int64).astype(np.uint64) * np.uint64(2) + np.uint64(1)
    second = rng.integers(0, 1 << 63, 500, dtype=np.int64).astype(np.uint64)
    a, _ = wm.misr_run(0, first)
    b, _ = wm.misr_run(0, second)
    c, _ = wm.misr_run(0, first ^ second)
    assert c == a ^ b and a != b

    start = 0x8000_0000_0000_0000
    value = start
    for word in first.tolist():
        value = wm.misr_step(value, word)
    assert wm.misr_run(start, first)[0] == value


@check
def misr_is_field_arithmetic():
    # M' = x.M + D in GF(2)[x]/(x^64 + x^4 + x^3 + x + 1), the same modulus as the prpg
    rng = np.random.default_rng(4)
    words = rng.integers(0, 1 << 63, 200, dtype=np.int64).astype(np.uint64) * np.uint64(2)
    field = gf.field()
    x = gf.element(2)
    total = field(0)
    for word in words.tolist():
        total = total * x + gf.element(word)
    assert wm.misr_run(0, words)[0] == int(total)


@check
def compactor_matches_definition():
    rng = np.random.default_rng(8)
    table = wm.tables()['compactor']
    unload = rng.integers(0, 2, (20, wm.CHAINS), dtype=np.uint8)
    mask = rng.integers(0, 2, wm.CHAINS, dtype=np.uint8)
    words = wm.compact(unload, mask)
    for row in range(20):
        expected = 0
        for chain in range(wm.CHAINS):
            if unload[row, chain] and not mask[chain]:
                for bit in table[chain]:
                    expected ^= 1 << int(bit)
        assert int(words[row]) == expected


# tables

@check
def table_sanity():
    tables = wm.tables()
    compactor = tables['compactor']
    assert all(len(set(row.tolist())) == 3 for row in compactor)
    assert len({tuple(sorted(row.tolist())) for row in compactor}) == wm.CHAINS
    load = np.bincount(compactor.ravel(), minlength=64)
    assert load.max() <= 8, f'{load.max()} chains on one MISR input'
    assert all(len(set(row.tolist())) == 3 for row in tables['prpg'])
    package = wm.read_tables_pkg()
    assert np.array_equal(package['PRPG_SHIFTER'], tables['prpg'])
    assert np.array_equal(package['SPACE_COMPACTOR'], compactor)
    notes.append(f'compactor: largest MISR input fan-in {load.max()}, smallest {load.min()}')


@check
def discrete_log_known_exponents():
    rng = random.Random(11)
    exponents = [0, 1, 2, 63, 64, 12345, (1 << 40) + 7, gf.ORDER - 1, gf.ORDER // 3, gf.ORDER // 6700417]
    exponents += [rng.randrange(gf.ORDER) for _ in range(6)]
    values = [int(gf.element(2) ** exponent) for exponent in exponents]
    assert gf.log_x(values) == [exponent % gf.ORDER for exponent in exponents]


@check
def phase_shifter_separation():
    unit = np.zeros(64, dtype=np.uint8)
    unit[0] = 1
    table = wm.tables()['prpg']
    phases = gf.shifter_phases(table)
    for chain in range(wm.CHAINS):
        functional = np.zeros(64, dtype=np.uint8)
        for stage in table[chain]:
            functional[stage] ^= 1
        assert np.array_equal(gf.functional_after(phases[chain], unit), functional), chain
    separation = gf.min_separation(phases)
    notes.append(f'prpg shifter: smallest separation {separation:,} steps (required above {SESSION_STEPS:,})')
    assert separation > SESSION_STEPS


# predict and configuration

@check
def predict_budgets():
    one = wm.Config(mode=wm.MODE_SLICE, pats=256, chain_len=150)
    keyon = wm.Config(mode=wm.MODE_KEYON, slices=32, pats=256, chain_len=150)
    assert one.capture.window() == 6
    single = wm.predict(one)
    session = wm.predict(keyon)
    notes.append(f'PREDICT 256 x 150, one slice: {single:,} (limit {SLICE_LIMIT:,})')
    notes.append(f'PREDICT 32 x 256 x 150 KEYON: {session:,} (limit {KEYON_LIMIT:,})')
    assert single == 40122 and session == 1282912
    assert single <= SLICE_LIMIT and session <= KEYON_LIMIT

    # timeline: exit from the boundary after the last slice, E = x0 + 11 + reset_hold
    for config in (one, keyon):
        count = config.slices if config.mode == wm.MODE_KEYON else 1
        load, last, _ = wm.slice_edges(config, count - 1)
        assert load == wm.K_ENTER + (count - 1) * wm.slice_length(config)
        assert last + wm.K_SLICE + wm.K_EXIT_FIXED + config.reset_hold == wm.predict(config)
        edges = wm.exit_edges(config, last + wm.K_SLICE)
        assert edges['end'] == wm.predict(config)
        assert edges['reset'] < edges['test_off'] < edges['iso_off'] < edges['end']


@check
def configuration_checks():
    good = wm.Config()
    assert wm.config_errors(good) == []
    assert wm.config_errors(wm.Config(mode=wm.MODE_KEYON, slices=32, pats=1024, chain_len=150)) == []
    refused = [
        wm.Config(mode=2),
        wm.Config(mode=wm.MODE_KEYON, slices=0),
        wm.Config(mode=wm.MODE_KEYON, slices=33),
        wm.Config(pats=17),
        wm.Config(pats=0),
        wm.Config(pats=1040),
        wm.Config(chain_len=0),
        wm.Config(chain_len=151),
        wm.Config(capture=wm.Capture((2, 0, 2, 2))),
        wm.Config(capture=wm.Capture((2, 5, 2, 2))),
        wm.Config(capture=wm.Capture((2, 2, 2, 2), 0xF)),
        wm.Config(reset_hold=0),
        wm.Config(qtimeout=0),
        wm.Config(pready_timeout=0),
        wm.Config(mode=wm.MODE_KEYON, slices=2, pats=16, chain_len=1),
        wm.Config(pats=16, chain_len=1, diag_enable=True),
    ]
    for config in refused:
        assert wm.config_errors(config), config
    # slice mode ignores SLICES, and one KEYON slice has no prefetch to fit
    assert wm.config_errors(wm.Config(mode=wm.MODE_SLICE, slices=0)) == []
    assert wm.config_errors(wm.Config(mode=wm.MODE_KEYON, slices=1, pats=16, chain_len=1)) == []

    # budget edges: (retries+1) x 11 x (timeout+2) + 16 for a slice, x 3 for an interval
    config = wm.Config(mode=wm.MODE_KEYON, slices=2, pats=16, chain_len=20, otp_retries=0, pready_timeout=1)
    assert wm.slice_length(config) == 17 * 20 + 16 * 6 + 4 and wm.record_budget(config) == 49
    config.pready_timeout = 40
    assert wm.record_budget(config) == 478 and wm.slice_length(config) < 478
    assert wm.config_errors(config)
    config = wm.Config(pats=16, chain_len=1, diag_enable=True, otp_retries=0, pready_timeout=1)
    assert 16 * 7 >= wm.interval_budget(config) and wm.config_errors(config) == []


@check
def register_words():
    config = wm.Config(mode=wm.MODE_KEYON, slices=32, pats=1024, chain_len=150, stop_on_fail=True,
                       capture=wm.Capture((1, 2, 3, 4), 0b0101, True))
    words = config.register_words()
    assert words['cfg_session'] == (1 | 1 << 2 | 32 << 4 | 1024 << 10 | 150 << 24)
    assert words['cfg_capture'] == (0x4321 | 0b0101 << 16 | 1 << 20)
    assert wm.Config().register_words()['cfg_qch'] == (3 | 16 << 8 | 16 << 16)
    assert wm.command_word(wm.OP_RUN_SLICE, 7) == 0x702


@check
def capture_schedule():
    together = wm.Capture((1, 2, 3, 4))
    assert together.schedule() == [(3,), (2, 3), (1, 2, 3), (0, 1, 2, 3)]
    assert together.window() == 8
    staggered = wm.Capture((2, 1, 4, 3), 0b0100, True)
    assert staggered.schedule() == [(0,), (0,), (1,), (3,), (3,), (3,)]
    assert staggered.window() == 10
    import cut_kyupy
    for capture in (together, staggered, wm.Capture((2, 2, 2, 2), 0b1010)):
        assert capture.schedule() == cut_kyupy.pulse_schedule(capture.pulses, capture.group_mask, capture.stagger)


# launch-on-shift configuration

@check
def los_predict():
    one = wm.Config(capture=wm.Capture(launch=True))
    keyon = wm.Config(mode=wm.MODE_KEYON, slices=32, capture=wm.Capture(launch=True))
    assert one.capture.window() == 3 and one.capture.train_length() == 1
    single = wm.predict(one)
    session = wm.predict(keyon)
    notes.append(f'PREDICT 256 x 150 LOS, one slice: {single:,}; 32-slice KEYON: {session:,}')
    assert single == LOS_SLICE_PREDICT and session == LOS_KEYON_PREDICT
    assert wm.slice_length(one) == 257 * 150 + 256 * 3 + wm.K_SLICE

    # the last shift edge a of window w is s + w(C+3) + C, the next shift a + 4
    load, last, _ = wm.slice_edges(keyon, 31)
    assert load == wm.K_ENTER + 31 * wm.slice_length(keyon)
    assert last == load + 257 * 150 + 256 * 3
    assert last + wm.K_SLICE + wm.K_EXIT_FIXED + keyon.reset_hold == session


@check
def los_configuration_checks():
    assert wm.config_errors(wm.Config(capture=wm.Capture(launch=True))) == []
    assert wm.config_errors(wm.Config(capture=wm.Capture((1, 1, 1, 1), 0b0111, False, True))) == []
    refused = [
        wm.Capture((2, 2, 2, 2), 0, True, True),
        wm.Capture((1, 1, 1, 1), 0b1110, True, True),
        wm.Capture((2, 0, 2, 2), 0, False, True),
        wm.Capture((2, 2, 5, 2), 0, False, True),
        wm.Capture((0, 2, 2, 2), 0b0001, False, True),
        wm.Capture((2, 2, 2, 2), 0xF, False, True),
    ]
    for capture in refused:
        assert wm.config_errors(wm.Config(capture=capture)), capture
    assert wm.config_errors(wm.Config(capture=wm.Capture(stagger=True))) == []

    # prefetch budget (retries+1) x 11 x (timeout+2) + 16 against (P+1)C + PW + 4 with W = 3
    config = wm.Config(mode=wm.MODE_KEYON, slices=2, pats=16, chain_len=20, otp_retries=0, pready_timeout=32,
                       capture=wm.Capture(launch=True))
    assert wm.slice_length(config) == 17 * 20 + 16 * 3 + 4 == 392 and wm.record_budget(config) == 390
    assert wm.config_errors(config) == []
    config.pready_timeout = 33
    assert wm.record_budget(config) == 401 and wm.config_errors(config)
    config.capture = wm.Capture()
    assert wm.config_errors(config) == []

    # diagnostic interval 16 x (C+W) against (retries+1) x 3 x (timeout+2) + 16
    config = wm.Config(pats=16, chain_len=1, diag_enable=True, otp_retries=0, pready_timeout=14,
                       capture=wm.Capture(launch=True))
    assert wm.interval_budget(config) == 64 and wm.config_errors(config) == []
    config.pready_timeout = 15
    assert wm.config_errors(config)
    config.capture = wm.Capture()
    assert wm.config_errors(config) == []


@check
def los_register_word():
    header = (HERE.parents[1] / 'sw' / 'wtn_regs.h').read_text()
    shift = int(re.search(r'WTN_CFG_CAPTURE_LAUNCH_SHIFT\s+(\d+)u', header).group(1))
    assert shift == 21
    assert wm.Config().register_words()['cfg_capture'] == 0x2222
    words = wm.Config(capture=wm.Capture((1, 2, 3, 4), 0b1001, False, True)).register_words()
    assert words['cfg_capture'] == 0x4321 | 0b1001 << 16 | 1 << 21
    words = wm.Config(capture=wm.Capture((4, 4, 4, 4), 0, True, True)).register_words()
    assert words['cfg_capture'] == 0x4444 | 1 << 20 | 1 << 21


@check
def los_schedule():
    import cut_kyupy
    capture = wm.Capture((1, 2, 3, 4), 0b0101, False, True)
    assert capture.schedule() == [(1, 3)]
    assert capture.train_length() == 1 and capture.window() == 3
    assert capture.loc_train_length() == 4
    assert wm.Capture(launch=True).schedule() == [(0, 1, 2, 3)]
    assert wm.Capture((4, 1, 1, 1), 0b1110, False, True).schedule() == [(0,)]

    # the LOS train is the LOC train of one pulse per unmasked group
    for mask in range(15):
        los = wm.Capture((3, 1, 4, 2), mask, False, True)
        assert los.schedule() == cut_kyupy.pulse_schedule((1, 1, 1, 1), mask, False)


# shift and unload bookkeeping with a transparent core

class TransparentModel(wm.ResponseModel):
    def _capture(self, loaded, capture, tp_en=None):
        return loaded.copy(), None


@check
def unload_order_full_length():
    model = TransparentModel()
    config = wm.Config(pats=16, chain_len=150)
    mask = np.zeros(wm.CHAINS, dtype=np.uint8)
    seed = 0x1234_5678_9ABC_DEF1
    result = model.run_session([(seed, mask)], config, keep_unload=True)[0]
    stream = wm.scan_in_stream(seed, 17 * 150)
    assert np.array_equal(result.unload, stream[:16 * 150])
    assert result.signature == wm.misr_run(0, wm.compact(stream[:16 * 150], mask))[0]


@check
def unload_order_short_chain():
    # with no capture effect the chains form one 150-cell shift register over the whole stream
    model = TransparentModel()
    for length in (1, 7, 149):
        config = wm.Config(pats=16, chain_len=length)
        mask = np.zeros(wm.CHAINS, dtype=np.uint8)
        before = np.random.default_rng(length).integers(0, 2, (wm.CHAINS, 150), dtype=np.uint8)
        seed = 0xABCD_0000_0000_0001 + length
        result = model.run_session([(seed, mask)], config, before=before, keep_unload=True)[0]
        stream = wm.scan_in_stream(seed, 17 * length)
        for step in range(16 * length):
            shift = length + step
            expected = stream[shift - 150] if shift >= 150 else before[:, 149 - shift]
            assert np.array_equal(result.unload[step], expected), (length, step)
        for cell in range(150):
            shift = 17 * length - 1 - cell
            expected = stream[shift] if shift >= 0 else before[:, cell - 17 * length]
            assert np.array_equal(result.final_state[:, cell], expected), (length, cell)


# kyupy

def _compiled_matches_kyupy(cut, rng):
    import wtn_sim4
    logic = cut._sim(4)
    start = rng.integers(0, 256, logic.c.shape, dtype=np.uint8)
    outputs = logic.c_locs[logic.ops[:, 1]]
    logic.c[...] = start
    logic.c_prop()
    expected = logic.c[outputs].copy()
    logic.c[...] = start
    wtn_sim4.prop4(logic.ops, logic.c_locs, logic.c)
    assert np.array_equal(logic.c[outputs], expected)


@check
def compiled_kyupy_matches_kyupy():
    import cut_kyupy
    _compiled_matches_kyupy(cut_kyupy.CutSim(patterns=16), np.random.default_rng(21))


@check
def four_valued_covers_two_valued():
    import cut_kyupy
    import wtn_sim4
    rng = np.random.default_rng(22)
    state = rng.integers(0, 2, (8, wm.CHAINS, 150), dtype=np.uint8)
    four = wtn_sim4.fast_cut(8).capture(state, (2, 3, 1, 2), 0, False, probe=None)
    two = cut_kyupy.CutSim(patterns=8).capture(state, (2, 3, 1, 2), 0, False, probe=rng.integers(0, 1 << 16))
    known = four != cut_kyupy.X
    assert np.array_equal(four[known], two[known])
    unknown_chains = sorted(set(np.nonzero(~known)[1].tolist()))
    assert set(unknown_chains) <= set(cut_kyupy.X_CHAINS), unknown_chains
    notes.append(f'four-valued capture: X only in chains {unknown_chains}')


@check
def unmasked_x_chain_is_refused():
    model = wm.ResponseModel(batch=16)
    mask = np.ones(wm.CHAINS, dtype=np.uint8)
    mask[model.x_chains()[0]] = 0
    try:
        model.run_session([(0x55, mask)], wm.Config(pats=16, chain_len=150))
    except wm.XError:
        return
    raise AssertionError('X on an unmasked chain was not reported')


# compiled simulators shared by the launch-on-shift checks, which cost seconds to build
SHARED_BATCH = 64
shared_sims = {}


def shared_sim(kind, patterns=SHARED_BATCH):
    import wtn_sim4
    if (kind, patterns) not in shared_sims:
        build = wtn_sim4.fast_scan if kind == 'scan' else wtn_sim4.fast_cut
        shared_sims[kind, patterns] = build(patterns)
    return shared_sims[kind, patterns]


def with_shared_sims(model):
    model.batch = SHARED_BATCH
    model.scan_single_max = 1
    model._cut, model._single = shared_sim('capture'), shared_sim('capture', 1)
    model._scan, model._scan_single = shared_sim('scan'), shared_sim('scan', 1)
    return model


@check
def compiled_scan_netlist_matches_kyupy():
    import cut_kyupy
    import wtn_sim4
    cut = cut_kyupy.ScanSim(patterns=16)
    logic = cut._sim(4)
    rng = np.random.default_rng(23)
    _compiled_matches_kyupy(cut, rng)

    # and through the shift of a state with X cells, kyupy first
    state = rng.integers(0, 2, (16, wm.CHAINS, 150), dtype=np.uint8)
    state[:, list(cut_kyupy.X_CHAINS), -9:] = cut_kyupy.X
    scan_in = rng.integers(0, 2, (16, wm.CHAINS), dtype=np.uint8)
    interpreted = cut.shift(state, scan_in)
    wtn_sim4.compile_sim(logic)
    assert np.array_equal(interpreted, cut.shift(state, scan_in))


@check
def scan_netlist_shift():
    # every group shifts one cell with dom_se = 1, X cells and all
    import cut_kyupy
    rng = np.random.default_rng(24)
    state = rng.integers(0, 2, (SHARED_BATCH, wm.CHAINS, 150), dtype=np.uint8)
    for chain, cell in cut_kyupy.X_CELLS:
        state[:, chain, cell] = cut_kyupy.X
    state[5, 17, 40] = cut_kyupy.X
    scan_in = rng.integers(0, 2, (SHARED_BATCH, wm.CHAINS), dtype=np.uint8)
    launched = shared_sim('scan').shift(state, scan_in)
    for pattern in range(SHARED_BATCH):
        assert np.array_equal(launched[pattern], wm.shifted(state[pattern], scan_in[pattern][None])), pattern


class LaunchProbe(wm.ResponseModel):
    """Records the states before and after every launch and the responses."""

    def __init__(self, corrupt=False):
        super().__init__()
        with_shared_sims(self)
        self.corrupt = corrupt
        self.firsts = []
        self.launched = []
        self.responses = []

    def _launch(self, first, scan_in, tp_en=None):
        launched = super()._launch(first, scan_in, tp_en)
        if self.corrupt:
            launched[-1, 3, 0] ^= 1
        self.firsts.append(first.copy())
        self.launched.append(launched.copy())
        return launched

    def _los_capture(self, first, launched, capture, tp_en=None):
        response, samples = super()._los_capture(first, launched, capture, tp_en)
        self.responses.append(response.copy())
        return response, samples


@check
def los_launch_state_from_scan_path():
    mask = np.zeros(wm.CHAINS, dtype=np.uint8)
    mask[list(wm.ResponseModel().x_chains())] = 1
    for length in (150, 1):
        config = wm.Config(pats=16, chain_len=length, capture=wm.Capture((2, 2, 2, 2), 0b0100, False, True))
        seed = 0x5EED_0000_0000_0001 + length
        model = LaunchProbe()
        before = model.reset_state()
        before[:, :length] = np.random.default_rng(length).integers(0, 2, (wm.CHAINS, length), dtype=np.uint8)
        result = model.run_session([(seed, mask)], config, before=before, keep_unload=True)[0]

        # full chains launch twice, first with the outgoing cell at X
        if length == 150:
            assert len(model.firsts) == 2 and (model.firsts[0][:, :, -1] == 2).all()
            firsts, launched, responses = model.firsts[1], model.launched[1], model.responses[0]
        else:
            firsts, launched, responses = (np.concatenate(part) for part in
                                           (model.firsts, model.launched, model.responses))
        assert firsts.shape[0] == 16 and launched.shape[0] == 16 and responses.shape[0] == 16

        # the launch state is the stream's load of the window
        stream = wm.scan_in_stream(seed, 17 * length)
        state = before
        for pattern in range(16):
            loaded = wm.shifted(state, stream[pattern * length:(pattern + 1) * length])
            assert np.array_equal(launched[pattern], loaded), (length, pattern)
            state = responses[pattern]

        # the state before the launch: the slice's start state, then the previous response
        previous = [before] + list(responses[:-1])
        for pattern in range(16):
            expected = wm.shifted(previous[pattern], stream[pattern * length:(pattern + 1) * length - 1])
            assert np.array_equal(firsts[pattern], expected), (length, pattern)
        if length == 1:
            assert np.array_equal(firsts[0], before)
        assert result.unload.shape == (16 * length, wm.CHAINS)

    # a launch state that differs from the stream is an error of the model
    model = LaunchProbe(corrupt=True)
    for length in (150, 1):
        config = wm.Config(pats=16, chain_len=length, capture=wm.Capture(launch=True))
        try:
            model.run_session([(0x77, mask)], config)
        except wm.ModelError:
            continue
        raise AssertionError(f'a corrupted launch state at C = {length} was not reported')


@check
def los_equals_single_pulse_loc():
    # fault-free, a LOS capture of the launch state is a LOC capture of one pulse per unmasked group
    import cut_kyupy
    rng = np.random.default_rng(25)
    state = rng.integers(0, 2, (SHARED_BATCH, wm.CHAINS, 150), dtype=np.uint8)
    for chain, cell in cut_kyupy.X_CELLS:
        state[:, chain, cell] = cut_kyupy.X
    scan = shared_sim('scan')
    capture_cut = shared_sim('capture')
    for mask in (0, 0b0001, 0b0110, 0b1011, 0b0111):
        los = wm.Capture((3, 4, 2, 1), mask, False, True)
        response = scan.clock(state, los.schedule())
        single = capture_cut.capture(state, (1, 1, 1, 1), mask, False)
        assert np.array_equal(response, single), mask
        for group in range(wm.GROUPS):
            span = slice(group * 40, (group + 1) * 40)
            if (mask >> group) & 1:
                assert np.array_equal(response[:, span], state[:, span]), (mask, group)
            else:
                assert not np.array_equal(response[:, span], state[:, span]), (mask, group)

    # whole slices: LOS signatures equal LOC signatures with one pulse per group
    x_mask = np.zeros(wm.CHAINS, dtype=np.uint8)
    x_mask[list(cut_kyupy.X_CHAINS)] = 1
    model = with_shared_sims(wm.ResponseModel())
    for length, group_mask in ((150, 0), (150, 0b1010), (7, 0b0001)):
        slices = [(0x1234_0000_0000_0001 + length, x_mask), (0x4321_0000_0000_0003, x_mask)]
        los = wm.Config(pats=32, chain_len=length, capture=wm.Capture((2, 3, 4, 2), group_mask, False, True))
        loc = wm.Config(pats=32, chain_len=length, capture=wm.Capture((1, 1, 1, 1), group_mask))
        first = model.run_session(slices, los)
        second = model.run_session(slices, loc)
        assert [result.signature for result in first] == [result.signature for result in second]
        assert [result.intervals for result in first] == [result.intervals for result in second]


@check
def los_slow_defect_follows_launch():
    # the slow defect holds its target at 0 where its source rose at the launch edge
    import cut_kyupy
    import wtn_diag_model
    target, source = wtn_diag_model.defect_cells(None, 'slow')
    _, scan_flops = cut_kyupy.load_circuit(cut_kyupy.SCAN_NETLIST)
    assert scan_flops[target] == wtn_diag_model.SLOW_FLOP and scan_flops[source] == wtn_diag_model.SLOW_INPUT_FLOP
    count = SHARED_BATCH
    stream = wm.scan_in_stream(0xD1A6, count * 150)
    loaded = wm.ResponseModel().loaded_states(stream, count, 150)
    for group_mask in (0, 0b0100):
        capture = wm.Capture(launch=True, group_mask=group_mask)
        responses, _ = with_shared_sims(wm.ResponseModel())._los_capture(None, loaded, capture)
        first = np.empty_like(loaded)
        first[:, :, :-1] = loaded[:, :, 1:]
        first[0, :, -1] = 0
        first[1:, :, -1] = responses[:-1, :, 0]
        slow = with_shared_sims(wtn_diag_model.DefectModel('slow'))
        seen = slow._los_capture(first, loaded, capture)[0].reshape(count, -1)
        expected = responses.reshape(count, -1).copy()
        if not group_mask:
            rise = (first.reshape(count, -1)[:, source] == 0) & (loaded.reshape(count, -1)[:, source] == 1)
            assert (expected[rise, target] == 1).any()
            expected[rise, target] = 0
        assert np.array_equal(seen, expected), group_mask


@check
def gen_case_small():
    case = {'name': 'small', 'command': 'RUN', 'mode': 'KEYON', 'slices': 2, 'pats': 32, 'chain_len': 150,
            'seed': 3, 'bad_golden': [1]}
    with tempfile.TemporaryDirectory() as folder:
        path = Path(folder) / 'small.json'
        path.write_text(json.dumps(case))
        run = subprocess.run([sys.executable, str(HERE / 'gen_case.py'), str(path), folder],
                             capture_output=True, text=True)
        assert run.returncode == 0, run.stderr
        expect = [line.split() for line in (Path(folder) / 'expect.txt').read_text().splitlines()]
        model = [line.split() for line in (Path(folder) / 'model.txt').read_text().splitlines()]
    assert all(len(fields) == 3 for fields in expect + model)
    items = {(key, int(index, 16)): int(value, 16) for key, index, value in expect + model}
    config = wm.Config(mode=wm.MODE_KEYON, slices=2, pats=32)
    assert items[('predict', 2)] == wm.predict(config) == items[('final_predict', 0)]
    assert items[('reg', 0x004)] == config.register_words()['cfg_session']
    assert items[('pass', 0)] == 0 and items[('fail_map', 0)] == 2 and items[('fault_det', 0)] == 1
    assert items[('match', 0)] == 1 and items[('match', 1)] == 0
    assert items[('golden', 1)] == items[('signature', 1)] ^ 1
    assert items[('interval', 0x001)] == items[('signature', 0)]
    assert items[('load_edge', 1)] == wm.K_ENTER + wm.slice_length(config)



def generated(case, folder):
    path = Path(folder) / f'{case["name"]}.json'
    path.write_text(json.dumps(case))
    out = Path(folder) / case['name']
    run = subprocess.run([sys.executable, str(HERE / 'gen_case.py'), str(path), str(out)],
                         capture_output=True, text=True)
    assert run.returncode == 0, run.stderr
    lines = [line.split() for name in ('expect.txt', 'model.txt') for line in (out / name).read_text().splitlines()]
    assert all(len(fields) == 3 for fields in lines)
    return {(key, int(index, 16)): int(value, 16) for key, index, value in lines}


@check
def gen_case_los_small():
    los = {'name': 'los', 'command': 'RUN', 'mode': 'KEYON', 'slices': 2, 'pats': 32, 'chain_len': 150, 'seed': 5,
           'capture': {'launch': True, 'pulses': [3, 1, 4, 1], 'group_mask': 8}, 'diag': True, 'defect': 'stuck'}
    loc = dict(los, name='loc', capture={'pulses': [1, 1, 1, 1], 'group_mask': 8})
    refused = dict(los, name='refused', capture={'launch': True, 'stagger': True})
    with tempfile.TemporaryDirectory() as folder:
        items = generated(los, folder)
        single = generated(loc, folder)
        refusal = generated(refused, folder)

    config = wm.Config(mode=wm.MODE_KEYON, slices=2, pats=32, capture=wm.Capture((3, 1, 4, 1), 8, False, True))
    slice_length = 33 * 150 + 32 * 3 + 4
    assert items[('reg', 0x008)] == 0x1413 | 8 << 16 | 1 << 21
    assert items[('predict', 2)] == wm.predict(config) == 5 + 2 * slice_length + 27 == items[('final_predict', 0)]
    assert items[('load_edge', 1)] == 5 + slice_length and items[('last_edge', 1)] == 5 + 2 * slice_length - 4
    assert items[('diag_predict', 0)] == 5 + slice_length + 27
    assert items[('fail_map', 0)] == 3 and items[('refused', 0)] == 0

    # the defect and the goldens as in a LOC session of one pulse per group, but for the timing
    timing = {'reg', 'predict', 'final_predict', 'load_edge', 'last_edge', 'diag_predict'}
    assert {key for key in items if key[0] not in timing} == {key for key in single if key[0] not in timing}
    differing = sorted({key[0] for key in items if key[0] not in timing and items[key] != single[key]})
    assert differing == [], differing
    assert sum(1 for key in items if key[0] == 'diag_row') == 150
    assert items[('diag', 0)] & 1

    assert refusal[('refused', 0)] == 1 and refusal[('err', 0)] == wm.ERR_CFG
    assert refusal[('reg', 0x008)] == 0x2222 | 1 << 20 | 1 << 21


# staggered shift

SPEC = HERE.parents[1] / 'doc' / 'interface.rst'
GROUP_FLOPS = (6000, 6000, 6000, 6017)


@check
def shift_register_word():
    text = SPEC.read_text()
    row = re.search(r'^(0x[0-9A-F]{3})\s+CFG_SHIFT\s+(\w+)\s+(0x[0-9A-F_]+)', text, re.M)
    assert row and row.group(2) == 'RW', 'no CFG_SHIFT row in the register map'
    assert wm.REGISTER_OFFSETS['cfg_shift'] == int(row.group(1), 16) == 0x058
    assert wm.Config().register_words()['cfg_shift'] == int(row.group(3).replace('_', ''), 16) == 0
    assert re.search(r'^\[3:0\]\s+PHASE\s', text, re.M), 'no PHASE field at [3:0]'
    for phase in range(16):
        words = wm.Config(phase=phase).register_words()
        assert words['cfg_shift'] == phase
        assert {key: value for key, value in words.items() if key != 'cfg_shift'} == \
            {key: value for key, value in wm.Config().register_words().items() if key != 'cfg_shift'}
    offsets = list(wm.REGISTER_OFFSETS.values())
    assert len(set(offsets)) == len(offsets)


@check
def shift_configuration_checks():
    los = wm.Capture((2, 2, 2, 2), 0, False, True)
    assert wm.config_errors(wm.Config(capture=los)) == []
    for phase in range(1, 16):
        errors = wm.config_errors(wm.Config(capture=los, phase=phase))
        assert len(errors) == 1 and 'phase' in errors[0], (phase, errors)
        assert wm.config_errors(wm.Config(phase=phase)) == []
        assert wm.config_errors(wm.Config(capture=wm.Capture((1, 2, 3, 4), 0b0100, True), phase=phase)) == []
        assert wm.config_errors(wm.Config(capture=los, phase=phase), wm.OP_RUN_SLICE)
    # PHASE adds nothing to the window, so PREDICT and the budgets stay those of PHASE 0
    for config in (wm.Config(), wm.Config(mode=wm.MODE_KEYON, slices=32, pats=1024)):
        staggered = wm.Config(**{**config.__dict__, 'phase': 0xF})
        assert wm.predict(staggered) == wm.predict(config)
        assert wm.slice_edges(staggered, 0) == wm.slice_edges(config, 0)


def phase_variants(case, folder):
    """gen_case expectations of a case without "shift" and with PHASE 0 and 0xF, run in this process."""
    import gen_case
    import wtn_sim4
    builders = wtn_sim4.fast_cut, wtn_sim4.fast_scan
    wtn_sim4.fast_cut, wtn_sim4.fast_scan = (functools.lru_cache(maxsize=None)(build) for build in builders)
    variants = []
    try:
        for name, extra in (('none', {}), ('zero', {'shift': {'phase': 0}}), ('all', {'shift': {'phase': 15}})):
            path = Path(folder) / f'{case["name"]}_{name}.json'
            path.write_text(json.dumps({**case, **extra}))
            out = Path(folder) / path.stem
            assert gen_case.generate(path, out) == []
            lines = [line.split() for text in ('expect.txt', 'model.txt')
                     for line in (out / text).read_text().splitlines()]
            variants.append({(key, int(index, 16)): int(value, 16) for key, index, value in lines})
    finally:
        wtn_sim4.fast_cut, wtn_sim4.fast_scan = builders
    return variants


@check
def phase_independent_expectations():
    # PREDICT, signatures, intervals, goldens, records and diagnosis are the same for every PHASE
    cases = [
        {'name': 'keyon', 'command': 'RUN', 'mode': 'KEYON', 'slices': 2, 'pats': 32, 'chain_len': 150, 'seed': 9,
         'capture': {'pulses': [1, 2, 3, 4], 'group_mask': 8, 'stagger': True}, 'diag': True, 'defect': 'stuck'},
        {'name': 'short', 'command': 'RUN_SLICE', 'slice': 3, 'pats': 16, 'chain_len': 7, 'seed': 4,
         'bad_golden': [3]},
    ]
    flop_keys = {'group_flops', 'group_scan_flops'}
    with tempfile.TemporaryDirectory() as folder:
        for case in cases:
            none, zero, full = phase_variants(case, folder)
            assert zero[('reg', 0x058)] == 0 and full[('reg', 0x058)] == 0xF and ('reg', 0x058) not in none
            assert {key: value for key, value in zero.items() if key != ('reg', 0x058)} == \
                {key: value for key, value in full.items() if key != ('reg', 0x058)}, case['name']
            assert {key: value for key, value in zero.items() if key != ('reg', 0x058) and key[0] not in flop_keys} \
                == none, case['name']
            assert any(key[0] == 'diag_row' for key in none) == (case['name'] == 'keyon')
            assert none[('refused', 0)] == 0 and none[('fail_map', 0)]


@check
def gen_case_phase_small():
    case = {'name': 'phase', 'command': 'RUN', 'mode': 'KEYON', 'slices': 2, 'pats': 16, 'chain_len': 150, 'seed': 6,
            'capture': {'pulses': [2, 1, 2, 1]}, 'shift': {'phase': 0b0101}}
    refused = dict(case, name='phase_los', capture={'launch': True})
    with tempfile.TemporaryDirectory() as folder:
        items = generated(case, folder)
        refusal = generated(refused, folder)
        path = Path(folder) / 'phase_wide.json'
        path.write_text(json.dumps(dict(case, shift={'phase': 16})))
        wide = subprocess.run([sys.executable, str(HERE / 'gen_case.py'), str(path), folder],
                              capture_output=True, text=True)
    assert items[('reg', 0x058)] == 0b0101 and items[('refused', 0)] == 0 and items[('pass', 0)] == 1
    assert items[('predict', 2)] == wm.predict(wm.Config(mode=wm.MODE_KEYON, slices=2, pats=16,
                                                         capture=wm.Capture((2, 1, 2, 1))))
    assert [items[('group_flops', group)] for group in range(4)] == list(GROUP_FLOPS)
    assert [items[('group_scan_flops', group)] for group in range(4)] == [6000] * 4
    assert refusal[('refused', 0)] == 1 and refusal[('err', 0)] == wm.ERR_CFG
    assert refusal[('final_predict', 0)] == 0 and refusal[('reg', 0x058)] == 0b0101
    assert refusal[('reg', 0x008)] == 0x2222 | 1 << 21
    assert wide.returncode != 0 and 'phase 16' in wide.stderr


@check
def phase_random_transitions():
    # the aims of the random_phase seeds against the shift edges of the timeline
    import gen_random_case as grc
    for pulses, group_mask, stagger, length in (((1, 2, 3, 4), 0, False, 10), ((2, 1, 4, 3), 0b0100, True, 1),
                                                ((4, 4, 4, 4), 0, True, 150)):
        config = wm.Config(mode=wm.MODE_KEYON, slices=2, pats=16, chain_len=length,
                           capture=wm.Capture(pulses, group_mask, stagger))
        window = config.capture.window()
        for position in range(2):
            load = wm.K_ENTER + position * wm.slice_length(config)
            shifts = {load + w * (length + window) + k for w in range(17) for k in range(1, length + 1)}
            last = grc.transition_edges(config, position, ('last', 0))
            first = grc.transition_edges(config, position, ('first', 0))
            middle = grc.transition_edges(config, position, ('mid', 0))
            assert len(last) == len(first) == 16 and len(middle) == 17
            for a, f in zip(last, first):
                assert a in shifts and a + 1 not in shifts and f in shifts and f - 1 not in shifts
                assert not any(edge in shifts for edge in range(a + 1, f)) and f - a == window + 1
            assert set(middle) <= shifts
            assert grc.transition_edges(config, position, ('last', 3)) == [a + 3 for a in last]
    for seed in range(1, 2 * len(grc.PHASE_KINDS) + 1):
        target = grc.phase_aim(seed)
        assert target is None or target in grc.PHASE_AIMS
    kinds = set(grc.PHASE_KINDS)
    assert kinds == set(grc.KINDS), kinds ^ set(grc.KINDS)
    assert all(grc.PHASE_KINDS.count(kind) == 2 for kind in ('abort', 'wake_abort', 'reset'))


# staggered-shift integration rule on the netlists of the core under test

_netlists = {}


def netlist_text(kind):
    import cut_kyupy
    path = cut_kyupy.SCAN_NETLIST if kind == 'scan' else cut_kyupy.NETLIST
    return path, path.read_text()


def checked(kind, text=None):
    import cut_netlist
    if text is None:
        if kind not in _netlists:
            path, text = netlist_text(kind)
            _netlists[kind] = cut_netlist.check_netlist(cut_netlist.Netlist(text, str(path)))
        return _netlists[kind]

    # an edited netlist is checked from a copy of its own
    with tempfile.TemporaryDirectory() as folder:
        copy = Path(folder) / f'cut_{kind}_edited.v'
        copy.write_text(text)
        result = cut_netlist.check_netlist(cut_netlist.Netlist.read(copy))
    return result


def cell_flops(kind):
    import cut_kyupy
    _, flops = cut_kyupy.load_circuit(cut_kyupy.SCAN_NETLIST if kind == 'scan' else cut_kyupy.NETLIST)
    return flops


def edit_pin(text, flop, pin, value):
    """Netlist text with the C or D pin of the flop instance connected to value, and the old connection."""
    start = text.index(f'\\{flop} ')
    start = text.index(f'.{pin}(', start) + len(pin) + 2
    end = text.index('),\n', start)
    return text[:start] + value + text[end:], text[start:end]


@check
def scan_chains_stay_in_their_group():
    for kind in ('capture', 'scan'):
        check = checked(kind)
        assert check.violations == [], (kind, check.violations[:5])
        assert check.counts == list(GROUP_FLOPS) and check.scan_counts == [6000] * 4, (kind, check.counts)
        notes.append(f'{kind} netlist: flops on dom_clk[0] to [3]: {check.counts}, scan cells {check.scan_counts}')

    # the traced scan path is the cell order of the model's kyupy netlist, cell by cell
    check = checked('scan')
    traced = [check.flop_name(flop) for chain in check.chains for flop in chain]
    assert len(traced) == wm.CHAINS * wm.MAX_CHAIN_LEN
    assert traced == cell_flops('scan')
    assert [check.flop_name(flop) for flop in check.cells] == cell_flops('capture')


@check
def planted_group_crossing_fails():
    # deliberate test edits of netlist copies: each must break the rule
    path, text = netlist_text('scan')
    flops = cell_flops('scan')
    last_of_group0 = flops[39 * 150 + 75]
    first_of_group1 = flops[40 * 150 + 75]

    # chains 39 and 40 swap their tails at cell 75, so each passes into the other's group
    crossed, data39 = edit_pin(text, last_of_group0, 'D', 'PLANTED_D40')
    crossed, data40 = edit_pin(crossed, first_of_group1, 'D', data39)
    crossed = crossed.replace('PLANTED_D40', data40, 1)
    assert crossed != text and data39 != data40
    violations = checked('scan', crossed).violations
    assert any(line.startswith('chain 39 cell 75') and 'group 1' in line for line in violations), violations[:5]
    assert any(line.startswith('chain 40 cell 75') and 'group 0' in line for line in violations), violations[:5]
    assert any('chain 39 from dom_si[39] ends at dom_so[40]' in line for line in violations), violations[:5]

    # one cell of chain 41 clocked by dom_clk[2], the scan path unchanged, in both netlists
    for kind in ('scan', 'capture'):
        path, text = netlist_text(kind)
        flop = cell_flops(kind)[41 * 150 + 10]
        moved, clock = edit_pin(text, flop, 'C', 'dom_clk[2]')
        assert clock == 'dom_clk[1]', clock
        result = checked(kind, moved)
        assert any(line.startswith('chain 41 cell 10') and 'dom_clk[2]' in line for line in result.violations), \
            (kind, result.violations[:5])
        assert result.counts == [6000, 5999, 6001, 6017], result.counts



# test points

TP_BUDGET = 718
RELEASE_BUDGET = 610
OBS_MAX_PER_INPUT = 2


def spec_register(name):
    row = re.search(rf'^(0x[0-9A-F]{{3}})\s+{name}\s+(\w+)\s+(0x[0-9A-F_]+)', SPEC.read_text(), re.M)
    assert row, f'no {name} row in the register map'
    return int(row.group(1), 16), row.group(2), int(row.group(3).replace('_', ''), 16)


@check
def tp_register_words():
    assert spec_register('CFG_TP') == (wm.REGISTER_OFFSETS['cfg_tp'], 'RW', 0) == (0x05C, 'RW', 0)
    assert spec_register('ATE_TP') == (wm.REGISTER_OFFSETS['ate_tp'], 'RW', 0) == (0x094, 'RW', 0)
    assert spec_register('DIAG_OBS') == (0x074, 'RO', 0)
    assert re.search(r'^\[0\]\s+TP_ENABLE\s', SPEC.read_text(), re.M), 'no TP_ENABLE field at [0]'
    reset = wm.Config().register_words()
    assert reset['cfg_tp'] == 0 and reset['ate_tp'] == 0
    words = wm.Config(tp_enable=True, ate_tp=0x8000_0001).register_words()
    assert words['cfg_tp'] == 1 and words['ate_tp'] == 0x8000_0001
    assert {key: value for key, value in words.items() if key not in ('cfg_tp', 'ate_tp')} == \
        {key: value for key, value in reset.items() if key not in ('cfg_tp', 'ate_tp')}
    assert wm.Config(ate_tp=1 << 32 | 5).register_words()['ate_tp'] == 5
    offsets = list(wm.REGISTER_OFFSETS.values())
    assert len(set(offsets)) == len(offsets)


@check
def tp_record_layout():
    text = SPEC.read_text()
    assert re.search(r'^0 to 9\s+Seed record: seed\[31:0\], seed\[63:32\], mask\[31:0\].*?tp_en\[31:0\],\s+obs_mask\[31:0\], CRC\.',
                     text, re.M | re.S)
    assert re.search(r'^10 to 12\s+Final signature record', text, re.M)
    mask = np.zeros(wm.CHAINS, dtype=np.uint8)
    mask[[1, 63, 100]] = 1
    seed = 0x0123456789ABCDEF
    release = wm.seed_record(seed, mask)
    record = wm.seed_record(seed, mask, (0xA5A5_0F0F, 0x8000_0003))
    assert len(release) == 8 and len(record) == 10
    assert record[:7] == release[:7] and record[7] == 0xA5A5_0F0F and record[8] == 0x8000_0003
    assert record[9] == bitwise_crc32(b''.join(word.to_bytes(4, 'little') for word in record[:9]))
    assert record[9] != release[7]

    words = wm.record_set(seed, mask, 0xFEDCBA9876543210, [0x1111222233334444, 5], (0xA5A5_0F0F, 0x8000_0003))
    assert [words[offset] for offset in range(10)] == record
    assert words[10] == 0x76543210 and words[11] == 0xFEDCBA98
    assert words[12] == bitwise_crc32(bytes.fromhex('10325476' '98badcfe'))
    assert not any(offset in words for offset in (13, 14, 15))
    assert words[16] == 0x33334444 and words[17] == 0x11112222 and words[19] == 5 and len(words) == 19
    plain = wm.record_set(seed, mask, 0xFEDCBA9876543210, [0x1111222233334444, 5])
    assert [plain[offset] for offset in range(8)] == release and plain[8] == words[10] and len(plain) == 17


def budget_configs(length, tp):
    """KEYON configurations at reset CFG_OTP whose slice length is exactly length."""
    found = []
    captures = [wm.Capture(launch=True)] + [wm.Capture((count,) * 4) for count in range(1, 5)]
    captures += [wm.Capture((count, 4, 4, 4), 0, True) for count in range(1, 5)]
    for capture in captures:
        for pats in range(16, 129, 16):
            for chain_len in range(1, wm.MAX_CHAIN_LEN + 1):
                config = wm.Config(mode=wm.MODE_KEYON, slices=2, pats=pats, chain_len=chain_len,
                                   capture=capture, tp_enable=tp)
                if wm.slice_length(config) == length:
                    found.append(config)
    return found


@check
def tp_prefetch_budget():
    assert wm.record_budget(wm.Config()) == RELEASE_BUDGET
    assert wm.record_budget(wm.Config(tp_enable=True)) == TP_BUDGET
    assert wm.record_budget(wm.Config(tp_enable=True, otp_retries=0, pready_timeout=1)) == 13 * 3 + 16

    # P = 16, C = 30, W = 6: slice length 610, accepted with TP_ENABLE clear and refused with it set
    boundary = wm.Config(mode=wm.MODE_KEYON, slices=2, pats=16, chain_len=30)
    assert wm.slice_length(boundary) == RELEASE_BUDGET and wm.config_errors(boundary) == []
    boundary.tp_enable = True
    errors = wm.config_errors(boundary)
    assert len(errors) == 1 and f'prefetch budget {TP_BUDGET}' in errors[0], errors
    assert wm.config_errors(boundary, wm.OP_RUN_SLICE) == []
    assert wm.config_errors(wm.Config(mode=wm.MODE_KEYON, slices=1, pats=16, chain_len=30, tp_enable=True)) == []

    # both sides of both budgets
    for tp, budget in ((False, RELEASE_BUDGET), (True, TP_BUDGET)):
        accepted = budget_configs(budget, tp)
        refused = budget_configs(budget - 1, tp)
        assert accepted and refused, (tp, len(accepted), len(refused))
        assert all(wm.config_errors(config) == [] for config in accepted)
        assert all(wm.config_errors(config) for config in refused)
        notes.append(f'prefetch budget {budget} (TP_ENABLE {int(tp)}): {len(accepted)} KEYON configurations of '
                     f'slice length {budget} accepted, {len(refused)} of {budget - 1} refused')

    # the diagnostic interval budget does not change
    config = wm.Config(pats=16, chain_len=1, diag_enable=True, otp_retries=0, pready_timeout=1, tp_enable=True)
    assert wm.interval_budget(config) == 3 * 3 + 16 and wm.config_errors(config) == []


@check
def observation_compactor_table():
    table = wm.tables()['observation']
    chains = {tuple(sorted(row.tolist())) for row in wm.tables()['compactor']}
    assert table.shape == (wm.TEST_POINTS, 3)
    assert all(len(set(row.tolist())) == 3 for row in table)
    points = {tuple(sorted(row.tolist())) for row in table}
    assert len(points) == wm.TEST_POINTS and not points & chains
    assert np.bincount(table.ravel(), minlength=64).max() <= OBS_MAX_PER_INPUT
    assert np.array_equal(wm.read_tables_pkg()['OBS_COMPACTOR'], table)

    rng = np.random.default_rng(31)
    registers = [int(value) for value in rng.integers(0, 1 << 32, 40, dtype=np.int64)] + [0, 1 << 31, wm.TP_MASK]
    words = wm.observation_words(registers)
    for register, word in zip(registers, words.tolist()):
        expected = 0
        for point in range(wm.TEST_POINTS):
            if (register >> point) & 1:
                for bit in table[point]:
                    expected ^= 1 << int(bit)
        assert word == expected, hex(register)

    # one point alone and one point with one chain never cancel in the MISR input
    for point in range(wm.TEST_POINTS):
        single = int(wm.observation_words([1 << point])[0])
        assert bin(single).count('1') == 3
        for chain in range(wm.CHAINS):
            row = np.zeros((1, wm.CHAINS), dtype=np.uint8)
            row[0, chain] = 1
            assert int(wm.compact(row, np.zeros(wm.CHAINS, dtype=np.uint8))[0]) != single


@check
def observation_register_rules():
    X = wm.X_VALUE
    samples = np.zeros((3, wm.TEST_POINTS), dtype=np.uint8)
    samples[0, [0, 8, 9, 31]] = 1
    samples[1, [3, 17]] = X
    samples[2, :] = 1
    registers, unknown = wm.observation_registers(samples, 0)
    assert registers.tolist() == [1 | 1 << 8 | 1 << 9 | 1 << 31, 0, wm.TP_MASK] and unknown.tolist() == [0, 1 << 3 | 1 << 17, 0]

    # a masked point takes 0, an unknown value included, and so does every point of a masked group
    registers, unknown = wm.observation_registers(samples, 1 << 3 | 1 << 31)
    assert registers.tolist() == [1 | 1 << 8 | 1 << 9, 0, wm.TP_MASK & ~(1 << 3 | 1 << 31)]
    assert unknown.tolist() == [0, 1 << 17, 0]
    registers, unknown = wm.observation_registers(samples, 1 << 3, 0b0100)
    assert registers.tolist()[2] == wm.TP_MASK & ~(1 << 3) & ~(0xFF << 16) and unknown.tolist() == [0, 0, 0]
    assert wm.group_points(0b1001) == 0xFF0000FF
    try:
        wm.checked_registers(samples, 1 << 3, 0)
    except wm.ObservationXError as error:
        assert error.points == [17]
    else:
        raise AssertionError('X on unmasked point 17 was not reported')


class TransparentTp(wm.ResponseModel):
    """A core that captures nothing. Observation point k carries cell 0 of chain k before the capture,
    inverted while control point k is enabled, and reads 0 for a group without a pulse."""

    def __init__(self):
        super().__init__()
        self.enables = []

    def _observe(self, state, capture, tp_en):
        self.enables.extend(np.asarray(tp_en).tolist())
        samples = state[:, :wm.TEST_POINTS, 0] ^ wm.value_bits(tp_en, wm.TEST_POINTS)
        pulsed = {group for groups in capture.schedule() for group in groups}
        for group in range(wm.GROUPS):
            if group not in pulsed:
                samples[:, group * wm.TP_PER_GROUP:(group + 1) * wm.TP_PER_GROUP] = 0
        return samples

    def _capture(self, loaded, capture, tp_en=None):
        return loaded.copy(), None if tp_en is None else self._observe(loaded, capture, tp_en)

    def _launch(self, first, scan_in, tp_en=None):
        launched = np.empty_like(first)
        launched[:, :, 1:] = first[:, :, :-1]
        launched[:, :, 0] = scan_in
        return launched

    def _los_capture(self, first, launched, capture, tp_en=None):
        return self._capture(launched, capture, tp_en)


def hand_signature(stream, before, length, pats, mask, tp_en, obs_mask, group_mask):
    """Signature and intervals of a TransparentTp slice, bit by bit from the specification."""
    compactor = wm.tables()['compactor']
    observation = wm.tables()['observation']
    signature = 0
    intervals = []
    registers = []
    for pattern in range(pats):
        # cell 0 of chain k after load window w holds the last bit shifted in
        register = 0
        for point in range(wm.TEST_POINTS):
            value = int(stream[pattern * length + length - 1, point]) ^ (tp_en >> point) & 1
            if (obs_mask >> point) & 1 or (group_mask >> (point // wm.TP_PER_GROUP)) & 1:
                value = 0
            register |= value << point
        registers.append(register)
    for step in range(pats * length):
        shift = length + step
        row = stream[shift - 150] if shift >= 150 else before[:, 149 - shift]
        data = 0
        for chain in range(wm.CHAINS):
            if row[chain] and not mask[chain]:
                for bit in compactor[chain]:
                    data ^= 1 << int(bit)
        if step % length == 0:
            for point in range(wm.TEST_POINTS):
                if (registers[step // length] >> point) & 1:
                    for bit in observation[point]:
                        data ^= 1 << int(bit)
        top = signature >> 63
        signature = ((signature << 1) & wm.WORD_MASK) ^ data ^ (0x1B if top else 0)
        if (step + 1) % (16 * length) == 0:
            intervals.append(signature)
    return signature, intervals, registers


@check
def tp_hand_checked_slices():
    rng = np.random.default_rng(32)
    cases = [(150, wm.Capture()), (150, wm.Capture((1, 2, 3, 4), 0b0100, True)), (7, wm.Capture((2, 1, 2, 1), 0b0001)),
             (150, wm.Capture(launch=True, group_mask=0b1000)), (3, wm.Capture(launch=True))]
    for length, capture in cases:
        config = wm.Config(mode=wm.MODE_KEYON, slices=2, pats=32, chain_len=length, capture=capture, tp_enable=True)
        slices = []
        for index in range(2):
            mask = (rng.random(wm.CHAINS) < 0.1).astype(np.uint8)
            slices.append((int(rng.integers(1, 1 << 62)), mask, int(rng.integers(0, 1 << 32)),
                           int(rng.integers(0, 1 << 32)) & int(rng.integers(0, 1 << 32))))
        before = rng.integers(0, 2, (wm.CHAINS, 150), dtype=np.uint8)
        model = TransparentTp()
        results = model.run_session(slices, config, before=before)
        assert model.enables == [slices[0][2]] * 32 + [slices[1][2]] * 32, (length, capture)
        state = before
        for (seed, mask, tp_en, obs_mask), result in zip(slices, results):
            stream = wm.scan_in_stream(seed, 33 * length)
            signature, intervals, registers = hand_signature(stream, state, length, 32, mask, tp_en, obs_mask,
                                                             capture.group_mask)
            assert result.signature == signature and result.intervals == intervals, (length, capture)
            assert result.observations.tolist() == registers
            assert any(registers)
            state = result.final_state

        # with TP_ENABLE clear the same slices sign as release 1.0, enables and observations unused
        model = TransparentTp()
        clear = model.run_session(slices, wm.Config(**{**config.__dict__, 'tp_enable': False}), before=before)
        state = before
        for (seed, mask, _, _), result in zip(slices, clear):
            stream = wm.scan_in_stream(seed, 33 * length)
            signature, intervals, _ = hand_signature(stream, state, length, 32, mask, 0, wm.TP_MASK, 0)
            assert result.signature == signature and result.observations is None and model.enables == []
            state = result.final_state

        # all points masked with TP_ENABLE set signs as TP_ENABLE clear
        masked = TransparentTp().run_session([(seed, mask, tp_en, wm.TP_MASK) for seed, mask, tp_en, _ in slices],
                                             config, before=before)
        assert [result.signature for result in masked] == [result.signature for result in clear]
        assert [result.intervals for result in masked] == [result.intervals for result in clear]


class XOnPoint(TransparentTp):
    def __init__(self, point, pattern):
        super().__init__()
        self.point = point
        self.pattern = pattern

    def _observe(self, state, capture, tp_en):
        samples = super()._observe(state, capture, tp_en)
        if samples.shape[0] > self.pattern:
            samples[self.pattern, self.point] = wm.X_VALUE
        return samples


@check
def x_on_observation_point():
    import wtn_sim4
    point, pattern, length = 13, 5, 150
    config = wm.Config(pats=32, chain_len=length, tp_enable=True)
    mask = np.zeros(wm.CHAINS, dtype=np.uint8)
    seed = 0x0B5E_0000_0000_0007
    try:
        XOnPoint(point, pattern).run_session([(seed, mask, 0, 0)], config)
    except wm.ObservationXError as error:
        assert error.points == [point]
    else:
        raise AssertionError('the model took an X on an unmasked observation point')
    masked = XOnPoint(point, pattern).run_session([(seed, mask, 0, 1 << point)], config, keep_unload=True)[0]
    plain = TransparentTp().run_session([(seed, mask, 0, 1 << point)], config)[0]
    assert masked.signature == plain.signature

    # four-valued: the X enters the MISR at the first unload step of window pattern+1, in the bits of its row
    probe = XOnPoint(point, pattern)
    samples = probe._observe(masked.unload.reshape(32, length, wm.CHAINS)[:, ::-1].transpose(0, 2, 1), config.capture,
                             np.zeros(32, dtype=np.int64))
    row = sum(1 << int(bit) for bit in wm.tables()['observation'][point])
    step = pattern * length
    words = wm.misr_words(masked.unload, mask, length, wm.observation_registers(samples, 1 << point)[0])
    assert wtn_sim4.misr4_run(words, np.zeros_like(words))[0] == masked.signature
    before_x = wtn_sim4.slice_misr4(masked.unload[:step], mask, length, samples[:pattern], 0)
    at_x = wtn_sim4.slice_misr4(masked.unload[:step + 1], mask, length, samples[:pattern + 1], 0)
    assert before_x[1] == 0 and at_x[1] == row, (hex(at_x[1]), hex(row))
    value, unknown, snapshots = wtn_sim4.slice_misr4(masked.unload, mask, length, samples, 0, every=16 * length)
    assert unknown != 0 and snapshots[0][1] != 0 and value & unknown == 0
    value, unknown, snapshots = wtn_sim4.slice_misr4(masked.unload, mask, length, samples, 1 << point, every=16 * length)
    assert unknown == 0 and value == masked.signature and [entry[0] for entry in snapshots] == masked.intervals
    notes.append(f'X on observation point {point} at pattern {pattern}: {bin(at_x[1]).count("1")} MISR bits unknown '
                 f'at its step, {bin(unknown).count("1") if unknown else 0} when masked')



# test points through the netlist of the core under test

def generated_here(cases, folder):
    """gen_case expectations of each case, run in this process with one simulator of each kind."""
    import gen_case
    import wtn_sim4
    builders = wtn_sim4.fast_cut, wtn_sim4.fast_scan
    wtn_sim4.fast_cut, wtn_sim4.fast_scan = (functools.lru_cache(maxsize=None)(build) for build in builders)
    results = []
    try:
        for case in cases:
            path = Path(folder) / f'{case["name"]}.json'
            path.write_text(json.dumps(case))
            out = Path(folder) / case['name']
            assert gen_case.generate(path, out) == []
            lines = [line.split() for text in ('expect.txt', 'model.txt')
                     for line in (out / text).read_text().splitlines()]
            assert all(len(fields) == 3 for fields in lines)
            items = {(key, int(index, 16)): int(value, 16) for key, index, value in lines}
            results.append((items, read_image(out / 'otp.hex')))
    finally:
        wtn_sim4.fast_cut, wtn_sim4.fast_scan = builders
    return results


def read_image(path):
    image = {}
    address = None
    for line in Path(path).read_text().split():
        if line.startswith('@'):
            address = int(line[1:], 16)
        else:
            image[address] = int(line, 16)
            address += 1
    return image


def obs_rows(items, index, pats):
    return [items[('obs', index << 10 | pattern)] for pattern in range(pats)]


@check
def tp_gen_case_records():
    tp = {'tp_en': ['0x1', '0x80000000', '0xffffffff'], 'obs_mask': {'1': '0xff00ff00'}, 'obs_rows': True}
    case = {'name': 'tp', 'command': 'RUN', 'mode': 'KEYON', 'slices': 3, 'pats': 32, 'chain_len': 150, 'seed': 12,
            'otp': {'base': 0x400}, 'tp': tp}
    masked = dict(case, name='masked', tp=dict(tp, obs_mask='0xffffffff'))
    with tempfile.TemporaryDirectory() as folder:
        (items, image), (plain, _) = generated_here([case, masked], folder)

    assert items[('reg', 0x05C)] == 1 and items[('reg', 0x094)] == 0
    enables = [0x1, 0x8000_0000, wm.TP_MASK]
    masks = [0, 0xFF00_FF00, 0]
    for index in range(3):
        assert items[('tp_en', index)] == enables[index] and items[('obs_mask', index)] == masks[index]
        mask = np.array([(items[('mask', index)] >> chain) & 1 for chain in range(wm.CHAINS)], dtype=np.uint8)
        start = 0x100 + index * wm.OTP_SET_WORDS
        record = wm.seed_record(items[('seed', index)], mask, (enables[index], masks[index]))
        assert [image[start + offset] for offset in range(10)] == record
        assert [image[start + 10 + offset] for offset in range(3)] == wm.signature_record(items[('golden', index)])
        assert not any(start + offset in image for offset in (13, 14, 15))
        assert image[start + 16] == items[('interval', index << 8)] & 0xFFFFFFFF
        assert items[('golden', index)] == items[('signature', index)]

        # the observation registers reach the MISR only at the first unload step of each window, so
        # the signature less the all-masked one is the MISR of those steps alone
        registers = obs_rows(items, index, 32)
        assert all(register & masks[index] == 0 for register in registers)
        assert not any(obs_rows(plain, index, 32))
        words = np.zeros(32 * 150, dtype=np.uint64)
        words[::150] = wm.observation_words(registers)
        alone, snapshots = wm.misr_run(0, words, every=16 * 150)
        assert items[('signature', index)] ^ plain[('signature', index)] == alone
        assert [items[('interval', index << 8 | k)] ^ plain[('interval', index << 8 | k)] for k in range(2)] == snapshots
        assert alone != 0
    assert items[('pass', 0)] == 1 and items[('diag_obs', 0)] == 0


@check
def tp_clear_equals_release():
    case = {'name': 'plain', 'command': 'RUN_SLICE', 'slice': 6, 'pats': 32, 'chain_len': 150, 'seed': 6, 'diag': True,
            'defect': 'stuck'}
    clear = dict(case, name='clear', tp={'enable': False, 'tp_en': '0xffffffff', 'ate_tp': 7})
    quiet = dict(case, name='quiet', tp={'tp_en': 0, 'obs_mask': '0xffffffff'})
    with tempfile.TemporaryDirectory() as folder:
        (plain, plain_image), (off, off_image), (on, on_image) = generated_here([case, clear, quiet], folder)
    added = {('reg', 0x05C), ('reg', 0x094), ('diag_obs', 0)}
    assert off[('reg', 0x05C)] == 0 and off[('reg', 0x094)] == 7 and off[('diag_obs', 0)] == 0
    assert {key: value for key, value in off.items() if key not in added} == plain and off_image == plain_image

    # TP_ENABLE set with no control point and every point masked signs as release 1.0, from other records
    tp_keys = {('tp_en', 6), ('obs_mask', 6)}
    assert on[('reg', 0x05C)] == 1 and on[('tp_en', 6)] == 0 and on[('obs_mask', 6)] == wm.TP_MASK
    assert {key: value for key, value in on.items() if key not in added | tp_keys} == plain
    assert plain[('diag', 0)] & 1 and on[('diag_obs', 0)] == 0
    start = 6 * wm.OTP_SET_WORDS
    assert on_image[start + 7] == 0 and on_image[start + 8] == wm.TP_MASK
    assert on_image[start + 10] == plain_image[start + 8] and start + 10 in on_image
    assert len(on_image) == len(plain_image) + 2


@check
def tp_diagnosis_obs():
    tp = {'tp_en': '0x0f0f0f0f', 'obs_mask': '0x00010000', 'obs_rows': True}
    cases = [{'name': 'loc', 'command': 'RUN_SLICE', 'slice': 3, 'pats': 64, 'chain_len': 150, 'seed': 8,
              'diag': True, 'defect': 'stuck', 'tp': tp},
             {'name': 'los', 'command': 'RUN', 'mode': 'KEYON', 'slices': 2, 'pats': 32, 'chain_len': 150, 'seed': 9,
              'capture': {'launch': True}, 'diag': True, 'defect': 'slow', 'tp': tp}]
    with tempfile.TemporaryDirectory() as folder:
        results = generated_here(cases, folder)
    for case, (items, _) in zip(cases, results):
        diag = items[('diag', 0)]
        assert diag & 1, (case['name'], hex(diag))
        index, pattern = (diag >> 3) & 0x1F, (diag >> 14) & 0x3FF
        assert pattern == 16 * ((diag >> 8) & 0x3F) + 15
        # the rerun of a full-length slice repeats the session's slice, so DIAG_OBS is its O_(16k+15)
        assert items[('diag_obs', 0)] == items[('obs', index << 10 | pattern)], case['name']
        assert items[('diag_obs', 0)] & 0x0001_0000 == 0
        assert any(obs_rows(items, index, case['pats'])), case['name']
        notes.append(f'tp diagnosis {case["name"]}: slice {index}, pattern {pattern}, '
                     f'DIAG_OBS {items[("diag_obs", 0)]:08x}')


@check
def tp_launch_and_phase():
    # fault-free, LOS observes what a LOC train of one pulse per group observes, and PHASE changes nothing
    tp = {'tp_en': ['0x00ff00ff', '0xff00ff00'], 'obs_mask': '0x00000081', 'obs_rows': True}
    base = {'command': 'RUN', 'mode': 'KEYON', 'slices': 2, 'pats': 32, 'chain_len': 150, 'seed': 10, 'tp': tp}
    cases = [dict(base, name='los', capture={'launch': True, 'group_mask': 2, 'pulses': [3, 1, 4, 1]}),
             dict(base, name='loc', capture={'group_mask': 2, 'pulses': [1, 1, 1, 1]}),
             dict(base, name='short_los', command='RUN_SLICE', chain_len=5, pats=16, capture={'launch': True}),
             dict(base, name='short_loc', command='RUN_SLICE', chain_len=5, pats=16, capture={'pulses': [1, 1, 1, 1]}),
             dict(base, name='phase', capture={'pulses': [1, 2, 3, 4], 'stagger': True}, shift={'phase': 15}),
             dict(base, name='rising', capture={'pulses': [1, 2, 3, 4], 'stagger': True})]
    with tempfile.TemporaryDirectory() as folder:
        results = [items for items, _ in generated_here(cases, folder)]
    timing = {'reg', 'predict', 'final_predict', 'load_edge', 'last_edge', 'group_flops', 'group_scan_flops'}
    for first, second in ((0, 1), (2, 3), (4, 5)):
        one, other = results[first], results[second]
        assert {key: value for key, value in one.items() if key[0] not in timing} == \
            {key: value for key, value in other.items() if key[0] not in timing}, cases[first]['name']
        assert any(value for key, value in one.items() if key[0] == 'obs')
        assert all(value & 0xFF00 == 0 for key, value in results[0].items() if key[0] == 'obs')


def x_chain_to_point():
    """The chain whose cells, all unknown, make the fewest observation points unknown, and those points."""
    import cut_kyupy
    cut = shared_sim('capture')
    rng = np.random.default_rng(33)
    found = []
    for start in range(0, wm.CHAINS, SHARED_BATCH):
        state = rng.integers(0, 2, (SHARED_BATCH, wm.CHAINS, 150), dtype=np.uint8)
        chains = list(range(start, min(start + SHARED_BATCH, wm.CHAINS)))
        for pattern, chain in enumerate(chains):
            state[pattern, chain] = cut_kyupy.X
        _, samples = cut.capture(state[:len(chains)], (2, 2, 2, 2), 0, False, probe=None, tp_en=0, observe=True)
        for pattern, chain in enumerate(chains):
            points = np.nonzero(samples[pattern] == cut_kyupy.X)[0].tolist()
            if points and chain not in cut_kyupy.X_CHAINS:
                found.append((len(points), chain, points))
    assert found, 'no chain reaches an observation point'
    return min(found)[1:]


@check
def x_on_observation_point_netlist():
    # The unknown tail of a chain of the domain, carried into a slice of C = 1, reaches observation
    # points. Every chain is masked, so that the MISR takes the observation registers alone.
    import wtn_sim4
    chain, points = x_chain_to_point()
    model = with_shared_sims(wm.ResponseModel())
    config = wm.Config(pats=16, chain_len=1, tp_enable=True)
    before = np.random.default_rng(34).integers(0, 2, (wm.CHAINS, 150), dtype=np.uint8)
    before[chain] = wm.X_VALUE
    mask = np.ones(wm.CHAINS, dtype=np.uint8)
    seed = 0x0B5E_0000_0000_0011
    try:
        model.run_session([(seed, mask, 0, 0)], config, before=before)
    except wm.ObservationXError as error:
        unknown = error.points
    else:
        raise AssertionError('the model took an X on an unmasked observation point')
    assert set(unknown) & set(points), (points, unknown)
    obs_mask = sum(1 << point for point in unknown)
    result = model.run_session([(seed, mask, 0, obs_mask)], config, before=before, keep_unload=True)[0]
    assert (result.samples[:, unknown] == wm.X_VALUE).any(axis=0).all()

    value, spread, _ = wtn_sim4.slice_misr4(result.unload, mask, 1, result.samples, 0)
    assert spread != 0
    first = int(np.nonzero((result.samples == wm.X_VALUE).any(axis=1))[0][0])
    row = 0
    for point in np.nonzero(result.samples[first] == wm.X_VALUE)[0]:
        for bit in wm.tables()['observation'][point]:
            row |= 1 << int(bit)
    assert wtn_sim4.slice_misr4(result.unload[:first + 1], mask, 1, result.samples[:first + 1], 0)[1] == row
    value, spread, snapshots = wtn_sim4.slice_misr4(result.unload, mask, 1, result.samples, obs_mask, every=16)
    assert spread == 0 and value == result.signature and [entry[0] for entry in snapshots] == result.intervals
    notes.append(f'netlist X: chain {chain} unknown makes observation points {unknown} unknown at C = 1; '
                 f'unmasked, {bin(row).count("1")} MISR bits unknown at the first step and the signature unknown')


@check
def tp_case_format_errors():
    import gen_case
    base = {'name': 'bad', 'command': 'RUN_SLICE', 'slice': 4, 'pats': 16, 'chain_len': 150, 'seed': 1}
    refused = [({'sets': 'cut', 'tp_en': 1}, 'both'), ({'tp_en': '0x100000000'}, 'tp_en'),
               ({'obs_mask': -1}, 'obs_mask'), ({'tp_en': [1, 2]}, 'slice 4'), ({'sets': 'other'}, 'sets'),
               ({'ate_tp': 1 << 32}, 'ate_tp')]
    with tempfile.TemporaryDirectory() as folder:
        path = Path(folder) / 'bad.json'
        for tp, reason in refused:
            path.write_text(json.dumps(dict(base, tp=tp)))
            try:
                case, _ = gen_case.load_case(path)
                gen_case.slice_tp(case, 4)
            except ValueError as error:
                assert reason in str(error), (tp, str(error))
            else:
                raise AssertionError(f'tp {tp} was taken')
        path.write_text(json.dumps(dict(base, bad_record={'4': 'tp_en_word'})))
        run = subprocess.run([sys.executable, str(HERE / 'gen_case.py'), str(path), folder],
                             capture_output=True, text=True)
        assert run.returncode == 1 and 'bad_record kind tp_en_word' in run.stderr

    case = dict(base, tp={'tp_en': {'4': '0x10'}, 'obs_mask': [0, 0, 0, 0, '0xF0000000']})
    assert gen_case.slice_tp(case, 4) == (0x10, 0xF000_0000) and gen_case.slice_tp(case, 3) == (0, 0)
    assert gen_case.slice_tp(dict(base, tp={'enable': False, 'tp_en': 5}), 4) is None
    assert gen_case.slice_tp(base, 4) is None and gen_case.slice_tp(dict(base, tp={}), 4) == (0, 0)


@check
def tp_cut_sets():
    import gen_case
    published = json.loads(gen_case.TP_SETS.read_text())
    assert len(published['tp_en']) == len(published['obs_mask']) == wm.MAX_SLICES
    assert all(0 <= int(value) <= wm.TP_MASK for value in published['tp_en'] + published['obs_mask'])
    case = {'name': 'sets', 'command': 'RUN', 'mode': 'KEYON', 'slices': 32, 'tp': {'sets': 'cut'}}
    own = dict(case, tp={'sets': 'cut', 'obs_mask': '0x0000ff00'})
    for index in range(wm.MAX_SLICES):
        assert gen_case.slice_tp(case, index) == (published['tp_en'][index], published['obs_mask'][index])
        assert gen_case.slice_tp(own, index) == (published['tp_en'][index], 0xFF00)
    assert len(set(published['tp_en'])) > 1

    # a missing file is an error of the case, not an empty set
    saved = gen_case.TP_SETS
    gen_case.tp_sets.cache_clear()
    gen_case.TP_SETS = saved.with_name('no_such_sets.json')
    try:
        gen_case.slice_tp(case, 0)
    except ValueError as error:
        assert 'no_such_sets.json' in str(error)
    else:
        raise AssertionError('a missing enable-set file was taken')
    finally:
        gen_case.TP_SETS = saved
        gen_case.tp_sets.cache_clear()

@check
def tp_bad_records():
    case = {'name': 'bad', 'command': 'RUN', 'mode': 'KEYON', 'slices': 4, 'pats': 16, 'chain_len': 150, 'seed': 2,
            'tp': {'tp_en': [1, 2, 4, 8], 'obs_mask': '0x11111111'},
            'bad_record': {'0': 'tp_en_word', '1': 'obs_mask_word', '2': 'seed_crc', '3': 'final_crc'}}
    with tempfile.TemporaryDirectory() as folder:
        ((items, image),) = generated_here([case], folder)
    assert items[('err', 0)] == wm.ERR_OTP and items[('final_predict', 0)] == 0 and items[('fault_inf', 0)] == 1
    for index in range(4):
        start = index * wm.OTP_SET_WORDS
        words = [image[start + offset] for offset in range(10)]
        crc_ok = wm.crc32_words(words[:9]) == words[9]
        final = [image[start + 10 + offset] for offset in range(3)]
        assert crc_ok == (index == 3), index
        assert (wm.crc32_words(final[:2]) == final[2]) == (index != 3), index
    assert image[7] == 1 ^ 1 << 5 and image[wm.OTP_SET_WORDS + 8] == 0x1111_1111 ^ 1 << 30


@check
def tp_random_family():
    import gen_random_case as grc
    assert sorted(grc.TP_KINDS) == sorted(grc.KINDS)
    assert [grc.TP_VARIANTS[(seed - 1) % 3] for seed in (1, 2, 3, 4)] == ['loc', 'los', 'phase', 'loc']
    for capture in (wm.Capture((1, 2, 3, 4)), wm.Capture((2, 1, 4, 3), 0b0100, True), wm.Capture(launch=True)):
        config = wm.Config(mode=wm.MODE_KEYON, slices=2, pats=16, chain_len=9, capture=capture)
        window = capture.window()
        for position in range(2):
            load = wm.K_ENTER + position * wm.slice_length(config)
            edges = grc.sample_edges(config, position)
            assert grc.tp_edges(config, position, ('load', -1)) == [load - 1]
            for w, edge in enumerate(edges):
                a = load + w * (9 + window) + 9
                # LOC train cycle t at a+3+t, LOS capture at a+1
                pulse = a + 1 if capture.launch else a + 3 + len(capture.schedule()) - 1
                assert edge == pulse and a < edge < a + window + 1
    targets = {grc.tp_aim(seed) for seed in range(1, 2 * len(grc.TP_KINDS) * len(grc.TP_AIMS))}
    assert targets == set(grc.TP_AIMS)

    with tempfile.TemporaryDirectory() as folder:
        out = Path(folder) / 'random_tp_10'
        grc.generate(10, out, tp=True)
        case = json.loads((out / 'case.json').read_text())
        rows = {(key, int(index, 16)): int(value, 16) for key, index, value in
                (line.split() for line in (out / 'random.txt').read_text().splitlines())}
        model = (out / 'model.txt').read_text()
        expect = (out / 'expect.txt').read_text()
    assert case['name'] == 'random_tp_10' and case['tp']['enable'] and 'shift' not in case
    assert not case['capture'].get('launch', False)
    assert rows[('kind', 0)] == grc.KINDS.index(grc.TP_KINDS[9]) and rows[('variant', 0)] == 0
    assert 'reg 05c 00000001' in expect
    for index in case['tp']['tp_en']:
        assert f'tp_en {int(index):x} {int(case["tp"]["tp_en"][index], 0):08x}' in model


def main():
    return wtn_checks.run(checks, notes, cpu=True)


if __name__ == '__main__':
    sys.exit(main())
