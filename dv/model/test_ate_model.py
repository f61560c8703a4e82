#!/usr/bin/env python3
import json
import subprocess
import sys
import tempfile
from pathlib import Path

import galois
import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import gen_ate_case  # noqa: E402
import wtn_ate_model as am  # noqa: E402
import wtn_checks  # noqa: E402
import wtn_model as wm  # noqa: E402

CASES = HERE.parents[0] / 'tests' / 'cases'
ATE_CASES = ('ate_basic', 'ate_stagger', 'ate_short', 'ate_observe')

# encoding measurement: the requirement's target, and the configuration it is measured at
ENCODE_TARGET = 0.98
ENCODE_CUBES = 1000
ENCODE_CHAIN_LEN = 150
ENCODE_WARMUP = 8
ENCODE_MAX_CARE = 360
CUBE_SEED = 1
FILL_SEED = 2

checks = []
notes = []
_model = None


def check(function):
    checks.append(function)
    return function


def shared_model():
    global _model
    if _model is None:
        _model = am.AteModel()
    return _model


# bit-serial generator, one stage per list entry

def serial_states(ate_si):
    """Stages S(0) to S(n) of the generator through the n cycles of ate_si, from the clear."""
    stages = [0] * 64
    states = [stages]
    for byte in ate_si:
        feedback = stages[63] ^ stages[62] ^ stages[60] ^ stages[59]
        stages = [feedback] + stages[:63]
        for channel in range(8):
            stages[8 * channel] ^= (byte >> channel) & 1
        states.append(stages)
    return states


def serial_decompress(ate_si, warmup, chain_len):
    # shift j loads PS(S(WARMUP + j)) through the prpg phase shifter
    table = wm.tables()['prpg'].tolist()
    states = serial_states(ate_si)
    rows = [[stages[a] ^ stages[b] ^ stages[c] for a, b, c in table] for stages in states[warmup:-1]]
    assert len(rows) == chain_len
    return np.array(rows, dtype=np.uint8)


@check
def decompressor_bit_serial():
    rng = np.random.default_rng(31)
    for warmup, chain_len in ((0, 1), (0, 150), (4, 8), (8, 150), (15, 37)):
        decompressor = am.Decompressor(warmup, chain_len)
        for _ in range(3):
            ate_si = [int(value) for value in rng.integers(0, 256, warmup + chain_len)]
            expected = serial_decompress(ate_si, warmup, chain_len)
            assert np.array_equal(am.decompress(ate_si, warmup, chain_len), expected), (warmup, chain_len)
            assert np.array_equal(decompressor.expand(ate_si), expected), (warmup, chain_len)

            # the bytes of the last shift cycle reach no chain
            changed = ate_si[:-1] + [ate_si[-1] ^ 0xFF]
            assert np.array_equal(am.decompress(changed, warmup, chain_len), expected), (warmup, chain_len)
            assert np.array_equal(decompressor.expand(changed), expected), (warmup, chain_len)

    # without a warm-up the first shift loads the cleared state
    assert not am.decompress([0xFF] * 3, 0, 3)[0].any()
    decompressor = am.Decompressor(0, 3)
    assert not decompressor.unpack(decompressor.rows[0]).any()

    # one bit on channel k in the first cycle appears at stage 8k and moves up one stage per cycle
    state = am.inject(0, 0x81)
    assert state == 1 | 1 << 56
    assert wm.prpg_step(1 << 63) == 1 and wm.prpg_step(1 << 59) == (1 << 60) | 1


@check
def solver_round_trip():
    # solvable cubes must load exactly, and the solver's verdict must agree with the rank over GF(2)
    field = galois.GF(2)
    rng = np.random.default_rng(41)
    fill = np.random.default_rng(42)
    verdicts = {True: 0, False: 0}
    for warmup, chain_len, max_care, count in ((0, 150, 360, 12), (4, 150, 360, 12), (8, 150, 360, 12),
                                               (2, 8, 120, 12)):
        decompressor = am.Decompressor(warmup, chain_len)
        for _ in range(count):
            cube = am.random_cube(rng, chain_len, max_care)
            ate_si = decompressor.solve(cube, fill)
            matrix, rhs = decompressor.equations(cube)
            bits = field(decompressor.unpack(matrix))
            augmented = field(np.concatenate([decompressor.unpack(matrix), rhs[:, None]], axis=1))
            solvable = np.linalg.matrix_rank(bits) == np.linalg.matrix_rank(augmented)
            assert (ate_si is not None) == solvable, (warmup, chain_len, len(cube))
            verdicts[solvable] += 1
            if ate_si is not None:
                assert len(ate_si) == warmup + chain_len and all(0 <= byte < 256 for byte in ate_si)
                assert am.cube_met(cube, serial_decompress(ate_si, warmup, chain_len))
    assert verdicts[True] and verdicts[False], verdicts

    # free variables are filled from the generator, so two fills differ and both load the cube
    decompressor = am.Decompressor(4, 150)
    cube = am.random_cube(np.random.default_rng(43), 150, 40)
    first = decompressor.solve(cube, np.random.default_rng(1))
    second = decompressor.solve(cube, np.random.default_rng(2))
    assert first != second
    assert am.cube_met(cube, am.decompress(first, 4, 150)) and am.cube_met(cube, am.decompress(second, 4, 150))


