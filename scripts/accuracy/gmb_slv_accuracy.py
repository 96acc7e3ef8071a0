#!/usr/bin/env python3
"""Shortening SNR of the solver model against SciPy's eigh on synthesized loops."""

import argparse
import ctypes
import math
import os
import sys

# One BLAS thread: the matrices are small, and threads only contend on a busy machine
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np
from scipy.linalg import eigh, solve, toeplitz

TAPS_MAX = 32
WINDOW_MAX = 128
DELAYS_MAX = 32
COR_WORDS = 350
RYY_BASE = 0
RXX_BASE = 32
CROSS_BASE = 160

STATUS_OK = 0
STATUS_NAMES = {0: "OK", 1: "COND", 2: "ALL_FAILED", 3: "ABORTED", -1: "REFUSED"}
BINARY32 = 0
DOUBLE = 1
LOOP_TAIL = 0
LOOP_SHORT = 1

TARGET_DB = 0.5
RESIDUAL_BOUND = 2.0**-6
LOG2N = 10
AVG_EXP = 4
PRODUCT_SHIFT = 0
LOAD_EXP = 12
SHIFT_EXP = 16
PIVOT_EXP = 20
ITERATIONS = 24
CLOSE_RATIO = 1.5


class Job(ctypes.Structure):
    _fields_ = [
        (name, ctypes.c_int)
        for name in (
            "taps",
            "window",
            "delays",
            "delay0",
            "cor_exp",
            "rxx_exp",
            "load_exp",
            "shift_exp",
            "pivot_exp",
            "iterations",
        )
    ]


class Outcome(ctypes.Structure):
    _fields_ = [
        ("status", ctypes.c_int),
        ("delay", ctypes.c_int),
        ("delay_index", ctypes.c_int),
        ("tap_scale", ctypes.c_int),
        ("failed", ctypes.c_uint32),
        ("retried", ctypes.c_uint32),
        ("taps", ctypes.c_int * TAPS_MAX),
        ("mse", ctypes.c_double),
        ("residual", ctypes.c_double),
        ("w", ctypes.c_double * TAPS_MAX),
        ("b", ctypes.c_double * WINDOW_MAX),
        ("delay_attempts", ctypes.c_int * DELAYS_MAX),
        ("delay_mse", ctypes.c_double * DELAYS_MAX),
        ("delay_residual", ctypes.c_double * DELAYS_MAX),
        ("delay_mean_diag", ctypes.c_double * DELAYS_MAX),
        ("delay_shift", ctypes.c_double * DELAYS_MAX),
        ("delay_b", (ctypes.c_double * WINDOW_MAX) * DELAYS_MAX),
    ]


def load_model(path):
    model = ctypes.CDLL(path)
    model.gmb_slv_outcome_size.restype = ctypes.c_int
    if model.gmb_slv_outcome_size() != ctypes.sizeof(Outcome):
        sys.exit("model outcome layout does not match this script")
    model.gmb_slv_solve.argtypes = [
        ctypes.POINTER(Job),
        ctypes.POINTER(ctypes.c_longlong),
        ctypes.c_int,
        ctypes.POINTER(Outcome),
    ]
    model.gmb_slv_loop_words.argtypes = [ctypes.c_int] * 8 + [
        ctypes.c_double,
        ctypes.POINTER(ctypes.c_int),
        ctypes.POINTER(ctypes.c_longlong),
    ]
    return model


def loop_set(count):
    """Fixed set of loops: taps cycle 8, 16, 32, and two in five are short."""
    rng = np.random.default_rng(20261220)
    loops = []
    for index in range(count):
        kind = LOOP_SHORT if index % 5 in (1, 3) else LOOP_TAIL
        snr_low, snr_high = (45, 65) if kind == LOOP_SHORT else (35, 60)
        loops.append(
            {
                "index": index,
                "seed": 1000 + index,
                "kind": kind,
                "taps": (8, 16, 32)[index % 3],
                "window": int(rng.integers(16, 129)),
                "delays": int(rng.integers(4, 17)),
                "snr_db": float(rng.uniform(snr_low, snr_high)),
            }
        )
    return loops


