#!/usr/bin/env python3
# =============================================================================
# check_codes.py : reference encoder of the test codes against galois
# =============================================================================

import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
CASES = HERE.parents[1] / "dv/tests/cases"
WORDS = 4
sys.path.insert(0, str(HERE))

import spb_code  # noqa: E402


def check(prof, rng):
    """Empty when every encoded word satisfies H and equals galois's solve."""
    field = spb_code.gf(prof)
    parity_check = spb_code.to_H(prof)
    k = prof["k"]
    info = rng.integers(0, prof["q"], size=(WORDS, k))
    words = spb_code.encode(prof, info)
    if np.any(parity_check @ field(words.T.astype(np.int64))):
        return "an encoder output fails H"
    solved = np.linalg.solve(parity_check[:, k:], parity_check[:, :k] @ field(info.T))
    if not np.array_equal(np.array(solved).T, words[:, k:]):
        return "the parity differs from galois's solve of H"
    return ""


def recovery_steps(prof, count):
    """Erasure recovery of parity columns K..K+count-1: the step at which each
    column is recovered, or None when a set of them is never recovered."""
    rows, row = [], []
    for col, _, row_last, _ in prof["edges_list"]:
        row.append(col)
        if row_last:
            rows.append(row)
            row = []
    erased = set(range(prof["k"], prof["k"] + count))
    steps = {}
    step = 0
    while erased:
        step += 1
        found = {col for row in rows for col in row if col in erased and sum(c in erased for c in row) == 1}
        if not found:
            return None
        steps.update((col, step) for col in found)
        erased -= found
    return steps


def check_puncturing(prof):
    """Empty when every redundancy version punctures 1-step recoverable
    columns and every longer run of punctured parity columns, up to M - 1,
    is k-step recoverable."""
    for rv, count in enumerate(prof["punct"]):
        steps = recovery_steps(prof, count)
        if steps is None or any(step > 1 for step in steps.values()):
            return f"RV {rv} punctures columns that are not 1-step recoverable"
    for count in range(1, prof["mrows"]):
        if recovery_steps(prof, count) is None:
            return f"the first {count} parity columns are not k-step recoverable"
    return ""


def main():
    rng = np.random.default_rng(2024)
    failed = 0
    paths = sorted(CASES.glob("*.prof"))
    for path in paths:
        try:
            prof = spb_code.read_prof(path)
            problem = "" if prof.get("encodable", 1) == 0 else check(prof, rng) or check_puncturing(prof)
        except Exception as error:  # noqa: BLE001
            problem = f"{type(error).__name__}: {error}"
        if problem:
            print(f"FAIL {path.stem}: {problem}")
            failed += 1
        elif prof.get("encodable", 1) == 0:
            print(f"note {path.stem}: not encodable, no encoder check")
        else:
            print(f"{path.stem}: {WORDS} encoder outputs satisfy H and equal galois's solve, punctured columns "
                  "recoverable")
    if failed or not paths:
        print(f"FAIL codes_selftest: {failed} of {len(paths)} codes failed")
        return 1
    print("PASS codes_selftest")
    return 0


if __name__ == "__main__":
    sys.exit(main())
