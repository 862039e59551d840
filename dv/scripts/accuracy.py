#!/usr/bin/env python3
# =============================================================================
# accuracy.py : fixed-point model against q-ary belief propagation
# =============================================================================

import os

# One BLAS thread per process, because chunks run in parallel
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import concurrent.futures
import math
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

try:
    import numpy as np
    import bp_ref
    import spb_code
except ImportError as _error:
    print(f"FAIL {'accuracy_quick' if '--quick' in sys.argv else 'accuracy'}: {_error}")
    sys.exit(1)

PROFILE = ROOT / "dv" / "tests" / "cases" / "testcode.prof"
MODEL = ROOT / "dv" / "model"
BUILD = ROOT / "build" / "accuracy"
CLI = BUILD / "accuracy_cli"
CXXFLAGS = ["-O2", "-std=c++17", "-Wall", "-Wextra"]

TARGET_FER = 1e-2
GAP_LIMIT = 0.4
MAX_JOBS = 6
CHUNK = 250
WILSON_Z = 1.959964

# The LLR scale and offset were chosen on seed family 1, so the full run
# confirms them on another family.
SEED = 2
TUNING_SEED = 1

# Model LLR = round(SCALE x natural-log LLR), clipped to -127..127
SCALE = 8.0

FULL_POINTS = (1.2, 1.4, 1.6, 1.8, 2.0, 2.2)

# Quick mode: BP crosses FER 1e-2 near QUICK_BP_POINT (full run, 5,000 frames)
QUICK_BP_POINT = 1.55
QUICK_FRAMES = 300
QUICK_ERRORS = 8

SWEEP_SCALES = (4.0, 8.0, 16.0)
SWEEP_OFFSETS = (0, 2, 4, 6, 8, 12, 16, 24)
SWEEP_POINTS = (1.25, 1.5, 1.75, 2.0, 2.25, 2.5)
SWEEP_FRAMES = 1000


# -----------------------------------------------------------------------------
# Model driver
# -----------------------------------------------------------------------------
def build_cli():
    """Compile the driver unless it is newer than every model source."""
    sources = sorted(MODEL.glob("*.cpp")) + [MODEL / "test" / "accuracy_cli.cpp"]
    inputs = sources + sorted(MODEL.glob("*.h"))
    if CLI.is_file() and CLI.stat().st_mtime > max(path.stat().st_mtime for path in inputs):
        return
    BUILD.mkdir(parents=True, exist_ok=True)
    scratch = BUILD / f"accuracy_cli.{os.getpid()}"
    command = ["g++"] + CXXFLAGS + ["-I", str(MODEL)] + [str(path) for path in sources] + ["-o", str(scratch)]
    result = subprocess.run(command, capture_output=True, text=True, timeout=300)
    if result.returncode != 0:
        raise RuntimeError(f"accuracy_cli build failed:\n{result.stdout}{result.stderr}")
    os.replace(scratch, CLI)


def model_decode(prof, llr, offset):
    """Decisions (F, N), statuses and iterations of the C++ model."""
    frames = llr.shape[0]
    result = subprocess.run([str(CLI), prof["path"], str(offset)], input=llr.astype(np.int8).tobytes(),
                            capture_output=True, timeout=1800)
    if result.returncode != 0:
        raise RuntimeError(f"accuracy_cli exit {result.returncode}: {result.stderr.decode().strip()}")
    width = prof["n"] + 2
    if len(result.stdout) != frames * width:
        raise RuntimeError(f"accuracy_cli returned {len(result.stdout)} bytes for {frames} frames")
    records = np.frombuffer(result.stdout, dtype=np.uint8).reshape(frames, width)
    return records[:, 2:], records[:, 0], records[:, 1]


def quantize(llr, scale):
    return np.clip(np.rint(scale * llr), -127, 127).astype(np.int8)


# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
_DECODERS = {}


