#!/usr/bin/env python3
# =============================================================================
# gen_codes.py : test code profiles for the decoder
# =============================================================================

import argparse
import random
import sys
from pathlib import Path

POLY = {6: 0x43, 8: 0x11D}
MAX_ROWS_PER_LAYER = 8
LAYER_TRIES = 2000
PLACE_TRIES = 50


# -----------------------------------------------------------------------------
# Parity levels
# -----------------------------------------------------------------------------
def level_sizes(mrows):
    """Degree-2 parity columns per level, about half of the rest each time."""
    sizes = []
    remaining = mrows
    while remaining > 1:
        sizes.append(remaining // 2)
        remaining -= remaining // 2
    return sizes


def row_levels(mrows):
    levels = []
    for level, size in enumerate(level_sizes(mrows), start=1):
        levels += [level] * size
    levels.append(len(level_sizes(mrows)) + 1)
    return levels


def build_tree(levels, layer, compatible, max_children, rng):
    """Parent row of every parity column, or None when the layers do not allow it.

    Row r is the pivot row of parity column r, and the column's second edge
    is in its parent row. The levels are those of the E2RC construction, but
    a level-k row takes two lower columns (one of level k-1) instead of one
    of every lower level, so parity degrees stay at three and a row of
    weight 4 keeps an info column. The final row takes what is left."""
    mrows = len(levels)
    parent = [None] * mrows
    open_rows = []

    for row in range(mrows - 1):
        level = levels[row]
        if level > 1:
            for step in range(max_children):
                fits = [o for o in open_rows
                        if levels[o] < level and compatible(layer[o], layer[row])]
                same = [o for o in fits if levels[o] == level - 1]
                if step == 0 and not same:
                    return None
                pool = same if same else fits
                if not pool:
                    break
                child = rng.choice(pool)
                open_rows.remove(child)
                parent[child] = row
        open_rows.append(row)

    root = mrows - 1
    if len(open_rows) > max_children:
        return None
    for child in open_rows:
        if not compatible(layer[child], layer[root]):
            return None
        parent[child] = root
    return parent


def tree_levels(parent):
    mrows = len(parent)
    level = [1] * mrows
    for row in range(mrows):
        if parent[row] is not None and parent[row] <= row:
            raise ValueError("parent row must follow its child")
    for row in range(mrows):
        above = parent[row]
        if above is not None:
            level[above] = max(level[above], level[row] + 1)
    return level


# -----------------------------------------------------------------------------
# Info edges by progressive edge growth
# -----------------------------------------------------------------------------
def distances(column, row_cols, col_rows, mrows, ncols):
    dist = [-1] * mrows
    seen = bytearray(ncols)
    seen[column] = 1
    frontier = list(col_rows[column])
    for row in frontier:
        dist[row] = 0
    depth = 0
    while frontier:
        depth += 1
        reached = []
        for row in frontier:
            for other in row_cols[row]:
                if seen[other]:
                    continue
                seen[other] = 1
                for row2 in col_rows[other]:
                    if dist[row2] < 0:
                        dist[row2] = depth
                        reached.append(row2)
        frontier = reached
    return dist


def place_info(pools, capacity, layer, compatible, parity_rows, mrows, rng):
    """Rows of every info column, or None at a dead end.

    pools[c] holds one candidate row list per edge of info column c. Each
    edge goes to the candidate farthest from the column in the graph so far,
    then to the row with the most room left."""
    kcols = len(pools)
    ncols = kcols + len(parity_rows)
    room = list(capacity)
    col_rows = [[] for _ in range(kcols)] + [list(rows) for rows in parity_rows]
    row_cols = [[] for _ in range(mrows)]
    for index, rows in enumerate(parity_rows):
        for row in rows:
            row_cols[row].append(kcols + index)

    for column in range(kcols):
        for pool in pools[column]:
            chosen = col_rows[column]
            fits = [r for r in pool
                    if room[r] > 0 and r not in chosen
                    and all(compatible(layer[r], layer[x]) for x in chosen)]
            if not fits:
                return None
            if chosen:
                dist = distances(column, row_cols, col_rows, mrows, ncols)
                unreached = [r for r in fits if dist[r] < 0]
                if unreached:
                    fits = unreached
                else:
                    far = max(dist[r] for r in fits)
                    fits = [r for r in fits if dist[r] == far]
            most = max(room[r] for r in fits)
            row = rng.choice([r for r in fits if room[r] == most])
            room[row] -= 1
            col_rows[column].append(row)
            row_cols[row].append(column)
    return [sorted(rows) for rows in col_rows[:kcols]]


# -----------------------------------------------------------------------------
# Layers
# -----------------------------------------------------------------------------
def cyclic_distance(a, b, count):
    gap = abs(a - b) % count
    return min(gap, count - gap)


def layer_sizes(mrows, per_layer):
    sizes = [per_layer] * (mrows // per_layer)
    if mrows % per_layer:
        sizes.append(mrows % per_layer)
    return sizes


def greedy_layers(row_sets):
    """Pack rows in pivot order into layers of disjoint rows, as many as fit."""
    remaining = list(range(len(row_sets)))
    layers = []
    while remaining:
        used = set()
        layer = []
        for row in remaining:
            if len(layer) < MAX_ROWS_PER_LAYER and not used & row_sets[row]:
                layer.append(row)
                used |= row_sets[row]
        layers.append(layer)
        remaining = [row for row in remaining if row not in layer]
    return layers


# -----------------------------------------------------------------------------
# Regular structure
# -----------------------------------------------------------------------------
def build_regular(spec, rng):
    """Binary-tree parity part, PEG info part, layers assigned up front
    (or packed afterwards when the spec asks for greedy layers)."""
    mrows = spec["mrows"]
    kcols = spec["n"] - mrows
    levels = row_levels(mrows)
    gap = spec.get("layer_gap", 1)
    greedy = spec.get("greedy_layers", False)

    if greedy:
        sizes = [mrows]
    else:
        sizes = spec.get("layer_sizes") or layer_sizes(mrows, MAX_ROWS_PER_LAYER)
    count = len(sizes)

    def compatible(a, b):
        if greedy:
            return True
        return cyclic_distance(a, b, count) >= gap

    for _ in range(LAYER_TRIES):
        slots = [index for index, size in enumerate(sizes) for _ in range(size)]
        rng.shuffle(slots)
        layer = slots
        parent = build_tree(levels, layer, compatible, 2, rng)
        if parent is None:
            continue

        parity_rows = []
        for row in range(mrows):
            parity_rows.append([row] if parent[row] is None else [row, parent[row]])
        degree = [0] * mrows
        for rows in parity_rows:
            for row in rows:
                degree[row] += 1

        column_weight = spec["info_weight"](kcols)
        total = sum(column_weight) + sum(degree)
        weight = spec["row_weight"](degree, layer, total, rng)
        capacity = [weight[row] - degree[row] for row in range(mrows)]
        if min(capacity) < 0 or sum(capacity) != sum(column_weight):
            raise ValueError(f"{spec['name']}: row and column weights disagree")

        everything = list(range(mrows))
        pools = [[everything] * w for w in column_weight]
        for _ in range(PLACE_TRIES):
            info_rows = place_info(pools, capacity, layer, compatible, parity_rows, mrows, rng)
            if info_rows is not None:
                break
        else:
            continue

        if greedy:
            row_sets = [set() for _ in range(mrows)]
            for column, rows in enumerate(info_rows + parity_rows):
                for row in rows:
                    row_sets[row].add(column)
            order = greedy_layers(row_sets)
        else:
            order = [[row for row in range(mrows) if layer[row] == index] for index in range(count)]
        return {"parity_rows": parity_rows, "info_rows": info_rows, "layers": order}

    raise RuntimeError(f"{spec['name']}: no structure found")


def weights_uniform(target):
    """Every row at the target but one, lighter by what is left over.

    With two layers every weight-2 column has one edge in each, and the final
    column adds one edge to its own layer, so the lighter row is drawn from
    the other layers."""
    def weights(degree, layer, total, rng):
        weight = [target] * len(degree)
        rows = [row for row, slot in enumerate(layer) if slot != layer[-1]] or [len(degree) - 1]
        weight[rng.choice(rows)] -= sum(weight) - total
        return weight
    return weights


def weights_w4(degree, layer, total, rng):
    """Weight 12 in the first layer of the decoding order, 6 elsewhere, and
    enough random rows of weight 5 to meet the edge count."""
    weight = [12 if slot == 0 else 6 for slot in layer]
    rest = [row for row, slot in enumerate(layer) if slot != 0]
    rng.shuffle(rest)
    for row in rest[:sum(weight) - total]:
        weight[row] -= 1
    return weight


# -----------------------------------------------------------------------------
# Hazard code
# -----------------------------------------------------------------------------
def build_hazard(spec, rng):
    """Layer 0 holds eight weight-12 rows, mostly over weight-4 info columns.
    Layers 1 to 4 are short and share columns only with layers 6 to 8. Layer 5
    is short and shares columns only with layer 0, so it sits five layers
    after the long layer it depends on, one beyond the span of the hazard
    masks."""
    sizes = [8, 4, 4, 4, 4, 8, 8, 8, 8]
    first = [sum(sizes[:index]) for index in range(len(sizes))]
    rows_of = [list(range(first[index], first[index] + sizes[index])) for index in range(len(sizes))]
    mrows = sum(sizes)
    layer = [index for index, size in enumerate(sizes) for _ in range(size)]

    long_rows = rows_of[0]
    short_rows = rows_of[1] + rows_of[2] + rows_of[3] + rows_of[4]
    tail_rows = rows_of[5]
    fill_rows = rows_of[6] + rows_of[7] + rows_of[8]

    # Tree in decoding-order row numbers
    root = rows_of[6][0]
    upper = rng.sample(rows_of[7], 4) + rng.sample(rows_of[8], 3)
    lower = [row for row in fill_rows if row != root and row not in upper]
    parent = {}
    for child, above in zip(short_rows, rng.sample(lower, len(short_rows))):
        parent[child] = above
    for index, child in enumerate(tail_rows):
        parent[child] = long_rows[index]
    shuffled = rng.sample(lower, len(lower))
    for index, child in enumerate(shuffled):
        parent[child] = long_rows[index // 2]
    tops = upper + [root]
    for child, above in zip(rng.sample(long_rows, len(long_rows)), tops):
        parent[child] = above
    for child in upper:
        parent[child] = root

    # Pivot order by level
    level = {row: 1 for row in range(mrows)}
    for _ in range(mrows):
        for child, above in parent.items():
            level[above] = max(level[above], level[child] + 1)
    pivot = sorted(range(mrows), key=lambda row: (level[row], row))
    rank = {row: index for index, row in enumerate(pivot)}
    if pivot[-1] != root:
        raise RuntimeError("hazard code: final row is not the root")

    parity_rows = []
    for row in pivot:
        rows = [rank[row]] if row == root else [rank[row], rank[parent[row]]]
        parity_rows.append(rows)
    degree = [0] * mrows
    for rows in parity_rows:
        for row in rows:
            degree[row] += 1

    weight = {}
    for row in long_rows:
        weight[row] = 12
    for row in short_rows:
        weight[row] = 2
    for row in tail_rows:
        weight[row] = 3
    for row in fill_rows:
        weight[row] = 12
    capacity = [weight[pivot[index]] - degree[index] for index in range(mrows)]
    player = [layer[row] for row in pivot]

    def ranked(rows):
        return [rank[row] for row in rows]

    wide = [ranked(long_rows), ranked(rows_of[6]), ranked(rows_of[7]), ranked(rows_of[8])]
    pools = [wide] * 48
    pools += [[ranked(long_rows), ranked(tail_rows)]] * 16
    pools += [[ranked(short_rows), ranked(fill_rows)]] * 16

    def compatible(a, b):
        return a != b

    for _ in range(PLACE_TRIES):
        info_rows = place_info(pools, capacity, player, compatible, parity_rows, mrows, rng)
        if info_rows is not None:
            break
    else:
        raise RuntimeError("hazard code: no info placement")

    order = [[rank[row] for row in rows_of[index]] for index in range(len(sizes))]
    return {"parity_rows": parity_rows, "info_rows": info_rows, "layers": order}


# -----------------------------------------------------------------------------
# Full-weight code
# -----------------------------------------------------------------------------
def build_full(spec, rng):
    """Every column at the same weight, every row at the same weight, placed
    by progressive edge growth with the edges of a column in distinct
    layers. Rows are numbered in layer order, as many full layers as fit."""
    mrows, n = spec["mrows"], spec["n"]
    col_weight, row_weight = spec["full_weights"]
    sizes = layer_sizes(mrows, MAX_ROWS_PER_LAYER)
    layer = [index for index, size in enumerate(sizes) for _ in range(size)]
    capacity = [row_weight] * mrows
    if sum(capacity) != n * col_weight:
        raise ValueError(f"{spec['name']}: row and column weights disagree")

    everything = list(range(mrows))
    pools = [[everything] * col_weight] * n

    def compatible(a, b):
        return a != b

    for _ in range(PLACE_TRIES):
        col_rows = place_info(pools, capacity, layer, compatible, [], mrows, rng)
        if col_rows is not None:
            break
    else:
        raise RuntimeError(f"{spec['name']}: no placement")

    order = [[row for row in range(mrows) if layer[row] == index] for index in range(len(sizes))]
    return {"parity_rows": [], "info_rows": col_rows, "layers": order}


def max_overlap(rows):
    """Most columns that two rows share."""
    sets = [set(columns) for columns in rows]
    owners = {}
    for row, columns in enumerate(sets):
        for column in columns:
            owners.setdefault(column, []).append(row)
    most = 0
    for row, columns in enumerate(sets):
        shared = {}
        for column in columns:
            for other in owners[column]:
                if other > row:
                    shared[other] = shared.get(other, 0) + 1
        most = max([most] + list(shared.values()))
    return most


# -----------------------------------------------------------------------------
# Coefficients
# -----------------------------------------------------------------------------
def gf_logs(m):
    q = 1 << m
    log = [0] * q
    value = 1
    for power in range(q - 1):
        log[value] = power
        value <<= 1
        if value & q:
            value ^= POLY[m]
    return log


def short_cycles(rows, max_rows):
    """Cycles of weight-2 columns through at most max_rows rows, each a list
    of ((row, column), sign) terms. Such a cycle carries a codeword when the
    signed sum of its coefficient logs is zero modulo q-1."""
    members = {}
    for row, columns in enumerate(rows):
        for column in columns:
            members.setdefault(column, []).append(row)
    links = [[] for _ in rows]
    for column, pair in sorted(members.items()):
        if len(pair) == 2:
            links[pair[0]].append((pair[1], column))
            links[pair[1]].append((pair[0], column))

    found = []

    def walk(start, row, path, columns):
        for following, column in links[row]:
            if column == columns[-1]:
                continue
            if following == start:
                if columns[0] < column:
                    ring = columns + [column]
                    terms = []
                    for index, member in enumerate(path):
                        terms.append(((member, ring[index - 1]), 1))
                        terms.append(((member, ring[index]), -1))
                    found.append(terms)
                continue
            if following < start or following in path or len(path) == max_rows:
                continue
            walk(start, following, path + [following], columns + [column])

    for start in range(len(rows)):
        for following, column in links[start]:
            if following > start:
                walk(start, following, [start, following], [column])
    return found


def draw_coefficients(rows, m, max_rows, rng):
    """Random non-zero coefficients, drawn edge by edge in random order. The
    edge that completes a short cycle of weight-2 columns avoids the one
    value that would let the cycle carry a low-weight codeword."""
    q = 1 << m
    order = q - 1
    log = gf_logs(m)
    power = [0] * order
    for value in range(1, q):
        power[log[value]] = value

    edges = [(row, column) for row, columns in enumerate(rows) for column in sorted(columns)]
    rng.shuffle(edges)
    position = {edge: index for index, edge in enumerate(edges)}
    closing = {}
    for cycle in short_cycles(rows, max_rows):
        last = max(cycle, key=lambda term: position[term[0]])[0]
        closing.setdefault(last, []).append(cycle)

    coef = {}
    for edge in edges:
        banned = set()
        for cycle in closing.get(edge, []):
            total = 0
            sign = 0
            for member, term_sign in cycle:
                if member == edge:
                    sign += term_sign
                else:
                    total += term_sign * log[coef[member]]
            if sign:
                banned.add((-total * sign) % order)
        allowed = [value for value in range(order) if value not in banned]
        if not allowed:
            raise RuntimeError("an edge closes too many short cycles")
        coef[edge] = power[rng.choice(allowed)]
    return coef


# -----------------------------------------------------------------------------
# Profile text
# -----------------------------------------------------------------------------
def punct_counts(parity_rows):
    """RV 0 punctures every level-1 column, RV 1 half of them, RV 2 a quarter."""
    parent = [rows[1] if len(rows) > 1 else None for rows in parity_rows]
    level = tree_levels(parent)
    first = sum(1 for value in level if value == 1)
    if level != sorted(level):
        raise RuntimeError("parity columns are not in level order")
    return [first, first // 2, first // 4, 0], level


def render(spec, structure, rng):
    m = spec["m"]
    n = spec["n"]
    mrows = spec["mrows"]
    kcols = n - mrows
    q = 1 << m

    rows = [[] for _ in range(mrows)]
    for column, members in enumerate(structure["info_rows"]):
        for row in members:
            rows[row].append(column)
    for index, members in enumerate(structure["parity_rows"]):
        for row in members:
            rows[row].append(kcols + index)

    if spec.get("encodable", 1):
        punct, level = punct_counts(structure["parity_rows"])
    else:
        punct, level = [0, 0, 0, 0], []
    coef = draw_coefficients(rows, m, spec.get("cycle_rows", 8), rng)
    edges = []
    for layer in structure["layers"]:
        for position, row in enumerate(layer):
            columns = sorted(rows[row])
            for index, column in enumerate(columns):
                row_last = int(index == len(columns) - 1)
                layer_last = int(row_last and position == len(layer) - 1)
                edges.append((column, coef[row, column], row_last, layer_last))

    weights = sorted({len(r) for r in rows})
    position = [row for layer in structure["layers"] for row in layer]
    odd = []
    for value in weights:
        members = [index for index, row in enumerate(position) if len(rows[row]) == value]
        if len(members) <= 2:
            odd += [f"{index} (weight {value})" for index in members]
    lines = [f"# {line}" if line else "#" for line in spec["notes"]]
    lines.append(f"# layers {len(structure['layers'])}, rows per layer "
                 + " ".join(str(len(layer)) for layer in structure["layers"]))
    if level:
        lines += [
            f"# row weights {' '.join(str(w) for w in weights)}, parity levels {max(level)}",
            f"# no cycle of weight-2 columns through {spec.get('cycle_rows', 8)} rows or fewer carries a codeword",
        ]
    else:
        text = f"# row weights {' '.join(str(w) for w in weights)}"
        if max_overlap(rows) <= 1:
            text += ", no two rows share more than one column"
        lines.append(text)
    if odd:
        lines.append("# rows in decoding order of an odd weight: " + ", ".join(odd))
    lines += [
        f"name      {spec['name']}",
        f"m         {m}",
        f"poly      0x{POLY[m]:X}",
        f"n         {n}",
        f"mrows     {mrows}",
        f"nm        {spec['nm']}",
        f"budget    {spec['budget']}",
        f"offset    {spec.get('offset', 2)}",
        f"iters     {spec.get('iters', 10)}",
        f"punct     {' '.join(str(p) for p in punct)}",
        f"encodable {spec.get('encodable', 1)}",
        f"edges     {len(edges)}",
    ]
    lines += [f"e {c} {h} {r} {l}" for c, h, r, l in edges]
    return "\n".join(lines) + "\n"


# -----------------------------------------------------------------------------
# Code table
# -----------------------------------------------------------------------------
def info_uniform(weight):
    return lambda kcols: [weight] * kcols


SPECS = [
    {
        "name": "small64", "file": "small64.prof", "seed": 101,
        "m": 6, "n": 32, "mrows": 16, "nm": 8, "budget": 16,
        "info_weight": info_uniform(2), "row_weight": weights_uniform(4),
        "notes": ["Small GF(64) code, rate 1/2, two layers of eight rows.",
                  "Info and parity columns weight 2, final parity column weight 1.",
                  "Row weight 4, except one row of weight 3 (named below)."],
    },
    {
        "name": "testcode", "file": "testcode.prof", "seed": 202,
        "m": 6, "n": 256, "mrows": 128, "nm": 16, "budget": 32, "layer_gap": 4, "cycle_rows": 10, "offset": 6,
        "info_weight": info_uniform(2), "row_weight": weights_uniform(4),
        "notes": ["Throughput and accuracy test code, GF(64), rate 1/2.",
                  "Columns weight 2, except the final parity column (weight 1).",
                  "Row weight 4, except one row of weight 3 (named below).",
                  "16 layers of 8 rows. No column is in two layers fewer than four apart,",
                  "counted cyclically across the iteration boundary.",
                  "Offset 6 suits channel LLRs of 8 units per nat (0.75 nat)."],
    },
    {
        "name": "small256", "file": "small256.prof", "seed": 303,
        "m": 8, "n": 32, "mrows": 16, "nm": 8, "budget": 16,
        "info_weight": info_uniform(2), "row_weight": weights_uniform(4),
        "notes": ["Small GF(256) code, rate 1/2, two layers of eight rows.",
                  "Info and parity columns weight 2, final parity column weight 1.",
                  "Row weight 4, except one row of weight 3 (named below)."],
    },
    {
        "name": "gf256_n512", "file": "gf256_n512.prof", "seed": 404,
        "m": 8, "n": 512, "mrows": 256, "nm": 16, "budget": 32,
        "info_weight": info_uniform(2), "row_weight": weights_uniform(4),
        "notes": ["Full-length GF(256) code (4,096 bits), rate 1/2.",
                  "Columns weight 2, except the final parity column (weight 1).",
                  "Row weight 4, except one row of weight 3 (named below)."],
    },
    {
        "name": "gf64_n682_nm32", "file": "gf64_n682_nm32.prof", "seed": 505,
        "m": 6, "n": 682, "mrows": 341, "nm": 32, "budget": 64,
        "info_weight": info_uniform(2), "row_weight": weights_uniform(4),
        "notes": ["Full-length GF(64) code (4,092 bits) at n_m 32.",
                  "Columns weight 2, except the final parity column (weight 1).",
                  "Row weight 4, except one row of weight 3 (named below).",
                  "42 layers of 8 rows and a last layer of 5."],
    },
    {
        "name": "gf64_n682_w4", "file": "gf64_n682_w4.prof", "seed": 606,
        "m": 6, "n": 682, "mrows": 341, "nm": 32, "budget": 64,
        "info_weight": info_uniform(4), "row_weight": weights_w4,
        "notes": ["Largest frame: GF(64), N 682, info columns weight 4.",
                  "Parity columns weight 2, final parity column weight 1.",
                  "Eight rows of weight 12, the others weight 5 or 6.",
                  "42 layers of 8 rows and a last layer of 5."],
    },
    {
        "name": "short256", "file": "short256.prof", "seed": 707,
        "m": 8, "n": 16, "mrows": 8, "nm": 8, "budget": 16, "greedy_layers": True,
        "info_weight": info_uniform(2), "row_weight": weights_uniform(4),
        "notes": ["Short GF(256) code whose eight rows cannot share one layer.",
                  "Rows are packed greedily in pivot order into layers of disjoint rows.",
                  "Columns weight 2, except the final parity column (weight 1).",
                  "Row weight 4, except one row of weight 3 (named below)."],
    },
    {
        "name": "rate56", "file": "rate56.prof", "seed": 808,
        "m": 6, "n": 90, "mrows": 15, "nm": 16, "budget": 32, "layer_sizes": [5, 5, 5], "cycle_rows": 4,
        "info_weight": info_uniform(2), "row_weight": weights_uniform(12),
        "notes": ["High-rate GF(64) code, rate 5/6, three layers of five rows.",
                  "Columns weight 2, except the final parity column (weight 1).",
                  "Row weight 12, except one row of weight 11 (named below)."],
    },
    {
        "name": "irregular_r5", "file": "irregular_r5.prof", "seed": 909,
        "m": 6, "n": 136, "mrows": 56, "nm": 8, "budget": 16, "builder": build_hazard,
        "notes": ["Scheduler hazard code, GF(64).",
                  "Layer 0 has eight weight-12 rows. 48 of their 64 info columns have",
                  "weight 4, and the other 16 are shared with layer 5.",
                  "Layers 1 to 4 (four rows each) and 5 (eight rows) are short (weight 2 and 3).",
                  "Layer 5 shares columns only with layer 0, so it is issued five layers",
                  "after a long layer that it depends on, beyond the hazard mask span.",
                  "Layers 1 to 4 share columns only with layers 6 to 8."],
    },
    {
        "name": "gf64_n682_w4full", "file": "gf64_n682_w4full.prof", "seed": 1010,
        "m": 6, "n": 682, "mrows": 341, "nm": 32, "budget": 64, "encodable": 0,
        "builder": build_full, "full_weights": (4, 8),
        "notes": ["Decode-only GF(64) code at the edge limit: N 682, M 341, E 2,728.",
                  "Every column weight 4, every row weight 8, no pivot structure.",
                  "42 layers of 8 rows and a last layer of 5."],
    },
]


def generate(spec):
    rng = random.Random(spec["seed"])
    builder = spec.get("builder", build_regular)
    structure = builder(spec, rng)
    return render(spec, structure, rng)


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the test code profiles")
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent))
    parser.add_argument("--only", nargs="*", default=None)
    args = parser.parse_args(argv)

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for spec in SPECS:
        if args.only and spec["name"] not in args.only:
            continue
        (out / spec["file"]).write_text(generate(spec))
    return 0


if __name__ == "__main__":
    sys.exit(main())
