#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))),
                                "monitor"))

from drift_model_trace import NOMINAL_DBFS, recommended_words  # noqa: E402
from model import gen_case  # noqa: E402
from model.channel import Channel  # noqa: E402

NAMES = ("INIT", "SETTLE", "ACQ", "NARROW", "TRACK", "HOLD", "RESTART", "INIT")
SEARCH = 64  # record delays tried either side of 0


def main():
    parser = argparse.ArgumentParser(
        description="A carrier phase step on a tracking channel in the channel model: states, "
                    "and the decisions against the sent symbols block by block.")
    parser.add_argument("--seed", type=int, default=4)
    parser.add_argument("--degrees", type=float, default=80.0)
    parser.add_argument("--step", type=int, default=14000, help="symbol of the phase step")
    parser.add_argument("--symbols", type=int, default=23000)
    parser.add_argument("--block", type=int, default=500, help="records per block")
    parser.add_argument("--rs", type=float, default=7.0, help="Msym/s")
    parser.add_argument("--mod", type=int, default=7, help="MOD code")
    parser.add_argument("--esn0", type=float, default=40.0)
    parser.add_argument("--offset", type=float, default=10e3, help="Hz")
    args = parser.parse_args()

    rs = args.rs * 1e6
    seed = args.seed
    signal, symbols, _ = gen_case.synthesize(rs, args.mod, args.symbols + 2 * gen_case.SPAN + 4,
                                             offset=args.offset, phase=0.7 * seed, drift_ppm=20,
                                             esn0=args.esn0, level_dbfs=NOMINAL_DBFS,
                                             delay=(seed * 0.37) % 1, seed=seed)
    signal[int(args.step * gen_case.FS / rs):] *= np.exp(1j * np.radians(args.degrees))
    samples, _ = gen_case.quantize(signal[:int(args.symbols * gen_case.FS / rs)])
    channel = Channel(0, recommended_words(args.mod, rs))
    channel.run(samples)

    # State path
    before = None
    for job, (_, state, events) in enumerate(channel.trace):
        if state != before or events:
            print(f"job {job}: {NAMES[state]} {' '.join(events)}")
        before = state

    # Each block against the sent symbols at its own best delay and quarter turn
    records = channel.records
    sent = symbols[:, 0] + 1j * symbols[:, 1]
    level = 512
    for first in range(0, len(records) - args.block, args.block):
        jobs = np.arange(first + SEARCH, first + args.block)
        seen = np.array([complex(records[n]["eq_i"], records[n]["eq_q"]) for n in jobs]) / level
        decided = np.array([complex(records[n]["dec_i"], records[n]["dec_q"]) for n in jobs])
        match, delay, turn = max(
            (np.mean(decided * 1j ** turn == sent[jobs - delay]), delay, turn)
            for delay in range(-SEARCH, SEARCH) for turn in range(4)
            if jobs[-1] - delay < len(sent))
        truth = sent[jobs - delay] * 1j ** -turn
        angle = np.degrees(np.angle(seen / truth))
        energy = np.mean(np.abs(truth) ** 2)
        mer_sent = 10 * np.log10(energy / np.mean(np.abs(seen - truth) ** 2))
        mer_decided = 10 * np.log10(energy / np.mean(np.abs(seen - decided) ** 2))
        state = NAMES[channel.trace[first][0]]
        print(f"records {first} to {first + args.block - 1} ({state}): {match:.3f} of the "
              f"decisions right, mean angle {angle.mean():+.2f} degrees, MER {mer_sent:.1f} dB "
              f"against the sent symbols and {mer_decided:.1f} dB against the decisions")


if __name__ == "__main__":
    main()