def run_chunk(prof_path, ebn0, chunk, frames, seed, configs):
    """One chunk of frames at one point: BP once, the model once per
    (scale, offset), every decoder on the same noise."""
    if prof_path not in _DECODERS:
        _DECODERS[prof_path] = bp_ref.Decoder(spb_code.read_prof(prof_path))
    decoder = _DECODERS[prof_path]
    prof = decoder.prof
    rng = np.random.default_rng(np.random.SeedSequence([seed, int(round((ebn0 + 100.0) * 1000.0)), chunk]))

    word = bp_ref.codewords(prof, rng, frames)
    bits = spb_code.bits_from_symbols(word, prof["m"])
    sigma = bp_ref.sigma_for(prof, ebn0)
    received = (1.0 - 2.0 * bits) + sigma * rng.standard_normal(bits.shape)
    llr = 2.0 * received / sigma ** 2

    decisions, converged, iterations = decoder.decode(llr, prof["iters"])
    wrong = np.any(decisions != word, axis=1)
    out = {"bp": (int(wrong.sum()), int((wrong & converged).sum()), int(iterations.sum()))}
    for scale, offset in configs:
        decisions, status, iterations = model_decode(prof, quantize(llr, scale), offset)
        wrong = np.any(decisions != word, axis=1)
        out[scale, offset] = (int(wrong.sum()), int((wrong & (status == 0)).sum()), int(iterations.sum()))
    return ebn0, frames, out


def simulate(points, frames, configs, jobs, seed, profile=PROFILE):
    """Totals per point and decoder: [frames, errors, undetected, iterations]."""
    tasks = []
    for ebn0 in points:
        for chunk, start in enumerate(range(0, frames, CHUNK)):
            tasks.append((ebn0, chunk, min(CHUNK, frames - start)))
    # Longest tasks first: the low points run every iteration
    tasks.sort(key=lambda task: task[0])

    totals = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_chunk, str(profile), ebn0, chunk, count, seed, configs)
                   for ebn0, chunk, count in tasks]
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            ebn0, count, out = future.result()
            counts = " ".join(f"{key if key == 'bp' else 'model'} {value[0]}" for key, value in out.items())
            print(f"# chunk {done}/{len(futures)} at {ebn0:.2f} dB, {count} frames: {counts}",
                  file=sys.stderr, flush=True)
            for key, (errors, undetected, iterations) in out.items():
                total = totals.setdefault((ebn0, key), [0, 0, 0, 0])
                total[0] += count
                total[1] += errors
                total[2] += undetected
                total[3] += iterations
    return totals


# -----------------------------------------------------------------------------
# Curves
# -----------------------------------------------------------------------------
def wilson(errors, frames):
    """95% Wilson score interval of a frame error rate."""
    z = WILSON_Z
    fer = errors / frames
    centre = (fer + z * z / (2 * frames)) / (1 + z * z / frames)
    half = z / (1 + z * z / frames) * math.sqrt(fer * (1 - fer) / frames + z * z / (4 * frames * frames))
    return (0.0 if errors == 0 else max(0.0, centre - half)), min(1.0, centre + half)


def crossing_of(points, fer, frames):
    """Eb/N0 where the FER first falls to TARGET_FER, by linear interpolation
    of log(FER) between the two points around it. Returns (value, floored,
    reason): a point with a zero FER counts as half an error (floored), and
    value is None when the points do not bracket the target."""
    if fer[0] <= TARGET_FER:
        return None, False, f"FER {fer[0]:.2e} at {points[0]} dB is already at or below the target"
    for index in range(1, len(points)):
        if fer[index] > TARGET_FER:
            continue
        high = fer[index - 1]
        floored = fer[index] == 0.0
        low = min(0.5 / frames, TARGET_FER) if floored else fer[index]
        if low >= TARGET_FER:
            return points[index], floored, ""
        share = (math.log(high) - math.log(TARGET_FER)) / (math.log(high) - math.log(low))
        return points[index - 1] + share * (points[index] - points[index - 1]), floored, ""
    return None, False, f"FER {fer[-1]:.2e} at {points[-1]} dB is still above the target"


def crossing(points, errors, frames):
    return crossing_of(points, [count / frames for count in errors], frames)


def crossing_interval(points, errors, frames):
    """Crossings of the lower and upper Wilson bounds of every point. The
    upper bound curve crosses later. None where a bound curve does not
    bracket the target."""
    bounds = [wilson(count, frames) for count in errors]
    early = crossing_of(points, [low for low, _ in bounds], frames)[0]
    late = crossing_of(points, [high for _, high in bounds], frames)[0]
    return early, late


