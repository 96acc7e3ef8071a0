#!/usr/bin/env python3
"""Check the tracker model's coefficients, Goertzel bins and phases against NumPy."""

import argparse
import ctypes
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model"
CFLAGS = ["-O2", "-std=gnu11", "-fPIC", "-ffp-contract=off", "-Wall", "-Wextra"]
FULL_SCALE = 2**23 - 1
STATE_BOUND = 2**48
COEF_TOLERANCE = 0.65
PHASE_TOLERANCE = 64

# (log2 N, tone indexes); every size gets both ends of the band as well.
# Tones 30 to 100 from either end at N = 16,384 have the largest
# coefficient error relative to the bound.
SIZES = [
    (9, [1, 5, 64, 128, 200]),
    (11, [1, 37, 256, 512, 1000]),
    (13, [1, 3, 1024, 2048, 4095]),
    (14, [1, 2, 30, 50, 99, 2048, 4096, 4637, 8000, 8093, 8142]),
]


def bound(samples, size, w):
    total = float(np.abs(samples).sum())
    return np.ldexp(total, -36) * (size + 1 / np.sin(w)) / np.sin(w) + 2 * size


def build(out_dir):
    out_dir.mkdir(parents=True, exist_ok=True)
    library = out_dir / "libgmb_trk_goertzel.so"
    subprocess.run(
        ["gcc", *CFLAGS, f"-I{MODEL}", "-shared", "-o", str(library),
         str(MODEL / "gmb_trk_model.c"), "-lm"],
        check=True,
    )
    model = ctypes.CDLL(str(library))
    longlong_pointer = ctypes.POINTER(ctypes.c_longlong)
    model.gmb_trk_coef.argtypes = [ctypes.c_int, ctypes.c_int, longlong_pointer, longlong_pointer]
    model.gmb_trk_bins.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.POINTER(ctypes.c_int),
                                   longlong_pointer, longlong_pointer]
    model.gmb_trk_state_peak.restype = ctypes.c_longlong
    model.gmb_trk_phase.argtypes = [ctypes.c_longlong, ctypes.c_longlong]
    model.gmb_trk_phase.restype = ctypes.c_int
    model.gmb_trk_recip.argtypes = [ctypes.c_int]
    model.gmb_trk_recip.restype = ctypes.c_longlong
    model.gmb_trk_errors.restype = ctypes.c_int
    return model


def coefficient(model, log2n, k):
    cos36 = ctypes.c_longlong()
    sin36 = ctypes.c_longlong()
    model.gmb_trk_coef(log2n, k, ctypes.byref(cos36), ctypes.byref(sin36))
    return cos36.value, sin36.value


def bins(model, log2n, k, samples):
    data = np.ascontiguousarray(samples, dtype=np.int32)
    re = ctypes.c_longlong()
    im = ctypes.c_longlong()
    model.gmb_trk_bins(log2n, k, data.ctypes.data_as(ctypes.POINTER(ctypes.c_int)),
                       ctypes.byref(re), ctypes.byref(im))
    return complex(re.value, im.value), model.gmb_trk_state_peak()


def inputs(size, k, rng):
    n = np.arange(size)
    w = 2 * np.pi * k / size
    tone = np.rint(FULL_SCALE * np.cos(w * n + 0.3)).astype(np.int64)
    noise = rng.integers(-(2**23), 2**23, size)
    # Each sample takes the sign of the filter tap it meets at the end, which
    # drives the state of tone k to its bound
    worst = np.where(np.sin(w * (size - n)) >= 0, FULL_SCALE, -(2**23))
    return {"tone": tone, "random": noise, "worst": worst}


