#!/usr/bin/env python3
# ============================================================================
# gate_reset.py : gate-level reset check of one unit in Icarus
# ============================================================================

import argparse
import os
import re
import subprocess
import sys

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
PERIODS = {'clk_i': 2500, 'clk_core_i': 2500, 'clk_out_i': 3367}
IN_PERIODS = {'tv': 6734, 'gaming': 3367}

# Payloads travel with a valid or a strobe and may hold X while it is low.
PAYLOADS = {
    'src_o', 'rd_rsp_o', 'wr_rsp_o', 'aw_o', 'w_o', 'ar_o', 'motion_o',
    'prdata_o', 'free_buf_o', 'desc_o', 'next_desc_o', 'inval_buf_o', 'out_o',
    'vid_data_o', 'wr_req_o', 'wr_data_o', 'frame_stamp_o', 'frame_length_o',
    'patch_o', 'pages_o', 'pages_buf_o',
}

PORT_RE = re.compile(r'^\s*(input|output)\s+(?:wire\s+)?(\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*([^;]+);', re.M)

RESET_CYCLES = 16
RUN_CYCLES = 64


def read_ports(netlist, unit):
    with open(netlist) as handle:
        text = handle.read()
    match = re.search(r'^module\s+' + re.escape(unit) + r'\b(.*?)^endmodule', text, re.M | re.S)
    if not match:
        sys.exit(f'gate_reset.py: module {unit} not found in {netlist}')
    ports = []
    for direction, _, msb, lsb, names in PORT_RE.findall(match.group(1)):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        for name in names.split(','):
            ports.append((direction, name.strip(), width))
    return ports


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------
def testbench(unit, ports, build):
    periods = dict(PERIODS, clk_in_i=IN_PERIODS[build])
    inputs = [p for p in ports if p[0] == 'input']
    outputs = [p for p in ports if p[0] == 'output']
    clocks = [p[1] for p in inputs if p[1] in periods]
    resets = [p[1] for p in inputs if re.match(r'rst\w*_ni$', p[1])]
    others = [p for p in inputs if p[1] not in clocks and p[1] not in resets]
    if not clocks:
        sys.exit(f'gate_reset.py: {unit} has no clock port')

    def decl(kind, width, name):
        return f'  {kind} [{width - 1}:0] {name};' if width > 1 else f'  {kind} {name};'

    lines = ['`timescale 1ps/1ps', 'module frc_gate_reset_tb;']
    lines += [decl('reg', 1, name) for name in clocks + resets]
    lines += [decl('reg', width, name) for _, name, width in others]
    lines += [decl('wire', width, name) for _, name, width in outputs]
    lines += ['  integer unknown;', '  integer cycle;', '']

    lines += [f'  {unit} u_dut (']
    lines += [f'      .{name}({name}),' for _, name, _ in ports]
    lines[-1] = lines[-1].rstrip(',')
    lines += ['  );', '']

    for name in clocks:
        half = periods[name] // 2
        lines += [f'  initial begin', f'    {name} = 1\'b0;',
                  f'    forever #{half} {name} = ~{name};', '  end', '']

    # The payloads' unknown bits are printed, the control outputs' are counted.
    lines += ['  task check_outputs;', '    begin']
    for _, name, _ in outputs:
        if name in PAYLOADS:
            lines += [f'      if ((^{name}) === 1\'bx) $display("payload %0d: {name} holds X", cycle);']
        else:
            lines += [f'      if ((^{name}) === 1\'bx) begin',
                      f'        $display("FAIL cycle %0d: {name} holds X", cycle);',
                      '        unknown = unknown + 1;', '      end']
    lines += ['    end', '  endtask', '']

    lines += ['  initial begin', '    unknown = 0;']
    lines += [f'    {name} = 1\'b0;' for name in resets]
    lines += [f'    {name} = \'0;' for _, name, _ in others]
    core = next((name for name in ('clk_core_i', 'clk_i') if name in clocks), clocks[0])
    lines += [f'    repeat ({RESET_CYCLES}) @(posedge {core});']
    lines += [f'    {name} = 1\'b1;' for name in resets]
    lines += [f'    for (cycle = 0; cycle < {RUN_CYCLES}; cycle = cycle + 1) begin',
              f'      @(negedge {core});', '      check_outputs;', '    end',
              '    if (unknown == 0) $display("PASS control outputs known");',
              '    else $display("FAIL %0d unknown control output samples", unknown);',
              '    $finish;', '  end', 'endmodule', '']
    return '\n'.join(lines)


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--unit', required=True)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--build', default='tv', choices=sorted(IN_PERIODS))
    parser.add_argument('--cells', required=True, help='folder of the stdcell models')
    parser.add_argument('--macros', required=True, help='macro blackbox file')
    parser.add_argument('--work', required=True)
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    ports = read_ports(args.netlist, args.unit)
    controls = [name for direction, name, _ in ports if direction == 'output' and name not in PAYLOADS]
    if not any(re.match(r'rst\w*_ni$', name) for _, name, _ in ports) and not controls:
        print(f'NONE {args.unit} has no reset and no control output, so there is nothing to check')
        return 2
    bench = os.path.join(args.work, 'gate_reset_tb.v')
    with open(bench, 'w') as handle:
        handle.write(testbench(args.unit, ports, args.build))

    models = sorted(os.path.join(args.cells, name) for name in os.listdir(args.cells)
                    if 'RVT' in name and name.endswith('.v'))
    models.append(os.path.join(args.cells, 'empty.v'))
    image = os.path.join(args.work, 'gate_reset.vvp')
    compile_cmd = ['iverilog', '-g2012', '-DFRC_ASAP7_MACROS', '-s', 'frc_gate_reset_tb',
                   '-o', image, bench, args.netlist, args.macros] + models
    result = subprocess.run(compile_cmd, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print(f'FAIL {args.unit} gate-level reset (netlist does not compile)')
        return 1
    result = subprocess.run(['vvp', '-n', image], capture_output=True, text=True, timeout=1800)
    output = result.stdout + result.stderr
    with open(os.path.join(args.work, 'gate_reset.log'), 'w') as handle:
        handle.write(output)
    print('\n'.join(output.splitlines()[-12:]))
    if result.returncode == 0 and 'PASS control outputs known' in output:
        print(f'PASS {args.unit} gate-level reset')
        return 0
    print(f'FAIL {args.unit} gate-level reset')
    return 1


if __name__ == '__main__':
    sys.exit(main())
