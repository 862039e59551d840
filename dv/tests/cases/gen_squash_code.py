#!/usr/bin/env python3
# =============================================================================
# gen_squash_code.py : profile for the squashed-layer test
# =============================================================================

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import gen_codes  # noqa: E402

LAYERS = 12
LONG_LAYER = 9
SHORT_LAYER = 10
ROWS = 8
SHORT_ROWS = 2
LONG_WEIGHT = 12
SHORT_WEIGHT = 3
OTHER_WEIGHT = 6
DEP_DEPTH = 4
TRIES = 5000

SPEC = {
    "name": "squash_l9", "file": "squash_l9.prof", "seed": 1111,
    "m": 6, "nm": 8, "budget": 16, "offset": 2, "encodable": 0,
    "notes": ["Squashed-layer code, GF(64), decode only.",
              "Layer 9 has eight rows of weight 12 and layer 10 two rows of weight 3.",
              "The two layers share no column, and layer 10 shares columns only with",
              "layers 0 to 5, so it issues right behind layer 9 and finishes first.",
              "Every other layer has eight rows of weight 6."],
}


# -----------------------------------------------------------------------------
# Structure
# -----------------------------------------------------------------------------
def layer_weights():
    weights = []
    for layer in range(LAYERS):
        if layer == LONG_LAYER:
            weights.append([LONG_WEIGHT] * ROWS)
        elif layer == SHORT_LAYER:
            weights.append([SHORT_WEIGHT] * SHORT_ROWS)
        else:
            weights.append([OTHER_WEIGHT] * ROWS)
    return weights


def column_plan(weights):
    """Layers allowed to each column and the column's weight.

    Long columns: layer 9 and two other layers. Short columns: layer 10 and
    one of layers 0 to 5. Fill columns: two of the remaining layers."""
    general = [layer for layer in range(LAYERS) if layer not in (LONG_LAYER, SHORT_LAYER)]
    early = list(range(SHORT_LAYER - DEP_DEPTH))
    plan = []
    for _ in range(sum(weights[LONG_LAYER])):
        plan.append(([LONG_LAYER], general, 2))
    for _ in range(sum(weights[SHORT_LAYER])):
        plan.append(([SHORT_LAYER], early, 1))
    other = sum(sum(weights[layer]) for layer in general) - 2 * sum(weights[LONG_LAYER])
    other -= sum(weights[SHORT_LAYER])
    if other % 2:
        raise ValueError("fill edges must pair up into weight-2 columns")
    for _ in range(other // 2):
        plan.append(([], general, 2))
    return plan


def assign_layers(plan, weights, rng):
    room = [sum(w) for w in weights]
    layers_of = []
    for fixed, _, _ in plan:
        for layer in fixed:
            room[layer] -= 1
        layers_of.append(list(fixed))
    order = sorted(range(len(plan)), key=lambda c: (len(plan[c][1]), rng.random()))
    for column in order:
        _, allowed, extra = plan[column]
        for _ in range(extra):
            fits = [l for l in allowed if room[l] > 0 and l not in layers_of[column]]
            if not fits:
                return None
            most = max(room[l] for l in fits)
            layer = rng.choice([l for l in fits if room[l] == most])
            room[layer] -= 1
            layers_of[column].append(layer)
    return layers_of if not any(room) else None


def fill_rows(layers_of, weights, rng):
    """Rows of each layer, avoiding two rows that share two columns."""
    first = []
    count = 0
    for w in weights:
        first.append(count)
        count += len(w)
    rows = [[] for _ in range(count)]
    pairs = set()
    for layer in range(LAYERS):
        members = [c for c, ls in enumerate(layers_of) if layer in ls]
        rng.shuffle(members)
        for column in members:
            fits = []
            for index, weight in enumerate(weights[layer]):
                row = first[layer] + index
                if len(rows[row]) >= weight:
                    continue
                if any((min(column, other), max(column, other)) in pairs for other in rows[row]):
                    continue
                fits.append(row)
            if not fits:
                return None
            most = max(weights[layer][r - first[layer]] - len(rows[r]) for r in fits)
            row = rng.choice([r for r in fits if weights[layer][r - first[layer]] - len(rows[r]) == most])
            for other in rows[row]:
                pairs.add((min(column, other), max(column, other)))
            rows[row].append(column)
    order = [list(range(first[layer], first[layer] + len(weights[layer]))) for layer in range(LAYERS)]
    return rows, order


def build(rng):
    weights = layer_weights()
    plan = column_plan(weights)
    for _ in range(TRIES):
        layers_of = assign_layers(plan, weights, rng)
        if layers_of is None:
            continue
        made = fill_rows(layers_of, weights, rng)
        if made is None:
            continue
        rows, order = made
        col_rows = [[] for _ in plan]
        for row, columns in enumerate(rows):
            for column in columns:
                col_rows[column].append(row)
        return {"parity_rows": [], "info_rows": col_rows, "layers": order}, len(plan), len(rows)
    raise RuntimeError("squash code: no structure found")


def generate():
    rng = random.Random(SPEC["seed"])
    structure, n, mrows = build(rng)
    spec = dict(SPEC, n=n, mrows=mrows)
    return gen_codes.render(spec, structure, rng)


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the squashed-layer profile")
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent))
    args = parser.parse_args(argv)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / SPEC["file"]).write_text(generate())
    return 0


if __name__ == "__main__":
    sys.exit(main())
