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

# Closed-loop error statistics of 256-QAM tracking at 30 dB, fitted by hit_loop_fit.py on the
# record logs of sdm_top, eight channels tracking at 5 Msym/s (tb_toprec_events
# +scenario=false_alarm +channels=8 +window=6000 +esn0=30 +log=PREFIX, then --records --settled 32)
LOOP_MER_DB = 29.48
LOOP_TAIL_FROM = 1.5
LOOP_TAIL_SHARE = 1.4088e-2  # windows whose ratio S / (32 A / 4096) exceeds 1.5
LOOP_TAIL_SCALE = 0.089  # mean excess of those windows above 1.5
LOOP_VETO_PASS = 0.286  # share of those windows that the fourth-power veto lets through
HOLD_BACK = 59  # jobs from the first hit symbol, the 64-record hold-back less the FFE lead

# Fourth-power veto of 256-QAM: a window sum at or below -(H + H/2) is no hit
QUAD_SHIFT = 12
HALF = 35790848
VETO = -(HALF + (HALF >> 1))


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


def quad_terms(dec_i, dec_q, err_i, err_q):
    """Fourth-power terms z >> 5 of the hit windows, as the monitor forms them."""
    x = np.clip(LEVEL * dec_i + err_i, -32768, 32767)
    y = np.clip(LEVEL * dec_q + err_q, -32768, 32767)
    us = np.clip((x * x - y * y) >> QUAD_SHIFT, -32768, 32767)
    vs = np.clip((x * y) >> (QUAD_SHIFT - 1), -32768, 32767)
    return (us * us - vs * vs) >> 5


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


def loop_false_alarms(ratio, spacing_thresh, needed, sigma_lsb):
    """Per-window false alarms with the fitted window wander of a closed-loop channel."""
    power = LOOP_VETO_PASS * LOOP_TAIL_SHARE * np.exp(-(ratio - LOOP_TAIL_FROM) / LOOP_TAIL_SCALE)
    # Within a window the errors are Gaussian with a variance scaled by the window ratio,
    # which is near 1 except in the fitted exponential tail.
    scale = LOOP_TAIL_FROM + np.linspace(0, 12 * LOOP_TAIL_SCALE, 400)
    weight = LOOP_TAIL_SHARE * np.exp(-(scale - LOOP_TAIL_FROM) / LOOP_TAIL_SCALE)
    weight *= (scale[1] - scale[0]) / LOOP_TAIL_SCALE
    scale = np.concatenate([[1.0], scale])
    weight = np.concatenate([[1 - LOOP_TAIL_SHARE], weight])
    radius = spacing_thresh * 2 * LEVEL
    single = 60 / 256 * np.exp(-radius ** 2 / (2 * sigma_lsb ** 2 * scale))
    outer = float(np.sum(weight * stats.binom.sf(needed - 1, WINDOW, single))) if needed else 0.0
    return power, LOOP_VETO_PASS * outer


