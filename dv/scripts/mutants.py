#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================

import argparse
import concurrent.futures
import json
import os
import random
import re
import shutil
import subprocess
import sys
import time
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path("dv/mutants/mutants.tsv")
OPERATORS = Path("dv/mutants/operators.txt")
WORK = Path("build/mutants")
COPIED = ("rtl", "dv", "sw", "Makefile")
COLUMNS = ("id", "file", "line", "class", "old", "new", "test", "status", "ci", "note")
MUTANT_TIMEOUT = 3600.0
MAX_WAIVED = 2

TABLE_HEADER = """\
# =============================================================================
# mutants.tsv : one-line RTL faults and the tests that catch them
# =============================================================================
#
# Every row is a deliberate bug, planted to show that a test catches it.
# mutants.py run applies each row to a copy of the repository under
# build/mutants/<id>/ and runs the row's test on that copy. The RTL in the
# repository is never changed. Rows are drawn by mutants.py draw and only ever
# appended. A row leaves the table only if it does not build or its line is
# gone.
#
# Columns, separated by tabs: id, file, line, class (control or datapath),
# old line, new line, test, status, ci (yes when CI runs the row) and note.
# status is drawn, caught, equivalent (proved with eqy, mcy or a SymbiYosys miter) or waived.
# A waived row carries its reason in note.
"""

# Control lines hold a branch or name a handshake, enable, state, count,
# pointer or address signal. Every other line is datapath.
CONTROL_KEYWORDS = re.compile(r"\b(if|case|casez|casex)\b")
CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "state", "count", "cnt", "ptr", "addr",
    "done", "start", "busy", "full", "empty", "last", "first", "sel", "req",
    "ack", "grant", "stall", "flush", "rst", "abort", "err", "error", "irq",
    "we", "wr", "rd", "head", "tail", "credit", "lock", "owner", "ref",
    "pending", "hit", "next", "active", "idle", "go", "stop", "kill",
}

DECLARATION = re.compile(
    r"^(module|endmodule|package|endpackage|import|export|parameter|localparam|"
    r"typedef|input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|"
    r"function|endfunction|task|endtask|always_ff|always_comb|always_latch|"
    r"always|initial|final|end|endcase|endgenerate|generate|begin|else|enum|"
    r"struct|union|interface|endinterface|modport|default|return)\b"
    r"|^`"
    r"|^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*(\s*,\s*\w+(\s*\[[^\]]*\])*)*\s*;$"
    r"|^[)}(;,\s]*$"
)
SIMULATION_ONLY = re.compile(r"\$(display|write|error|fatal|warning|info|finish|stop)\b|\bassert\b")


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
@dataclass
class Row:
    id: str
    file: str
    line: int
    klass: str
    old: str
    new: str
    test: str
    status: str
    ci: str
    note: str

    def fields(self):
        return [self.id, self.file, str(self.line), self.klass, escape(self.old),
                escape(self.new), self.test, self.status, self.ci, self.note]


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    return re.sub(r"\\(.)", lambda match: "\t" if match.group(1) == "t" else match.group(1), text)


def read_table(path):
    rows = []
    if not path.is_file():
        return rows
    header_seen = False
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if not header_seen:
            if tuple(fields) != COLUMNS:
                raise SystemExit(f"{path}:{number}: column header must be {' '.join(COLUMNS)}")
            header_seen = True
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}:{number}: expected {len(COLUMNS)} tab-separated fields, got {len(fields)}")
        ident, file, line, klass, old, new, test, status, ci, note = fields
        if not line.isdigit():
            raise SystemExit(f"{path}:{number}: bad line number '{line}'")
        rows.append(Row(ident, file, int(line), klass, unescape(old), unescape(new), test, status, ci, note))
    return rows


def append_rows(path, rows):
    new_file = not path.is_file()
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "a") as table:
        if new_file:
            table.write(TABLE_HEADER + "\n" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row.fields()) + "\n")


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
@dataclass
class Operator:
    name: str
    pattern: re.Pattern
    replacement: str


