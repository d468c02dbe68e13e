#!/usr/bin/env python3
# QC-LDPC code generator

import argparse
import itertools
import math
import os
import random
import sys

ROWS = 15
COLS = 145
INFO_COLS = 130
Z = 128
MAX_COL_DEG = 4
EDGES = 551
ROW_DEG_LIMIT = 37
PARITY_SHIFT = 1
NO_ROW = 15

SEED = 1
ROW_SWAP_TRIES = 200000
SEARCH_STEPS = 250000
SEARCH_TABU = 20
SEARCH_TEMP_START = 1.0
SEARCH_TEMP_END = 0.05
CYCLE4_WEIGHT = 100

# Rows with 34 information circulants, all others take 35
SHORT_ROWS = (1, 4, 7, 10, 13)

# Even rows first, then odd rows. No two neighbours in this order share a
# parity column, and the row assignment keeps every information column off
# neighbouring layers, so consecutive layers of the soft decoder never share
# a column.
LAYER_ORDER = tuple(range(0, ROWS, 2)) + tuple(range(1, ROWS, 2))

ROW_W = 4
COL_W = 8
SHIFT_W = 7
WEIGHT_W = 3
DEG_W = 6
EDGE_W = 10
LAYER_W = 4

# Polynomial digit width of the cycle counter
DIGIT = 16

INCLUDE = os.path.join("rtl", "include", "tkn_code.vh")


def progress(text):
    print("gen_code: " + text, flush=True)


def parity_part():
    rows = {INFO_COLS: [0, 7, ROWS - 1]}
    shifts = {INFO_COLS: [PARITY_SHIFT, 0, PARITY_SHIFT]}
    for t in range(1, ROWS):
        rows[INFO_COLS + t] = [t - 1, t]
        shifts[INFO_COLS + t] = [0, 0]
    return rows, shifts


def pairs_of(rows):
    return itertools.combinations(sorted(rows), 2)


def assign_rows(rng):
    parity_rows, _ = parity_part()
    neighbours = set()
    for p in range(ROWS):
        a, b = LAYER_ORDER[p], LAYER_ORDER[(p + 1) % ROWS]
        neighbours.add((min(a, b), max(a, b)))
    for rows in parity_rows.values():
        for pair in pairs_of(rows):
            if pair in neighbours:
                raise SystemExit("gen_code: layer order puts a parity pair side by side")

    def allowed(rows):
        return not any(pair in neighbours for pair in pairs_of(rows))

    subsets = [sub for sub in itertools.combinations(range(ROWS), MAX_COL_DEG) if allowed(sub)]
    pair_count = {}
    for rows in parity_rows.values():
        for pair in pairs_of(rows):
            pair_count[pair] = pair_count.get(pair, 0) + 1

    # Fill the emptiest rows first, then the least used row pairs
    remaining = [34 if r in SHORT_ROWS else 35 for r in range(ROWS)]
    columns = []
    for _ in range(INFO_COLS):
        best = None
        for sub in subsets:
            if any(remaining[r] == 0 for r in sub):
                continue
            key = (-sum(remaining[r] for r in sub),
                   sum(pair_count.get(pair, 0) for pair in pairs_of(sub)),
                   rng.random())
            if best is None or key < best[0]:
                best = (key, sub)
        if best is None:
            raise SystemExit("gen_code: row assignment ran out of row capacity")
        columns.append(list(best[1]))
        for r in best[1]:
            remaining[r] -= 1
        for pair in pairs_of(best[1]):
            pair_count[pair] = pair_count.get(pair, 0) + 1

    # Even out row-pair use by swapping rows between columns
    def square_sum():
        return sum(v * v for v in pair_count.values())

    for _ in range(ROW_SWAP_TRIES):
        c1 = rng.randrange(INFO_COLS)
        c2 = rng.randrange(INFO_COLS)
        if c1 == c2:
            continue
        x = rng.choice(columns[c1])
        y = rng.choice(columns[c2])
        if y in columns[c1] or x in columns[c2]:
            continue
        new1 = sorted([r for r in columns[c1] if r != x] + [y])
        new2 = sorted([r for r in columns[c2] if r != y] + [x])
        if not allowed(new1) or not allowed(new2):
            continue
        old_pairs = list(pairs_of(columns[c1])) + list(pairs_of(columns[c2]))
        new_pairs = list(pairs_of(new1)) + list(pairs_of(new2))
        before = square_sum()
        for pair in old_pairs:
            pair_count[pair] -= 1
        for pair in new_pairs:
            pair_count[pair] = pair_count.get(pair, 0) + 1
        if square_sum() <= before:
            columns[c1], columns[c2] = new1, new2
        else:
            for pair in new_pairs:
                pair_count[pair] -= 1
            for pair in old_pairs:
                pair_count[pair] += 1

    used = sorted(v for v in pair_count.values() if v)
    progress("rows assigned, row pairs share %d to %d columns" % (used[0], used[-1]))
    return columns


