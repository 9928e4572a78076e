#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from scipy import stats

SYMBOL_RATE = 7e6
WINDOW = 32
STAGGER = 16
LONG_SHIFT = 12
CLIP = 4  # long average input clipped at 4 times the mean
LEVEL = 512  # grid LSB per level unit, the spacing is 1024
ES_N0_DB = 30.0
OUTER = 15


def slicer_stream(rng, count, rotation_deg, sigma):
    """Decisions and slicer errors (LSB) of random 256-QAM symbols, sigma per axis in levels."""
    axis = np.arange(-OUTER, OUTER + 1, 2)
    symbols = rng.choice(axis, count) + 1j * rng.choice(axis, count)
    received = symbols * np.exp(1j * np.deg2rad(rotation_deg)) + sigma * (
        rng.standard_normal(count) + 1j * rng.standard_normal(count))
    grid = np.clip(np.round(received * LEVEL), -32768, 32767)
    dec_i = np.clip(2 * np.floor(grid.real / 1024) + 1, -OUTER, OUTER).astype(np.int64)
    dec_q = np.clip(2 * np.floor(grid.imag / 1024) + 1, -OUTER, OUTER).astype(np.int64)
    err_i = grid.real.astype(np.int64) - LEVEL * dec_i
    err_q = grid.imag.astype(np.int64) - LEVEL * dec_q
    return dec_i, dec_q, err_i, err_q


def error_stream(rng, count, rotation_deg, sigma):
    """Slicer error power (LSB^2) and outer flag of random 256-QAM symbols."""
    dec_i, dec_q, err_i, err_q = slicer_stream(rng, count, rotation_deg, sigma)
    power = np.minimum(err_i ** 2 + err_q ** 2, 2 ** 26 - 1).astype(float)
    outer = (np.abs(dec_i) == OUTER) | (np.abs(dec_q) == OUTER)
    return power, outer


def false_alarm_per_window(ratio, spacing_thresh, needed, sigma_lsb):
    """Upper bounds of the per-window false alarm probability of each detector."""
    # Unfolded Gaussian errors have heavier tails than slicer errors, so the bounds hold.
    # The long average has a relative deviation of about 1/sqrt(2^(LONG_SHIFT+1)) and the
    # clip lowers it by exp(-CLIP).
    spread = 1 / np.sqrt(2 ** (LONG_SHIFT + 1))
    grid = np.linspace(-6, 6, 241)
    weight = stats.norm.pdf(grid)
    weight /= weight.sum()
    scale = (1 - np.exp(-CLIP)) * (1 + spread * grid)
    power = float(np.sum(weight * stats.gamma.sf(WINDOW * ratio * scale, WINDOW)))
    outer_share = 60 / 256
    radius = spacing_thresh * 2 * LEVEL
    single = outer_share * np.exp(-radius ** 2 / (2 * sigma_lsb ** 2))
    outer = float(stats.binom.sf(needed - 1, WINDOW, single)) if needed else 1.0
    return power, outer


def miss_rate(rng, ratio, spacing_thresh, needed, sigma, trials, lead):
    """Share of hits that the first complete window after the hit does not flag."""
    count = lead + WINDOW
    power_h, outer_h = error_stream(rng, trials * count, 45.0, sigma)
    power_h = power_h.reshape(trials, count)
    big = (outer_h & (power_h.ravel() > (spacing_thresh * 2 * LEVEL) ** 2)).reshape(trials, count)
    mean = 2 * (sigma * LEVEL) ** 2
    long_avg = np.full(trials, mean)
    window_sum = np.zeros(trials)
    for k in range(count):
        if k >= lead:
            window_sum += power_h[:, k]
        long_avg += (np.minimum(power_h[:, k], CLIP * long_avg) - long_avg) / 2 ** LONG_SHIFT
    by_power = window_sum > ratio * WINDOW * long_avg
    by_outer = big[:, lead:].sum(axis=1) >= needed
    return 1 - np.mean(by_power | by_outer), 1 - np.mean(by_power), 1 - np.mean(by_outer)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ratio", type=int, default=42, help="HIT_DETECT ratio field, UQ4.4")
    parser.add_argument("--thresh", type=int, default=24, help="outer-error field, UQ3.5")
    parser.add_argument("--needed", type=int, default=2)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    es = 2 * np.mean(np.arange(-OUTER, OUTER + 1, 2) ** 2)
    sigma = np.sqrt(es / 10 ** (ES_N0_DB / 10) / 2)  # per axis, level units
    windows_per_hour = SYMBOL_RATE * 3600 * 2 / WINDOW
    budget = 1 / windows_per_hour
    print(f"{windows_per_hour:.3e} window ends per channel-hour, budget {budget:.2e} each")

    ratio_code, thresh_code, needed = args.ratio, args.thresh, args.needed
    ratio, spacing_thresh = ratio_code / 16, thresh_code / 32
    power_fa, outer_fa = false_alarm_per_window(ratio, spacing_thresh, needed, sigma * LEVEL)
    per_hour = (power_fa + outer_fa) * windows_per_hour
    print(f"ratio {ratio} (code {ratio_code}): false alarm {power_fa:.2e} per window")
    print(f"outer error above {spacing_thresh} spacing, {needed} needed (code {thresh_code}): "
          f"false alarm {outer_fa:.2e} per window")
    print(f"false alarms per channel-hour {per_hour:.3f}")

    # The latest window to start after a hit starts 15 symbols after it and ends 47 after it.
    misses = miss_rate(rng, ratio, spacing_thresh, needed, sigma, args.trials, STAGGER - 1)
    print(f"{args.trials} hits, first complete window after 15 symbols: miss {misses[0]:.2e} "
          f"(power alone {misses[1]:.2e}, outer alone {misses[2]:.2e})")
    hit_detect = ratio_code | thresh_code << 8 | needed << 16
    print(f"HIT_DETECT reset value 0x{hit_detect:08X}")
    ok = per_hour <= 1 and misses[0] <= 1e-4
    print("PASS" if ok else "FAIL: thresholds do not meet both rates")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
