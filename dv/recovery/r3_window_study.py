#!/usr/bin/env python3
"""Cross constellations behind an echo, with the model's second window on R3_FREQ.

Runs the model channel from reset on the sixteen channels of
toprec_echo_start_phases_32_128_40db (seed 1, recommended settings) and prints
one line per channel and the count of true locks qualified. The controller is
the model's own. R3_FREQ comes from the carrier model, or, where the carrier
model gives none, from the floating-point angle of cross_r3_study.py.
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
from cross_r3_study import r3_estimate  # noqa: E402
import model.recovery  # noqa: E402
from model.carrier_loop import CarrierLoop  # noqa: E402
from model.channel import Channel  # noqa: E402


class R3Loop(CarrierLoop):
    last_float = False  # the last job's R3_FREQ is the floating-point angle

    def update(self, *args, **kwargs):
        out = super().update(*args, **kwargs)
        self.last_float = out.get("r3_freq") is None
        if self.last_float:
            out = dict(out, r3_freq=r3_estimate(self.estimator))
        return out


class R3Channel(Channel):
    def __init__(self, ch, words):
        super().__init__(ch, words)
        self.carrier = R3Loop()
        self.log = []
        self.float_r3 = False

    def job(self, mid, ontime):
        super().job(mid, ontime)
        self.float_r3 = self.float_r3 or self.carrier.last_float
        self.log.append((self.trace[-1][1], self.trace[-1][2],
                         study.signed32(self.status["loop_freq"]),
                         study.signed32(self.status["coarse_freq"]), self.recovery.qualified))


def run_case(case):
    text, symbols, steady = case
    if steady is not None:
        model.recovery.STEADY = 1 << steady
    _, mod, offset, echo = study.parse_case(text)
    rs = 7.0e6
    rng = np.random.default_rng(1 + 7919)
    signal, _, _ = study.gen_case.synthesize(
        rs, mod, symbols + 2 * study.gen_case.SPAN + 4, offset=offset,
        phase=rng.uniform(0, 2 * np.pi), delay=rng.uniform(0, 1), esn0=40.0, seed=1,
        echo=echo, level_dbfs=study.LEVEL_DBFS)
    samples, _ = study.gen_case.quantize(signal)
    channel = R3Channel(0, study.channel_words(mod, rs))
    channel.run(samples)
    return text, mod, rs, offset, channel.log, channel.float_r3


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", help="name=modulation:offset kHz:gain:delay:degrees")
    parser.add_argument("--symbols", type=int, default=50000)
    parser.add_argument("--steady", type=int, default=None,
                        help="steady band of diagonal lock as a power of two, the model's if unset")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    cases = [(text, args.symbols, args.steady) for text in args.cases or study.CROSS]
    qualified = aliased = 0
    sources = set()
    with Pool(args.jobs) as pool:
        for text, mod, rs, offset, log, float_r3 in pool.imap(run_case, cases):
            good, on_alias = study.summary(text, mod, rs, offset, log)
            qualified += good
            aliased += on_alias
            sources.add("floating-point angle" if float_r3 else "carrier model")
    print(f"R3_FREQ from the {' and '.join(sorted(sources))}")
    print(f"{qualified} of {len(cases)} qualified a true lock within {args.symbols} symbols, "
          f"{aliased} ended qualified on an alias")
    return 1 if aliased else 0


if __name__ == "__main__":
    sys.exit(main())
