#!/usr/bin/env python3
# =============================================================================
# run_model_selftest.py : build and run the reference model self-test
# =============================================================================

import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "model_selftest"
# -O1 takes a third less CPU time to build than -O2, and the run is as short
CXXFLAGS = ["-O1", "-std=c++17", "-Wall", "-Wextra"]


def main():
    BUILD.mkdir(parents=True, exist_ok=True)
    sources = sorted(str(path) for path in (ROOT / "dv" / "model").glob("*.cpp"))
    sources.append(str(ROOT / "dv" / "model" / "test" / "model_selftest.cpp"))
    binary = BUILD / "model_selftest"
    command = ["g++"] + CXXFLAGS + ["-I", str(ROOT / "dv" / "model")] + sources + ["-o", str(binary)]
    try:
        build = subprocess.run(command, capture_output=True, text=True, timeout=240)
    except (OSError, subprocess.TimeoutExpired) as error:
        print(f"FAIL model_selftest: build did not run: {error}")
        return 1
    sys.stdout.write(build.stdout + build.stderr)
    if build.returncode != 0:
        print(f"FAIL model_selftest: build failed with exit code {build.returncode}")
        return 1

    # The self-test writes scratch profiles relative to the repository root
    try:
        run = subprocess.run([str(binary), str(ROOT / "dv" / "tests" / "cases")], cwd=ROOT,
                             capture_output=True, text=True, timeout=120)
    except subprocess.TimeoutExpired:
        print("FAIL model_selftest: timed out")
        return 1
    sys.stdout.write(run.stdout + run.stderr)
    if run.returncode != 0 and "FAIL" not in run.stdout:
        print(f"FAIL model_selftest: exit code {run.returncode}")
    return 0 if run.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
