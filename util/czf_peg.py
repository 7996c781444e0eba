#!/usr/bin/env python3
# Default code generator

import argparse
import itertools
import random
import re
import sys
import tempfile
import time
from pathlib import Path

import numpy as np

Z = 256
MB = 8
NB = 40
KB = NB - MB
LANES = 8
LANE_COLUMNS = NB // LANES
LANE_DEPTHS = (2, 3)
LANE_SYSTEMATIC = LANE_COLUMNS - 1
PARITY_BLOCK = LANE_SYSTEMATIC
ENTRIES = 160
ITER_LIMIT = 8
OFFSET_DEFAULT = 1
OFFSET_MAX = 31
CYCLE_BUDGET = 30

# Pass two of a layer starts this many cycles after its final issue, because the last
# group still passes A, B1 and B2. A layer that reads a block written by the layer before
# therefore takes at least 4 cycles.
PASS_TWO_DELAY = 4

# Cycles a frame may add to the least length of a position
FRAME_SLACK = 1

MODEL_ITERATIONS = 16
TABLE_ROWS = 16
SEED_DEFAULT_CODE = 0x5EED_C2F0
ORDER_CANDIDATES = 12
LANE_DRAWS = 6
ASSEMBLY_DRAWS = 400
REPAIR_ROUNDS = 20
NEVER = -(10**9)

RTL_DEFAULT = "rtl/czf_default_code_pkg.sv"
MODEL_DEFAULT = "dv/model/czf_default_code.h"


class CodeError(Exception):
    pass


def log(message):
    print(message, flush=True)


# Core schedule model


def model_schedule(layers, iterations):
    """Run layers, given as column lists by processing position, through the core schedule."""
    pending = {}
    previous_cend = None
    previous_depth = 0
    start = 0
    starts = []
    records = []
    for iteration in range(iterations):
        for position, layer in enumerate(layers):
            remaining = [[c for c in layer if c % LANES == lane] for lane in range(LANES)]
            depth = max(len(entries) for entries in remaining)
            issued = [[] for _ in range(LANES)]
            cycle = start
            last = None
            held = 0
            while any(remaining):
                picks = {}
                for lane in range(LANES):
                    for index, column in enumerate(remaining[lane]):
                        if pending.get(column, NEVER) <= cycle:
                            picks[lane] = index
                            break
                final = all(
                    not remaining[lane] or (lane in picks and len(remaining[lane]) == 1)
                    for lane in range(LANES)
                )

                # Hold the last group until pass two of the previous layer is nearly done
                if final and previous_cend is not None and cycle + PASS_TWO_DELAY <= previous_cend:
                    held += 1
                    cycle += 1
                    continue

                for lane, index in picks.items():
                    issued[lane].append(remaining[lane].pop(index))
                if picks:
                    last = cycle
                cycle += 1

            cstart = last + PASS_TWO_DELAY
            for lane in range(LANES):
                for slot, column in enumerate(issued[lane]):
                    pending[column] = cstart + slot
            minimum = depth if previous_cend is None else max(depth, previous_depth)
            duration = last - start + 1
            starts.append(start)
            records.append(
                {
                    "iteration": iteration,
                    "position": position,
                    "start": start,
                    "last": last,
                    "duration": duration,
                    "stall": duration - minimum,
                    "held": held,
                    "issued": issued,
                }
            )
            previous_cend = cstart + depth - 1
            previous_depth = depth
            start = last + 1
    return starts, records


def measure_cycles(layers):
    starts, records = model_schedule(layers, MODEL_ITERATIONS + 1)
    firsts = [starts[i * MB] for i in range(MODEL_ITERATIONS + 1)]
    distances = [firsts[i + 1] - firsts[i] for i in range(MODEL_ITERATIONS)]
    steady_records = [r for r in records if r["iteration"] == 2]
    return distances[1], max(distances), distances, steady_records


def iteration_problem(cycles, largest, distances):
    """The core testbench takes the largest gap, so no gap may exceed the steady one."""
    if distances[2] != cycles:
        return f"iteration length not steady ({cycles} then {distances[2]})"
    if largest != cycles:
        return f"an early iteration takes {largest} cycles against {cycles} in steady state"
    if cycles > CYCLE_BUDGET:
        return f"{cycles} cycles per iteration exceeds the budget of {CYCLE_BUDGET}"
    return None


# Per-lane schedule search


