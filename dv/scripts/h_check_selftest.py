#!/usr/bin/env python3
# =============================================================================
# h_check_selftest.py : H check against good, missing and corrupt lists
# =============================================================================

import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

import spb_code  # noqa: E402

PROFILE = ROOT / "dv" / "tests" / "cases" / "testcode.prof"


def words(prof, count, seed):
    """Encoded words of random info as decode and encode lines."""
    rng = np.random.default_rng(seed)
    m, kcols = prof["m"], prof["k"]
    lines = ["# op profile rv tag out_bits out codeword"]
    for index in range(count):
        codeword = spb_code.encode(prof, rng.integers(0, prof["q"], size=kcols))
        bits = spb_code.bits_from_symbols(codeword, m)
        symbols = bytes(codeword.astype(np.uint8)).hex()
        info = np.packbits(bits[:kcols * m], bitorder="little").tobytes().hex()
        lines.append(f"decode p0 0 0x{index:04x} {kcols * m} {info} {symbols}")
        tx = spb_code.puncture(prof, bits, 1)
        sent = np.packbits(tx, bitorder="little").tobytes().hex()
        lines.append(f"encode p0 1 0x{0x100 + index:04x} {tx.size} {sent} {symbols}")
    return lines


def flip(lines, line, field, byte):
    fields = lines[line].split()
    data = bytearray(bytes.fromhex(fields[field]))
    data[byte] ^= 1
    fields[field] = data.hex()
    changed = list(lines)
    changed[line] = " ".join(fields)
    return changed


def run(folder):
    result = subprocess.run([sys.executable, str(HERE / "h_check.py"), str(folder)], capture_output=True, text=True,
                            timeout=240)
    return result.returncode, (result.stdout + result.stderr).strip().splitlines()


def main():
    prof = spb_code.read_prof(PROFILE)
    good = words(prof, 3, 7)
    cases = [
        ("six good words", good, 0),
        ("no word list", None, 1),
        ("a list with no word", good[:1], 1),
        ("a codeword symbol changed", flip(good, 3, 6, 5), 1),
        ("an output bit changed", flip(good, 4, 5, 0), 1),
    ]
    failures = 0
    with tempfile.TemporaryDirectory() as temp:
        folder = Path(temp)
        shutil.copy(PROFILE, folder / "p0.prof")
        for name, lines, expect in cases:
            listing = folder / "words.txt"
            if listing.exists():
                listing.unlink()
            if lines is not None:
                listing.write_text("\n".join(lines) + "\n")
            code, output = run(folder)
            last = output[-1] if output else "no output"
            verdict = "passes" if code == 0 else "fails"
            if (code == 0) != (expect == 0):
                print(f"FAIL h_check_selftest: {name}: the check {verdict} ({last})")
                failures += 1
            else:
                print(f"h_check_selftest: {name}: the check {verdict} as it should ({last})")
    if failures:
        print(f"FAIL h_check_selftest: {failures} of {len(cases)} cases")
        return 1
    print(f"PASS h_check_selftest: {len(cases)} cases")
    return 0


if __name__ == "__main__":
    sys.exit(main())
