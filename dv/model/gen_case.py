#!/usr/bin/env python3
# usage: python3 dv/model/gen_case.py <case.json> <outdir>
#
# Writes into outdir:
#   otp.hex       $readmemh image of 32-bit words at word addresses (otp_paddr >> 2). Words the
#                 image does not set are left to the OTP model. A case's "otp.base" is the byte
#                 address written to CFG_OTP_BASE.
#   expect.txt    what every model test reads, one "<key> <index> <value>" per line, index and
#                 value in hex:
#                   reg <apb offset> <value>      register to write before the command
#                   predict <slices> <value>      PREDICT written when RUN is accepted
#                   signature <slice> <value>     model signature of the slice index
#   model.txt     the rest of the expectations in the same three-field form:
#                   cmd 0 <CMD word>              refused 0 <1: RUN refused with ERR=CFG>
#                   final_predict 0 <PREDICT and CYCLES at the end, 0 without a session>
#                   seed|golden <slice> <value>   record contents, golden as written to the OTP
#                   mask <slice> <160-bit chain mask>
#                   load_edge|last_edge <slice> <edge>   slice load and last shift edge
#                   compared <slice> <0|1>        match <slice> <0|1>
#                   interval <slice x 0x100 + k> <snapshot k>
#                   pass|fail|fault_det|fault_inf|fail_map 0 <value>
#                   err 0 <ERR register>          code [3:0], slice [8:4]
#                   diag 0 <DIAG register>        diag_predict 0 <PREDICT of the diagnostic session>
#                   diag_row <shift> <unload>     capture buffer rows, masked chains read 0
#                 and, for a case with "shift", the flops of the core under test on each dom_clk group,
#                 read from its netlist after the staggered-shift integration rule has been checked:
#                   group_flops|group_scan_flops <group> <count>
#                 and, for a case with "tp":
#                   tp_en|obs_mask <slice> <value>   test-point words of the seed record (TP_ENABLE set)
#                   obs <slice x 0x400 + w> <O_w>    observation register of pattern w, with "obs_rows": true
#                   diag_obs 0 <DIAG_OBS>            observation register of the captured pattern, or 0
#   plusargs.txt  +case=<outdir>
#
# CFG_SHIFT (reg 058) is written to expect.txt only for a case with "shift": {"phase": N}, and
# CFG_TP (reg 05c) and ATE_TP (reg 094) only for a case with "tp", so that cases without them keep
# their files byte for byte.
#
# "tp": {"enable": true, "tp_en": ..., "obs_mask": ..., "sets": "cut", "ate_tp": N, "obs_rows": false}
#   enable     CFG_TP.TP_ENABLE, true when left out. With false the records keep 8 words and the
#              other fields are ignored.
#   tp_en, obs_mask   per slice index: one value for every slice, a list by slice index, or an
#              object from slice index to value (others 0). Values are numbers or "0x" strings.
#              Both are 0 when left out: no control point, every observation point observed.
#   sets       "cut": tp_en of slice i is the core under test's control-point set i (in place of
#              tp_en), and obs_mask, when left out, its published observation mask i
#   ate_tp     ATE_TP, 0 when left out
# "bad_record" takes "tp_en_word" and "obs_mask_word" too with TP_ENABLE set, a flipped bit of that
# word under the record's own CRC.
#
# Edges count clk_sys edges from edge 0 (the first sampling of qaccept_n low). Slices are listed in
# session order.

import functools
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import wtn_model as wm  # noqa: E402

MODES = {'SLICE': wm.MODE_SLICE, 'KEYON': wm.MODE_KEYON}
COMMANDS = {'RUN': wm.OP_RUN, 'RUN_SLICE': wm.OP_RUN_SLICE}
BAD_RECORDS = ('zero_seed', 'seed_crc', 'final_crc')
TP_SETS = Path(__file__).resolve().parents[1] / 'cut' / 'cut_tp_sets.json'
TP_BAD_RECORDS = ('tp_en_word', 'obs_mask_word')


def load_case(path):
    case = json.loads(Path(path).read_text())
    capture = case.get('capture', {})
    qch = case.get('qch', {})
    otp = case.get('otp', {})
    config = wm.Config(
        mode=MODES[case.get('mode', 'SLICE')],
        slices=case.get('slices', 1),
        pats=case.get('pats', 256),
        chain_len=case.get('chain_len', 150),
        stop_on_fail=case.get('stop_on_fail', False),
        capture=wm.Capture(tuple(capture.get('pulses', (2, 2, 2, 2))), capture.get('group_mask', 0),
                           capture.get('stagger', False), capture.get('launch', False)),
        qch_retries=qch.get('retries', 3),
        retry_wait=qch.get('retry_wait', 16),
        reset_hold=qch.get('reset_hold', 16),
        wake_abort=qch.get('wake_abort', False),
        qtimeout=case.get('qtimeout', 0x10000),
        otp_base=otp.get('base', 0),
        otp_retries=otp.get('retries', 2),
        pready_timeout=otp.get('pready_timeout', 16),
        diag_enable=case.get('diag', False),
        phase=shift_phase(case),
        tp_enable=tp_enabled(case),
        ate_tp=tp_number(case.get('tp', {}).get('ate_tp', 0), 'ate_tp'),
    )
    return case, config


