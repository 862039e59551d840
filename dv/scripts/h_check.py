#!/usr/bin/env python3
# =============================================================================
# h_check.py : converged frames and encoder outputs against H
# =============================================================================

import argparse
import os
import sys
from pathlib import Path

for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import spb_code  # noqa: E402


def fail(text):
    print(f"FAIL h_check: {text}")
    return 1


def unpack(text, count):
    data = bytes.fromhex(text) if text != "-" else b""
    if len(data) * 8 < count:
        raise ValueError(f"{count} bits announced, {len(data) * 8} given")
    bits = np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little")
    return bits[:count]


def syndromes_of(prof, symbols):
    """H.c over GF(2^m) of every word (one a row), products and sums by galois.

    The field runs in galois's python-calculate mode and multiplies only the
    edges of H, because compiling the field and a matrix product with numba
    took about 7 s of CPU time in every test that checks a word.
    """
    import galois

    GF = galois.GF(2 ** prof["m"], irreducible_poly=prof["poly"], compile="python-calculate")
    rows = [row for row in prof["rows"] if row]
    columns = [column for row in rows for column, _ in row]
    coefficients = GF([coefficient for row in rows for _, coefficient in row])
    starts = np.cumsum([0] + [len(row) for row in rows[:-1]])
    products = GF(symbols[:, columns]) * coefficients
    return np.array(np.add.reduceat(products, starts, axis=1))


def read_words(path):
    """Words of the list, grouped by profile name."""
    words = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) != 7 or fields[0] not in ("decode", "encode"):
            raise ValueError(f"{path.name}:{number}: cannot parse '{raw.strip()}'")
        op, name, rv, tag, out_bits, out, codeword = fields
        words.setdefault(name, []).append({
            "op": op, "rv": int(rv), "tag": tag, "out_bits": int(out_bits), "out": out,
            "symbols": np.frombuffer(bytes.fromhex(codeword), dtype=np.uint8).astype(np.int64),
            "line": number,
        })
    return words


def main(argv=None):
    parser = argparse.ArgumentParser(description="check recorded codewords against H with galois")
    parser.add_argument("folder", help="folder with words.txt and the profiles it names")
    args = parser.parse_args(argv)

    folder = Path(args.folder)
    listing = folder / "words.txt"
    if not listing.is_file():
        return fail(f"{listing} not found")
    try:
        import galois  # noqa: F401
    except ImportError:
        return fail("python package galois is not installed")

    try:
        groups = read_words(listing)
    except ValueError as error:
        return fail(str(error))
    total = sum(len(group) for group in groups.values())
    if total == 0:
        return fail(f"{listing} holds no word")

    counts = {"decode": 0, "encode": 0}
    bad = 0
    for name, group in sorted(groups.items()):
        try:
            prof = spb_code.read_prof(folder / f"{name}.prof")
        except (OSError, ValueError) as error:
            return fail(f"profile {name}: {error}")

        for word in group:
            if word["symbols"].size != prof["n"]:
                return fail(f"line {word['line']}: {word['symbols'].size} symbols, profile {name} has N = {prof['n']}")
            if word["symbols"].max(initial=0) >= prof["q"]:
                return fail(f"line {word['line']}: a symbol is outside GF(2^{prof['m']})")
        syndromes = syndromes_of(prof, np.stack([word["symbols"] for word in group]))

        m, kcols = prof["m"], prof["k"]
        for word, syndrome in zip(group, syndromes):
            where = f"{word['op']} tag {word['tag']} on {name} (GF(2^{m}), N {prof['n']})"
            if np.any(syndrome):
                print(f"FAIL h_check: {where}: {int(np.count_nonzero(syndrome))} rows of H.c are not zero")
                bad += 1
                continue

            # The output the design gave must be the one this codeword implies
            bits = spb_code.bits_from_symbols(word["symbols"], m)
            if word["op"] == "decode":
                implied = bits[:kcols * m]
            else:
                implied = spb_code.puncture(prof, bits, word["rv"])
            try:
                out = unpack(word["out"], word["out_bits"])
            except ValueError as error:
                return fail(f"line {word['line']}: {error}")
            if out.size != implied.size or np.any(out != implied):
                print(f"FAIL h_check: {where}: the output bits are not those of the codeword")
                bad += 1
                continue
            counts[word["op"]] += 1

    if bad:
        print(f"FAIL h_check: {bad} of {total} words fail")
        return 1
    print(f"PASS h_check: {counts['decode']} converged frames and {counts['encode']} encoder outputs satisfy "
          f"H.c = 0 over GF(2^m) ({len(groups)} profiles)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