@check
def ate_scan_in_is_prpg_stream():
    # with S(WARMUP) = s and no injection after the warm-up, the shifts load the lbist stream from seed s
    field = galois.GF(2)
    reach = np.zeros((64, 64), dtype=np.uint8)
    for cycle in range(8):
        for channel in range(8):
            ate_si = [0] * 8
            ate_si[cycle] = 1 << channel
            reach[:, 8 * cycle + channel] = serial_states(ate_si)[8]
    assert np.linalg.matrix_rank(field(reach)) == 64, 'eight cycles do not reach every generator state'
    inverse = np.linalg.inv(field(reach))

    rng = np.random.default_rng(71)
    for warmup, chain_len in ((8, 150), (11, 37), (15, 150), (8, 1)):
        decompressor = am.Decompressor(warmup, chain_len)
        for _ in range(3):
            seed = 0
            while seed == 0:
                seed = int.from_bytes(rng.bytes(8), 'little')
            target = np.array([(seed >> stage) & 1 for stage in range(64)], dtype=np.uint8)

            # earlier warm-up bytes at random, the last eight solved for the seed
            early = [int(value) for value in rng.integers(0, 256, warmup - 8)]
            free = np.array(serial_states(early + [0] * 8)[-1], dtype=np.uint8)
            bits = np.array(inverse @ field(target ^ free), dtype=np.uint8)
            last = [int(value) for value in np.packbits(bits.reshape(8, 8), axis=1, bitorder='little')[:, 0]]
            ate_si = early + last + [0] * chain_len
            assert serial_states(ate_si)[warmup] == target.tolist()

            expected = wm.scan_in_stream(seed, chain_len)
            assert np.array_equal(serial_decompress(ate_si, warmup, chain_len), expected), (warmup, hex(seed))
            assert np.array_equal(am.decompress(ate_si, warmup, chain_len), expected), (warmup, hex(seed))
            assert np.array_equal(decompressor.expand(ate_si), expected), (warmup, hex(seed))


@check
def compactor_modes():
    static = np.zeros(wm.CHAINS, dtype=np.uint8)
    static[[5, 77]] = 1
    every = np.ones(wm.CHAINS, dtype=np.uint8)
    cases = [
        (am.mask_word(0, [1, 2, 3]), every),
        (am.mask_word(3, [1, 2, 3]), every),
        (am.mask_word(1, [9, 159]), np.array([chain not in (9, 159) for chain in range(wm.CHAINS)])),
        (am.mask_word(1, [200, 160, 0]), np.array([chain != 0 for chain in range(wm.CHAINS)])),
        (am.mask_word(2, [12, 13, 14]), np.array([chain == 12 for chain in range(wm.CHAINS)])),
        (am.mask_word(2, [255, 13]), np.zeros(wm.CHAINS)),
        (am.mask_word(1, [9], spare=0x3F), np.array([chain != 9 for chain in range(wm.CHAINS)])),
    ]
    for word, unmasked in cases:
        assert np.array_equal(am.word_mask_bits(word), 1 - unmasked.astype(np.uint8)), f'{word:08x}'
        observed = am.observed_chains(word, static)
        assert not observed[5] and not observed[77]
    assert am.mask_word(1, [39, 119, 159], spare=0x3F) == 0xFD9F_7727

    # ate_so[k] against a loop over the chains, X wherever an observed chain is X
    rng = np.random.default_rng(51)
    unload = rng.integers(0, 2, (40, wm.CHAINS), dtype=np.uint8)
    unload[rng.random(unload.shape) < 0.01] = am.X
    for word, _ in cases:
        observed = am.observed_chains(word, static)
        out = am.compact(unload, observed)
        for row in range(unload.shape[0]):
            for channel in range(am.CHANNELS):
                values = [unload[row, chain] for chain in range(wm.CHAINS)
                          if chain % 8 == channel and observed[chain]]
                expected = am.X if am.X in values else sum(values) % 2
                assert out[row, channel] == expected