def check_coefficients(model, failures):
    log2n = 14
    size = 1 << log2n
    worst = 0.0
    for k in range(1, size // 2):
        cos36, sin36 = coefficient(model, log2n, k)
        w = 2 * np.pi * k / size
        error = max(abs(cos36 - np.ldexp(np.cos(w), 36)), abs(sin36 - np.ldexp(np.sin(w), 36)))
        worst = max(worst, error)
        if error >= COEF_TOLERANCE:
            failures.append(f"coefficient k={k}: error {error:.3f} LSB")
        if model.gmb_trk_recip(k) != (1 << 40) // k:
            failures.append(f"reciprocal k={k}")
    print(f"coefficients: {size // 2 - 1} tones at N = {size}, worst error {worst:.3f} LSB")


def check_bins(model, failures, rng):
    checked = 0
    worst_ratio = 0.0
    worst_peak = 0
    for log2n, tones in SIZES:
        size = 1 << log2n
        for k in sorted(set(tones + [1, size // 2 - 1])):
            w = 2 * np.pi * k / size
            for kind, samples in inputs(size, k, rng).items():
                reference = np.fft.fft(samples.astype(np.float64))[k]
                measured, peak = bins(model, log2n, k, samples)
                limit = bound(samples, size, w)
                error = abs(measured - reference)
                worst_ratio = max(worst_ratio, error / limit)
                worst_peak = max(worst_peak, peak)
                checked += 1
                if error > limit:
                    failures.append(f"bin N={size} k={k} {kind}: error {error:.1f} > {limit:.1f}")
                if peak >= STATE_BOUND:
                    failures.append(f"state N={size} k={k} {kind}: {peak} reaches 2^48")
                if max(abs(measured.real), abs(measured.imag)) >= 2**39:
                    failures.append(f"bin N={size} k={k} {kind}: does not fit 40 bits")
    print(f"bins: {checked} checked, worst error {worst_ratio:.4f} of the bound, "
          f"largest state 2^{np.log2(max(worst_peak, 1)):.2f}")


def check_highest_tone(model, failures):
    log2n = 14
    size = 1 << log2n
    k = size // 2 - 1
    samples = np.rint(FULL_SCALE * np.cos(2 * np.pi * k * np.arange(size) / size)).astype(np.int64)
    reference = np.fft.fft(samples.astype(np.float64))[k]
    measured, peak = bins(model, log2n, k, samples)
    error = abs(measured - reference)
    limit = bound(samples, size, 2 * np.pi * k / size)
    print(f"highest tone at full scale: |X| = {abs(measured):.0f}, error {error:.1f} "
          f"against {limit:.1f}, state 2^{np.log2(peak):.2f}")
    if error > limit or peak >= STATE_BOUND:
        failures.append(f"highest tone at full scale: error {error:.1f}, state {peak}")


def check_phases(model, failures, rng):
    """The CORDIC starts from the bin with eight guard bits and truncates at
    every step, so a small bin is off by up to about 40 of its own LSBs."""
    worst = 0
    values = [(1, 0), (-1, 0), (0, 1), (0, -1), (-5, -1), (2**39 - 1, 1), (-(2**39), -(2**39))]
    values += [tuple(int(v) for v in pair) for pair in rng.integers(-(2**39), 2**39, (2000, 2))]
    values += [tuple(int(v) for v in pair) for pair in rng.integers(-1000, 1000, (500, 2))]
    for re, im in values:
        if re == 0 and im == 0:
            continue
        measured = model.gmb_trk_phase(re, im) & 0xFFFFFFFF
        expected = np.arctan2(im, re) / (2 * np.pi) * 2.0**32
        difference = (measured - expected + 2.0**31) % 2.0**32 - 2.0**31
        tolerance = PHASE_TOLERANCE + 2.0**32 * 40 / (2 * np.pi * 256 * np.hypot(re, im))
        if abs(difference) > tolerance:
            failures.append(f"phase of {re}{im:+d}j: {measured} against {expected:.1f}")
        if np.hypot(re, im) >= 2**20:
            worst = max(worst, abs(difference))
    if model.gmb_trk_phase(0, 0) != 0:
        failures.append("phase of a zero bin is not 0")
    print(f"phases: {len(values)} bins, worst error {worst:.1f} x 2^-32 turn for |X| >= 2^20")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "goertzel_check")
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()

    model = build(arguments.build)
    rng = np.random.default_rng(arguments.seed)
    failures = []
    check_coefficients(model, failures)
    check_bins(model, failures, rng)
    check_highest_tone(model, failures)
    check_phases(model, failures, rng)
    if model.gmb_trk_errors() != 0:
        failures.append(f"model reported {model.gmb_trk_errors()} errors")

    for failure in failures[:20]:
        print("FAIL", failure)
    if failures:
        print(f"check_goertzel: {len(failures)} failures")
        return 1
    print("check_goertzel: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
