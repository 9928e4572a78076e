#!/usr/bin/env python3
"""Acquisition over the input range on the channel model, at the recommended settings.

Each run starts one channel from reset at a fixed input level and reports the
fault events, the first TRACK record, the re-acquisitions, the largest timing integrator as a
share of its limit and the MER at the end. With --check it fails on any RUNAWAY or DIVERGENCE
and on a channel that does not reach TRACK.
"""
import argparse
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import gen_case  # noqa: E402
from model.channel import FREQ_LIMIT_RESET, GLOBAL_RESET, Channel  # noqa: E402
from model.constellation import mod_code  # noqa: E402
from model.recovery import EVENT_BIT, ST_TRACK  # noqa: E402
from model.samplepath import timing_fields  # noqa: E402

FULL_SCALE = 2048  # 12-bit input
FAULTS = ("RUNAWAY", "DIVERGENCE")


def recommended_words(mod, rs):
    """Channel words at the recommended settings, LOS.POWER for 400 LSB rms."""
    plan, inc = gen_case.rate_words(rs)
    bits = [2, 4, 5, 6, 7, 8, 9, 10][mod]
    mer_lock = 25.0 - 3.0 * (8 - bits)
    return {"cfg": 1 | (mod << 1) | (plan << 4), "nco_inc": inc, "tau": 0, "ring_w": 0,
            "mer_thr": (round((mer_lock - 3) * 256) << 16) | round(mer_lock * 256),
            "dwell": (4096 << 16) | 1024, "timeout": (3 << 28) | (2 << 24) | 40000,
            "freq_step": 1 << 26, "freq_window": 1 << 27, "freq_limit": FREQ_LIMIT_RESET,
            "scurve_phase": 0, "los": (16 << 16) | 1, "occ": 16}


def run(case):
    name, level, esn0, seed, symbols, offset_range, rs = case
    mod = mod_code(name)
    rng = np.random.default_rng(seed)
    offset = rng.uniform(-offset_range, offset_range)
    signal, _, _ = gen_case.synthesize(rs, mod, symbols + 2 * gen_case.SPAN + 4, offset=offset,
                                       phase=rng.uniform(0, 2 * math.pi), esn0=esn0,
                                       level_dbfs=20 * math.log10(level / FULL_SCALE),
                                       delay=rng.random(), seed=seed)
    samples, clipped = gen_case.quantize(signal)
    channel = Channel(0, recommended_words(mod, rs))
    timing = channel.samplepath.timing
    limit = timing_fields(GLOBAL_RESET["timing_loop"])[2] << 8
    peak = 0
    first = {}
    for index, (x_i, x_q) in enumerate(samples):
        channel.push(x_i, x_q)
        peak = max(peak, abs(timing.integrator))
        for fault in FAULTS:
            if fault not in first and channel.sticky >> EVENT_BIT[fault] & 1:
                first[fault] = index
    states = [entry[1] for entry in channel.trace]
    track = next((number for number, state in enumerate(states) if state == ST_TRACK), None)
    relocks = channel.status["relocks"]
    return {"mod": name, "level": level, "seed": seed, "offset": offset, "clipped": clipped,
            "faults": first, "track": track, "relocks": relocks & 0xFFFF,
            "restarts": relocks >> 16, "peak": peak / limit,
            "valid": sum(record["valid"] for record in channel.records),
            "mer": channel.status["mer"] / 256}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--mods", default="qpsk,qam16,qam64,qam256")
    parser.add_argument("--levels", default="100,400,1000", help="input LSB rms per sample")
    parser.add_argument("--seeds", default="1,2,3,4")
    parser.add_argument("--esn0", type=float, default=35.0)
    parser.add_argument("--offset", type=float, default=20e3, help="largest carrier offset, Hz")
    parser.add_argument("--symbols", type=int, default=12000)
    parser.add_argument("--rs", type=float, default=7.0, help="Msym/s")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--check", action="store_true")
    args = parser.parse_args()

    cases = [(name, float(level), args.esn0, int(seed), args.symbols, args.offset, args.rs * 1e6)
             for name in args.mods.split(",") for level in args.levels.split(",")
             for seed in args.seeds.split(",")]
    errors = 0
    print("mod | level | seed | offset Hz | clipped | faults (sample) | TRACK record | relocks "
          "| restarts | integrator peak | valid | MER dB")
    with Pool(args.jobs) as pool:
        for result in pool.imap(run, cases):
            faults = ", ".join(f"{name} {index}" for name, index in result["faults"].items())
            print(f"{result['mod']} | {result['level']:.0f} | {result['seed']} | "
                  f"{result['offset']:.0f} | {result['clipped']} | {faults or 'none'} | "
                  f"{result['track']} | {result['relocks']} | {result['restarts']} | "
                  f"{100 * result['peak']:.1f}% | {result['valid']} | {result['mer']:.2f}",
                  flush=True)
            if result["faults"] or result["track"] is None:
                errors += 1
    if args.check:
        print(f"{errors} of {len(cases)} runs with a fault event or no TRACK")
        print("FAIL" if errors else "PASS")
        sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
