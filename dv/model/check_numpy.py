#!/usr/bin/env python3
"""Check the model's FFT engine against NumPy at every size from 512 to 16,384."""

import argparse
import ctypes
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model"
MODEL_SOURCES = sorted(path.name for path in MODEL.glob("*.c"))
CFLAGS = ["-O2", "-std=gnu11", "-fPIC", "-ffp-contract=off", "-Wall", "-Wextra"]
INT32_MAX = 2**31 - 1
INT32_MIN = -(2**31)


def build(out_dir):
    out_dir.mkdir(parents=True, exist_ok=True)
    library = out_dir / "libgmb_model_numpy.so"
    sources = [str(MODEL / name) for name in MODEL_SOURCES]
    subprocess.run(
        ["gcc", *CFLAGS, f"-I{MODEL}", "-shared", "-o", str(library), *sources, "-lm"],
        check=True,
    )
    model = ctypes.CDLL(str(library))
    int_pointer = ctypes.POINTER(ctypes.c_int)
    model.gmb_fft_symbol.argtypes = [ctypes.c_int, int_pointer, int_pointer, int_pointer]
    model.gmb_fft_symbol.restype = None
    return model


def round_half_away(values):
    return np.where(values >= 0, np.floor(values + 0.5), np.ceil(values - 0.5))


def run_fft(model, log2n, samples):
    n = 1 << log2n
    data = np.ascontiguousarray(samples, dtype=np.int32)
    real = np.zeros(n // 2, dtype=np.int32)
    imag = np.zeros(n // 2, dtype=np.int32)
    as_pointer = lambda array: array.ctypes.data_as(ctypes.POINTER(ctypes.c_int))
    model.gmb_fft_symbol(log2n, as_pointer(data), as_pointer(real), as_pointer(imag))
    return real.astype(np.int64), imag.astype(np.int64)


def compare(model, log2n, samples):
    """Return (bins compared, mismatches away from a rounding tie, worst distance)."""
    n = 1 << log2n
    expected = np.fft.fft(samples.astype(np.float64))[: n // 2] / np.sqrt(n)
    real, imag = run_fft(model, log2n, samples)
    mismatches = 0
    worst = 0
    for seen, exact in ((real, expected.real), (imag, expected.imag)):
        wanted = np.clip(round_half_away(exact), INT32_MIN, INT32_MAX).astype(np.int64)
        off = seen != wanted
        # a value within 1e-6 of a half may round either way in double precision
        near_tie = np.abs(np.abs(exact - np.trunc(exact)) - 0.5) < 1e-6
        mismatches += int(np.count_nonzero(off & ~(near_tie & (np.abs(seen - wanted) <= 1))))
        worst = max(worst, int(np.max(np.abs(seen - wanted))))
    return n // 2, mismatches, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "model" / "numpy"))
    parser.add_argument("--trials", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    model = build(pathlib.Path(args.build))
    generator = np.random.default_rng(args.seed)
    failed = False

    print(f"{'N':>6} {'symbols':>8} {'bins':>9} {'mismatches':>11} {'worst LSB':>10}")
    for log2n in range(9, 15):
        n = 1 << log2n
        cases = [generator.integers(-(2**23), 2**23, n) for _ in range(args.trials)]
        cases.append(np.full(n, -(2**23)))
        cases.append(np.full(n, INT32_MAX))  # saturates the DC bin
        cases.append(generator.integers(-3, 4, n))  # small values hit rounding ties
        bins = mismatches = worst = 0
        for samples in cases:
            counted, missed, distance = compare(model, log2n, samples)
            bins += counted
            mismatches += missed
            worst = max(worst, distance)
        print(f"{n:>6} {len(cases):>8} {bins:>9} {mismatches:>11} {worst:>10}")
        failed |= mismatches > 0

    print("NUMPY CHECK FAILED" if failed else "NUMPY CHECK PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
