#!/usr/bin/env python3
import argparse
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / 'dv' / 'model'))

import cut_kyupy as cut  # noqa: E402

BATCHES = (
    dict(pulses=(1, 2, 3, 4), mask=0b0000, stagger=False, iso=True, bypass=True),
    dict(pulses=(2, 1, 4, 3), mask=0b0100, stagger=True, iso=True, bypass=True),
    dict(pulses=(2, 2, 2, 2), mask=0b0000, stagger=False, iso=False, bypass=False),
    dict(pulses=(3, 4, 1, 2), mask=0b1001, stagger=True, iso=False, bypass=False),
    dict(pulses=(4, 4, 4, 4), mask=0b0000, stagger=True, iso=True, bypass=False),
    dict(pulses=(1, 1, 1, 1), mask=0b1110, stagger=False, iso=True, bypass=True),
)


def config_word(batch, fn_in, mem_data, probe, tp_en):
    word = 0
    for group, count in enumerate(batch['pulses']):
        word |= count << (3 * group)
    word |= batch['mask'] << 12
    word |= int(batch['stagger']) << 16
    word |= int(batch['iso']) << 17
    word |= int(batch['bypass']) << 18
    word |= fn_in << 19
    word |= mem_data << 39
    word |= probe << 43
    word |= tp_en << 64
    return word


