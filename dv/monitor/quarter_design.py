#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.monitor import PAIR_SHIFT, SPIKE_SHIFT, ST_TRACK  # noqa: E402
from quarter_trace import BEFORE  # noqa: E402

HOLD_BACK = 64
JOBS_PER_HOUR = 7e6 * 3600
SETTLED = 500  # locked TRACK jobs skipped at the start of a quiet log
TAIL = 0.999  # the exponential tail is fitted beyond this quantile
LONG_SCALE = 1 << 12


def ratios(rows):
    """Error power of every job over the long-term mean as read for it."""
    x = np.minimum(rows[:, 2] ** 2 + rows[:, 3] ** 2, (1 << 26) - 1).astype(float)
    return x / np.maximum(rows[:, 6] / LONG_SCALE, 1.0)


def pairs(ratio):
    """The smaller ratio of every job and the job before it."""
    return np.minimum(ratio, np.r_[0.0, ratio[:-1]])


def quiet_ratios(store, case):
    """Ratios and pair ratios of the locked TRACK jobs of the channels without a turn."""
    single, double = [], []
    for key in store.files:
        if key.startswith(case + "_c") and key.endswith("_quiet"):
            rows = store[key]
            locked = np.nonzero((rows[:, 4] == ST_TRACK) & (rows[:, 5] == 1))[0][SETTLED:]
            ratio = ratios(rows)
            single.append(ratio[locked])
            double.append(pairs(ratio)[locked])
    if not single or not sum(len(values) for values in single):
        return None
    return np.concatenate(single), np.concatenate(double)


def tail_rate(values, limit):
    """Rate per job of a ratio above limit from an exponential fit of the measured tail."""
    start = np.quantile(values, TAIL)
    excess = values[values > start] - start
    return len(excess) / len(values) * np.exp(-(limit - start) / excess.mean())


def hit_results(store, case, limit, pair_limit):
    """(caught, latency) of every turn: the first job within the hold-back after the first
    record that differs from the same stretch without the turn, by the spike test or by
    an event of the model's own detectors."""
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
        ratio = ratios(rows)
        flagged = np.nonzero((ratio[span] > limit) | (pairs(ratio)[span] > pair_limit)
                             | (rows[span, 8] == 1))[0]
        results.append((len(flagged) > 0, flagged[0] if len(flagged) else None))
    return results


def main():
    parser = argparse.ArgumentParser(
        description="Spike test of the monitor on quarter turns and quiet tracking, from the "
        "logs of quarter_trace.py.")
    parser.add_argument("logs", help="npz file of quarter_trace.py")
    parser.add_argument("--limit", type=float, default=float(1 << (12 - SPIKE_SHIFT)),
                        help="error power over the long-term mean")
    parser.add_argument("--pair-limit", type=float, default=float(1 << (12 - PAIR_SHIFT)),
                        help="the same for two jobs in a row")
    parser.add_argument("--alarms", type=float, default=0.01,
                        help="largest false alarms per channel-hour at 7 Msym/s")
    parser.add_argument("--caught", default="1:40,3:40",
                        help="MOD:Es/N0 cases in which every turn must be caught")
    args = parser.parse_args()
    store = np.load(args.logs)
    cases = sorted({key.split("_c")[0] for key in store.files})
    required = {f"m{item.split(':')[0]}_e{item.split(':')[1]}" for item in args.caught.split(",")}
    failures = []
    print(f"spike limits {args.limit:g} times the long-term mean, {args.pair_limit:g} times "
          "on two jobs in a row")
    for case in cases:
        quiet = quiet_ratios(store, case)
        hits = hit_results(store, case, args.limit, args.pair_limit)
        if quiet is None or not hits:
            continue
        single, double = quiet
        alarms = (tail_rate(single, args.limit) + tail_rate(double, args.pair_limit)) * JOBS_PER_HOUR
        caught = sum(found for found, _ in hits)
        latency = [late for found, late in hits if found]
        mod, esn0 = case[1:].split("_e")
        print(f"MOD {mod} at {esn0} dB: {caught} of {len(hits)} turns caught"
              + (f", latency {max(latency)} records at most" if latency else "")
              + f", {len(single)} quiet jobs, largest ratio {single.max():.1f} and "
              f"{double.max():.1f} on a pair, "
              f"{alarms:.1e} false alarms per channel-hour")
        if alarms > args.alarms:
            failures.append(f"MOD {mod} at {esn0} dB: {alarms:.1e} false alarms per channel-hour")
        if case in required and caught < len(hits):
            failures.append(f"MOD {mod} at {esn0} dB: {len(hits) - caught} turns missed")
    for text in failures:
        print("FAIL:", text)
    if failures:
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
