#!/usr/bin/env python3
# =============================================================================
# ci_estimate.py : replay of the CI schedule over CPU seconds
# =============================================================================

import argparse
import os
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/scripts"))
import run_tests  # noqa: E402

# -----------------------------------------------------------------------------
# CPU seconds measured on this release
# -----------------------------------------------------------------------------
# Builds with coverage, from an empty compiler cache as in a clean run.
# Models not listed here count at TB_SECONDS each.
BUILD_SECONDS = {
    "top/offload":     481.0,
    "top/inline":      441.0,
    "tb/dec_core":     240.0,
    "tb/fb_unit":      142.0,
    "tb/vn_unit":       62.0,
    "tb/ecn":           51.0,
    "tb/profile_mgr":   47.0,
    "tb/msg_mem":       40.0,
}
TB_SECONDS = 18.0

# Steps outside make test. make coverage was not timed on this release.
STEPS = {
    "lint":          84.0,
    "elab":          276.0,
    "coverage":      8.0,
    "formal":        244.0,
    "mutant-proofs": 197.0,
    "mutants":       297.0,
}


def step_width(name, cores):
    """Cores a step can use at once, as .ci/run starts it."""
    formal_jobs = 2 if cores >= 8 else 1
    widths = {"lint": 2, "elab": 2, "coverage": 1, "formal": formal_jobs, "mutant-proofs": formal_jobs,
              "mutants": cores}
    return min(widths[name], cores)


def parse_pairs(texts):
    pairs = {}
    for text in texts or []:
        key, _, value = text.partition("=")
        pairs[key] = float(value)
    return pairs


# -----------------------------------------------------------------------------
# Replay
# -----------------------------------------------------------------------------
class Job:
    def __init__(self, name, seconds, width, lane=None):
        self.name = name
        self.left = seconds
        self.width = width
        self.lane = lane
        self.rate = 0.0


def share(jobs, cores):
    """Cores split evenly between running jobs, none above its width."""
    left = cores
    open_jobs = sorted(jobs, key=lambda job: job.width)
    for index, job in enumerate(open_jobs):
        fair = left / (len(open_jobs) - index)
        job.rate = min(job.width, fair)
        left -= job.rate


def replay(options, tests, seconds, builds_cpu):
    cores = options.cores
    workers = options.workers or cores
    slots = max(2, cores // 2)
    build_width = min(options.build_width, cores)
    median = sorted(seconds.values())[len(seconds) // 2] if seconds else 60.0

    # make test's order: models by their tests' total seconds, tests longest first
    waiting, work = {}, {}
    for test in tests:
        estimate = seconds.get(test["name"], median)
        waiting.setdefault(test["build"], []).append((estimate, test["name"]))
        work[test["build"]] = work.get(test["build"], 0.0) + estimate
    ready = sorted(waiting.pop(None, []), reverse=True)
    builds = sorted(waiting, key=lambda key: -work[key])

    # Lanes: lists of steps run one after another, some from the start and
    # some once make test has ended
    lanes = [[step for step in lane.split(",") if step] for lane in options.beside]
    after = [[step for step in lane.split(",") if step] for lane in options.after]
    running, ended = [], {}
    lane_jobs = {}

    def start_lane(index, lane):
        if lane:
            name = lane.pop(0)
            job = Job(name, STEPS[name], step_width(name, cores), lane=(index, lane))
            running.append(job)

    for index, lane in enumerate(lanes):
        start_lane(index, lane)

    busy_workers = 0
    building = 0
    now = 0.0
    step = 1.0
    test_end = None
    while True:
        # make test hands out work to free workers
        while test_end is None and busy_workers < workers:
            if builds and building < slots:
                key = builds.pop(0)
                running.append(Job("build " + key, builds_cpu.get(key, TB_SECONDS), build_width))
                building += 1
                busy_workers += 1
            elif ready:
                estimate, name = ready.pop(0)
                running.append(Job("test " + name, estimate, 1.0))
                busy_workers += 1
            else:
                break
        if test_end is None and not builds and building == 0 and not ready and busy_workers == 0:
            test_end = now
            ended["test"] = now
            for index, lane in enumerate(after):
                start_lane(len(lanes) + index, lane)
        if not running:
            break

        share(running, cores)
        now += step
        for job in list(running):
            job.left -= job.rate * step
            if job.left > 0:
                continue
            running.remove(job)
            if job.name.startswith("build "):
                key = job.name[6:]
                building -= 1
                busy_workers -= 1
                ready.extend(waiting.pop(key, []))
                ready.sort(reverse=True)
            elif job.name.startswith("test "):
                busy_workers -= 1
            else:
                ended[job.name] = now
                start_lane(*job.lane)
    return now, ended


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(
        description="Replay make test's scheduling and the CI lanes over CPU seconds, with the cores shared evenly "
                    "between running jobs.")
    parser.add_argument("--cores", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--workers", type=int, help="test workers (default: the cores)")
    parser.add_argument("--build-width", type=float, default=1.6, help="cores one model build can use (default 1.6)")
    parser.add_argument("--build", nargs="*", metavar="MODEL=SECONDS", help="CPU seconds of a model build")
    parser.add_argument("--test", nargs="*", metavar="TEST=SECONDS", help="CPU seconds of a test")
    parser.add_argument("--step", nargs="*", metavar="STEP=SECONDS", help="CPU seconds of a CI step")
    parser.add_argument("--beside", nargs="*", default=["lint,elab", "formal,mutant-proofs"], metavar="STEP,STEP",
                        help="lanes that start with make test (default: those of .ci/run)")
    parser.add_argument("--after", nargs="*", default=["coverage,mutants"], metavar="STEP,STEP",
                        help="lanes that start when make test has ended (default: that of .ci/run)")
    options = parser.parse_args()
    os.chdir(ROOT)

    tests, errors = run_tests.parse_testlist(run_tests.TESTLIST)
    if errors:
        raise SystemExit("\n".join(errors))
    seconds = run_tests.read_seconds(run_tests.TEST_SECONDS)
    seconds.update(parse_pairs(options.test))
    builds_cpu = dict(BUILD_SECONDS, **parse_pairs(options.build))
    STEPS.update(parse_pairs(options.step))

    missing = [test["name"] for test in tests if test["name"] not in seconds]
    total, ended = replay(options, tests, seconds, builds_cpu)
    models = {test["build"] for test in tests if test["build"]}
    build_cpu = sum(builds_cpu.get(key, TB_SECONDS) for key in models)
    median = sorted(seconds.values())[len(seconds) // 2] if seconds else 60.0
    test_cpu = sum(seconds.get(test["name"], median) for test in tests)
    print(f"{options.cores} cores, {options.workers or options.cores} test workers")
    print(f"make test: {len(models)} models, {build_cpu:.0f} CPU-s; {len(tests)} tests, {test_cpu:.0f} CPU-s"
          + (f" ({len(missing)} without seconds, counted at the median)" if missing else ""))
    for name, end in sorted(ended.items(), key=lambda item: item[1]):
        print(f"{name:<14} ends at {end:7.0f} s")
    print(f"total {total:.0f} s ({total / 60:.0f} min)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