class Reference:
    """Double-precision matrices of one job, built here from the words."""

    def __init__(self, words, job):
        taps, window = job.taps, job.window
        ryy = np.array(words[RYY_BASE : RYY_BASE + taps], dtype=float) * 2.0**-job.cor_exp
        rxx = np.array(words[RXX_BASE : RXX_BASE + window], dtype=float) * 2.0**-job.rxx_exp
        lags = taps + window + job.delays - 2
        self.cross = np.array(words[CROSS_BASE : CROSS_BASE + lags], dtype=float) * 2.0**-job.cor_exp
        self.taps, self.window = taps, window
        self.ryy = toeplitz(ryy)
        self.ryy_loaded = self.ryy + ryy[0] * 2.0**-job.load_exp * np.eye(taps)
        self.rxx = toeplitz(rxx)

    def ryx(self, delay_index):
        rows = np.arange(self.taps)[:, None]
        cols = np.arange(self.window)[None, :]
        return self.cross[delay_index + cols - rows + self.taps - 1]

    def r_delta(self, delay_index):
        ryx = self.ryx(delay_index)
        return self.rxx - ryx.T @ solve(self.ryy_loaded, ryx, assume_a="pos")

    def teq_taps(self, delay_index, b):
        return solve(self.ryy_loaded, self.ryx(delay_index) @ b, assume_a="pos")

    def snr_db(self, r_delta, b):
        """Target power over the MSE, b^T Rxx b / b^T R_delta b."""
        mse = b @ r_delta @ b
        if mse <= 0.0:
            return math.inf
        return 10.0 * math.log10((b @ self.rxx @ b) / mse)


def subspace_check(matrix, b, values, vectors):
    """Gap theorem: b's component outside the eigenvectors whose eigenvalues
    lie within g of its Rayleigh quotient is at most |R b - mu b| / g."""
    b = b / np.linalg.norm(b)
    mu = b @ matrix @ b
    residual = np.linalg.norm(matrix @ b - mu * b)
    best = None
    for cut in range(1, len(values)):
        gap = values[cut] - mu
        if gap <= 0.0 or mu - values[0] > gap:
            continue
        outside = np.linalg.norm(b - vectors[:, :cut] @ (vectors[:, :cut].T @ b))
        bound = residual / gap
        if best is None or bound < best[1]:
            best = (outside, bound, cut)
    if best is None:
        return False, math.nan, math.nan, 0
    outside, bound, cut = best
    return outside <= bound * (1.0 + 1e-6) + 1e-12, outside, bound, cut


