#!/usr/bin/env python3
# usage: python3 dv/model/gen_ate_case.py <case.json> <outdir>
#
# Writes into outdir:
#   ate_cfg.txt     "<KEY> <hex value>" for COMP_CFG (START set), CFG_CAPTURE, ATE_MASK0 to ATE_MASK4
#                   and PATTERNS
#   ate_stream.txt  "<ate_si> <expected ate_so> <care>" in hex, one line per tester edge from the edge c
#                   that samples the start code to c_P + 5 + WARMUP + C. ate_si is driven for that edge,
#                   and expected and care apply to ate_so sampled at it (care bit 0: X or the unload of
#                   period 0).
#   ate_model.txt   "<key> <index> <hex value>" notes for debugging: k_min, period, the mask word of
#                   every period, and the care bits and redraws of every pattern's cube
#
# A case with "shift": {"phase": N} adds CFG_SHIFT to ate_cfg.txt, and one with "tp": {"enable": true,
# "ate_tp": N} adds CFG_TP and ATE_TP. With TP_ENABLE set the captures run with dom_tp_en = ATE_TP,
# and no observation point is observed. A case with "refused": true must be
# refused at the start request (PHASE other than 0, LAUNCH, a PULSES field or K below K_MIN). It has
# no stream, and its ate_model.txt holds "refused 0 1", k_min and "comp_status 0 <value>", the
# REFUSED, K_SMALL and K_MIN fields after the request.

import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_case  # noqa: E402
import wtn_ate_model as am  # noqa: E402
import wtn_model as wm  # noqa: E402

CARE_FRACTION = 0.015
MAX_REDRAWS = 100


class AteCaseError(Exception):
    pass


def load_case(path):
    case = json.loads(Path(path).read_text())
    capture = case.get('capture', {})
    capture = wm.Capture(tuple(capture.get('pulses', (2, 2, 2, 2))), capture.get('group_mask', 0),
                         capture.get('stagger', False), capture.get('launch', False))
    static = np.zeros(wm.CHAINS, dtype=np.uint8)
    static[list(case.get('ate_mask', []))] = 1
    k = case.get('k', 'min')
    config = am.AteConfig(
        chain_len=case.get('chain_len', wm.MAX_CHAIN_LEN),
        warmup=case.get('warmup', 4),
        k=am.k_min(capture) if k == 'min' else k,
        patterns=case.get('patterns', 4),
        capture=capture,
        static_mask=static,
        phase=gen_case.shift_phase(case),
        tp_enable=gen_case.tp_enabled(case),
        ate_tp=gen_case.tp_number(case.get('tp', {}).get('ate_tp', 0), 'ate_tp'),
    )
    return case, config


def period_words(case, config, rng, x_chains):
    entries = case.get('masks', ['x'])
    words = [int(rng.integers(0, 1 << 32))]
    for period in range(1, config.patterns + 1):
        entry = entries[(period - 1) % len(entries)]
        spare = int(rng.integers(0, 64))
        if entry == 'x':
            words.append(am.mask_word(am.MASK_LISTED, rng.permutation(x_chains).tolist(), spare))
        else:
            words.append(am.mask_word(entry['mode'], entry.get('chains', []), spare))
    return words


def encode_patterns(case, config, rng):
    decompressor = am.Decompressor(config.warmup, config.chain_len)
    max_care = max(1, int(CARE_FRACTION * wm.CHAINS * config.chain_len))
    period_si = []
    notes = []
    for pattern in range(config.patterns):
        for redraw in range(MAX_REDRAWS):
            cube = am.random_cube(rng, config.chain_len, max_care)
            ate_si = decompressor.solve(cube, rng)
            if ate_si is not None:
                break
        else:
            raise AteCaseError(f'pattern {pattern}: no cube encoded in {MAX_REDRAWS} draws')
        if not am.cube_met(cube, am.decompress(ate_si, config.warmup, config.chain_len)):
            raise AteCaseError(f'pattern {pattern}: the solved scan-in misses its cube')
        period_si.append(ate_si)
        notes.append((pattern, len(cube), redraw))

    # the final period only unloads, so its scan-in is free
    period_si.append([int(value) for value in rng.integers(0, 256, config.warmup + config.chain_len)])
    return period_si, notes


