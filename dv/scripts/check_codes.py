#!/usr/bin/env python3
# =============================================================================
# check_codes.py : self-test of the test codes and references
# =============================================================================

import os

for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import importlib.util
import itertools
import sys
import tempfile
import time
import traceback
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
CASES = ROOT / "dv" / "tests" / "cases"
sys.path.insert(0, str(HERE))

import spb_code  # noqa: E402
import bp_ref  # noqa: E402

E_MAX = 2728
N_BITS_MAX = 4096
M_MAX = 512
ROWS_PER_LAYER = 8
DEP_DEPTH = 4

# Fixed parameters of every committed code
EXPECT = {
    "small64":        dict(m=6, n=32,  mrows=16,  nm=8,  budget=16, info=(2,), rows=(3, 4), layers="8", cycles=8),
    "testcode":       dict(m=6, n=256, mrows=128, nm=16, budget=32, info=(2,), rows=(3, 4), layers="8", cycles=10),
    "small256":       dict(m=8, n=32,  mrows=16,  nm=8,  budget=16, info=(2,), rows=(3, 4), layers="8", cycles=8),
    "gf256_n512":     dict(m=8, n=512, mrows=256, nm=16, budget=32, info=(2,), rows=(3, 4), layers="8", cycles=8),
    "gf64_n682_nm32": dict(m=6, n=682, mrows=341, nm=32, budget=64, info=(2,), rows=(3, 4), layers="8", cycles=8),
    "gf64_n682_w4":   dict(m=6, n=682, mrows=341, nm=32, budget=64, info=(4,), rows=range(2, 13), layers="8", cycles=8),
    "short256":       dict(m=8, n=16,  mrows=8,   nm=8,  budget=16, info=(2,), rows=(3, 4), layers="greedy", cycles=8),
    "rate56":         dict(m=6, n=90,  mrows=15,  nm=16, budget=32, info=(2,), rows=(11, 12), layers="short", cycles=4),
    "irregular_r5":   dict(m=6, n=136, mrows=56,  nm=8,  budget=16, info=(2, 4), rows=range(2, 13), layers="short", cycles=8),
    "gf64_n682_w4full": dict(m=6, n=682, mrows=341, nm=32, budget=64, cols=4, rows=(8,), layers="8", encodable=0),
}

failures = []


def report(name, ok, detail=""):
    text = f"{name}: {detail}" if detail else name
    if ok:
        print(f"PASS {text}", flush=True)
    else:
        print(f"FAIL {text}", flush=True)
        failures.append(name)


def run(name, function, *args):
    """Run one check; an exception is a failure, never a skip."""
    try:
        ok, detail = function(*args)
    except Exception as error:  # noqa: BLE001
        last = traceback.format_exc().strip().splitlines()[-1]
        ok, detail = False, f"{type(error).__name__}: {error} ({last})"
    report(name, ok, detail)


