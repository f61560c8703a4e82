#!/usr/bin/env python3
# usage: python3 dv/model/gen_random_case.py [--ate] --out <folder> <seed> ...
#
# Draws one constrained-random session from each seed and writes its case folder
# <folder>/random_lbist_<seed> (or random_ate_<seed> with --ate).
#
# LBIST: case.json, then otp.hex, expect.txt and model.txt of gen_case.py for it, and random.txt,
# one "<key> <index> <hex value>" per line:
#   op|slice|slices|irq_en|otp_wait|accept_delay|exit_delay|deny_release|denials 0 <value>
#   kind 0 <disturbance, see KINDS>      at 0 <planned edge from edge 0>
#   defect|inject_word|inject_kind|inject_count|locked_addr|locked_data 0 <value>
#   predict|x0|status|fail_map|err|fault|irq|diag|first_fail <a> <value>
#                                        outcome of the session (first_fail: last shift edge of
#                                        the first failing slice, or 0); for an abort or a wake abort
#                                        one row per abort edge a around the planned edge,
#                                        otherwise index 0
#   diag_run 0 <0|1>  diag_status|diag_fault|diag_irq 0 <value> after the diagnostic session
#   reset_bypass|reset_iso|reset_rst 0 <edge after r>   release edges after a system reset
#
# ATE: case.json, the files of gen_ate_case.py and random_ate.txt with tst_half (clk_tst half
# period in ps) and stop (stream line at which clk_tst is parked).

import argparse
import functools
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_ate_case  # noqa: E402
import gen_case  # noqa: E402
import wtn_ate_model as am  # noqa: E402
import wtn_diag_model  # noqa: E402
import wtn_model as wm  # noqa: E402
import wtn_sim4  # noqa: E402

# the disturbance goes round with the seed, so that any ten seeds in a row have each once
KINDS = ('none', 'abort', 'wake_abort', 'wake_seen', 'deny', 'otp_retry', 'otp_fatal', 'reset', 'locked',
         'defect')

# session size: cycles of the first session, and patterns simulated one at a time below 150 shifts
CYCLE_BUDGET = 24000
SHORT_CHAIN_PATTERNS = 64

# status and irq bits
DONE, PASS, FAIL, ABORTED = 1 << 1, 1 << 2, 1 << 3, 1 << 4
WAKE_SEEN, DIAG_SESSION = 1 << 17, 1 << 18
IRQ_DONE, IRQ_ERR, IRQ_DIAG = 1, 2, 4

# release after a system reset, in edges after r (reset section of the specification)
RESET_BYPASS = 10
RESET_ISO = 11
RESET_HOLD_DEFAULT = 16

# window of abort edges around the planned one
ABORT_BEFORE = 3
ABORT_AFTER = 12

# clk_tst half periods in ps for 24 to 32 MHz
TST_HALF_MIN = 15625
TST_HALF_MAX = 20833

LOCKED_ADDRESSES = (0x004, 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C, 0x080, 0x084, 0x088, 0x08C, 0x090)


def pick(rng, values):
    return values[int(rng.integers(0, len(values)))]