def tp_enabled(case):
    return 'tp' in case and bool(case['tp'].get('enable', True))


def tp_number(value, name):
    number = int(value, 0) if isinstance(value, str) else int(value)
    if not 0 <= number <= wm.TP_MASK:
        raise ValueError(f'tp {name} {value} is not a 32-bit value')
    return number


def tp_slice_value(spec, index, name):
    if isinstance(spec, list):
        if index >= len(spec):
            raise ValueError(f'tp {name} lists {len(spec)} slices, slice {index} runs')
        return tp_number(spec[index], name)
    if isinstance(spec, dict):
        return tp_number(spec.get(str(index), 0), name)
    return tp_number(spec, name)


def slice_tp(case, index):
    """(tp_en, obs_mask) of the slice index's seed record, or None with TP_ENABLE clear."""
    if not tp_enabled(case):
        return None
    tp = case['tp']
    rule = tp.get('sets')
    if rule is not None:
        if 'tp_en' in tp:
            raise ValueError('tp gives both sets and tp_en')
        if rule != 'cut':
            raise ValueError(f'tp sets {rule!r}')
        published = tp_sets()
        tp_en = tp_slice_value(published['tp_en'], index, 'tp_en')
        obs_mask = tp_slice_value(tp.get('obs_mask', published.get('obs_mask', 0)), index, 'obs_mask')
        return tp_en, obs_mask
    return tp_slice_value(tp.get('tp_en', 0), index, 'tp_en'), tp_slice_value(tp.get('obs_mask', 0), index, 'obs_mask')


@functools.lru_cache(maxsize=None)
def tp_sets():
    """Control-point enable sets of the core under test, one per slice index, and its observation masks."""
    if not TP_SETS.exists():
        raise ValueError(f'tp sets "cut": {TP_SETS.name} is not there')
    sets = json.loads(TP_SETS.read_text())
    if len(sets['tp_en']) != wm.MAX_SLICES:
        raise ValueError(f'{TP_SETS.name}: {len(sets["tp_en"])} enable sets, one per slice index expected')
    return sets


def shift_phase(case):
    phase = case.get('shift', {}).get('phase', 0)
    if not 0 <= phase <= wm.GROUP_MASK:
        raise ValueError(f'shift phase {phase} is not a 4-bit value')
    return phase


@functools.lru_cache(maxsize=None)
def group_flop_lines():
    import cut_netlist
    check = cut_netlist.check_netlist(cut_netlist.Netlist.read(cut_netlist.SCAN_NETLIST))
    if check.violations:
        raise wm.ModelError(f'the core under test breaks the staggered-shift integration rule: {check.violations[0]}')
    return tuple(cut_netlist.count_lines(check.counts, check.scan_counts))


def slice_seeds(case):
    rng = np.random.default_rng(case.get('seed', 1))
    seeds = [int(value) for value in rng.integers(1, 1 << 63, size=wm.MAX_SLICES, dtype=np.int64)]
    seeds = [value | (int(rng.integers(0, 2)) << 63) for value in seeds]
    for index, value in case.get('seeds', {}).items():
        seeds[int(index)] = int(value, 0)
    return seeds


def slice_mask(case, index, x_chains):
    bits = np.zeros(wm.CHAINS, dtype=np.uint8)
    bits[list(x_chains)] = 1
    extra = case.get('extra_mask', [])
    if isinstance(extra, dict):
        extra = extra.get(str(index), [])
    bits[list(extra)] = 1
    if 'unmasked' in case:
        bits[:] = 1
        bits[list(case['unmasked'])] = 0
    return bits


