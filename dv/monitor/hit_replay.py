#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.channel import WORDS, Channel, hold_back, unpack_record  # noqa: E402
from model.monitor import (BURST_LIMIT_SHIFT, BURST_SHIFT, GEAR_FULL_LIMIT,  # noqa: E402
                           PAIR_SHIFT, SINGLE_SHIFT, X_MAX)

FIELDS = ("eq_i", "eq_q", "dec_i", "dec_q", "err_i", "err_q", "valid", "carrier_lock", "eq_dd",
          "gap", "cycle_slip", "quad_jump")
ALIGN_RECORDS = 600  # records compared when the first sample of the channel is searched
LONG_SCALE = 4096  # A is 4096 times the mean error power


def read_logs(prefix, ch):
    """Configuration words, records as they left, and the samples sent to the channel."""
    words = None
    records = []
    with open(f"{prefix}_ch{ch:02d}_records.txt") as handle:
        for line in handle:
            if line.startswith("#"):
                if words is None:
                    values = line.split("words")[1].split()
                    words = dict(zip(WORDS, (int(value, 16) for value in values)))
                continue
            records.append(unpack_record(int(line.split()[1], 16)))
    samples = []
    with open(f"{prefix}_ch{ch:02d}_samples.txt") as handle:
        for line in handle:
            if not line.startswith("#"):
                parts = line.split()
                samples.append((int(parts[2]), int(parts[3])))
    return words, records, samples


def first_sample(words, records, samples, ch, search):
    """Samples that arrived before the channel was applied are dropped by the design, so the
    model starts at the first sample whose records match the log."""
    for skip in range(search):
        channel = Channel(ch, words)
        channel.run(samples[skip:skip + 2 * ALIGN_RECORDS])
        count = min(len(channel.records), len(records), ALIGN_RECORDS)
        if count == ALIGN_RECORDS and all(channel.records[n][name] == records[n][name]
                                          for n in range(count) for name in ("eq_i", "eq_q")):
            return skip
    return None


def replay(words, samples, ch):
    """Records of the model and the monitor's context before every job, with its flags."""
    channel = Channel(ch, words)
    monitor = channel.monitor
    step = monitor.step
    jobs = []

    def traced(decision, err, state, cfg, hit_detect, **kwargs):
        before = {"lock": monitor.lock, "long": monitor.long_term, "ref": monitor.burst_ref,
                  "gear": monitor.gear, "x1": monitor.recent[0], "x2": monitor.recent[1]}
        result = step(decision, err, state, cfg, hit_detect, **kwargs)
        before.update(state=state, ratio=hit_detect & 0xFF, x=min(err[0] ** 2 + err[1] ** 2, X_MAX),
                      hit="PHASE_HIT" in result["events"], burst=result["burst"],
                      single=result["single"])
        jobs.append(before)
        return result

    monitor.step = traced
    channel.run(samples)
    return channel.records, jobs


def figures(job):
    """Burst sum, the three limits and the two ratios of a job, in LSB^2 and mean powers. The
    burst limit drops its second term below gear GEAR_FULL_LIMIT."""
    total = job["x"] + job["x1"] + job["x2"]
    product = job["ratio"] * job["ref"]
    burst_limit = product >> (BURST_LIMIT_SHIFT - 1)
    if job["gear"] >= GEAR_FULL_LIMIT:
        burst_limit += product >> BURST_LIMIT_SHIFT
    ref_mean = max(job["ref"] / 2 ** BURST_SHIFT, 1.0)
    long_mean = max(job["long"] / LONG_SCALE, 1.0)
    return {"total": total, "burst_limit": burst_limit, "single_limit": job["long"] >> SINGLE_SHIFT,
            "pair_limit": job["long"] >> PAIR_SHIFT, "ref_mean": ref_mean, "long_mean": long_mean,
            "burst_ratio": total / ref_mean, "single_ratio": job["x"] / long_mean}


def main():
    parser = argparse.ArgumentParser(
        description="Replay one channel of a top-level record log through the channel model and "
        "print the monitor's burst detector and single-symbol test job by job.")
    parser.add_argument("prefix", help="log prefix given to the bench as +log=")
    parser.add_argument("--channel", type=int, default=0)
    parser.add_argument("--first", type=int, required=True, help="first job printed")
    parser.add_argument("--last", type=int, required=True, help="last job printed")
    parser.add_argument("--search", type=int, default=400,
                        help="samples searched for the channel's first one")
    args = parser.parse_args()

    words, logged, samples = read_logs(args.prefix, args.channel)
    skip = first_sample(words, logged, samples, args.channel, args.search)
    if skip is None:
        sys.exit(f"FAIL: no start within {args.search} samples matches the logged records")
    records, jobs = replay(words, samples[skip:], args.channel)

    # The model's records against the log, VALID after the hold-back
    count = min(len(records), len(logged))
    left = hold_back(records[:count], removed=False)
    differ = [n for n in range(count) if any(left[n][name] != logged[n][name] for name in FIELDS)]
    print(f"channel {args.channel}: model started at sample {skip}, {count} records compared, "
          f"{len(differ)} differ")
    if differ:
        sys.exit(f"FAIL: the model differs from the log from record {differ[0]} on")

    # Job n makes record n
    print("  job state lock gear        x       x1       x2        U    R/256  burst_limit"
          "  U/(R/256)   A/4096  single_limit  pair_limit  x/(A/4096)  burst single PHASE_HIT")
    span = range(args.first, min(args.last + 1, len(jobs)))
    for n in span:
        job = jobs[n]
        value = figures(job)
        print(f"{n:5d} {job['state']:5d} {int(job['lock']):4d} {job['gear']:4d} {job['x']:8d} "
              f"{job['x1']:8d} {job['x2']:8d} {value['total']:8d} {value['ref_mean']:8.0f} "
              f"{value['burst_limit']:12d} {value['burst_ratio']:10.1f} {value['long_mean']:8.0f} "
              f"{value['single_limit']:13d} {value['pair_limit']:11d} "
              f"{value['single_ratio']:11.1f} {int(job['burst']):6d} {int(job['single']):6d} "
              f"{int(job['hit']):9d}")
    if len(span):
        # The largest burst ratio of each limit that applied, 8 q / 16 below the full gear
        for full in (False, True):
            geared = [n for n in span if (jobs[n]["gear"] >= GEAR_FULL_LIMIT) == full]
            if geared:
                burst = max(figures(jobs[n])["burst_ratio"] for n in geared)
                burst_limit = (12 if full else 8) * jobs[geared[0]]["ratio"] / 16
                print(f"largest U/(R/256) {burst:.1f} against {burst_limit:g} over "
                      f"{len(geared)} jobs " + ("from" if full else "below")
                      + f" gear {GEAR_FULL_LIMIT}")
        single = max(figures(jobs[n])["single_ratio"] for n in span)
        single_limit = LONG_SCALE >> SINGLE_SHIFT
        print(f"largest x/(A/4096) {single:.1f} against {single_limit}, "
              f"{sum(jobs[n]['hit'] for n in span)} PHASE_HIT")


if __name__ == "__main__":
    main()