def read_operators(path):
    operators = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split()
        if len(fields) != 3:
            raise SystemExit(f"{path}:{number}: expected <name> <pattern> <replacement>")
        name, pattern, replacement = fields
        if replacement == "<empty>":
            replacement = ""
        try:
            operators.append(Operator(name, re.compile(pattern), replacement))
        except re.error as error:
            raise SystemExit(f"{path}:{number}: bad pattern: {error}")
    if not operators:
        raise SystemExit(f"{path}: no operators")
    return operators


def split_comment(line):
    position = line.find("//")
    if position < 0:
        return line, ""
    return line[:position], line[position:]


def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def mutations(line, operators):
    """Every (operator name, mutated line) that the operators give for one line."""
    code, comment = split_comment(line)
    found = []
    for operator in operators:
        for match in operator.pattern.finditer(code):
            if operator.replacement in ("@true", "@false"):
                opening = match.end() - 1
                closing = closing_paren(code, opening)
                if closing < 0:
                    continue
                constant = "1'b1" if operator.replacement == "@true" else "1'b0"
                if code[opening + 1:closing].strip() == constant:
                    continue
                mutated = code[:opening] + "(" + constant + ")" + code[closing + 1:]
            else:
                mutated = code[:match.start()] + operator.replacement + code[match.end():]
            if mutated != code:
                found.append((operator.name, mutated + comment))
    return found


def classify(code):
    if CONTROL_KEYWORDS.search(code):
        return "control"
    for identifier in re.findall(r"[A-Za-z_]\w*", code):
        if identifier.startswith(("ST_", "S_")):
            return "control"
        if CONTROL_WORDS & set(identifier.lower().split("_")):
            return "control"
    return "datapath"


def candidate_lines(text, operators):
    """Line number to (class, mutations) for every line that can be mutated."""
    candidates = {}
    in_block = False
    for number, line in enumerate(text.splitlines(), start=1):
        stripped = line.strip()
        if in_block:
            if "*/" in stripped:
                in_block = False
            continue
        if stripped.startswith("/*"):
            in_block = "*/" not in stripped
            continue
        code = split_comment(stripped)[0].strip()
        if not code or "/*" in code:
            continue
        if DECLARATION.search(code) or SIMULATION_ONLY.search(code):
            continue
        found = mutations(line, operators)
        if found:
            candidates[number] = (classify(code), found)
    return candidates


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def shuffled(items, seed):
    """Shuffle with coreutils shuf, seeded by an endless stream of the seed."""
    result = subprocess.run(
        ["bash", "-c", 'shuf --random-source=<(yes -- "$0")', str(seed)],
        input="".join(f"{item}\n" for item in items),
        capture_output=True,
        text=True,
        check=False,
    )
    if result.returncode != 0:
        raise SystemExit(f"shuf failed: {result.stderr.strip()}")
    return [int(item) for item in result.stdout.split()]


def draw(options):
    unit = Path(options.unit)
    if unit.is_absolute():
        raise SystemExit("--unit must be a path relative to the repository root")
    if not unit.is_file():
        raise SystemExit(f"{unit}: not found")
    operators = read_operators(OPERATORS)
    rows = read_table(TABLE)

    taken = {row.line for row in rows if row.file == unit.as_posix()}
    candidates = candidate_lines(unit.read_text(), operators)
    pool = [number for number, (klass, _) in sorted(candidates.items())
            if number not in taken and options.klass in ("any", klass)]
    if len(pool) < options.count:
        raise SystemExit(f"{unit}: only {len(pool)} candidate lines left, {options.count} asked for")

    numbers = [0] + [int(row.id[1:]) for row in rows if re.fullmatch(r"M\d+", row.id)]
    next_id = max(numbers) + 1
    lines = unit.read_text().splitlines()
    drawn = []
    for number in shuffled(pool, options.seed)[:options.count]:
        klass, found = candidates[number]
        chooser = random.Random(f"{options.seed}:{unit.as_posix()}:{number}")
        _, mutated = chooser.choice(found)
        drawn.append(Row(
            id=f"M{next_id:03d}",
            file=unit.as_posix(),
            line=number,
            klass=klass,
            old=lines[number - 1].strip(),
            new=mutated.strip(),
            test=options.test,
            status="drawn",
            ci="no",
            note="",
        ))
        next_id += 1

    append_rows(TABLE, drawn)
    for row in drawn:
        print(f"{row.id} {row.file}:{row.line} [{row.klass}] {row.old!r} -> {row.new!r}")
    print(f"{len(drawn)} rows appended to {TABLE}")
    return 0


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def make_copy(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "obj_dir", "*.vcd", "*.fst")
    for name in COPIED:
        source = Path(name)
        if source.is_dir():
            shutil.copytree(source, destination / name, ignore=ignore, symlinks=True)
        elif source.is_file():
            shutil.copy2(source, destination / name)


