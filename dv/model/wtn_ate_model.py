from dataclasses import dataclass, field

import numpy as np

import wtn_model as wm

CHANNELS = 8
MASK_LOAD_CYCLES = 4
START_CODE = 0xA5
MAX_WARMUP = 15
MAX_K = 63
MAX_PATTERNS = 65535
CAPTURE_OVERHEAD = 20
X = 2

# comp_status bits
CS_REFUSED = 1 << 3
CS_K_SMALL = 1 << 6
CS_K_MIN_SHIFT = 8

MASK_LISTED = 1
MASK_OBSERVE = 2
UNUSED_INDEX = 255
MASK_INDICES = 3

STAGE_SPACING = wm.WIDTH // CHANNELS
WORD_BITS = 64


# configuration words

def k_min(capture):
    return CAPTURE_OVERHEAD + (capture.loc_train_length() + 2 * wm.SE_SETTLE + 1) // 2


def comp_cfg(chain_len, warmup, k, patterns, start=True, stop=False):
    return (int(start) | (chain_len & 0xFF) << 1 | (warmup & 0xF) << 9 | (k & 0x3F) << 13
            | (patterns & 0xFFFF) << 19 | int(stop) << 35)


def capture_word(capture):
    return wm.Config(capture=capture).register_words()['cfg_capture']


def ate_mask_words(mask_bits):
    return wm.mask_words(mask_bits)


def mask_word(mode, chains=(), spare=0):
    """Pattern mask word: up to three chain indices, 255 for an unused slot, and the mode."""
    chains = list(chains)
    if len(chains) > MASK_INDICES:
        raise ValueError(f'{len(chains)} chain indices in one mask word')
    chains += [UNUSED_INDEX] * (MASK_INDICES - len(chains))
    word = 0
    for slot, chain in enumerate(chains):
        word |= (chain & 0xFF) << (8 * slot)
    return word | (mode & 3) << 24 | (spare & 0x3F) << 26


def word_mask_bits(word):
    """Chains masked by a pattern mask word (1 = masked)."""
    mode = (word >> 24) & 3
    indices = [(word >> (8 * slot)) & 0xFF for slot in range(MASK_INDICES)]
    bits = np.zeros(wm.CHAINS, dtype=np.uint8)
    if mode == MASK_LISTED:
        for index in indices:
            if index < wm.CHAINS:
                bits[index] = 1
    elif mode == MASK_OBSERVE:
        bits[:] = 1
        if indices[0] < wm.CHAINS:
            bits[indices[0]] = 0
    return bits


def observed_chains(word, static_bits):
    return (1 - word_mask_bits(word)) & (1 - np.asarray(static_bits, dtype=np.uint8))


def compact(unload, observed):
    """ate_so rows [shifts, CHANNELS] of 0, 1 or X from unload rows [shifts, CHAINS] of 0, 1 or X."""
    unload = np.asarray(unload, dtype=np.uint8)
    out = np.zeros((unload.shape[0], CHANNELS), dtype=np.uint8)
    for channel in range(CHANNELS):
        chains = [chain for chain in range(channel, wm.CHAINS, CHANNELS) if observed[chain]]
        if not chains:
            continue
        values = unload[:, chains]
        known = np.bitwise_xor.reduce(values & 1, axis=1)
        out[:, channel] = np.where((values == X).any(axis=1), X, known)
    return out


# decompressor

def inject(state, byte):
    for channel in range(CHANNELS):
        state ^= ((byte >> channel) & 1) << (STAGE_SPACING * channel)
    return state


def dec_outputs(state):
    """Scan-in register of every chain for a generator state, through the PRPG phase shifter."""
    return wm.phase_shift(wm.state_bits([state]))[0]


