#!/usr/bin/env python3
import argparse
import glob
import math
import sys

import numpy as np

from monitor_ref import (DRIFT_BIAS, DRIFT_HIGH, DRIFT_LOW, DRIFT_OUTER, HIT_QUAD_SHIFT, JUMP_SHIFT,
                         LAG_BOUND, LAG_RISE_SHIFT, LAG_SCALE_SHIFT, LAG_SHIFT, LOCK_HALF,
                         LONG_SHIFT, MER_SHIFT, PART_SHIFT, QUAD_SHIFT, RISE_SHIFT, SURGE_SHIFT,
                         outer_level)

WINDOW = 32
WINDOW_STEP = 16
WINDOWS_PER_HOUR = 7.0e6 * 3600 / WINDOW_STEP
TAIL_QUANTILE = 0.99
MIN_WINDOWS = 2000  # the fit needs 20 windows above the 99th percentile
HIT_DETECT = 0x00022034  # reset value
LAG_GRID = (0.4, 0.5, 0.6)  # fractions of both lag limits where their dependence is measured


def sat16(values):
    return np.clip(values, -32768, 32767)


def quad_terms(dec_i, dec_q, err_i, err_q, modulation):
    """Fourth-power terms of the lock detector, as monitor_ref.quad_term forms them."""
    x = sat16(512 * dec_i + err_i)
    y = sat16(512 * dec_q + err_q)
    shift = QUAD_SHIFT[modulation]
    u_scaled = sat16((x * x - y * y) >> shift)
    v_scaled = sat16((x * y) >> (shift - 1))
    return u_scaled * u_scaled - v_scaled * v_scaled


def field(word, low, bits, signed=True):
    value = (word >> low) & ((1 << bits) - 1)
    if signed and value >> (bits - 1):
        value -= 1 << bits
    return value


def read_records(path):
    """Decision and error of every record, and its valid bit, in the order they left."""
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            parts = line.split()
            if len(parts) != 2:
                continue
            word = int(parts[1], 16)
            rows.append((field(word, 32, 6), field(word, 38, 6), field(word, 44, 16),
                         field(word, 60, 16), field(word, 81, 1, signed=False)))
    return np.array(rows, dtype=np.int64).reshape(-1, 5)


def valid_runs(rows, shortest):
    """Runs of valid records at least shortest long."""
    runs = []
    start = None
    for index, valid in enumerate(list(rows[:, 4]) + [0]):
        if valid and start is None:
            start = index
        elif not valid and start is not None:
            if index - start >= shortest:
                runs.append(rows[start:index])
            start = None
    return runs