class ShiftSearch:
    """Shift choice by greedy placement and annealing on short cycles.

    Q[x][y] is a polynomial packed in a Python integer. Digit d counts the
    columns c that hold rows x and y with s[y][c] - s[x][c] = d mod Z, so one
    product of two such integers counts every two-column path at once.
    """

    def __init__(self, rows_of, rng):
        self.rng = rng
        self.rows_of = rows_of
        self.shift = [[None] * COLS for _ in range(ROWS)]
        self.pair_cols = [[[] for _ in range(ROWS)] for _ in range(ROWS)]
        for c, rows in enumerate(rows_of):
            for x in rows:
                for y in rows:
                    if x != y:
                        self.pair_cols[x][y].append(c)
        self.poly = [[0] * ROWS for _ in range(ROWS)]
        self.mask = (1 << (DIGIT * Z)) - 1
        _, parity_shifts = parity_part()
        for c, shifts in parity_shifts.items():
            for r, s in zip(rows_of[c], shifts):
                self.shift[r][c] = s
                self.link(r, c)

    def term(self, x, y, c):
        return 1 << (DIGIT * ((self.shift[y][c] - self.shift[x][c]) % Z))

    def link(self, i, j):
        for y in self.rows_of[j]:
            if y != i and self.shift[y][j] is not None:
                self.poly[i][y] += self.term(i, y, j)
                self.poly[y][i] += self.term(y, i, j)

    def unlink(self, i, j):
        for y in self.rows_of[j]:
            if y != i and self.shift[y][j] is not None:
                self.poly[i][y] -= self.term(i, y, j)
                self.poly[y][i] -= self.term(y, i, j)

    def costs(self, i, j):
        # Count the cycles that each value of an unlinked edge would close
        shift = self.shift
        poly = self.poly
        into_i = [poly[r][i] for r in range(ROWS)]
        col_rows = self.rows_of[j]
        total = 0
        for i2 in col_rows:
            if i2 == i or shift[i2][j] is None:
                continue
            base = shift[i2][j]
            from_i2 = poly[i2]
            acc = CYCLE4_WEIGHT * into_i[i2]
            for r3 in range(ROWS):
                if r3 == i or r3 == i2:
                    continue
                a = from_i2[r3]
                b = into_i[r3]
                if not a or not b:
                    continue
                if r3 in col_rows and shift[r3][j] is not None:
                    a -= 1 << (DIGIT * ((shift[r3][j] - base) % Z))
                acc += a * b
            total += acc << (DIGIT * base)
        folded = ((total & self.mask) + ((total >> (DIGIT * Z)) & self.mask)
                  + (total >> (2 * DIGIT * Z)))
        return list(memoryview(folded.to_bytes(2 * Z, "little")).cast("H"))

    def closed_cycles(self, i, j, v):
        # List the cycles through edge (i, j) at value v
        shift = self.shift
        found = []
        for i2 in self.rows_of[j]:
            if i2 == i:
                continue
            for c in self.pair_cols[i][i2]:
                if c != j and (v - shift[i2][j]) % Z == (shift[i][c] - shift[i2][c]) % Z:
                    found.append(((i2, j), (i2, c), (i, c)))
            for r3 in range(ROWS):
                if r3 == i or r3 == i2:
                    continue
                for c2 in self.pair_cols[i2][r3]:
                    if c2 == j:
                        continue
                    target = (shift[i2][j] - shift[i2][c2] + shift[r3][c2] - v) % Z
                    for c3 in self.pair_cols[r3][i]:
                        if c3 == j or c3 == c2:
                            continue
                        if (shift[r3][c3] - shift[i][c3]) % Z == target:
                            found.append(((i2, j), (i2, c2), (r3, c2), (r3, c3), (i, c3)))
        return found

    def greedy(self):
        total = 0
        for j in range(INFO_COLS):
            for i in self.rows_of[j]:
                cost = self.costs(i, j)
                low = min(cost)
                self.shift[i][j] = self.rng.choice([v for v in range(Z) if cost[v] == low])
                self.link(i, j)
                total += low
        return total

    def anneal(self, total):
        rng = self.rng
        edges = [(i, j) for j in range(INFO_COLS) for i in self.rows_of[j]]
        pending = list(edges)
        where = {e: k for k, e in enumerate(pending)}

        def add(e):
            if e not in where and e[1] < INFO_COLS:
                where[e] = len(pending)
                pending.append(e)

        def drop(e):
            k = where.pop(e)
            last = pending.pop()
            if k < len(pending):
                pending[k] = last
                where[last] = k

        best = total
        best_shift = [row[:] for row in self.shift]
        tabu = {}
        ratio = math.log(SEARCH_TEMP_END / SEARCH_TEMP_START)
        for step in range(1, SEARCH_STEPS + 1):
            if step % 25000 == 0:
                progress("search step %d of %d, cost %d, best %d" % (step, SEARCH_STEPS, total, best))
            if not pending:
                break
            edge = pending[rng.randrange(len(pending))]
            i, j = edge
            old = self.shift[i][j]
            self.unlink(i, j)
            self.shift[i][j] = None
            cost = self.costs(i, j)
            current = cost[old]
            if current == 0:
                self.shift[i][j] = old
                self.link(i, j)
                drop(edge)
                continue

            # Take the cheapest value off the tabu list, uphill only by chance
            allowed = [v for v in range(Z) if v != old and tabu.get((edge, v), 0) < step]
            low = min(cost[v] for v in allowed)
            value = rng.choice([v for v in allowed if cost[v] == low])
            temperature = SEARCH_TEMP_START * math.exp(ratio * step / SEARCH_STEPS)
            if low > current and rng.random() >= math.exp((current - low) / temperature):
                self.shift[i][j] = old
                self.link(i, j)
                continue
            tabu[(edge, old)] = step + SEARCH_TABU
            self.shift[i][j] = value
            self.link(i, j)
            total += low - current

            # Queue every edge of a cycle the move closed
            if low == 0:
                drop(edge)
            else:
                for cycle in self.closed_cycles(i, j, value):
                    for e in cycle:
                        add(e)
            if total < best:
                best = total
                best_shift = [row[:] for row in self.shift]
        self.shift = best_shift
        return best