def generate(case_path, outdir):
    case, config = load_case(case_path)
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    op = COMMANDS[case.get('command', 'RUN')]
    slice_index = case.get('slice', 0)
    expect = []
    model_lines = []
    for key, word in config.register_words().items():
        if key == 'cfg_shift' and 'shift' not in case or key in ('cfg_tp', 'ate_tp') and 'tp' not in case:
            continue
        expect.append(f'reg {wm.REGISTER_OFFSETS[key]:03x} {word:08x}')
    model_lines.append(f'cmd 0 {wm.command_word(op, slice_index):08x}')
    if 'shift' in case:
        model_lines.extend(group_flop_lines())

    errors = wm.config_errors(config, op)
    if op == wm.OP_RUN_SLICE or config.mode == wm.MODE_SLICE:
        if not 0 <= slice_index < wm.MAX_SLICES:
            errors.append(f'slice {slice_index}')
    model_lines.append(f'refused 0 {int(bool(errors))}')
    if errors:
        wm.write_image(outdir / 'otp.hex', config.otp_base, {})
        model_lines.append('final_predict 0 0')
        model_lines.append(f'err 0 {wm.ERR_CFG:x}')
        write_outputs(outdir, expect, model_lines)
        return errors

    model = wm.ResponseModel()
    seeds = slice_seeds(case)
    order = wm.run_slices(config, op, slice_index)
    x_chains = model.x_chains()
    masks = {index: slice_mask(case, index, x_chains) for index in order}
    tps = {index: slice_tp(case, index) for index in order}
    specs = [(seeds[index], masks[index], *(tps[index] or (0, 0))) for index in order]
    results = model.run_session(specs, config)

    # a testbench defect changes what the session sees, never the goldens
    observed = results
    rerun_model = model
    if 'defect' in case:
        import wtn_diag_model
        faulty = wtn_diag_model.DefectModel(case['defect'], cut=model._cut, scan=model._scan)
        faulty._single, faulty._scan_single = model._single, model._scan_single
        observed = faulty.run_session(specs, config)
        if case.get('defect_in_rerun', True):
            rerun_model = faulty

    # records with the planted errors of the case
    bad_golden = {int(index) for index in case.get('bad_golden', [])}
    bad_interval = {int(index): first for index, first in case.get('bad_interval', {}).items()}
    bad_record = {int(index): kind for index, kind in case.get('bad_record', {}).items()}
    sets = {}
    goldens = {}
    for position, index in enumerate(order):
        result = results[position]
        golden = result.signature ^ (1 if index in bad_golden or index in bad_interval else 0)
        intervals = list(result.intervals)
        for k in range(bad_interval.get(index, len(intervals)), len(intervals)):
            intervals[k] ^= 1 << 63
        goldens[index] = golden
        tp = tps[index]
        words = wm.record_set(seeds[index], masks[index], golden, intervals, tp)
        kind = bad_record.get(index)
        if kind not in (None, *BAD_RECORDS, *(TP_BAD_RECORDS if tp else ())):
            raise ValueError(f'bad_record kind {kind}')
        seed_words = len(wm.seed_record(1, masks[index], tp))
        if kind == 'zero_seed':
            for offset, value in enumerate(wm.seed_record(0, masks[index], tp)):
                words[wm.OTP_SEED_WORD + offset] = value
        elif kind == 'seed_crc':
            words[wm.OTP_SEED_WORD + seed_words - 1] ^= 1
        elif kind == 'final_crc':
            words[wm.final_word(tp) + 2] ^= 1
        elif kind == 'tp_en_word':
            words[wm.OTP_SEED_WORD + wm.OTP_TP_EN_WORD] ^= 1 << 5
        elif kind == 'obs_mask_word':
            words[wm.OTP_SEED_WORD + wm.OTP_OBS_MASK_WORD] ^= 1 << 30
        sets[index] = words
    wm.write_image(outdir / 'otp.hex', config.otp_base, sets)

    # how far the session gets
    end = len(order)
    err = (wm.ERR_NONE, 0)
    for position, index in enumerate(order):
        if index in bad_record:
            end = position
            err = (wm.ERR_OTP, index)
            break
    for position, index in enumerate(order[:end]):
        if goldens[index] != observed[position].signature and config.stop_on_fail:
            end = position + 1
            break
    if err[0] == wm.ERR_OTP and end == 0:
        predict = 0
    elif end < len(order):
        predict = wm.end_at_boundary(config, end)
    else:
        predict = wm.predict(config, order)

    expect.append(f'predict {len(order):x} {wm.predict(config, order):x}')
    model_lines.append(f'final_predict 0 {predict:x}')
    fail_map = 0
    for position, index in enumerate(order):
        result = observed[position]
        load, last, _ = wm.slice_edges(config, position)
        compared = int(position < end)
        match = int(goldens[index] == result.signature)
        if compared and not match:
            fail_map |= 1 << index
        expect.append(f'signature {index:x} {result.signature:016x}')
        model_lines.append(f'seed {index:x} {seeds[index]:016x}')
        model_lines.append(f'golden {index:x} {goldens[index]:016x}')
        model_lines.append(f'mask {index:x} {wm.mask_value(masks[index]):040x}')
        model_lines.append(f'load_edge {index:x} {load:x}')
        model_lines.append(f'last_edge {index:x} {last:x}')
        model_lines.append(f'compared {index:x} {compared}')
        model_lines.append(f'match {index:x} {match}')
        for k, signature in enumerate(result.intervals):
            model_lines.append(f'interval {index << 8 | k:x} {signature:016x}')
        if tps[index]:
            model_lines.append(f'tp_en {index:x} {tps[index][0]:08x}')
            model_lines.append(f'obs_mask {index:x} {tps[index][1]:08x}')
            if case['tp'].get('obs_rows', False):
                for pattern, register in enumerate(result.observations.tolist()):
                    model_lines.append(f'obs {index << 10 | pattern:x} {register:08x}')
    passed = int(end == len(order) and fail_map == 0 and err[0] == wm.ERR_NONE)
    keyon = config.mode == wm.MODE_KEYON and op == wm.OP_RUN
    model_lines.append(f'pass 0 {passed}')
    model_lines.append(f'fail 0 {int(fail_map != 0)}')
    model_lines.append(f'fault_det 0 {int(fail_map != 0)}')
    model_lines.append(f'fault_inf 0 {int(err[0] == wm.ERR_OTP and keyon)}')
    model_lines.append(f'fail_map 0 {fail_map:08x}')
    model_lines.append(f'err 0 {err[0] | err[1] << 4:03x}')
    lines, diag_obs = diagnosis(rerun_model, config, order, specs, results, bad_interval, fail_map)
    model_lines.extend(lines)
    if 'tp' in case:
        model_lines.append(f'diag_obs 0 {diag_obs:08x}')
    write_outputs(outdir, expect, model_lines)
    return []


