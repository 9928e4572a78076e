#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from scipy import signal, stats

LEVEL = 512
SYMBOL_RATE = 7e6
NAMES = ["QPSK", "16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM", "512-QAM", "1024-QAM"]
SIDE = [2, 4, 6, 8, 12, 16, 24, 32]
SHIFT_K = [5, 8, 9, 10, 11, 12, 13, 14]
WINDOW_W = [10, 10, 13, 10, 13, 10, 13, 10]
HALF = [134217728, 35651584, 9961472, 35782656, 9994240, 35790848, 9996288, 35791360]
FLOOR_DB = [10, 17, 20, 23, 26, 24, 32, 30]
JITTER_DEG = 2.0
JITTER_SYMBOLS = 64
FAIL_BUDGET = 4e-8
PASS_BUDGET = 1e-9
FALSE_NEEDED = 0.999


def constellation(mod):
    side = SIDE[mod]
    axis = np.arange(-side + 1, side, 2)
    points = (axis[:, None] + 1j * axis[None, :]).ravel()
    if mod in (2, 4, 6):
        limit = side - 1 - 2 * (side // 6)
        points = points[~((np.abs(points.real) > limit) & (np.abs(points.imag) > limit))]
    return points


def half_threshold(mod):
    points = constellation(mod)
    fourth = int(np.sum(np.round((points ** 4).real)))
    mean = fourth // len(points)
    assert mean * len(points) == fourth
    return round(-mean * LEVEL ** 4 / 2 ** (2 * SHIFT_K[mod] + 1)), mean


def sat16(value):
    return np.clip(value, -32768, 32767)


def window_sums(rng, mod, esn0_db, rotation_deg, windows):
    """Lock window sums F, bit for bit as specified, on a jittered noisy stream."""
    points = constellation(mod)
    count = windows << WINDOW_W[mod]
    symbols = rng.choice(points, count)
    es = np.mean(np.abs(points) ** 2)
    sigma = np.sqrt(es / 10 ** (esn0_db / 10) / 2)
    rho = np.exp(-1 / JITTER_SYMBOLS)
    jitter = signal.lfilter([np.sqrt(1 - rho ** 2)], [1, -rho], rng.standard_normal(count))
    phase = np.deg2rad(rotation_deg + JITTER_DEG * jitter)
    received = symbols * np.exp(1j * phase) + sigma * (
        rng.standard_normal(count) + 1j * rng.standard_normal(count))
    x = sat16(np.round(received.real * LEVEL)).astype(np.int64)
    y = sat16(np.round(received.imag * LEVEL)).astype(np.int64)
    k = SHIFT_K[mod]
    us = sat16((x * x - y * y) >> k)
    vs = sat16((x * y) >> (k - 1))
    z = us * us - vs * vs
    terms = z >> WINDOW_W[mod]
    return terms.reshape(windows, -1).sum(axis=1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--windows", type=int, default=400, help="windows per case")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    ok = True

    for mod in range(8):
        half, mean = half_threshold(mod)
        if half != HALF[mod]:
            print(f"FAIL: {NAMES[mod]} H is {half}, the table has {HALF[mod]}")
            ok = False
        windows = max(args.windows >> (WINDOW_W[mod] - 10), 40)

        locked = window_sums(rng, mod, FLOOR_DB[mod], 0.0, windows)
        wrong = window_sums(rng, mod, FLOOR_DB[mod], 45.0, windows)
        fails = int(np.sum(locked > -half))
        passes = int(np.sum(wrong <= -half))
        falses = int(np.sum(wrong >= half))
        fail_tail = stats.norm.sf((-half - locked.mean()) / locked.std())
        pass_tail = stats.norm.cdf((-half - wrong.mean()) / wrong.std())
        false_share = stats.norm.sf((half - wrong.mean()) / wrong.std())
        print(f"{NAMES[mod]:8s} at {FLOOR_DB[mod]} dB, mean Re(a^4) {mean}, H {half}: "
              f"locked F/H {locked.mean() / half:+.3f} sd {locked.std() / half:.3f}, "
              f"false lock F/H {wrong.mean() / half:+.3f} sd {wrong.std() / half:.3f}")
        print(f"         {windows} windows each: locked fail {fails}, estimate {fail_tail:.1e}; "
              f"false lock pass {passes}, estimate {pass_tail:.1e}, false {falses}, "
              f"estimate {false_share:.6f}")
        if fails or passes or fail_tail > FAIL_BUDGET or pass_tail > PASS_BUDGET or \
                false_share < FALSE_NEEDED:
            print(f"FAIL: {NAMES[mod]} misses a detector figure")
            ok = False

    hours = SYMBOL_RATE * 3600 / 1024
    print(f"{hours:.3e} square-constellation windows per channel-hour at 7 Msym/s")
    print("PASS" if ok else "FAIL: lock detector figures not met")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