@check
def configuration_words():
    assert am.k_min(wm.Capture()) == 23
    assert am.k_min(wm.Capture((4, 4, 4, 4), 0, True)) == 30
    assert am.k_min(wm.Capture((1, 1, 1, 1))) == 23
    assert am.k_min(wm.Capture((4, 1, 1, 1), 0b0001, True)) == 24
    word = am.comp_cfg(150, 4, 23, 6)
    assert word & 1 and (word >> 1) & 0xFF == 150 and (word >> 9) & 0xF == 4
    assert (word >> 13) & 0x3F == 23 and (word >> 19) & 0xFFFF == 6 and not word >> 35
    assert am.comp_cfg(1, 0, 63, 65535, start=False, stop=True) == (1 << 1 | 63 << 13 | 0xFFFF << 19 | 1 << 35)
    assert am.AteConfig(k=22).errors() and not am.AteConfig(k=23).errors()
    assert am.AteConfig(chain_len=151).errors() and am.AteConfig(warmup=16).errors()


# framing against an edge-by-edge model of the tester domain, with a core whose capture inverts every cell

class InvertingAte(am.AteModel):
    def capture(self, state, capture, tp_en=0):
        return 1 - state


def edge_model(lines, config, before):
    """ate_so sampled at every edge, for the ate_si of the lines."""
    table = wm.tables()['prpg']
    chains = [list(before[chain]) for chain in range(wm.CHAINS)]
    length = config.period()
    so_register = 0
    pending = None
    running = False
    cycle = 0
    period = 0
    word = 0
    state = 0
    sampled = []
    for drive, _, _ in lines:
        sampled.append(so_register)

        # shift pulse one edge after its ate_si sample
        so_register = 0
        if pending is not None:
            observed = am.observed_chains(word, config.static_mask)
            for chain in range(wm.CHAINS):
                if observed[chain] and chains[chain][-1]:
                    so_register ^= 1 << (chain % 8)
            for chain in range(wm.CHAINS):
                chains[chain] = [pending[chain]] + chains[chain][:-1]
            pending = None

        if not running:
            running = drive == am.START_CODE
            continue
        if cycle == 0:
            if period > 0:
                chains = [[1 - value for value in cells] for cells in chains]
            word = 0
            state = 0
        if cycle < am.MASK_LOAD_CYCLES:
            word |= drive << (8 * cycle)
        elif cycle < am.MASK_LOAD_CYCLES + config.warmup + config.chain_len:
            if cycle >= am.MASK_LOAD_CYCLES + config.warmup:
                pending = [((state >> a) ^ (state >> b) ^ (state >> c)) & 1 for a, b, c in table.tolist()]
            feedback = ((state >> 63) ^ (state >> 62) ^ (state >> 60) ^ (state >> 59)) & 1
            state = ((state << 1) & wm.WORD_MASK) | feedback
            for channel in range(8):
                state ^= ((drive >> channel) & 1) << (8 * channel)
        cycle += 1
        if cycle == length:
            cycle = 0
            period += 1
    return sampled


@check
def framing_edge_by_edge():
    rng = np.random.default_rng(61)
    for chain_len, warmup, k in ((150, 0, 15), (8, 3, 20), (1, 15, 63)):
        static = (rng.random(wm.CHAINS) < 0.1).astype(np.uint8)
        config = am.AteConfig(chain_len=chain_len, warmup=warmup, k=k, patterns=3, static_mask=static)
        period_si = [[int(value) for value in rng.integers(0, 256, warmup + chain_len)] for _ in range(4)]
        words = [am.mask_word(0), am.mask_word(1, [3, 11, 200]), am.mask_word(2, [42]), am.mask_word(3, [1])]
        before = rng.integers(0, 2, (wm.CHAINS, wm.MAX_CHAIN_LEN), dtype=np.uint8)
        result = InvertingAte().run(config, period_si, words, before=before.copy())
        lines = am.stream_lines(config, period_si, words, result.ate_so, np.random.default_rng(1))
        assert len(lines) == 1 + 3 * config.period() + 4 + warmup + chain_len + 2
        sampled = edge_model(lines, config, before)
        unload_edges = [1 + period * config.period() + 6 + warmup + shift
                        for period in range(4) for shift in range(chain_len)]
        for index, (drive, expect, care) in enumerate(lines):
            assert 0 <= drive < 256
            if index in unload_edges[:chain_len]:
                assert care == 0
                continue
            assert care == 0xFF, (chain_len, index)
            assert expect == sampled[index], (chain_len, index, expect, sampled[index])
        assert any(lines[edge][1] for edge in unload_edges[chain_len:])
        assert all(lines[index][1] == 0 for index in range(len(lines)) if index not in unload_edges)