def run(model, loops, verbose):
    within = 0
    worst_db = 0.0
    misses = []
    failures = []
    eigenpairs = 0
    worst_excess_db = 0.0
    worst_norm = 0.0
    worst_rho = 0.0
    worst_rho_double = 0.0
    close_loops = 0
    worst_tap_error = 0.0
    eigenvectors = 0
    worst_rho_other = 0.0

    for loop in loops:
        delay0 = ctypes.c_int()
        words = (ctypes.c_longlong * COR_WORDS)()
        saturated = model.gmb_slv_loop_words(
            loop["seed"],
            loop["kind"],
            loop["taps"],
            loop["window"],
            loop["delays"],
            LOG2N,
            AVG_EXP,
            PRODUCT_SHIFT,
            loop["snr_db"],
            ctypes.byref(delay0),
            words,
        )
        job = Job(
            loop["taps"],
            loop["window"],
            loop["delays"],
            delay0.value,
            AVG_EXP,
            0,
            LOAD_EXP,
            SHIFT_EXP,
            PIVOT_EXP,
            ITERATIONS,
        )
        tag = "loop={index} kind={kind} taps={taps} window={window} delays={delays}".format(
            index=loop["index"],
            kind="short" if loop["kind"] == LOOP_SHORT else "tail",
            taps=loop["taps"],
            window=loop["window"],
            delays=loop["delays"],
        )
        if saturated:
            failures.append(f"FAIL {tag}: {saturated} correlation accumulators saturated")
            continue

        single = Outcome()
        double = Outcome()
        model.gmb_slv_solve(ctypes.byref(job), words, BINARY32, ctypes.byref(single))
        model.gmb_slv_solve(ctypes.byref(job), words, DOUBLE, ctypes.byref(double))
        reference = Reference(list(words), job)

        # Reference solution, best delay by the smallest eigenvalue
        spectra = []
        for t in range(job.delays):
            matrix = reference.r_delta(t)
            values, vectors = eigh(matrix)
            spectra.append((matrix, values, vectors))
        lowest = [spectrum[1][0] for spectrum in spectra]
        best_ref = int(np.argmin(lowest))
        matrix, values, vectors = spectra[best_ref]
        snr_ref = reference.snr_db(matrix, vectors[:, 0])
        if values[1] < CLOSE_RATIO * values[0]:
            close_loops += 1

        # Model solution as the TEQ would run it
        if single.status != STATUS_OK:
            misses.append(
                f"MISS {tag}: model status {STATUS_NAMES.get(single.status)}, "
                f"reference {snr_ref:.2f} dB at delay {delay0.value + best_ref}"
            )
            continue
        best = single.delay_index
        b_model = np.array(single.b[: job.window])
        snr_model = reference.snr_db(spectra[best][0], b_model)
        w_exact = reference.teq_taps(best, b_model)
        w_model = np.ldexp(np.array(single.taps[: job.taps], dtype=float), -single.tap_scale)
        worst_tap_error = max(
            worst_tap_error, np.linalg.norm(w_model - w_exact) / np.linalg.norm(w_exact)
        )
        diff = snr_ref - snr_model
        worst_db = max(worst_db, abs(diff))
        if abs(diff) <= TARGET_DB:
            within += 1
        else:
            misses.append(
                f"MISS {tag}: model {snr_model:.2f} dB at delay {single.delay}, "
                f"reference {snr_ref:.2f} dB at delay {delay0.value + best_ref}, "
                f"difference {diff:.3f} dB"
            )
        if verbose:
            print(
                f"{tag}: model {snr_model:.2f} dB t={best} reference {snr_ref:.2f} dB "
                f"t={best_ref} lambda2/lambda1={values[1] / values[0]:.3f} "
                f"retried={single.retried:#x}"
            )

        # Final eigenvector of the binary32 path
        norm_error = abs(np.linalg.norm(b_model) - 1.0)
        worst_norm = max(worst_norm, norm_error / (job.window * 2.0**-23))
        if norm_error > job.window * 2.0**-23:
            failures.append(f"FAIL {tag}: | |b| - 1 | = {norm_error:.3g}")
        worst_rho = max(worst_rho, single.residual)
        if not single.residual <= RESIDUAL_BOUND:
            failures.append(f"FAIL {tag}: reported residual {single.residual:.3g}")
        chosen = spectra[best][0]
        mean_diag = np.trace(chosen) / job.window
        rho_double = np.linalg.norm(chosen @ b_model - single.mse * b_model) / mean_diag
        worst_rho_double = max(worst_rho_double, rho_double)
        if not rho_double <= RESIDUAL_BOUND:
            failures.append(f"FAIL {tag}: double-precision residual {rho_double:.3g}")

        # Unit norm of every eigenvector the binary32 path kept, not only the chosen one
        for t in range(job.delays):
            if single.failed >> t & 1:
                continue
            b = np.array(single.delay_b[t][: job.window])
            delay_norm = abs(np.linalg.norm(b) - 1.0)
            worst_norm = max(worst_norm, delay_norm / (job.window * 2.0**-23))
            if delay_norm > job.window * 2.0**-23:
                failures.append(f"FAIL {tag} t={t}: | |b| - 1 | = {delay_norm:.3g}")
            # The bound holds for the chosen delay only. Other delays are
            # reported, because a badly conditioned delay may exceed it.
            if t != best:
                worst_rho_other = max(worst_rho_other, single.delay_residual[t])
            eigenvectors += 1

        # Every eigenpair of the double path
        for t in range(job.delays):
            if double.failed >> t & 1:
                continue
            eigenpairs += 1
            matrix, values, vectors = spectra[t]
            mean_diag = np.trace(matrix) / job.window
            mu = double.delay_mse[t]
            b = np.array(double.delay_b[t][: job.window])
            if mu < values[0] - 1e-9 * mean_diag:
                failures.append(f"FAIL {tag} t={t}: mu {mu:.6g} below lambda1 {values[0]:.6g}")
            elif values[0] > 0.0:
                excess = 10.0 * math.log10(mu / values[0])
                worst_excess_db = max(worst_excess_db, excess)
                if excess > TARGET_DB:
                    failures.append(f"FAIL {tag} t={t}: mu {excess:.3f} dB above lambda1")
            else:
                failures.append(f"FAIL {tag} t={t}: lambda1 {values[0]:.3g} is not positive")
            passed, outside, bound, cut = subspace_check(matrix, b, values, vectors)
            if not passed:
                failures.append(
                    f"FAIL {tag} t={t}: b is {outside:.3g} outside the lowest {cut} "
                    f"eigenvectors, bound {bound:.3g}"
                )

    for line in misses + failures:
        print(line)
    print(
        f"GMB-ACCURACY eigenpairs={eigenpairs} worst_excess_db={worst_excess_db:.4f} "
        f"worst_norm_ratio={worst_norm:.3f} worst_rho={worst_rho:.3g} "
        f"worst_rho_double={worst_rho_double:.3g} worst_tap_error={worst_tap_error:.3g} "
        f"close_loops={close_loops} eigenvectors={eigenvectors} "
        f"worst_rho_other_delays={worst_rho_other:.3g} "
        f"check_failures={len(failures)}"
    )
    print(f"GMB-ACCURACY loops={len(loops)} within={within} worst_db={worst_db:.3f}")
    return not misses and not failures


