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
PIN_RE = re.compile(r'^\s*(?:pin|bus)\s*\(\s*"?([A-Za-z0-9_]+)"?\s*\)')
DIRECTION_RE = re.compile(r'^\s*direction\s*:\s*"?output"?')


def read_liberty(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        name = None
        pin = None
        with opener(path, 'rt') as handle:
            for line in handle:
                match = CELL_RE.match(line)
                if match:
                    name = match.group(1)
                    cells[name] = {'area': None, 'seq': False, 'outputs': set()}
                    pin = None
                    continue
                if name is None:
                    continue
                match = PIN_RE.match(line)
                if match:
                    pin = match.group(1)
                    continue
                match = AREA_RE.match(line)
                if match and cells[name]['area'] is None:
                    cells[name]['area'] = float(match.group(1))
                elif SEQ_RE.match(line):
                    cells[name]['seq'] = True
                elif pin is not None and DIRECTION_RE.match(line):
                    cells[name]['outputs'].add(pin)
    return cells


# ----------------------------------------------------------------------------
# Netlist instances
# ----------------------------------------------------------------------------
INST_RE = re.compile(r'^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(')
CONN_RE = re.compile(r'\.([A-Za-z0-9_]+)\s*\(')
NET_RE = re.compile(r'(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)(\s*\[[0-9:]+\])?')
ASSIGN_RE = re.compile(r'^\s*assign\s+(.*?)\s*=\s*(.*?);')
KEYWORDS = {'module', 'input', 'output', 'inout', 'wire', 'reg', 'assign', 'endmodule', 'supply0',
            'supply1'}


def net_names(text):
    # Sized constants such as 1'b0 are dropped with their base letter.
    text = re.sub(r"[0-9]*'[bdhoBDHO][0-9a-fA-FxXzZ_]+", ' ', text)
    return [name.lstrip('\\') + (index or '').replace(' ', '')
            for name, index in NET_RE.findall(text)]


def split_pins(body):
    # Pin name and connected text of every .PIN(...) in an instance body
    pins = []
    for match in CONN_RE.finditer(body):
        depth = 1
        start = match.end()
        position = start
        while position < len(body) and depth:
            if body[position] == '(':
                depth += 1
            elif body[position] == ')':
                depth -= 1
            position += 1
        pins.append((match.group(1), body[start:position - 1]))
    return pins


def connections(cell_type, body, cells):
    # Output and input nets of one instance
    outputs = cells.get(cell_type, {}).get('outputs', set())
    driven = []
    driving = []
    for pin, text in split_pins(body):
        nets = [sys.intern(net) for net in net_names(text)]
        if pin in outputs:
            driven.extend(nets)
        else:
            driving.extend(nets)
    return driven, driving


def read_netlist(path, top, cells):
    instances = []
    assigns = []
    in_top = False
    current = None
    with open(path) as handle:
        for line in handle:
            stripped = line.strip()
            if current is not None:
                current[2].append(line)
                if stripped.endswith(');'):
                    instances.append((current[0], current[1],
                                      connections(current[0], ''.join(current[2]), cells)))
                    current = None
                continue
            if stripped.startswith('module '):
                in_top = stripped.split()[1].split('(')[0] == top
                continue
            if stripped.startswith('endmodule'):
                in_top = False
                continue
            if not in_top:
                continue
            match = ASSIGN_RE.match(line)
            if match:
                assigns.append((net_names(match.group(1)), net_names(match.group(2))))
                continue
            match = INST_RE.match(line)
            if match and match.group(1) not in KEYWORDS:
                current = (sys.intern(match.group(1)), match.group(2).lstrip('\\'),
                           [line[match.end():]])
                if stripped.endswith(');'):
                    instances.append((current[0], current[1],
                                      connections(current[0], ''.join(current[2]), cells)))
                    current = None
    return instances, assigns


# Flops and macros keep their hierarchical names, but the cells that abc
# creates carry none. Each such cell is counted in the unit of the first
# flop or macro found in its fan-out, by a walk back from every named cell.
# Logic that feeds only output ports stays in the (ports) row.
def unit_of(name):
    if re.fullmatch(r'_[0-9]+_', name) or name.startswith('$'):
        return None
    if '.' not in name:
        return '(top)'
    return name.split('.')[0]


def assign_units(instances, assigns, cells):
    driver = {}
    for index, (_, _, (driven, _)) in enumerate(instances):
        for net in driven:
            driver[net] = index
    alias = {}
    for left, right in assigns:
        for net_left, net_right in zip(left, right):
            alias[net_left] = net_right

    units = [unit_of(name) for _, name, _ in instances]
    for start in range(len(instances)):
        unit = units[start]
        if unit is None or instances[start][0] not in cells:
            continue
        if not (cells[instances[start][0]]['seq'] or is_macro(instances[start][0])):
            continue
        stack = list(instances[start][2][1])
        while stack:
            net = stack.pop()
            seen = set()
            while net in alias and net not in seen:
                seen.add(net)
                net = alias[net]
            index = driver.get(net)
            if index is None or units[index] is not None:
                continue
            units[index] = unit
            stack.extend(instances[index][2][1])
    return [unit if unit is not None else '(ports)' for unit in units]


def is_macro(cell_type):
    return cell_type.startswith('fakeram') or cell_type.startswith('fakeregfile')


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
PATH_RE = re.compile(r'^FRC_PATH corner=(WC|BC) check=(max|min) clock=(\S+) '
                     r'slack=(none|-?[0-9]+\.[0-9]+)(?: start=(\S+) end=(\S+))?$')
FAIL_RE = re.compile(r'^FRC_FAILING clock=(\S+) endpoints=(\d+)$')
WORST_RE = re.compile(r'^FRC_WORST (slack=-?[0-9.]+ start=\S+ end=\S+)$')
PORTS_RE = re.compile(r'^FRC_PORTS inputs=(\d+) outputs=(\d+) missing=(\d+)$')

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
    ports = None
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
                if (slack == 'none') != (start is None):
                    errors.append('unparsed line: ' + line)
                    continue
                paths[(corner, check, clock)] = (slack, start, end)
            elif line.startswith('FRC_FAILING'):
                match = FAIL_RE.match(line)
                if not match:
                    errors.append('unparsed line: ' + line)
                    continue
                failing[match.group(1)] = int(match.group(2))
            elif line.startswith('FRC_WORST'):
                match = WORST_RE.match(line)
                if not match:
                    errors.append('unparsed line: ' + line)
                    continue
                worst.append(match.group(1))
            elif line.startswith('FRC_PORTS'):
                match = PORTS_RE.match(line)
                if not match:
                    errors.append('unparsed line: ' + line)
                    continue
                ports = tuple(int(group) for group in match.groups())
            elif line.startswith('FRC_PORT_MISSING'):
                errors.append('port without both delays on one clock: ' + line.split(None, 1)[-1])
            elif line == 'FRC_STA_DONE':
                done = True
            elif line.startswith('FRC_'):
                errors.append('unparsed line: ' + line)
            elif re.match(r'^\s*(\[ERROR|Error)', line):
                errors.append(line)
            elif re.match(r'^\s*(\[WARNING|Warning)', line):
                match = re.match(r'^\s*Warning (\d+):', line)
                if match and match.group(1) in LIBRARY_WARNINGS:
                    library_warnings += 1
                else:
                    warnings.append(line)
    return paths, failing, errors, warnings, library_warnings, worst, ports, done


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
    instances, assigns = read_netlist(args.netlist, args.top, cells)
    if not instances:
        problems.append('no instance found in ' + args.netlist)
    units = assign_units(instances, assigns, cells)

    per_unit = collections.defaultdict(lambda: {'cells': 0, 'flops': 0, 'area': 0.0})
    macros = collections.defaultdict(collections.Counter)
    macro_wrappers = collections.defaultdict(set)
    unknown = collections.Counter()
    for (cell_type, name, _), unit in zip(instances, units):
        info = cells.get(cell_type)
        if info is None or info['area'] is None:
            unknown[cell_type] += 1
            continue
        per_unit[unit]['cells'] += 1
        per_unit[unit]['area'] += info['area']
        if info['seq']:
            per_unit[unit]['flops'] += 1
        if is_macro(cell_type):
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
        count = sum(macros[unit].values()) if unit in macros else 0
        total_macros += count
        print(f'{unit:<16} {figures["cells"]:>9} {figures["flops"]:>8} {figures["area"]:>12.1f} {count:>7}')
        for key in total:
            total[key] += figures[key]
    print(f'{"total":<16} {total["cells"]:>9} {total["flops"]:>8} {total["area"]:>12.1f} {total_macros:>7}')
    if total['cells'] != len(instances) - sum(unknown.values()):
        problems.append('cells per unit do not add up to the instances of the netlist')

    print(f'== {args.build}: memory macros per unit')
    if not macros:
        print('none')
    for unit in sorted(macros):
        kinds = ', '.join(f'{count} x {kind}' for kind, count in sorted(macros[unit].items()))
        print(f'{unit:<16} {kinds} ({len(macro_wrappers[unit])} arrays)')

    paths, failing, errors, warnings, library_warnings, worst, ports, done = read_sta(args.sta_log)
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
                print(f'{clock:<9} {corner} {label:<5} slack {float(slack):>9.1f}  {start} -> {end}')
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
    if ports is None:
        problems.append('no port delay check in the timing log')
    else:
        print(f'== {args.build}: port delays')
        print(f'{ports[0]} inputs and {ports[1]} outputs, {ports[2]} without both delays')
    print(f'{library_warnings} library warnings left out')
    for warning in warnings:
        problems.append('timing run warning: ' + warning.strip())

    for problem in problems:
        print('ERROR ' + problem)
    return 1 if problems else 0


if __name__ == '__main__':
    sys.exit(main())