def windows(run, modulation):
    """Ratios of every window of the run to the limits of its tests, and its energy flags."""
    dec_i, dec_q, err_i, err_q = (run[:, k] for k in range(4))
    tangent = err_q * dec_i - err_i * dec_q
    weight = dec_i ** 2 + dec_q ** 2
    power = np.minimum(err_i ** 2 + err_q ** 2, (1 << 26) - 1)

    # Averages as the unit forms them, A taken over from T at the first record
    mer_avg = int(power[:64].mean() * 64)
    long_avg = mer_avg << (LONG_SHIFT - MER_SHIFT)
    long_before = np.zeros(len(run), dtype=np.int64)
    lag_turn = np.zeros(len(run))
    lag_rise = np.zeros(len(run))
    surge = np.zeros(len(run))
    lag_bias = lag_energy = 0
    for index, value in enumerate(power):
        long_before[index] = long_avg

        # Lag detector, both parts as ratios to their limits
        lag_bias += int(tangent[index]) - (lag_bias >> LAG_SHIFT)
        lag_energy += int(weight[index]) - (lag_energy >> LAG_SHIFT)
        limit = LAG_BOUND[modulation] * (lag_energy >> LAG_SCALE_SHIFT)
        lag_turn[index] = abs(lag_bias) / max(limit, 1)
        lag_rise[index] = (mer_avg << LAG_RISE_SHIFT) / max(long_avg, 1)
        surge[index] = (mer_avg << SURGE_SHIFT) / max(long_avg, 1)

        mer_avg = mer_avg - (mer_avg >> MER_SHIFT) + int(value)
        clipped = min(int(value), long_avg >> (LONG_SHIFT - 2))
        long_avg = long_avg - (long_avg >> LONG_SHIFT) + clipped

    ends = np.arange(WINDOW - 1, len(run), WINDOW_STEP)
    cumulative = [np.concatenate(([0], np.cumsum(values))) for values in (tangent, weight, power)]
    sums = [total[ends + 1] - total[ends + 1 - WINDOW] for total in cumulative]
    bias_sum, energy_sum, power_sum = sums
    limit = DRIFT_BIAS[modulation] * energy_sum
    turn = np.abs(bias_sum) / np.maximum(limit, 1)
    part = np.abs(bias_sum) / np.maximum(limit >> PART_SHIFT, 1)
    jump = power_sum / np.maximum(long_before[ends] >> JUMP_SHIFT, 1)
    rise = power_sum / np.maximum(long_before[ends] >> RISE_SHIFT, 1)
    low = energy_sum < DRIFT_LOW[modulation]
    high = energy_sum > DRIFT_HIGH[modulation]

    # Outer test
    top = outer_level(modulation)
    outer = ((np.abs(dec_i) == top) | (np.abs(dec_q) == top)).astype(np.int64)
    outer_sum = np.concatenate(([0], np.cumsum(outer)))
    bare = (outer_sum[ends + 1] - outer_sum[ends + 1 - WINDOW] == 0) & bool(DRIFT_OUTER[modulation])

    # Fast detectors, the ratio test and the big outer errors, behind the fourth-power veto
    ratio, radius, needed = HIT_DETECT & 0xFF, (HIT_DETECT >> 8) & 0xFF, (HIT_DETECT >> 16) & 0xF
    quad = quad_terms(dec_i, dec_q, err_i, err_q, modulation) >> HIT_QUAD_SHIFT
    quad_sum = np.concatenate(([0], np.cumsum(quad)))
    half = LOCK_HALF[modulation]
    open_window = quad_sum[ends + 1] - quad_sum[ends + 1 - WINDOW] > -(half + (half >> 1))
    big = (outer == 1) & (power > (32 * radius) ** 2)
    big_sum = np.concatenate(([0], np.cumsum(big)))
    big_count = big_sum[ends + 1] - big_sum[ends + 1 - WINDOW]
    fast = power_sum / np.maximum((ratio * long_before[ends]) >> 11, 1)
    fast_open = np.where(open_window, fast, 0.0)
    count_open = open_window & (big_count >= needed)

    # Lag detector, tested on every job, taken over the spans of 16 jobs that end with the windows
    spans = np.stack([np.arange(end + 1 - WINDOW_STEP, end + 1) for end in ends])
    lag = np.stack([lag_turn[spans], lag_rise[spans], surge[spans]], axis=-1)
    return turn, part, jump, rise, low, high, bare, fast, fast_open, count_open, lag


def tail_rate(ratios):
    """P(ratio > 1) from an exponential fit of the excess above the TAIL_QUANTILE point."""
    knee = np.quantile(ratios, TAIL_QUANTILE)
    excess = ratios[ratios > knee] - knee
    if len(excess) < 10 or knee >= 1.0:
        return float(np.mean(ratios > 1.0)), knee, float("nan")
    scale = float(excess.mean())
    return (1 - TAIL_QUANTILE) * math.exp(-(1.0 - knee) / scale), knee, scale


