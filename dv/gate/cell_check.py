#!/usr/bin/env python3
# Cell models against the PDK models

import random
import re
import sys

PORT = re.compile(r'^\s*(input|output)\s+(\w+);')


def read_models(path):
    cells = {}
    name = None
    with open(path) as handle:
        for line in handle:
            if line.startswith('module '):
                name = line.split()[1]
                cells[name] = {'input': [], 'output': [], 'state': False}
            elif name and PORT.match(line):
                direction, pin = PORT.match(line).groups()
                cells[name][direction].append(pin)
            elif name and line.strip().startswith('reg '):
                cells[name]['state'] = True
    return cells


# Write a bench that drives each model and its PDK model with the same inputs
def bench(cells, seed):
    generator = random.Random(seed)
    lines = ['`timescale 1ns/1ps', 'module cell_check_tb;', '  integer errors = 0;', '  integer checks = 0;', '  integer unknown = 0;']
    for index, (name, cell) in enumerate(sorted(cells.items())):
        inputs, outputs = cell['input'], cell['output']
        width = max(len(inputs), 1)
        lines.append(f'  reg [{width - 1}:0] in_{index};')
        for side in ('pdk', 'model'):
            lines.append(f'  wire [{len(outputs) - 1}:0] {side}_{index};')
            pins = [f'.{pin}(in_{index}[{bit}])' for bit, pin in enumerate(inputs)]
            pins += [f'.{pin}({side}_{index}[{bit}])' for bit, pin in enumerate(outputs)]
            suffix = '' if side == 'pdk' else '_model'
            lines.append(f'  {name}{suffix} {side}_cell_{index} ({", ".join(pins)});')
    lines.append('  initial begin')
    for index, (name, cell) in enumerate(sorted(cells.items())):
        inputs = cell['input']
        if cell['state']:
            vectors = steps(inputs, generator)
        else:
            vectors = list(range(1 << len(inputs)))
        for vector in vectors:
            lines.append(f'    in_{index} = {max(len(inputs), 1)}\'d{vector}; #1;')
            lines.append(f'    checks = checks + 1;')
            lines.append(f'    if ($isunknown(pdk_{index})) unknown = unknown + 1;')
            lines.append(f'    if (pdk_{index} !== model_{index} && !$isunknown(pdk_{index})) begin')
            lines.append(f'      errors = errors + 1;')
            lines.append(f'      $display("cell_check: {name} inputs %b pdk %b model %b", in_{index}, '
                         f'pdk_{index}, model_{index});')
            lines.append('    end')
    lines.append('    $display("cell_check: %0d cells, %0d vectors, %0d with an unknown PDK output, '
                 f'%0d differences", {len(cells)}, checks, unknown, errors);')
    lines.append('    if (errors == 0) $display("cell_check: PASS");')
    lines.append('    $finish;')
    lines.append('  end')
    lines.append('endmodule')
    return '\n'.join(lines)


# Change one input at a time so that data never moves with a clock edge
def steps(inputs, generator):
    vector = 0
    vectors = [vector]
    for _ in range(400):
        bit = generator.randrange(len(inputs))
        vector ^= 1 << bit
        vectors.append(vector)
    return vectors


def main():
    if len(sys.argv) != 2:
        sys.exit('usage: cell_check.py MODELS.v > bench.v')
    cells = read_models(sys.argv[1])
    print(bench(cells, 'asap7_cell_check'))


if __name__ == '__main__':
    main()