def timeline(durations):
    starts, lasts = [], []
    cycle = -1
    for duration in durations:
        starts.append(cycle + 1)
        cycle += duration
        lasts.append(cycle)
    return starts, lasts, sum(durations)


def lane_issue(entries, start, last, pending):
    remaining = list(entries)
    order = []
    cycle = start
    while remaining:
        if cycle > last:
            return None
        for index, column in enumerate(remaining):
            if pending.get(column, NEVER) <= cycle:
                order.append(remaining.pop(index))
                break
        cycle += 1
    return order


def lane_search(depths, parity, targets, frame, rng=None):
    """Find one lane's column lists, one tuple per position, that fit the frame.

    Columns 0 to 3 are the lane's systematic blocks and 4 its parity block. parity is the set of
    positions that hold the parity block, or only its weight when any placement will do. A tuple
    is kept only if greedy issue leaves it in list order, so list order is issue and write order.
    """
    starts, lasts, period = frame
    if isinstance(parity, int):
        parity_weight, parity_positions = parity, None
    else:
        parity_weight, parity_positions = len(parity), set(parity)
    top = max(targets)
    top_count = targets.count(top)
    low = min(targets)
    lists = [None] * MB
    counts = [0] * LANE_COLUMNS
    failed = set()

    def wraps_cleanly():
        pending = {}
        for iteration in range(3):
            offset = iteration * period
            for position in range(MB):
                order = lane_issue(
                    lists[position], starts[position] + offset, lasts[position] + offset, pending
                )
                if order is None:
                    return False
                if iteration > 0 and tuple(order) != lists[position]:
                    return False
                for slot, column in enumerate(order):
                    pending[column] = lasts[position] + offset + PASS_TWO_DELAY + slot
        return True

    def parity_fits(position, combo):
        holds = PARITY_BLOCK in combo
        if parity_positions is not None:
            return holds == (position in parity_positions)
        placed = counts[PARITY_BLOCK] + holds
        return placed <= parity_weight and placed + MB - 1 - position >= parity_weight

    def descend(position, first_unused):
        if position == MB:
            return tuple(sorted(counts[:LANE_SYSTEMATIC])) == targets and wraps_cleanly()
        key = (
            position,
            lists[position - 2] if position >= 2 else None,
            lists[position - 1] if position >= 1 else None,
            lists[0] if position > 2 else None,
            lists[1] if position > 2 else None,
            tuple(counts),
            first_unused,
        )
        if key in failed:
            return False

        # Collect write times of the two layers before
        pending = {}
        for back in (2, 1):
            earlier = position - back
            if earlier >= 0:
                for slot, column in enumerate(lists[earlier]):
                    pending[column] = lasts[earlier] + PASS_TWO_DELAY + slot

        candidates = []
        for combo in itertools.permutations(range(LANE_COLUMNS), depths[position]):
            if not parity_fits(position, combo):
                continue

            # Name systematic blocks in order of first use to skip relabelled copies
            unused = first_unused
            canonical = True
            for column in combo:
                if column < PARITY_BLOCK and column >= unused:
                    if column != unused:
                        canonical = False
                        break
                    unused += 1
            if not canonical:
                continue

            if any(counts[c] >= top for c in combo if c < PARITY_BLOCK):
                continue
            order = lane_issue(combo, starts[position], lasts[position], pending)
            if order is None or tuple(order) != combo:
                continue
            candidates.append((combo, unused))
        if rng is not None:
            rng.shuffle(candidates)

        left = MB - 1 - position
        for combo, unused in candidates:
            for column in combo:
                counts[column] += 1
            full = sum(1 for c in range(LANE_SYSTEMATIC) if counts[c] == top)
            if full <= top_count and all(counts[c] + left >= low for c in range(LANE_SYSTEMATIC)):
                lists[position] = combo
                if descend(position + 1, unused):
                    return True
                lists[position] = None
            for column in combo:
                counts[column] -= 1
        failed.add(key)
        return False

    if descend(0, 0):
        return [tuple(entries) for entries in lists]
    return None


def lane_targets(lane):
    total = ENTRIES // LANES - parity_weight(lane)
    base, extra = divmod(total, LANE_SYSTEMATIC)
    return tuple(sorted((base,) * (LANE_SYSTEMATIC - extra) + (base + 1,) * extra))


def parity_weight(lane):
    return 3 if lane == 0 else 2


