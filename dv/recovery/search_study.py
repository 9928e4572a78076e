#!/usr/bin/env python3
"""Search rules of the cross constellations in the channel model.

Runs the model channel from reset at the recommended settings on the cases
given, by default the sixteen channels of toprec_echo_start_phases_32_128_40db,
for every seed of --seeds. --doubling keeps the doubling search offsets on
the cross constellations, and --no-narrow lets an attempt go on in NARROW
after a lock window that fails. Prints the window centres and one line per
run, and the count of true locks.
"""
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)
sys.path.insert(0, os.path.join(DV, "carrier"))

import cross_alias_study as study  # noqa: E402
from model.channel import Channel  # noqa: E402
from model.recovery import ST_NARROW, TIMER_MAX, Recovery  # noqa: E402

RS = 7.0e6


class StudyRecovery(Recovery):
    def __init__(self, doubling, narrow):
        self.doubling, self.narrow = doubling, narrow
        super().__init__()

    def failed(self, pair, cfg, events, alias=False, direct=False):
        magnitude, negative, position = self.magnitude, self.negative, self.position
        out = super().failed(pair, cfg, events, alias, direct)
        if self.doubling and magnitude and negative and self.position == position + 1:
            self.magnitude = min(2 * magnitude, TIMER_MAX)
        return out

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        if not self.narrow and self.state == ST_NARROW:
            inputs = dict(inputs, lock_fail=False)
        return super().decide(pair, inputs, cfg, eq_phase, mod)


class StudyChannel(Channel):
    def __init__(self, words, doubling, narrow):
        super().__init__(0, words)
        self.recovery = StudyRecovery(doubling, narrow)
        self.log = []
        self.centres = []  # job, centre and search position of every centre load

    def job(self, mid, ontime):
        super().job(mid, ontime)
        if self.recovery.load:
            self.centres.append((len(self.log), self.recovery.centre, self.recovery.position))
        self.log.append((self.trace[-1][1], self.trace[-1][2],
                         study.signed32(self.status["loop_freq"]),
                         study.signed32(self.status["coarse_freq"]), self.recovery.qualified))


def run_case(case):
    text, seed, args = case
    _, mod, offset, echo = study.parse_case(text)
    rng = np.random.default_rng(seed + 7919)
    signal, _, _ = study.gen_case.synthesize(
        RS, mod, args.symbols + 2 * study.gen_case.SPAN + 4, offset=offset,
        phase=rng.uniform(0, 2 * np.pi), delay=rng.uniform(0, 1), esn0=args.esn0, seed=seed,
        echo=echo, level_dbfs=study.LEVEL_DBFS)
    samples, _ = study.gen_case.quantize(signal)
    channel = StudyChannel(study.channel_words(mod, RS), args.doubling, not args.no_narrow)
    channel.run(samples)
    return f"{text.split('=')[0]} seed {seed}", mod, offset, channel.log, channel.centres


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", help="name=modulation:offset kHz:gain:delay:degrees")
    parser.add_argument("--doubling", action="store_true",
                        help="doubling offsets on the cross constellations too")
    parser.add_argument("--no-narrow", action="store_true",
                        help="a failed lock window in NARROW does not end the attempt")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--esn0", type=float, default=40.0)
    parser.add_argument("--symbols", type=int, default=50000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--trace", action="store_true", help="the state changes of every run")
    args = parser.parse_args()

    cases = [(text, int(seed), args) for text in args.cases or study.CROSS
             for seed in args.seeds.split(",")]
    qualified = 0
    with Pool(args.jobs) as pool:
        for name, mod, offset, log, centres in pool.imap(run_case, cases):
            for job, centre, position in centres:
                error = ((study.signed32(centre) / 2**32 - offset / RS) + 0.5) % 1 - 0.5
                print(f"  {job:6d} centre at position {position}, {error:+.4f} Rs from the offset")
            if args.trace:
                study.transitions(RS, offset, log)
            good, _ = study.summary(name, mod, RS, offset, log)
            qualified += good
    print(f"{qualified} of {len(cases)} qualified a true lock")


if __name__ == "__main__":
    main()