# mask words against X, and the case folders

def generated_cases():
    results = {}
    with tempfile.TemporaryDirectory() as folder:
        for name in ATE_CASES:
            outdir = Path(folder) / name
            generated = gen_ate_case.generate(CASES / f'{name}.json', outdir, shared_model())
            results[name] = generated + ((outdir / 'ate_stream.txt').read_text(),)
    return results


_cases = None


def cases():
    global _cases
    if _cases is None:
        _cases = generated_cases()
    return _cases


@check
def mask_word_stops_x():
    for name in ('ate_basic', 'ate_stagger', 'ate_observe'):
        config, words, _, result, _ = cases()[name]
        unmasked_x = []
        for period in range(1, config.patterns + 1):
            with_word = am.compact(result.unload[period], am.observed_chains(words[period], config.static_mask))
            without = am.compact(result.unload[period], am.observed_chains(am.mask_word(0), config.static_mask))
            assert not (with_word == am.X).any(), (name, period)
            if (without == am.X).any():
                unmasked_x.append(period)
            assert np.array_equal(with_word, result.ate_so[period])
        if name == 'ate_basic':
            assert unmasked_x, 'no pattern of ate_basic puts X on ate_so without its mask word'
            notes.append(f'ate_basic: X on ate_so without the mask word in periods {unmasked_x}, none with it')


@check
def short_chain_tracks_x():
    config, words, _, result, _ = cases()['ate_short']
    assert config.chain_len == 8
    for period in range(1, config.patterns + 1):
        observed = am.observed_chains(words[period], config.static_mask)
        for channel in range(am.CHANNELS):
            live = [chain for chain in range(channel, wm.CHAINS, 8) if observed[chain]]
            column = result.ate_so[period][:, channel]
            if not live:
                assert (column == 0).all()
    known = sum(int((rows != am.X).sum()) for rows in result.ate_so[1:])
    notes.append(f'ate_short: {known} of {config.patterns * 8 * 8} unloaded ate_so bits are known '
                 f'(the tail cells start unknown)')


@check
def case_folders():
    case = CASES / 'ate_basic.json'
    with tempfile.TemporaryDirectory() as folder:
        run = subprocess.run([sys.executable, str(HERE / 'gen_ate_case.py'), str(case), folder],
                             capture_output=True, text=True)
        assert run.returncode == 0, run.stderr
        cfg = dict(line.split() for line in (Path(folder) / 'ate_cfg.txt').read_text().splitlines())
        stream = [line.split() for line in (Path(folder) / 'ate_stream.txt').read_text().splitlines()]
    assert list(cfg) == ['COMP_CFG', 'CFG_CAPTURE'] + [f'ATE_MASK{index}' for index in range(5)] + ['PATTERNS']
    word = int(cfg['COMP_CFG'], 16)
    assert word == am.comp_cfg(150, 4, 23, 6) and int(cfg['PATTERNS'], 16) == 6
    assert int(cfg['CFG_CAPTURE'], 16) == 0x2222
    assert all(len(fields) == 3 and all(len(value) == 2 for value in fields) for fields in stream)
    assert len(stream) == 1 + 6 * (4 + 4 + 150 + 23) + 4 + 4 + 150 + 2
    assert stream[0][0] == 'a5'
    assert '\n'.join(' '.join(fields) for fields in stream) + '\n' == cases()['ate_basic'][4]
    config, words, period_si, _, _ = cases()['ate_basic']
    lines = [tuple(int(value, 16) for value in fields) for fields in stream]
    assert all(expect & ~care == 0 for _, expect, care in lines)
    for period in range(config.patterns + 1):
        first = 1 + period * config.period()
        assert sum(lines[first + cycle][0] << (8 * cycle) for cycle in range(4)) == words[period]
        assert [line[0] for line in lines[first + 4:first + 4 + config.warmup + config.chain_len]] == period_si[period]
    for name, (config, *_) in cases().items():
        assert config.errors() == [], name
    observe = cases()['ate_observe'][0]
    assert observe.static_mask.sum() == 6 and observe.warmup == 15
    stagger = cases()['ate_stagger'][0]
    assert stagger.k == am.k_min(stagger.capture) == 30


