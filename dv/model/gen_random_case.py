#!/usr/bin/env python3
# usage: python3 dv/model/gen_random_case.py [--ate | --los | --phase | --tp | --mbist] --out <folder> <seed> ...
#
# Draws one constrained-random session from each seed and writes its case folder
# <folder>/random_lbist_<seed> (random_ate_<seed> with --ate, random_los_<seed> with --los,
# random_phase_<seed> with --phase, random_tp_<seed> with --tp, random_mbist_<seed> with --mbist).
#
# LBIST: case.json, then otp.hex, expect.txt and model.txt of gen_case.py for it, and random.txt,
# one "<key> <index> <hex value>" per line:
#   op|slice|slices|irq_en|otp_wait|accept_delay|exit_delay|deny_release|denials 0 <value>
#   kind 0 <disturbance, see KINDS>      at 0 <planned edge>      phase 0 <EARLY_PHASES index>
#   defect|inject_word|inject_kind|inject_count|locked_addr|locked_data|hold_word 0 <value>
#   predict|x0|status|status_mask|fail_map|err|fault|irq|first_fail <a> <value>
#                                        outcome of the first session (first_fail: last shift edge of
#                                        the first failing slice, or 0); for an abort or a wake abort
#                                        one row per abort edge a around the planned edge, otherwise
#                                        index 0; an early abort has rows 0 to 14 of the accepted
#                                        request (0 and 1 cancel it) and the row UNOWNED for an abort
#                                        after which the device accepts nothing
#   exit_quiet|exit_late|exit_release 0 <edges after E>   quiet_err|quiet_fault 0 <before the timeout>
#   diag_run 0 <0|1>
#   diag_predict|diag_x0|diag_status|diag_fault|diag_irq|diag_word|diag_err|diag_valid <a> <value>
#                                        outcome of the diagnostic session, by abort edge a of it
#   diag_predict_start 0 <PREDICT when it starts>
#   diag_at|diag_interval|diag_word_addr|diag_inject|diag_count|diag_hold 0 <value>
#   reset_bypass|reset_iso|reset_rst 0 <edge after r>   release edges after a system reset
#   refuse 0 <0|1>                       LOS only: 1 tries the command first with CFG_CAPTURE
#   refuse_capture|refuse_err|refuse_irq 0 <value>   refuse_capture (LAUNCH and STAGGER both set),
#                                        which is refused with ERR refuse_err and IRQ_STATUS refuse_irq
#
# PHASE: LBIST seeds in LOC with CFG_SHIFT.PHASE from 1 to 15 (reg 058 in expect.txt), random.txt as
# for LBIST, and
#   aim 0 <1 + PHASE_AIMS index, or 0>  transition at which the disturbance is aimed
#   refuse 0 <0|1>                       1 tries the command first with LAUNCH set and STAGGER clear,
#                                        refused for PHASE alone; refuse_capture, refuse_err and
#                                        refuse_irq as for LOS
#
# TP: LBIST seeds with CFG_TP.TP_ENABLE set and random tp_en and obs_mask in every seed record
# ("tp" in case.json, reg 05c and the tp rows of gen_case.py), in turn LOC, LOS and LOC with a
# CFG_SHIFT.PHASE from 1 to 15. random.txt as for LBIST, and
#   variant 0 <TP_VARIANTS index>        aim 0 <1 + TP_AIMS index, or 0>
#   diag_obs <a> <value>                 DIAG_OBS after the diagnostic session, beside diag_word
#
# MBIST: a logic session of gen_case.py (logic.json, otp.hex, expect.txt, model.txt) with the memory
# test on, mbist.txt of gen_mbist_case.py with two runs (run 0 a configuration that the model refuses,
# run 1 the session, undisturbed), and random_mbist.txt for the same session ended early:
#   source 0 <MBIST_SOURCES index>       aims 0 <count>
#   aim <n> <MBIST_AIMS index>           at <n> <planned edge>   slices 0 <slices>   natural 0 <x0>
#   x0|predict|status|status0|status1|status2|fail_map <n x 0x10000 + a> <value>
#                                        outcome of end n taken at edge a, for an ABORT completing at a
#                                        or a wake abort at a. A system reset has no rows: it is first
#                                        sampled at edge at and returns every register to reset. The
#                                        watchdog source holds the shift counter from edge at.
# Seeds from MBIST_END_SEEDS + 1 on are KEYON sessions in which every aim exists, one source each.
#
# ATE: case.json, the files of gen_ate_case.py and random_ate.txt, "<key> 0 <hex value>":
#   tst_half (clk_tst half period in ps), stop (stream line at which clk_tst is parked),
#   kind (ATE_KINDS), phase (ATE_PHASES), line (stream line of the end cause), wait (clk_sys cycles
#   from ENTERED in the start-code wait), clock (ATE_CLOCKS), stop_after, width (reset pulse in
#   clk_sys cycles), exact, status, comp_status, comp_status_mask, k_min, reset_comp_status and the
#   reset rows

import argparse
import copy
import functools
import json
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_ate_case  # noqa: E402
import gen_case  # noqa: E402
import gen_mbist_case  # noqa: E402
import wtn_ate_model as am  # noqa: E402
import wtn_mbist_model as mb  # noqa: E402
import wtn_diag_model  # noqa: E402
import wtn_model as wm  # noqa: E402
import wtn_sim4  # noqa: E402

# the disturbance goes round with the seed, so that any 17 seeds in a row have each once
KINDS = ('none', 'abort', 'wake_abort', 'wake_seen', 'deny', 'otp_retry', 'otp_fatal', 'reset', 'locked',
         'defect', 'early_abort', 'pready_hold', 'exit_timeout', 'diag_abort', 'diag_wake', 'diag_otp',
         'diag_reset')
DIAG_KINDS = ('diag_abort', 'diag_wake', 'diag_otp', 'diag_reset')
EARLY_PHASES = ('fetch', 'quiesce', 'deny_wait', 'accept')

# Launch-on-shift seeds draw from a stream of their own, so that the LBIST seeds keep their cases,
# and take the disturbances in this order, those that can fall between launch and capture first.
LOS_KINDS = ('abort', 'diag_abort', 'early_abort', 'pready_hold', 'exit_timeout', 'wake_abort', 'reset', 'diag_wake',
             'defect', 'diag_reset', 'locked', 'wake_seen', 'none', 'diag_otp', 'deny', 'otp_retry', 'otp_fatal')
LOS_STREAM = 0x1A5E

# An edge disturbance of a LOS seed is aimed at a drawn LOS window with launch edge a. Its x0 (or
# its edge, for those that end nothing) is at the offset from a below, taken in turn from the kind's
# place in LOS_KINDS on each pass of the seeds through them, so that every kind meets every offset
# in eight passes and seeds 1 and 2 exit at a+1 and a. None draws the edge as the LBIST seeds do.
# Lead is how many edges x0 follows the planned edge.
LOS_X0_OFFSETS = (1, 0, None, 3, -2, 2, -1, 4)
AIM_LEAD = {'abort': 2, 'wake_abort': 3, 'wake_seen': 0, 'reset': 0, 'locked': 0,
            'diag_abort': 2, 'diag_wake': 3, 'diag_reset': 0}

# every fourth LOS seed first tries its command with STAGGER set as well
LOS_REFUSE_EVERY = 4

# Staggered-shift seeds draw from a stream of their own too. ABORT, the wake abort and the system
# reset come twice in every pass of the seeds through the kinds.
PHASE_KINDS = ('abort', 'reset', 'wake_abort', 'diag_abort', 'abort', 'reset', 'wake_abort', 'diag_reset',
               'diag_wake', 'early_abort', 'none', 'defect', 'locked', 'wake_seen', 'pready_hold', 'exit_timeout',
               'diag_otp', 'deny', 'otp_retry', 'otp_fatal')