def decompress(ate_si, warmup, chain_len):
    """Bits shifted into the chains [chain_len, CHAINS] from the warm-up and shift bytes of one period."""
    if len(ate_si) != warmup + chain_len:
        raise ValueError(f'{len(ate_si)} bytes for {warmup} + {chain_len} cycles')
    state = 0
    rows = np.empty((chain_len, wm.CHAINS), dtype=np.uint8)
    for cycle, byte in enumerate(ate_si):
        # the scan-in register takes the state before this edge's step, so the bytes of the
        # last shift cycle reach no chain
        if cycle >= warmup:
            rows[cycle - warmup] = dec_outputs(state)
        state = inject(wm.prpg_step(state), int(byte))
    return rows


def loaded_cells(shifted, before):
    """Scan state after one period's shifts: cell d takes shift C-1-d, older cells move down the chain."""
    chain_len = shifted.shape[0]
    state = np.empty_like(before)
    state[:, chain_len:] = before[:, :wm.MAX_CHAIN_LEN - chain_len]
    state[:, :chain_len] = shifted[::-1].T
    return state


def unloaded_cells(before, chain_len):
    """dom_so at shifts 0 to C-1 of a period, the last cell first."""
    return before[:, wm.MAX_CHAIN_LEN - 1:wm.MAX_CHAIN_LEN - 1 - chain_len:-1].T if chain_len < wm.MAX_CHAIN_LEN \
        else before[:, ::-1].T


class Decompressor:
    """Every chain's scan-in bit of every shift as a GF(2) row over the 8 x (WARMUP + C) ate_si bits."""

    def __init__(self, warmup, chain_len):
        if not 0 <= warmup <= MAX_WARMUP or not 1 <= chain_len <= wm.MAX_CHAIN_LEN:
            raise ValueError(f'warmup {warmup}, chain_len {chain_len}')
        self.warmup = warmup
        self.chain_len = chain_len
        self.variables = CHANNELS * (warmup + chain_len)
        self.words = (self.variables + WORD_BITS - 1) // WORD_BITS
        table = wm.tables()['prpg']

        # stage functionals, variable 8t + k is ate_si[k] of cycle t
        stages = np.zeros((wm.WIDTH, self.variables), dtype=np.uint8)
        self.rows = np.empty((chain_len, wm.CHAINS, self.words), dtype=np.uint64)
        for cycle in range(warmup + chain_len):
            if cycle >= warmup:
                outputs = stages[table[:, 0]] ^ stages[table[:, 1]] ^ stages[table[:, 2]]
                self.rows[cycle - warmup] = self.pack(outputs)
            feedback = np.bitwise_xor.reduce(stages[list(wm.PRPG_TAPS)], axis=0)
            stages[1:] = stages[:-1].copy()
            stages[0] = feedback
            for channel in range(CHANNELS):
                stages[STAGE_SPACING * channel, CHANNELS * cycle + channel] ^= 1

    def pack(self, bits):
        bits = np.asarray(bits, dtype=np.uint8)
        padded = np.zeros(bits.shape[:-1] + (self.words * WORD_BITS,), dtype=np.uint8)
        padded[..., :self.variables] = bits
        return np.packbits(padded, axis=-1, bitorder='little').view('<u8')

    def unpack(self, words):
        bits = np.unpackbits(np.ascontiguousarray(words).view(np.uint8), axis=-1, bitorder='little')
        return bits[..., :self.variables]

    def to_bytes(self, bits):
        bits = np.asarray(bits, dtype=np.uint8).reshape(-1, CHANNELS)
        return [int(value) for value in np.packbits(bits, axis=1, bitorder='little')[:, 0]]

    def to_bits(self, ate_si):
        return np.unpackbits(np.asarray(ate_si, dtype=np.uint8)[:, None], axis=1, bitorder='little').ravel()

    def expand(self, ate_si):
        """Scan-in bits [C, CHAINS] from the functionals, for comparison with decompress()."""
        packed = self.pack(self.to_bits(ate_si))
        return (np.bitwise_count(self.rows & packed).sum(axis=-1) & 1).astype(np.uint8)

    def equations(self, cube):
        """Rows and right-hand sides of the care bits (chain, cell, value); cell d is loaded by shift C-1-d."""
        cube = np.asarray(cube, dtype=np.int64).reshape(-1, 3)
        chains, cells, values = cube[:, 0], cube[:, 1], cube[:, 2]
        if (cells >= self.chain_len).any() or (cells < 0).any():
            raise ValueError('care bit outside the loaded cells')
        return self.rows[self.chain_len - 1 - cells, chains].copy(), values.astype(np.uint8) & 1

    def solve(self, cube, rng):
        """ate_si bytes of the warm-up and shift cycles that load the cube, or None when it does not encode."""
        matrix, rhs = self.equations(cube)
        pivots = []
        for row in range(matrix.shape[0]):
            nonzero = np.flatnonzero(matrix[row])
            if nonzero.size == 0:
                if rhs[row]:
                    return None
                continue
            word = int(nonzero[0])
            value = int(matrix[row, word])
            bit = (value & -value).bit_length() - 1
            column = word * WORD_BITS + bit

            # clear the pivot column in every other row
            hits = ((matrix[:, word] >> np.uint64(bit)) & np.uint64(1)).astype(bool)
            hits[row] = False
            matrix[hits] ^= matrix[row]
            rhs[hits] ^= rhs[row]
            pivots.append((row, column))

        # free variables at random, then each pivot from its own row
        solution = rng.integers(0, 2, self.variables, dtype=np.uint8)
        for _, column in pivots:
            solution[column] = 0
        packed = self.pack(solution)
        for row, column in pivots:
            solution[column] = (int(np.bitwise_count(matrix[row] & packed).sum()) & 1) ^ rhs[row]
        return self.to_bytes(solution)


