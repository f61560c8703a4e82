import re
import zlib
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
TABLES = ROOT / 'doc' / 'tables.rst'

CHAINS = 160
MAX_CHAIN_LEN = 150
GROUPS = 4
WIDTH = 64
WORD_MASK = (1 << WIDTH) - 1
MAX_SLICES = 32
MIN_PATS = 16
MAX_PATS = 1024
INTERVAL_PATS = 16

# unknown value of the four-valued simulation
X_VALUE = 2

PRPG_TAPS = (63, 62, 60, 59)
MISR_POLY = 0x1B

K_ENTER = 5
K_SLICE = 4
K_EXIT_FIXED = 11
SE_SETTLE = 2

# launch-on-shift: one capture pulse after the launch, then two edges without a pulse
LOS_TRAIN = 1
LOS_IDLE = 2

# exit edges from x0: reset asserted, test mode and bypass off, isolation and hold off
EXIT_RESET = 2
EXIT_TEST_OFF = 10
EXIT_ISO_OFF = 11

OTP_SET_WORDS = 256
OTP_SEED_WORD = 0
OTP_FINAL_WORD = 8
OTP_INTERVAL_WORD = 16

GROUP_MASK = (1 << GROUPS) - 1

# test points: observation point k lies in group k // TP_PER_GROUP
TEST_POINTS = 32
TP_PER_GROUP = TEST_POINTS // GROUPS
TP_MASK = (1 << TEST_POINTS) - 1

# with CFG_TP.TP_ENABLE set the seed record carries tp_en and obs_mask before its CRC
OTP_TP_EN_WORD = 7
OTP_OBS_MASK_WORD = 8
OTP_FINAL_WORD_TP = 10

# words of a slice's seed and final signature records, read by the prefetch
PREFETCH_WORDS = 11
PREFETCH_WORDS_TP = 13

MODE_SLICE = 0
MODE_KEYON = 1

ERR_NONE = 0
ERR_CFG = 1
ERR_OTP = 2
ERR_DENIED = 3
ERR_QTIMEOUT = 4
ERR_WATCHDOG = 5

OP_RUN = 1
OP_RUN_SLICE = 2
OP_ABORT = 3
OP_CLEAR = 4


# constant tables

def read_tables(path=TABLES):
    sections = {}
    name = None
    rows = None
    lines = Path(path).read_text().splitlines()
    for number, line in enumerate(lines):
        if number + 1 < len(lines) and re.fullmatch(r'\^+', lines[number + 1].strip() or '-'):
            name = line.strip()
            rows = sections.setdefault(name, [])
            continue
        match = re.fullmatch(r'\s+\* - (\d+)', line)
        if match and rows is not None:
            index = int(match.group(1))
            values = re.fullmatch(r'\s+- ([\d, ]+)', lines[number + 1])
            if values is None or index != len(rows):
                raise ValueError(f'{path}: unexpected table row at line {number + 1}')
            rows.append(tuple(int(word) for word in values.group(1).split(',')))
    return {key: np.array(value, dtype=np.int64) for key, value in sections.items()}


def read_tables_pkg(path=ROOT / 'rtl' / 'wtn_tables_pkg.sv'):
    tables = {}
    text = Path(path).read_text()
    for match in re.finditer(r'localparam[^\n]*?\b(\w+)\s*\[\d+\]\[3\]\s*=\s*\'\{(.*?)\};', text, re.S):
        rows = re.findall(r"'\{\s*6'd(\d+),\s*6'd(\d+),\s*6'd(\d+)\s*\}", match.group(2))
        tables[match.group(1)] = np.array(rows, dtype=np.int64)
    return tables


_tables = None


def tables():
    global _tables
    if _tables is None:
        raw = read_tables()
        _tables = {
            'prpg': raw['PRPG phase shifter'],
            'compactor': raw['Space compactor'],
            'observation': raw['Observation compactor'],
        }
        for key, value in _tables.items():
            rows = TEST_POINTS if key == 'observation' else CHAINS
            if value.shape != (rows, 3) or value.min() < 0 or value.max() >= WIDTH:
                raise ValueError(f'table {key} has shape {value.shape}')
    return _tables