def count_cycles(rows_of, shift):
    pair_cols = {}
    for c, rows in enumerate(rows_of):
        for pair in pairs_of(rows):
            pair_cols.setdefault(pair, []).append(c)

    def diff(x, y, c):
        return (shift[x][c] - shift[y][c]) % Z

    cycles4 = 0
    for (x, y), cols in pair_cols.items():
        seen = {}
        for c in cols:
            d = diff(x, y, c)
            cycles4 += seen.get(d, 0)
            seen[d] = seen.get(d, 0) + 1

    # Walk a -c1- b -c2- c -c3- a once per row triple a < b < c
    cycles6 = 0
    for a, b, c in itertools.combinations(range(ROWS), 3):
        for c1 in pair_cols.get((a, b), []):
            d1 = diff(a, b, c1)
            for c2 in pair_cols.get((b, c), []):
                if c2 == c1:
                    continue
                d2 = d1 + diff(b, c, c2)
                for c3 in pair_cols.get((a, c), []):
                    if c3 != c1 and c3 != c2 and (d2 + diff(c, a, c3)) % Z == 0:
                        cycles6 += 1
    return cycles4, cycles6


def layer_schedule(rows_of):
    cols_of_row = [set() for _ in range(ROWS)]
    for c, rows in enumerate(rows_of):
        for r in rows:
            cols_of_row[r].add(c)
    order = []
    overlap = 0
    for p in range(ROWS):
        row = LAYER_ORDER[p]
        ahead = cols_of_row[LAYER_ORDER[(p + 1) % ROWS]]
        behind = cols_of_row[LAYER_ORDER[p - 1]]
        ahead2 = cols_of_row[LAYER_ORDER[(p + 2) % ROWS]]
        behind2 = cols_of_row[LAYER_ORDER[p - 2]]
        overlap += len(cols_of_row[row] & ahead)

        # Read columns the next layers need early and those the last layers wrote late
        def rank(c):
            return (4 * (c in behind) - 4 * (c in ahead) + (c in behind2) - (c in ahead2), c)

        order.append(sorted(cols_of_row[row], key=rank))
    return order, overlap


