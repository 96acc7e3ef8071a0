#!/usr/bin/env python3
"""Lock time and sampling-phase error of the pilot loop, on the reference model alone."""

import argparse
import ctypes
import sys

LOG2N = 14
SNR_DB = 30.0
SYMBOLS = 200
LOCK_TARGET = 100
PHASE_TARGET = 0.01

# (CE, offset in ppm), each on every seed
CASES = [(1280, 100.0), (1280, -100.0), (0, 100.0), (0, -100.0)]
SEEDS = 16


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("library")
    parser.add_argument("--seeds", type=int, default=SEEDS)
    parser.add_argument("--symbols", type=int, default=SYMBOLS)
    arguments = parser.parse_args()

    model = ctypes.CDLL(arguments.library)
    model.gmb_trk_lock_run.argtypes = [
        ctypes.c_int, ctypes.c_int, ctypes.c_double, ctypes.c_double, ctypes.c_int, ctypes.c_int,
        ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_double),
        ctypes.POINTER(ctypes.c_double),
    ]

    print(f"N = {1 << LOG2N}, {SNR_DB:.0f} dB pilot SNR, pilots at N/8 and N/4, "
          f"{arguments.symbols} symbols, seeds 1 to {arguments.seeds}")
    summary = []
    failed = 0
    for ce, offset in CASES:
        locks = []
        errors = []
        misses = 0
        for seed in range(1, arguments.seeds + 1):
            lock_symbols = ctypes.c_int()
            rms_error = ctypes.c_double()
            mean_error = ctypes.c_double()
            status = model.gmb_trk_lock_run(LOG2N, ce, offset, SNR_DB, seed, arguments.symbols,
                                            ctypes.byref(lock_symbols), ctypes.byref(rms_error),
                                            ctypes.byref(mean_error))
            misses += status != 0
            locks.append(lock_symbols.value)
            errors.append(rms_error.value)
            print(f"GMB-TRK ce={ce} offset_ppm={offset:+.0f} seed={seed} "
                  f"lock_symbols={lock_symbols.value} rms_error={rms_error.value:.4f} "
                  f"mean_error={mean_error.value:+.4f} {'pass' if status == 0 else 'FAIL'}")
        failed += misses
        summary.append((ce, offset, min(locks), max(locks), min(errors), max(errors), misses))

    print(f"targets: lock within {LOCK_TARGET} symbols, rms error after lock under "
          f"{PHASE_TARGET} sample")
    print(f"{'CE':>5} {'ppm':>5} {'lock':>9} {'rms error':>15} {'missed':>7}")
    for ce, offset, lock_low, lock_high, error_low, error_high, misses in summary:
        print(f"{ce:>5} {offset:+5.0f} {lock_low:>4}-{lock_high:<4} "
              f"{error_low:.4f}-{error_high:.4f} {misses:>4}/{arguments.seeds}")
    runs = len(CASES) * arguments.seeds
    if failed:
        print(f"lock: {failed} of {runs} runs missed a target")
        return 1
    print(f"lock: all {runs} runs met both targets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