# staggered shift: an ATE start with PHASE other than 0 is refused

@check
def phase_refuses_start():
    capture = wm.Capture((4, 4, 4, 4), 0, True)
    low = am.k_min(capture)
    assert am.AteConfig(capture=capture, k=low).refusals() == []
    for phase in range(1, 16):
        config = am.AteConfig(capture=capture, k=low, phase=phase)
        assert len(config.refusals()) == 1 and 'phase' in config.refusals()[0], phase
        assert config.refused_status() == am.CS_REFUSED | low << 8
        assert config.errors() == []

    # K_SMALL follows K alone, whatever else refuses the request
    assert am.AteConfig(capture=capture, k=low - 1, phase=0b1000).refused_status() == \
        am.CS_REFUSED | am.CS_K_SMALL | low << 8
    assert am.AteConfig(capture=capture, k=low - 1).refused_status() == am.CS_REFUSED | am.CS_K_SMALL | low << 8
    launch = wm.Capture((4, 4, 4, 4), 0, True, True)
    assert am.AteConfig(capture=launch, k=low, phase=1).refusals() == ['launch-on-shift', 'shift phase 0x1']
    assert am.CS_REFUSED == 1 << 3 and am.CS_K_SMALL == 1 << 6
    try:
        am.AteConfig(capture=capture, k=low).refused_status()
    except ValueError:
        pass
    else:
        raise AssertionError('an accepted request has a refused status')


def ate_case_files(case, folder):
    """Files of gen_ate_case for the case, or the generator's error."""
    path = Path(folder) / f'{case["name"]}.json'
    path.write_text(json.dumps(case))
    outdir = Path(folder) / case['name']
    try:
        gen_ate_case.generate(path, outdir, shared_model())
    except gen_ate_case.AteCaseError as error:
        return str(error), {}
    return None, {item.name: item.read_text() for item in outdir.iterdir()}


@check
def phase_ate_case_folders():
    base = json.loads((CASES / 'ate_short.json').read_text())
    with tempfile.TemporaryDirectory() as folder:
        _, plain = ate_case_files(dict(base, name='plain'), folder)
        _, zero = ate_case_files(dict(base, name='zero', shift={'phase': 0}), folder)
        error, refused = ate_case_files(dict(base, name='refused', shift={'phase': 6}, refused=True), folder)
        running, _ = ate_case_files(dict(base, name='running', shift={'phase': 6}), folder)
        accepted, _ = ate_case_files(dict(base, name='accepted', shift={'phase': 0}, refused=True), folder)

    # PHASE 0 written explicitly adds its register and changes nothing else
    assert plain['ate_stream.txt'] == cases()['ate_short'][4]
    assert zero['ate_cfg.txt'] == plain['ate_cfg.txt'] + 'CFG_SHIFT 00000000\n'
    assert {name: text for name, text in zero.items() if name != 'ate_cfg.txt'} == \
        {name: text for name, text in plain.items() if name != 'ate_cfg.txt'}

    assert error is None, error
    assert refused['ate_cfg.txt'] == plain['ate_cfg.txt'] + 'CFG_SHIFT 00000006\n'
    assert 'ate_stream.txt' not in refused
    info = {key: int(value, 16) for key, _, value in (line.split() for line in refused['ate_model.txt'].splitlines())}
    low = am.k_min(wm.Capture())
    assert info == {'refused': 1, 'k_min': low, 'comp_status': am.CS_REFUSED | low << 8}, info
    assert running is not None and 'shift phase 0x6' in running
    assert accepted is not None and 'accepted' in accepted



# test points: ATE_TP on dom_tp_en through every capture of an ATE session, no observation

class EnableProbe(am.AteModel):
    def __init__(self):
        super().__init__(shared_model().cut())
        self.enables = []

    def capture(self, state, capture, tp_en=0):
        self.enables.append(tp_en)
        return super().capture(state, capture, tp_en)


