#!/usr/bin/env python3
# ASAP7 cell models from Liberty

import gzip
import re
import sys

GROUP = re.compile(r'^\s*(cell|pin|ff|latch|statetable)\s*\(([^)]*)\)')
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')


def open_liberty(path):
    return gzip.open(path, 'rt') if path.endswith('.gz') else open(path)


def read_cells(path):
    cells = {}
    cell = None
    stack = []
    with open_liberty(path) as handle:
        for line in handle:
            match = GROUP.match(line)
            if match and '{' in line:
                kind, name = match.group(1), match.group(2).strip().strip('"')
                stack.append(kind)
                if kind == 'cell':
                    cell = {'name': name, 'pins': {}, 'state': None}
                    cells[name] = cell
                elif kind == 'pin' and cell is not None:
                    cell['pins'][name] = {}
                    cell['pin'] = name
                elif kind in ('ff', 'latch', 'statetable') and cell is not None:
                    cell['state'] = {'kind': kind, 'vars': [v.strip().strip('"') for v in name.split(',')]}
                continue
            if '{' in line:
                stack.append('other')
                continue
            attribute = ATTRIBUTE.match(line)
            if attribute and stack and cell is not None:
                key, value = attribute.group(1), attribute.group(2).strip()
                if stack[-1] == 'pin' and key in ('direction', 'function'):
                    cell['pins'][cell['pin']][key] = value
                elif stack[-1] in ('ff', 'latch'):
                    cell['state'][key] = value
            if '}' in line and stack:
                stack.pop()
    return cells


# Liberty operators to Verilog
def expression(text):
    text = text.replace('!', '~').replace('*', '&').replace('+', '|')
    return re.sub(r"([A-Za-z_]\w*)'", r'~\1', text)


def model(cell):
    name = cell['name']
    pins = cell['pins']
    inputs = [pin for pin, info in pins.items() if info.get('direction') == 'input']
    outputs = [pin for pin, info in pins.items() if info.get('direction') == 'output']
    lines = [f'module {name} ({", ".join(outputs + inputs)});']
    lines += [f'  input {pin};' for pin in inputs]
    lines += [f'  output {pin};' for pin in outputs]
    state = cell['state']
    if state is not None:
        if state['kind'] == 'statetable':
            return None
        var, complement = state['vars']
        lines.append(f'  reg {var};')
        lines.append(f'  wire {complement} = ~{var};')
        clear = state.get('clear')
        preset = state.get('preset')
        both_value = {'L': "1'b0", 'H': "1'b1"}.get(state.get('clear_preset_var1', 'L'), "1'bx")
        if state['kind'] == 'ff':
            lines.append(f'  wire clock = {expression(state["clocked_on"])};')
            events = ['posedge clock']
            branches = []

            # Take each mix of the asynchronous inputs as its own event, so that the release of
            # one while the other is held still reaches the state
            if clear and preset:
                lines.append(f'  wire both = ({expression(clear)}) & ({expression(preset)});')
                lines.append(f'  wire clear = ({expression(clear)}) & ~({expression(preset)});')
                lines.append(f'  wire preset = ({expression(preset)}) & ~({expression(clear)});')
                events += ['posedge both', 'posedge clear', 'posedge preset']
                branches.append(f'if (both) {var} <= {both_value};')
            elif clear:
                lines.append(f'  wire clear = {expression(clear)};')
                events.append('posedge clear')
            elif preset:
                lines.append(f'  wire preset = {expression(preset)};')
                events.append('posedge preset')
            if clear:
                branches.append(f'if (clear) {var} <= 1\'b0;')
            if preset:
                branches.append(f'if (preset) {var} <= 1\'b1;')
            branches.append(f'{var} <= {expression(state["next_state"])};')
            lines.append(f'  always @({" or ".join(events)})')
            lines.append('    ' + '\n    else '.join(branches))
        else:
            lines.append(f'  wire enable = {expression(state["enable"])};')
            lines.append(f'  always @*')
            lines.append(f'    if (enable) {var} = {expression(state["data_in"])};')
    for pin in outputs:
        function = pins[pin].get('function')
        if function is None:
            return None
        lines.append(f'  assign {pin} = {expression(function)};')
    lines.append('endmodule')
    return '\n'.join(lines)


def main():
    if len(sys.argv) < 2:
        sys.exit('usage: cell_models.py LIBERTY... > models.v')
    print('// Behavioural ASAP7 cell models, written by dv/gate/cell_models.py from the Liberty functions')
    print('// of ' + ', '.join(path.rsplit('/', 1)[-1] for path in sys.argv[1:]))
    skipped = []
    for path in sys.argv[1:]:
        for cell in read_cells(path).values():
            text = model(cell)
            if text is None:
                skipped.append(cell['name'])
                continue
            print()
            print(text)
    print(f'cell_models: {len(skipped)} cells without a model: {" ".join(skipped)}', file=sys.stderr)


if __name__ == '__main__':
    main()
