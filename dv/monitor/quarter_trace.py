#!/usr/bin/env python3
import argparse
import copy
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from drift_model_trace import NOMINAL_DBFS, recommended_words  # noqa: E402
from model import gen_case  # noqa: E402
from model.channel import Channel  # noqa: E402
from model.monitor import ST_TRACK  # noqa: E402

BEFORE = 16  # jobs kept ahead of a hit
AFTER = 112  # jobs run after a hit


class Tap:
    """Keeps the monitor's inputs and the context it reads, job by job: decision, error,
    state, lock bit and long-term average before the job, job count, PHASE_HIT, the burst
    reference before the job, the burst detector's own flag and the reference gear before the
    job."""

    def __init__(self, channel):
        self.rows = []
        monitor = channel.monitor
        step = monitor.step

        def traced(decision, err, state, cfg, hit_detect, **kwargs):
            before = (monitor.lock, monitor.long_term, monitor.jobs, monitor.burst_ref,
                      monitor.gear)
            result = step(decision, err, state, cfg, hit_detect, **kwargs)
            self.rows.append((decision[0], decision[1], err[0], err[1], state, int(before[0]),
                              before[1], before[2], int("PHASE_HIT" in result["events"]),
                              before[3], int(result["burst"]), before[4]))
            return result

        monitor.step = traced


def clone(channel):
    """A copy of the channel without the tap of its monitor."""
    traced = channel.monitor.__dict__.pop("step")
    other = copy.deepcopy(channel)
    channel.monitor.step = traced
    return other


def quarter(samples, sign):
    """Samples turned by +90 (sign 1) or -90 degrees, exactly on the integer grid."""
    top = 2 ** (gen_case.ADC_W - 1) - 1
    i, q = samples[:, 0], samples[:, 1]
    turned = np.stack([-q, i], axis=1) if sign > 0 else np.stack([q, -i], axis=1)
    return np.clip(turned, -top - 1, top)


def case_samples(mod, esn0, ch, args):
    """Quantized input of one quiet channel, drawn from the case's own seed."""
    rng = np.random.default_rng([args.seed, mod, int(esn0 * 10), ch])
    rs = args.rs * 1e6
    total = args.settle + args.hits * args.spacing + AFTER + 64
    signal, _, _ = gen_case.synthesize(rs, mod, total + 2 * gen_case.SPAN + 4,
                                       offset=rng.uniform(-args.offset, args.offset),
                                       phase=rng.uniform(0, 6.28), drift_ppm=args.drift,
                                       esn0=esn0, level_dbfs=NOMINAL_DBFS, delay=rng.random(),
                                       seed=int(rng.integers(1 << 30)))
    samples, _ = gen_case.quantize(signal[:int(total * gen_case.FS / rs)])
    return samples, rs


def run_case(item):
    mod, esn0, ch, args = item
    samples, rs = case_samples(mod, esn0, ch, args)
    per_symbol = gen_case.FS / rs
    channel = Channel(ch, recommended_words(mod, rs))
    tap = Tap(channel)
    hits = []
    used = 0
    for n in range(args.hits):
        at = int((args.settle + n * args.spacing) * per_symbol + rng.integers(int(per_symbol * 4)))
        channel.run(samples[used:at])
        used = at
        monitor = channel.monitor
        if not (monitor.lock and channel.trace[-1][1] == ST_TRACK):
            continue
        sign = 1 if n % 2 == 0 else -1
        first = len(tap.rows)
        end = at + int(AFTER * per_symbol)

        # The same stretch with and without the turn, from one state
        hit = clone(channel)
        hit_tap = Tap(hit)
        hit.run(quarter(samples[at:end], sign))
        plain = clone(channel)
        plain_tap = Tap(plain)
        plain.run(samples[at:end])
        count = min(len(hit_tap.rows), len(plain_tap.rows))
        rows = np.array(tap.rows[first - BEFORE:first] + hit_tap.rows[:count], dtype=np.int64)
        same = np.array(tap.rows[first - BEFORE:first] + plain_tap.rows[:count], dtype=np.int64)
        hits.append((sign, rows, same))
    channel.run(samples[used:])
    quiet = np.array(tap.rows, dtype=np.int64)
    return mod, esn0, ch, hits, quiet


def main():
    parser = argparse.ArgumentParser(
        description="Monitor inputs of tracking model channels around +-90 degree phase hits.")
    parser.add_argument("out", help="npz file")
    parser.add_argument("--modulations", default="0,1,3,5,7")
    parser.add_argument("--esn0", default="30,35,40")
    parser.add_argument("--cases", default="",
                        help="MOD:Es/N0 pairs, in place of every MOD at every Es/N0")
    parser.add_argument("--channels", type=int, default=4)
    parser.add_argument("--hits", type=int, default=24)
    parser.add_argument("--spacing", type=int, default=400, help="symbols between hits")
    parser.add_argument("--settle", type=int, default=14000, help="symbols before the first hit")
    parser.add_argument("--rs", type=float, default=5.0, help="Msym/s")
    parser.add_argument("--offset", type=float, default=50e3, help="largest carrier offset, Hz")
    parser.add_argument("--drift", type=float, default=20.0, help="ppm")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.cases:
        pairs = [(int(item.split(":")[0]), float(item.split(":")[1]))
                 for item in args.cases.split(",")]
    else:
        pairs = [(mod, esn0) for mod in map(int, args.modulations.split(","))
                 for esn0 in map(float, args.esn0.split(","))]
    items = [(mod, esn0, ch, args) for mod, esn0 in pairs for ch in range(args.channels)]
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    store = {}
    with Pool(args.jobs) as pool:
        for mod, esn0, ch, hits, quiet in pool.imap_unordered(run_case, items):
            key = f"m{mod}_e{esn0:g}_c{ch}"
            store[key + "_quiet"] = quiet
            for n, (sign, rows, same) in enumerate(hits):
                store[f"{key}_h{n}_s{sign:+d}"] = rows
                store[f"{key}_h{n}_plain"] = same
            tracking = int(np.sum((quiet[:, 4] == ST_TRACK) & (quiet[:, 5] == 1)))
            print(f"MOD {mod} {esn0:g} dB channel {ch}: {len(hits)} hits, {tracking} locked "
                  f"TRACK jobs, {int(quiet[:, 8].sum())} phase hits without a turn", flush=True)
    np.savez_compressed(args.out, **store)


if __name__ == "__main__":
    main()
