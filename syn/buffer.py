#!/usr/bin/env python3
"""Buffer trees on the high-fanout nets of a mapped netlist."""

# abc leaves flop outputs unbuffered, and some drive thousands of pins. A placer would
# build buffer trees there, so this script builds them without wires, which keeps the
# pre-placement timing meaningful. OpenROAD's repair_design does the same but did not
# finish within 15 minutes on a 230,000-cell netlist.

import argparse
import re

CELL_START = re.compile(r"^  (\S+) (\S+) \($")
PIN = re.compile(r"^    \.(\w+)\((.*)\),?$")
ASSIGN = re.compile(r"^  assign (.*) = (.*);$")
CONSTANT = re.compile(r"^\d+'[bh][01xz]+$")


def read_output_pins(paths):
    outputs = {}
    for path in paths:
        cell = None
        pin = None
        with open(path) as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    outputs.setdefault(cell, set())
                    continue
                match = re.match(r"\s*pin\s*\(\s*\"?([\w]+)\"?\s*\)", line)
                if match:
                    pin = match.group(1)
                    continue
                if cell and pin and re.match(r"\s*direction\s*:\s*output", line):
                    outputs[cell].add(pin)
    return outputs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("buffered")
    parser.add_argument("--liberty", action="append", required=True)
    parser.add_argument("--skip", action="append", default=[])
    parser.add_argument("--max-fanout", type=int, default=16)
    parser.add_argument("--buffer", default="BUFx4_ASAP7_75t_R")
    args = parser.parse_args()

    outputs = read_output_pins(args.liberty)

    # Split the netlist into declarations, cells and the rest
    head = []
    tail = []
    cells = []
    with open(args.netlist) as handle:
        lines = handle.read().split("\n")
    index = 0
    while index < len(lines):
        line = lines[index]
        match = CELL_START.match(line)
        if match and match.group(1) in outputs:
            pins = []
            index += 1
            while lines[index] != "  );":
                pin = PIN.match(lines[index])
                if not pin:
                    raise SystemExit(f"buffer: unparsed pin line: {lines[index]}")
                pins.append([pin.group(1), pin.group(2)])
                index += 1
            cells.append((match.group(1), match.group(2), pins))
        elif cells:
            tail.append(line)
        else:
            head.append(line)
        index += 1

    # Collect the loads of every net
    loads = {}
    fixed = {}
    spelled = {}
    for cell_type, _, pins in cells:
        for slot in pins:
            net = slot[1].strip()
            if slot[0] in outputs[cell_type] or CONSTANT.match(net):
                continue
            loads.setdefault(net, []).append(slot)
            spelled[net] = slot[1]
    for line in tail:
        match = ASSIGN.match(line)
        if match:
            net = match.group(2).strip()
            fixed[net] = fixed.get(net, 0) + 1

    # Split each heavy net into groups, level by level, until the root is light
    wires = []
    buffers = []
    skipped = set(args.skip)
    for net, slots in loads.items():
        if net in skipped or net.split("[")[0].strip() in skipped:
            continue
        while len(slots) + fixed.get(net, 0) > args.max_fanout:
            parents = []
            for start in range(0, len(slots), args.max_fanout):
                name = f"_fanout_{len(wires)}_"
                wires.append(name)
                for slot in slots[start:start + args.max_fanout]:
                    slot[1] = name
                parent = ["A", spelled[net]]
                buffers.append((args.buffer, f"{name}cell", [parent, ["Y", name]]))
                parents.append(parent)
            slots = parents

    # Write the netlist back with the trees
    with open(args.buffered, "w") as handle:
        handle.write("\n".join(head) + "\n")
        for name in wires:
            handle.write(f"  wire {name};\n")
        for cell_type, name, pins in cells + buffers:
            handle.write(f"  {cell_type} {name} (\n")
            handle.write(",\n".join(f"    .{pin}({net})" for pin, net in pins))
            handle.write("\n  );\n")
        handle.write("\n".join(tail))
    print(f"buffer: {len(buffers)} buffers on nets above {args.max_fanout} loads")


if __name__ == "__main__":
    main()
