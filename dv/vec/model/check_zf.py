#!/usr/bin/env python3
"""Zero-forcing references of the vectoring binder against NumPy, and the model's double path against them."""

import ctypes
import os
import sys

import numpy as np

LINES = 4
TONES = 4096
US, DS = 0, 1

failures = []


def check(condition, what):
    print(("ok   " if condition else "FAIL ") + what)
    if not condition:
        failures.append(what)


def load(path):
    lib = ctypes.CDLL(path)
    double_p = ctypes.POINTER(ctypes.c_double)
    lib.gmb_vec_ch_config.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_double, ctypes.c_double]
    lib.gmb_vec_ch_gain.argtypes = [ctypes.c_int] * 4 + [double_p, double_p]
    lib.gmb_vec_ch_solution.argtypes = [ctypes.c_int] * 6 + [double_p, double_p]
    lib.gmb_vec_d_coef.argtypes = [ctypes.c_int] * 4 + [double_p, double_p]
    lib.gmb_vec_ch_residual.argtypes = [ctypes.c_int] * 6
    lib.gmb_vec_ch_residual.restype = ctypes.c_double
    lib.gmb_vec_ch_converge.argtypes = [ctypes.c_int] * 3
    lib.gmb_vec_recip_double.argtypes = [ctypes.c_double, ctypes.c_double, double_p, double_p]
    return lib


def matrix(lib, getter, *prefix):
    out = np.zeros((TONES, LINES, LINES), dtype=complex)
    re, im = ctypes.c_double(), ctypes.c_double()
    for tone in range(TONES):
        for i in range(LINES):
            for j in range(LINES):
                getter(*prefix, tone, i, j, ctypes.byref(re), ctypes.byref(im))
                out[tone, i, j] = complex(re.value, im.value)
    return out


def numpy_solutions(h, direction, mask):
    lines = [line for line in range(LINES) if (mask >> line) & 1]
    first = np.tile(np.eye(LINES, dtype=complex), (TONES, 1, 1))
    full = first.copy()
    sub = h[:, lines][:, :, lines]
    inverse = np.linalg.inv(sub)
    for a, i in enumerate(lines):
        for b, j in enumerate(lines):
            if i == j:
                continue
            if direction == US:
                first[:, i, j] = -h[:, i, j] / h[:, j, j]
                full[:, i, j] = inverse[:, a, b] / inverse[:, a, a]
            else:
                first[:, i, j] = -h[:, i, j] / h[:, i, i]
                full[:, i, j] = inverse[:, a, b] / inverse[:, b, b]
    return first, full


def numpy_residual(h, coef, direction, line, mask):
    effective = coef @ h if direction == US else h @ coef
    others = [j for j in range(LINES) if (mask >> j) & 1 and j != line]
    crosstalk = np.sum(np.abs(effective[:, line, others]) ** 2)
    signal = np.sum(np.abs(effective[:, line, line]) ** 2)
    return 10 * np.log10(crosstalk / signal) if crosstalk > 0 else -400.0


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else os.path.join(
        os.path.dirname(__file__), "../../../build/vmodel/libgmb_vec_model.so")
    lib = load(path)

    # Reciprocal in double
    rng = np.random.default_rng(3)
    worst = 0.0
    out_re, out_im = ctypes.c_double(), ctypes.c_double()
    for _ in range(2000):
        d = complex(*rng.integers(-2**31, 2**31, 2))
        lib.gmb_vec_recip_double(d.real, d.imag, ctypes.byref(out_re), ctypes.byref(out_im))
        worst = max(worst, abs(complex(out_re.value, out_im.value) * d - 1))
    check(worst < 1e-12, f"double reciprocal against 1/D, worst |R D - 1| {worst:.1e}")

    for seed, fext_db in ((5, -20.0), (11, -15.0)):
        lib.gmb_vec_ch_config(13, seed, -300.0, fext_db)
        for direction, name in ((US, "upstream"), (DS, "downstream")):
            h = matrix(lib, lib.gmb_vec_ch_gain, direction)
            for mask in (0xF, 0xB):
                first, full = numpy_solutions(h, direction, mask)
                c_first = matrix(lib, lib.gmb_vec_ch_solution, direction, 3, mask)
                c_full = matrix(lib, lib.gmb_vec_ch_solution, direction, 4, mask)
                tag = f"seed {seed} {name} mask {mask:X}"
                error = np.max(np.abs(c_first - first))
                check(error < 1e-12, f"{tag}: first-order solution against NumPy ({error:.1e})")
                error = np.max(np.abs(c_full - full)) / max(1.0, np.max(np.abs(full)))
                check(error < 1e-9, f"{tag}: full zero forcing against NumPy ({error:.1e})")
                for line in range(LINES):
                    if not (mask >> line) & 1:
                        continue
                    for kind, coef in ((1, np.tile(np.eye(LINES, dtype=complex), (TONES, 1, 1))),
                                       (3, first), (4, full)):
                        ours = lib.gmb_vec_ch_residual(direction, line, 0, TONES - 1, mask, kind)
                        theirs = numpy_residual(h, coef, direction, line, mask)
                        good = abs(ours - theirs) < 0.01 if theirs > -200 else ours < -200
                        check(good, f"{tag} line {line}: residual kind {kind} {ours:.2f} dB, "
                              f"NumPy {theirs:.2f} dB")

            # Double-path adaptation in a closed loop converges to full zero forcing
            syncs = 300
            lib.gmb_vec_ch_converge(direction, syncs, 3)
            _, full = numpy_solutions(h, direction, 0xF)
            adapted = matrix(lib, lib.gmb_vec_d_coef, direction)
            error = np.max(np.abs(adapted - full))
            bound = 1e-6 if direction == US else 5e-2
            check(error < bound, f"seed {seed} {name}: double path after {syncs} syncs against "
                  f"full zero forcing, max error {error:.1e}")
            for line in range(LINES):
                ours = lib.gmb_vec_ch_residual(direction, line, 0, TONES - 1, 0xF, 2)
                theirs = numpy_residual(h, adapted, direction, line, 0xF)
                first_order = numpy_residual(h, numpy_solutions(h, direction, 0xF)[0], direction,
                                             line, 0xF)
                limit = -100.0 if direction == US else -50.0
                agree = abs(ours - theirs) < 0.01 or (ours < -200 and theirs < -200)
                check(agree and ours < limit and ours < first_order,
                      f"seed {seed} {name} line {line}: adapted residual {ours:.1f} dB "
                      f"(NumPy {theirs:.1f} dB, first order {first_order:.1f} dB)")

    if failures:
        print(f"VEC ZF CHECK FAILED ({len(failures)} checks)")
        return 1
    print("VEC ZF CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
