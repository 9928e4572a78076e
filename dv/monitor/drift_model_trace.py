#!/usr/bin/env python3
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import gen_case  # noqa: E402
from model.channel import FREQ_LIMIT_RESET, Channel, hold_back, pack_record  # noqa: E402

NOMINAL_DBFS = 20 * np.log10(400.0 / 2048)  # the top-level benches' source level


def carrier_units(hz, rs):
    return round(2 ** 32 * hz / rs) & 0xFFFFFFFF


def decibels(db):
    return round(db * 256) & 0xFFFF


def recommended_words(mod, rs):
    """Configuration words at the recommended settings (doc/interface.rst)."""
    plan, inc = gen_case.rate_words(rs)
    bits = [2, 4, 5, 6, 7, 8, 9, 10][mod]
    mer_lock = 25.0 - 3.0 * (8 - bits)
    return {
        "cfg": 1 | (mod << 1) | (plan << 4),
        "nco_inc": inc,
        "tau": 0,
        "ring_w": 0,
        "mer_thr": (decibels(mer_lock - 3.0) << 16) | decibels(mer_lock),
        "dwell": (4096 << 16) | 1024,
        "timeout": (3 << 28) | (2 << 24) | 40000,
        "freq_step": carrier_units(rs / 64, rs),
        "freq_window": carrier_units(rs / 32, rs),
        "freq_limit": FREQ_LIMIT_RESET,
        "scurve_phase": 0,
        "los": (16 << 16) | 1,
        "occ": 16,
    }


def run_channel(item):
    ch, args = item
    rng = np.random.default_rng(args.seed * 100 + ch)
    rs = args.rs * 1e6
    samples_needed = int(args.symbols * gen_case.FS / rs)
    symbols = args.symbols + 2 * gen_case.SPAN + 4
    offset = rng.uniform(-args.offset, args.offset)
    signal, _, _ = gen_case.synthesize(rs, args.mod, symbols, offset=offset,
                                       phase=rng.uniform(0, 6.28), drift_ppm=args.drift,
                                       esn0=args.esn0, level_dbfs=NOMINAL_DBFS,
                                       delay=rng.random(), seed=args.seed * 1000 + ch)
    samples, _ = gen_case.quantize(signal[:samples_needed])
    channel = Channel(ch, recommended_words(args.mod, rs))
    channel.run(samples)
    records = hold_back(channel.records)
    path = f"{args.prefix}_ch{ch:02d}_records.txt"
    with open(path, "w") as handle:
        handle.write(f"# model esn0 {args.esn0} offset {offset:.1f} rs {rs:.0f} mod {args.mod}\n")
        for number, record in enumerate(records):
            handle.write(f"{number} {pack_record(record):024x}\n")
    valid = sum(record["valid"] for record in records)
    return ch, len(records), valid


def main():
    parser = argparse.ArgumentParser(
        description="Record logs of tracking channels from the channel model.")
    parser.add_argument("prefix")
    parser.add_argument("--channels", type=int, default=4)
    parser.add_argument("--first", type=int, default=0, help="number of the first channel")
    parser.add_argument("--symbols", type=int, default=30000)
    parser.add_argument("--rs", type=float, default=5.0, help="Msym/s")
    parser.add_argument("--mod", type=int, default=5, help="MOD code")
    parser.add_argument("--esn0", type=float, default=30.0)
    parser.add_argument("--offset", type=float, default=50e3, help="largest carrier offset, Hz")
    parser.add_argument("--drift", type=float, default=20.0, help="ppm")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    os.makedirs(os.path.dirname(os.path.abspath(args.prefix)), exist_ok=True)
    items = [(ch, args) for ch in range(args.first, args.first + args.channels)]
    with Pool(args.jobs) as pool:
        for ch, count, valid in pool.imap_unordered(run_channel, items):
            print(f"channel {ch}: {count} records, {valid} valid", flush=True)


if __name__ == "__main__":
    main()