def main():
    parser = argparse.ArgumentParser(
        description="False alarms of the drift detector on top-level record logs.")
    parser.add_argument("prefix", nargs="+", help="record log prefixes (+log=PREFIX)")
    parser.add_argument("--modulation", type=int, default=5)
    parser.add_argument("--settle", type=int, default=2048,
                        help="valid records of each run left out at its start")
    parser.add_argument("--max-rate", type=float, default=1.0,
                        help="false alarms per channel-hour at 7 Msym/s that fail the run")
    args = parser.parse_args()

    turns, parts, jumps, rises, lows, highs = [], [], [], [], [], []
    bares, fasts, opens, counts, lags = [], [], [], [], []
    channels = 0
    for prefix in args.prefix:
        for path in sorted(glob.glob(prefix + "_ch*_records.txt")):
            rows = read_records(path)
            runs = valid_runs(rows, args.settle + 4 * WINDOW)
            if runs:
                channels += 1
            for run in runs:
                (turn, part, jump, rise, low, high, bare, fast, fast_open, count_open,
                 lag) = windows(run[args.settle:], args.modulation)
                turns.append(turn)
                parts.append(part)
                jumps.append(jump)
                rises.append(rise)
                lows.append(low)
                highs.append(high)
                bares.append(bare)
                fasts.append(fast)
                opens.append(fast_open)
                counts.append(count_open)
                lags.append(lag)
    if not turns:
        print("FAIL: no run of valid records long enough in the logs")
        sys.exit(1)
    turn = np.concatenate(turns)
    part = np.concatenate(parts)
    jump = np.concatenate(jumps)
    rise = np.concatenate(rises)
    low = np.concatenate(lows)
    high = np.concatenate(highs)
    bare = np.concatenate(bares)
    fast = np.concatenate(fasts)
    fast_open = np.concatenate(opens)
    count_open = np.concatenate(counts)
    lag = np.concatenate(lags)
    count = len(turn)
    if count < MIN_WINDOWS:
        print(f"FAIL: {count} windows, at least {MIN_WINDOWS} are needed to fit the tails")
        sys.exit(1)

    failures = []
    print(f"{channels} channels, {count} windows of {WINDOW} valid records ending every "
          f"{WINDOW_STEP}")
    total = 0.0
    for name, ratios in (("phase", turn), ("power", jump)):
        rate, knee, scale = tail_rate(ratios)
        flagged = int(np.sum(ratios > 1.0))
        total += rate
        print(f"{name}: largest ratio to the limit {ratios.max():.3f}, {flagged} windows flagged, "
              f"99th percentile {knee:.3f}, tail scale {scale:.4f}, "
              f"{rate:.2e} per window, {rate * WINDOWS_PER_HOUR:.3g} per channel-hour")
        if flagged:
            failures.append(f"{flagged} windows flagged by the {name} test")
    # The joint test cannot fire more often than its power part alone
    rate, knee, scale = tail_rate(rise)
    joint = int(np.sum((part > 1.0) & (rise > 1.0)))
    total += rate
    print(f"quarter bound with fourfold power: {int(np.sum(part > 1.0))} windows past the quarter "
          f"bound, largest power ratio {rise.max():.3f}, {joint} windows flagged, power tail "
          f"{rate:.2e} per window, {rate * WINDOWS_PER_HOUR:.3g} per channel-hour at most")
    if joint:
        failures.append(f"{joint} windows flagged by the quarter bound with fourfold power")
    print(f"energy: {int(low.sum())} windows below ELOW, {int(high.sum())} above EHIGH, "
          f"{int(bare.sum())} without an outer decision where that is tested")
    if low.sum() or high.sum() or bare.sum():
        failures.append("windows flagged by the energy bounds or the outer test")

    # Lag detector. Its two parts are fitted alone, and their product is raised by the largest
    # dependence measured between them at lower limits, since bursts raise both.
    joint = int(np.sum(((lag[..., 0] > 1.0) & (lag[..., 1] > 1.0)).any(axis=1)))
    surge_span = lag[..., 2].max(axis=1)
    surge_rate, _, _ = tail_rate(surge_span)
    surged = int(np.sum(surge_span > 1.0))
    total += surge_rate
    print(f"power surge: largest ratio {surge_span.max():.3f}, {surged} spans flagged, "
          f"{surge_rate:.2e} per span, {surge_rate * WINDOWS_PER_HOUR:.3g} per channel-hour")
    if surged:
        failures.append(f"{surged} spans flagged by the power surge")
    turn_span = lag[..., 0].max(axis=1)
    rise_span = lag[..., 1].max(axis=1)
    turn_rate, _, _ = tail_rate(turn_span)
    rise_rate, _, _ = tail_rate(rise_span)
    dependence = 1.0
    for scale in LAG_GRID:
        both = ((lag[..., 0] > scale) & (lag[..., 1] > scale)).any(axis=1)
        if both.sum() >= 5:
            alone = np.mean(turn_span > scale) * np.mean(rise_span > scale)
            dependence = max(dependence, float(both.mean() / alone))
    rate = turn_rate * rise_rate * dependence
    total += rate
    print(f"lag: largest phase ratio {turn_span.max():.3f} ({turn_rate:.2e} per span), largest "
          f"power ratio {rise_span.max():.3f} ({rise_rate:.2e} per span), dependence "
          f"{dependence:.2f}, {joint} spans of {WINDOW_STEP} jobs flagged, {rate:.2e} per span, "
          f"{rate * WINDOWS_PER_HOUR:.3g} per channel-hour")
    if joint:
        failures.append(f"{joint} spans flagged by the lag detector")

    # Fast detectors, reported beside the others
    rate, knee, scale = tail_rate(fast_open)
    print(f"fast ratio test behind the veto: largest ratio {fast_open.max():.3f} "
          f"({fast.max():.3f} without the veto), {int(np.sum(fast_open > 1.0))} windows flagged, "
          f"{rate:.2e} per window, {rate * WINDOWS_PER_HOUR:.3g} per channel-hour; "
          f"outer error count: {int(count_open.sum())} windows flagged")
    per_hour = (total + 2e-10) * WINDOWS_PER_HOUR
    print(f"all tests, with 2e-10 per window from the energy bounds: {per_hour:.3g} false "
          f"alarms per channel-hour at 7 Msym/s")
    if per_hour > args.max_rate:
        failures.append(f"{per_hour:.3g} false alarms per channel-hour, at most "
                        f"{args.max_rate} allowed")
    for text in failures:
        print("FAIL:", text)
    if failures:
        sys.exit(1)
    print("PASS: drift detector false alarms on the traces")


if __name__ == "__main__":
    main()
