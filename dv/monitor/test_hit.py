#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from scipy import stats

from hit_design import ES_N0_DB, LONG_SHIFT, OUTER, VETO, WINDOW, quad_terms, slicer_stream
from monitor_ref import BURST_SHIFT, Config, HitDetect
from monitor_run import Job, compare, schedule, simulate

ST_ACQ, ST_NARROW, ST_TRACK = 2, 3, 4
EVT_PHASE_HIT = 3
LATENCY_LIMIT = 59  # the hold-back of 64 records less the 4 records of the FFE lead
SETTLE = 400  # NARROW symbols before each TRACK, the MER average settles
DWELL = 64


def sigma_levels():
    es = 2 * np.mean(np.arange(-OUTER, OUTER + 1, 2) ** 2)
    return np.sqrt(es / 10 ** (ES_N0_DB / 10) / 2)


def channel_stream(ch, hits, rng, cfg, hit, with_hits=True, track_length=None):
    """NARROW, TRACK until qualified and for a while, then a 45 degree hit, then ACQ, repeated."""
    sigma = sigma_levels()
    jobs = []
    marks = []  # (index of the first hit symbol, index of the last symbol before ACQ)
    for cycle_index in range(hits):
        quiet = track_length if track_length else DWELL + int(rng.integers(50, 400))
        segments = [(ST_NARROW, SETTLE, 0.0), (ST_TRACK, quiet, 0.0)]
        if with_hits:
            segments += [(ST_TRACK, 64, 45.0), (ST_ACQ, 30, 0.0)]
        for state, length, rotation in segments:
            if rotation:
                marks.append((len(jobs), len(jobs) + length - 1))
            dec_i, dec_q, err_i, err_q = slicer_stream(rng, length, rotation, sigma)
            for k in range(length):
                jobs.append(Job(ch=ch, state=state, cfg=cfg, hit=hit, dec_i=int(dec_i[k]),
                                dec_q=int(dec_q[k]), err_i=int(err_i[k]), err_q=int(err_q[k])))
    jobs[0].reinit = 1
    return jobs, marks


def detections(jobs_of_channel, results_of_channel):
    return np.flatnonzero((results_of_channel[:, 6] >> EVT_PHASE_HIT) & 1)


def run_hits(args, rng):
    cfg = Config(modulation=5, mer_lock=20 * 256, mer_loss=10 * 256, dwell=DWELL,
                 occ_radius=10, occ_thresh=0)
    hit = HitDetect(ratio=args.ratio, outer_thresh=32, outer_needed=2)
    streams, marks = {}, {}
    for ch in range(32):
        streams[ch], marks[ch] = channel_stream(ch, args.hits, rng, cfg, hit)
    jobs = schedule(streams, rng, idle=0.0)
    got, injections = simulate(f"hit_{args.seed}", jobs, seed=args.seed)
    failures, _ = compare(jobs, got, injections)
    if failures:
        return failures

    latencies, missed, false_alarms, quiet_windows = [], 0, 0, 0
    for ch in range(32):
        mine = got[got[:, 1] == ch]
        flagged = detections(streams[ch], mine)
        hit_starts = [start for start, _ in marks[ch]]
        for start, end in marks[ch]:
            after = flagged[(flagged >= start) & (flagged <= end)]
            if len(after) == 0 or after[0] - start > LATENCY_LIMIT:
                missed += 1
            if len(after):
                latencies.append(int(after[0] - start))
        # any flag outside a hit is a false alarm
        inside = np.zeros(len(mine), dtype=bool)
        for start, end in marks[ch]:
            inside[start:end + 1] = True
        false_alarms += int(np.sum(~inside[flagged]))
        tracking = np.array([job.state == ST_TRACK for job in streams[ch]]) & ~inside
        quiet_windows += int(tracking.sum()) * 2 // WINDOW
    latencies = np.array(latencies)
    total = sum(len(m) for m in marks.values())
    print(f"{total} hits of 45 degrees at {ES_N0_DB} dB, {missed} missed or later than "
          f"{LATENCY_LIMIT + 1} symbols")
    print(f"latency in symbols: mean {latencies.mean():.1f}, median {np.median(latencies):.0f}, "
          f"largest {latencies.max()}")
    print(f"{false_alarms} false alarms in about {quiet_windows} tracking windows")
    return missed + false_alarms


