#!/usr/bin/env python3
import json
import re
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / 'dv' / 'model'))

import cut_netlist  # noqa: E402
import wtn_checks  # noqa: E402

NETLISTS = {'capture': cut_netlist.CAPTURE_NETLIST, 'scan': cut_netlist.SCAN_NETLIST}
PACKAGE = ROOT / 'dv' / 'cut' / 'cut_tp_pkg.sv'
SETS = ROOT / 'dv' / 'cut' / 'cut_tp_sets.json'
OBS_ASSIGN = re.compile(r'^  assign dom_tp_obs = \{ (.*) \};$', re.M)

checks = []
results = {}


def check(function):
    checks.append(function)
    return function


def text_of(kind):
    return NETLISTS[kind].read_text()


def checked(kind, text=None):
    if text is None:
        if kind not in results:
            results[kind] = cut_netlist.check_netlist(cut_netlist.Netlist.read(NETLISTS[kind]))
        return results[kind]
    with tempfile.TemporaryDirectory() as folder:
        copy = Path(folder) / f'cut_{kind}_edited.v'
        copy.write_text(text)
        return cut_netlist.check_netlist(cut_netlist.Netlist.read(copy))


def flop_pin(text, flop, pin):
    """Span of the connection of a flop pin in the netlist text."""
    start = text.index(f'\\{flop} ')
    start = text.index(f'.{pin}(', start) + len(pin) + 2
    return start, text.index('),\n', start) if pin != 'Q' else text.index(')\n', start)


def cell_of_group(result, group, position=75):
    """Flop name of a scan cell in the middle of the first chain of a group."""
    return result.flop_name(result.cells[group * cut_netlist.GROUP_CHAINS * cut_netlist.CHAIN_LENGTH + position])


