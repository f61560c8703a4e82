#!/usr/bin/env python3
# usage: python3 dv/model/gen_mbist_case.py <case.json> <outdir> [<case.json> <outdir> ...]
#
# A memory BIST case runs the memory test of the reference model over one logic session and
# writes outdir/mbist.txt, one "<key> <run> <fields>" per line, every number in hex:
#   run <r> <CMD> <CFG_SESSION> <CFG_CAPTURE> <CFG_SHIFT> <CFG_TP> <CFG_DIAG>
#   mbreg <r> <apb offset> <value>           CFG_MBIST, MBIST_MEM0-3, MBIST_MARCH, MBIST_ELEM0-7
#   initial <r> <memory> <word>              content of every word of the memory before the session
#   fault <r> <memory> <kind> <row> <bit> <victim row> <victim bit> <flag> <value>
#   refused|complete|content_free|pass|fail <r> <0|1>
#   status <r> <STATUS bits 26:20>           status0|status1|status2 <r> <MBIST_STATUS0-2>
#   fail_map <r> <FAIL_MAP, logic and memory> mbist_fail_map <r> <slices with a failing compare>
#   fault_det_by <r> <edge>                  edge by which the first failing compare sets fault_det, 0 without
#   first_edge <r> <edge>                    rising clk_sys edge of the first failing compare, 0 without
#   x0|predict <r> <edge>                    exit start and PREDICT at the end
#   slices_run <r> <count>                   first_slice|last_slice <r> <slice index>
#   edges|reads|writes <r> <memory> <count>  clock edges at which the memory samples its select set
#   sel <r> <memory> <half period> <we> <re> <addr> <wdata> <read word>
#   progress_<edge> <r> <MBIST_STATUS2>      as a read completing at that edge returns it, edges 0 to x0
#   complete_from|complete_by <r> <edge>     span in which COMPLETE may rise, 0 without COMPLETE
# Edges count clk_sys edges from edge 0 of the session, and half periods count rising edge e as 2e
# and the falling edge before it as 2e - 1. The sel lines list every clock edge of a memory with
# its select set, in time order, for a run with "trace". The read word flag marks wdata that the
# model leaves open (a read, or the tail after one); it is filled with the word that the read
# expects. The progress lines are written for a run with "progress".
#
# Fault kinds: 0 stuck-at, 1 transition (flag 1 rising), 2 inversion coupling, 3 idempotent
# coupling, 4 state coupling (flag = aggressor state), 5 address bit (bit, value), 6 stuck bit of
# the second read stage, 7 second read stage holding at capture pulses. Couplings give the aggressor
# as row and bit and flag 1 for a rising aggressor.
#
# "logic" is either the name of a model case of dv/tests/cases, which the test loads as it is, or
# the fields of one, which gen_case.py writes into outdir beside mbist.txt. Every run takes the
# session of the logic case, with "command", "slice", "slices", "phase", "stop_on_fail" and "diag"
# of its own. The signature of a slice index does not depend on the session around it, so a logic
# case of many slices serves one-slice runs and shorter KEYON runs. The memory fields ("enable", "stop_on_fail_mbist", "seg_words", "background", "program",
# "memories") come from "mbist" and can be overridden per run. "each" in a run maps fields to lists
# and expands to one run per combination.

import itertools
import json
import sys
from dataclasses import replace
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import gen_case  # noqa: E402
import wtn_mbist_model as mb  # noqa: E402
import wtn_model as wm  # noqa: E402

CASES = HERE.parent / 'tests' / 'cases'

# the domain's memories in the top-level testbench, memory 0 being the core under test's
# coefficient memory
MEMORIES = (
    mb.Descriptor(words=32, width=4, latency=1, group=0),
    mb.Descriptor(words=4096, width=32, latency=2, group=1),
    mb.Descriptor(words=48, width=16, latency=2, group=2),
    mb.Descriptor(words=100, width=9, latency=1, group=3),
)

PROGRAMS = {
    'march_c-': mb.MARCH_C_MINUS,
    'mats+': (mb.Element.of(mb.UP, 'w0'), mb.Element.of(mb.UP, 'r0', 'w1'), mb.Element.of(mb.DOWN, 'r1', 'w0')),
    'march_x': (mb.Element.of(mb.UP, 'w0'), mb.Element.of(mb.UP, 'r0', 'w1'), mb.Element.of(mb.DOWN, 'r1', 'w0'),
                mb.Element.of(mb.UP, 'r0')),
}

COUPLINGS = {'inversion': 2, 'idempotent': 3, 'state': 4}
MEMORY_FIELDS = ('enable', 'stop_on_fail_mbist', 'seg_words', 'background', 'program', 'memories')


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def parse_fault(spec):
    kind = spec['kind']
    memory = spec['memory']
    if kind == 'stuck':
        return mb.StuckAt(memory, spec['address'], spec['bit'], spec['value'])
    if kind == 'transition':
        return mb.Transition(memory, spec['address'], spec['bit'], bool(spec['rising']))
    if kind == 'coupling':
        return mb.Coupling(memory, tuple(spec['aggressor']), tuple(spec['victim']), spec['type'],
                           rising=bool(spec.get('rising', True)), value=spec.get('value', 1),
                           state=spec.get('state', 1))
    if kind == 'address':
        return mb.AddressBit(memory, spec['bit'], spec['value'])
    if kind == 'stage_stuck':
        return mb.ReadStageStuck(memory, spec['bit'], spec['value'])
    if kind == 'stage_hold':
        return mb.ReadStageHold(memory)
    raise ValueError(f'fault kind {kind}')