def compactor_matrix(key='compactor'):
    rows = tables()[key]
    matrix = np.zeros((rows.shape[0], WIDTH), dtype=np.uint8)
    for row, inputs in enumerate(rows):
        for bit in inputs:
            matrix[row, bit] ^= 1
    return matrix


def observation_matrix():
    return compactor_matrix('observation')


# prpg and phase shifter

def prpg_step(state):
    feedback = 0
    for tap in PRPG_TAPS:
        feedback ^= (state >> tap) & 1
    return ((state << 1) & WORD_MASK) | feedback


def prpg_states(seed, count):
    if not 0 < seed <= WORD_MASK:
        raise ValueError(f'seed {seed:#x} is not a nonzero 64-bit value')
    states = np.empty(count, dtype=np.uint64)
    state = seed
    for index in range(count):
        states[index] = state
        state = prpg_step(state)
    return states, state


def state_bits(states):
    states = np.asarray(states, dtype=np.uint64)
    return ((states[:, None] >> np.arange(WIDTH, dtype=np.uint64)) & np.uint64(1)).astype(np.uint8)


def phase_shift(bits, table=None):
    table = tables()['prpg'] if table is None else table
    return bits[:, table[:, 0]] ^ bits[:, table[:, 1]] ^ bits[:, table[:, 2]]


def scan_in_stream(seed, count):
    """Bit shifted into every chain at shifts 0..count-1 of a slice, as [count, CHAINS]."""
    states, _ = prpg_states(seed, count)
    return phase_shift(state_bits(states))


# space compactor and misr

def pack_words(bits):
    bits = np.ascontiguousarray(bits, dtype=np.uint8)
    if bits.shape[-1] < WIDTH:
        padded = np.zeros(bits.shape[:-1] + (WIDTH,), dtype=np.uint8)
        padded[..., :bits.shape[-1]] = bits
        bits = padded
    packed = np.packbits(bits, axis=-1, bitorder='little')
    return packed.view('<u8')[..., 0]


def compact(unload, mask_bits):
    """MISR input words for unload rows [steps, CHAINS] of 0/1, masked chains forced to 0."""
    data = np.asarray(unload, dtype=np.uint8) & (1 - np.asarray(mask_bits, dtype=np.uint8))
    words = (data.astype(np.int32) @ compactor_matrix().astype(np.int32)) & 1
    return pack_words(words.astype(np.uint8))


def value_bits(values, width):
    values = np.asarray(values, dtype=np.uint64)
    return ((values[..., None] >> np.arange(width, dtype=np.uint64)) & np.uint64(1)).astype(np.uint8)


def group_points(groups):
    """Observation points of the groups whose bits are set."""
    return sum(((1 << TP_PER_GROUP) - 1) << (TP_PER_GROUP * group) for group in range(GROUPS) if (groups >> group) & 1)


def observation_registers(samples, obs_mask, group_mask=0):
    """O_w of every pattern from dom_tp_obs samples [patterns, 32] of 0, 1 or X; masked points and the
    points of groups without a capture pulse read 0.

    Returns the registers as ints and the unknown bits of each, which an unmasked X leaves set.
    """
    samples = np.asarray(samples, dtype=np.uint8)
    keep = 1 - value_bits(obs_mask | group_points(group_mask), TEST_POINTS)
    known = (samples == 1) & (keep == 1)
    unknown = (samples == X_VALUE) & (keep == 1)
    return pack_words(known.astype(np.uint8)), pack_words(unknown.astype(np.uint8))


def observation_words(registers):
    """MISR input B of every observation register: B[k] is the XOR of O[p] over the points p whose row holds k."""
    bits = value_bits(registers, TEST_POINTS).astype(np.int32)
    return pack_words(((bits @ observation_matrix().astype(np.int32)) & 1).astype(np.uint8))


