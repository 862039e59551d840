#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : merge and report the coverage of the last test run
# =============================================================================

import json
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD_DIR = Path(os.environ.get("SPB_BUILD_DIR", "build"))
DATA_DIR = BUILD_DIR / "coverage"
RESULTS = BUILD_DIR / "logs/results.json"
COVER_POINTS = Path("dv/coverage/cover_points.txt")
EXCLUSIONS = Path("dv/coverage/coverage.vlt")
GOAL = 90.0

sys.path.insert(0, str(ROOT / "dv/scripts"))
import run_tests  # noqa: E402

EXCLUSION = re.compile(r'coverage_off -file "\*([^"]+)" -lines (\d+)\s+// (.+)')
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\((\d+)/(\d+)\)", re.MULTILINE)


def coverage(*arguments):
    result = subprocess.run(["verilator_coverage", *map(str, arguments)], capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"FAIL coverage: verilator_coverage {arguments[0]} failed: {result.stderr.strip()[-300:]}")
    return result.stdout


def points(path):
    """(fields, count) of every point of a data file."""
    for raw in path.read_text(errors="replace").splitlines():
        if raw.startswith("C '"):
            key, _, count = raw[3:].rpartition("' ")
            yield dict(item.split("\x02", 1) for item in key.split("\x01")[1:]), int(count)


def main():
    os.chdir(ROOT)
    problems = []

    # Data of every simulation test of the last run
    tests, errors = run_tests.parse_testlist(run_tests.TESTLIST)
    problems += errors
    verdicts = {}
    if RESULTS.is_file():
        verdicts = {test["name"]: test["verdict"] for test in json.loads(RESULTS.read_text())["tests"]}
    files = []
    for test in tests:
        if test["kind"] in ("py", "tbm"):
            continue
        data = DATA_DIR / (test["name"] + ".dat")
        if data.is_file():
            files.append(data)
        elif verdicts.get(test["name"]) == "KNOWN":
            print(f"note: {test['name']} left no coverage data (known failure)")
        else:
            problems.append(f"{test['name']}: no coverage data ({verdicts.get(test['name'], 'not run')})")
    if not files:
        problems.append("no coverage data, run make test first")
        return finish(problems)

    # Exclusions must still sit on their lines
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if raw.startswith("coverage_off"):
            match = EXCLUSION.fullmatch(raw.strip())
            lines = Path(match[1]).read_text().splitlines() if match and Path(match[1]).is_file() else []
            if not match or int(match[2]) > len(lines) or lines[int(match[2]) - 1].strip() != match[3].strip():
                problems.append(f"{EXCLUSIONS}:{number}: the excluded line no longer reads as given")

    # Merge, then count every RTL point once per source location by dropping
    # the hierarchy and parameter-set names that tell the builds apart
    merged = DATA_DIR / "merged.dat"
    coverage("--write", merged, *files)
    rtl = DATA_DIR / "rtl_points.dat"
    covers = defaultdict(int)
    with open(rtl, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points(merged):
            page = re.sub(r"__\w+$", "", fields.get("page", ""))
            if fields["t"] == "user" and fields["f"].startswith("dv/checkers/"):
                covers[(page.rpartition("/")[2], fields["o"])] += count
            elif fields["t"] in ("line", "branch") and fields["f"].startswith("rtl/"):
                fields.pop("h", None)
                fields["page"] = page
                out.write("C '" + "".join(f"\x01{name}\x02{value}" for name, value in fields.items()) + f"' {count}\n")
    coverage("--write", DATA_DIR / "rtl.dat", rtl)
    coverage("--write-info", DATA_DIR / "rtl.info", DATA_DIR / "rtl.dat")
    coverage("--annotate", DATA_DIR / "annotated", "--annotate-min", "1", DATA_DIR / "rtl.dat")
    summary = coverage("--report", "summary", DATA_DIR / "rtl.dat")
    figures = {kind: (float(percent), hit, total) for kind, percent, hit, total in SUMMARY.findall(summary)}
    for kind in ("line", "branch"):
        if kind not in figures:
            problems.append(f"no {kind} figure in the verilator_coverage summary")
            continue
        percent, hit, total = figures[kind]
        print(f"RTL {kind} coverage: {percent:.1f}% ({hit}/{total}), target {GOAL:g}%")
        if percent < GOAL:
            problems.append(f"{kind} coverage {percent:.1f}% is under {GOAL:g}%")

    # Cover points of the test plan. A point marked "known:" is a listed miss:
    # it is reported, does not fail the run, and is reported again once hit.
    listed = 0
    hit = 0
    for number, raw in enumerate(COVER_POINTS.read_text().splitlines(), start=1):
        text, _, known = raw.split("#", 1)[0].partition("known:")
        fields = text.split()
        if not fields:
            continue
        listed += 1
        if len(fields) != 2 or (known.strip() == "" and "known:" in raw.split("#", 1)[0]):
            problems.append(f"{COVER_POINTS}:{number}: expected '<checker module> <cover label> [known: <reason>]'")
            continue
        name = f"{fields[0]}.{fields[1]}"
        if tuple(fields) not in covers:
            problems.append(f"cover point {name} is not in the coverage data")
        elif covers[tuple(fields)] > 0:
            hit += 1
            if known:
                print(f"NOTE coverage: known miss {name} is hit, its known: reason can be removed")
        elif known:
            print(f"KNOWN coverage: cover point {name} not hit ({known.strip()})")
        else:
            problems.append(f"cover point {name} not hit")
    print(f"cover points: {hit} of {listed} hit")
    print(f"annotated sources in {DATA_DIR / 'annotated'}, lcov data in {DATA_DIR / 'rtl.info'}")
    return finish(problems)


def finish(problems):
    for problem in problems:
        print(f"FAIL coverage: {problem}")
    print("FAIL coverage" if problems else "PASS coverage")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
