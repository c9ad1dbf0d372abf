#!/usr/bin/env python3
# ============================================================================
# report.py : synthesis figures and timing summary per build
# ============================================================================

import argparse
import collections
import gzip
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


# ----------------------------------------------------------------------------
# Netlist instances
# ----------------------------------------------------------------------------
INST_RE = re.compile(r'^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(')
KEYWORDS = {'module', 'input', 'output', 'inout', 'wire', 'reg', 'assign', 'endmodule', 'supply0',
            'supply1'}


def read_netlist(path, top):
    instances = []
    in_top = False
    with open(path) as handle:
        for line in handle:
            stripped = line.strip()
            if stripped.startswith('module '):
                in_top = stripped.split()[1].split('(')[0] == top
                continue
            if stripped.startswith('endmodule'):
                in_top = False
                continue
            if not in_top:
                continue
            match = INST_RE.match(line)
            if match and match.group(1) not in KEYWORDS:
                instances.append((match.group(1), match.group(2).lstrip('\\')))
    return instances


# Cells that ABC creates carry no hierarchical name, so only flops and macros
# are placed in their unit. The rest is listed as unattributed logic.
def unit_of(name):
    if '.' not in name:
        return '(logic)'
    return name.split('.')[0]


def macro_path(name):
    # Path of the wrapper instance that holds the macro
    parts = name.split('.')
    for index, part in enumerate(parts):
        if part.startswith('gen_macros'):
            return '.'.join(parts[:index])
    return '.'.join(parts[:-1])


# ----------------------------------------------------------------------------
# Timing log
# ----------------------------------------------------------------------------
PATH_RE = re.compile(r'^FRC_PATH corner=(\S+) check=(\S+) clock=(\S+) slack=(\S+)(?: start=(\S+) end=(\S+))?$')
FAIL_RE = re.compile(r'^FRC_FAILING clock=(\S+) endpoints=(\d+)$')

# Liberty warnings about the ASAP7 libraries themselves leave the timing of
# the netlist unaffected: timing groups on output pins, arcs missing from one
# corner, and the single-corner macro libraries read again for the second
# corner. Any other warning fails the report.
LIBRARY_WARNINGS = {'1111', '1140', '1212'}


def read_sta(path):
    paths = {}
    failing = {}
    errors = []
    warnings = []
    library_warnings = 0
    worst = []
    done = False
    with open(path, errors='replace') as handle:
        for line in handle:
            line = line.rstrip('\n')
            if line.startswith('FRC_PATH'):
                match = PATH_RE.match(line)
                if not match:
                    errors.append('unparsed line: ' + line)
                    continue
                corner, check, clock, slack, start, end = match.groups()
                paths[(corner, check, clock)] = (slack, start, end)
            elif line.startswith('FRC_FAILING'):
                match = FAIL_RE.match(line)
                if not match:
                    errors.append('unparsed line: ' + line)
                    continue
                failing[match.group(1)] = int(match.group(2))
            elif line.startswith('FRC_WORST'):
                worst.append(line[len('FRC_WORST '):])
            elif line.startswith('FRC_STA_DONE'):
                done = True
            elif re.match(r'^\s*(\[ERROR|Error)', line):
                errors.append(line)
            elif re.match(r'^\s*(\[WARNING|Warning)', line):
                match = re.match(r'^\s*Warning (\d+):', line)
                if match and match.group(1) in LIBRARY_WARNINGS:
                    library_warnings += 1
                else:
                    warnings.append(line)
    return paths, failing, errors, warnings, library_warnings, worst, done


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--build', required=True)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--sta-log', required=True)
    parser.add_argument('--libs', nargs='+', required=True)
    parser.add_argument('--top', default='frc_top')
    parser.add_argument('--clocks', nargs='+', default=None,
                        help='clocks to report (default: every clock in the timing log)')
    args = parser.parse_args()

    problems = []
    cells = read_liberty(args.libs)
    instances = read_netlist(args.netlist, args.top)
    if not instances:
        problems.append('no instance found in ' + args.netlist)

    per_unit = collections.defaultdict(lambda: {'cells': 0, 'flops': 0, 'area': 0.0})
    macros = collections.defaultdict(collections.Counter)
    macro_wrappers = collections.defaultdict(set)
    unknown = collections.Counter()
    for cell_type, name in instances:
        unit = unit_of(name)
        info = cells.get(cell_type)
        if info is None or info['area'] is None:
            unknown[cell_type] += 1
            continue
        per_unit[unit]['cells'] += 1
        per_unit[unit]['area'] += info['area']
        if info['seq']:
            per_unit[unit]['flops'] += 1
        if cell_type.startswith('fakeram') or cell_type.startswith('fakeregfile'):
            macros[unit][cell_type] += 1
            macro_wrappers[unit].add(macro_path(name))
    for cell_type, count in sorted(unknown.items()):
        problems.append(f'cell type {cell_type} ({count} instances) has no area in the libraries')

    print(f'== {args.build}: cells, flops and area per unit (um^2)')
    print(f'{"unit":<16} {"cells":>9} {"flops":>8} {"area":>12} {"macros":>7}')
    total = {'cells': 0, 'flops': 0, 'area': 0.0}
    total_macros = 0
    for unit in sorted(per_unit):
        figures = per_unit[unit]
        count = sum(macros[unit].values())
        total_macros += count
        print(f'{unit:<16} {figures["cells"]:>9} {figures["flops"]:>8} {figures["area"]:>12.1f} {count:>7}')
        for key in total:
            total[key] += figures[key]
    print(f'{"total":<16} {total["cells"]:>9} {total["flops"]:>8} {total["area"]:>12.1f} {total_macros:>7}')

    print(f'== {args.build}: memory macros per unit')
    for unit in sorted(macros):
        kinds = ', '.join(f'{count} x {kind}' for kind, count in sorted(macros[unit].items()))
        print(f'{unit:<16} {kinds} ({len(macro_wrappers[unit])} arrays)')

    paths, failing, errors, warnings, library_warnings, worst, done = read_sta(args.sta_log)
    problems.extend(errors)
    if args.clocks is None:
        args.clocks = list(dict.fromkeys(clock for (_, _, clock) in paths))
        if not args.clocks:
            problems.append('no clock in the timing log')
    if not done:
        problems.append('timing run did not finish')
    print(f'== {args.build}: worst slack per clock (ps), data pins only, before placement')
    for corner in ('WC', 'BC'):
        for check in ('max', 'min'):
            for clock in args.clocks:
                entry = paths.get((corner, check, clock))
                label = 'setup' if check == 'max' else 'hold'
                if entry is None:
                    problems.append(f'no timing line for {clock} {corner} {label}')
                    continue
                slack, start, end = entry
                if slack == 'none':
                    problems.append(f'no timed path for {clock} {corner} {label}')
                    continue
                line = f'{clock:<9} {corner} {label:<5} slack {float(slack):>9.1f}'
                if check == 'max':
                    line += f'  {start} -> {end}'
                print(line)
    for clock in args.clocks:
        if clock not in failing:
            problems.append(f'no failing-endpoint count for {clock}')
        else:
            print(f'{clock:<9} WC setup failing endpoints {failing[clock]}')
    print(f'== {args.build}: worst clk_core endpoints, WC')
    if not worst:
        problems.append('no worst-endpoint list')
    for line in worst:
        print(line)
    print(f'{library_warnings} library warnings left out')
    for warning in warnings:
        problems.append('timing run warning: ' + warning.strip())

    for problem in problems:
        print('ERROR ' + problem)
    return 1 if problems else 0


if __name__ == '__main__':
    sys.exit(main())
