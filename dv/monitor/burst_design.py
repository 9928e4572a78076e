#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np
from scipy import optimize, stats

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.channel import GLOBAL_RESET  # noqa: E402
from model.monitor import BURST_SHIFT, ST_TRACK  # noqa: E402
from quarter_trace import BEFORE  # noqa: E402

HOLD_BACK = 64
JOBS_PER_HOUR = 7e6 * 3600
SETTLED = 500  # locked TRACK jobs skipped at the start of a quiet log
TAIL = 0.999  # the exponential tail is fitted beyond this quantile
WINDOW = 3  # jobs in the burst sum
LIMIT_PER_RATIO = 12  # the limit is 12 times the ratio field times the mean error power
POINTS = (4, 16, 32, 64, 128, 256, 512, 1024)


def gaussian_rate(limit, window=WINDOW):
    """False alarms per job of a burst limit, in mean error powers, on Gaussian errors.

    The error powers of a window sum to a Gamma variable whose shape is its length. The
    reference is an average of 2^BURST_SHIFT jobs of error powers clipped at 4 times the mean,
    so it sits 1.8% low and wanders by 1 / sqrt(2^(BURST_SHIFT + 1)), which is folded in."""
    grid = np.linspace(-6, 6, 241)
    weight = stats.norm.pdf(grid)
    weight /= weight.sum()
    scale = (1 - np.exp(-4)) * (1 + grid / np.sqrt(2 ** (BURST_SHIFT + 1)))
    return float(np.sum(weight * stats.gamma.sf(limit * scale, window)))


def equal_rate_limit(alarms, window):
    return optimize.brentq(lambda t: gaussian_rate(t, window) * JOBS_PER_HOUR - alarms, 5, 90)


def ser_esn0(mod, ser=1e-6):
    """Es/N0 in dB at which a square constellation reaches the symbol error rate."""
    size = POINTS[mod]

    def error_rate(db):
        per_axis = 2 * (1 - 1 / np.sqrt(size)) * stats.norm.sf(
            np.sqrt(3 * 10 ** (db / 10) / (size - 1)))
        return 1 - (1 - per_axis) ** 2

    return optimize.brentq(lambda db: np.log(max(error_rate(db), 1e-300) / ser), 5, 60)


def window_ratios(rows, window=WINDOW):
    """Sum of the error powers of every job and those before it, over the burst reference as
    read for the job in mean error powers."""
    x = np.minimum(rows[:, 2] ** 2 + rows[:, 3] ** 2, (1 << 26) - 1).astype(float)
    total = np.convolve(x, np.ones(window))[:len(x)]
    return total / np.maximum(rows[:, 9] / 2 ** BURST_SHIFT, 1.0)


def burst_flags(rows):
    return (rows[:, 10] == 1) & (rows[:, 4] == ST_TRACK) & (rows[:, 5] == 1)


def quiet_jobs(store, case):
    """Window ratios and burst alarms of the locked TRACK jobs of the channels without a turn."""
    ratios, alarms = [], 0
    for key in store.files:
        if key.startswith(case + "_c") and key.endswith("_quiet"):
            rows = store[key]
            locked = np.nonzero((rows[:, 4] == ST_TRACK) & (rows[:, 5] == 1))[0][SETTLED:]
            ratios.append(window_ratios(rows)[locked])
            alarms += int(np.sum(burst_flags(rows)[locked]))
    if not ratios or not sum(len(values) for values in ratios):
        return None, 0
    return np.concatenate(ratios), alarms


def tail_rate(values, limit):
    """Rate per job of a ratio above limit from an exponential fit of the measured tail."""
    start = np.quantile(values, TAIL)
    excess = values[values > start] - start
    return len(excess) / len(values) * np.exp(-(limit - start) / excess.mean())