PHASE_STREAM = 0x5A6E

# An edge disturbance of a PHASE seed puts its x0 (or its edge) on a transition of a drawn window w
# of a drawn slice: at offset d from its last shift edge a ('last', at a-1, a, the two edges without a
# pulse and the first capture edge a+3), at offset d from the first shift edge a+W+1 of the next
# window ('first', from the rise of dom_se at a+W-2 to the second shift), or on the middle shift of
# the window ('mid'). The aim goes round as in the LOS seeds, and None draws the edge as the LBIST
# seeds do.
PHASE_AIMS = (('last', 0), ('first', 0), ('last', 1), ('first', -1), ('mid', 0), ('last', 3), ('first', 1),
              ('last', -1), ('first', -3), ('last', 2), None)
PHASE_MAX = 15

# every fourth PHASE seed first tries its command with LAUNCH set as well
PHASE_REFUSE_EVERY = 4

# Test-point seeds draw from a stream of their own. The disturbances that can meet a slice load or
# an observation sample come first.
TP_KINDS = ('abort', 'reset', 'defect', 'diag_abort', 'wake_abort', 'otp_retry', 'diag_otp', 'pready_hold',
            'locked', 'none', 'early_abort', 'diag_wake', 'diag_reset', 'exit_timeout', 'wake_seen', 'deny',
            'otp_fatal')
TP_STREAM = 0x7E57
TP_VARIANTS = ('loc', 'los', 'phase')

# An edge disturbance of a TP seed puts its x0 (or its edge) at offset d from a slice load edge of
# a drawn slice ('load', where dom_tp_en takes the slice's enables) or from the last capture pulse
# of a drawn window ('sample', where the observation register is taken). The aim goes round as in
# the LOS seeds, and None draws the edge as the LBIST seeds do.
TP_AIMS = (('load', 0), ('sample', 0), ('load', -1), ('sample', 1), ('load', 1), ('sample', -1), ('load', 2),
           None)

# one bit in this many set in a drawn tp_en, and one point in this many masked in a drawn obs_mask
TP_EN_DENSITY = 4
OBS_MASK_DENSITY = 5

# an observation point that the model finds X on is masked and the seed drawn again up to this often
TP_X_DRAWS = 4

ATE_KINDS = ('clock_stop', 'abort', 'stop', 'wake_abort', 'tst_reset', 'jtag_reset', 'sys_reset')
ATE_PHASES = ('start_wait', 'mask', 'warmup', 'shift', 'capture')
ATE_CLOCKS = ('running', 'parked', 'stopping')

# session size: cycles of the first session, and patterns simulated one at a time below 150 shifts,
# fewer where the defect model runs the failing session and its rerun
CYCLE_BUDGET = 24000
SHORT_CHAIN_PATTERNS = 64
DIAG_SHORT_CHAIN_PATTERNS = 32

# status, irq, diag and comp_status bits
DONE, PASS, FAIL, ABORTED = 1 << 1, 1 << 2, 1 << 3, 1 << 4
WAKE_SEEN, DIAG_SESSION, ATE = 1 << 17, 1 << 18, 1 << 19
STATUS_MASK = DONE | PASS | FAIL | ABORTED | WAKE_SEEN
IRQ_DONE, IRQ_ERR, IRQ_DIAG = 1, 2, 4
DIAG_VALID, DIAG_INVALID = 1, 4
DIAG_LOCATED = DIAG_VALID | 0x3F << 8 | 0x3FF << 14
CS_RUNNING, CS_ENDED = 1 << 2, 1 << 5

# release after a system reset, in edges after r (reset section of the specification)
RESET_BYPASS = 10
RESET_ISO = 11
RESET_HOLD_DEFAULT = 16

# window of abort edges around the planned one
ABORT_BEFORE = 3
ABORT_AFTER = 12

# outcome row of an early abort whose session never reaches edge 0
UNOWNED = 0x10000

# exit timeout: ERR read this many cycles before and after CFG_QTIMEOUT has passed since E
EXIT_QUIET = 6
EXIT_LATE = 8

# stream lines between an ATE end cause and the last shift of the final period
ATE_END_MARGIN = 16

# stream lines after the start code in which a tester reset races RUNNING into COMP_STATUS
RUNNING_RACE = 3

# clk_tst half periods in ps for 24 to 32 MHz
TST_HALF_MIN = 15625
TST_HALF_MAX = 20833

LOCKED_ADDRESSES = (0x004, 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C, 0x080, 0x084, 0x088, 0x08C, 0x090)
PHASE_LOCKED_ADDRESSES = LOCKED_ADDRESSES + (0x058,)
TP_LOCKED_ADDRESSES = PHASE_LOCKED_ADDRESSES + (0x05C, 0x094)

# words of a slice's record set read before its slice load, where an OTP disturbance is placed
RECORD_WORDS = wm.PREFETCH_WORDS
RECORD_WORDS_TP = wm.PREFETCH_WORDS_TP

# a seed whose defect the model does not see in the first session is drawn again
DIAG_DRAWS = 6


def pick(rng, values):
    return values[int(rng.integers(0, len(values)))]


