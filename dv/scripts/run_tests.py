#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the test list
# =============================================================================

import argparse
import heapq
import json
import os
import re
import shlex
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TESTLIST = Path("dv/tests/testlist.txt")
MEASURELIST = Path("dv/tests/measurelist.txt")
KNOWN_FAILURES = Path("dv/tests/known_failures.txt")
TEST_SECONDS = Path("dv/tests/test_seconds.txt")
BUILD_DIR = Path(os.environ.get("SPB_BUILD_DIR", "build"))
LOG_DIR = BUILD_DIR / "logs"
COVERAGE_DIR = BUILD_DIR / "coverage"

DEFAULT_TIMEOUT = 300
BUILD_TIMEOUT = 3600
TIMED_OUT = 124
KNOWN_LINE = re.compile(r"(\S+)\s+/(.+?)/\s+(\S.*)")


# -----------------------------------------------------------------------------
# Test list and known failures
# -----------------------------------------------------------------------------
def parse_testlist(path):
    tests, errors = [], []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        tokens = shlex.split(raw.split("#", 1)[0])
        if not tokens:
            continue
        timeout = [token for token in tokens if token.startswith("timeout=")]
        fields = [token for token in tokens if not token.startswith("timeout=")]
        where = f"{path}:{number}"
        if len(fields) < 3 or fields[1] not in ("tb", "tbm", "top", "py"):
            errors.append(f"{where}: expected '<name> <tb|tbm|top|py> <target> ...'")
            continue
        name, kind, target, args = fields[0], fields[1], fields[2], fields[3:]
        if kind != "py" and not (args and args[0].isdigit()):
            errors.append(f"{where}: {kind} test '{name}' needs a numeric seed")
            continue
        if any(test["name"] == name for test in tests):
            errors.append(f"{where}: test '{name}' listed twice")
            continue
        tests.append({
            "name": name,
            "kind": kind,
            "target": target,
            "args": args,
            "timeout": timeout[-1].split("=", 1)[1] if timeout else str(DEFAULT_TIMEOUT),
            "build": None if kind == "py" else f"{kind}/{target}",
        })
    return tests, errors


def parse_known_failures(path):
    known, errors = {}, []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        if not raw.strip() or raw.startswith("#"):
            continue
        match = KNOWN_LINE.fullmatch(raw.strip())
        if not match:
            errors.append(f"{path}:{number}: expected '<test>  /<failure message>/  <reason>'")
            continue
        try:
            known[match[1]] = (re.compile(match[2], re.MULTILINE), match[3])
        except re.error as error:
            errors.append(f"{path}:{number}: bad failure message pattern: {error}")
    return known, errors


def read_seconds(path):
    """Measured seconds per test; a test without a line is estimated at its time limit."""
    if not path.is_file():
        return {}
    rows = (line.split("#", 1)[0].split() for line in path.read_text().splitlines())
    return {row[0]: float(row[1]) for row in rows if len(row) == 2}


def write_seconds(path, seconds):
    lines = [line for line in path.read_text().splitlines() if line.startswith("#")] if path.is_file() else []
    lines += [f"{name:<40} {seconds[name]:8.1f}" for name in sorted(seconds)]
    path.write_text("\n".join(lines) + "\n")


# -----------------------------------------------------------------------------
# Builds and tests
# -----------------------------------------------------------------------------
def run_logged(command, log, environment=None):
    """Run a command with its output in the log; return the exit code and output."""
    start = time.monotonic()
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as output:
        output.write("$ " + shlex.join(command) + "\n")
        output.flush()
        process = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT,
                                 stdin=subprocess.DEVNULL, env=environment)
    return process.returncode, log.read_text(errors="replace"), time.monotonic() - start


def build(key):
    target = BUILD_DIR / key / "model"
    log = LOG_DIR / ("build_" + key.replace("/", "_") + ".log")
    command = ["timeout", str(BUILD_TIMEOUT), "make", "--no-print-directory", "-C", str(ROOT),
               f"BUILD_DIR={BUILD_DIR}", str(target)]
    code, text, seconds = run_logged(command, log)
    if code == TIMED_OUT:
        return key, f"build timed out after {BUILD_TIMEOUT} s (see {log})", seconds
    if code != 0:
        first = next((line.strip() for line in text.splitlines() if "%Error" in line or "error:" in line), "")
        return key, f"build failed (see {log}): {first}", seconds
    return key, "", seconds


