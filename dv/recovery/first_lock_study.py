#!/usr/bin/env python3
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))),
                                "monitor"))

from drift_model_trace import NOMINAL_DBFS, recommended_words  # noqa: E402
from model import gen_case  # noqa: E402
from model.channel import Channel, hold_back  # noqa: E402
from model.monitor import ST_TRACK  # noqa: E402

SEARCH = 64  # record delays tried either side of 0
ALIGN = 500  # last valid records that fix the delay and rotation


def run(item):
    seed, args = item
    rs = args.rs * 1e6
    offset = args.offset if seed % 2 else -args.offset
    signal, symbols, _ = gen_case.synthesize(rs, args.mod, args.symbols + 2 * gen_case.SPAN + 4,
                                             offset=offset, phase=0.7 * seed, drift_ppm=20,
                                             esn0=args.esn0, level_dbfs=NOMINAL_DBFS,
                                             delay=(seed * 0.37) % 1, seed=seed)
    samples, _ = gen_case.quantize(signal[:int(args.symbols * gen_case.FS / rs)])
    channel = Channel(0, recommended_words(args.mod, rs))
    mer = []
    step = channel.monitor.step

    def traced(decision, err, state, cfg, hit_detect, **kwargs):
        result = step(decision, err, state, cfg, hit_detect, **kwargs)
        mer.append(result["mer"] / 256)
        return result

    channel.monitor.step = traced
    channel.run(samples)
    records = hold_back(channel.records)
    decisions = np.array([r["dec_i"] + 1j * r["dec_q"] for r in records])
    valid = np.nonzero([r["valid"] for r in records])[0]
    if len(valid) < ALIGN:
        return seed, None
    sent = symbols[:, 0] + 1j * symbols[:, 1]
    tail = valid[-ALIGN:]
    best = max((np.mean(decisions[tail] * 1j ** turn == sent[tail - delay]), delay, turn)
               for delay in range(-SEARCH, SEARCH) for turn in range(4)
               if 0 <= tail[0] - delay and tail[-1] - delay < len(sent))
    _, delay, turn = best
    entry = next(n for n, (state, _, _) in enumerate(channel.trace) if state == ST_TRACK)
    wrong = [int(n - entry) for n in valid if decisions[n] * 1j ** turn != sent[n - delay]]
    marks = {f"+{k}": round(mer[entry + k], 1) for k in range(0, args.symbols, 2000)
             if entry + k < len(mer)}
    return seed, dict(entry=entry, first=int(valid[0] - entry), valid=len(valid), wrong=wrong,
                      mer=marks)


def main():
    parser = argparse.ArgumentParser(
        description="Wrong valid decisions of a channel's first lock in the channel model.")
    parser.add_argument("--seeds", default="1,3,4,8")
    parser.add_argument("--symbols", type=int, default=26000)
    parser.add_argument("--rs", type=float, default=7.0, help="Msym/s")
    parser.add_argument("--mod", type=int, default=7, help="MOD code")
    parser.add_argument("--esn0", type=float, default=40.0)
    parser.add_argument("--offset", type=float, default=10e3, help="Hz, negative on even seeds")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    items = [(int(seed), args) for seed in args.seeds.split(",")]
    with Pool(args.jobs) as pool:
        for seed, result in pool.imap(run, items):
            if result is None:
                print(f"seed {seed}: no lock")
                continue
            print(f"seed {seed}: TRACK from job {result['entry']}, first valid record "
                  f"{result['first']} TRACK jobs later, {result['valid']} valid, "
                  f"{len(result['wrong'])} wrong at TRACK jobs {result['wrong']}")
            print(f"    MER by TRACK job {result['mer']}")


if __name__ == "__main__":
    main()