def run_false_alarms(args, rng):
    """Quiet tracking at a lowered ratio, where false alarms are common enough to count."""
    ratio = args.low_ratio
    cfg = Config(modulation=5, mer_lock=20 * 256, mer_loss=10 * 256, dwell=DWELL,
                 occ_radius=10, occ_thresh=0)
    hit = HitDetect(ratio=ratio, outer_thresh=0, outer_needed=0)
    streams = {}
    for ch in range(32):
        streams[ch], _ = channel_stream(ch, 1, rng, cfg, hit, with_hits=False,
                                        track_length=args.quiet)
    jobs = schedule(streams, rng, idle=0.0)
    got, injections = simulate(f"false_{args.seed}", jobs, seed=args.seed)
    failures, _ = compare(jobs, got, injections)
    if failures:
        return failures

    # Windows that end after qualification and after the long average has had 2^LONG_SHIFT
    # symbols of tracking to leave its start value.
    # A window counts only when its fourth-power sum, worked out from the stimulus, lets a
    # hit through.
    count, windows, open_windows, burst_jobs = 0, 0, 0, 0
    for ch in range(32):
        mine = got[got[:, 1] == ch]
        first = SETTLE + 2 ** LONG_SHIFT
        flagged = detections(streams[ch], mine)
        count += int(np.sum(flagged >= first))
        stream = streams[ch]
        burst_jobs += sum(job.state == ST_TRACK for job in stream[first:])
        terms = quad_terms(*(np.array([getattr(job, name) for job in stream], dtype=np.int64)
                             for name in ("dec_i", "dec_q", "err_i", "err_q")))
        sums = np.convolve(terms, np.ones(WINDOW, dtype=np.int64))[:len(stream)]
        ends = np.arange(WINDOW - 1, len(mine), WINDOW // 2)
        ends = ends[ends >= first]
        windows += len(ends)
        open_windows += int(np.sum(sums[ends] > VETO))
    # Slicer errors at 30 dB are close to Gaussian, the long average sits 1.8% low from the
    # clip and wanders by about 1/sqrt(2^13).
    spread = 1 / np.sqrt(2 ** (LONG_SHIFT + 1))
    grid = np.linspace(-5, 5, 201)
    weight = stats.norm.pdf(grid)
    weight /= weight.sum()
    scale = (1 - np.exp(-4)) * (1 + spread * grid)
    per_window = float(np.sum(weight * stats.gamma.sf(WINDOW * ratio / 16 * scale, WINDOW)))
    # The burst detector adds its own alarms, three jobs above 12 times the ratio against a
    # reference with a time constant of 2^BURST_SHIFT jobs.
    burst_scale = (1 - np.exp(-4)) * (1 + grid / np.sqrt(2 ** (BURST_SHIFT + 1)))
    per_job = float(np.sum(weight * stats.gamma.sf(12 * ratio / 16 * burst_scale, 3)))
    expected = per_window * open_windows + per_job * burst_jobs
    low, high = stats.poisson.ppf([1e-4, 1 - 1e-4], expected)
    print(f"ratio {ratio / 16}: {count} false alarms in {windows} windows, {open_windows} of "
          f"them open to a hit, predicted {expected:.1f} with {per_job * burst_jobs:.1f} from the "
          f"burst detector (accepted {low:.0f} to {high:.0f})")
    return 0 if low <= count <= high else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--hits", type=int, default=32, help="hits per channel")
    parser.add_argument("--ratio", type=int, default=52)
    parser.add_argument("--low-ratio", type=int, default=26)
    parser.add_argument("--quiet", type=int, default=24000, help="tracking symbols per channel")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    failures = run_hits(args, rng)
    failures += run_false_alarms(args, rng)
    print("PASS" if failures == 0 else f"FAIL: {failures} errors")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
