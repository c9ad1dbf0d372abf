#!/usr/bin/env python3
# ============================================================================
# report.py : synthesis figures and timing summary per build
# ============================================================================

import argparse
import gzip
import os
import re
import sys

# ----------------------------------------------------------------------------
# Liberty cells
# ----------------------------------------------------------------------------
CELL_RE = re.compile(r'^\s*cell\s*\(\s*"?([A-Za-z0-9_]+)"?\s*\)')
AREA_RE = re.compile(r'^\s*area\s*:\s*([0-9.eE+-]+)')
SEQ_RE = re.compile(r'^\s*(ff|latch)\s*\(')


def read_liberty(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        name = None
        with opener(path, 'rt') as handle:
            for line in handle:
                match = CELL_RE.match(line)
                if match:
                    name = match.group(1)
                    cells[name] = {'area': None, 'seq': False}
                    continue
                if name is None:
                    continue
                match = AREA_RE.match(line)
                if match and cells[name]['area'] is None:
                    cells[name]['area'] = float(match.group(1))
                elif SEQ_RE.match(line):
                    cells[name]['seq'] = True
    return cells


def is_macro(cell_type):
    return cell_type.startswith('fakeram') or cell_type.startswith('fakeregfile')


# ----------------------------------------------------------------------------
# Hierarchical netlist
# ----------------------------------------------------------------------------
MODULE_RE = re.compile(r'^module\s+(\\\S+|\w+)\s*\(.*?^endmodule\s*$', re.M | re.S)
INSTANCE_RE = re.compile(r'^\s+(\\\S+|[A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(', re.M)
KEYWORDS = {'input', 'output', 'inout', 'wire', 'reg', 'assign'}
FIELDS = ('cells', 'flops', 'std_area', 'macro_area', 'macros')


def read_netlist(path):
    modules = {}
    with open(path) as handle:
        text = handle.read()
    for match in MODULE_RE.finditer(text):
        body = match.group(0).split(';', 1)[1]
        modules[match.group(1).lstrip('\\')] = [
            (cell_type.lstrip('\\'), name.lstrip('\\'))
            for cell_type, name in INSTANCE_RE.findall(body) if cell_type not in KEYWORDS]
    return modules


def own_figures(instances, cells):
    figures = dict.fromkeys(FIELDS, 0)
    for cell_type, _ in instances:
        info = cells.get(cell_type)
        if info is None:
            continue
        if is_macro(cell_type):
            figures['macros'] += 1
            figures['macro_area'] += info['area'] or 0.0
        else:
            figures['cells'] += 1
            figures['std_area'] += info['area'] or 0.0
            figures['flops'] += info['seq']
    return figures


def total_figures(module, modules, cells, memo):
    if module not in memo:
        figures = own_figures(modules[module], cells)
        for cell_type, _ in modules[module]:
            if cell_type in modules:
                below = total_figures(cell_type, modules, cells, memo)
                for field in FIELDS:
                    figures[field] += below[field]
        memo[module] = figures
    return memo[module]


def figure_row(label, figures, extra=''):
    return (f'{label:<28} {figures["cells"]:>9} {figures["flops"]:>8} '
            f'{figures["std_area"]:>12.1f} {figures["macro_area"]:>12.1f} '
            f'{figures["macros"]:>6}{extra}')


# ----------------------------------------------------------------------------
# Timing log
# ----------------------------------------------------------------------------
PATH_RE = re.compile(r'^FRC_PATH corner=(WC|BC) check=(max|min) clock=(\S+) '
                     r'slack=(none|-?[0-9]+\.[0-9]+)(?: start=(\S+) end=(\S+))?$')
EDGE_RE = re.compile(r'^FRC_EDGE edge=(inputs|outputs|units|(?:into|from):\S+) clock=(\S+) '
                     r'slack=(?:none|(-?[0-9]+\.[0-9]+) failing=(\d+) start=(\S+) end=(\S+))$')
FAIL_RE = re.compile(r'^FRC_FAILING clock=(\S+) check=(max|min) endpoints=(\d+)$')
WORST_RE = re.compile(r'^FRC_WORST (slack=-?[0-9.]+ start=\S+ end=\S+)$')
PORTS_RE = re.compile(r'^FRC_PORTS inputs=(\d+) outputs=(\d+) missing=(\d+)$')
LAYOUT_RE = re.compile(r'^FRC_LAYOUT module=(\S+) instance=(\S+) roots=(\d+)$')
BLACK_BOX_RE = re.compile(r'^Warning 198: .* module (\S+) not found\. Creating black box')
UNCONSTRAINED_RE = re.compile(r'^Warning: There are (\d+) unconstrained endpoints\.$')

# Liberty warnings about the ASAP7 libraries themselves leave the timing of
# the netlist unaffected: timing groups on output pins, arcs missing from one
# corner, and the single-corner macro libraries read again for the second
# corner. Any other warning fails the report.
LIBRARY_WARNINGS = {'1111', '1140', '1212'}


def read_sta(path, skipped):
    log = {'paths': {}, 'edges': {}, 'failing': {}, 'errors': [], 'library_warnings': 0, 'worst': [],
           'ports': None, 'done': False, 'black_boxes': set(), 'allowed': False,
           'unconstrained': 0, 'layouts': []}
    if not os.path.exists(path):
        log['errors'].append('timing log missing: ' + path)
        return log
    with open(path, errors='replace') as handle:
        for line in handle:
            line = line.rstrip('\n')
            if line.startswith('FRC_PATH'):
                match = PATH_RE.match(line)
                if not match or (match.group(4) == 'none') != (match.group(5) is None):
                    log['errors'].append('unparsed line: ' + line)
                    continue
                corner, check, clock, slack, start, end = match.groups()
                log['paths'][(corner, check, clock)] = (slack, start, end)
            elif line.startswith('FRC_EDGE'):
                match = EDGE_RE.match(line)
                if not match:
                    log['errors'].append('unparsed line: ' + line)
                    continue
                edge, clock, slack, failing, start, end = match.groups()
                log['edges'][(edge, clock)] = None if slack is None else (slack, failing, start, end)
            elif line.startswith('FRC_FAILING'):
                match = FAIL_RE.match(line)
                if not match:
                    log['errors'].append('unparsed line: ' + line)
                    continue
                log['failing'][(match.group(1), match.group(2))] = int(match.group(3))
            elif line.startswith('FRC_WORST'):
                match = WORST_RE.match(line)
                if not match:
                    log['errors'].append('unparsed line: ' + line)
                    continue
                log['worst'].append(match.group(1))
            elif line.startswith('FRC_PORTS'):
                match = PORTS_RE.match(line)
                if not match:
                    log['errors'].append('unparsed line: ' + line)
                    continue
                log['ports'] = tuple(int(group) for group in match.groups())
            elif line.startswith('FRC_LAYOUT '):
                match = LAYOUT_RE.match(line)
                if not match:
                    log['errors'].append('unparsed line: ' + line)
                    continue
                log['layouts'].append(match.groups())
            elif line.startswith('FRC_PORT_MISSING'):
                log['errors'].append('port without both delays on one clock: ' +
                                     line.split(None, 1)[-1])
            elif line == 'FRC_BLACK_BOXES allowed':
                log['allowed'] = True
            elif line == 'FRC_STA_DONE':
                log['done'] = True
            elif line.startswith('FRC_'):
                log['errors'].append('unparsed line: ' + line)
            elif BLACK_BOX_RE.match(line) and BLACK_BOX_RE.match(line).group(1) in skipped:
                log['black_boxes'].add(BLACK_BOX_RE.match(line).group(1))
            elif log['allowed'] and UNCONSTRAINED_RE.match(line):
                # Outputs of a black box have no clock, so the endpoints they
                # feed are unconstrained. The build is only PARTIAL then.
                log['unconstrained'] = int(UNCONSTRAINED_RE.match(line).group(1))
            elif re.match(r'^\s*(\[ERROR|Error)', line):
                log['errors'].append(line.strip())
            elif re.match(r'^\s*(\[WARNING|Warning)', line):
                match = re.match(r'^\s*Warning (\d+):', line)
                if match and match.group(1) in LIBRARY_WARNINGS:
                    log['library_warnings'] += 1
                else:
                    log['errors'].append('timing run warning: ' + line.strip())
    if not log['done']:
        log['errors'].append('timing run did not finish')
    return log


def timing_rows(label, log, problems):
    clocks = list(dict.fromkeys(clock for (_, _, clock) in log['paths']))
    if not clocks:
        problems.append(f'{label}: no clock in the timing log')
    rows = []
    for clock in clocks:
        for corner, check, name in (('WC', 'max', 'setup'), ('BC', 'min', 'hold')):
            entry = log['paths'].get((corner, check, clock))
            failing = log['failing'].get((clock, check))
            if entry is None or failing is None:
                problems.append(f'{label}: no {name} figures for {clock}')
                continue
            slack, start, end = entry
            if slack == 'none':
                problems.append(f'{label}: no timed {name} path for {clock}')
                continue
            rows.append(f'{label:<16} {clock:<8} {name:<5} {corner} {float(slack):>9.1f} '
                        f'{failing:>8}  {start} -> {end}')
    return rows


def edge_rows(label, log, edges, problems):
    width = max(len(edge) for edge in ['outputs'] + list(edges))
    rows = []
    for clock in dict.fromkeys(clock for (_, _, clock) in log['paths']):
        for edge in edges:
            if (edge, clock) not in log['edges']:
                problems.append(f'{label}: no {edge} hold figure for {clock}')
                continue
            entry = log['edges'][(edge, clock)]
            if entry is None:
                rows.append(f'{label:<16} {clock:<8} {edge:<{width}} {"-":>9} {"-":>8}  '
                            f'no timed path')
                continue
            slack, failing, start, end = entry
            rows.append(f'{label:<16} {clock:<8} {edge:<{width}} {float(slack):>9.1f} '
                        f'{int(failing):>8}  {start} -> {end}')
    return rows


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def pairs(entries):
    return dict(entry.split('=', 1) for entry in entries)


def read_run(folder):
    state = 'missing'
    elapsed = peak = None
    if os.path.exists(os.path.join(folder, 'state')):
        with open(os.path.join(folder, 'state')) as handle:
            state = handle.read().strip()
    if os.path.exists(os.path.join(folder, 'time.txt')):
        with open(os.path.join(folder, 'time.txt')) as handle:
            match = re.search(r'elapsed=([0-9.]+) peak_kb=(\d+)', handle.read())
        if match:
            elapsed = float(match.group(1)) / 60
            peak = int(match.group(2)) / 1024 / 1024
    return state, elapsed, peak


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--build', required=True)
    parser.add_argument('--top', default='frc_top')
    parser.add_argument('--netlist', required=True, help='stitched netlist of the top')
    parser.add_argument('--libs', nargs='+', required=True)
    parser.add_argument('--modules', nargs='+', required=True, help='modules with a run')
    parser.add_argument('--skipped', nargs='*', default=[], help='modules left as black boxes')
    parser.add_argument('--sta', nargs='+', required=True, help='MODULE=LOG')
    parser.add_argument('--runs', nargs='+', required=True, help='MODULE=FOLDER')
    args = parser.parse_args()

    problems = []
    cells = read_liberty(args.libs)
    modules = read_netlist(args.netlist)
    skipped = set(args.skipped)
    sta_logs = pairs(args.sta)
    runs = pairs(args.runs)
    for module, instances in modules.items():
        for cell_type in sorted({cell_type for cell_type, _ in instances}):
            if cell_type in modules or cell_type in skipped:
                continue
            if cell_type not in cells or cells[cell_type]['area'] is None:
                problems.append(f'{module} holds {cell_type}, which is neither a module nor '
                                f'a library cell with an area')
    for module in args.modules:
        if module not in modules:
            problems.append(f'no netlist of {module}')
    if args.top not in modules:
        print(f'ERROR no module {args.top} in {args.netlist}')
        return 1

    # Modules
    print(f'== {args.build}: figures of each run, own cells only (um^2)')
    print(f'{"module":<28} {"cells":>9} {"flops":>8} {"std area":>12} {"macro area":>12} '
          f'{"macros":>6}  {"run":<7} {"minutes":>7} {"peak GB":>7}')
    for module in args.modules:
        if module not in modules:
            continue
        state, elapsed, peak = read_run(runs.get(module, ''))
        if state not in ('run', 'reused'):
            problems.append(f'{module}: run state {state}')
        timing = (f'  {state:<7} {elapsed:>7.1f} {peak:>7.1f}' if elapsed is not None
                  else f'  {state:<7} {"-":>7} {"-":>7}')
        print(figure_row(module, own_figures(modules[module], cells), timing))
    for module in sorted(skipped):
        print(f'{module:<28} {"black box, not synthesized":>51}')

    # Instances of the top
    memo = {}
    print(f'== {args.build}: figures per instance of {args.top}, everything below it (um^2)')
    print(f'{"instance":<28} {"cells":>9} {"flops":>8} {"std area":>12} {"macro area":>12} '
          f'{"macros":>6}  module')
    for cell_type, name in modules[args.top]:
        if cell_type in modules:
            print(figure_row(name, total_figures(cell_type, modules, cells, memo),
                             f'  {cell_type}'))
        elif cell_type in skipped:
            print(f'{name:<28} {"black box, left out of the totals":>58}  {cell_type}')
    print(figure_row(f'({args.top} own cells)', own_figures(modules[args.top], cells)))
    print(figure_row('total', total_figures(args.top, modules, cells, memo)))

    # Timing
    print(f'== {args.build}: worst slack per clock (ps) and failing endpoints, '
          f'data pins only, before placement')
    print(f'{"module":<16} {"clock":<8} {"check":<5} {"corner":<2} {"slack":>9} '
          f'{"failing":>8}  path')
    order = [args.top] + [module for module in args.modules
                          if module != args.top and module in sta_logs]
    logs = {}
    for module in order:
        if module not in sta_logs:
            problems.append(f'{module}: no timing log')
            continue
        logs[module] = read_sta(sta_logs[module], skipped)
        label = 'frc_top (chip)' if module == 'frc_top' else module
        for row in timing_rows(label, logs[module], problems):
            print(row)
        problems.extend(f'{module}: {error}' for error in logs[module]['errors'])
        if logs[module]['ports'] is None:
            problems.append(f'{module}: no port delay check in the timing log')
        elif logs[module]['ports'][2]:
            problems.append(f'{module}: {logs[module]["ports"][2]} ports without both delays')

    # Unit edges
    print(f'== {args.build}: worst hold per clock (ps) at BC from the input ports, to the '
          f'output ports and, in the chip, between units, before placement')
    print(f'{"module":<16} {"clock":<8} {"edge":<7} {"slack":>9} {"failing":>8}  path')
    for module, log in logs.items():
        chip = module == 'frc_top'
        edges = ('inputs', 'outputs', 'units') if chip else ('inputs', 'outputs')
        for row in edge_rows('frc_top (chip)' if chip else module, log, edges, problems):
            print(row)

    if args.top in logs:
        print(f'== {args.build}: worst clk_core endpoints of {args.top}, WC')
        if not logs[args.top]['worst']:
            problems.append('no worst-endpoint list')
        for line in logs[args.top]['worst']:
            print(line)

    inside = [module for module in args.modules if module not in order]
    if inside:
        print(f'== {args.build}: timed only inside their unit and the chip: '
              f'{", ".join(inside)}')

    black_boxes = set().union(*(log['black_boxes'] for log in logs.values()))
    if skipped:
        print(f'== {args.build}: PARTIAL, link_design made black boxes of '
              f'{", ".join(sorted(black_boxes)) or "nothing"}, so paths through them '
              f'are not timed')
        for module, log in logs.items():
            if log['unconstrained']:
                print(f'{module}: {log["unconstrained"]} endpoints unconstrained '
                      f'behind the black boxes')
    print(f'{sum(log["library_warnings"] for log in logs.values())} library warnings left out')

    for problem in problems:
        print('ERROR ' + problem)
    return 1 if problems else 0


if __name__ == '__main__':
    sys.exit(main())