def observation_unknown(unknown):
    """MISR inputs reached by the unknown bits of each observation register."""
    bits = value_bits(unknown, TEST_POINTS).astype(np.int32)
    return pack_words(((bits @ observation_matrix().astype(np.int32)) > 0).astype(np.uint8))


def misr_step(signature, data):
    top = signature >> (WIDTH - 1)
    signature = (signature << 1) & WORD_MASK
    if top:
        signature ^= MISR_POLY
    return signature ^ data


def misr_run(signature, words, every=None):
    """Steps the MISR over words; returns the final value and the value after every 'every' steps."""
    snapshots = []
    for count, data in enumerate(words.tolist(), 1):
        top = signature >> 63
        signature = ((signature << 1) & WORD_MASK) ^ data
        if top:
            signature ^= MISR_POLY
        if every and count % every == 0:
            snapshots.append(signature)
    return signature, snapshots


# crc and otp records

def crc32_words(words):
    return zlib.crc32(b''.join(int(word).to_bytes(4, 'little') for word in words)) & 0xFFFFFFFF


def split64(value):
    return [value & 0xFFFFFFFF, (value >> 32) & 0xFFFFFFFF]


def mask_words(mask_bits):
    value = mask_value(mask_bits)
    return [(value >> (32 * index)) & 0xFFFFFFFF for index in range(CHAINS // 32)]


def mask_value(mask_bits):
    return sum(1 << chain for chain in range(CHAINS) if mask_bits[chain])


def seed_record(seed, mask_bits, tp=None):
    """Seed record words; tp = (tp_en, obs_mask) gives the 10-word record of TP_ENABLE set."""
    data = split64(seed) + mask_words(mask_bits)
    if tp is not None:
        data += [tp[0] & TP_MASK, tp[1] & TP_MASK]
    return data + [crc32_words(data)]


def final_word(tp=None):
    return OTP_FINAL_WORD if tp is None else OTP_FINAL_WORD_TP


def signature_record(signature):
    data = split64(signature)
    return data + [crc32_words(data)]


def record_set(seed, mask_bits, final, intervals, tp=None):
    """Word offset -> value for one slice's record set; tp = (tp_en, obs_mask) with TP_ENABLE set."""
    words = {}
    for offset, value in enumerate(seed_record(seed, mask_bits, tp)):
        words[OTP_SEED_WORD + offset] = value
    for offset, value in enumerate(signature_record(final)):
        words[final_word(tp) + offset] = value
    for index, signature in enumerate(intervals):
        for offset, value in enumerate(signature_record(signature)):
            words[OTP_INTERVAL_WORD + 3 * index + offset] = value
    return words


def write_image(path, base, sets):
    """$readmemh image at word addresses (byte address / 4) from the byte address base of CFG_OTP_BASE."""
    lines = []
    for slice_index in sorted(sets):
        words = sets[slice_index]
        start = (base >> 2) + slice_index * OTP_SET_WORDS
        previous = None
        for offset in sorted(words):
            if previous is None or offset != previous + 1:
                lines.append(f'@{start + offset:08x}')
            lines.append(f'{words[offset]:08x}')
            previous = offset
    Path(path).write_text('\n'.join(lines) + '\n')


# configuration

@dataclass
class Capture:
    pulses: tuple = (2, 2, 2, 2)
    group_mask: int = 0
    stagger: bool = False
    launch: bool = False

    def active(self):
        return [group for group in range(GROUPS) if not (self.group_mask >> group) & 1]

    def loc_train_length(self):
        """Launch-on-capture train, which ATE sessions and K_MIN use whatever launch holds."""
        counts = [self.pulses[group] for group in self.active()]
        if not counts:
            return 0
        return sum(counts) if self.stagger else max(counts)

    def train_length(self):
        return LOS_TRAIN if self.launch else self.loc_train_length()

    def window(self):
        if self.launch:
            return LOS_TRAIN + LOS_IDLE
        return self.train_length() + 2 * SE_SETTLE

    def schedule(self):
        """Groups pulsed in each train cycle."""
        active = self.active()
        if self.launch:
            return [tuple(active)]
        if self.stagger:
            return [(group,) for group in active for _ in range(self.pulses[group])]
        length = self.train_length()
        return [tuple(group for group in active if cycle >= length - self.pulses[group])
                for cycle in range(length)]


@dataclass
class Config:
    mode: int = MODE_SLICE
    slices: int = 1
    pats: int = 256
    chain_len: int = 150
    stop_on_fail: bool = False
    capture: Capture = field(default_factory=Capture)
    qch_retries: int = 3
    retry_wait: int = 16
    reset_hold: int = 16
    wake_abort: bool = False
    qtimeout: int = 0x10000
    otp_base: int = 0
    otp_retries: int = 2
    pready_timeout: int = 16
    diag_enable: bool = False
    phase: int = 0
    tp_enable: bool = False
    ate_tp: int = 0

    def register_words(self):
        session = ((self.mode & 3) | (int(self.stop_on_fail) << 2) | ((self.slices & 0x3F) << 4)
                   | ((self.pats & 0x7FF) << 10) | ((self.chain_len & 0xFF) << 24))
        capture = 0
        for group in range(GROUPS):
            capture |= (self.capture.pulses[group] & 0xF) << (4 * group)
        capture |= (self.capture.group_mask & 0xF) << 16
        capture |= int(self.capture.stagger) << 20
        capture |= int(self.capture.launch) << 21
        qch = ((self.qch_retries & 0xF) | ((self.retry_wait & 0xFF) << 8)
               | ((self.reset_hold & 0xFF) << 16) | (int(self.wake_abort) << 31))
        otp = (self.otp_retries & 0xF) | ((self.pready_timeout & 0xFF) << 8)
        return {
            'cfg_session': session,
            'cfg_capture': capture,
            'cfg_qch': qch,
            'cfg_qtimeout': self.qtimeout & 0xFFFFFF,
            'cfg_otp_base': self.otp_base & 0xFFFFFFFC,
            'cfg_otp': otp,
            'cfg_diag': int(self.diag_enable),
            'cfg_shift': self.phase & GROUP_MASK,
            'cfg_tp': int(self.tp_enable),
            'ate_tp': self.ate_tp & TP_MASK,
        }


REGISTER_OFFSETS = {
    'cfg_session': 0x004,
    'cfg_capture': 0x008,
    'cfg_qch': 0x00C,
    'cfg_qtimeout': 0x010,
    'cfg_otp_base': 0x014,
    'cfg_otp': 0x018,
    'cfg_diag': 0x01C,
    'cfg_shift': 0x058,
    'cfg_tp': 0x05C,
    'ate_tp': 0x094,
}


def diag_word(valid, no_fail, invalid, slice_index, interval, pattern):
    return (int(valid) | int(no_fail) << 1 | int(invalid) << 2 | (slice_index & 0x1F) << 3
            | (interval & 0x3F) << 8 | (pattern & 0x3FF) << 14)


def command_word(op, slice_index=0):
    return (op & 0xF) | ((slice_index & 0x1F) << 8)


def slice_length(config):
    return (config.pats + 1) * config.chain_len + config.pats * config.capture.window() + K_SLICE


def prefetch_words(config):
    return PREFETCH_WORDS_TP if config.tp_enable else PREFETCH_WORDS


def record_budget(config):
    return (config.otp_retries + 1) * prefetch_words(config) * (config.pready_timeout + 2) + 16


def interval_budget(config):
    return (config.otp_retries + 1) * 3 * (config.pready_timeout + 2) + 16


def config_errors(config, op=OP_RUN):
    """Reasons for which RUN or RUN_SLICE must refuse the configuration with ERR=CFG."""
    errors = []
    if config.mode not in (MODE_SLICE, MODE_KEYON):
        errors.append(f'mode {config.mode}')
    if op == OP_RUN and config.mode == MODE_KEYON and not 1 <= config.slices <= MAX_SLICES:
        errors.append(f'slices {config.slices}')
    if not (MIN_PATS <= config.pats <= MAX_PATS and config.pats % INTERVAL_PATS == 0):
        errors.append(f'pats {config.pats}')
    if not 1 <= config.chain_len <= MAX_CHAIN_LEN:
        errors.append(f'chain_len {config.chain_len}')
    for group in range(GROUPS):
        if not 1 <= config.capture.pulses[group] <= 4:
            errors.append(f'pulses[{group}] {config.capture.pulses[group]}')
    if config.capture.group_mask & 0xF == 0xF:
        errors.append('every group masked')
    if config.capture.launch and config.capture.stagger:
        errors.append('launch-on-shift with stagger')
    if config.capture.launch and config.phase & GROUP_MASK:
        errors.append(f'launch-on-shift with shift phase {config.phase & GROUP_MASK:#x}')
    if config.reset_hold < 1:
        errors.append('reset_hold 0')
    if config.qtimeout < 1:
        errors.append('qtimeout 0')
    if config.pready_timeout < 1:
        errors.append('pready_timeout 0')
    if errors:
        return errors
    if op == OP_RUN and config.mode == MODE_KEYON and config.slices > 1:
        if slice_length(config) < record_budget(config):
            errors.append(f'slice length {slice_length(config)} below prefetch budget {record_budget(config)}')
    if config.diag_enable:
        interval = INTERVAL_PATS * (config.chain_len + config.capture.window())
        if interval < interval_budget(config):
            errors.append(f'interval {interval} below record budget {interval_budget(config)}')
    return errors


def run_slices(config, op=OP_RUN, slice_index=0):
    if op == OP_RUN and config.mode == MODE_KEYON:
        return list(range(config.slices))
    return [slice_index]


def predict(config, slices=None):
    count = len(slices) if slices is not None else (config.slices if config.mode == MODE_KEYON else 1)
    return K_ENTER + count * slice_length(config) + K_EXIT_FIXED + config.reset_hold


def exit_edges(config, x0):
    """Edges of the exit that starts at x0, ending with E where dom_rst_n and qreq_n rise."""
    return {
        'se_off': x0,
        'reset': x0 + EXIT_RESET,
        'test_off': x0 + EXIT_TEST_OFF,
        'iso_off': x0 + EXIT_ISO_OFF,
        'end': x0 + EXIT_ISO_OFF + config.reset_hold,
    }


def slice_edges(config, position):
    """Load edge, last shift edge and compare edge of the slice at position k of the session."""
    load = K_ENTER + position * slice_length(config)
    last = load + (config.pats + 1) * config.chain_len + config.pats * config.capture.window()
    return load, last, last + 2


def end_at_boundary(config, position):
    """PREDICT of a session that ends at the slice load of the slice at position k."""
    return K_ENTER + position * slice_length(config) + K_EXIT_FIXED + config.reset_hold


# expected responses

class XError(Exception):
    pass


class ObservationXError(XError):
    def __init__(self, message, points):
        super().__init__(message)
        self.points = points


class ModelError(Exception):
    pass


@dataclass
class SliceResult:
    signature: int
    intervals: list
    final_state: np.ndarray
    unload: np.ndarray = None
    observations: np.ndarray = None
    samples: np.ndarray = None


def slice_spec(spec):
    """(seed, mask_bits, tp_en, obs_mask) of a slice given as (seed, mask_bits) or with its test-point words."""
    if len(spec) == 2:
        return spec[0], spec[1], 0, 0
    return tuple(spec)


def shifted(state, bits):
    """Scan state after shifting rows bits [k, CHAINS] into every chain, the first row first."""
    count = bits.shape[0]
    out = np.empty_like(state)
    out[:, count:] = state[:, :MAX_CHAIN_LEN - count]
    out[:, :count] = bits[::-1].T
    return out


def checked_registers(samples, obs_mask, group_mask, label=''):
    registers, unknown = observation_registers(samples, obs_mask, group_mask)
    if unknown.any():
        points = sorted({int(point) for point in np.nonzero(value_bits(unknown, TEST_POINTS))[1]})
        raise ObservationXError(f'{label}X reaches the MISR through unmasked observation points {points}', points)
    return registers


def misr_words(unload, mask_bits, length, registers=None):
    """MISR input of every unloading shift; O_w joins the first shift of window w+1."""
    words = compact(np.where(unload == X_VALUE, 0, unload), mask_bits)
    if registers is not None:
        words[::length] ^= observation_words(registers)
    return words


class ResponseModel:
    """Slices of a session through the core under test, simulated by kyupy in four-valued logic."""

    # a launch-on-shift capture that reads the state before the launch, as a slow defect does
    reads_first = False

    # Up to this many patterns the scan netlist runs them one at a time, because that takes less
    # than building its batched simulator.
    scan_single_max = 64

    def __init__(self, cut=None, batch=1024, scan=None):
        self.batch = batch
        self._cut = cut
        self._single = None
        self._scan = scan
        self._scan_single = None

    def cut(self, patterns):
        import wtn_sim4
        if patterns > 1:
            if self._cut is None:
                self._cut = wtn_sim4.fast_cut(self.batch)
            return self._cut
        if self._single is None:
            self._single = wtn_sim4.fast_cut(1)
        return self._single

    def scan_cut(self, patterns):
        import wtn_sim4
        if patterns > self.scan_single_max:
            if self._scan is None:
                self._scan = wtn_sim4.fast_scan(self.batch)
            return self._scan
        if self._scan_single is None:
            self._scan_single = wtn_sim4.fast_scan(1)
        return self._scan_single

    def reset_state(self):
        import cut_kyupy
        state = np.zeros((CHAINS, MAX_CHAIN_LEN), dtype=np.uint8)
        for chain, cell in cut_kyupy.X_CELLS:
            state[chain, cell] = cut_kyupy.X
        return state

    def x_chains(self):
        import cut_kyupy
        return tuple(cut_kyupy.X_CHAINS)

    @staticmethod
    def _tp_args(tp_en, start, stop):
        # With TP_ENABLE clear the netlist is called exactly as before test points existed.
        if tp_en is None:
            return {}
        return {'tp_en': tp_en[start:stop], 'observe': True}

    @staticmethod
    def _samples(tp_en, count):
        return None if tp_en is None else np.empty((count, TEST_POINTS), dtype=np.uint8)

    def _capture(self, loaded, capture, tp_en=None):
        """Responses of the loaded states and, with tp_en per pattern, the dom_tp_obs samples."""
        cut = self.cut(loaded.shape[0])
        out = np.empty_like(loaded)
        samples = self._samples(tp_en, loaded.shape[0])
        for start in range(0, loaded.shape[0], cut.patterns):
            part = loaded[start:start + cut.patterns]
            stop = start + part.shape[0]
            result = cut.capture(part, capture.pulses, capture.group_mask, capture.stagger,
                                 iso=True, bypass=True, fn_in=None, mem_data=None, probe=None,
                                 **self._tp_args(tp_en, start, stop))
            if tp_en is None:
                out[start:stop] = result
            else:
                out[start:stop], samples[start:stop] = result
        return out, samples

    def _launch(self, first, scan_in, tp_en=None):
        """Launch state: the last shift of a load window on the scan netlist, dom_se = 1."""
        cut = self.scan_cut(first.shape[0])
        out = np.empty_like(first)
        for start in range(0, first.shape[0], cut.patterns):
            stop = min(start + cut.patterns, first.shape[0])
            extra = {} if tp_en is None else {'tp_en': tp_en[start:stop]}
            out[start:stop] = cut.shift(first[start:stop], scan_in[start:stop], **extra)
        return out

    def _los_capture(self, first, launched, capture, tp_en=None):
        """Response one edge after the launch, dom_se = 0, one pulse on every unmasked group."""
        cut = self.scan_cut(launched.shape[0])
        out = np.empty_like(launched)
        samples = self._samples(tp_en, launched.shape[0])
        for start in range(0, launched.shape[0], cut.patterns):
            part = launched[start:start + cut.patterns]
            stop = start + part.shape[0]
            result = cut.clock(part, capture.schedule(), iso=True, bypass=True, fn_in=None, mem_data=None,
                               probe=None, **self._tp_args(tp_en, start, stop))
            if tp_en is None:
                out[start:stop] = result
            else:
                out[start:stop], samples[start:stop] = result
        return out, samples

    @staticmethod
    def _check_launch(launched, loaded):
        if np.array_equal(launched, loaded):
            return
        pattern, chain, cell = (int(value) for value in np.argwhere(launched != loaded)[0])
        raise ModelError(f'pattern {pattern}, chain {chain}, cell {cell}: the scan-path shift '
                         f'gives {launched[pattern, chain, cell]}, the scan-in stream {loaded[pattern, chain, cell]}')

    def _los_full_length(self, loaded, last_shifts, befores, capture, tp_en=None):
        """Responses of fully reloaded patterns; befores maps the first pattern of a slice to its start state."""
        # Before the launch a chain's last cell holds the previous response's first cell. The first
        # launch runs with that cell at X, and a launch state equal to the stream shows that it does
        # not depend on it, so every pattern is captured at once. The launch then runs again from
        # the complete state.
        first = np.empty_like(loaded)
        first[:, :, :-1] = loaded[:, :, 1:]
        first[:, :, -1] = 2
        launched = self._launch(first, last_shifts, tp_en)
        self._check_launch(launched, loaded)
        captured, samples = self._los_capture(first, launched, capture, tp_en)

        first[1:, :, -1] = captured[:-1, :, 0]
        for pattern, state in befores.items():
            first[pattern, :, -1] = state[:, 0]
        launched = self._launch(first, last_shifts, tp_en)
        self._check_launch(launched, loaded)
        if self.reads_first:
            captured, samples = self._los_capture(first, launched, capture, tp_en)
        return captured, samples

    def loaded_states(self, stream, pats, chain_len):
        """Scan state after every load window for chain_len = MAX_CHAIN_LEN (no carried tail)."""
        windows = stream[:pats * chain_len].reshape(pats, chain_len, CHAINS)
        return np.ascontiguousarray(windows[:, ::-1, :].transpose(0, 2, 1))

    def run_slice(self, seed, mask_bits, config, before, tp_en=0, obs_mask=0):
        """Signature, interval signatures and end state of one slice started from state 'before'."""
        pats = config.pats
        length = config.chain_len
        launch = config.capture.launch
        stream = scan_in_stream(seed, (pats + 1) * length)
        mask_bits = np.asarray(mask_bits, dtype=np.uint8)
        enables = np.full(pats, tp_en, dtype=np.int64) if config.tp_enable else None

        if length == MAX_CHAIN_LEN:
            loaded = self.loaded_states(stream, pats, length)
            if launch:
                last_shifts = stream[length - 1:pats * length:length]
                captured, samples = self._los_full_length(loaded, last_shifts, {0: before}, config.capture, enables)
            else:
                captured, samples = self._capture(loaded, config.capture, enables)
        else:
            captured = np.empty((pats, CHAINS, MAX_CHAIN_LEN), dtype=np.uint8)
            samples = self._samples(enables, pats)
            firsts = np.empty_like(captured) if launch else None
            loads = np.empty_like(captured) if launch else None
            state = before
            for pattern in range(pats):
                window = stream[pattern * length:(pattern + 1) * length]
                loaded = shifted(state, window)[None]
                one = None if enables is None else enables[pattern:pattern + 1]
                if launch:
                    first = shifted(state, window[:-1])[None]
                    firsts[pattern], loads[pattern] = first[0], loaded[0]
                    response, sample = self._los_capture(first, loaded, config.capture, one)
                else:
                    response, sample = self._capture(loaded, config.capture, one)
                state = response[0]
                captured[pattern] = state
                if samples is not None:
                    samples[pattern] = sample[0]

            # With chain tails each launch waits for the previous response, so the patterns are
            # captured from the stream's load and their launch shifts run together afterwards.
            # A launch state that differs from that load raises.
            if launch:
                launched = self._launch(firsts, stream[length - 1:pats * length:length], enables)
                self._check_launch(launched, loads)

        # unload of pattern p in window p+1, tail cell first
        unload = captured[:, :, MAX_CHAIN_LEN - 1:MAX_CHAIN_LEN - 1 - length:-1] if length < MAX_CHAIN_LEN \
            else captured[:, :, ::-1]
        unload = unload.transpose(0, 2, 1).reshape(pats * length, CHAINS)
        live = unload[:, mask_bits == 0]
        if (live == 2).any():
            chains = np.nonzero(unload == 2)[1]
            bad = sorted({int(chain) for chain in chains if not mask_bits[chain]})
            raise XError(f'X reaches the unload of unmasked chains {bad}')
        registers = None if samples is None else checked_registers(samples, obs_mask, config.capture.group_mask)
        words = misr_words(unload, mask_bits, length, registers)
        signature, intervals = misr_run(0, words, every=INTERVAL_PATS * length)

        end = np.empty((CHAINS, MAX_CHAIN_LEN), dtype=np.uint8)
        end[:, length:] = captured[-1][:, :MAX_CHAIN_LEN - length]
        end[:, :length] = stream[pats * length:][::-1].T
        return SliceResult(signature, intervals, end, unload, registers, samples)

    def run_session(self, slices, config, before=None, keep_unload=False):
        """Slices given as (seed, mask_bits) or (seed, mask_bits, tp_en, obs_mask); a KEYON session runs
        them back to back. The test-point words count only with config.tp_enable."""
        state = self.reset_state() if before is None else before
        results = []
        slices = [slice_spec(spec) for spec in slices]
        if config.chain_len == MAX_CHAIN_LEN and len(slices) > 1:
            return self._run_full_length(slices, config, state, keep_unload)
        for seed, mask_bits, tp_en, obs_mask in slices:
            result = self.run_slice(seed, mask_bits, config, state, tp_en, obs_mask)
            if not keep_unload:
                result.unload = None
            results.append(result)
            state = result.final_state
        return results

    def _run_full_length(self, slices, config, before, keep_unload=False):
        # chains are fully reloaded every window, so the slices are independent and batched together
        pats = config.pats
        length = config.chain_len
        streams = [scan_in_stream(seed, (pats + 1) * length) for seed, *_ in slices]
        loaded = np.concatenate([self.loaded_states(stream, pats, length) for stream in streams])
        enables = None
        if config.tp_enable:
            enables = np.repeat(np.array([spec[2] for spec in slices], dtype=np.int64), pats)
        if config.capture.launch:
            last_shifts = np.concatenate([stream[length - 1:pats * length:length] for stream in streams])
            befores = {0: before}
            for index in range(1, len(slices)):
                befores[index * pats] = streams[index - 1][pats * length:][::-1].T
            captured, samples = self._los_full_length(loaded, last_shifts, befores, config.capture, enables)
        else:
            captured, samples = self._capture(loaded, config.capture, enables)
        results = []
        for index, (seed, mask_bits, tp_en, obs_mask) in enumerate(slices):
            part = captured[index * pats:(index + 1) * pats]
            mask_bits = np.asarray(mask_bits, dtype=np.uint8)
            unload = part[:, :, ::-1].transpose(0, 2, 1).reshape(pats * length, CHAINS)
            if (unload[:, mask_bits == 0] == 2).any():
                chains = sorted({int(chain) for chain in np.nonzero(unload == 2)[1] if not mask_bits[chain]})
                raise XError(f'slice {index}: X reaches the unload of unmasked chains {chains}')
            registers = None
            part_samples = None if samples is None else samples[index * pats:(index + 1) * pats]
            if samples is not None:
                registers = checked_registers(part_samples, obs_mask, config.capture.group_mask, f'slice {index}: ')
            words = misr_words(unload, mask_bits, length, registers)
            signature, intervals = misr_run(0, words, every=INTERVAL_PATS * length)
            end = streams[index][pats * length:][::-1].T.copy()
            results.append(SliceResult(signature, intervals, end, unload if keep_unload else None, registers,
                                       part_samples))
        return results
