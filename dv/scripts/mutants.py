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
BUILD_DIR = Path(os.environ.get("SPB_BUILD_DIR", "build"))
WORK = BUILD_DIR / "mutants"
BASELINE = BUILD_DIR / "logs/results.json"
RESULTS = WORK / "results.json"
COPIED = ("rtl", "dv", "sw", "Makefile")
FILE_LISTS = ("rtl/spb_offload.f", "rtl/spb_inline.f")
GENERATED = {"rtl/spb_fb_sched_rom.sv"}
ROWS = 30
NO_TEST = "-"
COLUMNS = ("id", "file", "line", "class", "old", "new", "test", "status", "ci", "note")
MAX_WAIVED = 2

# FAIL lines of a testbench's cycle watchdog
WATCHDOG = re.compile(r"watchdog|cycle (limit|budget)|no [\w ]+ for \d+ cycles")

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
    lines = [(number, raw) for number, raw in enumerate(path.read_text().splitlines(), start=1)
             if raw.strip() and not raw.startswith("#")]
    if not lines or tuple(lines[0][1].split("\t")) != COLUMNS:
        raise SystemExit(f"{path}: the first row must be the column header {' '.join(COLUMNS)}")
    for number, raw in lines[1:]:
        fields = raw.split("\t")
        if len(fields) != len(COLUMNS) or not fields[2].isdigit():
            raise SystemExit(f"{path}:{number}: expected {len(COLUMNS)} tab-separated fields and a line number")
        ident, file, line, klass, old, new, test, status, ci, note = fields
        rows.append(Row(ident, file, int(line), klass, unescape(old), unescape(new), test, status, ci, note))
    return rows


def append_rows(path, rows):
    with open(path, "a") as table:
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
    conditional = 0
    for number, line in enumerate(text.splitlines(), start=1):
        stripped = line.strip()
        if in_block:
            if "*/" in stripped:
                in_block = False
            continue

        # One branch of a conditional block is left out of every test build
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            conditional += 1
        elif stripped.startswith("`endif") and conditional:
            conditional -= 1
        if conditional:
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
    return result.stdout.split()


def every_rtl_file():
    """Every SystemVerilog file under rtl/, listed in a build or not."""
    return sorted(str(path) for path in Path("rtl").glob("*.sv"))


def find_text(text):
    """Every file and line of the RTL whose stripped text is exactly text."""
    found = []
    for name in every_rtl_file():
        for number, line in enumerate(Path(name).read_text().splitlines(), start=1):
            if line.strip() == text:
                found.append((name, number))
    return found


def rtl_files():
    """Every hand-written RTL file of the shipped builds."""
    names = set()
    for filelist in FILE_LISTS:
        names.update(line.split("#", 1)[0].strip() for line in Path(filelist).read_text().splitlines())
    return sorted(name for name in names if name and name not in GENERATED)


