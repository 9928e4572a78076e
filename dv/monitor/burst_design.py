#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np
from scipy import optimize, special, stats

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.channel import GLOBAL_RESET  # noqa: E402
from model.monitor import (BURST_CLIP_SHIFT, BURST_SHIFT, GEAR_FULL_LIMIT, ST_TRACK,  # noqa: E402
                           X_MAX)
from quarter_trace import BEFORE  # noqa: E402

HOLD_BACK = 64
JOBS_PER_HOUR = 7e6 * 3600
TAIL = 0.99  # the error power's tail is fitted beyond this quantile
WINDOW = 3  # jobs in the burst sum
LIMIT_PER_RATIO = 12  # the limit is 12 times the ratio field times the mean error power
EARLY_PER_RATIO = 8  # the same below gear GEAR_FULL_LIMIT
LOCAL = 2048  # jobs of the local mean that the error power tail is fitted against
SPAN = 256  # jobs of the local mean that the reference is measured against
MEMORY = 1024  # jobs that the burst reference still holds, 4 of its time constants
CHECK_LEVEL = 10  # burst ratio at which the counted sums are held against the prediction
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


def local_mean(x, jobs, span):
    """Mean error power over the span jobs after each of jobs, or near the end of the log
    over the span jobs before the last MEMORY jobs. Either is independent of the burst sum
    and of the reference as read for the job."""
    total = np.concatenate(([0.0], np.cumsum(x)))
    low = jobs + 1
    late = low + span > len(x)
    low[late] = np.maximum(jobs[late] - MEMORY - span, 0)
    high = np.minimum(low + span, len(x))
    return (total[high] - total[low]) / (high - low)


def quiet_jobs(store, case):
    """Locked TRACK jobs of the channels without a turn, split at gear GEAR_FULL_LIMIT. For
    each job: the burst ratio U / (R / 256), the burst detector's flag, the error power over
    the mean of the LOCAL jobs after it, and the burst reference over the mean of the SPAN
    jobs after it."""
    parts = {"settled": [], "early": []}
    locks = 0
    for key in sorted(store.files):
        if not (key.startswith(case + "_c") and key.endswith("_quiet")):
            continue
        rows = store[key]
        locked = (rows[:, 4] == ST_TRACK) & (rows[:, 5] == 1)
        locks += int(np.sum(locked & ~np.concatenate(([False], locked[:-1]))))
        x = np.minimum(rows[:, 2] ** 2 + rows[:, 3] ** 2, X_MAX).astype(float)
        ratios = window_ratios(rows)
        flags = burst_flags(rows)
        for name, selected in (("settled", rows[:, 11] >= GEAR_FULL_LIMIT),
                               ("early", rows[:, 11] < GEAR_FULL_LIMIT)):
            jobs = np.nonzero(locked & selected)[0]
            reference = rows[jobs, 9] / 2 ** BURST_SHIFT
            parts[name].append((ratios[jobs], flags[jobs], x[jobs] / local_mean(x, jobs, LOCAL),
                                reference / local_mean(x, jobs, SPAN)))
    joined = {name: tuple(np.concatenate(column) for column in zip(*items)) if items else None
              for name, items in parts.items()}
    return joined, locks


def tail_scale(w):
    """Start, scale and standard error of the scale of an exponential fitted to the error
    powers beyond their TAIL quantile. Gaussian errors of a steady power give exactly 1."""
    start = np.quantile(w, TAIL)
    excess = w[w > start] - start
    return start, excess.mean(), excess.mean() / np.sqrt(len(excess))


def reference_levels(r, span=SPAN):
    """The burst reference over the error power of its job, from r measured against the mean
    of the span jobs after it. That mean is a Gamma variable of its own, whose log mean and
    variance are taken out of the measured ones. The deviations of log r keep their measured
    shape and are scaled down to the deviation that is left."""
    logs = np.log(r)
    mean = logs.mean() + special.digamma(span) - np.log(span)
    deviation = np.sqrt(max(logs.var() - special.polygamma(1, span), 0.0))
    return np.exp(mean + (logs - logs.mean()) * deviation / logs.std()), deviation


