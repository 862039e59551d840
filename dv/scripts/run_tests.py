#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the test list
# =============================================================================

import argparse
import concurrent.futures
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TESTLIST = Path("dv/tests/testlist.txt")
KNOWN_FAILURES = Path("dv/tests/known_failures.txt")
# SPB_BUILD_DIR lets several checkouts or users build side by side
BUILD_DIR = Path(os.environ.get("SPB_BUILD_DIR", "build"))
LOG_DIR = BUILD_DIR / "logs"

DEFAULT_TIMEOUT = 300.0
BUILD_TIMEOUT = 3600.0
DEFAULT_BUILD_JOBS = 4
TOP_COMPILE_JOBS = int(os.environ.get("SPB_TOP_JOBS", "4"))
TB_COMPILE_JOBS = 2
TOPS = ("offload", "inline")

SIM_FLAGS = [
    "-Wno-fatal",
    "--assert",
    "--x-initial", "unique",
    "--x-assign", "unique",
    "-O2",
    "-MAKEFLAGS", "OPT_FAST=-O2",
    "-MAKEFLAGS", "OPT_SLOW=-O1",
    "-MAKEFLAGS", "OPT_GLOBAL=-O2",
    "-j", "2",
    # Verilator otherwise joins the generated C++ into one file per compile
    # job, and the joined files of the tops take over an hour to compile
    "--output-groups", "0",
]


def extra_flags(top):
    """Verilator options from SPB_EXTRA_VFLAGS (coverage builds, for example),
    with {top} standing for the build's top module."""
    return [flag.replace("{top}", top) for flag in shlex.split(os.environ.get("SPB_EXTRA_VFLAGS", ""))]


# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
@dataclass
class Test:
    name: str
    kind: str
    target: str
    seed: str = ""
    args: list = field(default_factory=list)
    timeout: float = DEFAULT_TIMEOUT
    line: int = 0

    @property
    def build(self):
        if self.kind == "tb":
            return "tb/" + self.target
        if self.kind == "top":
            return "top/" + self.target
        return None


def strip_comment(text):
    tokens = []
    for token in shlex.split(text, comments=False, posix=True):
        if token.startswith("#"):
            break
        tokens.append(token)
    return tokens


def parse_testlist(path):
    tests = []
    errors = []
    if not path.is_file():
        return tests, [f"{path}: missing"]

    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        where = f"{path}:{number}"
        try:
            tokens = strip_comment(raw)
        except ValueError as error:
            errors.append(f"{where}: {error}")
            continue
        if not tokens:
            continue

        timeout = DEFAULT_TIMEOUT
        rest = []
        bad = None
        for token in tokens:
            if token.startswith("timeout="):
                try:
                    timeout = float(token.split("=", 1)[1])
                except ValueError:
                    bad = f"bad timeout '{token}'"
                if timeout <= 0:
                    bad = f"bad timeout '{token}'"
            else:
                rest.append(token)
        if bad:
            errors.append(f"{where}: {bad}")
            continue
        if len(rest) < 3:
            errors.append(f"{where}: expected '<name> <tb|top|py> <target> ...'")
            continue

        name, kind, target, args = rest[0], rest[1], rest[2], rest[3:]
        if not re.fullmatch(r"[A-Za-z0-9_.-]+", name):
            errors.append(f"{where}: bad test name '{name}'")
            continue

        if kind in ("tb", "top"):
            if not args or not re.fullmatch(r"\d+", args[0]):
                errors.append(f"{where}: {kind} test '{name}' needs a numeric seed")
                continue
            if kind == "top" and target not in TOPS:
                errors.append(f"{where}: top must be one of {', '.join(TOPS)}")
                continue
            if kind == "tb" and not re.fullmatch(r"[A-Za-z0-9_]+", target):
                errors.append(f"{where}: bad unit name '{target}'")
                continue
            tests.append(Test(name, kind, target, args[0], args[1:], timeout, number))
        elif kind == "py":
            tests.append(Test(name, kind, target, "", args, timeout, number))
        else:
            errors.append(f"{where}: unknown kind '{kind}'")
            continue

    seen = {}
    for test in tests:
        if test.name in seen:
            errors.append(f"{path}:{test.line}: test '{test.name}' repeats line {seen[test.name]}")
        else:
            seen[test.name] = test.line
    return tests, errors