def apply(row, copy):
    """Change the row's line in the copy, or say why it is stale."""
    target = copy / row.file
    if not target.is_file():
        return f"{row.file} is gone"
    lines = target.read_text().splitlines(keepends=True)
    if row.line > len(lines):
        return f"{row.file} has no line {row.line}"
    line = lines[row.line - 1]
    body = line.rstrip("\r\n")
    if body.strip() != row.old:
        return f"line {row.line} now reads {body.strip()!r}"
    indent = body[:len(body) - len(body.lstrip())]
    lines[row.line - 1] = indent + row.new + line[len(body):]
    target.write_text("".join(lines))
    return ""


def run_tests(copy, names, jobs):
    pattern = "^(" + "|".join(re.escape(name) for name in names) + ")$"
    environment = dict(os.environ, SPB_JOBS=str(jobs))
    command = [sys.executable, "dv/scripts/run_tests.py", "--filter", pattern, "--jobs", str(jobs)]
    log = copy / "run_tests.log"
    try:
        with open(log, "w") as output:
            subprocess.run(command, cwd=copy, env=environment, stdout=output, stderr=subprocess.STDOUT,
                           timeout=MUTANT_TIMEOUT, check=False, start_new_session=True)
    except subprocess.TimeoutExpired:
        return None
    summary = copy / "build/logs/results.json"
    if not summary.is_file():
        return {}
    return {test["name"]: test for test in json.loads(summary.read_text())["tests"]}


def run_mutant(row):
    start = time.monotonic()
    copy = WORK / row.id
    make_copy(copy)
    problem = apply(row, copy)
    if problem:
        return row, "stale", problem, time.monotonic() - start
    results = run_tests(copy, [row.test], 1)
    seconds = time.monotonic() - start
    if results is None:
        return row, "timeout", f"no result in {MUTANT_TIMEOUT:g} s", seconds
    result = results.get(row.test)
    if result is None:
        return row, "no-test", f"test '{row.test}' did not run (see {copy}/run_tests.log)", seconds
    category = result["category"]
    if category == "pass":
        return row, "survived", "test passed", seconds
    if category == "build":
        return row, "build-error", result["reason"], seconds
    if category == "timeout":
        return row, "timeout", result["reason"], seconds
    return row, "killed", result["reason"], seconds