def fault_fields(fault):
    if isinstance(fault, mb.StuckAt):
        return (fault.memory, 0, fault.address, fault.bit, 0, 0, 0, fault.value)
    if isinstance(fault, mb.Transition):
        return (fault.memory, 1, fault.address, fault.bit, 0, 0, int(fault.rising), 0)
    if isinstance(fault, mb.Coupling):
        flag = fault.state if fault.kind == 'state' else int(fault.rising)
        return (fault.memory, COUPLINGS[fault.kind], *fault.aggressor, *fault.victim, flag, fault.value)
    if isinstance(fault, mb.AddressBit):
        return (fault.memory, 5, 0, fault.bit, 0, 0, 0, fault.value)
    if isinstance(fault, mb.ReadStageStuck):
        return (fault.memory, 6, 0, fault.bit, 0, 0, 0, fault.value)
    if isinstance(fault, mb.ReadStageHold):
        return (fault.memory, 7, 0, 0, 0, 0, 0, 0)
    raise ValueError(f'fault {fault}')


def program(spec):
    if isinstance(spec, str):
        return PROGRAMS[spec]
    return tuple(mb.Element.from_word(number(word)) for word in spec)


def mbist_config(fields):
    memories = [replace(descriptor) for descriptor in MEMORIES]
    for memory, overrides in fields.get('memories', {}).items():
        memories[int(memory)] = replace(memories[int(memory)], **overrides)
    mbist = mb.MbistConfig(enable=number(fields.get('enable', 0)), stop_on_fail=bool(fields.get('stop_on_fail_mbist')),
                           seg_words=number(fields.get('seg_words', 512)), memories=memories)
    return mbist.with_program(program(fields.get('program', 'march_c-')), fields.get('background', mb.SOLID))


def expand(runs):
    for run in runs:
        each = run.get('each', {})
        base = {key: value for key, value in run.items() if key != 'each'}
        keys = list(each)
        for values in itertools.product(*(each[key] for key in keys)):
            yield {**base, **dict(zip(keys, values))}


def logic_session(case, outdir):
    """Session of the logic case and the slice indices whose signature mismatches."""
    logic = case['logic']
    if isinstance(logic, str):
        path = CASES / f'{logic}.json'
        spec, config = gen_case.load_case(path)
        if any(key in spec for key in ('bad_golden', 'bad_interval', 'bad_record', 'defect')):
            raise ValueError(f'logic case {logic} plants failures; give its fields inline')
        return spec, config, set()
    path = outdir / 'logic.json'
    path.write_text(json.dumps(logic, indent=1) + '\n')
    errors = gen_case.generate(path, outdir)
    if errors:
        raise ValueError(f'logic session refused: {"; ".join(errors)}')
    spec, config = gen_case.load_case(path)
    mismatched = set()
    for line in (outdir / 'model.txt').read_text().split('\n'):
        fields = line.split()
        if len(fields) == 3 and fields[0] == 'match' and fields[2] == '0':
            mismatched.add(int(fields[1], 16))
    return spec, config, mismatched


def bus_lines(index, result):
    """sel lines of every clock edge with the select set, wdata of reads from the read's own word."""
    by_edge = {operation.edge: operation for item in result.items for operation in item.operations}
    lines = []
    last = {}
    for sample in result.bus:
        if not sample.sel:
            continue
        operation = by_edge.get(sample.op_edge) if not sample.held else None
        if operation is not None and operation.memory == sample.memory:
            last[sample.memory] = operation
        current = last[sample.memory]
        open_word = int(sample.wdata is None)
        wdata = current.data if open_word else sample.wdata
        if not open_word and wdata != current.data:
            raise ValueError(f'bus sample at {sample.time} holds 0x{wdata:x}, last write 0x{current.data:x}')
        lines.append(f'sel {index:x} {sample.memory:x} {sample.time:x} {sample.we:x} {sample.re:x} {sample.addr:x} '
                     f'{wdata:x} {open_word:x}')
    return lines


