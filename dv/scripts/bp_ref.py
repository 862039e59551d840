#!/usr/bin/env python3
# =============================================================================
# bp_ref.py : floating-point q-ary belief propagation reference
# =============================================================================

import os

# One BLAS thread per process, because points and chunks run in parallel
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import concurrent.futures
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import spb_code  # noqa: E402

CHUNK_BYTES = 96e6
FLOOR = 1e-15
TIE = 1e-9


# -----------------------------------------------------------------------------
# Decoder
# -----------------------------------------------------------------------------
class Decoder:
    """Layered sum-product over GF(2^m) in the same row order as the profile.

    Check nodes work in the Walsh-Hadamard domain on coefficient-permuted
    probabilities; variable nodes and stored messages are log probabilities."""

    def __init__(self, prof):
        self.prof = prof
        self.m, self.q, self.n = prof["m"], prof["q"], prof["n"]
        mul, inv = spb_code.tables(prof)
        self.mul = mul.astype(np.int64)
        self.inv = inv.astype(np.int64)

        symbols = np.arange(self.q)
        self.bits = ((symbols[:, None] >> np.arange(self.m)) & 1).astype(np.float64)
        parity = [[bin(a & b).count("1") & 1 for b in range(self.q)] for a in range(self.q)]
        self.hadamard = 1.0 - 2.0 * np.array(parity, dtype=np.float64)

        # Edges in decoding order, padded per layer to a row x degree grid
        cols, coefs, starts = [], [], []
        for row in prof["rows"]:
            starts.append(len(cols))
            for col, coef in row:
                cols.append(col)
                coefs.append(coef)
        self.cols = np.array(cols)
        self.coefs = np.array(coefs)
        self.row_starts = np.array(starts)
        self.layers = []
        for layer in prof["layers"]:
            degree = max(len(prof["rows"][row]) for row in layer)
            grid = np.full((len(layer), degree), -1)
            for slot, row in enumerate(layer):
                width = len(prof["rows"][row])
                grid[slot, :width] = starts[row] + np.arange(width)
            used = grid >= 0
            edges = grid[used]
            self.layers.append({
                "edges": edges,
                "vars": self.cols[edges],
                "used": used,
                "div": self.mul[self.inv[self.coefs[edges]]],
                "mul": self.mul[self.coefs[edges]],
            })

    # -------------------------------------------------------------------------
    # Check node
    # -------------------------------------------------------------------------
    def check_rows(self, probs, used):
        """Extrinsic distributions of z = h.x for a grid of rows.

        probs is (F, R, D, q) over z, padding slots may hold anything;
        returns the same shape, padding slots undefined."""
        spectrum = self.transform(probs)
        spectrum[:, ~used, :] = 1.0
        degree = spectrum.shape[2]
        others = np.empty_like(spectrum)
        others[:, :, 0] = 1.0
        for slot in range(1, degree):
            np.multiply(others[:, :, slot - 1], spectrum[:, :, slot - 1], out=others[:, :, slot])
        after = spectrum[:, :, degree - 1].copy()
        for slot in range(degree - 2, -1, -1):
            others[:, :, slot] *= after
            after *= spectrum[:, :, slot]
        return self.transform(others) / self.q

    def transform(self, values):
        """Walsh-Hadamard transform along the last axis."""
        flat = np.ascontiguousarray(values).reshape(-1, self.q) @ self.hadamard
        return flat.reshape(values.shape)

    def check_edges(self, probs, coefs):
        """Extrinsic variable-domain outputs of one row, for the self-test.

        probs is (F, d, q) over each edge's variable; coefs has d entries."""
        coefs = np.asarray(coefs)
        div = self.mul[self.inv[coefs]]
        mul = self.mul[coefs]
        edge = np.arange(len(coefs))[:, None]
        permuted = probs[:, edge, div]
        out = self.check_rows(permuted[:, None], np.ones((1, len(coefs)), dtype=bool))[:, 0]
        out = np.maximum(out, 0.0)[:, edge, mul]
        return out / out.sum(axis=-1, keepdims=True)

    # -------------------------------------------------------------------------
    # Decoding
    # -------------------------------------------------------------------------
    def channel(self, llr):
        """Log symbol probabilities (F, N, q) from bit LLRs log P(0)/P(1)."""
        llr = np.asarray(llr, dtype=np.float64).reshape(-1, self.n, self.m)
        logp = -(llr @ self.bits.T)
        return logp - logp.max(axis=-1, keepdims=True)

    def hard_syndrome_zero(self, decisions):
        products = self.mul[self.coefs, decisions[:, self.cols]]
        sums = np.bitwise_xor.reduceat(products, self.row_starts, axis=1)
        return ~np.any(sums, axis=1)

    def decided(self, app):
        """True for frames whose every symbol has a unique most likely value.

        A tie (an erased symbol) blocks convergence, so that a frame of zero
        LLRs is not claimed as the all-zero codeword."""
        ties = np.count_nonzero(app >= -TIE, axis=-1) > 1
        return ~np.any(ties, axis=1)

    def decode(self, llr, iters):
        """Decode bit LLRs (F, N*m). Returns decisions (F, N), converged (F)
        and iterations used (F). A frame stops at the end of the first
        iteration whose hard decision has a zero syndrome and no ties."""
        app = self.channel(llr)
        frames = app.shape[0]
        c2v = np.zeros((frames, len(self.cols), self.q))
        decisions = np.argmax(app, axis=-1)
        converged = np.zeros(frames, dtype=bool)
        used_iters = np.full(frames, iters)
        active = np.arange(frames)

        for iteration in range(1, iters + 1):
            a_app = app[active]
            a_c2v = c2v[active]
            for layer in self.layers:
                edges, variables = layer["edges"], layer["vars"]
                extrinsic = a_app[:, variables, :] - a_c2v[:, edges, :]
                extrinsic -= extrinsic.max(axis=-1, keepdims=True)
                probs = np.exp(extrinsic)
                probs /= probs.sum(axis=-1, keepdims=True)

                slot = np.arange(len(edges))[:, None]
                permuted = probs[:, slot, layer["div"]]
                used = layer["used"]
                grid = np.zeros((len(active),) + used.shape + (self.q,))
                grid[:, used, :] = permuted
                out = self.check_rows(grid, used)[:, used, :]

                peak = out.max(axis=-1, keepdims=True)
                out = np.maximum(out, peak * FLOOR)
                out = out[:, slot, layer["mul"]]
                message = np.log(out)
                message -= message.max(axis=-1, keepdims=True)

                a_c2v[:, edges, :] = message
                total = extrinsic + message
                a_app[:, variables, :] = total - total.max(axis=-1, keepdims=True)

            app[active] = a_app
            c2v[active] = a_c2v
            hard = np.argmax(a_app, axis=-1)
            decisions[active] = hard
            done = self.hard_syndrome_zero(hard) & self.decided(a_app)
            converged[active[done]] = True
            used_iters[active[done]] = iteration
            active = active[~done]
            if active.size == 0:
                break
        return decisions, converged, used_iters


