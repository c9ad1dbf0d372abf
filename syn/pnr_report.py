#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout figures of routed units
# ============================================================================

import argparse
import json
import os
import sys

FIELDS = ('unit', 'stage', 'setup_wc', 'setup_bc', 'hold_wc', 'hold_bc', 'drc', 'util', 'area', 'cells', 'macros', 'hold_bufs')
STAGES = ('1_synth', '2_floorplan', '3_place', '4_cts', '5_1_grt', '5_route', '6_final')
METRICS = {'3_place': ('3_5_place_dp', 'detailedplace'), '4_cts': ('4_1_cts', 'cts'),
           '5_1_grt': ('5_1_grt', 'globalroute'), '5_route': ('5_2_route', 'detailedroute')}


def read_json(path):
    if not os.path.isfile(path):
        return {}
    with open(path) as handle:
        return json.load(handle)


def read_corners(path):
    slacks = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 3:
                    slacks[(fields[0], fields[1])] = float(fields[2])
    return slacks


# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------
def unit_figures(work, build, unit):
    name = f'frc_{build}_{unit}'
    logs = os.path.join(work, 'logs', 'asap7', name, 'base')
    reports = os.path.join(work, 'reports', 'asap7', name, 'base')
    results = os.path.join(work, 'results', 'asap7', name, 'base')

    stage = 'none'
    for step in STAGES:
        if os.path.isfile(os.path.join(results, step + '.odb')):
            stage = step

    final = read_json(os.path.join(logs, '6_report.json'))
    route = read_json(os.path.join(logs, '5_2_route.json'))
    cts = read_json(os.path.join(logs, '4_1_cts.json'))
    grt = read_json(os.path.join(logs, '5_1_grt.json'))
    slacks = read_corners(os.path.join(reports, '6_corners.rpt'))

    hold_bufs = None
    for metrics, key in ((cts, 'cts__design__instance__count__hold_buffer'),
                         (grt, 'globalroute__design__instance__count__hold_buffer')):
        if key in metrics:
            hold_bufs = (hold_bufs or 0) + int(metrics[key])

    # A run that stopped early gives its last stage's size and the worst
    # slack over both corners.
    if stage in METRICS:
        log, prefix = METRICS[stage]
        metrics = read_json(os.path.join(logs, log + '.json'))
        final = {key.replace(prefix + '__', 'finish__'): value for key, value in metrics.items()}
        for check, keys in (('setup', (('WC', 'max'), ('BC', 'max'))),
                            ('hold', (('WC', 'min'), ('BC', 'min')))):
            value = final.get(f'finish__timing__{check}__ws')
            if value is not None:
                for key in keys:
                    slacks.setdefault(key, value)

    return {
        'unit': unit,
        'stage': stage,
        'setup_wc': slacks.get(('WC', 'max')),
        'setup_bc': slacks.get(('BC', 'max')),
        'hold_wc': slacks.get(('WC', 'min')),
        'hold_bc': slacks.get(('BC', 'min')),
        'drc': route.get('detailedroute__route__drc_errors'),
        'util': final.get('finish__design__instance__utilization'),
        'area': final.get('finish__design__instance__area'),
        'cells': final.get('finish__design__instance__count__stdcell'),
        'macros': final.get('finish__design__instance__count__macros'),
        'hold_bufs': hold_bufs,
    }


def verdict(figures):
    if figures['stage'] != '6_final':
        return f'stopped after {figures["stage"]}, slack over both corners'
    missing = [key for key in FIELDS if figures[key] is None]
    if missing:
        return 'no ' + ', '.join(missing) + ' in the reports'
    faults = []
    if min(figures['setup_wc'], figures['setup_bc']) < 0:
        faults.append('negative setup slack')
    if min(figures['hold_wc'], figures['hold_bc']) < 0:
        faults.append('negative hold slack')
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

    print(f'{"unit":<22} {"stage":<12} {"setup WC ps":>11} {"hold BC ps":>10} {"hold WC ps":>10} {"DRC":>5} '
          f'{"util":>6} {"area um2":>10} {"cells":>7} {"macros":>6} {"hold bufs":>9}  result')
    failed = 0
    for unit in args.units:
        figures = unit_figures(args.work, args.build, unit)
        fault = verdict(figures)
        failed += bool(fault)
        print(f'{unit:<22} {figures["stage"]:<12} {show(figures["setup_wc"], "+.1f"):>11} '
              f'{show(figures["hold_bc"], "+.1f"):>10} {show(figures["hold_wc"], "+.1f"):>10} '
              f'{show(figures["drc"], "d"):>5} '
              f'{show(figures["util"], ".3f"):>6} {show(figures["area"], ",.0f"):>10} '
              f'{show(figures["cells"], ",d"):>7} {show(figures["macros"], "d"):>6} '
              f'{show(figures["hold_bufs"], "d"):>9}  {"FAIL " + fault if fault else "PASS"}')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
