#!/usr/bin/env python3
# =============================================================================
# model_vs_galois.py : field arithmetic and encoder against galois
# =============================================================================

import subprocess
import sys
import tempfile
from pathlib import Path

import numpy as np

try:
    import galois
except ImportError:
    print("FAIL model_vs_galois: python package galois is not installed")
    sys.exit(1)

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "model_selftest"
CLI = BUILD / "model_cli"
CASES = ROOT / "dv" / "tests" / "cases"
SEEDS = (1, 2)

failures = 0


def fail(text):
    global failures
    failures += 1
    print(f"FAIL {text}")


def build_cli():
    BUILD.mkdir(parents=True, exist_ok=True)
    sources = sorted(str(path) for path in (ROOT / "dv" / "model").glob("*.cpp"))
    sources.append(str(ROOT / "dv" / "model" / "test" / "model_cli.cpp"))
    command = ["g++", "-O1", "-std=c++17", "-I", str(ROOT / "dv" / "model")] + sources + ["-o", str(CLI)]
    result = subprocess.run(command, capture_output=True, text=True, timeout=240)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        return False
    return True


def cli(*args):
    result = subprocess.run([str(CLI)] + [str(arg) for arg in args], capture_output=True, text=True, timeout=60)
    if result.returncode != 0:
        raise RuntimeError(f"model_cli {' '.join(map(str, args))}: {result.stderr.strip()}")
    return result.stdout


def keyed(text):
    values = {}
    for line in text.splitlines():
        parts = line.split(None, 1)
        if parts:
            values[parts[0]] = parts[1] if len(parts) > 1 else ""
    return values


# -----------------------------------------------------------------------------
# Field
# -----------------------------------------------------------------------------
def check_field(m, poly):
    # Pure Python arithmetic, because a compiled field class per polynomial
    # takes seconds to build
    field = galois.GF(2**m, irreducible_poly=poly, compile="python-calculate")
    q = 2**m
    lines = cli("gf", m, hex(poly)).splitlines()
    if lines[0] != "primitive 1":
        fail(f"gf {m} {poly:#x}: model says not primitive")
    table = np.array([[int(x) for x in line.split()[2:]] for line in lines[1:1 + q]])
    elements = field(np.arange(q))
    expect = np.array(elements[:, None] * elements[None, :])
    if table.shape != (q, q) or not np.array_equal(table, expect):
        fail(f"gf {m} {poly:#x}: multiplication table differs from galois")
    inverse = [int(x) for x in lines[1 + q].split()[2:]]
    if inverse != [int(x) for x in np.reciprocal(field(np.arange(1, q)))]:
        fail(f"gf {m} {poly:#x}: inverses differ from galois")


# The tables of every primitive polynomial, since a profile may name any of them
def check_fields(m):
    model = sorted(int(x, 16) for x in cli("prim", m).split())
    reference = sorted(int(p) for p in galois.primitive_polys(2, m))
    if model != reference:
        fail(f"gf {m}: primitive polynomials differ, model {model}, galois {reference}")
    for poly in reference:
        check_field(m, poly)
    return len(reference)


# -----------------------------------------------------------------------------
# Encoder
# -----------------------------------------------------------------------------
def read_prof(path):
    header = {}
    edges = []
    for raw in path.read_text().splitlines():
        tokens = raw.split("#", 1)[0].split()
        if not tokens:
            continue
        if tokens[0] == "e":
            edges.append(tuple(int(x, 0) for x in tokens[1:5]))
        elif tokens[0] == "punct":
            header["punct"] = [int(x, 0) for x in tokens[1:5]]
        elif tokens[0] != "name":
            header[tokens[0]] = int(tokens[1], 0)
    return header, edges


def check_encoder(path):
    header, edges = read_prof(path)
    if not header.get("encodable"):
        return 0
    m, n, mrows = header["m"], header["n"], header["mrows"]
    k = n - mrows
    # galois keeps one class per field, so the check of the tables above left
    # it in pure Python arithmetic
    field = galois.GF(2**m, irreducible_poly=header["poly"], compile="auto")
    h = field.Zeros((mrows, n))
    row = 0
    for col, coef, row_last, _ in edges:
        h[row, col] = coef
        row += row_last

    # Every codeword of the profile in one product and one solve, because
    # galois compiles each new shape of matrix operation
    names, infos, codes, txs, columns = [], [], [], [], []
    for rv in range(4):
        for seed in SEEDS:
            out = keyed(cli("encode", path, rv, seed))
            names.append((rv, f"{path.name} RV {rv} seed {seed}"))
            infos.append([int(b) for b in out["info"]])
            codes.append([int(b) for b in out["codeword"]])
            txs.append([int(b) for b in out["tx"]])
            columns.append([sum(codes[-1][v * m + i] << i for i in range(m)) for v in range(n)])
    words = field(np.array(columns).T)
    syndromes = h @ words
    parity = np.linalg.solve(h[:, k:], -(h[:, :k] @ words[:k]))

    for index, (rv, name) in enumerate(names):
        code = codes[index]
        if code[:k * m] != infos[index]:
            fail(f"encode {name}: not systematic")
        if np.any(syndromes[:, index]):
            fail(f"encode {name}: H.c is not zero")
        if list(map(int, parity[:, index])) != columns[index][k:]:
            fail(f"encode {name}: parity differs from the galois solution")
        punct = header["punct"][rv]
        kept = [b for v in range(n) if not (k <= v < k + punct) for b in code[v * m:(v + 1) * m]]
        if txs[index] != kept:
            fail(f"encode {name}: transmitted bits are not the punctured codeword")
    checked = len(names)

    # Noise-free unpunctured decode
    out = keyed(cli("encode", path, 3, 9))
    with tempfile.NamedTemporaryFile("w", suffix=".llr", delete=False) as handle:
        handle.write(" ".join("-40" if b == "1" else "40" for b in out["tx"]))
        llr_path = handle.name
    try:
        result = keyed(cli("decode", path, llr_path, 3))
    finally:
        Path(llr_path).unlink()
    if header["punct"][3] == 0 and (result.get("status") != "CONVERGED" or result.get("iters") != "1"
                                    or result.get("info") != out["info"]):
        fail(f"decode {path.name}: noise-free frame gives {result.get('status')} in {result.get('iters')}")
    return checked


def main():
    if not build_cli():
        print("FAIL model_vs_galois: model_cli build failed")
        return 1
    try:
        fields = check_fields(6) + check_fields(8)
        print(f"model_vs_galois: tables of {fields} primitive polynomials checked")
        profiles = sorted(CASES.glob("*.prof"))
        if not profiles:
            fail(f"model_vs_galois: no profiles in {CASES.relative_to(ROOT)}")
        total = 0
        for path in profiles:
            total += check_encoder(path)
        print(f"model_vs_galois: {total} codewords of {len(profiles)} profiles checked")
    except (RuntimeError, KeyError, ValueError, subprocess.TimeoutExpired) as error:
        fail(f"model_vs_galois: {error}")
    if failures:
        print(f"FAIL model_vs_galois: {failures} check(s) failed")
        return 1
    print("PASS model_vs_galois")
    return 0


if __name__ == "__main__":
    sys.exit(main())