class MinSumDecoder(Decoder):
    """Layered q-ary min-sum (max-log BP) on full messages, with check
    outputs scaled by alpha. Costs are negative log probabilities relative
    to the most likely symbol. Nothing is truncated or quantized, so it
    separates the max-log loss from the losses of the fixed-point model."""

    def __init__(self, prof, alpha=1.0):
        super().__init__(prof)
        self.alpha = alpha
        self.xor = np.bitwise_xor.outer(np.arange(self.q), np.arange(self.q))

    def combine(self, a, b):
        """min over x of a[x] + b[x ^ z], for every z."""
        return (a[..., :, None] + b[..., self.xor]).min(axis=-2)

    def check_costs(self, costs, used):
        """Forward-backward min-sum over a full row x degree grid."""
        if not used.all():
            raise ValueError("min-sum decoder needs rows of equal degree within a layer")
        degree = costs.shape[2]
        forward = [costs[:, :, 0]]
        for slot in range(1, degree - 1):
            forward.append(self.combine(forward[-1], costs[:, :, slot]))
        backward = [None] * degree
        backward[degree - 1] = costs[:, :, degree - 1]
        for slot in range(degree - 2, 0, -1):
            backward[slot] = self.combine(costs[:, :, slot], backward[slot + 1])
        out = np.empty_like(costs)
        out[:, :, 0] = backward[1]
        out[:, :, degree - 1] = forward[degree - 2]
        for slot in range(1, degree - 1):
            out[:, :, slot] = self.combine(forward[slot - 1], backward[slot + 1])
        return out

    def decode(self, llr, iters):
        cost = np.asarray(llr, dtype=np.float64).reshape(-1, self.n, self.m) @ self.bits.T
        app = cost - cost.min(axis=-1, keepdims=True)
        frames = app.shape[0]
        c2v = np.zeros((frames, len(self.cols), self.q))
        decisions = np.argmin(app, axis=-1)
        converged = np.zeros(frames, dtype=bool)
        used_iters = np.full(frames, iters)
        active = np.arange(frames)

        for iteration in range(1, iters + 1):
            a_app = app[active]
            a_c2v = c2v[active]
            for layer in self.layers:
                edges, variables, used = layer["edges"], layer["vars"], layer["used"]
                extrinsic = a_app[:, variables, :] - a_c2v[:, edges, :]
                extrinsic -= extrinsic.min(axis=-1, keepdims=True)

                slot = np.arange(len(edges))[:, None]
                grid = extrinsic[:, slot, layer["div"]].reshape((len(active),) + used.shape + (self.q,))
                out = self.check_costs(grid, used).reshape(len(active), len(edges), self.q)
                out = out[:, slot, layer["mul"]]
                out = self.alpha * (out - out.min(axis=-1, keepdims=True))

                a_c2v[:, edges, :] = out
                total = extrinsic + out
                a_app[:, variables, :] = total - total.min(axis=-1, keepdims=True)

            app[active] = a_app
            c2v[active] = a_c2v
            hard = np.argmin(a_app, axis=-1)
            decisions[active] = hard
            done = self.hard_syndrome_zero(hard)
            converged[active[done]] = True
            used_iters[active[done]] = iteration
            active = active[~done]
            if active.size == 0:
                break
        return decisions, converged, used_iters