def run(options):
    rows = read_table(TABLE)
    if options.ids:
        wanted = set(options.ids)
        unknown = wanted - {row.id for row in rows}
        if unknown:
            raise SystemExit(f"unknown ids: {' '.join(sorted(unknown))}")
        rows = [row for row in rows if row.id in wanted]
    if options.only_enabled:
        rows = [row for row in rows if row.ci == "yes"]
    if not rows:
        print("no mutants")
        print("0 passed, 1 failed")
        return 1

    failed = 0
    waived = [row for row in read_table(TABLE) if row.status == "waived"]
    for row in waived:
        if not row.note.strip():
            print(f"FAIL {row.id}: waived without a reason in the note column")
            failed += 1
    if len(waived) > MAX_WAIVED:
        print(f"FAIL {len(waived)} rows waived, at most {MAX_WAIVED} allowed")
        failed += 1

    # Baseline on an unchanged copy
    tests = sorted({row.test for row in rows})
    baseline_copy = WORK / "baseline"
    print(f"baseline: {len(tests)} test(s) on an unchanged copy", flush=True)
    make_copy(baseline_copy)
    baseline = run_tests(baseline_copy, tests, options.jobs) or {}
    good = set()
    for test in tests:
        result = baseline.get(test)
        if result and result["category"] == "pass":
            good.add(test)
        else:
            reason = result["reason"] if result else f"did not run (see {baseline_copy}/run_tests.log)"
            print(f"FAIL baseline {test}: {reason}")

    runnable = [row for row in rows if row.test in good]
    for row in rows:
        if row.test not in good:
            print(f"FAIL {row.id}: its test {row.test} fails without the mutant")
            failed += 1

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        for row, outcome, reason, seconds in pool.map(run_mutant, runnable):
            outcomes.append(outcome)
            where = f"{row.id} {row.file}:{row.line} [{row.klass}]"
            if outcome == "killed":
                print(f"PASS {where} killed by {row.test} ({seconds:.0f} s): {reason}", flush=True)
            elif outcome == "survived" and row.status in ("equivalent", "waived"):
                outcomes[-1] = row.status
                print(f"NOTE {where} survived {row.test}, {row.status}: {row.note}", flush=True)
            elif outcome == "survived":
                print(f"FAIL {where} survived {row.test}: {row.old!r} -> {row.new!r}", flush=True)
                failed += 1
            elif outcome == "no-test":
                print(f"FAIL {where}: {reason}", flush=True)
                failed += 1
            else:
                print(f"NOT COUNTED {where} {outcome}: {reason}", flush=True)

    killed = outcomes.count("killed")
    counts = ", ".join(f"{name} {outcomes.count(name)}"
                       for name in ("killed", "survived", "equivalent", "waived", "build-error", "timeout",
                                    "stale", "no-test"))
    print(counts)
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def check(options):
    rows = read_table(TABLE)
    stale = 0
    for row in rows:
        target = Path(row.file)
        lines = target.read_text().splitlines() if target.is_file() else []
        current = lines[row.line - 1].strip() if row.line <= len(lines) else None
        if current != row.old:
            print(f"stale {row.id} {row.file}:{row.line}: expected {row.old!r}, found {current!r}")
            stale += 1
    print(f"{len(rows)} rows, {stale} stale")
    return 0 if stale == 0 else 1


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(
        description="Draw one-line RTL faults into the mutant table and run them on copies.",
        epilog="A line is control when it holds if or case, or names a signal whose "
               "underscore-separated parts include a handshake, enable, state, count, "
               "pointer or address word (valid, ready, en, state, count, ptr, addr and "
               "the like) or a state constant (ST_, S_). Every other line is datapath.",
    )
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append rows drawn from one RTL file")
    draw_parser.add_argument("--unit", required=True, help="RTL file, relative to the repository root")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", required=True)
    draw_parser.add_argument("--test", required=True, help="test expected to catch the rows")
    draw_parser.add_argument("--class", dest="klass", choices=("any", "control", "datapath"), default="any")

    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--ids", nargs="+")
    run_parser.add_argument("--only-enabled", action="store_true", help="only rows with ci = yes")
    cores = os.cpu_count() or 2
    run_parser.add_argument("--jobs", type=int, default=int(os.environ.get("SPB_JOBS", max(1, min(4, cores // 2)))))

    commands.add_parser("check", help="report rows whose line no longer matches")

    options = parser.parse_args()
    os.chdir(ROOT)
    if options.command == "draw":
        if options.count < 1:
            raise SystemExit("--count must be at least 1")
        return draw(options)
    if options.command == "run":
        return run(options)
    return check(options)


if __name__ == "__main__":
    sys.exit(main())