def command_of(test):
    if test["kind"] in ("tb", "tbm"):
        binary = BUILD_DIR / test["kind"] / test["target"] / ("Vtb_" + test["target"])
        seed = test["args"][0]
        return [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + test["args"][1:]
    if test["kind"] == "top":
        binary = BUILD_DIR / "top" / test["target"] / ("Vspb_" + test["target"])
        return [str(binary), "--test", test["name"], "--seed"] + test["args"]
    return [sys.executable, test["target"]] + test["args"]


def run_test(test, problems):
    """Category (pass, fail, crash, timeout or build), reason, seconds and output."""
    if test["build"] and problems.get(test["build"]):
        return "build", problems[test["build"]], 0.0, ""
    coverage = COVERAGE_DIR / (test["name"] + ".dat")
    coverage.unlink(missing_ok=True)
    environment = dict(os.environ, SPB_COV_FILE=str(coverage.resolve()))
    command = ["timeout", "-k", "10", test["timeout"]] + command_of(test)
    code, text, seconds = run_logged(command, LOG_DIR / (test["name"] + ".log"), environment)
    lines = text.splitlines()[1:]
    failures = [line.strip() for line in lines if line.startswith("FAIL")]
    shown = f": '{failures[0]}'" if failures else ""
    if code == TIMED_OUT:
        return "timeout", f"timed out after {test['timeout']} s{shown}", seconds, text
    if code > 128 or code < 0:
        return "crash", f"killed by signal {code - 128 if code > 128 else -code}{shown}", seconds, text
    if code != 0 or failures:
        if not failures:
            tail = [line.strip() for line in lines if "%Error" in line or "Assertion failed" in line]
            tail = tail or [line.strip() for line in lines if line.strip()][-1:]
            shown = f": '{tail[0][:160]}'" if tail else ""
        return "fail", f"exit code {code}{shown}", seconds, text
    if not any(line.startswith("PASS") for line in lines):
        return "fail", "exit code 0 but no PASS line", seconds, text
    return "pass", "", seconds, text


def verdict(test, category, reason, text, known):
    """PASS, KNOWN or FAIL line of one test. A listed test is known only when it
    fails, prints at least one FAIL line, and its listed message matches every
    FAIL line it prints."""
    name = test["name"]
    if name not in known:
        return ("PASS" if category == "pass" else "FAIL"), reason
    pattern, why = known[name]
    if category == "pass":
        return "PASS", "listed as a known failure, remove its line"
    failures = [line.strip() for line in text.splitlines()[1:] if line.startswith("FAIL")]
    other = [line for line in failures if not pattern.search(line)]
    if category == "fail" and failures and not other:
        return "KNOWN", f"{reason} [{why}]"
    if category == "fail" and other:
        return "FAIL", (f"{reason}; {len(other)} of {len(failures)} FAIL lines not the listed message, "
                        f"first '{other[0][:160]}' (listed as a known failure with message /{pattern.pattern}/)")
    return "FAIL", f"{reason} (listed as a known failure with message /{pattern.pattern}/)"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Build and run the test list.")
    parser.add_argument("--testlist", type=Path, default=TESTLIST, help=f"test list (default: {TESTLIST})")
    parser.add_argument("--filter", help="run only tests whose name matches this regular expression")
    parser.add_argument("--list", action="store_true", help="list the selected tests and exit")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="tests run at once (default: nproc)")
    parser.add_argument("--record", action="store_true", help=f"store the seconds of every test run in {TEST_SECONDS}")
    options = parser.parse_args()
    os.chdir(ROOT)

    tests, errors = parse_testlist(options.testlist)
    known, known_errors = parse_known_failures(KNOWN_FAILURES)
    errors += known_errors
    if options.filter:
        tests = [test for test in tests if re.search(options.filter, test["name"])]
    for error in errors:
        print(f"FAIL {error}")
    if options.list:
        for test in tests:
            print(" ".join([test["name"], test["kind"], test["target"]] + test["args"]))
        return 1 if errors else 0
    if not tests:
        print("no tests")
        print(f"0 passed, {max(1, len(errors))} failed")
        return 1

    # Builds and tests share the workers. A build starts whenever a build slot
    # is free, and a test as soon as its model is built, longest first, so the
    # long top-level tests do not wait behind the build phase or the short tests.
    # Models are built in the order of their tests' total seconds, a test
    # without a recorded time counting as the median one, so that the tops go
    # first and a model whose tests were never timed does not jump ahead.
    COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
    seconds = read_seconds(TEST_SECONDS)
    estimate = {test["name"]: seconds.get(test["name"], float(test["timeout"])) for test in tests}
    known_seconds = sorted(seconds.values()) or [0.0]
    median = known_seconds[len(known_seconds) // 2]
    waiting, work = {}, {}
    for index, test in enumerate(tests):
        waiting.setdefault(test["build"], []).append((-estimate[test["name"]], index))
        work[test["build"]] = work.get(test["build"], 0.0) + seconds.get(test["name"], median)
    ready = waiting.pop(None, [])
    heapq.heapify(ready)
    builds = sorted(waiting, key=lambda key: -work[key])
    build_slots = max(1, int(os.environ.get("SPB_JOBS", max(2, (os.cpu_count() or 2) // 2))))
    problems, results = {}, [None] * len(tests)
    counts = {"PASS": 0, "KNOWN": 0, "FAIL": len(errors)}
    state = {"building": 0}
    lock = threading.Condition()
    print(f"{len(builds)} build(s), {build_slots} at once; {len(tests)} test(s); {options.jobs} worker(s)", flush=True)

    def next_task():
        with lock:
            while True:
                if builds and state["building"] < build_slots:
                    state["building"] += 1
                    return "build", builds.pop(0)
                if ready:
                    return "test", tests[heapq.heappop(ready)[1]]
                if not builds and state["building"] == 0:
                    return None
                lock.wait()

    def worker():
        while task := next_task():
            kind, item = task
            if kind == "build":
                try:
                    key, problem, taken = build(item)
                except OSError as error:
                    key, problem, taken = item, f"build did not start: {error}", 0.0
                with lock:
                    problems[key] = problem
                    state["building"] -= 1
                    for entry in waiting.pop(key):
                        heapq.heappush(ready, entry)
                    print(f"build {key}: {problem}" if problem else f"built {key} ({taken:.1f} s)", flush=True)
                    lock.notify_all()
                continue
            try:
                category, reason, taken, text = run_test(item, problems)
            except OSError as error:
                category, reason, taken, text = "crash", f"did not start: {error}", 0.0, ""
            word, detail = verdict(item, category, reason, text, known)
            with lock:
                counts[word] += 1
                print(f"{word} {item['name']} ({taken:.1f} s)" + (f": {detail}" if detail else ""), flush=True)
                results[tests.index(item)] = {
                    "name": item["name"], "category": category, "verdict": word, "reason": reason,
                    "seconds": round(taken, 3), "log": str(LOG_DIR / (item["name"] + ".log"))}

    workers = [threading.Thread(target=worker) for _ in range(max(1, options.jobs))]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    for index, test in enumerate(tests):
        if results[index] is None:
            print(f"FAIL {test['name']}: no result", flush=True)
            counts["FAIL"] += 1
            results[index] = {"name": test["name"], "category": "crash", "verdict": "FAIL", "reason": "no result",
                              "seconds": 0.0, "log": ""}
    if options.record:
        seconds.update({result["name"]: result["seconds"] for result in results if result["verdict"] != "FAIL"})
        write_seconds(TEST_SECONDS, seconds)

    if not options.filter and options.testlist == TESTLIST:
        listed = {test["name"] for test in tests} | {test["name"] for test in parse_testlist(MEASURELIST)[0]}
        for name in sorted(set(known) - listed):
            print(f"FAIL {name} is listed as a known failure but is in no test list")
            counts["FAIL"] += 1
    LOG_DIR.mkdir(parents=True, exist_ok=True)
    # make coverage and the mutant run read the results of the main list only
    summary = "results.json" if options.testlist == TESTLIST else f"results_{options.testlist.stem}.json"
    (LOG_DIR / summary).write_text(json.dumps({"errors": errors, "tests": results}, indent=1) + "\n")
    print(f"known failures: {counts['KNOWN']}")
    print(f"{counts['PASS']} passed, {counts['FAIL']} failed")
    return 0 if counts["FAIL"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