# -----------------------------------------------------------------------------
# AWGN simulation
# -----------------------------------------------------------------------------
def sigma_for(prof, ebn0):
    rate = prof["k"] / prof["n"]
    return np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0 / 10.0)))


def chunk_seed(seed, ebn0, chunk):
    return np.random.SeedSequence([seed, int(round((ebn0 + 100.0) * 1000.0)), chunk])


_DECODERS = {}


def codewords(prof, rng, frames):
    """Random codewords: encoded when the profile is encodable, otherwise
    drawn from the null space of H."""
    if prof["encodable"]:
        return spb_code.encode(prof, rng.integers(0, prof["q"], size=(frames, prof["k"])))
    basis = spb_code.null_space(prof)
    field = spb_code.gf(prof)
    weights = field(rng.integers(0, prof["q"], size=(frames, basis.shape[0])))
    return np.array(weights @ basis, dtype=np.int64)


def run_chunk(prof_path, ebn0, frames, iters, seed, chunk, alpha=None):
    key = (prof_path, alpha)
    if key not in _DECODERS:
        prof = spb_code.read_prof(prof_path)
        _DECODERS[key] = Decoder(prof) if alpha is None else MinSumDecoder(prof, alpha)
    decoder = _DECODERS[key]
    prof = decoder.prof
    rng = np.random.default_rng(chunk_seed(seed, ebn0, chunk))
    kcols, m = prof["k"], prof["m"]

    word = codewords(prof, rng, frames)
    info = word[:, :kcols]
    bits = spb_code.bits_from_symbols(word, m)
    sigma = sigma_for(prof, ebn0)
    received = (1.0 - 2.0 * bits) + sigma * rng.standard_normal(bits.shape)
    llr = 2.0 * received / sigma ** 2

    decisions, converged, iterations = decoder.decode(llr, iters)
    info_bits = spb_code.bits_from_symbols(info, m)
    out_bits = spb_code.bits_from_symbols(decisions[:, :kcols], m)
    wrong = np.any(decisions != word, axis=1)
    return {
        "frames": frames,
        "frame_errors": int(wrong.sum()),
        "bit_errors": int((info_bits != out_bits).sum()),
        "undetected": int((wrong & converged).sum()),
        "iterations": int(iterations.sum()),
        "bits": frames * kcols * m,
    }