def depth_patterns():
    """Cyclic patterns of lane depths that hold every circulant with no slot to spare."""
    seen = set()
    patterns = []
    for depths in itertools.product(LANE_DEPTHS, repeat=MB):
        canonical = max(tuple(depths[i:] + depths[:i]) for i in range(MB))
        if canonical in seen:
            continue
        seen.add(canonical)
        if sum(canonical) * LANES == ENTRIES:
            patterns.append(canonical)
    return patterns


def frames():
    """Every depth pattern with every set of layer lengths within the budget, shortest first."""
    found = []
    for depths in depth_patterns():
        ranges = []
        for position in range(MB):
            before, depth = depths[position - 1], depths[position]
            least = max(before, depth)

            # Two full layers must share a block in every lane
            if before + depth > LANE_COLUMNS:
                least = max(least, PASS_TWO_DELAY)
            ranges.append(range(least, least + FRAME_SLACK + 1))
        for durations in itertools.product(*ranges):
            if sum(durations) <= CYCLE_BUDGET:
                found.append((sum(durations), depths, durations))
    found.sort()
    return found


class FrameSearch:
    def __init__(self, depths, durations):
        self.depths = depths
        self.frame = timeline(durations)
        self.cache = {}

    def lane_fits(self, lane, parity):
        key = (lane == 0, parity)
        if key not in self.cache:
            found = lane_search(self.depths, parity, lane_targets(lane), self.frame)
            self.cache[key] = found is not None
        return self.cache[key]

    def plausible(self):
        return self.lane_fits(1, parity_weight(1)) and self.lane_fits(0, parity_weight(0))

    def pair_table(self):
        return {pair: self.lane_fits(1, pair) for pair in itertools.combinations(range(MB), 2)}


def parity_positions(position_of, lane, split_row):
    if lane == 0:
        return tuple(sorted({position_of[0], position_of[split_row], position_of[MB - 1]}))
    return tuple(sorted((position_of[lane - 1], position_of[lane])))


def processing_orders(search, pairs):
    allowed = {pair for pair, fits in pairs.items() if fits}
    position_of = [None] * MB

    def place(row, used):
        if row == MB:
            if position_of == list(range(MB)):
                return
            for split_row in range(1, MB - 1):
                triple = parity_positions(position_of, 0, split_row)
                if len(triple) == 3 and search.lane_fits(0, triple):
                    yield list(position_of), split_row
            return
        for position in range(MB):
            if position in used:
                continue
            if row > 0 and tuple(sorted((position_of[row - 1], position))) not in allowed:
                continue
            position_of[row] = position
            yield from place(row + 1, used | {position})
            position_of[row] = None

    yield from place(0, frozenset())


# Base matrix assembly