def hit_results(store, case, limits):
    """(burst caught, any detector caught, latency, largest window ratio, caught by windows
    of other lengths) of every turn, from the first record that differs from the same stretch
    without the turn. The other lengths are judged on the same reference up to the first
    event, so their counts are only a comparison."""
    results = []
    for key in store.files:
        if not key.startswith(case + "_c") or "_h" not in key or key.endswith("_plain"):
            continue
        rows = store[key]
        plain = store[key.rsplit("_s", 1)[0] + "_plain"]
        count = min(len(rows), len(plain))
        differ = np.nonzero(np.any(rows[:count, :4] != plain[:count, :4], axis=1))[0]
        if len(differ) == 0 or rows[BEFORE - 1, 5] != 1:
            continue
        first = differ[0]
        span = slice(first, first + HOLD_BACK)
        burst = np.nonzero(burst_flags(rows)[span])[0]
        flagged = np.nonzero(rows[span, 8] == 1)[0]
        # The largest ratio before the first event, which ends TRACK
        end = first + (flagged[0] + 1 if len(flagged) else HOLD_BACK)
        peak = float(window_ratios(rows)[first:end].max())
        others = {window: bool(np.any(window_ratios(rows, window)[first:end] > limit))
                  for window, limit in limits.items()}
        results.append((len(burst) > 0, len(flagged) > 0,
                        int(flagged[0]) if len(flagged) else None, peak, others))
    return results


def main():
    parser = argparse.ArgumentParser(
        description="Burst detector of the monitor on quarter turns and quiet tracking, from the "
        "logs of quarter_trace.py.")
    parser.add_argument("logs", help="npz file of quarter_trace.py")
    parser.add_argument("--alarms", type=float, default=0.01,
                        help="largest false alarms per channel-hour at 7 Msym/s")
    parser.add_argument("--caught", default="0:40,1:40,3:40",
                        help="MOD:Es/N0 cases in which every turn must be caught")
    args = parser.parse_args()
    ratio = (GLOBAL_RESET["hit_detect"] & 0xFF) / 16
    limit = LIMIT_PER_RATIO * ratio
    failures = []

    # Gaussian design
    gaussian = gaussian_rate(limit) * JOBS_PER_HOUR
    limits = {window: equal_rate_limit(args.alarms, window) for window in (2, 3, 4)}
    print(f"ratio {ratio:g}: limit {limit:g} mean error powers over {WINDOW} jobs, "
          f"{gaussian:.1e} false alarms per channel-hour on Gaussian errors; "
          f"{args.alarms:g} per channel-hour needs a limit of "
          + ", ".join(f"{value:.1f} over {window} jobs" for window, value in limits.items()))
    if gaussian > args.alarms:
        failures.append(f"Gaussian false alarms {gaussian:.1e} per channel-hour")
    for mod in (0, 1, 3, 5, 7):
        print(f"{POINTS[mod]}-QAM reaches a symbol error rate of 1e-6 at {ser_esn0(mod):.1f} dB")

    # Closed loop on the model
    store = np.load(args.logs)
    cases = sorted({key.split("_c")[0] for key in store.files},
                   key=lambda case: (int(case[1:].split("_e")[0]), float(case.split("_e")[1])))
    required = {f"m{item.split(':')[0]}_e{item.split(':')[1]}" for item in args.caught.split(",")}
    for case in cases:
        quiet, alarms = quiet_jobs(store, case)
        hits = hit_results(store, case, limits)
        if quiet is None or not hits:
            continue
        fitted = tail_rate(quiet, limit) * JOBS_PER_HOUR
        caught = sum(hit[0] for hit in hits)
        any_caught = sum(hit[1] for hit in hits)
        latency = [hit[2] for hit in hits if hit[1]]
        peaks = np.array([hit[3] for hit in hits])
        compared = {window: sum(hit[4][window] for hit in hits) for window in limits}
        mod, esn0 = case[1:].split("_e")
        print(f"{POINTS[int(mod)]}-QAM at {esn0} dB: burst caught {caught} of {len(hits)} turns, "
              f"all detectors {any_caught}"
              + (f" within {max(latency)} records" if latency else "")
              + f"; peak window ratio median {np.median(peaks):.1f}, 10% below "
              f"{np.quantile(peaks, 0.1):.1f}; {len(quiet)} quiet jobs, largest ratio "
              f"{quiet.max():.1f}, {alarms} burst alarms, fitted {fitted:.1e} per channel-hour; "
              "at equal Gaussian rates " + ", ".join(f"{count} caught over {window} jobs"
                                                   for window, count in compared.items()))
        if fitted > args.alarms:
            failures.append(f"{case}: {fitted:.1e} false alarms per channel-hour")
        if case in required and any_caught < len(hits):
            failures.append(f"{case}: {len(hits) - any_caught} turns missed")
    for text in failures:
        print("FAIL:", text)
    if failures:
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
