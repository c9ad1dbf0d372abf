#!/usr/bin/env python3
# ============================================================================
# layout_sta.py : chip timing with the layouts of laid-out units
# ============================================================================
# Usage: syn/layout_sta.py --build tv --synth $BUILD_ROOT/synth/tv \
#            --layout frc_output=PNR/results/asap7/frc_tv_frc_output/base ...

import argparse
import os
import re
import subprocess
import sys

import report

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TOP = 'frc_top'


def library_files(build, corner):
    flow_home = os.environ.get('FLOW_HOME', '')
    if not os.path.isfile(os.path.join(flow_home, 'Makefile')):
        raise SystemExit('layout_sta.py: FLOW_HOME does not point at OpenROAD-flow-scripts')
    result = subprocess.run(['make', '-s', '-f', os.path.join(flow_home, 'Makefile'),
                             f'DESIGN_CONFIG={ROOT}/syn/config.mk', f'print-{corner}_LIB_FILES'],
                            env=dict(os.environ, FRC_BUILD=build), capture_output=True,
                            text=True, check=True)
    return result.stdout.split(':', 1)[1].split()


def layout_folders(entries):
    layouts = {}
    for entry in entries:
        module, _, folder = entry.partition('=')
        folder = os.path.abspath(folder)
        for name in ('6_final.v', '6_final.spef'):
            if not os.path.isfile(os.path.join(folder, name)):
                raise SystemExit(f'layout_sta.py: {module} has no {name} in {folder}')
        layouts[module] = folder
    return layouts


# ----------------------------------------------------------------------------
# Timing run
# ----------------------------------------------------------------------------
def run_sta(args, layouts, log_path):
    netlist = os.path.join(args.synth, 'stitched', f'{TOP}.v')
    if not os.path.isfile(netlist):
        raise SystemExit(f'layout_sta.py: no stitched netlist {netlist}')
    env = dict(os.environ,
               FRC_BUILD=args.build,
               FRC_TOP=TOP,
               FRC_NETLIST=netlist,
               FRC_SDC=os.path.join(ROOT, 'syn', 'frc.sdc'),
               FRC_WC_LIBS=' '.join(library_files(args.build, 'WC')),
               FRC_BC_LIBS=' '.join(library_files(args.build, 'BC')),
               FRC_BLACK_BOXES='0',
               FRC_LAYOUTS=' '.join(f'{module}={folder}'
                                    for module, folder in sorted(layouts.items())))

    # The chip with its layouts needs about 16 GB, so it waits for the chip run
    # of synth.sh and takes the same lock.
    lock = os.path.join(os.path.dirname(args.synth), 'chip.lock')
    time_path = log_path + '.time'
    command = ['flock', lock, '/usr/bin/time', '-f', 'elapsed=%e peak_kb=%M', '-o', time_path,
               'sta', '-no_init', '-no_splash', '-exit', os.path.join(ROOT, 'syn', 'sta.tcl')]
    with open(log_path, 'w') as log:
        status = subprocess.run(command, env=env, stdout=log, stderr=subprocess.STDOUT).returncode
    with open(time_path) as handle:
        match = re.search(r'elapsed=([0-9.]+) peak_kb=(\d+)', handle.read())
    figures = (float(match.group(1)) / 60, int(match.group(2)) / 1024 / 1024) if match else None
    return status, figures


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--build', required=True)
    parser.add_argument('--synth', required=True, help='synthesis folder of the build')
    parser.add_argument('--layout', nargs='+', required=True, help='MODULE=RESULTS_FOLDER')
    args = parser.parse_args()
    args.synth = os.path.abspath(args.synth)

    layouts = layout_folders(args.layout)
    os.makedirs(os.path.join(args.synth, 'sta'), exist_ok=True)
    log_path = os.path.join(args.synth, 'sta', f'{TOP}.layouts.log')
    status, figures = run_sta(args, layouts, log_path)

    problems = []
    if status != 0:
        problems.append(f'timing run exit {status}, log in {log_path}')
    log = report.read_sta(log_path, set())
    problems.extend(log['errors'])
    if log['ports'] is None:
        problems.append('no port delay check in the timing log')
    elif log['ports'][2]:
        problems.append(f'{log["ports"][2]} ports without both delays')

    print(f'== {args.build}: chip with the layouts of {", ".join(sorted(layouts))}')
    for module, instance, roots in log['layouts']:
        print(f'{instance:<28} {module:<20} {layouts[module]}  ({roots} clock tree roots)')
    missing = set(layouts) - {module for module, _, _ in log['layouts']}
    problems.extend(f'{module}: layout not placed in the chip' for module in sorted(missing))
    if figures:
        print(f'timing run {figures[0]:.1f} minutes, {figures[1]:.1f} GB peak')

    print(f'== {args.build}: worst slack per clock (ps) and failing endpoints, data pins only')
    print(f'{"module":<16} {"clock":<8} {"check":<5} {"corner":<2} {"slack":>9} '
          f'{"failing":>8}  path')
    for row in report.timing_rows('frc_top (chip)', log, problems):
        print(row)

    print(f'== {args.build}: worst hold per clock (ps) at BC from the input ports, to the '
          f'output ports, between units and into and out of each laid-out unit')
    print(f'{"module":<16} {"clock":<8} {"edge":<7} {"slack":>9} {"failing":>8}  path')
    edges = ['inputs', 'outputs', 'units']
    for _, instance, _ in log['layouts']:
        edges += [f'into:{instance}', f'from:{instance}']
    for row in report.edge_rows('frc_top (chip)', log, edges, problems):
        print(row)

    print(f'{log["library_warnings"]} library warnings left out')
    for problem in problems:
        print('ERROR ' + problem)
    return 1 if problems else 0


if __name__ == '__main__':
    sys.exit(main())