@check
def tp_ate_enables():
    base = json.loads((CASES / 'ate_short.json').read_text())
    with tempfile.TemporaryDirectory() as folder:
        path = Path(folder) / 'case.json'
        for tp, expected in (({'enable': False, 'ate_tp': '0x80000001'}, 0), ({'ate_tp': 0}, 0),
                             ({'enable': True, 'ate_tp': 0x8000_0001}, 0x8000_0001)):
            path.write_text(json.dumps(dict(base, tp=tp)))
            _, config = gen_ate_case.load_case(path)
            assert config.tp_enable == tp.get('enable', True) and config.tp_en() == expected
            probe = EnableProbe()
            gen_ate_case.generate(path, Path(folder) / 'out', probe)
            assert probe.enables == [expected] * config.patterns, (tp, probe.enables)
        path.write_text(json.dumps(dict(base, tp={'ate_tp': '0x1_0000_0000'})))
        try:
            gen_ate_case.load_case(path)
        except ValueError as error:
            assert 'ate_tp' in str(error)
        else:
            raise AssertionError('a 33-bit ATE_TP was taken')


@check
def tp_ate_case_folders():
    base = json.loads((CASES / 'ate_short.json').read_text())
    with tempfile.TemporaryDirectory() as folder:
        _, plain = ate_case_files(dict(base, name='plain'), folder)
        _, clear = ate_case_files(dict(base, name='clear', tp={'enable': False, 'ate_tp': '0xffffffff'}), folder)
        _, zero = ate_case_files(dict(base, name='zero', tp={'ate_tp': 0}), folder)

    # CFG_TP and ATE_TP are written after the other registers, and with no enable nothing else changes
    assert clear['ate_cfg.txt'] == plain['ate_cfg.txt'] + 'CFG_TP 00000000\nATE_TP ffffffff\n'
    assert zero['ate_cfg.txt'] == plain['ate_cfg.txt'] + 'CFG_TP 00000001\nATE_TP 00000000\n'
    for files in (clear, zero):
        assert {name: text for name, text in files.items() if name != 'ate_cfg.txt'} == \
            {name: text for name, text in plain.items() if name != 'ate_cfg.txt'}


@check
def tp_ate_control_points():
    # every control point on changes the captures of the core under test, so the expected stream
    base = json.loads((CASES / 'ate_basic.json').read_text())
    with tempfile.TemporaryDirectory() as folder:
        _, plain = ate_case_files(dict(base, name='plain'), folder)
        _, full = ate_case_files(dict(base, name='full', tp={'ate_tp': '0xffffffff'}), folder)
    assert full['ate_cfg.txt'] == plain['ate_cfg.txt'] + 'CFG_TP 00000001\nATE_TP ffffffff\n'
    assert full['ate_model.txt'] == plain['ate_model.txt']
    lines = [(one.split(), other.split()) for one, other in
             zip(plain['ate_stream.txt'].splitlines(), full['ate_stream.txt'].splitlines())]
    assert len(lines) == len(plain['ate_stream.txt'].splitlines()) == len(full['ate_stream.txt'].splitlines())
    assert all(one[0] == other[0] for one, other in lines)
    changed = sum(1 for one, other in lines if one[1:] != other[1:])
    assert changed, 'ATE_TP changes no expected ate_so bit'
    notes.append(f'ate_basic with ATE_TP 0xffffffff: {changed} of {len(lines)} stream lines expect another ate_so')


# encoding figure

def encoding_rate(warmup, cubes=ENCODE_CUBES):
    decompressor = am.Decompressor(warmup, ENCODE_CHAIN_LEN)
    rng = np.random.default_rng(CUBE_SEED)
    fill = np.random.default_rng(FILL_SEED)
    encoded = 0
    for _ in range(cubes):
        cube = am.random_cube(rng, ENCODE_CHAIN_LEN, ENCODE_MAX_CARE)
        ate_si = decompressor.solve(cube, fill)
        if ate_si is None:
            continue
        assert am.cube_met(cube, am.decompress(ate_si, warmup, ENCODE_CHAIN_LEN)), 'solved cube not loaded'
        encoded += 1
    return encoded / cubes


@check
def encoding_figure():
    rate = encoding_rate(ENCODE_WARMUP)
    print(f'encoding: {rate:.1%} of {ENCODE_CUBES} cubes with 1 to {ENCODE_MAX_CARE} care bits encode at '
          f'C = {ENCODE_CHAIN_LEN}, WARMUP = {ENCODE_WARMUP} (target {ENCODE_TARGET:.0%})')
    for warmup in (7, 4):
        notes.append(f'encoding at WARMUP = {warmup}, same cubes: {encoding_rate(warmup):.1%}')
    assert rate >= ENCODE_TARGET, f'encoding {rate:.1%} below the target {ENCODE_TARGET:.0%}'


def main(argv):
    return wtn_checks.run(checks, notes, set(argv[1:]))


if __name__ == '__main__':
    sys.exit(main(sys.argv))
