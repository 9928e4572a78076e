#!/usr/bin/env python3
import argparse
import os
import re
import sys

import numpy as np
from scipy.signal import fftconvolve

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PACKAGE = os.path.join(ROOT, "rtl", "monitor", "sdm_monitor_pkg.sv")

WINDOW = 32
WINDOW_STEP = 16
EQ_LEAD = 4  # symbols from the first tap to the reference tap
HOLD_BACK = 64
TAIL = 1e-10
DETECT = 0.9999
NAMES = ["QPSK", "16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM", "512-QAM", "1024-QAM"]
# levels per axis and the largest level kept on both axes of a cross constellation
SHAPES = [(2, None), (4, None), (6, 3), (8, None), (12, 7), (16, None), (24, 15), (32, None)]
# Es/N0 where noise alone gives a symbol error rate of about 1e-6, and 256-QAM at 30 dB
CASES = [(1, 20.9), (2, 24.0), (3, 27.2), (4, 30.1), (5, 33.3), (5, 30.0), (6, 36.2), (7, 39.3)]
JUMP_SHIFT = 3
RISE_SHIFT = 5
PART_SHIFT = 2
OUTER_TEST = [False, False, True, False, False, False, False, False]
WINDOWS_PER_HOUR = 7.0e6 * 3600 / WINDOW_STEP


def points(code):
    levels, corner = SHAPES[code]
    axis = np.arange(-(levels - 1), levels, 2)
    grid = np.array([(i, q) for i in axis for q in axis
                     if corner is None or not (abs(i) > corner and abs(q) > corner)])
    return grid


def energy_bounds(code):
    """ELOW and EHIGH of a window of correct decisions of uniform symbols."""
    grid = points(code)
    energy = (grid ** 2).sum(axis=1)
    if np.all(energy == energy[0]):
        return 0, (1 << 16) - 1
    single = np.bincount(energy) / len(energy)
    total, base, count = np.array([1.0]), single, WINDOW
    while count:
        if count & 1:
            total = np.clip(fftconvolve(total, base), 0.0, None)
        count >>= 1
        if count:
            base = np.clip(fftconvolve(base, base), 0.0, None)
    below = np.cumsum(total)
    above = np.cumsum(total[::-1])[::-1]
    low = max(k for k in range(1, len(total)) if below[k - 1] <= TAIL)
    high = min(k for k in range(len(total) - 1) if above[k + 1] <= TAIL)
    return low, high


