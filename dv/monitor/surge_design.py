#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from burst_design import (JOBS_PER_HOUR, LIMIT_PER_RATIO, SPAN, alarm_rate,  # noqa: E402
                          reference_levels)
from model.channel import GLOBAL_RESET  # noqa: E402
from model.constellation import points  # noqa: E402
from model.monitor import BURST_SHIFT, GEAR_FULL_LIMIT, ST_TRACK, X_MAX  # noqa: E402
from surge_trace import COLUMN  # noqa: E402

SURGE = 1.25  # mean of the next SPAN jobs over R / 256 that marks a surge
LAGS = (-3, -2, -1, 0, 1, 2, 3)
NAMES = ("gain", "phase") + tuple(f"isi{lag:+d}" for lag in LAGS if lag) + ("rest",)


def split(error, symbols, low, high):
    """Mean error power of jobs low to high split by a least-squares fit of the error on the
    decisions of the job and its neighbours: the common gain and phase error, the ISI of each
    lag and the rest."""
    fit = np.stack([symbols[low - lag:high - lag] for lag in LAGS], axis=1)
    weights, *_ = np.linalg.lstsq(fit, error[low:high], rcond=None)
    energy = [np.mean(np.abs(symbols[low - lag:high - lag]) ** 2) for lag in LAGS]
    centre = LAGS.index(0)
    parts = [weights[centre].real ** 2 * energy[centre], weights[centre].imag ** 2 * energy[centre]]
    parts += [abs(weights[n]) ** 2 * energy[n] for n, lag in enumerate(LAGS) if lag]
    parts.append(np.mean(np.abs(error[low:high] - fit @ weights) ** 2))
    return np.array(parts)


def channel_figures(rows):
    error = (rows[:, COLUMN["err_i"]] + 1j * rows[:, COLUMN["err_q"]]).astype(complex)
    symbols = 512 * (rows[:, COLUMN["dec_i"]] + 1j * rows[:, COLUMN["dec_q"]])
    x = np.minimum(np.abs(error) ** 2, X_MAX)
    settled = ((rows[:, COLUMN["state"]] == ST_TRACK) & (rows[:, COLUMN["lock"]] == 1)
               & (rows[:, COLUMN["gear"]] >= GEAR_FULL_LIMIT))
    jobs = np.nonzero(settled)[0]
    jobs = jobs[(jobs >= 8) & (jobs + SPAN + 1 + max(LAGS) <= len(x))]
    total = np.concatenate(([0.0], np.cumsum(x)))
    following = (total[jobs + SPAN + 1] - total[jobs + 1]) / SPAN
    reference = rows[jobs, COLUMN["burst_ref"]] / 2 ** BURST_SHIFT
    ratio = following / reference

    # Whole spans and the peak span of each surge
    spans = [split(error, symbols, job + 1, job + SPAN + 1) for job in jobs[::SPAN]]
    over = jobs[ratio >= SURGE]
    starts = over[np.concatenate(([True], np.diff(over) > SPAN))] if len(over) else over
    surges = []
    for start in starts:
        near = (jobs >= start) & (jobs < start + 2 * SPAN)
        peak = jobs[near][np.argmax(ratio[near])]
        surges.append((peak, ratio[near].max(), split(error, symbols, peak + 1, peak + SPAN + 1)))
    return {"x": x[jobs], "ratio": ratio, "spans": np.array(spans), "surges": surges}


def main():
    parser = argparse.ArgumentParser(
        description="Error power surges of settled tracking channels, from surge_trace.py logs.")
    parser.add_argument("logs", nargs="+", help="npz files of surge_trace.py")
    parser.add_argument("--surges", action="store_true", help="print every surge")
    args = parser.parse_args()
    limit = LIMIT_PER_RATIO * (GLOBAL_RESET["hit_detect"] & 0xFF) / 16
    for path in args.logs:
        store = np.load(path)
        cases = sorted({key.rsplit("_c", 1)[0] for key in store.files if key != "fields"})
        for case in cases:
            mod = int(case[1:].split("_e")[0])
            energy = float(np.mean(np.sum(points(mod).astype(float) ** 2, axis=1))) * 512 ** 2
            figures = [channel_figures(store[key]) for key in sorted(store.files)
                       if key.startswith(case + "_c")]
            x = np.concatenate([item["x"] for item in figures])
            ratio = np.concatenate([item["ratio"] for item in figures])
            levels, deviation = reference_levels(1 / ratio)
            rate = alarm_rate(limit, levels) * JOBS_PER_HOUR
            spans = np.concatenate([item["spans"] for item in figures])
            surges = [surge for item in figures for surge in item["surges"]]
            mean = x.mean()
            print(f"{os.path.basename(path)} {case}: {len(x)} jobs, MER "
                  f"{10 * np.log10(energy / mean):.2f} dB, {np.mean(ratio >= SURGE):.2%} of jobs "
                  f"in a surge, {len(surges)} surges, largest {ratio.max():.2f}; log deviation "
                  f"{deviation:.3f}, {rate:.1e} alarms per channel-hour")
            base = spans.mean(axis=0) / mean
            print("    share of the mean, whole spans: "
                  + ", ".join(f"{name} {value:.3f}" for name, value in zip(NAMES, base)))
            if surges:
                peak = np.array([parts for _, _, parts in surges]) / mean
                print("    share of the mean, surge peaks: "
                      + ", ".join(f"{name} {value:.3f}" for name, value in
                                  zip(NAMES, peak.mean(axis=0))))
            if args.surges:
                for job, top, parts in surges:
                    print(f"      job {job}: {top:.2f}, "
                          + ", ".join(f"{name} {value / mean:.3f}"
                                      for name, value in zip(NAMES, parts)))


if __name__ == "__main__":
    main()