@check
def rules_hold_on_both_netlists():
    for kind in NETLISTS:
        result = checked(kind)
        assert result.violations == [], (kind, result.violations[:5])
        assert len(result.observation_flops) == 32, (kind, len(result.observation_flops))
        for point, flops in enumerate(result.observation_flops):
            groups = {result.group_of(flop) for flop in flops}
            assert flops and groups == {point // cut_netlist.TP_PER_GROUP}, (kind, point, groups)
        print(f'  {kind} netlist: scan chains in their groups, every observation point reaches flops of its '
              f'own group only ({min(map(len, result.observation_flops))} to '
              f'{max(map(len, result.observation_flops))} flops each)')
    traced = checked('scan').chains
    assert traced is not None and all(len(chain) == cut_netlist.CHAIN_LENGTH for chain in traced)


@check
def package_is_the_recorded_choice():
    # the generated table against the points that the generator recorded beside the enable sets
    import cut_testability
    sets = json.loads(SETS.read_text())
    points = {}
    for key in ('control', 'observe'):
        points[key] = []
        for entry in sets[key]:
            unit, bit = cut_testability.flop_site(entry['flop'])
            points[key].append(dict(unit=unit, bit=bit, on_d=int(entry['site'] == 'd'), value=entry.get('value', 0)))
    assert [entry['point'] for entry in sets['control']] == list(range(32))
    assert [entry['point'] for entry in sets['observe']] == list(range(32))
    assert [entry['group'] for entry in sets['observe']] == [point // 8 for point in range(32)]
    assert PACKAGE.read_text() == cut_testability.package_text(points['control'], points['observe'])
    assert len(sets['tp_en']) == 32 and len(sets['obs_mask']) == 32
    print(f'  {PACKAGE.name} is the table of the {len(sets["control"])} control and {len(sets["observe"])} '
          f'observation points recorded in {SETS.name}')


@check
def netlists_carry_the_table():
    # every point of the table sits on its flop in both netlists, with dom_se = 0 in the scan netlist
    sets = json.loads(SETS.read_text())
    for kind in NETLISTS:
        result = checked(kind)
        netlist = result.netlist
        flops = {name: index for index, (name, _, _, _) in enumerate(netlist.flops)}
        values = netlist.literals({netlist.net(netlist.bit('dom_se')): 0}) if 'dom_se' in netlist.ports else {}
        drivers = {out: ins for _, ins, out in netlist.gates}
        obs_nets = netlist.port_nets('dom_tp_obs')
        en_nets = netlist.port_nets('dom_tp_en')
        for entry in sets['observe']:
            _, _, data, out = netlist.flops[flops[entry['flop']]]
            net = obs_nets[entry['point']]
            if entry['site'] == 'q':
                assert net == out, (kind, entry)
            else:
                assert net == data or (kind == 'scan' and net in drivers.get(data, ())), (kind, entry)
        for entry in sets['control']:
            flop = flops[entry['flop']]
            reached = result.capture_flops(en_nets[entry['point']], values)
            if entry['site'] == 'd':
                assert reached == {flop}, (kind, entry, sorted(reached)[:5])
            else:
                readers = result.capture_flops(netlist.flops[flop][3], values)
                assert reached and reached <= readers, (kind, entry, len(reached), len(readers))
        print(f'  {kind} netlist: every dom_tp_obs[k] is its flop\'s net and every dom_tp_en[k] reaches its '
              f'flop\'s data or readers only')


@check
def planted_point_reaching_another_group_fails():
    # deliberate test edits of netlist copies: a flop of the next group reads observation point k
    for kind, point in (('capture', 3), ('scan', 20)):
        text = text_of(kind)
        group = point // cut_netlist.TP_PER_GROUP
        other = (group + 1) % cut_netlist.GROUPS
        flop = cell_of_group(checked(kind), other)
        start, end = flop_pin(text, flop, 'D')
        edited = text[:start] + f'dom_tp_obs[{point}]' + text[end:]
        violations = checked(kind, edited).violations
        expected = f'dom_tp_obs[{point}] reaches group [{other}] ({flop} and 0 more flops), not only group {group}'
        assert expected in violations, (kind, violations[:5])
        print(f'  {kind}: {expected}')


@check
def planted_point_on_another_group_fails():
    # deliberate test edit: dom_tp_obs[k] driven from the data of a flop of another group, its old
    # driver and readers kept on a net of their own
    for kind, point in (('capture', 9), ('scan', 30)):
        text = text_of(kind)
        group = point // cut_netlist.TP_PER_GROUP
        other = (group + 2) % cut_netlist.GROUPS
        flop = cell_of_group(checked(kind), other)
        start, end = flop_pin(text, flop, 'D')
        source = text[start:end]
        edited = text.replace(f'dom_tp_obs[{point}]', 'planted_obs')
        match = OBS_ASSIGN.search(edited)
        if match:
            items = match.group(1).split(', ')
            assert len(items) == 32, len(items)
            items[31 - point] = 'planted_obs'
            edited = edited[:match.start(1)] + ', '.join(items) + edited[match.end(1):]
        declaration = '  wire [31:0] dom_tp_obs;\n'
        assert declaration in edited
        edited = edited.replace(declaration, declaration + '  wire planted_obs;\n', 1)
        edited = edited.replace('\nendmodule', f'\n  assign dom_tp_obs[{point}] = {source};\nendmodule', 1)
        assert edited.count('planted_obs') >= 2, kind
        violations = checked(kind, edited).violations
        assert any(line.startswith(f'dom_tp_obs[{point}] reaches') and f'group [{other}]' in line
                   for line in violations), (kind, violations[:5])
        assert not any(line.startswith('chain') for line in violations), violations[:5]
        print(f'  {kind}: dom_tp_obs[{point}] moved to the data of {flop} fails')


@check
def scan_path_is_not_capture_logic():
    # deliberate test edit of the scan netlist: a flop of another group takes observation point k
    # on its scan-path input only. The point check must pass (dom_se = 0 leaves that input out)
    # while the chain check fails.
    text = text_of('scan')
    result = checked('scan')
    point = 12
    other = (point // cut_netlist.TP_PER_GROUP + 1) % cut_netlist.GROUPS
    flop_index = result.cells[other * cut_netlist.GROUP_CHAINS * cut_netlist.CHAIN_LENGTH + 75]
    netlist = result.netlist
    data = netlist.flops[flop_index][2]
    gate = next(index for index, (kind, _, out) in enumerate(netlist.gates) if out == data)
    kind, ins, _ = netlist.gates[gate]
    assert kind == '$_MUX_', kind
    se = netlist.net(netlist.bit('dom_se'))
    scan_pin = 'B' if netlist.literals({se: 1}).get(ins[2]) == 1 else 'A'

    # the multiplexer is found in the text by its output net name on the flop's D pin
    start, end = flop_pin(text, result.flop_name(flop_index), 'D')
    name = text[start:end]
    cell = text.rfind('\\$_MUX_', 0, text.index(f'.Y({name})'))
    pin_start = text.index(f'.{scan_pin}(', cell) + 3
    pin_end = text.index('),\n', pin_start)
    edited = text[:pin_start] + f'dom_tp_obs[{point}]' + text[pin_end:]
    violations = checked('scan', edited).violations
    assert not any(line.startswith(f'dom_tp_obs[{point}]') for line in violations), violations[:5]
    assert any(line.startswith('chain') for line in violations), violations[:5]
    print(f'  scan: dom_tp_obs[{point}] on the scan input of {result.flop_name(flop_index)} passes the point '
          f'check and fails the chain check')


def main():
    return wtn_checks.run(checks, [])


if __name__ == '__main__':
    sys.exit(main())