def parse_known_failures(path):
    known = {}
    errors = []
    if not path.is_file():
        return known, errors
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            errors.append(f"{path}:{number}: known failure '{parts[0]}' has no reason")
            continue
        known[parts[0]] = parts[1].strip()
    return known, errors


# -----------------------------------------------------------------------------
# Process control
# -----------------------------------------------------------------------------
def run_logged(command, log_path, timeout, cwd=None):
    """Run a command in its own process group, log its output, return
    (returncode or None on time-out, output text, seconds)."""
    start = time.monotonic()
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(str(part)) for part in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(
                [str(part) for part in command],
                cwd=cwd,
                stdout=subprocess.PIPE,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                start_new_session=True,
            )
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return -1, f"cannot start: {error}", time.monotonic() - start
        try:
            output, _ = process.communicate(timeout=timeout)
            returncode = process.returncode
        except subprocess.TimeoutExpired:
            kill_group(process)
            output, _ = process.communicate()
            returncode = None
        text = output.decode("utf-8", errors="replace")
        log.write(text)
        if returncode is None:
            log.write(f"\n*** timed out after {timeout:g} s\n")
    return returncode, text, time.monotonic() - start


def kill_group(process):
    for sig in (signal.SIGTERM, signal.SIGKILL):
        try:
            os.killpg(process.pid, sig)
        except ProcessLookupError:
            return
        try:
            process.wait(timeout=5)
            return
        except subprocess.TimeoutExpired:
            continue


# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
@dataclass
class Build:
    key: str
    binary: Path = None
    command: list = None
    problem: str = ""
    ok: bool = False
    seconds: float = 0.0
    log: Path = None


def read_flags(path):
    if not path.is_file():
        return []
    flags = []
    for raw in path.read_text().splitlines():
        flags += strip_comment(raw)
    return flags


def hierarchical_command(top, mdir, arguments, compile_jobs):
    """Shell command of a hierarchical build (units listed in a hier.vlt are
    verilated on their own and shared by their instances). Verilator's own
    make rules regenerate a unit twice at once under -j, so the verilation
    runs serially and only the C++ compile runs in parallel."""
    verilate = ["verilator", "--cc", "--exe", "--hierarchical"]
    make_arguments = []
    index = 0
    while index < len(arguments):
        if arguments[index] == "-MAKEFLAGS":
            make_arguments.append(arguments[index + 1])
            index += 2
        elif arguments[index] == "-j":
            index += 2
        else:
            verilate.append(arguments[index])
            index += 1
    make = ["make", "-C", str(mdir), "-f", "V" + top + "_hier.mk"]
    steps = [
        verilate,
        make + ["-j", "1", "hier_verilation"],
        make + ["-j", str(compile_jobs), "hier_build"] + make_arguments,
    ]
    return ["bash", "-c", " && ".join(shlex.join(step) for step in steps)]