def chain_words(bits):
    # bits [..., CHAINS] of 0/1 -> hex words with chain 0 in bit 0
    weights = 1 << np.arange(cut.CHAINS, dtype=object)
    return [format(int(np.dot(row.astype(object), weights)), '040x') for row in bits]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--sim', default=str(cut.CUT_BUILD / 'cut_check/obj/cut_check_tb'))
    parser.add_argument('--work', default=str(cut.CUT_BUILD / 'cut_check'))
    args = parser.parse_args()
    unknown = cut.unknown_cell_types()
    print(f'cut_check: netlist cell types {sorted(cut.netlist_cell_types())}')
    if unknown:
        print(f'cut_check: FAIL, kyupy has no model for {unknown}')
        return 1
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    batch_count = len(BATCHES)
    patterns = batch_count * cut.BATCH
    loads = rng.integers(0, 2, (patterns, cut.CHAINS, cut.CHAIN_LENGTH), dtype=np.uint8)
    sources = [dict(fn_in=int(rng.integers(0, 1 << cut.FN_IN_WIDTH)),
                    mem_data=int(rng.integers(0, 1 << cut.MEM_DATA_WIDTH)),
                    probe=int(rng.integers(0, 1 << cut.PROBE_WIDTH))) for _ in BATCHES]

    # control points off in the first batch, one random set per batch in the others, one per pattern in the last
    tp_en = np.zeros(patterns, dtype=np.int64)
    for index in range(1, batch_count):
        tp_en[index * cut.BATCH:(index + 1) * cut.BATCH] = rng.integers(0, 1 << cut.TP_COUNT)
    tp_en[-cut.BATCH:] = rng.integers(0, 1 << cut.TP_COUNT, cut.BATCH)

    # shift cycle t carries cell CHAIN_LENGTH-1-t of every chain
    stimulus = loads[:, :, ::-1].transpose(0, 2, 1).reshape(-1, cut.CHAINS)
    (work / 'stimulus.hex').write_text('\n'.join(chain_words(stimulus)) + '\n')
    words = [config_word(BATCHES[pattern // cut.BATCH], **sources[pattern // cut.BATCH], tp_en=int(tp_en[pattern]))
             for pattern in range(patterns)]
    (work / 'config.hex').write_text('\n'.join(format(word, '024x') for word in words) + '\n')

    unload_path = work / 'unload.hex'
    obs_path = work / 'obs.hex'
    start = time.time()
    run = subprocess.run([args.sim, f'+patterns={patterns}', f'+stimulus={work / "stimulus.hex"}',
                          f'+config={work / "config.hex"}', f'+unload={unload_path}', f'+obs={obs_path}'],
                         capture_output=True, text=True)
    print(run.stdout.strip())
    if run.returncode != 0 or 'Error' in run.stdout or 'Error' in run.stderr:
        print(run.stderr)
        print('cut_check: FAIL, simulator error')
        return 1
    print(f'cut_check: RTL run took {time.time() - start:.1f} s')

    lines = unload_path.read_text().split()
    if len(lines) != patterns * cut.CHAIN_LENGTH:
        print(f'cut_check: FAIL, {len(lines)} unload lines for {patterns} patterns')
        return 1
    values = np.array([[int(line, 16) >> chain & 1 for chain in range(cut.CHAINS)] for line in lines],
                      dtype=np.uint8)
    unloaded = values.reshape(patterns, cut.CHAIN_LENGTH, cut.CHAINS).transpose(0, 2, 1)[:, :, ::-1]
    obs_lines = obs_path.read_text().split()
    if len(obs_lines) != patterns:
        print(f'cut_check: FAIL, {len(obs_lines)} observation lines for {patterns} patterns')
        return 1
    observed = np.array([[int(line, 16) >> point & 1 for point in range(cut.TP_COUNT)] for line in obs_lines],
                        dtype=np.uint8)

    model = cut.CutSim()
    failures = 0
    for index, batch in enumerate(BATCHES):
        span = slice(index * cut.BATCH, (index + 1) * cut.BATCH)
        enables = tp_en[span] if index == batch_count - 1 else int(tp_en[span][0])
        expected, obs = model.capture(loads[span], **batch, **sources[index], tp_en=enables, observe=True)
        mismatches = np.argwhere(expected != unloaded[span])
        obs_mismatches = np.argwhere(obs != observed[span])
        changed = (expected != loads[span]).mean()
        print(f'batch {index}: {batch}, tp_en {"per pattern" if index == batch_count - 1 else hex(enables)}, '
              f'{changed:.3f} of cells changed by capture, {len(mismatches)} mismatching bits, '
              f'{len(obs_mismatches)} mismatching observation bits, {obs.mean():.3f} of them 1')
        for pattern, chain, cell in mismatches[:10]:
            print(f'  pattern {index * cut.BATCH + pattern} chain {chain} cell {cell}: '
                  f'rtl {unloaded[span][pattern, chain, cell]} kyupy {expected[pattern, chain, cell]}')
        for pattern, point in obs_mismatches[:10]:
            print(f'  pattern {index * cut.BATCH + pattern} dom_tp_obs[{point}]: '
                  f'rtl {observed[span][pattern, point]} kyupy {obs[pattern, point]}')
        failures += len(mismatches) + len(obs_mismatches)
    checked = patterns * (cut.SCAN_CELLS + cut.TP_COUNT)
    print(f'cut_check: {checked} unloaded and observed bits compared, {failures} mismatches')

    # the points sit beside the scan path, so one shift edge moves the chains whatever dom_tp_en holds
    scan = cut.ScanSim(patterns=16)
    state = rng.integers(0, 2, (16, cut.CHAINS, cut.CHAIN_LENGTH), dtype=np.uint8)
    scan_in = rng.integers(0, 2, (16, cut.CHAINS), dtype=np.uint8)
    shifted = np.concatenate([scan_in[:, :, None], state[:, :, :-1]], axis=2)
    for enables in (0, (1 << cut.TP_COUNT) - 1, rng.integers(0, 1 << cut.TP_COUNT, 16)):
        wrong = int((scan.shift(state, scan_in, probe=0, tp_en=enables) != shifted).sum())
        print(f'cut_check: scan netlist shift with tp_en {"per pattern" if np.ndim(enables) else hex(enables)}, '
              f'{wrong} cells differ from the chain data')
        failures += wrong
    print('cut_check: PASS' if failures == 0 else 'cut_check: FAIL')
    print(f'{int(failures == 0)} passed, {int(failures != 0)} failed')
    return 0 if failures == 0 else 1


if __name__ == '__main__':
    sys.exit(main())