def miss_rate(rng, ratio, spacing_thresh, needed, sigma, trials):
    """Share of hits that no window ending within the hold-back flags, at a random window phase."""
    lead = WINDOW + STAGGER
    count = lead + HOLD_BACK + 1
    parts = [np.concatenate([before.reshape(trials, lead), after.reshape(trials, count - lead)],
                            axis=1)
             for before, after in zip(slicer_stream(rng, trials * lead, 0.0, sigma),
                                      slicer_stream(rng, trials * (count - lead), 45.0, sigma))]
    dec_i, dec_q, err_i, err_q = parts
    power = np.minimum(err_i ** 2 + err_q ** 2, 2 ** 26 - 1).astype(float)
    outer = (np.abs(dec_i) == OUTER) | (np.abs(dec_q) == OUTER)
    big = outer & (power > (spacing_thresh * 2 * LEVEL) ** 2)
    quad = quad_terms(dec_i, dec_q, err_i, err_q)

    # Long average before each job, from the mean error power
    long_avg = np.full(trials, 2 * (sigma * LEVEL) ** 2)
    before = np.zeros((trials, count))
    for k in range(count):
        before[:, k] = long_avg
        long_avg += (np.minimum(power[:, k], CLIP * long_avg) - long_avg) / 2 ** LONG_SHIFT

    def window_sums(values):
        total = np.concatenate([np.zeros((trials, 1)), np.cumsum(values, axis=1)], axis=1)
        return total[:, WINDOW:] - total[:, :-WINDOW]

    power_sum, quad_sum, big_sum = (window_sums(values) for values in (power, quad, big))
    ends = np.arange(WINDOW - 1, count)
    phase = rng.integers(0, STAGGER, trials)
    by_power = np.zeros(trials, dtype=bool)
    by_outer = np.zeros(trials, dtype=bool)
    flagged = np.zeros(trials, dtype=bool)
    for column, end in enumerate(ends):
        if end < lead:
            continue
        at_end = (end - phase) % STAGGER == STAGGER - 1
        power_hit = power_sum[:, column] > ratio * WINDOW * before[:, end]
        outer_hit = big_sum[:, column] >= needed
        kept = quad_sum[:, column] > VETO
        by_power |= at_end & power_hit
        by_outer |= at_end & outer_hit
        flagged |= at_end & (power_hit | outer_hit) & kept
    return 1 - np.mean(flagged), 1 - np.mean(by_power), 1 - np.mean(by_outer)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ratio", type=int, default=52, help="HIT_DETECT ratio field, UQ4.4")
    parser.add_argument("--thresh", type=int, default=32, help="outer-error field, UQ3.5")
    parser.add_argument("--needed", type=int, default=2)
    parser.add_argument("--loop", action="store_true",
                        help="use the closed-loop statistics of a tracking channel")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    es = 2 * np.mean(np.arange(-OUTER, OUTER + 1, 2) ** 2)
    sigma = np.sqrt(es / 10 ** ((LOOP_MER_DB if args.loop else ES_N0_DB) / 10) / 2)
    windows_per_hour = SYMBOL_RATE * 3600 * 2 / WINDOW
    budget = 1 / windows_per_hour
    print(f"{windows_per_hour:.3e} window ends per channel-hour, budget {budget:.2e} each")

    ratio_code, thresh_code, needed = args.ratio, args.thresh, args.needed
    ratio, spacing_thresh = ratio_code / 16, thresh_code / 32
    if args.loop:
        print(f"closed loop: MER {LOOP_MER_DB} dB in TRACK, window ratio tail "
              f"{LOOP_TAIL_SHARE:.3e} above {LOOP_TAIL_FROM} with scale {LOOP_TAIL_SCALE}")
        power_fa, outer_fa = loop_false_alarms(ratio, spacing_thresh, needed, sigma * LEVEL)
    else:
        power_fa, outer_fa = false_alarm_per_window(ratio, spacing_thresh, needed, sigma * LEVEL)
    per_hour = (power_fa + outer_fa) * windows_per_hour
    print(f"ratio {ratio} (code {ratio_code}): false alarm {power_fa:.2e} per window")
    print(f"outer error above {spacing_thresh} spacing, {needed} needed (code {thresh_code}): "
          f"false alarm {outer_fa:.2e} per window")
    print(f"false alarms per channel-hour {per_hour:.3f}")

    misses = miss_rate(rng, ratio, spacing_thresh, needed, sigma, args.trials)
    print(f"{args.trials} hits, windows ending within {HOLD_BACK} jobs of the first hit symbol: "
          f"miss {misses[0]:.2e} (power alone {misses[1]:.2e}, outer alone {misses[2]:.2e})")
    if args.loop:
        power_h, _ = error_stream(rng, args.trials * WINDOW, 45.0, sigma)
        mean = 2 * (sigma * LEVEL) ** 2
        windows = power_h.reshape(-1, WINDOW).mean(axis=1) / mean
        print(f"45 degree hit windows against the mean error power: mean {windows.mean():.2f}, "
              f"1% below {np.quantile(windows, 0.01):.2f}, 0.01% below "
              f"{np.quantile(windows, 1e-4):.2f}")
    hit_detect = ratio_code | thresh_code << 8 | needed << 16
    print(f"HIT_DETECT reset value 0x{hit_detect:08X}")
    ok = per_hour <= 1 and misses[0] <= 1e-4
    print("PASS" if ok else "FAIL: thresholds do not meet both rates")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
