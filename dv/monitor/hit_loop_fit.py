#!/usr/bin/env python3
import argparse
import glob
import sys

import numpy as np

from drift_trace import read_records, valid_runs
from monitor_ref import LOCK_HALF, quad_term

WINDOW = 32
STAGGER = 16
LONG_SHIFT = 12
OUTER = 15
ST_TRACK = 4
SETTLED = 4000  # TRACK jobs before a window counts, so the long average has settled
TAIL_FROM = 1.5
ST_START = -1  # first record of a run, which takes A over from its first 64 error powers
MOD_QAM256 = 5


def read_trace(path):
    """Job states and slicer outputs of the traced channel, in job order."""
    states, slicer = [], []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "q":
                states.append(int(fields[4]))
            elif fields[0] == "a":
                slicer.append([int(value) for value in fields[2:6]])
    count = min(len(states), len(slicer))
    return np.array(states[:count]), np.array(slicer[:count], dtype=np.int64)


def read_logs(prefix):
    """Valid records of the record logs of a model or top-level run, every run of them taken as
    TRACK, with the first job of each run marked as a start."""
    states, slicer = [], []
    for path in sorted(glob.glob(prefix + "_ch*_records.txt")):
        for run in valid_runs(read_records(path), 4 * WINDOW):
            states += [ST_START] + [ST_TRACK] * (len(run) - 1)
            slicer += [list(row[:4]) for row in run]
    return np.array(states), np.array(slicer, dtype=np.int64)


def main():
    parser = argparse.ArgumentParser(
        description="Fits the error statistics of a tracking channel from a tb_bringup trace")
    parser.add_argument("trace", help="tb_bringup trace, or record log prefix with --records")
    parser.add_argument("--records", action="store_true",
                        help="read the record logs of drift_model_trace.py (+log=PREFIX)")
    parser.add_argument("--settled", type=int, default=SETTLED,
                        help="TRACK jobs before a window counts")
    args = parser.parse_args()
    states, slicer = read_logs(args.trace) if args.records else read_trace(args.trace)
    dec_i, dec_q, err_i, err_q = slicer.T
    power = np.minimum(err_i ** 2 + err_q ** 2, 2 ** 26 - 1)
    outer = (np.abs(dec_i) == OUTER) | (np.abs(dec_q) == OUTER)
    start = states == ST_START
    track = (states == ST_TRACK) | start

    # Long-term average as the monitor keeps it, restarted from the MER average
    mer_avg, long_avg = 0, 0
    before = np.zeros(len(power))
    for k, value in enumerate(power):
        if start[k]:
            mer_avg = int(power[k:k + 64].sum())
            long_avg = mer_avg << (LONG_SHIFT - 6)
        mer_avg = mer_avg - (mer_avg >> 6) + int(value)
        before[k] = long_avg
        if track[k]:
            long_avg = min(long_avg - (long_avg >> LONG_SHIFT) +
                           min(int(value), long_avg >> (LONG_SHIFT - 2)), 2 ** 32 - 1)
        else:
            long_avg = min(mer_avg << (LONG_SHIFT - 6), 2 ** 32 - 1)

    # A window that holds the start of a run would join two runs
    running = states == ST_TRACK
    settled = np.convolve(running, np.ones(args.settled, dtype=int))[:len(track)] == args.settled
    sums = np.convolve(power, np.ones(WINDOW, dtype=np.int64))[:len(power)]
    ends = np.arange(WINDOW - 1, len(power), STAGGER)
    ends = ends[settled[ends]]
    if len(ends) < 200:
        print(f"FAIL: only {len(ends)} settled TRACK windows in the trace")
        sys.exit(1)
    ratio = sums[ends] / (before[ends] * WINDOW / 2 ** LONG_SHIFT)
    tail = ratio[ratio > TAIL_FROM] - TAIL_FROM

    # Fourth-power sums of the same windows against the veto of the phase-hit detector
    terms = np.array([quad_term(int(a), int(b), int(c), int(d), MOD_QAM256) >> 5
                      for a, b, c, d in slicer])
    quad = np.convolve(terms, np.ones(WINDOW, dtype=np.int64))[:len(terms)][ends]
    half = LOCK_HALF[MOD_QAM256]
    kept = quad > -(half + (half >> 1))
    burst = ratio > TAIL_FROM

    symbols = np.flatnonzero(track & settled)
    mean_power = power[symbols].mean()
    mer = 10 * np.log10(170 * 512 ** 2 / mean_power)
    outer_errors = np.sqrt(power[symbols][outer[symbols]]) / 1024
    print(f"{len(symbols)} settled TRACK symbols, MER {mer:.2f} dB, {len(ends)} windows")
    print(f"window ratio S / (32 A / 4096): mean {ratio.mean():.3f}, sd {ratio.std():.3f}, "
          f"largest {ratio.max():.3f}")
    print(f"share above {TAIL_FROM}: {np.mean(ratio > TAIL_FROM):.4e}, exponential tail scale "
          f"{tail.mean() if len(tail) else float('nan'):.3f}")
    print(f"fourth-power sum over H: mean {np.mean(quad / half):.2f}, sd {np.std(quad / half):.2f}; "
          f"windows the veto lets through: {kept.mean():.3f} of all, "
          f"{kept[burst].mean() if burst.any() else float('nan'):.3f} of those above {TAIL_FROM}")
    print(f"{len(outer_errors)} outer decisions, largest error {outer_errors.max():.3f} spacing, "
          f"{int(np.sum(outer_errors > 0.75))} above 0.75")


if __name__ == "__main__":
    main()