def jobs_for(requested):
    return max(1, min(requested, MAX_JOBS, os.cpu_count() or 1))


def header(prof, scale_text, offset_text, frames, jobs, seed):
    print(f"# {prof['name']}: GF({prof['q']}), N {prof['n']}, K {prof['k']}, n_m {prof['nm']}, "
          f"budget {prof['budget']}, {prof['iters']} iterations, BPSK over AWGN, seed family {seed}")
    print(f"# BP gets LLR 2y/sigma^2. The model gets round({scale_text} x LLR) clipped to -127..127, "
          f"offset {offset_text}.")
    print(f"# {frames} frames per point on {jobs} processes, the same noise for every decoder. "
          f"A frame error is any wrong codeword symbol.")


# -----------------------------------------------------------------------------
# Full run
# -----------------------------------------------------------------------------
def full_run(args, prof):
    scale = args.scale
    offset = prof["offset"] if args.offset is None else args.offset
    points = sorted(args.points or FULL_POINTS)
    jobs = jobs_for(args.jobs)
    header(prof, f"{scale:g}", f"{offset}{'' if args.offset is not None else ' (profile)'}", args.frames, jobs, args.seed)

    start = time.monotonic()
    totals = simulate(points, args.frames, [(scale, offset)], jobs, args.seed, args.profile)
    elapsed = time.monotonic() - start

    if Path(args.profile).resolve() == PROFILE:
        print(f"# LLR scale and offset were chosen on seed family {TUNING_SEED}. This run uses seed family {args.seed}.")
    print("# FER intervals are 95% Wilson intervals.")
    print(f"  {'ebn0':>5} {'frames':>6} {'bp_err':>6} {'bp_fer':>9} {'bp_fer_95%':>18} {'bp_it':>5} {'bp_und':>6} "
          f"{'mod_err':>7} {'mod_fer':>9} {'mod_fer_95%':>18} {'mod_it':>6} {'mod_und':>7}")
    curves = {"bp": [], "model": []}
    for ebn0 in points:
        text = ""
        for name, key, width in (("bp", "bp", 6), ("model", (scale, offset), 7)):
            frames, errors, undetected, iterations = totals[ebn0, key]
            curves[name].append(errors)
            low, high = wilson(errors, frames)
            text += (f" {errors:{width}d} {errors / frames:9.2e} {low:9.2e}..{high:8.2e} "
                     f"{iterations / frames:{width - 1}.2f} {undetected:{width}d}")
        print(f"  {ebn0:5.2f} {frames:6d}{text}")

    bp_point, bp_floored, bp_reason = crossing(points, curves["bp"], args.frames)
    model_point, model_floored, model_reason = crossing(points, curves["model"], args.frames)
    bp_early, bp_late = crossing_interval(points, curves["bp"], args.frames)
    model_early, model_late = crossing_interval(points, curves["model"], args.frames)
    print(f"# elapsed {elapsed:.1f} s")

    problems = []
    if bp_point is None:
        problems.append(f"BP curve does not cross FER {TARGET_FER:g}: {bp_reason}")
    if model_point is None:
        problems.append(f"model curve does not cross FER {TARGET_FER:g}: {model_reason}")
    for name, floored in (("BP", bp_floored), ("model", model_floored)):
        if floored:
            problems.append(f"{name} has no errors at the point after its crossing, so the crossing is not "
                            "resolved (add a point)")
    if problems:
        for problem in problems:
            print(f"FAIL accuracy: {problem}")
        return 1

    def span(low, high):
        return f"{'-' if low is None else f'{low:.3f}'} to {'-' if high is None else f'{high:.3f}'}"

    gap = model_point - bp_point
    gap_low = model_early - bp_late if model_early is not None and bp_late is not None else None
    gap_high = model_late - bp_early if model_late is not None and bp_early is not None else None
    print(f"# Crossings of FER {TARGET_FER:g}, with the crossings of the lower and upper FER bounds:")
    print(f"#   BP     {bp_point:.3f} dB ({span(bp_early, bp_late)} dB)")
    print(f"#   model  {model_point:.3f} dB ({span(model_early, model_late)} dB)")
    print(f"#   gap    {gap:.3f} dB ({span(gap_low, gap_high)} dB), limit {GAP_LIMIT} dB")
    print("# The gap interval pairs the early end of one crossing with the late end of the other, so it is "
          "wider than a joint 95% interval.")
    if gap_high is None or gap_high > GAP_LIMIT:
        print(f"# The upper end of the gap interval is not below {GAP_LIMIT} dB.")
    if gap > GAP_LIMIT:
        print(f"FAIL accuracy: gap {gap:.3f} dB ({span(gap_low, gap_high)} dB) exceeds {GAP_LIMIT} dB, "
              f"seed family {args.seed}")
        return 1
    print(f"PASS accuracy: gap {gap:.3f} dB ({span(gap_low, gap_high)} dB) at FER {TARGET_FER:g} "
          f"(limit {GAP_LIMIT} dB), seed family {args.seed}")
    return 0