def diagnosis(model, config, order, specs, results, bad_interval, fail_map):
    """Model lines of the diagnostic session and DIAG_OBS after it."""
    if not config.diag_enable or fail_map == 0:
        return ['diag 0 0'], 0
    index = next(index for index in order if (fail_map >> index) & 1)
    spec = specs[order.index(index)]
    mask = spec[1]

    # the rerun is a session of its own that starts from the domain's reset state
    rerun_config = wm.Config(**{**config.__dict__, 'mode': wm.MODE_SLICE, 'slices': 1})
    rerun = model.run_session([spec], rerun_config, keep_unload=True)[0]
    golden_intervals = list(results[order.index(index)].intervals)
    for k in range(bad_interval.get(index, len(golden_intervals)), len(golden_intervals)):
        golden_intervals[k] ^= 1 << 63
    failing = [k for k, value in enumerate(rerun.intervals) if value != golden_intervals[k]]
    lines = [f'diag_predict 0 {wm.predict(rerun_config, [index]):x}']
    if not failing:
        return lines + [f'diag 0 {wm.diag_word(0, 1, 0, index, 0, 0):08x}'], 0
    interval = failing[0]
    pattern = interval * wm.INTERVAL_PATS + wm.INTERVAL_PATS - 1
    lines.append(f'diag 0 {wm.diag_word(1, 0, 0, index, interval, pattern):08x}')
    length = config.chain_len
    rows = rerun.unload[pattern * length:(pattern + 1) * length] & (1 - mask)
    for shift, row in enumerate(rows):
        lines.append(f'diag_row {shift:x} {wm.mask_value(row):040x}')
    diag_obs = 0 if rerun.observations is None else int(rerun.observations[pattern])
    return lines, diag_obs


def write_outputs(outdir, expect, model_lines):
    (outdir / 'expect.txt').write_text('\n'.join(expect) + '\n')
    (outdir / 'model.txt').write_text('\n'.join(model_lines) + '\n')
    (outdir / 'plusargs.txt').write_text(f'+case={outdir}\n')


def generate_one(path, outdir):
    try:
        errors = generate(path, outdir)
    except (wm.XError, wm.ModelError, ValueError) as error:
        print(f'gen_case: {path}: {error}', file=sys.stderr)
        return False
    if errors:
        print(f'gen_case: {path}: RUN must refuse: {"; ".join(errors)}')
    return True


def main(argv):
    pairs = argv[1:]
    if not pairs or len(pairs) % 2:
        print('usage: gen_case.py <case.json> <outdir> [<case.json> <outdir> ...]', file=sys.stderr)
        return 2

    # one process for many cases pays the imports and the netlist simulators' compile once. A
    # case that fails loses its expect.txt and the others go on.
    import gen_batch
    gen_batch.share_simulators()
    failed = 0
    for path, outdir in zip(pairs[0::2], pairs[1::2]):
        if not gen_batch.run_case(generate_one, path, outdir, 'expect.txt'):
            failed += 1
    return int(failed > 0)


if __name__ == '__main__':
    sys.exit(main(sys.argv))