def draw(options):
    """Fill the table up to ROWS rows, half of them control. The lines come
    from one shuf over every candidate line of the RTL, seeded by the first new
    id, and each line's operator from a generator seeded by the same id and the
    line, so nothing but the test is chosen by hand."""
    operators = read_operators(OPERATORS)
    rows = read_table(TABLE)
    wanted = {klass: ROWS // 2 - sum(row.klass == klass for row in rows) for klass in ("control", "datapath")}
    if sum(max(0, count) for count in wanted.values()) == 0:
        raise SystemExit(f"{TABLE} holds {len(rows)} rows, {ROWS} needed, nothing to draw")

    taken = {(row.file, row.line) for row in rows}
    candidates = {}
    for name in rtl_files():
        for number, entry in candidate_lines(Path(name).read_text(), operators).items():
            if (name, number) not in taken:
                candidates[f"{name}:{number}"] = entry

    # Ids of rows that left the table stay in its comments and are not reused
    kept = re.findall(r"^(?:# )?M(\d+)(?=\t| \S+ left the table)", TABLE.read_text(), re.M)
    numbers = [0] + [int(number) for number in kept]
    next_id = max(numbers) + 1
    seed = f"M{next_id:03d}"
    drawn = []
    for key in shuffled(sorted(candidates), seed):
        klass, found = candidates[key]
        if wanted[klass] <= 0:
            continue
        name, number = key.rsplit(":", 1)
        chooser = random.Random(f"{seed}:{key}")
        _, mutated = chooser.choice(found)
        old = Path(name).read_text().splitlines()[int(number) - 1].strip()
        drawn.append(Row(f"M{next_id:03d}", name, int(number), klass, old, mutated.strip(), NO_TEST, "drawn", "no", ""))
        wanted[klass] -= 1
        next_id += 1

    append_rows(TABLE, drawn)
    for row in drawn:
        print(f"{row.id} {row.file}:{row.line} [{row.klass}] {row.old!r} -> {row.new!r}")
    print(f"{len(drawn)} rows appended to {TABLE}, seed {seed}; name a test that covers each file in its test column")
    return 0


def retire(options):
    """Remove rows whose line is gone or that the last run found not to build."""
    rows = {row.id: row for row in read_table(TABLE)}
    outcomes = json.loads(RESULTS.read_text()) if RESULTS.is_file() else {}
    leaving = {}
    for ident in options.ids:
        row = rows.get(ident)
        if row is None:
            raise SystemExit(f"{ident}: not in {TABLE}")
        elsewhere = find_text(row.old)
        if elsewhere:
            places = ", ".join(f"{name}:{number}" for name, number in elsewhere)
            raise SystemExit(f"{ident}: its line is still in the RTL at {places}, so it stays (mutants.py relocate {ident})")
        if where_now(row).startswith(("line gone", f"{row.file} is gone")):
            reason = "line gone"
        elif outcomes.get(ident) == "build":
            reason = "does not build"
        else:
            raise SystemExit(f"{ident}: its line is still there and no run found it failing to build, so it stays")
        print(f"{ident} {row.file}:{row.line} leaves the table: {reason}")
        leaving[ident] = f"# {ident} {row.file}:{row.line} left the table: {reason}\n"

    # A comment takes the row's place
    lines = TABLE.read_text().splitlines(keepends=True)
    TABLE.write_text("".join(leaving.get(raw.split("\t", 1)[0], raw) for raw in lines))
    return 0


def last_committed_row(ident):
    """The newest committed text of a row, from the table's history."""
    commits = subprocess.run(["git", "log", "--format=%H", "--", str(TABLE)], capture_output=True, text=True,
                             check=False)
    if commits.returncode != 0:
        raise SystemExit(f"git log of {TABLE} failed: {commits.stderr.strip()}")
    for commit in commits.stdout.split():
        shown = subprocess.run(["git", "show", f"{commit}:{TABLE}"], capture_output=True, text=True, check=False)
        for raw in shown.stdout.splitlines():
            fields = raw.split("\t")
            if fields[0] == ident and len(fields) == len(COLUMNS) and fields[2].isdigit():
                return Row(fields[0], fields[1], int(fields[2]), fields[3], unescape(fields[4]), unescape(fields[5]),
                           fields[6], fields[7], fields[8], fields[9])
    raise SystemExit(f"{ident}: no committed version of the row in the history of {TABLE}")


def relocate(options):
    """Point rows at the line that now holds their old text, in whatever RTL
    file it is. A row that left the table as line gone while its text was
    still in the RTL is put back from the table's history. The row's text,
    test and class are kept; it goes back to drawn, out of CI, until a run
    records its result."""
    rows = {row.id: row for row in read_table(TABLE)}
    text = TABLE.read_text()
    lines = text.splitlines(keepends=True)
    for ident in options.ids:
        row = rows.get(ident)
        comment = re.compile(rf"^# {re.escape(ident)} (\S+):(\d+) left the table: line gone$")
        retired = [index for index, raw in enumerate(lines) if comment.match(raw)]
        if row is None and not retired:
            raise SystemExit(f"{ident}: neither in {TABLE} nor retired there as line gone")
        if row is None:
            row = last_committed_row(ident)
        elif not where_now(row):
            raise SystemExit(f"{ident}: its line still reads its old text at {row.file}:{row.line}")
        found = find_text(row.old)
        if options.at:
            found = [place for place in found if f"{place[0]}:{place[1]}" == options.at]
        if len(found) != 1:
            places = ", ".join(f"{name}:{number}" for name, number in found) or "nowhere"
            raise SystemExit(f"{ident}: its old text is at {places}; one place is needed (--at <file>:<line>)")
        name, number = found[0]
        moved = Row(row.id, name, number, row.klass, row.old, row.new, row.test, "drawn", "no",
                    f"Relocated from {row.file}:{row.line}, to be run again.")
        entry = "\t".join(moved.fields()) + "\n"
        if retired:
            lines[retired[0]] = entry
        else:
            lines = [entry if raw.split("\t", 1)[0] == ident else raw for raw in lines]
        print(f"{ident} {row.file}:{row.line} -> {name}:{number}, drawn until its next run")
    TABLE.write_text("".join(lines))
    return 0


def committed(row):
    """The row reads the same in the table at HEAD."""
    shown = subprocess.run(["git", "show", f"HEAD:{TABLE}"], capture_output=True, text=True, check=False)
    return shown.returncode == 0 and "\t".join(row.fields()) in shown.stdout.splitlines()


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def where_now(row):
    """Empty when the row's line still reads its old text, otherwise what
    became of it."""
    target = Path(row.file)
    if target.is_file():
        lines = [line.strip() for line in target.read_text().splitlines()]
        if row.line <= len(lines) and lines[row.line - 1] == row.old:
            return ""
    found = find_text(row.old)
    if found:
        places = ", ".join(f"{name}:{number}" for name, number in found)
        return f"moved to {places}, mutants.py relocate {row.id}"
    if not target.is_file():
        return f"{row.file} is gone"
    return f"line gone, the row leaves the table"


def make_copy(row):
    copy = WORK / row.id
    shutil.rmtree(copy, ignore_errors=True)
    for name in COPIED:
        if Path(name).is_dir():
            shutil.copytree(name, copy / name, ignore=shutil.ignore_patterns("__pycache__"), symlinks=True)
        else:
            copy.mkdir(parents=True, exist_ok=True)
            shutil.copy2(name, copy / name)
    target = copy / row.file
    lines = target.read_text().splitlines(keepends=True)
    body = lines[row.line - 1].rstrip("\r\n")
    indent = body[:len(body) - len(body.lstrip())]
    lines[row.line - 1] = indent + row.new + lines[row.line - 1][len(body):]
    target.write_text("".join(lines))
    return copy


def run_mutant(row):
    """Outcome (killed, survived, build, timeout or no-test) and reason."""
    start = time.monotonic()
    copy = make_copy(row)
    # The copy builds its own model with the test step's flags, coverage
    # included, so that ccache takes every generated file whose text the
    # mutation left unchanged from the test step's compile. Paths are hashed
    # relative to the main repository, which holds the copy.
    environment = dict(os.environ, SPB_JOBS="1", COVERAGE="1", SPB_BUILD_DIR="build")
    environment.setdefault("CCACHE_DIR", str((ROOT / BUILD_DIR / "ccache").resolve()))
    environment.setdefault("CCACHE_BASEDIR", str(ROOT))
    command = [sys.executable, "dv/scripts/run_tests.py", "--filter", f"^{re.escape(row.test)}$", "--jobs", "1"]
    with open(copy / "run_tests.log", "w") as output:
        subprocess.run(command, cwd=copy, env=environment, stdout=output, stderr=subprocess.STDOUT, check=False)
    summary = copy / "build/logs/results.json"
    results = json.loads(summary.read_text())["tests"] if summary.is_file() else []
    seconds = time.monotonic() - start
    if not results:
        return "no-test", f"{row.test} did not run (see {copy}/run_tests.log)", seconds
    category, reason = results[0]["category"], results[0]["reason"]
    if category in ("fail", "crash"):
        if WATCHDOG.search(reason):
            reason = "cycle watchdog: " + reason
        return "killed", reason, seconds
    if category == "pass":
        return "survived", "test passed", seconds
    return category, reason, seconds


def run(options):
    rows = read_table(TABLE)
    if options.ids:
        rows = [row for row in rows if row.id in options.ids]
    if options.only_enabled:
        rows = [row for row in rows if row.ci == "yes"]
    failed = 0
    if not rows:
        print("FAIL no mutants selected")
        failed += 1

    waived = [row for row in read_table(TABLE) if row.status == "waived"]
    for row in waived:
        if not row.note.strip():
            print(f"FAIL {row.id}: waived without a reason")
            failed += 1
    if len(waived) > MAX_WAIVED:
        print(f"FAIL {len(waived)} rows waived, at most {MAX_WAIVED} allowed")
        failed += 1

    # The test step's results stand for the unchanged design
    baseline = {}
    if BASELINE.is_file():
        baseline = {test["name"]: test for test in json.loads(BASELINE.read_text())["tests"]}
    runnable = []
    for row in rows:
        where = f"{row.id} {row.file}:{row.line}"
        stale = where_now(row)
        if stale:
            print(f"FAIL {where}: {stale}")
            failed += 1
        elif row.status == "drawn" and not committed(row):
            print(f"FAIL {where}: a drawn row runs only once it is committed as drawn")
            failed += 1
        elif row.status == "equivalent":
            print(f"EQUIVALENT {where}: not simulated, proved by its miter")
        elif baseline.get(row.test, {}).get("category") != "pass":
            print(f"FAIL {where}: its test {row.test} did not pass in the test step ({BASELINE})")
            failed += 1
        else:
            runnable.append(row)

    killed = 0
    outcomes = json.loads(RESULTS.read_text()) if RESULTS.is_file() else {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        for row, (outcome, reason, seconds) in zip(runnable, pool.map(run_mutant, runnable)):
            where = f"{row.id} {row.file}:{row.line} [{row.klass}] {row.test} ({seconds:.0f} s)"
            outcomes[row.id] = outcome
            RESULTS.write_text(json.dumps(outcomes, indent=1) + "\n")
            if outcome == "killed" and options.record and row.status == "drawn":
                record(row.id, "caught")
            if outcome == "killed":
                print(f"PASS {where} killed: {reason}", flush=True)
                killed += 1
            elif outcome == "survived" and row.status == "waived":
                print(f"WAIVED {where} survived: {row.note}", flush=True)
            elif outcome == "survived":
                print(f"FAIL {where} survived: {row.old!r} -> {row.new!r}", flush=True)
                failed += 1
            elif outcome == "build":
                print(f"FAIL {where} does not build, the row leaves the table: {reason}", flush=True)
                failed += 1
            elif outcome == "timeout":
                print(f"FAIL {where} wall-clock time-out, not a kill: {reason}", flush=True)
                failed += 1
            else:
                print(f"FAIL {where} {outcome}: {reason}", flush=True)
                failed += 1

    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def record(ident, status):
    """Set a drawn row's status and enable it in CI."""
    lines = TABLE.read_text().splitlines(keepends=True)
    for index, raw in enumerate(lines):
        fields = raw.rstrip("\n").split("\t")
        if fields[0] == ident and len(fields) == len(COLUMNS):
            fields[7], fields[8] = status, "yes"
            moved = re.match(r"Relocated from (\S+), to be run again\.$", fields[9])
            if moved:
                fields[9] = f"Relocated from {moved.group(1)}, then {status} at its new line."
            lines[index] = "\t".join(fields) + "\n"
    TABLE.write_text("".join(lines))


def check(options):
    rows = read_table(TABLE)
    stale = 0
    for row in rows:
        problem = where_now(row)
        if row.test == NO_TEST:
            problem = "no test named yet"
        if problem:
            print(f"FAIL {row.id} {row.file}:{row.line}: {problem}")
            stale += 1
    ids = [row.id for row in rows]
    for ident in sorted({ident for ident in ids if ids.count(ident) > 1}):
        print(f"FAIL {ident} appears twice")
        stale += 1
    print(f"{len(rows)} rows, {stale} failed")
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

    commands.add_parser("draw", help=f"append rows drawn across the RTL until the table holds {ROWS}")

    retire_parser = commands.add_parser("retire", help="remove rows whose line is gone or that did not build")
    retire_parser.add_argument("ids", nargs="+")

    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--ids", nargs="+")
    run_parser.add_argument("--only-enabled", action="store_true", help="only rows with ci = yes")
    run_parser.add_argument("--record", action="store_true", help="mark drawn rows that are killed as caught, in CI")
    cores = os.cpu_count() or 2
    run_parser.add_argument("--jobs", type=int, default=int(os.environ.get("SPB_JOBS", max(1, min(4, cores // 2)))))

    relocate_parser = commands.add_parser(
        "relocate", help="point rows, or rows retired as line gone, at the line that now holds their old text")
    relocate_parser.add_argument("ids", nargs="+")
    relocate_parser.add_argument("--at", help="<file>:<line> when the old text is found in several places")

    commands.add_parser("check", help="report rows whose line no longer matches")

    options = parser.parse_args()
    os.chdir(ROOT)
    handlers = {"draw": draw, "retire": retire, "relocate": relocate, "run": run, "check": check}
    return handlers[options.command](options)


if __name__ == "__main__":
    sys.exit(main())