def draw_config(rng, want_diag=False):
    while True:
        command = pick(rng, ('RUN', 'RUN', 'RUN_SLICE'))
        mode = pick(rng, ('SLICE', 'KEYON'))
        keyon = command == 'RUN' and mode == 'KEYON'
        slices = int(rng.integers(1, 5)) if keyon else 1
        chain_len = wm.MAX_CHAIN_LEN if rng.random() < 0.3 else int(rng.integers(1, wm.MAX_CHAIN_LEN + 1))
        pulses = [int(value) for value in rng.integers(1, 5, wm.GROUPS)]
        capture = wm.Capture(tuple(pulses), int(rng.integers(0, 15)), bool(rng.integers(0, 2)))
        window = capture.window()
        diag = bool(rng.random() < 0.4) or want_diag

        # patterns within the cycle budget, and fewer below 150 shifts where the model is slow
        runs = slices + int(diag)
        per_pattern = chain_len + window
        most = min(wm.MAX_PATS, (CYCLE_BUDGET // slices - chain_len) // per_pattern)
        if chain_len < wm.MAX_CHAIN_LEN:
            most = min(most, SHORT_CHAIN_PATTERNS // runs)
        most -= most % wm.INTERVAL_PATS
        if most < wm.MIN_PATS:
            continue
        pats = wm.INTERVAL_PATS * int(rng.integers(1, most // wm.INTERVAL_PATS + 1))
        pready_timeout = int(rng.integers(1, 41))
        case = {
            'command': command,
            'mode': mode,
            'slices': slices if mode == 'KEYON' else int(rng.integers(1, 33)),
            'slice': int(rng.integers(0, wm.MAX_SLICES)),
            'pats': pats,
            'chain_len': chain_len,
            'stop_on_fail': bool(rng.integers(0, 2)),
            'capture': {'pulses': pulses, 'group_mask': capture.group_mask, 'stagger': capture.stagger},
            'qch': {'retries': int(rng.integers(0, 5)), 'retry_wait': int(rng.integers(1, 41)),
                    'reset_hold': int(rng.integers(1, 256)), 'wake_abort': bool(rng.integers(0, 2))},
            'qtimeout': int(rng.integers(0x2000, 1 << 24)),
            'otp': {'base': 4 * int(rng.integers(0, 0x30000 // 4)), 'retries': int(rng.integers(0, 4)),
                    'pready_timeout': pready_timeout},
            'diag': diag,
            'seed': int(rng.integers(1, 1 << 31)),
        }
        if keyon:
            case['slices'] = slices
        config = config_of(case)
        op = gen_case.COMMANDS[command]
        if wm.config_errors(config, op):
            continue
        return case, config, op


def config_of(case):
    capture = case['capture']
    return wm.Config(
        mode=gen_case.MODES[case['mode']], slices=case['slices'], pats=case['pats'], chain_len=case['chain_len'],
        stop_on_fail=case['stop_on_fail'],
        capture=wm.Capture(tuple(capture['pulses']), capture['group_mask'], capture['stagger']),
        qch_retries=case['qch']['retries'], retry_wait=case['qch']['retry_wait'],
        reset_hold=case['qch']['reset_hold'], wake_abort=case['qch']['wake_abort'], qtimeout=case['qtimeout'],
        otp_base=case['otp']['base'], otp_retries=case['otp']['retries'],
        pready_timeout=case['otp']['pready_timeout'], diag_enable=case['diag'])


def draw_masks(rng, case, order):
    extra = {}
    for index in order:
        count = int(rng.integers(0, 41))
        extra[str(index)] = sorted(int(chain) for chain in rng.choice(wm.CHAINS, size=count, replace=False))
    case['extra_mask'] = extra


def read_model(path):
    values = {}
    for line in Path(path).read_text().splitlines():
        key, index, value = line.split()
        values.setdefault(key, {})[int(index, 16)] = int(value, 16)
    return values


def draw_disturbance(rng, seed, case, config, op, order):
    kind = KINDS[seed % len(KINDS)]
    keyon = config.mode == wm.MODE_KEYON and op == wm.OP_RUN
    natural = wm.K_ENTER + len(order) * wm.slice_length(config)
    end = natural + wm.K_EXIT_FIXED + config.reset_hold
    plan = {'kind': kind, 'at': 0}
    if kind == 'wake_abort' and not config.wake_abort or kind == 'wake_seen' and config.wake_abort:
        case['qch']['wake_abort'] = kind == 'wake_abort'
    if kind in ('abort', 'wake_abort'):
        plan['at'] = int(rng.integers(3, end + 8))
    elif kind == 'wake_seen':
        plan['at'] = int(rng.integers(3, natural))
    elif kind == 'reset':
        plan['at'] = int(rng.integers(0, end + 4))
    elif kind == 'locked':
        plan['at'] = int(rng.integers(8, natural))
        plan['locked_addr'] = pick(rng, LOCKED_ADDRESSES)
        plan['locked_data'] = int(rng.integers(0, 1 << 32))
    elif kind == 'deny':
        plan['denials'] = int(rng.integers(1, config.qch_retries + 3))
    elif kind in ('otp_retry', 'otp_fatal'):
        position = int(rng.integers(0, len(order)))
        index = order[position]
        if kind == 'otp_retry':
            plan['inject_word'] = (config.otp_base >> 2) + index * wm.OTP_SET_WORDS + int(rng.integers(0, 11))
            plan['inject_kind'] = int(rng.integers(0, 2))
            plan['inject_count'] = int(rng.integers(1, config.otp_retries + 1)) if config.otp_retries else 0
        else:
            case['bad_record'] = {str(index): pick(rng, gen_case.BAD_RECORDS)}
    elif kind == 'defect':
        case['defect'] = pick(rng, ('stuck', 'slow'))
        plan['defect'] = 1 if case['defect'] == 'stuck' else 2
    if kind == 'otp_retry' and plan['inject_count'] == 0:
        plan['kind'] = 'none'
    plan['keyon'] = keyon
    return plan


def outcome(config, order, model, plan, a=None):
    """Registers at the end of the first session; a is the abort edge of an abort or wake abort."""
    reset_hold = config.reset_hold
    natural = model['final_predict'][0] - wm.K_EXIT_FIXED - reset_hold
    predict = model['final_predict'][0]
    err = model['err'][0]
    fault = model['fault_det'][0] | model['fault_inf'][0] << 1
    passed = model['pass'][0]
    aborted = 0
    x0 = natural if predict else 0
    if plan['kind'] == 'deny' and plan['denials'] > config.qch_retries:
        predict, x0, passed = 0, 0, 0
        err = wm.ERR_DENIED
        fault = int(plan['keyon']) << 1
    if a is not None and predict and a < natural:
        aborted = 1
        passed = 0
        x0 = min(a + 2, natural)
        predict = x0 + wm.K_EXIT_FIXED + reset_hold
    fail_map = 0
    first_fail = 0
    for index in order:
        if model['last_edge'][index] < x0 and not model['match'][index]:
            first_fail = first_fail or model['last_edge'][index]
            fail_map |= 1 << index
    if a is not None or plan['kind'] == 'deny':
        fault = fault & 2 | int(fail_map != 0)
    status = DONE | passed * PASS | int(fail_map != 0) * FAIL | aborted * ABORTED
    if plan['kind'] == 'wake_seen':
        status |= WAKE_SEEN
    irq = IRQ_DONE | (IRQ_ERR if err & 0xF else 0)
    diag_run = int(config.diag_enable and fail_map != 0)
    return {'predict': predict, 'x0': x0, 'status': status, 'fail_map': fail_map, 'err': err, 'fault': fault,
            'irq': irq, 'diag': model['diag'][0] if diag_run else 0, 'first_fail': first_fail}, diag_run


def generate(seed, outdir):
    rng = np.random.default_rng(seed)
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    # every other defect seed has diagnosis on, so that the rerun is reached
    case, config, op = draw_config(rng, KINDS[seed % len(KINDS)] == 'defect' and seed % 20 == 9)
    order = wm.run_slices(config, op, case['slice'])
    draw_masks(rng, case, order)
    plan = draw_disturbance(rng, seed, case, config, op, order)
    case['name'] = f'random_lbist_{seed}'
    (outdir / 'case.json').write_text(json.dumps(case, indent=1) + '\n')
    errors = gen_case.generate(outdir / 'case.json', outdir)
    if errors:
        raise ValueError(f'drawn configuration refused: {errors}')
    config = config_of(case)
    model = read_model(outdir / 'model.txt')

    lines = [('op', 0, op), ('slice', 0, case['slice']), ('slices', 0, len(order)),
             ('kind', 0, KINDS.index(plan['kind'])), ('at', 0, plan['at'])]
    lines.append(('irq_en', 0, int(rng.integers(0, 8))))
    wait = 0 if config.pready_timeout < 3 else int(rng.integers(0, min(5, config.pready_timeout - 1)))
    lines.append(('otp_wait', 0, wait))
    lines += [('accept_delay', 0, int(rng.integers(1, 12))), ('exit_delay', 0, int(rng.integers(1, 12))),
              ('deny_release', 0, int(rng.integers(1, 12))), ('denials', 0, plan.get('denials', 0))]
    for key in ('defect', 'inject_word', 'inject_kind', 'inject_count', 'locked_addr', 'locked_data'):
        lines.append((key, 0, plan.get(key, 0)))

    if plan['kind'] in ('abort', 'wake_abort'):
        edges = range(max(2, plan['at'] - ABORT_BEFORE), plan['at'] + ABORT_AFTER + 1)
    else:
        edges = [None]
    diag_any = 0
    for a in edges:
        result, diag_run = outcome(config, order, model, plan, a)
        diag_any |= diag_run
        for key, value in result.items():
            lines.append((key, 0 if a is None else a, value))
    lines.append(('diag_run', 0, diag_any))
    if diag_any:
        first = model['fault_inf'][0] << 1
        lines += [('diag_predict', 0, model['diag_predict'][0]),
                  ('diag_x0', 0, model['diag_predict'][0] - wm.K_EXIT_FIXED - config.reset_hold),
                  ('diag_status', 0, DONE | FAIL | DIAG_SESSION),
                  ('diag_fault', 0, first | 1),
                  ('diag_irq', 0, IRQ_DONE | IRQ_DIAG | (IRQ_ERR if model['err'][0] & 0xF else 0))]
    lines += [('reset_bypass', 0, RESET_BYPASS), ('reset_iso', 0, RESET_ISO),
              ('reset_rst', 0, RESET_ISO + RESET_HOLD_DEFAULT)]
    (outdir / 'random.txt').write_text(''.join(f'{key} {index:x} {value:x}\n' for key, index, value in lines))


def generate_ate(seed, outdir):
    rng = np.random.default_rng(seed + 0x5EED0000)
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    pulses = [int(value) for value in rng.integers(1, 5, wm.GROUPS)]
    capture = wm.Capture(tuple(pulses), int(rng.integers(0, 15)), bool(rng.integers(0, 2)))
    low = am.k_min(capture)
    masks = []
    x_chains = [39, 119, 159]
    for _ in range(int(rng.integers(1, 5))):
        mode = int(rng.integers(0, 4))
        if mode == 0:
            masks.append('x')
        elif mode == 1:
            masks.append({'mode': am.MASK_LISTED,
                          'chains': [int(chain) for chain in rng.choice(wm.CHAINS, size=3, replace=False)]})
        elif mode == 2:
            masks.append({'mode': am.MASK_OBSERVE, 'chains': [int(rng.integers(0, wm.CHAINS))]})
        else:
            masks.append({'mode': pick(rng, (0, 3)), 'chains': []})
    static = sorted({int(chain) for chain in rng.choice(wm.CHAINS, size=int(rng.integers(0, 12)), replace=False)})
    if rng.random() < 0.5:
        static = sorted(set(static) | set(x_chains))
    case = {
        'name': f'random_ate_{seed}',
        'seed': int(rng.integers(1, 1 << 31)),
        'chain_len': wm.MAX_CHAIN_LEN if rng.random() < 0.3 else int(rng.integers(1, wm.MAX_CHAIN_LEN + 1)),
        'warmup': int(rng.integers(0, am.MAX_WARMUP + 1)),
        'k': int(rng.integers(low, min(am.MAX_K, low + 16) + 1)),
        'patterns': int(rng.integers(2, 7)),
        'capture': {'pulses': pulses, 'group_mask': capture.group_mask, 'stagger': capture.stagger},
        'ate_mask': static,
        'masks': masks,
        'allow_x': True,
    }
    (outdir / 'case.json').write_text(json.dumps(case, indent=1) + '\n')
    gen_ate_case.generate(outdir / 'case.json', outdir)
    lines = len((outdir / 'ate_stream.txt').read_text().splitlines())
    extra = [('tst_half', int(rng.integers(TST_HALF_MIN, TST_HALF_MAX + 1))),
             ('stop', int(rng.integers(1, lines - 1)))]
    (outdir / 'random_ate.txt').write_text(''.join(f'{key} 0 {value:x}\n' for key, value in extra))


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument('--ate', action='store_true')
    parser.add_argument('--out', required=True)
    parser.add_argument('seeds', type=int, nargs='+')
    args = parser.parse_args(argv[1:])

    # One netlist simulator for every seed of the call. The defect model looks its flops up in the
    # netlist at every capture call, which below 150 shifts is once per pattern, so that is cached too.
    wtn_sim4.fast_cut = functools.lru_cache(maxsize=None)(wtn_sim4.fast_cut)
    wtn_diag_model.defect_cells = functools.lru_cache(maxsize=None)(wtn_diag_model.defect_cells)
    failed = 0
    for seed in args.seeds:
        name = f'random_{"ate" if args.ate else "lbist"}_{seed}'
        try:
            if args.ate:
                generate_ate(seed, Path(args.out) / name)
            else:
                generate(seed, Path(args.out) / name)
        except (wm.XError, gen_ate_case.AteCaseError, ValueError) as error:
            print(f'gen_random_case: {name}: {error}', file=sys.stderr)
            failed += 1
    return int(failed > 0)


if __name__ == '__main__':
    sys.exit(main(sys.argv))
