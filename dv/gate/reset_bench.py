#!/usr/bin/env python3
# Reset bench for one unit netlist

import argparse
import re
import sys

PORT = re.compile(r'^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\w+)\s*;')


# Read the port declarations of the netlist's top module
def read_ports(path, unit):
    ports = []
    inside = False
    with open(path) as handle:
        for line in handle:
            if line.startswith('module '):
                inside = line.split()[1].split('(')[0] == unit
                continue
            if inside and line.startswith('endmodule'):
                break
            match = PORT.match(line) if inside else None
            if match:
                direction, high, low, name = match.groups()
                width = int(high) - int(low) + 1 if high is not None else 1
                ports.append((direction, name, width))
    if not ports:
        sys.exit(f'reset_bench: no ports of {unit} found in {path}')
    return ports


def bench(unit, ports, control, high):
    names = {name for _, name, _ in ports}
    for name in control + high + ['clk', 'rst_n']:
        if name not in names:
            sys.exit(f'reset_bench: {unit} has no port {name}')
    outputs = [(name, width) for direction, name, width in ports if direction == 'output']
    lines = ['// Reset bench of one unit netlist, written by dv/gate/reset_bench.py', '',
             '`timescale 1ns / 1ps', '', 'module gate_unit_reset_tb;', '',
             '  localparam integer ResetCycles = 8;', '  localparam integer IdleCycles = 1000;', '',
             '  reg clk = 1\'b0;', '  reg rst_n = 1\'b0;', '  reg checking = 1\'b0;',
             '  integer cycle = 0;', '  integer errors = 0;', '  integer data_unknown = 0;', '']
    for name, width in outputs:
        lines.append(f'  wire [{width - 1}:0] {name};')
    lines += ['', f'  {unit} dut (']
    connections = []
    for direction, name, width in ports:
        if name in ('clk', 'rst_n') or direction == 'output':
            connections.append(f'      .{name}({name})')
        else:
            value = '1' if name in high else '0'
            connections.append(f"      .{name}({{{width}{{1'b{value}}}}})")
    lines.append(',\n'.join(connections))
    lines += ['  );', '', '  always #1 clk = ~clk;', '', '  always @(posedge clk) cycle <= cycle + 1;', '']

    lines.append('  // Check the control outputs before every rising edge after the release')
    lines.append('  always @(negedge clk) begin')
    lines.append('    if (checking) begin')
    for name in control:
        lines.append(f'      if ($isunknown({name})) begin')
        lines.append('        errors = errors + 1;')
        lines.append(f'        if (errors <= 20) $display("gate: FAIL {unit}.{name} is %b %0d cycles after '
                     f'reset release", {name}, cycle);')
        lines.append('      end')
    lines += ['    end', '  end', '']

    data = [(name, width) for name, width in outputs if name not in control]
    lines.append('  initial begin')
    lines.append(f'    $display("gate: {unit} from an X start, rst_n low for %0d cycles", ResetCycles);')
    lines.append('    repeat (ResetCycles) @(posedge clk);')
    lines.append('    @(negedge clk);')
    lines.append('    rst_n = 1\'b1;')
    lines.append('    cycle = 0;')
    lines.append('    checking = 1\'b1;')
    lines.append(f'    $display("gate: reset released, checking {" ".join(control)} for %0d cycles", '
                 'IdleCycles);')
    lines.append('    repeat (IdleCycles) @(posedge clk);')
    lines.append('    @(negedge clk);')
    lines.append('    checking = 1\'b0;')
    for name, width in data:
        lines.append(f'    if ($isunknown({name})) begin')
        lines.append('      data_unknown = data_unknown + 1;')
        lines.append(f'      $display("gate: note {unit}.{name} (data, {width} bits) still has unknown bits");')
        lines.append('    end')
    lines.append(f'    $display("gate: {unit}, %0d control errors, %0d of {len(data)} data outputs with '
                 'unknown bits", errors, data_unknown);')
    lines.append(f'    if (errors == 0) $display("gate: {unit} reset check PASS");')
    lines.append(f'    else $display("gate: {unit} reset check FAIL");')
    lines += ['    $finish;', '  end', '', 'endmodule']
    return '\n'.join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('netlist')
    parser.add_argument('unit')
    parser.add_argument('--control', nargs='+', required=True)
    parser.add_argument('--high', nargs='*', default=[])
    args = parser.parse_args()
    ports = read_ports(args.netlist, args.unit)
    print(bench(args.unit, ports, args.control, args.high))


if __name__ == '__main__':
    main()