# -----------------------------------------------------------------------------
# Generator
# -----------------------------------------------------------------------------
def load_generator():
    spec = importlib.util.spec_from_file_location("gen_codes", CASES / "gen_codes.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def check_regenerated():
    generator = load_generator()
    with tempfile.TemporaryDirectory() as folder:
        if generator.main(["--out", folder]) != 0:
            return False, "generator returned non-zero"
        made = sorted(path.name for path in Path(folder).glob("*.prof"))
        expected = sorted(name + ".prof" for name in EXPECT)
        if made != expected:
            return False, f"generator wrote {made}"
        differ = []
        for name in made:
            committed = CASES / name
            if not committed.is_file():
                differ.append(f"{name} missing")
            elif committed.read_bytes() != (Path(folder) / name).read_bytes():
                differ.append(f"{name} differs")
        if differ:
            return False, ", ".join(differ)
    return True, f"{len(made)} files equal byte for byte"


# -----------------------------------------------------------------------------
# Structure
# -----------------------------------------------------------------------------
def column_rows(prof):
    rows_of = [[] for _ in range(prof["n"])]
    for index, row in enumerate(prof["rows"]):
        for col, _ in row:
            rows_of[col].append(index)
    return rows_of


def layer_of_rows(prof):
    layer = {}
    for index, rows in enumerate(prof["layers"]):
        for row in rows:
            layer[row] = index
    return layer


def layer_columns(prof):
    return [set(col for row in rows for col, _ in prof["rows"][row]) for rows in prof["layers"]]


def erasure_steps(prof, erased):
    """Step at which each erased column is recovered by erasure decoding."""
    unknown = set(erased)
    step = {}
    count = 0
    while unknown:
        count += 1
        found = set()
        for row in prof["rows"]:
            missing = [col for col, _ in row if col in unknown]
            if len(missing) == 1:
                found.add(missing[0])
        if not found:
            break
        for col in found:
            step[col] = count
        unknown -= found
    return step, unknown


def check_header(prof, expect):
    import galois
    problems = []
    for key in ("m", "n", "mrows", "nm", "budget"):
        if prof[key] != expect[key]:
            problems.append(f"{key} {prof[key]} != {expect[key]}")
    if prof["iters"] != 10:
        problems.append(f"iters {prof['iters']}")
    if prof["encodable"] != expect.get("encodable", 1):
        problems.append(f"encodable is {prof['encodable']}")
    poly = galois.Poly.Int(prof["poly"])
    if poly.degree != prof["m"] or not poly.is_primitive():
        problems.append(f"poly 0x{prof['poly']:X} is not primitive of degree {prof['m']}")
    if prof["n"] * prof["m"] > N_BITS_MAX or prof["mrows"] > M_MAX or prof["edges"] > E_MAX:
        problems.append(f"size beyond N.m {N_BITS_MAX}, M {M_MAX} or {E_MAX} edges")
    if not 8 <= prof["nm"] <= 32 or not prof["nm"] <= prof["budget"] <= 2 * prof["nm"]:
        problems.append("n_m or budget out of range")
    if not 1 <= prof["iters"] <= 63:
        problems.append("iters out of range")
    punct = prof["punct"]
    if punct != sorted(punct, reverse=True) or punct[3] != 0 or punct[0] > prof["mrows"] - 1:
        problems.append(f"punct {punct} not decreasing to 0 within M-1")
    if not prof["encodable"] and punct != [0, 0, 0, 0]:
        problems.append(f"punct {punct} on a profile without pivots")
    return not problems, "; ".join(problems) or (
        f"GF({prof['q']}) poly 0x{prof['poly']:X}, N {prof['n']}, M {prof['mrows']}, E {prof['edges']}")


def check_edges(prof):
    problems = []
    for index, row in enumerate(prof["rows"]):
        cols = [col for col, _ in row]
        if cols != sorted(set(cols)):
            problems.append(f"row {index} columns not ascending and distinct")
        for col, coef in row:
            if not 0 <= col < prof["n"]:
                problems.append(f"row {index} column {col} out of range")
            if not 1 <= coef < prof["q"]:
                problems.append(f"row {index} coefficient {coef} out of range")
    return not problems, "; ".join(problems[:4]) or "columns ascending, coefficients non-zero"


def check_layers(prof, expect):
    problems = []
    sizes = [len(rows) for rows in prof["layers"]]
    if min(sizes) < 1 or max(sizes) > ROWS_PER_LAYER:
        problems.append(f"layer sizes {sorted(set(sizes))}")
    for index, rows in enumerate(prof["layers"]):
        seen = set()
        for row in rows:
            cols = {col for col, _ in prof["rows"][row]}
            if seen & cols:
                problems.append(f"layer {index} shares column {min(seen & cols)}")
            seen |= cols

    rule = expect["layers"]
    if rule == "8":
        full = prof["mrows"] // ROWS_PER_LAYER
        want = [ROWS_PER_LAYER] * full + ([prof["mrows"] % ROWS_PER_LAYER] if prof["mrows"] % ROWS_PER_LAYER else [])
        if sizes != want:
            problems.append(f"layer sizes {sizes} not full layers of 8")
    elif rule == "short":
        if max(sizes) >= ROWS_PER_LAYER and prof["name"] == "rate56":
            problems.append("rate56 should need layers of fewer than 8 rows")
    elif rule == "greedy":
        # Repack rows in pivot order and compare
        pivot = spb_code.pivots(prof)
        order = sorted(range(prof["mrows"]), key=lambda row: pivot.index(row))
        sets = [{col for col, _ in prof["rows"][row]} for row in range(prof["mrows"])]
        packed, remaining = [], order
        while remaining:
            used, layer = set(), []
            for row in remaining:
                if len(layer) < ROWS_PER_LAYER and not used & sets[row]:
                    layer.append(row)
                    used |= sets[row]
            packed.append(layer)
            remaining = [row for row in remaining if row not in layer]
        if packed != prof["layers"]:
            problems.append("layers are not the greedy packing in pivot order")
        if max(sizes) >= ROWS_PER_LAYER:
            problems.append("rows fit in one layer of 8")
    return not problems, "; ".join(problems[:4]) or f"{len(sizes)} layers of {'/'.join(map(str, sorted(set(sizes))))} rows, disjoint"


def check_weights(prof, expect):
    problems = []
    kcols, n = prof["k"], prof["n"]
    weights = [len(rows) for rows in column_rows(prof)]
    info = sorted(set(weights[:kcols]))
    if not set(info) <= set(expect["info"]) or min(info) < 2 or max(info) > 4:
        problems.append(f"info column weights {info}")
    if any(w != 2 for w in weights[kcols:n - 1]) or weights[n - 1] != 1:
        problems.append("parity columns not weight 2 with a final column of weight 1")
    row_weights = [len(row) for row in prof["rows"]]
    if min(row_weights) < 2 or max(row_weights) > 12 or not set(row_weights) <= set(expect["rows"]):
        problems.append(f"row weights {sorted(set(row_weights))}")
    if tuple(expect["rows"]) in ((3, 4), (11, 12)) and sum(1 for w in row_weights if w == min(expect["rows"])) > 1:
        problems.append("more than one lighter row")
    histogram = {w: row_weights.count(w) for w in sorted(set(row_weights))}
    info_text = "/".join(map(str, info))
    return not problems, "; ".join(problems) or f"info columns weight {info_text}, rows {histogram}"


def check_weights_full(prof, expect):
    """Every column and every row at its one weight, E at the limit, and no
    two rows sharing more than one column."""
    problems = []
    col_weights = sorted({len(rows) for rows in column_rows(prof)})
    row_weights = sorted({len(row) for row in prof["rows"]})
    if col_weights != [expect["cols"]]:
        problems.append(f"column weights {col_weights}")
    if row_weights != list(expect["rows"]):
        problems.append(f"row weights {row_weights}")
    if prof["edges"] != E_MAX:
        problems.append(f"E {prof['edges']} is not {E_MAX}")
    shared = {}
    for rows in column_rows(prof):
        for pair in itertools.combinations(sorted(rows), 2):
            shared[pair] = shared.get(pair, 0) + 1
    most = max(shared.values(), default=0)
    if most > 1:
        problems.append(f"rows {max(shared, key=shared.get)} share {most} columns")
    return not problems, "; ".join(problems) or (
        f"every column weight {col_weights[0]}, every row weight {row_weights[0]}, E {prof['edges']}, "
        f"no two rows share two columns")


def check_null_space(prof):
    """The code has non-zero words, and random_codeword draws them."""
    GF = spb_code.gf(prof)
    H = spb_code.to_H(prof)
    basis = spb_code.null_space(prof)
    dimension = basis.shape[0]
    if dimension == 0:
        return False, "H has only the zero codeword"
    if np.any(H @ basis.T):
        return False, "a basis word fails H"
    if np.linalg.matrix_rank(basis) != dimension:
        return False, "basis words are dependent"
    words = [spb_code.random_codeword(prof, seed) for seed in (1, 2)]
    again = spb_code.random_codeword(prof, 1)
    if not np.array_equal(words[0], again):
        return False, "random_codeword differs for one seed"
    if np.array_equal(words[0], words[1]):
        return False, "random_codeword gives one word for two seeds"
    for word in words:
        if word.shape != (prof["n"],) or not np.any(word):
            return False, "random_codeword gave a zero or misshaped word"
        if np.any(H @ GF(word.astype(np.int64))) or np.any(spb_code.syndrome(prof, word)):
            return False, "random_codeword gave a word that fails H"
    broken = words[0].copy()
    broken[0] ^= 1
    if spb_code.check(prof, broken):
        return False, "check() accepts a corrupted word"
    return True, (f"null space of dimension {dimension} (rank H {prof['n'] - dimension}), "
                  f"2 random codewords satisfy H, corruption caught")


def check_pivots(prof):
    pivot = spb_code.pivots(prof)
    kcols = prof["k"]
    for offset, row in enumerate(pivot):
        col = kcols + offset
        later = [c for c, _ in prof["rows"][row] if c > col]
        if later:
            return False, f"pivot row of column {col} holds later column {later[0]}"
    return True, f"{len(pivot)} pivots, parity part lower-triangular"


def check_levels(prof):
    kcols, n = prof["k"], prof["n"]
    step, left = erasure_steps(prof, range(kcols, n))
    if left:
        return False, f"{len(left)} parity columns never recovered"
    levels = [step[col] for col in range(kcols, n)]
    if levels != sorted(levels):
        return False, "parity columns not in level order"
    first = levels.count(1)
    details = []
    for rv, count in enumerate(prof["punct"]):
        got, lost = erasure_steps(prof, range(kcols, kcols + count))
        if lost:
            return False, f"RV {rv} leaves {len(lost)} punctured columns unrecoverable"
        details.append(f"RV{rv} {count} in {max(got.values(), default=0)} step")
    if prof["punct"][0] != first:
        return False, f"RV 0 punctures {prof['punct'][0]}, level 1 has {first}"
    sizes = [levels.count(value) for value in range(1, max(levels) + 1)]
    return True, f"levels {sizes}, " + ", ".join(details)


def check_rank(prof):
    H = spb_code.to_H(prof)
    kcols = prof["k"]
    full = np.linalg.matrix_rank(H)
    part = np.linalg.matrix_rank(H[:, kcols:])
    ok = full == prof["mrows"] and part == prof["mrows"]
    return ok, f"rank H {full}, rank of parity part {part} of {prof['mrows']}"


def check_cycles(prof, limit):
    """No cycle of weight-2 columns through at most limit rows carries a
    codeword: the product of its coefficient ratios must differ from one."""
    mul, inv = spb_code.tables(prof)
    coef = {}
    for index, row in enumerate(prof["rows"]):
        for col, value in row:
            coef[index, col] = int(value)
    rows_of = column_rows(prof)
    links = {}
    for col, rows in enumerate(rows_of):
        if len(rows) == 2:
            links.setdefault(rows[0], []).append((rows[1], col))
            links.setdefault(rows[1], []).append((rows[0], col))

    count = bad = 0
    for start in sorted(links):
        stack = [(start, [start], [])]
        while stack:
            row, path, cols = stack.pop()
            for nxt, col in links.get(row, []):
                if cols and col == cols[-1]:
                    continue
                if nxt == start and len(path) >= 2 and cols[0] < col:
                    ring = cols + [col]
                    product = 1
                    for index, member in enumerate(path):
                        ratio = mul[coef[member, ring[index - 1]], inv[coef[member, ring[index]]]]
                        product = mul[product, ratio]
                    count += 1
                    bad += int(product == 1)
                elif nxt > start and nxt not in path and len(path) < limit:
                    stack.append((nxt, path + [nxt], cols + [col]))
    return bad == 0, f"{count} cycles through at most {limit} rows, {bad} carry a codeword"


def check_testcode_distance(prof):
    columns = layer_columns(prof)
    count = len(columns)
    if count != 16 or any(len(rows) != 8 for rows in prof["layers"]):
        return False, "expected 16 layers of 8 rows"
    worst = count
    for a, b in itertools.combinations(range(count), 2):
        gap = min(b - a, count - (b - a))
        if columns[a] & columns[b]:
            worst = min(worst, gap)
            if gap < 4:
                return False, f"layers {a} and {b} ({gap} apart) share column {min(columns[a] & columns[b])}"
    return True, f"closest layers sharing a column are {worst} apart (cyclic)"


def check_hazard_code(prof):
    columns = layer_columns(prof)
    problems = []
    weights = [len(rows) for rows in column_rows(prof)]
    layer0 = prof["layers"][0]
    if len(layer0) != 8 or any(len(prof["rows"][row]) != 12 for row in layer0):
        problems.append("layer 0 is not eight rows of weight 12")
    heavy = sum(1 for col in columns[0] if col < prof["k"] and weights[col] == 4)
    info0 = sum(1 for col in columns[0] if col < prof["k"])
    for index in range(1, 6):
        if any(not 2 <= len(prof["rows"][row]) <= 3 for row in prof["layers"][index]):
            problems.append(f"layer {index} rows not weight 2 or 3")
    for other in range(len(columns)):
        if other not in (0, 5) and columns[5] & columns[other]:
            problems.append(f"layer 5 shares with layer {other}")
    if not columns[5] & columns[0]:
        problems.append("layer 5 does not depend on layer 0")
    for index in range(1, 5):
        for other in range(0, 6):
            if other != index and columns[index] & columns[other]:
                problems.append(f"layer {index} shares with layer {other}")
    detail = (f"layer 0: 8 rows of weight 12, {heavy} of its {info0} info columns weight 4; "
              f"layer 5 shares {len(columns[5] & columns[0])} columns with layer 0 only, "
              f"{DEP_DEPTH + 1} layers later")
    return not problems, "; ".join(problems[:4]) or detail


# -----------------------------------------------------------------------------
# Encoder and bit helpers
# -----------------------------------------------------------------------------
def check_encoder(prof, rng):
    GF = spb_code.gf(prof)
    H = spb_code.to_H(prof)
    kcols = prof["k"]
    info = rng.integers(0, prof["q"], size=(4, kcols))
    words = spb_code.encode(prof, info)
    solve_parity = np.linalg.solve(H[:, kcols:], H[:, :kcols] @ GF(info.T))
    if not np.array_equal(np.array(solve_parity).T, words[:, kcols:]):
        return False, "pivot encoder disagrees with galois solve"
    if np.any(H @ GF(words.T.astype(np.int64))):
        return False, "H c != 0"
    if not all(spb_code.check(prof, word) for word in words):
        return False, "check() rejects a codeword"
    if np.any(spb_code.syndrome(prof, words)):
        return False, "table syndrome non-zero"
    broken = words[0].copy()
    broken[rng.integers(prof["n"])] ^= 1
    if spb_code.check(prof, broken):
        return False, "check() accepts a corrupted word"
    return True, "4 random words: pivot encoder equals galois solve, H c = 0, corruption caught"


def check_bits(prof, rng):
    m, n = prof["m"], prof["n"]
    word = spb_code.encode(prof, rng.integers(0, prof["q"], size=prof["k"]))
    bits = spb_code.bits_from_symbols(word, m)
    if bits.shape != (n * m,) or not np.array_equal(spb_code.symbols_from_bits(bits, m), word):
        return False, "bit round trip"
    j, i = n - 1, m - 1
    if bits[j * m + i] != (word[j] >> i) & 1:
        return False, "bit j*m+i is not bit i of symbol j"
    for rv in range(4):
        count = prof["punct"][rv]
        sent = spb_code.puncture(prof, bits, rv)
        if sent.size != (n - count) * m:
            return False, f"RV {rv} sends {sent.size} bits"
        cut = slice(prof["k"] * m, (prof["k"] + count) * m)
        if not np.array_equal(sent, np.delete(bits, np.arange(n * m)[cut])):
            return False, f"RV {rv} removes the wrong bits"
        llr = 1.0 - 2.0 * sent.astype(float)
        back = spb_code.depuncture(prof, llr, rv)
        if np.any(back[cut]) or not np.array_equal(np.delete(back, np.arange(n * m)[cut]), llr):
            return False, f"RV {rv} depuncture misplaces LLRs"
    return True, "bit order, puncture and depuncture for RV 0 to 3"


# -----------------------------------------------------------------------------
# Belief propagation
# -----------------------------------------------------------------------------
def check_node_exact(prof, rng):
    """FFT check node against enumeration over GF(q) for one row."""
    decoder = bp_ref.Decoder(prof)
    mul, _ = spb_code.tables(prof)
    q, degree = prof["q"], 3
    coefs = rng.integers(1, q, size=degree)
    probs = rng.random((1, degree, q)) ** 4
    probs /= probs.sum(axis=-1, keepdims=True)
    fast = decoder.check_edges(probs, coefs)[0]

    exact = np.zeros((degree, q))
    for target in range(degree):
        others = [e for e in range(degree) if e != target]
        # sum of h.x over the others must equal h_target.x_target
        conv = np.zeros(q)
        conv[0] = 1.0
        for e in others:
            spread = np.zeros(q)
            image = mul[coefs[e], np.arange(q)]
            for a in range(q):
                spread[np.arange(q) ^ image[a]] += conv * probs[0, e, a]
            conv = spread
        exact[target] = conv[mul[coefs[target], np.arange(q)]]
        exact[target] /= exact[target].sum()
    error = np.abs(fast - exact).max()
    return error < 1e-9, f"degree {degree} row, largest difference {error:.1e}"


def bp_run(prof_path, ebn0, frames, seed):
    result = bp_ref.run_chunk(str(prof_path), ebn0, frames, 10, seed, 0)
    return result["frame_errors"], result["frames"], result


def check_bp_high(prof_path):
    errors, frames, result = bp_run(prof_path, 6.0, 200, 11)
    mean = result["iterations"] / frames
    return errors == 0, f"6 dB: {errors} frame errors in {frames}, {mean:.2f} iterations on average"


def check_bp_low(prof_path, frames):
    errors, frames, result = bp_run(prof_path, -2.0, frames, 12)
    return errors > frames // 2, f"-2 dB: {errors} frame errors in {frames}"


def check_bp_claims(prof, rng):
    """Converged frames satisfy H, and an erased frame counts as an error."""
    decoder = bp_ref.Decoder(prof)
    m = prof["m"]
    word = spb_code.encode(prof, rng.integers(1, prof["q"], size=(1, prof["k"])))
    zero = np.zeros((1, prof["n"] * m))
    decisions, converged, iterations = decoder.decode(zero, 10)
    if converged[0]:
        return False, "zero-LLR frame claims convergence"
    if not np.any(decisions[0] != word[0]):
        return False, "zero-LLR frame decoded to the transmitted word"

    sigma = bp_ref.sigma_for(prof, 1.0)
    bits = spb_code.bits_from_symbols(word, m)
    received = (1.0 - 2.0 * bits) + sigma * rng.standard_normal((50, bits.shape[1]))
    decisions, converged, _ = decoder.decode(2.0 * received / sigma ** 2, 10)
    false_claims = sum(1 for index in np.flatnonzero(converged) if not spb_code.check(prof, decisions[index]))
    if false_claims:
        return False, f"{false_claims} converged frames fail H"
    return True, (f"zero-LLR frame not converged after {iterations[0]} iterations, counted as an error; "
                  f"{int(converged.sum())} of 50 frames at 1 dB converged, all satisfy H")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    start = time.monotonic()
    rng = np.random.default_rng(2024)
    run("codes_regenerated", check_regenerated)

    profs = {}
    for name in EXPECT:
        path = CASES / f"{name}.prof"
        try:
            profs[name] = spb_code.read_prof(path)
            report(f"{name}_parse", True, f"{len(profs[name]['edges_list'])} edges")
        except Exception as error:  # noqa: BLE001
            report(f"{name}_parse", False, str(error))

    for name, prof in profs.items():
        expect = EXPECT[name]
        run(f"{name}_header", check_header, prof, expect)
        run(f"{name}_edges", check_edges, prof)
        run(f"{name}_layers", check_layers, prof, expect)
        if not expect.get("encodable", 1):
            run(f"{name}_weights", check_weights_full, prof, expect)
            run(f"{name}_null_space", check_null_space, prof)
            continue
        run(f"{name}_weights", check_weights, prof, expect)
        run(f"{name}_pivots", check_pivots, prof)
        run(f"{name}_levels", check_levels, prof)
        run(f"{name}_rank", check_rank, prof)
        run(f"{name}_encoder", check_encoder, prof, rng)
        run(f"{name}_bits", check_bits, prof, rng)
        run(f"{name}_cycles", check_cycles, prof, expect["cycles"])
    if "testcode" in profs:
        run("testcode_layer_distance", check_testcode_distance, profs["testcode"])
    if "irregular_r5" in profs:
        run("irregular_r5_hazard", check_hazard_code, profs["irregular_r5"])

    for name in ("small64", "small256"):
        if name in profs:
            run(f"bp_check_node_{name}", check_node_exact, profs[name], rng)
    for name, low_frames in (("small64", 200), ("testcode", 100)):
        path = CASES / f"{name}.prof"
        run(f"bp_{name}_6dB", check_bp_high, path)
        run(f"bp_{name}_minus2dB", check_bp_low, path, low_frames)
        if name in profs:
            run(f"bp_{name}_claims", check_bp_claims, profs[name], rng)

    elapsed = time.monotonic() - start
    report("codes_selftest_time", elapsed < 60.0, f"{elapsed:.1f} s")
    if failures:
        print(f"codes_selftest: {len(failures)} checks failed")
        return 1
    print("PASS codes_selftest")
    return 0


if __name__ == "__main__":
    sys.exit(main())