def cube_met(cube, shifted):
    cube = np.asarray(cube, dtype=np.int64).reshape(-1, 3)
    chain_len = shifted.shape[0]
    return bool((shifted[chain_len - 1 - cube[:, 1], cube[:, 0]] == cube[:, 2]).all())


def random_cube(rng, chain_len, max_care, chains=wm.CHAINS):
    """Uniform random care count from 1 to max_care on distinct uniform random cells with random values."""
    count = int(rng.integers(1, max_care + 1))
    cells = rng.choice(chains * chain_len, size=count, replace=False)
    values = rng.integers(0, 2, count)
    return np.stack([cells // chain_len, cells % chain_len, values], axis=1)


# ate session

@dataclass
class AteConfig:
    chain_len: int = wm.MAX_CHAIN_LEN
    warmup: int = 4
    k: int = 15
    patterns: int = 1
    capture: wm.Capture = field(default_factory=wm.Capture)
    static_mask: np.ndarray = field(default_factory=lambda: np.zeros(wm.CHAINS, dtype=np.uint8))
    phase: int = 0
    tp_enable: bool = False
    ate_tp: int = 0

    def tp_en(self):
        """dom_tp_en through the session's captures: ATE_TP with TP_ENABLE set, otherwise 0."""
        return self.ate_tp & wm.TP_MASK if self.tp_enable else 0

    def period(self):
        return MASK_LOAD_CYCLES + self.warmup + self.chain_len + self.k

    def errors(self):
        errors = []
        if not 1 <= self.chain_len <= wm.MAX_CHAIN_LEN:
            errors.append(f'chain_len {self.chain_len}')
        if not 0 <= self.warmup <= MAX_WARMUP:
            errors.append(f'warmup {self.warmup}')
        if not k_min(self.capture) <= self.k <= MAX_K:
            errors.append(f'k {self.k} outside {k_min(self.capture)} to {MAX_K}')
        if not 1 <= self.patterns <= MAX_PATTERNS:
            errors.append(f'patterns {self.patterns}')
        return errors

    def refusals(self):
        """Reasons for which the system domain refuses the start request of an idle block."""
        reasons = []
        if not 1 <= self.chain_len <= wm.MAX_CHAIN_LEN:
            reasons.append(f'chain_len {self.chain_len}')
        if self.patterns == 0:
            reasons.append('patterns 0')
        for group in range(wm.GROUPS):
            if not 1 <= self.capture.pulses[group] <= 4:
                reasons.append(f'pulses[{group}] {self.capture.pulses[group]}')
        if self.capture.launch:
            reasons.append('launch-on-shift')
        if self.phase & wm.GROUP_MASK:
            reasons.append(f'shift phase {self.phase & wm.GROUP_MASK:#x}')
        if self.k < k_min(self.capture):
            reasons.append(f'k {self.k} below {k_min(self.capture)}')
        return reasons

    def refused_status(self):
        """COMP_STATUS after a refused start request: REFUSED, K_SMALL for K alone, and K_MIN."""
        if not self.refusals():
            raise ValueError('the start request is accepted')
        k_small = self.k < k_min(self.capture)
        return CS_REFUSED | (CS_K_SMALL if k_small else 0) | k_min(self.capture) << CS_K_MIN_SHIFT


@dataclass
class AteResult:
    unload: list
    ate_so: list
    loaded: list


class AteModel:
    """Periods 0 to PATTERNS of an ATE session through the core under test in four-valued logic."""

    def __init__(self, cut=None):
        self._cut = cut

    def cut(self):
        if self._cut is None:
            import wtn_sim4
            self._cut = wtn_sim4.fast_cut(1)
        return self._cut

    def capture(self, state, capture, tp_en=0):
        # the ate enter sets isolation and bypass as in lbist, and the x sources stay unknown
        extra = {'tp_en': tp_en} if tp_en else {}
        return self.cut().capture(state[None], capture.pulses, capture.group_mask, capture.stagger,
                                  iso=True, bypass=True, fn_in=None, mem_data=None, probe=None, **extra)[0]

    def run(self, config, period_si, words, before=None):
        """period_si[p]: warm-up and shift bytes of period p; words[p]: mask word of period p."""
        if len(period_si) != config.patterns + 1 or len(words) != config.patterns + 1:
            raise ValueError('one scan-in list and one mask word per period, final period included')
        state = np.full((wm.CHAINS, wm.MAX_CHAIN_LEN), X, dtype=np.uint8) if before is None else before
        unload = []
        ate_so = []
        loaded = []
        for period in range(config.patterns + 1):
            shifted = decompress(period_si[period], config.warmup, config.chain_len)
            rows = unloaded_cells(state, config.chain_len)
            unload.append(rows)
            ate_so.append(compact(rows, observed_chains(words[period], config.static_mask)))
            state = loaded_cells(shifted, state)
            loaded.append(state)
            if period < config.patterns:
                state = self.capture(state, config.capture, config.tp_en())
        return AteResult(unload, ate_so, loaded)


def stream_lines(config, period_si, words, ate_so, rng):
    """(ate_si, expected ate_so, care) for every tester edge from the start-code edge c to c_P + 5 + WARMUP + C."""
    length = config.period()
    final = 1 + config.patterns * length + MASK_LOAD_CYCLES + config.warmup + config.chain_len + 2
    drive = [0] * final
    expect = [0] * final
    care = [0xFF] * final
    drive[0] = START_CODE
    for period in range(config.patterns + 1):
        first = 1 + period * length
        for cycle in range(MASK_LOAD_CYCLES):
            drive[first + cycle] = (words[period] >> (8 * cycle)) & 0xFF
        for cycle, byte in enumerate(period_si[period]):
            drive[first + MASK_LOAD_CYCLES + cycle] = byte
        if period < config.patterns:
            start = first + MASK_LOAD_CYCLES + config.warmup + config.chain_len
            for cycle in range(config.k):
                drive[start + cycle] = int(rng.integers(0, 256))

        # shift j is registered at c_p + 5 + WARMUP + j and sampled one edge later
        for shift in range(config.chain_len):
            edge = first + MASK_LOAD_CYCLES + config.warmup + shift + 2
            values = ate_so[period][shift]
            if period == 0:
                care[edge] = 0
                continue
            known = sum(1 << channel for channel in range(CHANNELS) if values[channel] != X)
            expect[edge] = sum(1 << channel for channel in range(CHANNELS) if values[channel] == 1)
            care[edge] = known
    return list(zip(drive, expect, care))
