#!/usr/bin/env python3
"""Cross constellations behind an echo, with a second window on the lag-3T/2 estimate.

Runs the model channel as it stands on the cross channels of
cross_alias_study.py, except that on a cross constellation the window of the
second attempt is centred on R3_FREQ of the last SETTLE job, in place of the
first search offset. With --float the centre is the angle of R3 resolved by
the angle of R1 in floating point from the model's averages instead, with R3
negated because the raised-cosine autocorrelation is negative at 3T/2, and
with candidates 2 Rs/3 apart about the unfolded angle of R1. Prints one line
per case.
"""
import argparse
import math
import os
import sys
from functools import partial
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cross_alias_study as study  # noqa: E402
from model.carrier import CROSS_MODS  # noqa: E402
from model.channel import Channel  # noqa: E402
from model.recovery import ST_ACQ, ST_SETTLE, Recovery  # noqa: E402


def r3_estimate(estimator):
    """The lag-3T/2 angle resolved by the angle of R1, in carrier units."""
    lag1 = math.atan2(estimator.r1[1], estimator.r1[0]) / math.pi
    lag3 = math.atan2(-estimator.r3[1], -estimator.r3[0]) / (3 * math.pi)
    candidates = [lag3 + 2 * k / 3 for k in (-1, 0, 1)]
    best = min(candidates, key=lambda c: abs((c - lag1 + 1) % 2 - 1))
    return int(round(best * 2**32)) & 0xFFFFFFFF


class R3Recovery(Recovery):
    def __init__(self, loop, mod, floating):
        self.loop, self.cross, self.floating = loop, mod in CROSS_MODS, floating
        self.r3_centre = 0
        super().__init__()

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        before, position = self.state, self.position
        out = super().decide(pair, inputs, cfg, eq_phase, mod)
        if self.cross and before == ST_SETTLE:
            self.r3_centre = (r3_estimate(self.loop.estimator) if self.floating
                              else self.loop.r3_freq & 0xFFFFFFFF)
        if self.cross and self.load and self.state == ST_ACQ and (position, self.position) == (0, 1):
            self.centre = self.r3_centre
        return out


class R3Channel(Channel):
    def __init__(self, ch, words, floating):
        super().__init__(ch, words)
        self.recovery = R3Recovery(self.carrier, self.settings["mod"], floating)
        self.log = []

    def job(self, mid, ontime):
        super().job(mid, ontime)
        self.log.append((self.trace[-1][1], self.trace[-1][2],
                         study.signed32(self.status["loop_freq"]),
                         study.signed32(self.status["coarse_freq"]), self.recovery.qualified))


def run_case(text, floating=False, rs=7.0e6, symbols=50000, esn0=40.0, seed=1):
    _, mod, offset, echo = study.parse_case(text)
    rng = np.random.default_rng(seed + 7919)
    signal, _, _ = study.gen_case.synthesize(
        rs, mod, symbols + 2 * study.gen_case.SPAN + 4, offset=offset,
        phase=rng.uniform(0, 2 * np.pi), delay=rng.uniform(0, 1), esn0=esn0, seed=seed,
        echo=echo, level_dbfs=study.LEVEL_DBFS)
    samples, _ = study.gen_case.quantize(signal)
    channel = R3Channel(0, study.channel_words(mod, rs), floating)
    channel.run(samples)
    return text, mod, rs, offset, channel.log


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", help="name=modulation:offset kHz:gain:delay:degrees")
    parser.add_argument("--float", dest="floating", action="store_true",
                        help="the floating-point angle of R3 in place of R3_FREQ")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    qualified = 0
    with Pool(args.jobs) as pool:
        for text, mod, rs, offset, log in pool.imap(partial(run_case, floating=args.floating),
                                                    args.cases or study.CROSS):
            good, _ = study.summary(text, mod, rs, offset, log)
            qualified += good
    print(f"{qualified} of {len(args.cases or study.CROSS)} qualified a true lock")


if __name__ == "__main__":
    main()
