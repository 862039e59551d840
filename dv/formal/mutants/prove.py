#!/usr/bin/env python3
# =============================================================================
# prove.py : equivalence and miter proofs of equivalent mutants
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path
from string import Template

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
WORK = Path("build/formal/mutants")
TIMEOUT = 1800.0

sys.path.insert(0, str(ROOT / "dv/scripts"))
import mutants  # noqa: E402


# -----------------------------------------------------------------------------
# Mutant source
# -----------------------------------------------------------------------------
def mutant_source(row, folder):
    """Write the row's file with the fault applied and the module renamed."""
    source = Path(row.file)
    if not source.is_file():
        raise ValueError(f"{row.file} is gone")
    lines = source.read_text().splitlines(keepends=True)
    if row.line > len(lines) or lines[row.line - 1].strip() != row.old:
        raise ValueError(f"{row.file}:{row.line} no longer reads {row.old!r}")
    body = lines[row.line - 1].rstrip("\r\n")
    indent = body[:len(body) - len(body.lstrip())]
    lines[row.line - 1] = indent + row.new + lines[row.line - 1][len(body):]
    text, renamed = re.subn(r"^(\s*module\s+)(\w+)", r"\1\2_mutant", "".join(lines), count=1, flags=re.M)
    if renamed != 1:
        raise ValueError(f"no module declaration in {row.file}")
    target = folder / (source.stem + "_mutant.sv")
    target.write_text(text)
    return target


# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
def run_tool(command, folder, environment):
    """Run one proof tool in its own session; return (return code, log text) or
    None on a time-out."""
    log = folder / "proof.log"
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=HERE, env=environment, stdout=output, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            return None
    return process.returncode, log.read_text()


def prove(row):
    """Run the row's equivalence proof (eqy) or miter proof (sby); return
    (passed, message, seconds)."""
    start = time.monotonic()
    eqy_script = HERE / (row.id.lower() + ".eqy")
    sby_script = HERE / (row.id.lower() + ".sby")
    script = eqy_script if eqy_script.is_file() else sby_script
    if not script.is_file():
        return False, f"no proof script {sby_script.relative_to(ROOT)} or {eqy_script.name}", 0.0
    tool = "eqy" if script.suffix == ".eqy" else "sby"
    if shutil.which(tool) is None:
        return False, f"{tool} not found", 0.0
    folder = WORK / row.id
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    try:
        mutant = mutant_source(row, folder)
    except ValueError as error:
        return False, str(error), 0.0
    environment = dict(os.environ, SPB_MUTANT=str(mutant.resolve()), TMPDIR="/tmp")
    log = folder / "proof.log"

    # eqy reads no environment, so the paths are written into a copy of the script
    if tool == "eqy":
        config = folder / script.name
        config.write_text(Template(script.read_text()).substitute(SPB_ROOT=str(ROOT), SPB_MUTANT=str(mutant.resolve())))
        command = ["eqy", "-f", "-d", str((folder / "eqy").resolve()), str(config.resolve())]
    else:
        command = ["sby", "-f", "--prefix", str((folder / "sby").resolve()), script.name]

    result = run_tool(command, folder, environment)
    seconds = time.monotonic() - start
    if result is None:
        return False, f"no result in {TIMEOUT:g} s (see {log})", seconds
    returncode, text = result
    status = re.findall(r"DONE \((\w+), rc=\d+\)", text)
    if returncode == 0 and status and set(status) == {"PASS"}:
        if tool == "eqy":
            return True, "original and mutant proved equivalent by eqy", seconds
        return True, "outputs equal by induction, every cover reached", seconds
    failing = [word for word in status if word != "PASS"]
    return False, f"{tool} {failing[0] if failing else 'error'} (see {log})", seconds


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equivalent with eqy or a miter of the original and the mutant.")
    parser.add_argument("ids", nargs="+", help="mutant ids, for example M013")
    parser.add_argument("--jobs", type=int, default=1, help="proofs run at once (default: 1)")
    options = parser.parse_args()
    os.chdir(ROOT)

    rows = {row.id: row for row in mutants.read_table(mutants.TABLE)}
    passed = failed = 0
    found = []
    for ident in options.ids:
        if ident in rows:
            found.append(rows[ident])
        else:
            print(f"FAIL {ident}: not in {mutants.TABLE}")
            failed += 1

    # Results print in the order of the ids
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        for row, (ok, message, seconds) in zip(found, pool.map(prove, found)):
            print(f"{'PASS' if ok else 'FAIL'} {row.id} {row.file}:{row.line} ({seconds:.0f} s): {message}", flush=True)
            passed += ok
            failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
