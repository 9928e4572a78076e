#!/usr/bin/env python3
import argparse
import math
import sys

import numpy as np

from monitor_ref import MODULATIONS, Config, HitDetect, mean_energy, outer_level
from monitor_run import Job, compare, schedule, simulate

TARGETS = [10, 15, 20, 25, 30, 35, 40, 45]  # dB
SETTLE = 640  # ten time constants of the MER average
MEASURE = 4000
MEAN_TOLERANCE = 0.1  # dB, readings averaged as power against the true error power
SPREAD_LIMIT = 0.5  # dB, rms of the readings from 25 dB up, where the errors are Gaussian
TABLE_TOLERANCE = 0.03  # dB, conversion of the average to dB


def slicer(q_i, q_q, modulation):
    """Decision and error of the slicer, nearest point with the corner rule."""
    levels, corner = MODULATIONS[modulation]
    top = levels - 1
    a_i = np.clip(2 * np.floor(q_i / 1024) + 1, -top, top)
    a_q = np.clip(2 * np.floor(q_q / 1024) + 1, -top, top)
    if corner is not None:
        cut = (np.abs(a_i) > corner) & (np.abs(a_q) > corner)
        move_i = cut & ((np.abs(q_i) < np.abs(q_q)) | ((np.abs(q_i) == np.abs(q_q)) & (q_i < 0)))
        move_q = cut & ~move_i
        a_i = np.where(move_i, corner * np.sign(a_i), a_i)
        a_q = np.where(move_q, corner * np.sign(a_q), a_q)
    return a_i.astype(int), a_q.astype(int), (q_i - 512 * a_i).astype(int), \
        (q_q - 512 * a_q).astype(int)


def symbols(rng, modulation, count):
    levels, corner = MODULATIONS[modulation]
    axis = np.arange(-(levels - 1), levels, 2)
    grid = np.array([(i, q) for i in axis for q in axis
                     if corner is None or not (abs(i) > corner and abs(q) > corner)])
    return grid[rng.integers(len(grid), size=count)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    streams, points = {}, {}
    hit = HitDetect()
    for ch in range(32):
        modulation = ch % 8
        cfg = Config(modulation=modulation)
        es = mean_energy(modulation)
        top = outer_level(modulation)
        jobs, plan = [], []
        for target in TARGETS[(ch // 8) * 2:(ch // 8) * 2 + 2]:
            # channel noise at the target Es/N0, then the slicer
            sigma = math.sqrt(es / (2 * 10 ** (target / 10)))
            count = SETTLE + MEASURE
            sent = symbols(rng, modulation, count) * 512
            q_i = np.clip(np.round(sent[:, 0] + rng.normal(0, sigma, count)), -32768, 32767)
            q_q = np.clip(np.round(sent[:, 1] + rng.normal(0, sigma, count)), -32768, 32767)
            dec_i, dec_q, err_i, err_q = slicer(q_i, q_q, modulation)
            dec = np.stack([dec_i, dec_q], axis=1)
            plan.append((target, len(jobs), err_i, err_q))
            for k in range(count):
                jobs.append(Job(ch=ch, state=4, cfg=cfg, hit=hit, dec_i=int(dec[k, 0]),
                                dec_q=int(dec[k, 1]), err_i=int(err_i[k]), err_q=int(err_q[k]),
                                reinit=int(not jobs)))
        streams[ch], points[ch] = jobs, plan
    jobs = schedule(streams, rng, idle=0.0)
    got, injections = simulate(f"mer_{args.seed}", jobs, seed=args.seed)
    failures, _ = compare(jobs, got, injections)

    # Independent conversion of the stored average to dB, in floating point
    worst_table = 0.0
    for ch in range(32):
        modulation = ch % 8
        es = mean_energy(modulation)
        mine = got[got[:, 1] == ch]
        average = 0
        err_i_all = np.concatenate([p[2] for p in points[ch]])
        err_q_all = np.concatenate([p[3] for p in points[ch]])
        power = np.minimum(err_i_all ** 2 + err_q_all ** 2, 2 ** 26 - 1)
        for k in range(len(mine)):
            average = average - (average >> 6) + int(power[k])
            exact = 10 * math.log10(es * 64 / max(average - 32, 1))
            worst_table = max(worst_table, abs(mine[k, 2] / 256 - exact))

    print(f"{'MOD':>4} {'Es/N0':>7} {'true':>7} {'mean':>7} {'rms':>7} {'low':>7} {'high':>7}")
    worst_mean = worst_spread = 0.0
    for ch in range(32):
        modulation = ch % 8
        es = mean_energy(modulation)
        mine = got[got[:, 1] == ch]
        for target, start, err_i, err_q in points[ch]:
            window = slice(start + SETTLE, start + SETTLE + MEASURE)
            # The average lags its input by its time constant of 64 symbols.
            square = err_i[SETTLE - 64:-64] ** 2.0 + err_q[SETTLE - 64:-64] ** 2.0
            true_db = 10 * math.log10(es / np.mean(square))
            # A symbol's |e|^2 saturates at 2^26 - 1. Where that bites, the check is made
            # against the saturated power and the reading's offset is listed.
            saturated = np.mean(square > 2 ** 26 - 1)
            if saturated > 1e-3:
                clipped_db = 10 * math.log10(es / np.mean(np.minimum(square, 2 ** 26 - 1)))
                print(f"MOD {modulation} at {target} dB: {saturated:.4f} of the symbols "
                      f"saturate, so it reads {clipped_db - true_db:.2f} dB high")
                true_db = clipped_db
            readings = mine[window, 2] / 256
            mean_db = -10 * math.log10(np.mean(10 ** (-readings / 10)))
            spread = np.sqrt(np.mean((readings - true_db) ** 2))
            worst_mean = max(worst_mean, abs(mean_db - true_db))
            if target >= 25:
                worst_spread = max(worst_spread, spread)
            print(f"{modulation:4d} {target:7d} {true_db:7.2f} {mean_db:7.2f} {spread:7.2f} "
                  f"{readings.min():7.2f} {readings.max():7.2f}")
    print(f"largest error of the mean {worst_mean:.3f} dB (limit {MEAN_TOLERANCE})")
    print(f"largest rms from 25 dB up {worst_spread:.2f} dB (limit {SPREAD_LIMIT})")
    print(f"largest conversion error {worst_table:.4f} dB (limit {TABLE_TOLERANCE})")
    failures += int(worst_mean > MEAN_TOLERANCE) + int(worst_spread > SPREAD_LIMIT)
    failures += int(worst_table > TABLE_TOLERANCE)
    print("PASS" if failures == 0 else f"FAIL: {failures} errors")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