def bias(code):
    """0.9 x 512 / L rounded half up, at most 255."""
    outer = SHAPES[code][0] - 1
    return min((4608 + 5 * outer) // (10 * outer), 255)


def package_constants():
    """BIAS, ELOW and EHIGH per MOD as the package gives them, from its constant tables."""
    text = open(PACKAGE).read()
    tables = {}
    outer = re.search(r"DRIFT_OUTER\s*=\s*8'b([01_]+);", text)
    if outer is None:
        return None
    bits = outer.group(1).replace("_", "")
    tables["drift_outer"] = [bits[7 - code] == "1" for code in range(8)]
    for name in ("drift_bias", "drift_low", "drift_high"):
        body = re.search(r"localparam [^\n]*\b" + name.upper() + r"\[8\]\s*=\s*'\{(.*?)\};", text, re.S)
        if body is None:
            return None
        values = [int(value) for value in re.findall(r"\d+'d(\d+)", body.group(1))]
        if len(values) != 8:
            return None
        tables[name] = values
    return tables


def slice_points(code, q_i, q_q):
    """Nearest point of the constellation, the slicer's rule for every shape of the block."""
    levels, corner = SHAPES[code]
    outer = levels - 1
    dec_i = np.clip(2 * np.floor(q_i / 2) + 1, -outer, outer)
    dec_q = np.clip(2 * np.floor(q_q / 2) + 1, -outer, outer)
    if corner is not None:
        both = (np.abs(dec_i) > corner) & (np.abs(dec_q) > corner)
        move_i = np.sign(dec_i) * corner
        move_q = np.sign(dec_q) * corner
        cost_i = (q_i - move_i) ** 2 - (q_i - dec_i) ** 2
        cost_q = (q_q - move_q) ** 2 - (q_q - dec_q) ** 2
        take_i = both & (cost_i <= cost_q)
        take_q = both & ~(cost_i <= cost_q)
        dec_i = np.where(take_i, move_i, dec_i)
        dec_q = np.where(take_q, move_q, dec_q)
    return dec_i.astype(np.int64), dec_q.astype(np.int64)


def terms(code, rng, trials, gain, esn0_db):
    """b, w and |e|^2 of every symbol of the trials at the given gain, errors in LSB."""
    grid = points(code)
    energy = (grid ** 2).sum(axis=1).mean()
    sent = grid[rng.integers(len(grid), size=(trials, WINDOW))]
    sigma = np.sqrt(energy / 10 ** (esn0_db / 10) / 2)
    q_i = gain * sent[..., 0] + sigma * rng.standard_normal((trials, WINDOW))
    q_q = gain * sent[..., 1] + sigma * rng.standard_normal((trials, WINDOW))
    dec_i, dec_q = slice_points(code, q_i, q_q)
    err_i = np.clip(np.round(512 * (q_i - dec_i)), -32768, 32767).astype(np.int64)
    err_q = np.clip(np.round(512 * (q_q - dec_q)), -32768, 32767).astype(np.int64)
    power = np.minimum(err_i ** 2 + err_q ** 2, (1 << 26) - 1)
    outer = (np.abs(dec_i) == SHAPES[code][0] - 1) | (np.abs(dec_q) == SHAPES[code][0] - 1)
    return (err_q * dec_i - err_i * dec_q, dec_i ** 2 + dec_q ** 2, power, outer,
            2 * sigma ** 2 * 512 ** 2)


def outer_tail(code):
    """Probability that a window of correct decisions holds no outer decision."""
    grid = points(code)
    outer = SHAPES[code][0] - 1
    inner = np.mean((np.abs(grid[:, 0]) != outer) & (np.abs(grid[:, 1]) != outer))
    return float(inner) ** WINDOW


def flags(code, low, high, b_sum, w_sum, power_sum, outer_count, long_avg):
    limit = bias(code) * w_sum
    part = (b_sum > limit >> PART_SHIFT) | (b_sum < -(limit >> PART_SHIFT))
    bare = (outer_count == 0) & OUTER_TEST[code]
    return ((b_sum > limit) | (b_sum < -limit) | (w_sum < low) | (w_sum > high) | bare
            | (power_sum > long_avg >> JUMP_SHIFT) | (part & (power_sum > long_avg >> RISE_SHIFT)))


def fewest_affected(code, esn0_db, low, high, gain, trials, rng):
    """Fewest affected jobs, at the end of a window, that flag a step in DETECT of the trials."""
    before_b, before_w, before_p, before_o, noise = terms(code, rng, trials, 1.0, esn0_db)
    after_b, after_w, after_p, after_o, _ = terms(code, rng, trials, gain, esn0_db)
    long_avg = int(4096 * noise)
    rates = []
    for affected in range(WINDOW + 1):
        keep = WINDOW - affected
        b_sum = before_b[:, :keep].sum(axis=1) + after_b[:, keep:].sum(axis=1)
        w_sum = before_w[:, :keep].sum(axis=1) + after_w[:, keep:].sum(axis=1)
        p_sum = before_p[:, :keep].sum(axis=1) + after_p[:, keep:].sum(axis=1)
        o_sum = before_o[:, :keep].sum(axis=1) + after_o[:, keep:].sum(axis=1)
        rates.append(flags(code, low, high, b_sum, w_sum, p_sum, o_sum, long_avg).mean())
    good = [k for k in range(WINDOW + 1) if all(rate >= DETECT for rate in rates[k:])]
    return (good[0] if good else None), rates[0], rates[WINDOW]


def main():
    parser = argparse.ArgumentParser(
        description="Energy bounds and level-step latency of the drift detector.")
    parser.add_argument("--trials", type=int, default=40000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--modulations", default="1,2,3,4,5,6,7",
                        help="MOD codes of the step cases, comma separated")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    failures = []

    package = package_constants()
    if package is None:
        failures.append("the package has no drift constants")

    bounds = [energy_bounds(code) for code in range(8)]
    print(f"{'MOD':>9} {'BIAS':>5} {'ELOW':>6} {'EHIGH':>6} {'no outer':>9}")
    for code in range(8):
        low, high = bounds[code]
        bare = outer_tail(code)
        print(f"{NAMES[code]:>9} {bias(code):5d} {low:6d} {high:6d} {bare:9.2e}")
        if OUTER_TEST[code]:
            per_hour = (2 * TAIL + bare) * WINDOWS_PER_HOUR
            print(f"{'':>9} energy and outer tests {per_hour:.2f} false alarms per channel-hour")
            if per_hour > 1.0:
                failures.append(f"{NAMES[code]}: energy and outer tests give {per_hour:.2f} "
                                "false alarms per channel-hour")
        if package is not None and package["drift_outer"][code] != OUTER_TEST[code]:
            failures.append(f"{NAMES[code]}: package outer test differs")
        if package is not None:
            got = (package["drift_bias"][code], package["drift_low"][code],
                   package["drift_high"][code])
            if got != (bias(code), low, high):
                failures.append(f"{NAMES[code]}: package gives BIAS, ELOW, EHIGH {got}, "
                                f"expected {(bias(code), low, high)}")

    print(f"{'MOD':>9} {'Es/N0':>6} {'k -6 dB':>8} {'k +6 dB':>8} {'bound':>6} {'quiet':>9}")
    chosen = [int(code) for code in args.modulations.split(",")]
    for code, esn0_db in CASES:
        if code not in chosen:
            continue
        low, high = bounds[code]
        down, quiet_down, whole_down = fewest_affected(code, esn0_db, low, high, 0.5, args.trials,
                                                       rng)
        up, quiet_up, whole_up = fewest_affected(code, esn0_db, low, high, 2.0, args.trials, rng)
        if down is None or up is None:
            failures.append(f"{NAMES[code]} at {esn0_db} dB: a step of 6 dB is not flagged "
                            f"in {DETECT:.2%} of whole windows (down {whole_down:.4f}, "
                            f"up {whole_up:.4f})")
            print(f"{NAMES[code]:>9} {esn0_db:6.1f} {str(down):>8} {str(up):>8}")
            continue
        bound = max(down, up) + WINDOW_STEP - 1 + EQ_LEAD
        quiet = (quiet_down + quiet_up) / 2
        print(f"{NAMES[code]:>9} {esn0_db:6.1f} {down:8d} {up:8d} {bound:6d} {quiet:9.2e}")
        if bound >= HOLD_BACK:
            failures.append(f"{NAMES[code]}: latency bound {bound} records reaches the hold-back")

    for text in failures:
        print("FAIL:", text)
    if failures:
        sys.exit(1)
    print("PASS: drift detector constants and level-step latency")


if __name__ == "__main__":
    main()