def lane_block_columns(lane, fives_first):
    """Spread the weight-5 blocks over the addresses by rotating them with the lane."""
    systematic = [lane + LANES * address for address in range(KB // LANES)]
    rotation = (2 * lane) % len(systematic)
    systematic = systematic[rotation:] + systematic[:rotation]
    mapping = {}
    for abstract, column in zip(fives_first, systematic):
        mapping[abstract] = column
    mapping[PARITY_BLOCK] = KB + lane
    return mapping


def assemble(lists_by_lane):
    layers = []
    for position in range(MB):
        entries = []
        depth = max(len(lists_by_lane[lane][position]) for lane in range(LANES))
        for slot in range(depth):
            for lane in range(LANES):
                lane_list = lists_by_lane[lane][position]
                if slot < len(lane_list):
                    entries.append(lane_list[slot])
        layers.append(entries)
    return layers


def concrete_lists(lane, abstract_lists):
    counts = [0] * LANE_COLUMNS
    for entries in abstract_lists:
        for column in entries:
            counts[column] += 1
    fives_first = sorted(range(4), key=lambda c: (-counts[c], c))
    mapping = lane_block_columns(lane, fives_first)
    return [[mapping[c] for c in entries] for entries in abstract_lists]


def four_cycle_count(layers):
    rows = [set(layer) for layer in layers]
    total = 0
    for first, second in itertools.combinations(range(MB), 2):
        shared = len(rows[first] & rows[second])
        total += shared * (shared - 1) // 2
    return total


def build_candidate(search, position_of, split_row, rng):
    """Draw lane schedules and keep the combination with the fewest base 4-cycles."""
    options = []
    for lane in range(LANES):
        placement = parity_positions(position_of, lane, split_row)
        targets = lane_targets(lane)
        lane_options = []
        for _ in range(LANE_DRAWS):
            found = lane_search(search.depths, placement, targets, search.frame, rng)
            if found is not None:
                lane_options.append(concrete_lists(lane, found))
        if not lane_options:
            return None
        options.append(lane_options)

    best = None
    for _ in range(ASSEMBLY_DRAWS):
        lists_by_lane = [rng.choice(lane_options) for lane_options in options]
        layers = assemble(lists_by_lane)
        score = four_cycle_count(layers)
        if best is None or score < best[0]:
            best = (score, layers)
    return best


# Progressive edge growth of the shifts


def shift_costs(row, column, shift, row_columns):
    forbidden = np.zeros(Z, dtype=bool)
    closing = np.zeros(Z, dtype=np.int64)
    for other_row in range(MB):
        if other_row == row or (other_row, column) not in shift:
            continue
        base = shift[(other_row, column)]

        # Forbid shifts that close a 4-cycle
        for other_column in row_columns[row]:
            if other_column != column and (other_row, other_column) in shift:
                value = base - shift[(other_row, other_column)] + shift[(row, other_column)]
                forbidden[value % Z] = True

        # Count 6-cycles through row, column, other_row, middle, third_row and last
        for middle in row_columns[other_row]:
            if middle == column:
                continue
            step = base - shift[(other_row, middle)]
            for third_row in range(MB):
                if third_row in (row, other_row) or (third_row, middle) not in shift:
                    continue
                step_two = step + shift[(third_row, middle)]
                for last in row_columns[row]:
                    if last in (column, middle) or (third_row, last) not in shift:
                        continue
                    value = step_two - shift[(third_row, last)] + shift[(row, last)]
                    closing[value % Z] += 1
    return forbidden, closing


def pick_shift(row, column, shift, row_columns, rng):
    forbidden, closing = shift_costs(row, column, shift, row_columns)
    if forbidden.all():
        raise CodeError(f"no shift avoids a 4-cycle at row {row} column {column}")
    closing[forbidden] = np.iinfo(np.int64).max
    least = closing.min()
    choices = np.flatnonzero(closing == least)
    return int(choices[rng.randrange(len(choices))]), int(least)


def grow_shifts(layers, row_of_position, split_row, rng):
    support = {}
    for position, layer in enumerate(layers):
        row = row_of_position[position]
        for column in layer:
            support.setdefault(column, []).append(row)
    for column in support:
        support[column].sort()

    shift = {}
    row_columns = {row: [] for row in range(MB)}

    def place(row, column, value):
        shift[(row, column)] = value
        row_columns[row].append(column)

    # Fix the parity part
    parity_shift = rng.randrange(1, Z)
    place(0, KB, parity_shift)
    place(split_row, KB, 0)
    place(MB - 1, KB, parity_shift)
    for j in range(MB - 1):
        place(j, KB + 1 + j, 0)
        place(j + 1, KB + 1 + j, 0)

    # Grow the systematic edges
    greedy_six = 0
    systematic = sorted(range(KB), key=lambda c: (len(support[c]), c))
    for column in systematic:
        for row in support[column]:
            value, closed = pick_shift(row, column, shift, row_columns, rng)
            greedy_six += closed
            place(row, column, value)
    log(f"shifts: edge growth closed {greedy_six} base 6-cycles, parity shift a = {parity_shift}")

    # Re-pick the systematic shifts on any 6-cycle that still closes
    for repair in range(REPAIR_ROUNDS):
        cycles = zero_six_cycles(shift)
        if not cycles:
            break
        edges = sorted({edge for cycle in cycles for edge in cycle if edge[1] < KB})
        for row, column in edges:
            del shift[(row, column)]
            value, _ = pick_shift(row, column, shift, row_columns, rng)
            shift[(row, column)] = value
        log(f"shifts: repair round {repair + 1} re-picked {len(edges)} shifts "
            f"on {len(cycles)} closed 6-cycles")
    return shift, parity_shift


# Girth checks


def check_base_girth(shift):
    by_row = {}
    for (row, column), value in shift.items():
        by_row.setdefault(row, {})[column] = value
    for first, second in itertools.combinations(range(MB), 2):
        shared = sorted(set(by_row[first]) & set(by_row[second]))
        differences = [(by_row[first][c] - by_row[second][c]) % Z for c in shared]
        if len(set(differences)) != len(differences):
            raise CodeError(f"base shift condition fails for rows {first} and {second}")


def zero_six_cycles(shift):
    by_row = {}
    for (row, column), value in shift.items():
        by_row.setdefault(row, {})[column] = value
    cycles = set()
    for rows in itertools.combinations(range(MB), 3):
        a, b, c = rows
        ab = set(by_row[a]) & set(by_row[b])
        bc = set(by_row[b]) & set(by_row[c])
        ca = set(by_row[c]) & set(by_row[a])
        for x in ab:
            for y in bc:
                if y == x:
                    continue
                for w in ca:
                    if w in (x, y):
                        continue
                    total = (
                        by_row[a][x] - by_row[b][x] + by_row[b][y]
                        - by_row[c][y] + by_row[c][w] - by_row[a][w]
                    )
                    if total % Z == 0:
                        cycles.add(frozenset({(a, x), (b, x), (b, y), (c, y), (c, w), (a, w)}))
    return sorted(cycles, key=sorted)


def check_lifted_girth(shift):
    """Build the full parity-check matrix, prove that no two checks share two variables and
    count its 6-cycles as triangles of checks joined through three different variables."""
    checks = MB * Z
    variables = NB * Z
    matrix = np.zeros((checks, variables), dtype=np.uint8)
    offsets = np.arange(Z)
    for (row, column), value in shift.items():
        matrix[row * Z + offsets, column * Z + (offsets + value) % Z] = 1
    if int(matrix.sum()) != len(shift) * Z:
        raise CodeError("lifted matrix has overlapping circulants")

    # Pair up the checks of every variable
    firsts, seconds, links = [], [], []
    for column in range(NB):
        block = matrix[:, column * Z:(column + 1) * Z]
        variable_index, check_index = np.nonzero(block.T)
        weight = len(check_index) // Z
        if weight * Z != len(check_index) or not np.all(
            np.bincount(variable_index, minlength=Z) == weight
        ):
            raise CodeError(f"column block {column} is not regular in the lifted matrix")
        neighbours = check_index.reshape(Z, weight).astype(np.int64)
        for first, second in itertools.combinations(range(weight), 2):
            firsts.append(np.minimum(neighbours[:, first], neighbours[:, second]))
            seconds.append(np.maximum(neighbours[:, first], neighbours[:, second]))
            links.append(column * Z + offsets)
    firsts = np.concatenate(firsts)
    seconds = np.concatenate(seconds)
    links = np.concatenate(links)
    keys = firsts * checks + seconds
    _, counts = np.unique(keys, return_counts=True)
    repeated = int((counts > 1).sum())
    if repeated:
        raise CodeError(f"lifted graph has {repeated} check pairs sharing two variables")

    # Count check triangles whose three links are different variables
    adjacent = [dict() for _ in range(checks)]
    for first, second, link in zip(firsts.tolist(), seconds.tolist(), links.tolist()):
        adjacent[first][second] = link
        adjacent[second][first] = link
    six_cycles = 0
    for first, second, link in zip(firsts.tolist(), seconds.tolist(), links.tolist()):
        for third in adjacent[first].keys() & adjacent[second].keys():
            if third > second and len({link, adjacent[first][third], adjacent[second][third]}) == 3:
                six_cycles += 1
    return checks, variables, len(keys), six_cycles


# Table writers


def generation_note(offset):
    options = f"--out-rtl {RTL_DEFAULT} --out-model {MODEL_DEFAULT}"
    if offset != OFFSET_DEFAULT:
        options += f" --offset {offset}"
    return [
        "Generated by util/czf_peg.py (make code). Do not edit. It was run from the",
        "repository root as python3 util/czf_peg.py with",
        f"  {options}",
    ]


def value_lines(indent, values, width, per_line):
    lines = []
    for index in range(0, len(values), per_line):
        chunk = values[index:index + per_line]
        text = ", ".join(f"{width}'d{v}" if width else str(v) for v in chunk)
        last = index + per_line >= len(values)
        lines.append(indent + text + ("" if last else ","))
    return lines


def code_fields(code, offset):
    """Constants and tables of both outputs, in file order. A table entry holds its comment,
    name, values and RTL bit width."""
    sizes = [("Z", Z), ("MB", MB), ("NB", NB), ("ITER_LIMIT", ITER_LIMIT), ("OFFSET", offset)]
    timing = [("CYCLES_PER_ITER", code["cycles"]), ("ENTRIES", ENTRIES)]
    tables = [
        ("Processing position to base row", "ORDER", code["order_table"], 4),
        ("Row weight per base row", "WEIGHT", code["weight_table"], 6),
        ("Entries by base row, each row in issue order", "ROW", code["rows"], 4),
        (None, "COLUMN", code["columns"], 6),
        (None, "SHIFT", code["shifts"], 9),
    ]
    return sizes, timing, tables


TIMING_NOTE = "Modelled core cycles per iteration, layer hazards included"


def header_lines(offset):
    return ["// Default code tables", "//"] + [f"// {line}" for line in generation_note(offset)]


def rtl_text(code, offset):
    """Lay the package out exactly as verible-verilog-format would."""
    sizes, timing, tables = code_fields(code, offset)
    lines = header_lines(offset)
    lines += ["", "package czf_default_code_pkg;", ""]
    lines += [f"  localparam int unsigned DEFAULT_{name} = {value};" for name, value in sizes]
    lines += ["", f"  // {TIMING_NOTE}"]
    lines += [f"  localparam int unsigned DEFAULT_{name} = {value};" for name, value in timing]
    for comment, name, values, width in tables:
        lines.append("")
        if comment:
            lines.append(f"  // {comment}")
        lines.append(f"  localparam logic [{width - 1}:0] DEFAULT_{name}[{len(values)}] = '{{")
        lines += value_lines("      ", values, width, 1)
        lines.append("  };")
    lines += ["", "endpackage", ""]
    return "\n".join(lines)


def model_text(code, offset):
    sizes, timing, tables = code_fields(code, offset)
    lines = header_lines(offset)
    lines += [
        "",
        "#ifndef CZF_DEFAULT_CODE_H",
        "#define CZF_DEFAULT_CODE_H",
        "",
        "#include <array>",
        "#include <cstdint>",
        "",
        "namespace czf::default_code {",
        "",
    ]
    lines += [f"inline constexpr unsigned {name} = {value};" for name, value in sizes]
    lines += ["", f"// {TIMING_NOTE}"]
    lines += [f"inline constexpr unsigned {name} = {value};" for name, value in timing]
    for comment, name, values, width in tables:
        kind = "std::uint8_t" if width <= 8 else "std::uint16_t"
        lines.append("")
        if comment:
            lines.append(f"// {comment}")
        lines.append(f"inline constexpr std::array<{kind}, {len(values)}> {name} = {{")
        lines += value_lines("    ", values, 0, 16)
        lines.append("};")
    lines += ["", "}  // namespace czf::default_code", "", "#endif  // CZF_DEFAULT_CODE_H", ""]
    return "\n".join(lines)


# Code search


def hopeful_frames(candidates):
    """Test the frames from the longest down and return those that both lane kinds can fit.

    Lengthening a layer only gives pending writes more time, so a frame that no lane fits rules
    out, without a test, every frame that is no longer at any position. Greedy reordering can
    break this in rare cases, so a frame ruled out that way is skipped, not proved to fail.
    """
    hopeless = set()
    hopeful = []
    for period, depths, durations in sorted(candidates, reverse=True):
        longer = (
            (depths, durations[:p] + (durations[p] + 1,) + durations[p + 1:]) for p in range(MB)
        )
        if any(frame in hopeless for frame in longer):
            hopeless.add((depths, durations))
            continue
        search = FrameSearch(depths, durations)
        if search.plausible():
            hopeful.append((period, depths, durations, search))
        else:
            hopeless.add((depths, durations))
    hopeful.sort(key=lambda entry: entry[:3])
    return hopeful


def search_code():
    rng = random.Random(SEED_DEFAULT_CODE)
    candidates = frames()
    hopeful = hopeful_frames(candidates)
    log(f"search: {len(candidates)} frames of {candidates[0][0]} to {CYCLE_BUDGET} cycles, "
        f"{len(hopeful)} fit both lane kinds")
    for period, depths, durations, search in hopeful:
        pairs = search.pair_table()
        usable = sum(1 for fits in pairs.values() if fits)
        weights = "/".join(str(LANES * d) for d in depths)
        log(f"frame {' '.join(map(str, durations))} ({period} cycles) for weights {weights}: "
            f"parity lanes fit {usable} of 28 position pairs")
        if usable < MB - 1:
            continue

        best = None
        tried = 0
        for position_of, split_row in processing_orders(search, pairs):
            candidate = build_candidate(search, position_of, split_row, rng)
            tried += 1
            order = [position_of.index(p) for p in range(MB)]
            if candidate is None:
                log(f"  order {order} x={split_row}: no lane schedule drawn")
            else:
                score, layers = candidate
                cycles, largest, distances, _ = measure_cycles(layers)
                problem = iteration_problem(cycles, largest, distances)
                if problem:
                    log(f"  order {order} x={split_row}: {problem}")
                else:
                    log(f"  order {order} x={split_row}: {cycles} cycles, {score} base 4-cycles")
                    key = (cycles, score)
                    if best is None or key < best[0]:
                        best = (key, layers, position_of, split_row)
            if tried >= ORDER_CANDIDATES:
                break
        if best is None:
            log("  no processing order fits every lane")
            continue
        return best[1], best[2], best[3]
    raise CodeError(f"no code found within {CYCLE_BUDGET} cycles per iteration")


def check_tables(code):
    order = code["order_table"][:MB]
    if sorted(order) != list(range(MB)) or order == list(range(MB)):
        raise CodeError(f"processing order {order} is not a usable permutation")
    weights = code["weight_table"][:MB]
    if sum(weights) != ENTRIES or len(set(weights)) == 1 or max(weights) > LANES * 3:
        raise CodeError(f"row weights {weights} break the profile rules")

    entries = {}
    for row, column, value in zip(code["rows"], code["columns"], code["shifts"]):
        if not 0 <= value < Z or (row, column) in entries:
            raise CodeError(f"entry row {row} column {column} is out of range or repeated")
        entries[(row, column)] = value
    for row in range(MB):
        listed = [c for r, c in zip(code["rows"], code["columns"]) if r == row]
        if len(listed) != weights[row]:
            raise CodeError(f"row {row} lists {len(listed)} entries against weight {weights[row]}")
        if any(sum(1 for c in listed if c % LANES == lane) > 3 for lane in range(LANES)):
            raise CodeError(f"row {row} has more than three column blocks in one lane")
    if code["rows"] != sorted(code["rows"]):
        raise CodeError("entries are not grouped by base row")

    column_weights = [sum(1 for (_, c) in entries if c == column) for column in range(NB)]
    if not all(1 <= w <= 8 for w in column_weights):
        raise CodeError(f"column weights {column_weights} out of range")

    # Check the dual-diagonal parity part
    first = sorted((r, v) for (r, c), v in entries.items() if c == KB)
    rows_first = [r for r, _ in first]
    if len(first) != 3 or rows_first[0] != 0 or rows_first[2] != MB - 1:
        raise CodeError(f"parity column {KB} holds {first}")
    if not (first[0][1] == first[2][1] != 0 and first[1][1] == 0):
        raise CodeError(f"parity column {KB} shifts {first} are not a, 0, a")
    for j in range(MB - 1):
        held = sorted((r, v) for (r, c), v in entries.items() if c == KB + 1 + j)
        if held != [(j, 0), (j + 1, 0)]:
            raise CodeError(f"parity column {KB + 1 + j} holds {held}")
    return column_weights


def build_code():
    began = time.monotonic()
    layers, position_of, split_row = search_code()
    row_of_position = [position_of.index(p) for p in range(MB)]

    cycles, largest, distances, steady = measure_cycles(layers)
    log(f"cycle model: {cycles} cycles per iteration from iteration 2 to 3, "
        f"{distances[2]} from 3 to 4, {distances[0]} for the first, "
        f"largest of {MODEL_ITERATIONS} iterations {largest}")
    problem = iteration_problem(cycles, largest, distances)
    if problem:
        raise CodeError(problem)
    for record in steady:
        before = row_of_position[(record["position"] - 1) % MB]
        after = row_of_position[record["position"]]
        log(f"  row {before} -> row {after}: {record['duration']} issue cycles, "
            f"{record['stall']} stalled, {record['held']} held")

    rng = random.Random(SEED_DEFAULT_CODE + 1)
    shift, parity_shift = grow_shifts(layers, row_of_position, split_row, rng)
    check_base_girth(shift)
    log("girth: base shift condition holds for every pair of rows")
    base_six = len(zero_six_cycles(shift))
    checks, variables, pairs, lifted_six = check_lifted_girth(shift)
    log(f"girth: lifted {checks} x {variables} graph has {pairs} check pairs joined by a variable, "
        "none twice")
    log(f"girth: {lifted_six} lifted 6-cycles, {base_six} base 6-cycles with cancelling shifts")
    if lifted_six != base_six * Z:
        raise CodeError("lifted and base 6-cycle counts disagree")
    girth = 6 if lifted_six else 8
    log(f"girth: {girth}" if girth == 6 else "girth: at least 8")

    rows, columns, shifts = [], [], []
    for row in range(MB):
        for column in layers[position_of[row]]:
            rows.append(row)
            columns.append(column)
            shifts.append(shift[(row, column)])
    weights = [len(layers[position_of[row]]) for row in range(MB)]

    code = {
        "cycles": cycles,
        "order_table": row_of_position + [0] * (TABLE_ROWS - MB),
        "weight_table": weights + [0] * (TABLE_ROWS - MB),
        "rows": rows,
        "columns": columns,
        "shifts": shifts,
    }
    column_weights = check_tables(code)

    # Measure the flat tables again, as the core will read them
    table_layers = [
        [c for r, c in zip(rows, columns) if r == row_of_position[position]]
        for position in range(MB)
    ]
    if measure_cycles(table_layers)[:2] != (cycles, largest):
        raise CodeError("the written tables do not reproduce the modelled cycle count")

    log(f"tables: row weights by base row {weights}")
    log(f"tables: processing order {row_of_position}, x = {split_row}, a = {parity_shift}")
    log(f"tables: systematic column weights {column_weights[:KB]}")
    log(f"search and checks took {time.monotonic() - began:.1f} s")
    return code


def write_tables(code, rtl_path, model_path, offset):
    rtl_path.write_text(rtl_text(code, offset))
    model_path.write_text(model_text(code, offset))
    log(f"wrote {rtl_path} and {model_path}")


def recorded_offset(path):
    if not path.is_file():
        return None
    found = re.search(r"DEFAULT_OFFSET = (\d+);", path.read_text())
    return int(found.group(1)) if found else None


def main():
    parser = argparse.ArgumentParser(description="Build the Chuzhou-FEC default code tables.")
    parser.add_argument("--out-rtl", default=RTL_DEFAULT)
    parser.add_argument("--out-model", default=MODEL_DEFAULT)
    parser.add_argument("--offset", type=int, default=None,
                        help=f"min-sum offset (default {OFFSET_DEFAULT}, or the one in the "
                        "committed package with --check)")
    parser.add_argument("--check", action="store_true",
                        help="regenerate into a temporary folder and compare with the given files")
    args = parser.parse_args()

    # Take the offset recorded in the committed package when checking
    if args.offset is None and args.check:
        args.offset = recorded_offset(Path(args.out_rtl))
        if args.offset is None:
            log(f"FAIL: no DEFAULT_OFFSET found in {args.out_rtl}")
            return 1
        log(f"check: offset {args.offset} as recorded in {args.out_rtl}")
    elif args.offset is None:
        args.offset = OFFSET_DEFAULT
    if not 0 <= args.offset <= OFFSET_MAX:
        parser.error(f"--offset must be 0 to {OFFSET_MAX}")

    try:
        code = build_code()
    except CodeError as error:
        log(f"FAIL: {error}")
        print(f"czf_peg.py: {error}", file=sys.stderr)
        return 1

    if not args.check:
        write_tables(code, Path(args.out_rtl), Path(args.out_model), args.offset)
        return 0

    # Compare fresh tables with the committed ones
    status = 0
    with tempfile.TemporaryDirectory() as folder:
        fresh_rtl = Path(folder) / "rtl.sv"
        fresh_model = Path(folder) / "model.h"
        write_tables(code, fresh_rtl, fresh_model, args.offset)
        for committed, fresh in ((args.out_rtl, fresh_rtl), (args.out_model, fresh_model)):
            committed_path = Path(committed)
            if not committed_path.is_file():
                log(f"FAIL: {committed} is missing")
                status = 1
            elif committed_path.read_text() != fresh.read_text():
                log(f"FAIL: {committed} differs from the generator output")
                status = 1
            else:
                log(f"ok: {committed} matches")
    return status


if __name__ == "__main__":
    sys.exit(main())