def run_lines(index, run, case, config, mismatched):
    op = gen_case.COMMANDS[run.get('command', case['logic_command'])]
    slice_index = run.get('slice', case['logic_slice'])
    session = replace(config, phase=run.get('phase', config.phase), slices=run.get('slices', config.slices),
                      stop_on_fail=bool(run.get('stop_on_fail', config.stop_on_fail)),
                      diag_enable=bool(run.get('diag', config.diag_enable)))
    fields = {**case.get('mbist', {}), **{key: run[key] for key in MEMORY_FIELDS if key in run}}
    mbist = mbist_config(fields)
    faults = [parse_fault(spec) for spec in run.get('faults', [])]
    initial = number(run.get('initial', 0))
    trace = bool(run.get('trace', True))

    words = session.register_words()
    lines = [f'run {index:x} {wm.command_word(op, slice_index):08x} {words["cfg_session"]:08x} '
             f'{words["cfg_capture"]:08x} {words["cfg_shift"]:08x} {words["cfg_tp"]:08x} {words["cfg_diag"]:08x}']
    for name, word in mbist.register_words().items():
        lines.append(f'mbreg {index:x} {mb.REGISTER_OFFSETS[name]:03x} {word:08x}')
    for memory in range(mb.MEMORIES):
        lines.append(f'initial {index:x} {memory:x} {initial & mbist.memories[memory].mask():x}')
    for fault in faults:
        lines.append(f'fault {index:x} ' + ' '.join(f'{value:x}' for value in fault_fields(fault)))

    errors = mb.config_errors(session, mbist, op)
    if op == wm.OP_RUN_SLICE or session.mode == wm.MODE_SLICE:
        if not 0 <= slice_index < wm.MAX_SLICES:
            errors.append(f'slice {slice_index}')
    lines.append(f'refused {index:x} {int(bool(errors))}')
    if errors:
        return lines, errors

    order = wm.run_slices(session, op, slice_index)
    logic_fail = [slice for slice in order if slice in mismatched]
    result = mb.run_session(mbist, session, op, slice_index, faults, initial, logic_fail=logic_fail, trace=trace)
    run_slices = result.slices_run
    fail_map = result.fail_map() | sum(1 << slice for slice in logic_fail if slice in run_slices)
    first = result.first_failure
    content_free = not faults or mb.content_independent(mbist, session, op, slice_index, faults)
    values = {
        'complete': int(result.complete),
        'content_free': int(content_free),
        'status': result.status_bits() >> 20,
        'status0': result.status0(),
        'status1': result.status1(),
        'status2': result.status2(),
        'fail_map': fail_map,
        'mbist_fail_map': result.fail_map(),
        'pass': int(result.passed(logic_fail)),
        'fail': int(fail_map != 0),
        'fault_det_by': 0 if first is None else first.deadline(),
        'first_edge': 0 if first is None else first.edge,
        'x0': result.x0,
        'predict': result.predict,
        'slices_run': len(run_slices),
        'first_slice': run_slices[0],
        'last_slice': run_slices[-1],
    }
    lines += [f'{key} {index:x} {value:x}' for key, value in values.items()]

    # clock edges per memory with the select set, from the model's own schedule
    for memory in mbist.enabled():
        samples = mb.select_samples(mbist, session, result, memory)
        issued = [operation for operation in result.issued if operation.memory == memory]
        lines.append(f'edges {index:x} {memory:x} {sum(bit for *_, bit in samples):x}')
        lines.append(f'reads {index:x} {memory:x} {sum(not operation.write for operation in issued):x}')
        lines.append(f'writes {index:x} {memory:x} {sum(operation.write for operation in issued):x}')
    if trace:
        lines += bus_lines(index, result)
    if run.get('progress'):
        lines += [f'progress_{edge:x} {index:x} {word:x}' for edge, word in mb.progress(session, result)]
        first, last = mb.complete_window(session, result) or (0, 0)
        lines += [f'complete_from {index:x} {first:x}', f'complete_by {index:x} {last:x}']
    return lines, []


def generate(case_path, outdir):
    case = json.loads(Path(case_path).read_text())
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    spec, config, mismatched = logic_session(case, outdir)
    case['logic_command'] = spec.get('command', 'RUN')
    case['logic_slice'] = spec.get('slice', 0)
    lines = []
    notes = []
    for index, run in enumerate(expand(case['runs'])):
        listed, errors = run_lines(index, run, case, config, mismatched)
        lines += listed
        if errors:
            notes.append(f'run {index} refused: {"; ".join(errors)}')
    lines.append(f'runs 0 {index + 1:x}')
    (outdir / 'mbist.txt').write_text('\n'.join(lines) + '\n')
    return notes


def generate_one(path, outdir):
    try:
        notes = generate(path, outdir)
    except (wm.XError, wm.ModelError, ValueError, KeyError) as error:
        print(f'gen_mbist_case: {path}: {error!r}', file=sys.stderr)
        return False
    for note in notes:
        print(f'gen_mbist_case: {path}: {note}')
    return True


def main(argv):
    pairs = argv[1:]
    if not pairs or len(pairs) % 2:
        print('usage: gen_mbist_case.py <case.json> <outdir> [<case.json> <outdir> ...]', file=sys.stderr)
        return 2

    import gen_batch
    gen_batch.share_simulators()
    failed = 0
    for path, outdir in zip(pairs[0::2], pairs[1::2]):
        if not gen_batch.run_case(generate_one, path, outdir, 'mbist.txt'):
            failed += 1
    return int(failed > 0)


if __name__ == '__main__':
    sys.exit(main(sys.argv))