# -----------------------------------------------------------------------------
# Quick run
# -----------------------------------------------------------------------------
def quick_run(args, prof):
    scale = args.scale
    offset = prof["offset"] if args.offset is None else args.offset
    frames = args.frames if args.frames_given else QUICK_FRAMES
    low, high = QUICK_BP_POINT, round(QUICK_BP_POINT + GAP_LIMIT, 3)
    jobs = jobs_for(args.jobs)
    header(prof, f"{scale:g}", f"{offset}", frames, jobs, args.seed)
    print(f"# Quick check on {frames} frames, which cannot resolve a {GAP_LIMIT} dB gap. BP crosses FER "
          f"{TARGET_FER:g} near {low} dB (full run).")
    print(f"# Pass: the model has at most {QUICK_ERRORS} errors at {high} dB and BP at most {QUICK_ERRORS} "
          f"at {low} dB. The full run predicts about 2 and 3.")
    print("# This catches a gap of roughly 0.6 dB or more, not one just over the limit; the full run decides.")

    start = time.monotonic()
    totals = simulate([low, high], frames, [(scale, offset)], jobs, args.seed)
    elapsed = time.monotonic() - start

    print(f"  {'ebn0':>5} {'frames':>6} {'bp_err':>6} {'bp_fer':>9} {'mod_err':>7} {'mod_fer':>9}")
    for ebn0 in (low, high):
        bp_errors = totals[ebn0, "bp"][1]
        model_errors = totals[ebn0, (scale, offset)][1]
        print(f"  {ebn0:5.2f} {frames:6d} {bp_errors:6d} {bp_errors / frames:9.2e} "
              f"{model_errors:7d} {model_errors / frames:9.2e}")
    print(f"# elapsed {elapsed:.1f} s")

    status = 0
    bp_errors = totals[low, "bp"][1]
    model_errors = totals[high, (scale, offset)][1]
    if bp_errors > QUICK_ERRORS:
        print(f"FAIL accuracy_quick: BP shows {bp_errors} errors at {low} dB, so its crossing has moved")
        status = 1
    if model_errors > QUICK_ERRORS:
        print(f"FAIL accuracy_quick: model shows {model_errors} errors in {frames} frames at {high} dB")
        status = 1
    if status == 0:
        print(f"PASS accuracy_quick: model {model_errors} errors at {high} dB, BP {bp_errors} at {low} dB, "
              f"bound {QUICK_ERRORS} in {frames}")
    return status