def config_lines(case, config):
    cfg = [f'COMP_CFG {am.comp_cfg(config.chain_len, config.warmup, config.k, config.patterns):09x}',
           f'CFG_CAPTURE {am.capture_word(config.capture):08x}']
    for index, word in enumerate(am.ate_mask_words(config.static_mask)):
        cfg.append(f'ATE_MASK{index} {word:08x}')
    cfg.append(f'PATTERNS {config.patterns:x}')
    if 'shift' in case:
        cfg.append(f'CFG_SHIFT {config.phase:08x}')
    if 'tp' in case:
        cfg.append(f'CFG_TP {int(config.tp_enable):08x}')
        cfg.append(f'ATE_TP {config.ate_tp:08x}')
    return cfg


def generate_refused(case, config, outdir):
    if not config.refusals():
        raise AteCaseError('the case is marked refused, but its start request is accepted')
    outdir.mkdir(parents=True, exist_ok=True)
    (outdir / 'ate_cfg.txt').write_text('\n'.join(config_lines(case, config)) + '\n')
    info = ['refused 0 1', f'k_min 0 {am.k_min(config.capture):x}', f'comp_status 0 {config.refused_status():x}']
    (outdir / 'ate_model.txt').write_text('\n'.join(info) + '\n')
    return config, None, None, None


def generate(case_path, outdir, model=None):
    case, config = load_case(case_path)
    if case.get('refused', False):
        return generate_refused(case, config, Path(outdir))
    errors = config.errors() or config.refusals()
    if errors:
        raise AteCaseError('; '.join(errors))
    rng = np.random.default_rng(case.get('seed', 1))
    x_chains = list(wm.ResponseModel().x_chains())
    words = period_words(case, config, rng, x_chains)
    period_si, notes = encode_patterns(case, config, rng)
    model = am.AteModel() if model is None else model
    result = model.run(config, period_si, words)

    if not case.get('allow_x', False):
        for period in range(1, config.patterns + 1):
            if (result.ate_so[period] == am.X).any():
                raise AteCaseError(f'period {period}: X reaches ate_so through mask word {words[period]:08x}')

    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    (outdir / 'ate_cfg.txt').write_text('\n'.join(config_lines(case, config)) + '\n')

    lines = am.stream_lines(config, period_si, words, result.ate_so, rng)
    (outdir / 'ate_stream.txt').write_text(''.join(f'{drive:02x} {expect:02x} {care:02x}\n'
                                                   for drive, expect, care in lines))

    info = [f'k_min 0 {am.k_min(config.capture):x}', f'period 0 {config.period():x}']
    info += [f'mask_word {period:x} {word:08x}' for period, word in enumerate(words)]
    info += [f'care_bits {pattern:x} {count:x}' for pattern, count, _ in notes]
    info += [f'redraws {pattern:x} {redraws:x}' for pattern, _, redraws in notes]
    (outdir / 'ate_model.txt').write_text('\n'.join(info) + '\n')
    return config, words, period_si, result


def generate_one(path, outdir):
    try:
        generate(path, outdir)
    except AteCaseError as error:
        print(f'gen_ate_case: {path}: {error}', file=sys.stderr)
        return False
    return True


def main(argv):
    pairs = argv[1:]
    if not pairs or len(pairs) % 2:
        print('usage: gen_ate_case.py <case.json> <outdir> [<case.json> <outdir> ...]', file=sys.stderr)
        return 2
    import gen_batch
    gen_batch.share_simulators()
    failed = 0
    for path, outdir in zip(pairs[0::2], pairs[1::2]):
        if not gen_batch.run_case(generate_one, path, outdir, 'ate_stream.txt'):
            failed += 1
    return int(failed > 0)


if __name__ == '__main__':
    sys.exit(main(sys.argv))
