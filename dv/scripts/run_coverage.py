#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : coverage builds, runs, merge and report
# =============================================================================

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD_DIR = Path("build/cov")
DATA_DIR = BUILD_DIR / "dat"
LOG_DIR = BUILD_DIR / "logs"
MERGED = BUILD_DIR / "merged.dat"
RTL_DATA = BUILD_DIR / "rtl.dat"
ANNOTATED = BUILD_DIR / "annotated"
RTL_INFO = BUILD_DIR / "rtl.info"
SUMMARY = BUILD_DIR / "summary.txt"

TESTLIST = Path("dv/tests/testlist.txt")
COVER_POINTS = Path("dv/coverage/cover_points.txt")
EXCLUSIONS = Path("dv/coverage/exclusions.txt")
DUMP_SOURCES = [Path("dv/coverage/spb_cov_dump.sv"), Path("dv/coverage/spb_cov_dump.cpp")]
RTL_FILELISTS = [Path("rtl/spb_offload.f"), Path("rtl/spb_inline.f")]

GOAL = 90.0
CODE_TYPES = ("line", "branch")
CLONE = re.compile(r"__\w+$")
ANNOTATION_LINE = re.compile(r"all attached points covered\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)")
WROTE = re.compile(r"^coverage: wrote (\S+)\s*$", re.MULTILINE)
SUMMARY_LINE = re.compile(r"^\s*(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)", re.MULTILINE)

sys.path.insert(0, str(ROOT / "dv/scripts"))
import run_tests  # noqa: E402


# -----------------------------------------------------------------------------
# Input files
# -----------------------------------------------------------------------------
def read_cover_points(path, problems):
    points = []
    if not path.is_file():
        problems.append(f"{path}: missing")
        return points
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) != 2:
            problems.append(f"{path}:{number}: expected '<checker module> <cover label>'")
            continue
        points.append((fields[0], fields[1], number))
    if not points:
        problems.append(f"{path}: lists no cover points")
    return points


def read_exclusions(path, problems):
    exclusions = []
    if not path.is_file():
        problems.append(f"{path}: missing")
        return exclusions
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("|", 2)]
        place = re.fullmatch(r"(\S+):(\d+)", fields[0])
        if len(fields) != 3 or not place or not fields[1] or not fields[2]:
            problems.append(f"{path}:{number}: expected '<file>:<line> | <source line text> | <reason>'")
            continue
        source, line = Path(place.group(1)), int(place.group(2))
        if not source.is_file():
            problems.append(f"{path}:{number}: {source} not found")
            continue
        text = source.read_text().splitlines()
        if line > len(text) or text[line - 1].strip() != fields[1]:
            problems.append(f"{path}:{number}: {source}:{line} no longer reads '{fields[1]}'")
            continue
        exclusions.append({"file": str(source), "line": line, "reason": fields[2],
                           "where": f"{path}:{number}", "points": 0})
    return exclusions


def rtl_sources(problems):
    sources = []
    for filelist in RTL_FILELISTS:
        if not filelist.is_file():
            problems.append(f"{filelist}: missing")
            continue
        for raw in filelist.read_text().splitlines():
            text = raw.split("//", 1)[0].split("#", 1)[0].strip()
            if text.endswith(".sv") and text not in sources:
                sources.append(text)
    return sources


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def parse_data(path):
    """Points of a verilator_coverage data file as (fields, count)."""
    points = []
    for raw in path.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        key, _, count = raw[3:].rpartition("' ")
        fields = {}
        for item in key.split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        points.append((fields, int(count)))
    return points


def write_data(path, points):
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")


def tool(command, problems, what):
    try:
        result = subprocess.run([str(part) for part in command], capture_output=True, text=True)
    except OSError as error:
        problems.append(f"{what}: cannot start {command[0]}: {error}")
        return None
    if result.returncode != 0:
        problems.append(f"{what}: {command[0]} exited {result.returncode}: "
                        + (result.stderr or result.stdout).strip()[-300:])
        return None
    return result.stdout + result.stderr


# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------
def run_simulations(tests, options, problems):
    shutil.rmtree(DATA_DIR, ignore_errors=True)
    DATA_DIR.mkdir(parents=True)
    flags = ["--coverage-line", "--coverage-user", "+define+SPB_COV_TOP={top}"]
    flags += [str(ROOT / source) for source in DUMP_SOURCES]
    env = dict(os.environ)
    env.update({
        "SPB_BUILD_DIR": str(BUILD_DIR),
        "SPB_JOBS": str(options.build_jobs),
        "SPB_TOP_JOBS": str(options.top_jobs),
        "SPB_EXTRA_VFLAGS": " ".join(flags),
        "SPB_COV_DIR": str(ROOT / DATA_DIR),
    })
    names = "|".join(re.escape(test.name) for test in tests)
    command = [sys.executable, "dv/scripts/run_tests.py", "--filter", f"^(?:{names})$",
               "--jobs", str(options.jobs)]
    print(f"coverage: building and running {len(tests)} tests into {BUILD_DIR}", flush=True)
    returncode = subprocess.run(command, env=env).returncode
    if returncode != 0:
        problems.append(f"test run failed (exit {returncode}), see {LOG_DIR}")


def collect_data(tests, known, problems):
    summary = LOG_DIR / "results.json"
    categories = {}
    if summary.is_file():
        categories = {entry["name"]: entry["category"] for entry in json.loads(summary.read_text())["tests"]}
    else:
        problems.append(f"{summary}: missing")
    files = set()
    for test in tests:
        log = LOG_DIR / (test.name + ".log")
        written = WROTE.findall(log.read_text(errors="replace")) if log.is_file() else []
        present = [name for name in written if Path(name).is_file()]
        if not present:
            state = categories.get(test.name, "not run")
            # A known failure fails the test run no more than it fails here
            if test.name in known and state != "not run":
                print(f"note: {test.name}: no coverage data ({state}, listed as known failure)")
            else:
                problems.append(f"{test.name}: no coverage data ({state})")
        files.update(present)
        state = categories.get(test.name)
        if state not in (None, "pass") and test.name not in known:
            problems.append(f"{test.name}: {state} in the coverage run")
    return sorted(files)


def filter_points(points, exclusions, rtl_files):
    """RTL points, instances and builds merged, exclusions removed; checker
    cover points by (module, label)."""
    code = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        source = fields.get("f", "")
        if kind == "user" and source.startswith("dv/checkers/"):
            module = CLONE.sub("", fields.get("page", "").rpartition("/")[2])
            covers[(module, fields.get("o", ""))] += count
            continue
        if kind not in CODE_TYPES or source not in rtl_files:
            continue
        line = int(fields.get("l", "0"))
        hit = [rule for rule in exclusions if rule["file"] == source and rule["line"] == line]
        if hit:
            for rule in hit:
                rule["points"] += 1
            continue
        # The same source point from every build, hierarchy and parameter set
        # is one point. Verilator names a module's parameter sets page/module__Hz1
        # and so on.
        fields["page"] = CLONE.sub("", fields.get("page", ""))
        key = tuple((name, value) for name, value in fields.items() if name != "h")
        code[key] += count
    return code, covers