# -----------------------------------------------------------------------------
# Sweep
# -----------------------------------------------------------------------------
def sweep_run(args, prof):
    scales = args.scales or list(SWEEP_SCALES)
    offsets = args.offsets or list(SWEEP_OFFSETS)
    points = sorted(args.points or SWEEP_POINTS)
    frames = args.frames if args.frames_given else SWEEP_FRAMES
    jobs = jobs_for(args.jobs)
    configs = [(scale, offset) for scale in scales for offset in offsets]
    header(prof, "scale", "swept", frames, jobs, args.seed)

    start = time.monotonic()
    totals = simulate(points, frames, configs, jobs, args.seed, args.profile)
    elapsed = time.monotonic() - start

    def errors_of(key):
        return [totals[ebn0, key][1] for ebn0 in points]

    bp_point, bp_floored, bp_reason = crossing(points, errors_of("bp"), frames)
    fer_columns = " ".join(f"{ebn0:8.2f}" for ebn0 in points)
    print(f"# frame errors per point (dB), crossing of FER {TARGET_FER:g} and gap to BP")
    print(f"  {'scale':>5} {'offset':>6} {'nats':>5} {fer_columns} {'cross':>6} {'gap':>6}")
    bp_text = " ".join(f"{count:8d}" for count in errors_of("bp"))
    bp_cross = f"{bp_point:6.3f}" if bp_point is not None else f"{'-':>6}"
    print(f"  {'BP':>5} {'':>6} {'':>5} {bp_text} {bp_cross}{'*' if bp_floored else ''}")

    results = []
    for scale, offset in configs:
        errors = errors_of((scale, offset))
        point, floored, _ = crossing(points, errors, frames)
        gap = point - bp_point if point is not None and bp_point is not None else None
        results.append((gap, scale, offset))
        text = " ".join(f"{count:8d}" for count in errors)
        cross = f"{point:6.3f}{'*' if floored else ' '}" if point is not None else f"{'-':>6} "
        gap_text = f"{gap:6.3f}" if gap is not None else f"{'-':>6}"
        print(f"  {scale:5g} {offset:6d} {offset / scale:5.2f} {text} {cross}{gap_text}")
    print("# * the point after the crossing had no errors and counts as half an error, so the crossing is rough;")
    print("#   - the points do not bracket the crossing")
    print(f"# elapsed {elapsed:.1f} s")

    if bp_point is None:
        print(f"FAIL accuracy_sweep: BP curve does not cross FER {TARGET_FER:g}: {bp_reason}")
        return 1
    ranked = sorted(result for result in results if result[0] is not None)
    if not ranked:
        print("FAIL accuracy_sweep: no model setting crosses the target within the points")
        return 1
    for gap, scale, offset in ranked[:5]:
        print(f"# best: scale {scale:g}, offset {offset}, gap {gap:.3f} dB")
    return 0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="Eb/N0 gap between the fixed-point model and q-ary BP at FER 1e-2")
    mode = parser.add_mutually_exclusive_group()
    mode.add_argument("--quick", action="store_true", help="two points, 300 frames, coarse bound")
    mode.add_argument("--sweep", action="store_true", help="model FER over LLR scales and offsets")
    parser.add_argument("--profile", type=Path, default=PROFILE, help="profile of the full run and sweep (default: the test code)")
    parser.add_argument("--frames", type=int, default=None, help="frames per point (full run 5000)")
    parser.add_argument("--points", type=float, nargs="+", default=None, help="Eb/N0 points in dB")
    parser.add_argument("--scale", type=float, default=SCALE, help=f"model LLR units per nat (default {SCALE:g})")
    parser.add_argument("--offset", type=int, default=None, help="compensation offset (default: the profile's)")
    parser.add_argument("--scales", type=float, nargs="+", default=None, help="sweep scales")
    parser.add_argument("--offsets", type=int, nargs="+", default=None, help="sweep offsets")
    parser.add_argument("--seed", type=int, default=None,
                        help=f"seed family of the noise (full run {SEED}, quick and sweep {TUNING_SEED})")
    parser.add_argument("--jobs", type=int, default=None, help="processes (at most 6; quick default 4)")
    args = parser.parse_args(argv)
    args.frames_given = args.frames is not None
    if args.seed is None:
        args.seed = TUNING_SEED if args.quick or args.sweep else SEED
    if args.frames is None:
        args.frames = 5000
    if args.jobs is None:
        args.jobs = 4 if args.quick else MAX_JOBS
    name = "accuracy_quick" if args.quick else "accuracy_sweep" if args.sweep else "accuracy"

    if args.frames < 1 or not 0 < args.scale <= 127:
        print(f"FAIL {name}: bad --frames or --scale")
        return 1
    for offset in ([args.offset] if args.offset is not None else []) + (args.offsets or []):
        if not 0 <= offset <= 127:
            print(f"FAIL {name}: offset {offset} outside 0..127")
            return 1

    try:
        if args.quick:
            args.profile = PROFILE
        prof = spb_code.read_prof(args.profile)
        build_cli()
        if args.quick:
            return quick_run(args, prof)
        if args.sweep:
            return sweep_run(args, prof)
        return full_run(args, prof)
    except Exception as error:  # noqa: BLE001
        print(f"FAIL {name}: {type(error).__name__}: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