def rtl_selection(loops, per_taps, required):
    """Loops for the RTL run: per tap count, windows spread from the smallest
    to the largest, plus the required loops, cheapest first."""
    chosen = {loop["index"] for loop in loops if loop["index"] in required}
    for taps in (8, 16, 32):
        group = sorted((loop for loop in loops if loop["taps"] == taps), key=lambda l: l["window"])
        picks = [group[round(k * (len(group) - 1) / (per_taps - 1))] for k in range(per_taps)]
        for loop in picks:
            chosen.add(loop["index"])
    selected = [loop for loop in loops if loop["index"] in chosen]
    return sorted(selected, key=lambda l: (l["taps"] * l["window"] ** 2 * l["delays"], l["index"]))


def write_cases(path, loops):
    with open(path, "w") as out:
        out.write("# Accuracy loops for the RTL solver, written by scripts/accuracy/gmb_slv_accuracy.py\n")
        out.write("# loop seed kind taps window delays snr_db\n")
        for loop in loops:
            out.write(
                "{index} {seed} {kind} {taps} {window} {delays} {snr_db!r}\n".format(**loop)
            )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--library", help="reference model shared library")
    parser.add_argument("--loops", type=int, default=200)
    parser.add_argument("--verbose", action="store_true", help="one line per loop")
    parser.add_argument("--rtl-cases", help="write the loops of the RTL run to this file and stop")
    parser.add_argument("--rtl-per-taps", type=int, default=8)
    args = parser.parse_args()
    if args.rtl_cases:
        write_cases(args.rtl_cases, rtl_selection(loop_set(args.loops), args.rtl_per_taps, {126}))
        return
    model = load_model(args.library)
    sys.exit(0 if run(model, loop_set(args.loops), args.verbose) else 1)


if __name__ == "__main__":
    main()