def vector(name, count_name, width_name, values, width, per_line):
    lines = ["localparam [%s*%s-1:0] %s = {" % (count_name, width_name, name)]
    items = ["%d'd%d" % (width, v) for v in reversed(values)]
    for k in range(0, len(items), per_line):
        tail = "," if k + per_line < len(items) else ""
        lines.append("    " + ", ".join(items[k:k + per_line]) + tail)
    lines.append("};")
    return "\n".join(lines) + "\n"


def render(rows_of, shift, layers, cycles6):
    # Column slot tables
    weight, slot_row, slot_shift, slot_delta, row_mask = [], [], [], [], []
    cols_of_row = [[c for c in range(COLS) if shift[r][c] is not None] for r in range(ROWS)]
    for c in range(COLS):
        rows = rows_of[c]
        weight.append(len(rows))
        row_mask.append(sum(1 << r for r in rows))
        for k in range(MAX_COL_DEG):
            if k < len(rows):
                r = rows[k]
                prev = cols_of_row[r][cols_of_row[r].index(c) - 1]
                slot_row.append(r)
                slot_shift.append(shift[r][c])
                slot_delta.append((shift[r][c] - shift[r][prev]) % Z)
            else:
                slot_row.append(NO_ROW)
                slot_shift.append(0)
                slot_delta.append(0)

    # Row tables in increasing column order
    row_deg, row_start, row_col, row_shift = [], [], [], []
    for r in range(ROWS):
        row_start.append(len(row_col))
        row_deg.append(len(cols_of_row[r]))
        for c in cols_of_row[r]:
            row_col.append(c)
            row_shift.append(shift[r][c])
    last_col = [cols_of_row[r][-1] for r in range(ROWS)]
    last_shift = [shift[r][last_col[r]] for r in range(ROWS)]

    # Layer tables in processing order
    layer_deg, layer_start, layer_col, layer_shift = [], [], [], []
    layer_mask = [0] * COLS
    for p, cols in enumerate(layers):
        r = LAYER_ORDER[p]
        layer_start.append(len(layer_col))
        layer_deg.append(len(cols))
        for c in cols:
            layer_col.append(c)
            layer_shift.append(shift[r][c])
            layer_mask[c] |= 1 << p
    row_layer = [LAYER_ORDER.index(r) for r in range(ROWS)]

    assert len(row_col) == EDGES and len(layer_col) == EDGES

    if cycles6:
        girth = ["The Tanner graph has girth 6. Its base graph has %d 6-cycles whose" % cycles6,
                 "shifts sum to zero, and each of them lifts to Z 6-cycles."]
    else:
        girth = ["The Tanner graph has girth 8 or more."]
    header = [
        "QC-LDPC code tables",
        "Generated by tools/gen_code.py. Do not edit.",
        "",
        "Circulant P^s of row block i and column block j connects check r of the",
        "row block to bit (r + s) mod Z of the column block, and codeword bit n is",
        "bit n mod Z of column block n / Z. Columns 0 to 129 carry information.",
    ] + girth + [
        "",
        "Every vector is a flattened table with element 0 in its least significant",
        "bits. Column slot 4*j+k holds the k-th row of column j, rows ascending,",
        "and an unused slot holds row TKN_CODE_NO_ROW with shift and delta 0. The",
        "names below drop the TKN_CODE_ prefix.",
        "",
    ] + ["  %-24s%-32s%s" % entry for entry in [
        ("COL_WEIGHT", "circulants of the column", "by column"),
        ("COL_ROWS", "row of the slot", "by slot"),
        ("COL_SHIFTS", "shift of the slot", "by slot"),
        ("COL_DELTA", "syndrome row rotation", "by slot"),
        ("COL_ROW_MASK", "rows of the column", "by column, bit per row"),
        ("COL_LAYER_MASK", "layers of the column", "by column, bit per layer"),
        ("ROW_DEG, ROW_START", "bounds in the row edge list", "by row"),
        ("ROW_EDGE_COL, _SHIFT", "circulants, columns ascending", "by row edge"),
        ("ROW_LAST_COL, _SHIFT", "last column of the row", "by row"),
        ("ROW_LAYER", "layer position of the row", "by row"),
        ("LAYER_ORDER", "row of the layer", "by layer"),
        ("LAYER_DEG, LAYER_START", "bounds in the layer edge list", "by layer"),
        ("LAYER_EDGE_COL, _SHIFT", "circulants in processing order", "by layer edge"),
    ]] + [
        "",
        "A syndrome row is kept aligned to the last column that touched it. When",
        "column j is reached, row i turns by COL_DELTA = s(i,j) - s(i,p) mod Z,",
        "where p is the previous column of row i, or its last column for its first.",
        "",
        "Consecutive layers share no column. Within a layer, columns shared with",
        "the next layers come first and columns shared with the previous layers",
        "come last.",
    ]
    out = [("// " + line).rstrip() + "\n" for line in header]
    out.append("\n")
    out.append("// Formatting and unused-parameter warnings are off because the tables are\n")
    out.append("// generated and every including module reads only a few of them.\n")
    out.append("// verilog_format: off\n")
    out.append("// verilator lint_off UNUSEDPARAM\n")
    out.append("\n")

    # Sizes
    scalars = [
        ("TKN_CODE_ROWS", ROWS),
        ("TKN_CODE_COLS", COLS),
        ("TKN_CODE_INFO_COLS", INFO_COLS),
        ("TKN_CODE_PARITY_COLS", COLS - INFO_COLS),
        ("TKN_CODE_Z", Z),
        ("TKN_CODE_N", COLS * Z),
        ("TKN_CODE_K", INFO_COLS * Z),
        ("TKN_CODE_M", ROWS * Z),
        ("TKN_CODE_EDGES", EDGES),
        ("TKN_CODE_MAX_COL_DEG", MAX_COL_DEG),
        ("TKN_CODE_SLOTS", COLS * MAX_COL_DEG),
        ("TKN_CODE_MAX_ROW_DEG", max(row_deg)),
        ("TKN_CODE_PARITY_SHIFT", PARITY_SHIFT),
        ("TKN_CODE_NO_ROW", NO_ROW),
    ]
    widths = [
        ("TKN_CODE_ROW_W", ROW_W),
        ("TKN_CODE_COL_W", COL_W),
        ("TKN_CODE_SHIFT_W", SHIFT_W),
        ("TKN_CODE_WEIGHT_W", WEIGHT_W),
        ("TKN_CODE_DEG_W", DEG_W),
        ("TKN_CODE_EDGE_W", EDGE_W),
        ("TKN_CODE_LAYER_W", LAYER_W),
    ]
    out.append("// Code size\n")
    for name, value in scalars:
        out.append("localparam integer %s = %d;\n" % (name, value))
    out.append("\n// Field widths\n")
    for name, value in widths:
        out.append("localparam integer %s = %d;\n" % (name, value))

    tables = [
        ("Column weights", "TKN_CODE_COL_WEIGHT", "TKN_CODE_COLS", "TKN_CODE_WEIGHT_W", weight, WEIGHT_W, 16),
        ("Column slot rows", "TKN_CODE_COL_ROWS", "TKN_CODE_SLOTS", "TKN_CODE_ROW_W", slot_row, ROW_W, 16),
        ("Column slot shifts", "TKN_CODE_COL_SHIFTS", "TKN_CODE_SLOTS", "TKN_CODE_SHIFT_W", slot_shift, SHIFT_W, 16),
        ("Column slot syndrome rotations", "TKN_CODE_COL_DELTA", "TKN_CODE_SLOTS", "TKN_CODE_SHIFT_W",
         slot_delta, SHIFT_W, 16),
        ("Column row masks", "TKN_CODE_COL_ROW_MASK", "TKN_CODE_COLS", "TKN_CODE_ROWS", row_mask, ROWS, 8),
        ("Column layer masks", "TKN_CODE_COL_LAYER_MASK", "TKN_CODE_COLS", "TKN_CODE_ROWS", layer_mask, ROWS, 8),
        ("Row degrees", "TKN_CODE_ROW_DEG", "TKN_CODE_ROWS", "TKN_CODE_DEG_W", row_deg, DEG_W, 15),
        ("Row edge list starts", "TKN_CODE_ROW_START", "TKN_CODE_ROWS", "TKN_CODE_EDGE_W", row_start, EDGE_W, 15),
        ("Row edge columns", "TKN_CODE_ROW_EDGE_COL", "TKN_CODE_EDGES", "TKN_CODE_COL_W", row_col, COL_W, 16),
        ("Row edge shifts", "TKN_CODE_ROW_EDGE_SHIFT", "TKN_CODE_EDGES", "TKN_CODE_SHIFT_W", row_shift, SHIFT_W, 16),
        ("Row last columns", "TKN_CODE_ROW_LAST_COL", "TKN_CODE_ROWS", "TKN_CODE_COL_W", last_col, COL_W, 15),
        ("Row last shifts", "TKN_CODE_ROW_LAST_SHIFT", "TKN_CODE_ROWS", "TKN_CODE_SHIFT_W", last_shift, SHIFT_W, 15),
        ("Row layer positions", "TKN_CODE_ROW_LAYER", "TKN_CODE_ROWS", "TKN_CODE_LAYER_W", row_layer, LAYER_W, 15),
        ("Layer order", "TKN_CODE_LAYER_ORDER", "TKN_CODE_ROWS", "TKN_CODE_ROW_W", list(LAYER_ORDER), ROW_W, 15),
        ("Layer degrees", "TKN_CODE_LAYER_DEG", "TKN_CODE_ROWS", "TKN_CODE_DEG_W", layer_deg, DEG_W, 15),
        ("Layer edge list starts", "TKN_CODE_LAYER_START", "TKN_CODE_ROWS", "TKN_CODE_EDGE_W",
         layer_start, EDGE_W, 15),
        ("Layer edge columns", "TKN_CODE_LAYER_EDGE_COL", "TKN_CODE_EDGES", "TKN_CODE_COL_W", layer_col, COL_W, 16),
        ("Layer edge shifts", "TKN_CODE_LAYER_EDGE_SHIFT", "TKN_CODE_EDGES", "TKN_CODE_SHIFT_W",
         layer_shift, SHIFT_W, 16),
    ]
    for title, name, count_name, width_name, values, width, per_line in tables:
        out.append("\n// %s\n" % title)
        out.append(vector(name, count_name, width_name, values, width, per_line))

    out.append("\n// verilator lint_on UNUSEDPARAM\n")
    out.append("// verilog_format: on\n")
    return "".join(out)