def draw_config(rng, want_diag=False, short_patterns=SHORT_CHAIN_PATTERNS, launch=False, tp=False):
    while True:
        command = pick(rng, ('RUN', 'RUN', 'RUN_SLICE'))
        mode = pick(rng, ('SLICE', 'KEYON'))
        keyon = command == 'RUN' and mode == 'KEYON'
        slices = int(rng.integers(1, 5)) if keyon else 1
        chain_len = wm.MAX_CHAIN_LEN if rng.random() < 0.3 else int(rng.integers(1, wm.MAX_CHAIN_LEN + 1))
        pulses = [int(value) for value in rng.integers(1, 5, wm.GROUPS)]
        group_mask, stagger = int(rng.integers(0, 15)), bool(rng.integers(0, 2))
        capture = wm.Capture(tuple(pulses), group_mask, stagger and not launch, launch=launch)
        window = capture.window()
        diag = bool(rng.random() < 0.4) or want_diag

        # patterns within the cycle budget, and fewer below 150 shifts where the model is slow
        runs = slices + int(diag)
        per_pattern = chain_len + window
        most = min(wm.MAX_PATS, (CYCLE_BUDGET // slices - chain_len) // per_pattern)
        if chain_len < wm.MAX_CHAIN_LEN:
            most = min(most, short_patterns // runs)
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
        if launch:
            case['capture']['launch'] = True
        if tp:
            case['tp'] = {'enable': True}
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
        capture=wm.Capture(tuple(capture['pulses']), capture['group_mask'], capture['stagger'],
                           launch=capture.get('launch', False)),
        qch_retries=case['qch']['retries'], retry_wait=case['qch']['retry_wait'],
        reset_hold=case['qch']['reset_hold'], wake_abort=case['qch']['wake_abort'], qtimeout=case['qtimeout'],
        otp_base=case['otp']['base'], otp_retries=case['otp']['retries'],
        pready_timeout=case['otp']['pready_timeout'], diag_enable=case['diag'],
        phase=case.get('shift', {}).get('phase', 0), tp_enable=gen_case.tp_enabled(case))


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


def interval_end(config, interval):
    """Last shift edge of interval k's unload window in a slice loaded at edge K_ENTER."""
    span = config.chain_len + config.capture.window()
    return wm.K_ENTER + (wm.INTERVAL_PATS * interval + wm.INTERVAL_PATS) * span + config.chain_len


def draw_disturbance(rng, kind, case, config, op, order, locked=LOCKED_ADDRESSES, record_words=RECORD_WORDS):
    keyon = config.mode == wm.MODE_KEYON and op == wm.OP_RUN
    natural = wm.K_ENTER + len(order) * wm.slice_length(config)
    end = natural + wm.K_EXIT_FIXED + config.reset_hold
    plan = {'kind': kind, 'at': 0}
    if kind == 'wake_abort' and not config.wake_abort or kind == 'wake_seen' and config.wake_abort:
        case['qch']['wake_abort'] = kind == 'wake_abort'
    if kind == 'diag_wake':
        case['qch']['wake_abort'] = True
    if kind in ('abort', 'wake_abort'):
        plan['at'] = int(rng.integers(3, end + 8))
    elif kind == 'wake_seen':
        plan['at'] = int(rng.integers(3, natural))
    elif kind == 'reset':
        plan['at'] = int(rng.integers(0, end + 4))
    elif kind == 'locked':
        plan['at'] = int(rng.integers(8, natural))
        plan['locked_addr'] = pick(rng, locked)
        plan['locked_data'] = int(rng.integers(0, 1 << 32))
    elif kind == 'deny':
        plan['denials'] = int(rng.integers(1, config.qch_retries + 3))
    elif kind in ('otp_retry', 'otp_fatal'):
        position = int(rng.integers(0, len(order)))
        index = order[position]
        if kind == 'otp_retry':
            plan['inject_word'] = (config.otp_base >> 2) + index * wm.OTP_SET_WORDS + int(rng.integers(0, record_words))
            plan['inject_kind'] = int(rng.integers(0, 2))
            plan['inject_count'] = int(rng.integers(1, config.otp_retries + 1)) if config.otp_retries else 0
        else:
            case['bad_record'] = {str(index): pick(rng, gen_case.BAD_RECORDS)}
    elif kind in ('defect', *DIAG_KINDS):
        case['defect'] = pick(rng, ('stuck', 'slow'))
        plan['defect'] = 1 if case['defect'] == 'stuck' else 2
    elif kind == 'early_abort':
        draw_early_abort(rng, case, plan)
    elif kind == 'pready_hold':
        plan['position'] = int(rng.integers(0, len(order)))
        plan['hold_word'] = ((config.otp_base >> 2) + order[plan['position']] * wm.OTP_SET_WORDS
                             + int(rng.integers(0, record_words)))
    elif kind == 'exit_timeout':
        case['qtimeout'] = int(rng.integers(64, 400))
        plan['exit_release'] = case['qtimeout'] + EXIT_LATE + int(rng.integers(4, 60))
    if kind == 'otp_retry' and plan['inject_count'] == 0:
        plan['kind'] = 'none'
    plan['keyon'] = keyon
    return plan


def launch_edges(config, position):
    """Launch edge a of every capture window of the slice at position k of the session."""
    load = wm.K_ENTER + position * wm.slice_length(config)
    span = config.chain_len + config.capture.window()
    return [load + window * span + config.chain_len for window in range(config.pats)]


def los_offset(seed):
    """x0 of an aimed disturbance from the launch edge, or None for an edge drawn as in LBIST seeds."""
    turn, place = divmod(seed - 1, len(LOS_KINDS))
    return LOS_X0_OFFSETS[(turn + place) % len(LOS_X0_OFFSETS)]


def aim_at_launch(rng, config, positions, offset, latest=None):
    """Edge at offset from the launch edge of a drawn window, or None when none comes before latest."""
    position = int(rng.integers(0, positions))
    edges = [edge + offset for edge in launch_edges(config, position)]
    if latest is not None:
        edges = [edge for edge in edges if edge < latest]
    return pick(rng, edges) if edges else None


def aim_disturbance(rng, plan, config, order, offset):
    kind = plan['kind']
    if offset is None or kind not in AIM_LEAD or kind in DIAG_KINDS:
        return
    at = aim_at_launch(rng, config, len(order), offset - AIM_LEAD[kind])
    plan['at'] = max(at, 8 if kind == 'locked' else 3)


def phase_aim(seed):
    """Transition of an aimed disturbance of a PHASE seed, or None for an edge drawn as in LBIST seeds."""
    turn, place = divmod(seed - 1, len(PHASE_KINDS))
    return PHASE_AIMS[(turn + place) % len(PHASE_AIMS)]


def transition_edges(config, position, target):
    """Edges at a transition of every window of the slice at position k of the session."""
    anchor, offset = target
    load = wm.K_ENTER + position * wm.slice_length(config)
    length = config.chain_len
    span = length + config.capture.window()
    if anchor == 'last':
        return [load + window * span + length + offset for window in range(config.pats)]
    if anchor == 'first':
        return [load + (window + 1) * span + 1 + offset for window in range(config.pats)]
    if anchor == 'mid':
        return [load + window * span + 1 + (length - 1) // 2 + offset for window in range(config.pats + 1)]
    raise ValueError(f'aim {target}')


def aim_at_transition(rng, config, positions, target, lead, latest=None):
    """Edge lead edges before the target of a drawn window, or None when none comes before latest."""
    position = int(rng.integers(0, positions))
    edges = [edge - lead for edge in transition_edges(config, position, target)]
    if latest is not None:
        edges = [edge for edge in edges if edge < latest]
    return pick(rng, edges) if edges else None


def aim_phase_disturbance(rng, plan, config, order, target):
    kind = plan['kind']
    if target is None or kind not in AIM_LEAD or kind in DIAG_KINDS:
        return
    at = aim_at_transition(rng, config, len(order), target, AIM_LEAD[kind])
    plan['at'] = max(at, 8 if kind == 'locked' else 3)
    plan['aim'] = PHASE_AIMS.index(target) + 1


def tp_aim(seed):
    """Slice load or observation sample of an aimed disturbance of a TP seed, or None."""
    turn, place = divmod(seed - 1, len(TP_KINDS))
    return TP_AIMS[(turn + place) % len(TP_AIMS)]


def sample_edges(config, position):
    """Edge of the last capture pulse of every window of the slice at position k, where the block
    takes the observation register."""
    load = wm.K_ENTER + position * wm.slice_length(config)
    span = config.chain_len + config.capture.window()
    last = wm.LOS_TRAIN if config.capture.launch else wm.SE_SETTLE + config.capture.train_length()
    return [load + window * span + config.chain_len + last for window in range(config.pats)]


def tp_edges(config, position, target):
    anchor, offset = target
    if anchor == 'load':
        return [wm.K_ENTER + position * wm.slice_length(config) + offset]
    if anchor == 'sample':
        return [edge + offset for edge in sample_edges(config, position)]
    raise ValueError(f'aim {target}')


def aim_tp_disturbance(rng, plan, config, order, target):
    kind = plan['kind']
    if target is None or kind not in AIM_LEAD or kind in DIAG_KINDS:
        return
    position = int(rng.integers(0, len(order)))
    at = pick(rng, tp_edges(config, position, target)) - AIM_LEAD[kind]
    plan['at'] = max(at, 8 if kind == 'locked' else 3)
    plan['aim'] = TP_AIMS.index(target) + 1


def draw_tp_words(rng, case, order):
    """Random tp_en and obs_mask of every slice that runs."""
    tp_en = {}
    obs_mask = {}
    for index in order:
        tp_en[str(index)] = f'{sparse_word(rng, TP_EN_DENSITY):#010x}'
        obs_mask[str(index)] = f'{sparse_word(rng, OBS_MASK_DENSITY):#010x}'
    case['tp'] = {'enable': True, 'tp_en': tp_en, 'obs_mask': obs_mask}


def sparse_word(rng, density):
    bits = rng.integers(0, density, wm.TEST_POINTS) == 0
    return sum(1 << bit for bit in range(wm.TEST_POINTS) if bits[bit])


def mask_points(case, points):
    for index, value in case['tp']['obs_mask'].items():
        case['tp']['obs_mask'][index] = f'{int(value, 0) | sum(1 << point for point in points):#010x}'


def generate_masked(case, outdir):
    """gen_case for a TP seed, masking the observation points that the model finds X on."""
    for _ in range(TP_X_DRAWS):
        (outdir / 'case.json').write_text(json.dumps(case, indent=1) + '\n')
        try:
            return gen_case.generate(outdir / 'case.json', outdir)
        except wm.ObservationXError as error:
            mask_points(case, error.points)
    raise ValueError(f'X on observation points after {TP_X_DRAWS} masks')


def draw_early_abort(rng, case, plan):
    """ABORT before edge 3: in the fetch, the quiesce, the denial wait or around the accept."""
    phase = pick(rng, EARLY_PHASES)
    plan['phase'] = EARLY_PHASES.index(phase)

    # a denial must leave a retry, so that it never sets ERR = DENIED
    if phase == 'fetch':
        plan['at'] = int(rng.integers(0, 13))
    elif phase == 'quiesce':
        plan['accept_delay'] = int(rng.integers(16, 49))
        plan['at'] = int(rng.integers(0, plan['accept_delay'] - 7))
        if rng.random() < 0.5:
            plan['denials'] = 1
            case['qch']['retries'] = max(1, case['qch']['retries'])
    elif phase == 'deny_wait':
        plan['denials'] = 1
        case['qch']['retries'] = max(1, case['qch']['retries'])
        plan['at'] = int(rng.integers(0, case['qch']['retry_wait'] + 12))
    else:
        plan['at'] = int(rng.integers(-4, 3))


def draw_diag_disturbance(rng, config, model, plan, offset=None, target=None):
    """Edge, interval or record of the disturbance in the diagnostic session, from its model outcome."""
    natural = wm.K_ENTER + wm.slice_length(config)
    last_interval = config.pats // wm.INTERVAL_PATS - 1
    word = model['diag'][0]
    kind = plan['kind']
    if kind in ('diag_abort', 'diag_wake'):
        # An abort after every interval was compared would leave NO_FAIL and INVALID both open,
        # so a rerun that locates nothing is aborted before its last interval.
        latest = natural + 8 if word & DIAG_VALID else interval_end(config, last_interval) - ABORT_AFTER - 3
        plan['diag_at'] = int(rng.integers(3, max(4, latest)))
    elif kind == 'diag_otp':
        plan['diag_interval'] = int(rng.integers(0, last_interval + 1))
        slice_index = (word >> 3) & 0x1F
        plan['diag_word_addr'] = ((config.otp_base >> 2) + slice_index * wm.OTP_SET_WORDS + wm.OTP_INTERVAL_WORD
                                  + 3 * plan['diag_interval'] + int(rng.integers(0, 3)))
        plan['diag_hold'] = int(rng.random() < 0.5)
        plan['diag_inject'] = int(rng.integers(0, 2))
        plan['diag_count'] = config.otp_retries + 1
    else:
        plan['diag_at'] = -1 if rng.random() < 0.2 else int(rng.integers(0, natural + wm.K_EXIT_FIXED
                                                                          + config.reset_hold + 4))
    if (offset is not None or target is not None) and plan.get('diag_at', -1) >= 0:
        bound = max(4, latest) if kind in ('diag_abort', 'diag_wake') else None
        if offset is not None:
            aimed = aim_at_launch(rng, config, 1, offset - AIM_LEAD[kind], bound)
        else:
            aimed = aim_at_transition(rng, config, 1, target, AIM_LEAD[kind], bound)
            plan['aim'] = 0 if aimed is None else PHASE_AIMS.index(target) + 1
        if aimed is not None:
            plan['diag_at'] = max(3, aimed)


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
    if plan['kind'] == 'pready_hold':
        # a held transfer is a final record error of its slice, taken at that slice's load
        position = plan['position']
        index = order[position]
        x0 = wm.K_ENTER + position * wm.slice_length(config) if position else 0
        predict = x0 + wm.K_EXIT_FIXED + reset_hold if position else 0
        err = wm.ERR_OTP | index << 4
        fault = int(plan['keyon']) << 1
        passed = 0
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
    if a is not None or plan['kind'] in ('deny', 'pready_hold'):
        fault = fault & 2 | int(fail_map != 0)
    status_mask = STATUS_MASK
    if plan['kind'] == 'exit_timeout':
        # PASS is set at E, before the exit times out, and the specification leaves open whether
        # the timeout clears it, so it is not judged
        err = err if err & 0xF else wm.ERR_QTIMEOUT
        fault |= 2
        status_mask &= ~PASS
    status = (DONE | passed * PASS | int(fail_map != 0) * FAIL | aborted * ABORTED) & status_mask
    if plan['kind'] == 'wake_seen':
        status |= WAKE_SEEN
    irq = IRQ_DONE | (IRQ_ERR if err & 0xF else 0)
    diag_run = int(config.diag_enable and fail_map != 0)
    return {'predict': predict, 'x0': x0, 'status': status, 'status_mask': status_mask, 'fail_map': fail_map,
            'err': err, 'fault': fault, 'irq': irq, 'first_fail': first_fail}, diag_run


def early_outcome(predict):
    """An abort that cancels the request (PREDICT 2) or ends the session before edge 0 (PREDICT 0)."""
    return {'predict': predict, 'x0': 0, 'status': DONE | ABORTED, 'status_mask': STATUS_MASK, 'fail_map': 0,
            'err': 0, 'fault': 0, 'irq': IRQ_DONE, 'first_fail': 0}


def aim_tp_diag_disturbance(rng, config, plan, target):
    """An abort, wake or reset of the diagnostic session aimed at its slice load or an observation sample."""
    kind = plan['kind']
    if target is None or plan.get('diag_at', -1) < 0 or kind not in AIM_LEAD:
        return
    edges = [edge - AIM_LEAD[kind] for edge in tp_edges(config, 0, target)]
    if kind in ('diag_abort', 'diag_wake'):
        # stay inside the window that draw_diag_disturbance chose from, so the outcome rules hold
        edges = [edge for edge in edges if edge <= plan['diag_at']]
    if edges:
        plan['diag_at'] = max(3, pick(rng, edges))
        plan['aim'] = TP_AIMS.index(target) + 1


def diag_outcome(config, model, plan, a=None, tp=False):
    """Registers at the end of the diagnostic session; a is an abort edge of that session."""
    natural = wm.K_ENTER + wm.slice_length(config)
    word = model['diag'][0]
    slice_index = (word >> 3) & 0x1F
    first_err = model['err'][0]
    x0 = natural
    aborted = a is not None and a < natural
    if aborted:
        x0 = min(a + 2, natural)
    if plan['kind'] == 'diag_otp':
        x0 = interval_end(config, plan['diag_interval'])
    ended_early = aborted or plan['kind'] == 'diag_otp'
    diag = word
    if ended_early:
        diag = slice_index << 3 | DIAG_INVALID
        if word & DIAG_VALID and interval_end(config, (word >> 8) & 0x3F) < x0:
            diag |= word & DIAG_LOCATED
    err = first_err
    if plan['kind'] == 'diag_otp' and not err & 0xF:
        err = wm.ERR_OTP | slice_index << 4
    status = DONE | FAIL | DIAG_SESSION | aborted * ABORTED
    irq = IRQ_DONE | IRQ_DIAG | (IRQ_ERR if err & 0xF else 0)
    rows = {'diag_predict': x0 + wm.K_EXIT_FIXED + config.reset_hold, 'diag_x0': x0, 'diag_status': status,
            'diag_fault': model['fault_inf'][0] << 1 | 1, 'diag_irq': irq, 'diag_word': diag,
            'diag_err': err, 'diag_valid': diag & DIAG_VALID}
    if tp:
        rows['diag_obs'] = model['diag_obs'][0] if diag & DIAG_VALID else 0
    return rows


def expose_defect(case, op):
    """Unmask the defect's capture group and chain, so that the diagnostic session is reached."""
    group = wtn_diag_model.STUCK_GROUP if case['defect'] == 'stuck' else wtn_diag_model.SLOW_GROUP
    case['capture']['group_mask'] &= ~(1 << group)
    chain = wtn_diag_model.defect_cells(None, case['defect'])[0] // wm.MAX_CHAIN_LEN
    for index, chains in case['extra_mask'].items():
        case['extra_mask'][index] = [value for value in chains if value != chain]
    return not wm.config_errors(config_of(case), op)


def draw_lbist(rng, seed, outdir, los=False, phase=False, tp=False):
    variant = None
    if tp:
        kind = TP_KINDS[(seed - 1) % len(TP_KINDS)]
        turn = (seed - 1) // len(TP_KINDS)
        variant = TP_VARIANTS[(seed - 1) % len(TP_VARIANTS)]
        los = variant == 'los'
        phase = variant == 'phase'
    elif los:
        kind = LOS_KINDS[(seed - 1) % len(LOS_KINDS)]
        turn = (seed - 1) // len(LOS_KINDS)
    elif phase:
        kind = PHASE_KINDS[(seed - 1) % len(PHASE_KINDS)]
        turn = (seed - 1) // len(PHASE_KINDS)
    else:
        kind = KINDS[seed % len(KINDS)]
        turn = seed // len(KINDS)
    diag_kind = kind in DIAG_KINDS

    # every other defect seed has diagnosis on, so that the rerun is reached
    want_diag = kind == 'defect' and turn % 2 == 0 or diag_kind
    for _ in range(DIAG_DRAWS if diag_kind else 1):
        case, config, op = draw_config(rng, want_diag, DIAG_SHORT_CHAIN_PATTERNS if diag_kind else SHORT_CHAIN_PATTERNS,
                                       los, tp)
        if phase:
            case['shift'] = {'phase': int(rng.integers(1, PHASE_MAX + 1))}
            config = config_of(case)
        order = wm.run_slices(config, op, case['slice'])
        draw_masks(rng, case, order)
        if tp:
            draw_tp_words(rng, case, order)
            locked, words = TP_LOCKED_ADDRESSES, RECORD_WORDS_TP
        else:
            locked, words = PHASE_LOCKED_ADDRESSES if phase else LOCKED_ADDRESSES, RECORD_WORDS
        plan = draw_disturbance(rng, kind, case, config, op, order, locked, words)
        if tp:
            aim_tp_disturbance(rng, plan, config, order, tp_aim(seed))
        elif los:
            aim_disturbance(rng, plan, config, order, los_offset(seed))
        elif phase:
            aim_phase_disturbance(rng, plan, config, order, phase_aim(seed))
        if diag_kind and not expose_defect(case, op):
            continue
        family = 'tp' if tp else 'los' if los else 'phase' if phase else 'lbist'
        case['name'] = f'random_{family}_{seed}'
        if tp:
            errors = generate_masked(case, outdir)
        else:
            (outdir / 'case.json').write_text(json.dumps(case, indent=1) + '\n')
            errors = gen_case.generate(outdir / 'case.json', outdir)
        if errors:
            raise ValueError(f'drawn configuration refused: {errors}')
        model = read_model(outdir / 'model.txt')
        if not diag_kind or model['fail_map'][0]:
            plan['variant'] = variant
            return case, config_of(case), op, order, plan, model
    raise ValueError(f'no failing slice for the diagnostic session in {DIAG_DRAWS} draws')


def refusal_rows(seed, case, op):
    """The command with LAUNCH and STAGGER both set, tried before the session of every fourth LOS seed."""
    if seed % LOS_REFUSE_EVERY != LOS_REFUSE_EVERY - 1:
        return [('refuse', 0, 0)]
    refused = config_of({**case, 'capture': {**case['capture'], 'stagger': True}})
    if not wm.config_errors(refused, op):
        raise ValueError('the model accepts LAUNCH with STAGGER')
    return [('refuse', 0, 1), ('refuse_capture', 0, refused.register_words()['cfg_capture']),
            ('refuse_err', 0, wm.ERR_CFG), ('refuse_irq', 0, IRQ_ERR)]


def phase_refusal_rows(seed, case, op):
    """The command with LAUNCH set and STAGGER clear, tried before the session of every fourth PHASE seed.

    It is tried only where LAUNCH alone would be accepted, so that PHASE is the one reason for the refusal.
    """
    if seed % PHASE_REFUSE_EVERY != PHASE_REFUSE_EVERY - 1:
        return [('refuse', 0, 0)]
    capture = {**case['capture'], 'stagger': False, 'launch': True}
    refused = config_of({**case, 'capture': capture})
    if wm.config_errors(config_of({**case, 'capture': capture, 'shift': {'phase': 0}}), op):
        return [('refuse', 0, 0)]
    if not wm.config_errors(refused, op):
        raise ValueError('the model accepts LAUNCH with a shift phase')
    return [('refuse', 0, 1), ('refuse_capture', 0, refused.register_words()['cfg_capture']),
            ('refuse_err', 0, wm.ERR_CFG), ('refuse_irq', 0, IRQ_ERR)]


def generate(seed, outdir, los=False, phase=False, tp=False):
    stream = (TP_STREAM, seed) if tp else (LOS_STREAM, seed) if los else (PHASE_STREAM, seed) if phase else seed
    rng = np.random.default_rng(stream)
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    case, config, op, order, plan, model = draw_lbist(rng, seed, outdir, los, phase, tp)
    if plan['kind'] in DIAG_KINDS:
        if tp:
            draw_diag_disturbance(rng, config, model, plan)
            aim_tp_diag_disturbance(rng, config, plan, tp_aim(seed))
        else:
            draw_diag_disturbance(rng, config, model, plan, los_offset(seed) if los else None,
                                  phase_aim(seed) if phase else None)

    lines = [('op', 0, op), ('slice', 0, case['slice']), ('slices', 0, len(order)),
             ('kind', 0, KINDS.index(plan['kind'])), ('at', 0, plan['at'] & 0xFFFF_FFFF),
             ('phase', 0, plan.get('phase', 0))]
    lines.append(('irq_en', 0, int(rng.integers(0, 8))))
    wait = 0 if config.pready_timeout < 3 else int(rng.integers(0, min(5, config.pready_timeout - 1)))
    lines.append(('otp_wait', 0, wait))
    accept_delay = int(rng.integers(1, 12))
    lines += [('accept_delay', 0, plan.get('accept_delay', accept_delay)), ('exit_delay', 0, int(rng.integers(1, 12))),
              ('deny_release', 0, int(rng.integers(1, 12))), ('denials', 0, plan.get('denials', 0))]
    for key in ('defect', 'inject_word', 'inject_kind', 'inject_count', 'locked_addr', 'locked_data', 'hold_word'):
        lines.append((key, 0, plan.get(key, 0)))

    if plan['kind'] in ('abort', 'wake_abort'):
        edges = range(max(2, plan['at'] - ABORT_BEFORE), plan['at'] + ABORT_AFTER + 1)
    elif plan['kind'] == 'early_abort':
        edges = range(0, ABORT_AFTER + 3)
    else:
        edges = [None]
    diag_any = 0
    for a in edges:
        if plan['kind'] == 'early_abort' and a < 2:
            result, diag_run = early_outcome(2), 0
        else:
            result, diag_run = outcome(config, order, model, plan, a)
        diag_any |= diag_run
        for key, value in result.items():
            lines.append((key, 0 if a is None else a, value))
    if plan['kind'] == 'early_abort':
        lines += [(key, UNOWNED, value) for key, value in early_outcome(0).items()]
    if plan['kind'] == 'exit_timeout':
        lines += [('exit_quiet', 0, config.qtimeout - EXIT_QUIET), ('exit_late', 0, config.qtimeout + EXIT_LATE),
                  ('exit_release', 0, plan['exit_release']), ('quiet_err', 0, model['err'][0]),
                  ('quiet_fault', 0, model['fault_det'][0] | model['fault_inf'][0] << 1)]

    lines.append(('diag_run', 0, diag_any))
    if diag_any:
        if plan['kind'] in ('diag_abort', 'diag_wake'):
            diag_edges = range(max(2, plan['diag_at'] - ABORT_BEFORE), plan['diag_at'] + ABORT_AFTER + 1)
        else:
            diag_edges = [None]
        for a in diag_edges:
            for key, value in diag_outcome(config, model, plan, a, tp).items():
                lines.append((key, 0 if a is None else a, value))
        lines.append(('diag_predict_start', 0, model['diag_predict'][0]))
        for key in ('diag_at', 'diag_interval', 'diag_word_addr', 'diag_inject', 'diag_count', 'diag_hold'):
            lines.append((key, 0, plan.get(key, 0) & 0xFFFF_FFFF))
    lines += [('reset_bypass', 0, RESET_BYPASS), ('reset_iso', 0, RESET_ISO),
              ('reset_rst', 0, RESET_ISO + RESET_HOLD_DEFAULT)]
    if los:
        lines += refusal_rows(seed, case, op)
    if phase:
        lines.append(('aim', 0, plan.get('aim', 0)))
        lines += phase_refusal_rows(seed, case, op)
    if tp:
        lines += [('variant', 0, TP_VARIANTS.index(plan['variant'])), ('aim', 0, plan.get('aim', 0))]
    (outdir / 'random.txt').write_text(''.join(f'{key} {index:x} {value:x}\n' for key, index, value in lines))


def draw_ate_disturbance(rng, seed, case, lines):
    """End cause, its phase and stream line, and the clock around it."""
    kind = ATE_KINDS[seed % len(ATE_KINDS)]
    chain_len, warmup, k, patterns = case['chain_len'], case['warmup'], case['k'], case['patterns']
    period = am.MASK_LOAD_CYCLES + warmup + chain_len + k
    final_shift = 1 + patterns * period + am.MASK_LOAD_CYCLES + warmup + chain_len - 1
    phases = [phase for phase in ATE_PHASES if phase != 'warmup' or warmup > 0]
    phase = pick(rng, phases)

    # A cause that the system domain takes after the final unload has started changes nothing, so
    # every cause comes well before the last shift of the final period.
    line = 0
    while phase != 'start_wait':
        first = 1 + int(rng.integers(0, patterns)) * period
        if phase == 'mask':
            line = first + int(rng.integers(0, am.MASK_LOAD_CYCLES))
        elif phase == 'warmup':
            line = first + am.MASK_LOAD_CYCLES + int(rng.integers(0, warmup))
        elif phase == 'shift':
            line = first + am.MASK_LOAD_CYCLES + warmup + int(rng.integers(0, chain_len))
        else:
            line = first + am.MASK_LOAD_CYCLES + warmup + chain_len + int(rng.integers(0, k))
        if line + ATE_END_MARGIN <= final_shift:
            break
    if line >= lines:
        raise ValueError(f'end cause at line {line} beyond the {lines} lines of the stream')
    clock = pick(rng, ATE_CLOCKS)
    return {'kind': ATE_KINDS.index(kind), 'phase': ATE_PHASES.index(phase), 'line': line,
            'wait': int(rng.integers(0, 60)), 'clock': ATE_CLOCKS.index(clock), 'stop_after': int(rng.integers(0, 21)),
            'width': int(rng.integers(12, 25)), 'exact': int(kind in ('abort', 'wake_abort'))}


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
    plan = draw_ate_disturbance(rng, seed, case, lines)
    extra += list(plan.items())

    # Every end but the system reset goes through the abort path and is judged when the session has
    # ended, and RUNNING keeps the start code seen before the cause. A tester reset clears the
    # framer's flag at once, so one within RUNNING_RACE lines of the start code may come before
    # the flag has reached COMP_STATUS, and RUNNING is not judged then. A system reset returns
    # every register to its reset value.
    kind = ATE_KINDS[plan['kind']]
    running = ATE_PHASES[plan['phase']] != 'start_wait'
    comp_mask = 0xFFFF
    if kind == 'tst_reset' and running and plan['line'] <= RUNNING_RACE:
        comp_mask &= ~CS_RUNNING
    extra += [('status', DONE | ABORTED | ATE), ('k_min', low),
              ('comp_status', (CS_ENDED | running * CS_RUNNING | low << 8) & comp_mask),
              ('comp_status_mask', comp_mask), ('reset_comp_status', am.k_min(wm.Capture()) << 8),
              ('reset_bypass', RESET_BYPASS), ('reset_iso', RESET_ISO), ('reset_rst', RESET_ISO + RESET_HOLD_DEFAULT)]
    (outdir / 'random_ate.txt').write_text(''.join(f'{key} 0 {value:x}\n' for key, value in extra))


# Memory BIST seeds draw from a stream of their own. A seed's session runs once undisturbed and is
# then ended early once at every aim that it offers, through the source that goes round with the
# seed (ABORT, wake abort and system reset, and the watchdog in the end seeds only). The aims put x0
# (or the first reset edge) in the middle of an item's operations, on the compare edge of a read of
# a latency-2 memory, so that the read is left uncompared, or in the pause between two
# slices of a KEYON session while an item runs across it. The watchdog holds the shift counter in
# the middle of an item or after the last one.
MBIST_STREAM = 0x3B15
MBIST_SOURCES = ('abort', 'wake_abort', 'reset', 'watchdog')
MBIST_AIMS = ('element', 'read', 'boundary', 'complete')
MBIST_END_SEEDS = 1000
MBIST_CYCLE_BUDGET = 9000
MBIST_DRAWS = 400
MBIST_ROW = 0x10000

# variants of the refused run, one rule broken each
MBIST_BREAKS = ('seg_words', 'words', 'width', 'latency', 'elements', 'ops', 'read', 'fit')


def draw_mbist_session(rng, keyon):
    while True:
        launch = rng.random() < 0.25
        phase = 0 if launch or rng.random() < 0.5 else int(rng.integers(1, wm.GROUP_MASK + 1))
        pulses = [int(value) for value in rng.integers(1, 5, wm.GROUPS)]
        capture = wm.Capture(tuple(pulses), int(rng.integers(0, 15)), bool(rng.integers(0, 2)) and not launch,
                             launch=launch)
        slices = int(rng.integers(2, 4)) if keyon else 1
        chain_len = wm.MAX_CHAIN_LEN if rng.random() < 0.3 else int(rng.integers(8, wm.MAX_CHAIN_LEN + 1))
        most = min(SHORT_CHAIN_PATTERNS, (MBIST_CYCLE_BUDGET // slices - chain_len) // (chain_len + capture.window()))
        if chain_len < wm.MAX_CHAIN_LEN:
            most = min(most, SHORT_CHAIN_PATTERNS // slices)
        most -= most % wm.INTERVAL_PATS
        if most < wm.MIN_PATS:
            continue
        command = 'RUN' if keyon else pick(rng, ('RUN', 'RUN_SLICE'))
        mode = 'KEYON' if keyon else 'SLICE' if command == 'RUN' else pick(rng, ('SLICE', 'KEYON'))
        logic = {
            'command': command,
            'mode': mode,
            'slices': slices if keyon else int(rng.integers(1, 33)),
            'slice': int(rng.integers(0, wm.MAX_SLICES)),
            'pats': wm.INTERVAL_PATS * int(rng.integers(1, most // wm.INTERVAL_PATS + 1)),
            'chain_len': chain_len,
            'stop_on_fail': bool(rng.integers(0, 2)),
            'capture': {'pulses': pulses, 'group_mask': capture.group_mask, 'stagger': capture.stagger,
                        'launch': launch},
            'qch': {'retries': 3, 'retry_wait': 16, 'reset_hold': int(rng.integers(1, 40)), 'wake_abort': False},
            'qtimeout': 0x10000,
            'otp': {'base': 4 * int(rng.integers(0, 0x30000 // 4)), 'retries': int(rng.integers(0, 3)),
                    'pready_timeout': int(rng.integers(1, 17))},
            'diag': False,
            'seed': int(rng.integers(1, 1 << 31)),
        }
        if phase:
            logic['shift'] = {'phase': phase}
        config = config_of(logic)
        op = gen_case.COMMANDS[command]
        if not wm.config_errors(config, op):
            return logic, config, op


def draw_program(rng):
    """March C- or a random program in which every read expects the last write before it."""
    if rng.random() < 0.3:
        return 'march_c-'
    words = []
    last = None
    for _ in range(int(rng.integers(1, mb.MAX_ELEMENTS + 1))):
        count = int(rng.integers(1, mb.MAX_OPS + 1))
        codes = []
        for _ in range(count):
            if last is None or rng.random() < 0.5:
                codes.append(int(rng.integers(mb.W0, mb.W1 + 1)))
                last = codes[-1] - mb.W0
            else:
                codes.append(last)
        words.append(mb.Element(int(rng.integers(0, 2)), count, tuple(codes + [mb.R0] * (mb.MAX_OPS - count))).word())
    return words


def seg_words_for(rng, mbist):
    """A power of two from a drawn start up to the first that gives 32 segments or fewer."""
    for shift in range(int(rng.integers(0, 13)), 13):
        if mb.segment_count(replace(mbist, seg_words=1 << shift)) <= mb.MAX_SEGMENTS:
            return 1 << shift
    return mb.MAX_WORDS


def draw_mbist_fields(rng, config, op, latency_two):
    for _ in range(MBIST_DRAWS):
        enable = int(rng.integers(1, 1 << mb.MEMORIES))
        if latency_two and not enable & 0b0110:
            enable |= 1 << int(rng.integers(1, 3))
        memories = {}
        for memory, descriptor in enumerate(gen_mbist_case.MEMORIES):
            words = descriptor.words
            if rng.random() < 0.75:
                words = max(1, int(2 ** rng.uniform(0, np.log2(descriptor.words))))
            width = descriptor.width if rng.random() < 0.5 else int(rng.integers(1, descriptor.width + 1))
            memories[memory] = {'words': words, 'width': width}
        fields = {'enable': enable, 'stop_on_fail_mbist': bool(rng.random() < 0.3), 'seg_words': 512,
                  'background': int(rng.integers(0, 2)), 'program': draw_program(rng), 'memories': memories}
        fields['seg_words'] = seg_words_for(rng, gen_mbist_case.mbist_config(fields))
        mbist = gen_mbist_case.mbist_config(fields)
        if not mb.mbist_errors(mbist, config, op):
            return fields, mbist
    raise ValueError(f'no memory test fits the session in {MBIST_DRAWS} draws')


def draw_mbist_faults(rng, mbist):
    """Faults of the model's classes inside the descriptors. Memory 0 takes functional writes from the core
    under test between items, so it gets only faults whose first failure no content changes."""
    faults = []
    for _ in range(int(rng.integers(0, 3))):
        memory = pick(rng, mbist.enabled())
        descriptor = mbist.memories[memory]
        kinds = ['stuck', 'address'] if memory == 0 else ['stuck', 'transition', 'coupling', 'address']
        if descriptor.latency == 2:
            kinds += ['stage_stuck', 'stage_hold']
        if mb.address_bits(descriptor.words) == 0:
            kinds.remove('address')
        if descriptor.words * descriptor.width < 2 and 'coupling' in kinds:
            kinds.remove('coupling')
        kind = pick(rng, kinds)
        row = int(rng.integers(0, descriptor.words))
        bit = int(rng.integers(0, descriptor.width))
        spec = {'kind': kind, 'memory': memory}
        if kind == 'stuck':
            spec.update(address=row, bit=bit, value=int(rng.integers(0, 2)))
        elif kind == 'transition':
            spec.update(address=row, bit=bit, rising=bool(rng.integers(0, 2)))
        elif kind == 'coupling':
            while True:
                victim = [int(rng.integers(0, descriptor.words)), int(rng.integers(0, descriptor.width))]
                if victim != [row, bit]:
                    break
            spec.update(aggressor=[row, bit], victim=victim, type=pick(rng, ('inversion', 'idempotent', 'state')),
                        rising=bool(rng.integers(0, 2)), value=int(rng.integers(0, 2)), state=int(rng.integers(0, 2)))
        elif kind == 'address':
            spec.update(bit=int(rng.integers(0, mb.address_bits(descriptor.words))), value=int(rng.integers(0, 2)))
        elif kind == 'stage_stuck':
            spec.update(bit=bit, value=int(rng.integers(0, 2)))
        faults.append(spec)
    return faults


def broken_fields(rng, fields, config, op):
    """The drawn memory test with one rule broken, refused by the model."""
    for _ in range(MBIST_DRAWS):
        broken = copy.deepcopy(fields)
        memory = pick(rng, gen_mbist_case.mbist_config(fields).enabled())
        rule = pick(rng, MBIST_BREAKS)
        program = broken['program']
        words = [element.word() for element in gen_mbist_case.program(program)]
        if rule == 'seg_words':
            broken['seg_words'] = pick(rng, (0, 3, 384, 4097, 8191))
        elif rule == 'words':
            broken['memories'][memory]['words'] = pick(rng, (0, 4097, 8191))
        elif rule == 'width':
            broken['memories'][memory]['width'] = pick(rng, (0, 33, 63))
        elif rule == 'latency':
            broken['memories'][memory]['latency'] = pick(rng, (0, 3))
        elif rule == 'elements':
            broken['program'] = []
        elif rule == 'ops':
            step = int(rng.integers(0, len(words)))
            words[step] = words[step] & ~0x70 | pick(rng, (0, 5, 6, 7)) << 4
            broken['program'] = words
        elif rule == 'read':
            reads = [(step, index) for step, word in enumerate(words) for index in range((word >> 4) & 7)
                     if (word >> (8 + 2 * index)) & 3 < mb.W0]
            if not reads:
                continue
            step, index = reads[int(rng.integers(0, len(reads)))]
            words[step] ^= 1 << (8 + 2 * index)
            broken['program'] = words
        else:
            grow = pick(rng, ('seg_words', 'words'))
            if grow == 'seg_words' and not mb.is_keyon(config, op):
                broken['seg_words'] = 1
            else:
                for descriptor in broken['memories'].values():
                    descriptor['words'] = mb.MAX_WORDS
        if mb.mbist_errors(gen_mbist_case.mbist_config(broken), config, op):
            return broken
    raise ValueError('no refused variant of the memory test')


def operation_edge(timeline, op_edge):
    return timeline.shift_edge(op_edge)[3]


def mbist_aims(rng, mbist, config, op, slice_index, keyon):
    """Planned x0 of each aim that the session offers, by aim name."""
    items = mb.session_items(mbist, config, op, slice_index)
    timeline = mb.Timeline(config)
    aims = {}
    long_items = [item for item in items if len(item.operations) >= 4]
    if long_items:
        item = pick(rng, long_items)
        count = len(item.operations)
        operation = item.operations[int(rng.integers(count // 4, count - count // 4))]
        aims['element'] = operation_edge(timeline, operation.edge)
    reads = [operation for item in items if item.latency == 2 for operation in item.operations
             if not operation.write]
    if reads:
        operation = pick(rng, reads)
        group = mbist.memories[operation.memory].group
        aims['read'] = list(timeline.clock_edges(group, operation.edge, operation.edge + 2))[2].edge
    if keyon:
        spans = [position for position in range(1, config.slices)
                 for item in items if item.start <= position * timeline.per_slice < item.end()]
        if spans:
            position = pick(rng, spans)
            last = operation_edge(timeline, position * timeline.per_slice)
            aims['boundary'] = int(rng.integers(last + 1, timeline.load(position) + 1))
    if items:
        aims['complete'] = operation_edge(timeline, items[-1].end())
    return aims


def end_rows(index, mbist, config, op, slice_index, faults, initial, at):
    rows = []
    for a in range(max(2, at - ABORT_BEFORE), at + ABORT_AFTER + 1):
        result = mb.run_session(mbist, config, op, slice_index, faults, initial, abort=a)
        row = index * MBIST_ROW + a
        values = {'x0': result.x0, 'predict': result.predict, 'status': result.status_bits() >> 20,
                  'status0': result.status0(), 'status1': result.status1(), 'status2': result.status2(),
                  'fail_map': result.fail_map()}
        rows += [(key, row, value) for key, value in values.items()]
    return rows


def generate_mbist(seed, outdir):
    rng = np.random.default_rng((MBIST_STREAM, seed))
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    end_seed = seed > MBIST_END_SEEDS
    source = MBIST_SOURCES[(seed - MBIST_END_SEEDS - 1) % len(MBIST_SOURCES)] if end_seed else \
        MBIST_SOURCES[(seed - 1) % (len(MBIST_SOURCES) - 1)]
    keyon = end_seed or rng.random() < 0.5
    for _ in range(MBIST_DRAWS):
        logic, config, op = draw_mbist_session(rng, keyon)
        fields, mbist = draw_mbist_fields(rng, config, op, end_seed or rng.random() < 0.5)
        aims = mbist_aims(rng, mbist, config, op, logic['slice'], keyon)
        wanted = ('element', 'read', 'boundary', 'complete') if end_seed else ('element',)
        if source == 'watchdog':
            wanted = ('element', 'complete')
        if all(aim in aims for aim in wanted):
            break
    else:
        raise ValueError(f'no session offers the aims {wanted} in {MBIST_DRAWS} draws')
    if source == 'wake_abort':
        logic['qch']['wake_abort'] = True

    # the logic session, fault-free, so that every logic signature matches
    spec, config, mismatched = gen_mbist_case.logic_session({'logic': logic}, outdir)
    if mismatched:
        raise ValueError(f'logic slices {sorted(mismatched)} mismatch')
    faults = draw_mbist_faults(rng, mbist)
    initial = int(rng.integers(0, 1 << mb.DATA_WIDTH))
    model_faults = [gen_mbist_case.parse_fault(fault) for fault in faults]
    if any(fault.memory == 0 for fault in model_faults) and not mb.content_independent(
            mbist, config, op, logic['slice'], model_faults):
        faults = [fault for fault in faults if fault['memory'] != 0]
        model_faults = [fault for fault in model_faults if fault.memory != 0]

    # run 0 refused, run 1 the session
    case = {'mbist': {}, 'logic_command': logic['command'], 'logic_slice': logic['slice']}
    runs = [{**broken_fields(rng, fields, config, op), 'initial': initial, 'trace': False},
            {**fields, 'faults': faults, 'initial': initial}]

    # gen_mbist_case.py cannot yet list the bus of an item without operations (the address-line test
    # of a one-word memory), so such a session is checked without its bus trace
    if not mb.is_keyon(config, op) and any(mb.address_bits(mbist.memories[memory].words) == 0
                                           for memory in mbist.enabled()):
        runs[1]['trace'] = False
    lines = []
    for index, run in enumerate(runs):
        run_lines, errors = gen_mbist_case.run_lines(index, run, case, config, mismatched)
        if bool(errors) != (index == 0):
            raise ValueError(f'run {index}: model verdict {errors}')
        lines += run_lines
    lines.append(f'runs 0 {len(runs):x}')
    (outdir / 'mbist.txt').write_text('\n'.join(lines) + '\n')

    # ends of the same session
    natural = wm.K_ENTER + len(wm.run_slices(config, op, logic['slice'])) * wm.slice_length(config)
    rows = [('source', 0, MBIST_SOURCES.index(source)), ('slices', 0, len(wm.run_slices(config, op, logic['slice']))),
            ('natural', 0, natural)]
    ends = [aim for aim in MBIST_AIMS if aim in aims and aim != 'complete']
    if source == 'watchdog':
        ends = ['element', 'complete']
    for index, aim in enumerate(ends):
        x0 = aims[aim]
        # a wake abort is taken one edge after the first QACTIVE sample, which the test places at at
        at = x0 if source == 'reset' else x0 - 3 if source == 'wake_abort' else x0 - 2
        if source == 'watchdog':
            at = x0 + 1
        rows += [('aim', index, MBIST_AIMS.index(aim)), ('at', index, at)]
        if source in ('abort', 'wake_abort'):
            rows += end_rows(index, mbist, config, op, logic['slice'], model_faults, initial, at)
    rows.append(('aims', 0, len(ends)))
    (outdir / 'random_mbist.txt').write_text(''.join(f'{key} {index:x} {value:x}\n' for key, index, value in rows))
    (outdir / 'plusargs.txt').write_text(f'+case={outdir}\n')


def main(argv):
    parser = argparse.ArgumentParser()
    kinds = parser.add_mutually_exclusive_group()
    kinds.add_argument('--ate', action='store_true')
    kinds.add_argument('--los', action='store_true')
    kinds.add_argument('--phase', action='store_true')
    kinds.add_argument('--tp', action='store_true')
    kinds.add_argument('--mbist', action='store_true')
    parser.add_argument('--out', required=True)
    parser.add_argument('seeds', type=int, nargs='+')
    args = parser.parse_args(argv[1:])

    # One netlist simulator for every seed of the call. The defect model looks its flops up in the
    # netlist at every capture call, which below 150 shifts is once per pattern, so that is cached too.
    wtn_sim4.fast_cut = functools.lru_cache(maxsize=None)(wtn_sim4.fast_cut)
    wtn_diag_model.defect_cells = functools.lru_cache(maxsize=None)(wtn_diag_model.defect_cells)
    failed = 0
    for seed in args.seeds:
        family = ('ate' if args.ate else 'los' if args.los else 'phase' if args.phase else 'tp' if args.tp
                  else 'mbist' if args.mbist else 'lbist')
        name = f'random_{family}_{seed}'
        try:
            if args.ate:
                generate_ate(seed, Path(args.out) / name)
            elif args.mbist:
                generate_mbist(seed, Path(args.out) / name)
            else:
                generate(seed, Path(args.out) / name, args.los, args.phase, args.tp)
        except (wm.XError, wm.ModelError, gen_ate_case.AteCaseError, ValueError) as error:
            print(f'gen_random_case: {name}: {error}', file=sys.stderr)
            failed += 1
    return int(failed > 0)


if __name__ == '__main__':
    sys.exit(main(sys.argv))
