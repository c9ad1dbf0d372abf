#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout figures of routed units
# ============================================================================

import argparse
import glob
import json
import math
import os
import re
import sys

STAGES = ('1_synth', '2_floorplan', '3_place', '4_cts', '5_1_grt', '5_route', '6_final')
STAGE_METRICS = {
    '3_place': ('3_5_place_dp', 'detailedplace'),
    '4_cts': ('4_1_cts', 'cts'),
    '5_1_grt': ('5_1_grt', 'globalroute'),
    '5_route': ('5_2_route', 'detailedroute'),
}
CORNERS = (('WC', 'max', 'setup', 'slow'), ('WC', 'min', 'hold', 'slow'),
           ('BC', 'max', 'setup', 'fast'), ('BC', 'min', 'hold', 'fast'))
ELAPSED = re.compile(r'Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB')


class ReportError(Exception):
    pass


def read_json(path, required):
    if not os.path.isfile(path):
        if required:
            raise ReportError(f'no {os.path.basename(path)}')
        return {}
    try:
        with open(path) as handle:
            return json.load(handle)
    except (OSError, ValueError):
        raise ReportError(f'{os.path.basename(path)} does not parse')


def read_corners(path):
    if not os.path.isfile(path):
        raise ReportError('no 6_corners.rpt')
    slacks = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            try:
                corner, check, slack = fields
                slacks[(corner, check)] = float(slack)
            except ValueError:
                raise ReportError(f'6_corners.rpt line {number} does not parse')
            if not math.isfinite(slacks[(corner, check)]):
                raise ReportError(f'6_corners.rpt line {number} has no finite slack')
    for corner, check, name, speed in CORNERS:
        if (corner, check) not in slacks:
            raise ReportError(f'no {name} slack at the {speed} corner in 6_corners.rpt')
    return [slacks[(corner, check)] for corner, check, _, _ in CORNERS]


def run_cost(logs):
    seconds = 0.0
    peak_kb = 0
    for path in glob.glob(os.path.join(logs, '*.log')):
        with open(path, errors='replace') as handle:
            for line in handle:
                match = ELAPSED.search(line)
                if match:
                    hours, minutes, secs, memory = match.groups()
                    seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                    peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------
def unit_figures(work, build, unit):
    name = f'frc_{build}_{unit}'
    logs = os.path.join(work, 'logs', 'asap7', name, 'base')
    reports = os.path.join(work, 'reports', 'asap7', name, 'base')
    results = os.path.join(work, 'results', 'asap7', name, 'base')

    stage = None
    for step in STAGES:
        if os.path.isfile(os.path.join(results, step + '.odb')):
            stage = step
    if stage is None:
        raise ReportError('no layout database')

    figures = {'stage': stage, 'drc': None}
    figures['seconds'], figures['peak_kb'] = run_cost(logs)

    # A finished run gives each corner's slack from corners.tcl. A run that
    # stopped early gives its last stage's figures, whose slack is the worst
    # over both corners and is shown under both.
    missing = []
    if stage == '6_final':
        metrics = read_json(os.path.join(logs, '6_report.json'), True)
        prefix = 'finish'
        figures['slacks'] = read_corners(os.path.join(reports, '6_corners.rpt'))
    elif stage in STAGE_METRICS:
        # Detailed routing writes no timing, so its slack is that of global
        # routing.
        reached = [step for step in STAGE_METRICS if STAGES.index(step) <= STAGES.index(stage)]
        for step in reversed(reached):
            log, prefix = STAGE_METRICS[step]
            metrics = read_json(os.path.join(logs, log + '.json'), True)
            setup = metrics.get(f'{prefix}__timing__setup__ws')
            hold = metrics.get(f'{prefix}__timing__hold__ws')
            if setup is not None:
                break
        missing += [name for name, slack in (('setup', setup), ('hold', hold)) if slack is None]
        figures['slacks'] = [setup if check == 'max' else hold for _, check, _, _ in CORNERS]
        log, prefix = STAGE_METRICS[stage]
        metrics = read_json(os.path.join(logs, log + '.json'), True)
    else:
        raise ReportError(f'stopped after {stage}, before placement')

    route = read_json(os.path.join(logs, '5_2_route.json'), stage == '6_final')
    figures['drc'] = route.get('detailedroute__route__drc_errors')
    figures['util'] = metrics.get(f'{prefix}__design__instance__utilization')
    figures['area'] = metrics.get(f'{prefix}__design__instance__area')
    figures['cells'] = metrics.get(f'{prefix}__design__instance__count__stdcell')

    missing += [key for key in ('util', 'area', 'cells') if figures[key] is None]
    if stage == '6_final' and figures['drc'] is None:
        missing.append('drc')
    if missing:
        raise ReportError('no ' + ', '.join(missing) + ' in the reports')
    return figures


def verdict(figures):
    if figures['stage'] != '6_final':
        return f'stopped after {figures["stage"]}'
    faults = []
    for (_, _, name, speed), slack in zip(CORNERS, figures['slacks']):
        if slack < 0:
            faults.append(f'{name} {slack:+.1f} ps at the {speed} corner')
    if figures['drc'] != 0:
        faults.append('router DRC violations')
    return ', '.join(faults)


def show(value, form):
    return '-' if value is None else format(value, form)


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--work', required=True)
    parser.add_argument('--build', default='tv')
    parser.add_argument('units', nargs='+')
    args = parser.parse_args()

    slack_heads = ' '.join(f'{name + " " + corner:>9}' for corner, _, name, _ in CORNERS)
    print(f'{"unit":<18} {"stage":<8} {slack_heads} {"DRC":>5} {"util":>6} '
          f'{"area um2":>9} {"cells":>7} {"run min":>7} {"peak GB":>7}  result')
    failed = 0
    for unit in args.units:
        try:
            figures = unit_figures(args.work, args.build, unit)
        except ReportError as error:
            failed += 1
            blanks = ' '.join(f'{"-":>9}' for _ in CORNERS)
            print(f'{unit:<18} {"-":<8} {blanks} {"-":>5} {"-":>6} {"-":>9} {"-":>7} {"-":>7} {"-":>7}  '
                  f'FAIL {error}')
            continue
        fault = verdict(figures)
        failed += bool(fault)
        slacks = ' '.join(f'{slack:>+9.1f}' for slack in figures['slacks'])
        print(f'{unit:<18} {figures["stage"]:<8} {slacks} '
              f'{show(figures["drc"], "d"):>5} {figures["util"]:>6.3f} {figures["area"]:>9,.0f} '
              f'{figures["cells"]:>7,d} {figures["seconds"] / 60:>7.0f} {figures["peak_kb"] / 1048576:>7.1f}  '
              f'{"FAIL " + fault if fault else "PASS"}')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