def plan_build(key):
    kind, target = key.split("/", 1)
    build = Build(key)
    build.log = LOG_DIR / ("build_" + key.replace("/", "_") + ".log")
    mdir = BUILD_DIR / kind / target

    if kind == "tb":
        unit_dir = Path("dv/tb") / target
        top = "tb_" + target
        filelist = unit_dir / "files.f"
        if not filelist.is_file():
            build.problem = f"build missing: {filelist} not found"
            return build
        sources = sorted(str(path) for path in unit_dir.glob("*.cpp"))
        if sources:
            mode = ["--cc", "--exe", "--build"]
        else:
            # --binary turns timing on by itself, so it is turned off here. A
            # testbench with delays asks for --timing in its flags or file list.
            mode = ["--binary", "--no-timing"]
        arguments = (
            SIM_FLAGS
            + ["--top-module", top, "-Mdir", str(mdir)]
            + ["-CFLAGS", "-I" + str(ROOT / "dv/model"), "-CFLAGS", "-I" + str(ROOT / "dv/tb/common")]
            + read_flags(unit_dir / "flags")
            + ["-f", str(filelist)]
            + extra_flags(top)
            + sources
        )
        hier = unit_dir / "hier.vlt"
        if sources and hier.is_file():
            build.command = hierarchical_command(top, mdir, arguments + [str(hier)], TB_COMPILE_JOBS)
        else:
            build.command = ["verilator"] + mode + arguments
        build.binary = mdir / ("V" + top)
        return build

    top = "spb_" + target
    filelist = Path("rtl") / (top + ".f")
    sources = sorted(str(path) for path in Path("dv/harness").glob("*.cpp"))
    if not sources:
        build.problem = "build missing: dv/harness has no C++ sources"
        return build
    if not filelist.is_file():
        build.problem = f"build missing: {filelist} not found"
        return build
    sources += sorted(str(path) for path in Path("dv/model").glob("*.cpp"))
    # Binds to a module absent from a build do not elaborate, so each build
    # may have its own checker list
    checkers = Path("dv/checkers") / ("checkers_" + target + ".f")
    if not checkers.is_file():
        checkers = Path("dv/checkers/checkers.f")
    include = []
    for folder in ("dv/model", "dv/harness", "sw"):
        include += ["-CFLAGS", "-I" + str(ROOT / folder)]
    # The lane units listed in dv/harness/hier.vlt are compiled once and shared
    # by their instances. The tops compile at -O1 (gcc takes many times longer
    # at -O2 on the large model) and their one-time settle and construction
    # code without optimization. None of this changes behaviour.
    arguments = (
        SIM_FLAGS
        + ["-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
        + ["--top-module", top, "-Mdir", str(mdir)]
        + include
        + ["-CFLAGS", "-DSPB_BUILD_" + target.upper()]
        + read_flags(Path("dv/harness/flags"))
        + ["dv/harness/hier.vlt", "-f", str(filelist)]
        + (["-f", str(checkers)] if checkers.is_file() else [])
        + extra_flags(top)
        + sources
    )
    build.command = hierarchical_command(top, mdir, arguments, TOP_COMPILE_JOBS)
    build.binary = mdir / ("V" + top)
    return build


def run_build(build):
    if build.problem:
        build.log.parent.mkdir(parents=True, exist_ok=True)
        build.log.write_text(build.problem + "\n")
        return build
    build.binary.parent.mkdir(parents=True, exist_ok=True)
    returncode, text, build.seconds = run_logged(build.command, build.log, BUILD_TIMEOUT)
    if returncode is None:
        build.problem = f"build timed out after {BUILD_TIMEOUT:g} s (see {build.log})"
    elif returncode != 0:
        first = next((line for line in text.splitlines() if "%Error" in line or "error:" in line), "")
        build.problem = f"build failed (see {build.log})" + (f": {first.strip()}" if first else "")
    elif not build.binary.is_file():
        build.problem = f"build failed: {build.binary} not produced (see {build.log})"
    else:
        build.ok = True
    return build


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@dataclass
class Result:
    test: Test
    category: str
    reason: str = ""
    seconds: float = 0.0
    log: Path = None


def test_command(test):
    if test.kind == "tb":
        binary = BUILD_DIR / "tb" / test.target / ("Vtb_" + test.target)
        return [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"] + test.args
    if test.kind == "top":
        binary = BUILD_DIR / "top" / test.target / ("Vspb_" + test.target)
        return [str(binary), "--test", test.name, "--seed", test.seed] + test.args
    return [sys.executable, test.target] + test.args


def run_test(test, builds):
    log = LOG_DIR / (test.name + ".log")
    if test.build:
        build = builds[test.build]
        if not build.ok:
            log.parent.mkdir(parents=True, exist_ok=True)
            log.write_text(build.problem + "\n")
            return Result(test, "build", build.problem, 0.0, log)
    elif not Path(test.target).is_file():
        log.parent.mkdir(parents=True, exist_ok=True)
        log.write_text(f"{test.target} not found\n")
        return Result(test, "fail", f"{test.target} not found", 0.0, log)

    returncode, text, seconds = run_logged(test_command(test), log, test.timeout)
    lines = text.splitlines()
    failures = [line.strip() for line in lines if line.startswith("FAIL")]
    passed = any(line.startswith("PASS") for line in lines)

    if returncode is None:
        return Result(test, "timeout", f"timed out after {test.timeout:g} s", seconds, log)
    if returncode < 0:
        try:
            name = signal.Signals(-returncode).name
        except ValueError:
            name = str(-returncode)
        reason = f"killed by {name}"
        if failures:
            reason += f" after '{failures[0]}'"
        return Result(test, "crash", reason, seconds, log)
    if returncode != 0:
        reason = f"exit code {returncode}"
        if failures:
            reason += f", '{failures[0]}'"
        else:
            errors = [line.strip() for line in lines if "%Error" in line or "Assertion failed" in line]
            tail = errors[:1] or [line.strip() for line in lines if line.strip()][-1:]
            if tail:
                reason += f", '{tail[0][:160]}'"
        return Result(test, "fail", reason, seconds, log)
    if failures:
        return Result(test, "fail", f"exit code 0 but printed '{failures[0]}'", seconds, log)
    if not passed:
        return Result(test, "fail", "exit code 0 but no PASS line", seconds, log)
    return Result(test, "pass", "", seconds, log)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def default_jobs():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def main():
    parser = argparse.ArgumentParser(description="Build and run the test list.")
    parser.add_argument("--filter", help="run only tests whose name matches this regular expression")
    parser.add_argument("--list", action="store_true", help="list the selected tests and exit")
    parser.add_argument("--jobs", type=int, default=default_jobs(), help="tests run at once (default: nproc)")
    options = parser.parse_args()

    os.chdir(ROOT)
    tests, errors = parse_testlist(TESTLIST)
    known, known_errors = parse_known_failures(KNOWN_FAILURES)
    errors += known_errors

    if options.filter:
        try:
            pattern = re.compile(options.filter)
        except re.error as error:
            print(f"bad --filter: {error}")
            return 1
        tests = [test for test in tests if pattern.search(test.name)]

    if options.list:
        for test in tests:
            fields = [test.name, test.kind, test.target, test.seed] + test.args
            print(" ".join(part for part in fields if part))
        for error in errors:
            print(f"FAIL {error}")
        return 1 if errors else 0

    for error in errors:
        print(f"FAIL {error}")
    if not tests:
        print("no tests")
        print(f"0 passed, {max(1, len(errors))} failed")
        return 1

    # Builds
    try:
        build_jobs = int(os.environ.get("SPB_JOBS", DEFAULT_BUILD_JOBS))
    except ValueError:
        print(f"bad SPB_JOBS '{os.environ['SPB_JOBS']}'")
        return 1
    keys = sorted({test.build for test in tests if test.build}, key=lambda key: (not key.startswith("top/"), key))
    builds = {}
    if keys:
        print(f"building {len(keys)} target(s), {build_jobs} at once", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, build_jobs)) as pool:
        for build in pool.map(run_build, [plan_build(key) for key in keys]):
            builds[build.key] = build
            if build.ok:
                print(f"built {build.key} ({build.seconds:.1f} s)", flush=True)
            else:
                print(f"build {build.key}: {build.problem}", flush=True)

    # Tests, reported in list order as they finish
    results = [None] * len(tests)
    printed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = {pool.submit(run_test, test, builds): index for index, test in enumerate(tests)}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()
            while printed < len(results) and results[printed] is not None:
                report(results[printed], known)
                printed += 1

    passed = [result for result in results if result.category == "pass"]
    failed = [result for result in results if result.category != "pass"]
    known_failed = [result for result in failed if result.test.name in known]
    unexpected = len(failed) - len(known_failed) + len(errors)

    if not options.filter:
        names = {test.name for test in tests}
        for name in sorted(set(known) - names):
            print(f"note: {name} is listed as a known failure but is not in the test list")

    names = ", ".join(result.test.name for result in known_failed)
    print(f"known failures: {len(known_failed)}" + (f" ({names})" if names else ""))
    print(f"{len(passed)} passed, {unexpected} failed")

    write_summary(results, known, errors)
    return 0 if unexpected == 0 else 1


def report(result, known):
    name = result.test.name
    if result.category == "pass":
        note = " (listed as known failure)" if name in known else ""
        print(f"PASS {name} ({result.seconds:.1f} s){note}", flush=True)
    elif name in known:
        print(f"KNOWN {name}: {result.reason} [listed: {known[name]}]", flush=True)
    else:
        print(f"FAIL {name}: {result.reason}", flush=True)


def write_summary(results, known, errors):
    LOG_DIR.mkdir(parents=True, exist_ok=True)
    summary = {
        "errors": errors,
        "tests": [
            {
                "name": result.test.name,
                "category": result.category,
                "known": result.test.name in known,
                "reason": result.reason,
                "seconds": round(result.seconds, 3),
                "log": str(result.log),
            }
            for result in results
        ],
    }
    (LOG_DIR / "results.json").write_text(json.dumps(summary, indent=1) + "\n")


if __name__ == "__main__":
    sys.exit(main())