def generate():
    rng = random.Random(SEED)
    parity_rows, _ = parity_part()
    info_rows = assign_rows(rng)
    rows_of = info_rows + [parity_rows[c] for c in range(INFO_COLS, COLS)]

    search = ShiftSearch(rows_of, rng)
    progress("placing %d information shifts" % (INFO_COLS * MAX_COL_DEG))
    cost = search.greedy()
    progress("greedy placement leaves cost %d, annealing %d steps" % (cost, SEARCH_STEPS))
    cost = search.anneal(cost)
    shift = search.shift

    # Recount short cycles from scratch
    cycles4, cycles6 = count_cycles(rows_of, shift)
    progress("search cost %d, recount finds %d 4-cycles and %d 6-cycles" % (cost, cycles4, cycles6))
    if cycles4:
        raise SystemExit("gen_code: the code has 4-cycles")
    if cost != cycles6:
        raise SystemExit("gen_code: search cost %d disagrees with the recount" % cost)

    layers, overlap = layer_schedule(rows_of)
    progress("consecutive layers share %d columns" % overlap)
    degrees = [sum(1 for c in range(COLS) if shift[r][c] is not None) for r in range(ROWS)]
    if max(degrees) > ROW_DEG_LIMIT:
        raise SystemExit("gen_code: row degree %d over the limit" % max(degrees))
    return render(rows_of, shift, layers, cycles6)


def main():
    parser = argparse.ArgumentParser(description="Generate the QC-LDPC code include file.")
    parser.add_argument("--out", help="output file, default the include under the repository root")
    parser.add_argument("--check", action="store_true",
                        help="compare with the existing file instead of writing it")
    args = parser.parse_args()
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    path = args.out or os.path.join(root, INCLUDE)

    text = generate()
    if args.check:
        try:
            with open(path, "r", encoding="ascii") as f:
                same = f.read() == text
        except OSError as error:
            progress("cannot read %s: %s" % (path, error))
            return 1
        progress("%s %s" % (path, "matches" if same else "differs from the generator output"))
        return 0 if same else 1
    with open(path, "w", encoding="ascii", newline="\n") as f:
        f.write(text)
    progress("wrote %s" % path)
    return 0


if __name__ == "__main__":
    sys.exit(main())