def alarm_rate(limit, levels):
    """Rate per job of a burst ratio above limit on Gaussian errors of the job's own power,
    against references at the given levels of that power."""
    return float(np.mean(stats.gamma.sf(limit * levels, WINDOW)))


def gaussian_logs(jobs, channels, rng):
    """Burst ratios and references that settled channels give on Gaussian errors of a steady
    power, exponential powers of mean 1 against the burst reference's update and clip at its
    nominal time constant, in the form quiet_jobs gives them."""
    x = rng.exponential(1.0, size=(channels, jobs))
    ref = np.full(channels, 2.0 ** BURST_SHIFT)
    refs = np.empty((channels, jobs))
    for n in range(jobs):
        refs[:, n] = ref
        if n >= 2:
            leaving = np.minimum(x[:, n - 2], ref / 2 ** BURST_CLIP_SHIFT)
            ref = ref - ref / 2 ** BURST_SHIFT + leaving
    ratios, r = [], []
    every = np.arange(jobs)
    for power, reference in zip(x, refs / 2 ** BURST_SHIFT):
        ratios.append(np.convolve(power, np.ones(WINDOW))[:jobs] / reference)
        r.append(reference / local_mean(power, every, SPAN))
    return np.concatenate(ratios), np.concatenate(r)


def sum_fit_rate(ratios, limit):
    """Rate per job of a ratio above limit from an exponential fitted to the burst ratios
    beyond their 99.9th percentile. Kept only to show its spread on Gaussian errors."""
    start = np.quantile(ratios, 0.999)
    excess = ratios[ratios > start] - start
    return len(excess) / len(ratios) * np.exp(-(limit - start) / excess.mean())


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
    parser.add_argument("--null", type=int, default=20,
                        help="logs of Gaussian errors on which the estimate is checked")
    parser.add_argument("--seed", type=int, default=1, help="seed of the Gaussian logs")
    args = parser.parse_args()
    ratio = (GLOBAL_RESET["hit_detect"] & 0xFF) / 16
    limit = LIMIT_PER_RATIO * ratio
    early_limit = EARLY_PER_RATIO * ratio
    failures = []

    # Gaussian design
    gaussian = gaussian_rate(limit) * JOBS_PER_HOUR
    limits = {window: equal_rate_limit(args.alarms, window) for window in (2, 3, 4)}
    print(f"ratio {ratio:g}: limit {limit:g} mean error powers over {WINDOW} jobs "
          f"({early_limit:g} below gear {GEAR_FULL_LIMIT}), {gaussian:.1e} false alarms per "
          f"channel-hour on Gaussian errors; {args.alarms:g} per channel-hour needs a limit of "
          + ", ".join(f"{value:.1f} over {window} jobs" for window, value in limits.items()))
    if gaussian > args.alarms:
        failures.append(f"Gaussian false alarms {gaussian:.1e} per channel-hour")
    for mod in (0, 1, 3, 5, 7):
        print(f"{POINTS[mod]}-QAM reaches a symbol error rate of 1e-6 at {ser_esn0(mod):.1f} dB")

    # The estimate on logs of Gaussian errors, as long as a case of four channels
    if args.null:
        rng = np.random.default_rng(args.seed)
        channels, jobs = 4, 24000
        estimates, fits = [], []
        ratios, r = gaussian_logs(jobs, channels * args.null, rng)
        for n in range(args.null):
            span = slice(n * channels * jobs, (n + 1) * channels * jobs)
            estimates.append(alarm_rate(limit, reference_levels(r[span])[0]) * JOBS_PER_HOUR)
            fits.append(sum_fit_rate(ratios[span], limit) * JOBS_PER_HOUR)
        print(f"{args.null} logs of Gaussian errors, {channels} x {jobs} jobs each: estimate "
              f"{min(estimates):.1e} to {max(estimates):.1e} per channel-hour; an exponential fit "
              f"of the sums beyond their 99.9th percentile gives {min(fits):.1e} to "
              f"{max(fits):.1e} and exceeds {args.alarms:g} in "
              f"{sum(value > args.alarms for value in fits)}")
        if not gaussian / 2 < np.median(estimates) < 2 * gaussian:
            failures.append(f"the estimate on Gaussian errors, median {np.median(estimates):.1e}, "
                            f"is not within a factor 2 of {gaussian:.1e}")

    # Closed loop on the model
    store = np.load(args.logs)
    cases = sorted({key.split("_c")[0] for key in store.files},
                   key=lambda case: (int(case[1:].split("_e")[0]), float(case.split("_e")[1])))
    required = {f"m{item.split(':')[0]}_e{item.split(':')[1]}" for item in args.caught.split(",")}
    for case in cases:
        parts, locks = quiet_jobs(store, case)
        hits = hit_results(store, case, limits)
        if parts["settled"] is None or len(parts["settled"][0]) < 1000 or not hits:
            continue
        mod, esn0 = case[1:].split("_e")
        caught = sum(hit[0] for hit in hits)
        any_caught = sum(hit[1] for hit in hits)
        latency = [hit[2] for hit in hits if hit[1]]
        peaks = np.array([hit[3] for hit in hits])
        compared = {window: sum(hit[4][window] for hit in hits) for window in limits}
        print(f"{POINTS[int(mod)]}-QAM at {esn0} dB: burst caught {caught} of {len(hits)} turns, "
              f"all detectors {any_caught}" + (f" within {max(latency)} records" if latency else "")
              + f"; peak window ratio median {np.median(peaks):.1f}, 10% below "
              f"{np.quantile(peaks, 0.1):.1f}; at equal Gaussian rates "
              + ", ".join(f"{count} caught over {window} jobs"
                          for window, count in compared.items()))
        if case in required and any_caught < len(hits):
            failures.append(f"{case}: {len(hits) - any_caught} turns missed")

        # From gear GEAR_FULL_LIMIT on, per channel-hour
        ratios, flags, w, r = parts["settled"]
        start, scale, error = tail_scale(w)
        levels, deviation = reference_levels(r)
        rate = alarm_rate(limit, levels) * JOBS_PER_HOUR
        predicted = {level: len(ratios) * alarm_rate(level, levels)
                     for level in (CHECK_LEVEL, 13, 16)}
        counted = {level: int(np.sum(ratios > level)) for level in predicted}
        print(f"    {len(ratios)} jobs from gear {GEAR_FULL_LIMIT}: largest ratio "
              f"{ratios.max():.1f}, {int(flags.sum())} burst alarms; error power tail beyond "
              f"{start:.2f} mean powers with scale {scale:.3f} +- {error:.3f}; reference "
              f"{np.median(levels):.3f} times the error power, log deviation {deviation:.3f}, "
              f"0.1% below {np.quantile(levels, 0.001):.3f}; "
              f"{rate:.1e} false alarms per channel-hour; ratios above "
              + ", ".join(f"{level}: {counted[level]} against {predicted[level]:.1f}"
                          for level in predicted))
        if rate > args.alarms:
            failures.append(f"{case}: {rate:.1e} false alarms per channel-hour")
        if flags.any():
            failures.append(f"{case}: {int(flags.sum())} burst alarms without a turn")

        # A sum above the level counts up to WINDOW times, which widens the count's spread
        expected = predicted[CHECK_LEVEL]
        if counted[CHECK_LEVEL] > expected + 4 * np.sqrt(WINDOW * expected):
            failures.append(f"{case}: {counted[CHECK_LEVEL]} ratios above {CHECK_LEVEL} against "
                            f"{expected:.1f} predicted")

        # Below gear GEAR_FULL_LIMIT, per lock
        if parts["early"] is not None and len(parts["early"][0]):
            ratios, flags, _, r = parts["early"]
            levels, deviation = reference_levels(r)
            per_lock = len(ratios) * alarm_rate(early_limit, levels) / locks
            print(f"    {len(ratios)} jobs of {locks} locks below gear {GEAR_FULL_LIMIT}: largest "
                  f"ratio {ratios.max():.1f}, {int(flags.sum())} burst alarms; reference "
                  f"{np.median(levels):.3f} times the error power, log deviation {deviation:.3f}, "
                  f"0.1% below {np.quantile(levels, 0.001):.3f}; {per_lock:.1e} false alarms per "
                  "lock")
            if flags.any():
                failures.append(f"{case}: {int(flags.sum())} burst alarms without a turn below "
                                f"gear {GEAR_FULL_LIMIT}")
    for text in failures:
        print("FAIL:", text)
    if failures:
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
