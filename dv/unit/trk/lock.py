#!/usr/bin/env python3
"""Lock time and sampling-phase error of the pilot loop, on the reference model alone."""

import argparse
import ctypes
import multiprocessing
import sys
import time

LOG2N = 14
SNR_DB = 30.0
SYMBOLS = 200
LOCK_TARGET = 100
PHASE_TARGET = 0.01

# (CE, offset in ppm), each on every seed
CASES = [(1280, 100.0), (1280, -100.0), (0, 100.0), (0, -100.0)]
SEEDS = 256
JOBS = 2

# A run takes about a second, so 1,024 runs on two processes take about ten
# minutes. Past the budget we stop starting runs and report what we have.
BUDGET_SECONDS = 3600

model = None


def load(library):
    global model
    model = ctypes.CDLL(library)
    model.gmb_trk_lock_run.argtypes = [
        ctypes.c_int, ctypes.c_int, ctypes.c_double, ctypes.c_double, ctypes.c_int, ctypes.c_int,
        ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_double),
        ctypes.POINTER(ctypes.c_double),
    ]


def run(job):
    ce, offset, seed, symbols = job
    lock_symbols = ctypes.c_int()
    rms_error = ctypes.c_double()
    mean_error = ctypes.c_double()
    status = model.gmb_trk_lock_run(LOG2N, ce, offset, SNR_DB, seed, symbols,
                                    ctypes.byref(lock_symbols), ctypes.byref(rms_error),
                                    ctypes.byref(mean_error))
    return ce, offset, seed, status, lock_symbols.value, rms_error.value, mean_error.value


def percentile(values, fraction):
    """Nearest-rank percentile."""
    ordered = sorted(values)
    rank = max(1, -(-len(ordered) * fraction // 1))
    return ordered[int(rank) - 1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("library")
    parser.add_argument("--seeds", type=int, default=SEEDS)
    parser.add_argument("--symbols", type=int, default=SYMBOLS)
    parser.add_argument("--jobs", type=int, default=JOBS)
    parser.add_argument("--budget", type=float, default=BUDGET_SECONDS,
                        help="seconds after which no further run is started")
    arguments = parser.parse_args()

    print(f"N = {1 << LOG2N}, {SNR_DB:.0f} dB pilot SNR, pilots at N/8 and N/4, "
          f"{arguments.symbols} symbols, seeds 1 to {arguments.seeds}")
    jobs = [(ce, offset, seed, arguments.symbols)
            for seed in range(1, arguments.seeds + 1) for ce, offset in CASES]
    results = {case: [] for case in CASES}
    started = time.monotonic()
    out_of_time = False
    with multiprocessing.Pool(arguments.jobs, initializer=load,
                              initargs=(arguments.library,)) as pool:
        for ce, offset, seed, status, lock, error, mean in pool.imap(run, jobs):
            results[(ce, offset)].append((seed, status, lock, error))
            print(f"GMB-TRK ce={ce} offset_ppm={offset:+.0f} seed={seed} "
                  f"lock_symbols={lock} rms_error={error:.4f} "
                  f"mean_error={mean:+.4f} {'pass' if status == 0 else 'FAIL'}", flush=True)
            if time.monotonic() - started > arguments.budget:
                out_of_time = True
                pool.terminate()
                break

    print(f"targets: lock within {LOCK_TARGET} symbols, rms error after lock under "
          f"{PHASE_TARGET} sample")
    print(f"{'CE':>5} {'ppm':>5} {'runs':>5} {'lock':>9} {'worst':>7} {'p99':>7} "
          f"{'median':>7} {'worst seed':>10} {'missed':>7}")
    failed = 0
    runs = 0
    for ce, offset in CASES:
        rows = results[(ce, offset)]
        if not rows:
            print(f"{ce:>5} {offset:+5.0f} {0:>5} no runs")
            failed += 1
            continue
        errors = [row[3] for row in rows]
        locks = [row[2] for row in rows]
        worst = max(rows, key=lambda row: row[3])
        misses = sum(row[1] != 0 for row in rows)
        failed += misses
        runs += len(rows)
        print(f"{ce:>5} {offset:+5.0f} {len(rows):>5} {min(locks):>4}-{max(locks):<4} "
              f"{max(errors):7.4f} {percentile(errors, 0.99):7.4f} "
              f"{percentile(errors, 0.5):7.4f} {worst[0]:>10} {misses:>4}/{len(rows)}")
    if out_of_time:
        print(f"lock: stopped after {arguments.budget:.0f} s with {runs} runs")
    if failed:
        print(f"lock: {failed} of {runs} runs missed a target")
        return 1
    print(f"lock: all {runs} runs met both targets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