def report_files(code, rtl_files):
    totals = {kind: [0, 0] for kind in CODE_TYPES}
    per_file = defaultdict(lambda: {kind: [0, 0] for kind in CODE_TYPES})
    for key, count in code.items():
        fields = dict(key)
        entry = per_file[fields["f"]][fields["t"]]
        entry[1] += 1
        totals[fields["t"]][1] += 1
        if count > 0:
            entry[0] += 1
            totals[fields["t"]][0] += 1
    return per_file, totals


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def cell(pair):
    return f"{pair[0]:6d}/{pair[1]:<6d}{percent(pair):6.1f}%" if pair[1] else f"{'-':>21s}"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Coverage builds, runs and report.")
    parser.add_argument("--filter", help="only tests whose name matches this regular expression")
    parser.add_argument("--jobs", type=int, default=2, help="simulations at once (default 2)")
    parser.add_argument("--build-jobs", type=int, default=1, help="builds at once (default 1)")
    parser.add_argument("--top-jobs", type=int, default=2, help="compile jobs of a top build (default 2)")
    parser.add_argument("--report-only", action="store_true",
                        help="report on the data of the last run without building or running")
    options = parser.parse_args()
    os.chdir(ROOT)

    problems = []
    for path in DUMP_SOURCES:
        if not path.is_file():
            problems.append(f"{path}: missing")
    for program in ("verilator", "verilator_coverage"):
        if shutil.which(program) is None:
            problems.append(f"{program}: not on PATH")
    cover_points = read_cover_points(COVER_POINTS, problems)
    exclusions = read_exclusions(EXCLUSIONS, problems)
    rtl_files = rtl_sources(problems)
    tests, errors = run_tests.parse_testlist(TESTLIST)
    known, known_errors = run_tests.parse_known_failures(run_tests.KNOWN_FAILURES)
    problems += errors + known_errors
    tests = [test for test in tests if test.kind in ("tb", "top")]
    if options.filter:
        tests = [test for test in tests if re.search(options.filter, test.name)]
    if not tests:
        problems.append("no tests selected")
    if problems:
        return finish(problems)

    # Builds and runs. A report on an earlier run covers the tests it ran.
    if options.report_only:
        summary = LOG_DIR / "results.json"
        if summary.is_file():
            ran = {entry["name"] for entry in json.loads(summary.read_text())["tests"]}
            skipped = [test.name for test in tests if test.name not in ran]
            if skipped:
                print(f"note: {len(skipped)} tests of the list were not in the last run: {', '.join(skipped)}")
            tests = [test for test in tests if test.name in ran]
    else:
        run_simulations(tests, options, problems)
    data_files = collect_data(tests, known, problems)
    if not data_files:
        problems.append("no coverage data")
        return finish(problems)

    # Merge
    if tool(["verilator_coverage", "-write", MERGED] + data_files, problems, "merge") is None:
        return finish(problems)
    code, covers = filter_points(parse_data(MERGED), exclusions, set(rtl_files))
    write_data(RTL_DATA, [(dict(key), count) for key, count in sorted(code.items())])

    # Annotated sources and the tool's own totals
    shutil.rmtree(ANNOTATED, ignore_errors=True)
    output = tool(["verilator_coverage", "--annotate", ANNOTATED, "--annotate-all", "--annotate-min", "1",
                   RTL_DATA], problems, "annotate")
    tool(["verilator_coverage", "--write-info", RTL_INFO, RTL_DATA], problems, "lcov file")
    per_file, totals = report_files(code, rtl_files)

    lines = [f"{'file':40s} {'lines':>21s}  {'branches':>21s}"]
    for source in sorted(rtl_files):
        if source not in per_file:
            # Packages and purely structural modules hold no statements
            lines.append(f"{source:40s} {'no points':>21s}")
            continue
        lines.append(f"{source:40s} {cell(per_file[source]['line'])}  {cell(per_file[source]['branch'])}")
    lines.append(f"{'total':40s} {cell(totals['line'])}  {cell(totals['branch'])}")

    # Exclusions
    lines.append("")
    lines.append(f"exclusions: {sum(rule['points'] for rule in exclusions)} points by {len(exclusions)} entries")
    for rule in exclusions:
        if rule["points"] == 0:
            problems.append(f"{rule['where']}: exclusion matches no coverage point")

    # Cover points
    lines.append("")
    missed = 0
    for module, label, number in cover_points:
        if (module, label) not in covers:
            problems.append(f"{COVER_POINTS}:{number}: cover point {module}.{label} not in the coverage data")
            lines.append(f"cover {module}.{label}: absent")
            missed += 1
        elif covers[(module, label)] == 0:
            problems.append(f"cover point {module}.{label} not hit")
            lines.append(f"cover {module}.{label}: not hit")
            missed += 1
    lines.append(f"cover points: {len(cover_points) - missed} of {len(cover_points)} hit")

    # Totals against verilator_coverage's summary
    if output is not None:
        reported = {match[0]: (int(match[2]), int(match[3])) for match in SUMMARY_LINE.findall(output)}
        for kind in CODE_TYPES:
            if reported.get(kind) != tuple(totals[kind]):
                problems.append(f"{kind} totals {totals[kind]} differ from verilator_coverage's {reported.get(kind)}")
        source_lines = ANNOTATION_LINE.search(output)
        if source_lines:
            lines.append(f"source lines with every point hit: {source_lines.group(1)}% "
                         f"({source_lines.group(2)}/{source_lines.group(3)})")
    for kind in CODE_TYPES:
        if percent(totals[kind]) < GOAL:
            problems.append(f"{kind} coverage {percent(totals[kind]):.1f}% is under {GOAL:g}%")

    text = "\n".join(lines)
    print(text)
    SUMMARY.write_text(text + "\n")
    print(f"annotated sources in {ANNOTATED}, summary in {SUMMARY}")
    return finish(problems)


def finish(problems):
    for problem in problems:
        print(f"FAIL coverage: {problem}")
    if not problems:
        print("PASS coverage")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