def chunk_frames(prof):
    per_frame = len(prof["edges_list"]) * prof["q"] * 8 * 3
    return int(max(16, min(500, CHUNK_BYTES // per_frame)))


def simulate(prof_path, points, frames, iters, seed, jobs, alpha=None):
    """Run every Eb/N0 point; chunks of every point share one process pool."""
    prof = spb_code.read_prof(prof_path)
    size = chunk_frames(prof)
    tasks = []
    for ebn0 in points:
        for chunk, start in enumerate(range(0, frames, size)):
            tasks.append((ebn0, chunk, min(size, frames - start)))

    start_time = time.monotonic()
    totals = {ebn0: None for ebn0 in points}
    finish = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_chunk, str(prof_path), ebn0, count, iters, seed, chunk, alpha): ebn0
                   for ebn0, chunk, count in tasks}
        for future in concurrent.futures.as_completed(futures):
            ebn0 = futures[future]
            result = future.result()
            if totals[ebn0] is None:
                totals[ebn0] = result
            else:
                for key in result:
                    totals[ebn0][key] += result[key]
            finish[ebn0] = time.monotonic() - start_time
    return totals, finish, time.monotonic() - start_time


def main(argv=None):
    parser = argparse.ArgumentParser(description="q-ary BP frame and bit error rates on BPSK over AWGN")
    parser.add_argument("--prof", required=True)
    parser.add_argument("--ebn0", type=float, nargs="+", required=True)
    parser.add_argument("--frames", type=int, default=5000)
    parser.add_argument("--iters", type=int, default=None, help="default: the profile's limit")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--minsum", type=float, default=None, metavar="ALPHA",
                        help="decode with full-message min-sum, check outputs scaled by ALPHA")
    args = parser.parse_args(argv)

    prof = spb_code.read_prof(args.prof)
    iters = args.iters if args.iters is not None else prof["iters"]
    jobs = max(1, min(args.jobs, os.cpu_count() or 1))
    totals, finish, elapsed = simulate(args.prof, args.ebn0, args.frames, iters, args.seed, jobs,
                                      args.minsum)

    decoder = "BP" if args.minsum is None else f"min-sum, check outputs x {args.minsum:g}"
    print(f"# {prof['name']}: GF({prof['q']}), N {prof['n']}, M {prof['mrows']}, "
          f"{iters} iterations, layered {decoder}, seed {args.seed}, {jobs} jobs")
    print("# undet: wrong frames that converged; seconds: wall time until the point finished")
    print(f"# {'ebn0':>6} {'frames':>7} {'errors':>7} {'fer':>10} {'ber':>10} "
          f"{'iters':>6} {'undet':>5} {'seconds':>8}")
    for ebn0 in args.ebn0:
        total = totals[ebn0]
        fer = total["frame_errors"] / total["frames"]
        ber = total["bit_errors"] / total["bits"]
        mean_iters = total["iterations"] / total["frames"]
        print(f"  {ebn0:6.2f} {total['frames']:7d} {total['frame_errors']:7d} {fer:10.3e} {ber:10.3e} "
              f"{mean_iters:6.2f} {total['undetected']:5d} {finish[ebn0]:8.1f}")
    print(f"# elapsed {elapsed:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
