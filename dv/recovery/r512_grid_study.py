#!/usr/bin/env python3
import argparse
import os
import sys
from collections import deque
from multiprocessing import Pool

import numpy as np

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cross_echo_study as study  # noqa: E402
import model.carrier_loop  # noqa: E402
import model.recovery  # noqa: E402
from model.carrier import CoarseEstimator  # noqa: E402

LAG = 16
GRID = 2**32 // (4 * LAG)
TRIALS = {
    "grid": "a 512-QAM window at an offset about the coarse estimate (position 3 on) moves by "
            "less than Rs/128 onto the carrier modulo Rs/64 that the lag-16 line gives",
    "grid_first": "the first window moves onto the grid as well",
    "grid_r3": "the two windows on the R3 average move onto the grid as well",
    "grid_short": "a window moved onto the grid ends as a missed one after 3 x DWELL ACQ jobs",
}
SHIFT = [14]
SOURCE = ["ffe"]
PROBE_EVERY = 4096


# The lag-16 product x(n)^4 conj(x(n-16)^4) turns by 64 pi f a symbol, in floating point on the
# on-time FFE input and on the FFE output
class FourthEstimator(CoarseEstimator):
    def reset(self):
        super().reset()
        self.fourths = {"input": deque([0j] * LAG, maxlen=LAG), "ffe": deque([0j] * LAG, maxlen=LAG)}
        self.lines = {"input": 0j, "ffe": 0j}
        self.ffe = (0, 0)

    def step(self, centre, mod, sincos, rotate, applied=0):
        out = super().step(centre, mod, sincos, rotate, applied)
        for name, value in (("input", centre[1]), ("ffe", self.ffe)):
            power = (complex(*value) / 2**14) ** 4
            self.lines[name] += (power * np.conj(self.fourths[name][0]) - self.lines[name]) \
                * 2.0 ** -SHIFT[0]
            self.fourths[name].append(power)
        return out

    def fine(self, source=None):
        """The line's frequency in carrier units, modulo GRID."""
        return int(round(np.angle(self.lines[source or SOURCE[0]]) / (2 * np.pi) * GRID))


def derotate(self, y, centre, cfg, reinit=False):
    if reinit:
        self.reset()
    self.estimator.ffe = y
    return plain_derotate(self, y, centre, cfg)


model.carrier_loop.CoarseEstimator = FourthEstimator
plain_derotate = model.carrier_loop.CarrierLoop.derotate
model.carrier_loop.CarrierLoop.derotate = derotate


def on_grid(centre, fine):
    """The centre moved by less than GRID / 2 onto fine modulo GRID."""
    move = (fine - centre + GRID // 2) % GRID - GRID // 2
    return (centre + move) & 0xFFFFFFFF


class GridRecovery(study.TrialRecovery):
    def __init__(self, trials, carrier):
        self.carrier = carrier
        self.moved = []
        super().__init__(trials)

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        loading = self.pending
        out = super().decide(pair, inputs, cfg, eq_phase, mod)
        if mod == 6 and self.load and self.state == study.ST_ACQ:
            source = self.step_pending if loading == model.recovery.LOAD_KEEP else loading
            position = self.position
            aligned = (("grid" in self.trials and source == model.recovery.LOAD_STEP
                        and self.magnitude)
                       or ("grid_first" in self.trials and source == model.recovery.LOAD_STEP
                           and not self.magnitude)
                       or ("grid_r3" in self.trials and source == model.recovery.LOAD_R3))
            if aligned:
                before = self.centre
                self.centre = on_grid(self.centre, self.carrier.estimator.fine())
                self.moved.append((position, study.signed32(self.centre - before)))
                if "grid_short" in self.trials:
                    # The timer restarted on this job, so the bound comes DWELL jobs early
                    self.timer += max(cfg["dwell"], 1)
        return out


class GridChannel(study.StudyChannel):
    def __init__(self, ch, words, trials):
        super().__init__(ch, words, trials)
        self.recovery = GridRecovery(trials, self.carrier)
        self.fines = []

    def job(self, mid, ontime):
        super().job(mid, ontime)
        if len(self.log) % PROBE_EVERY == 0:
            self.fines.append({name: self.carrier.estimator.fine(name) for name in ("input", "ffe")})


def run(case):
    kind, spec, seed, symbols, trials = case
    study.model_trials(trials)
    model.recovery.R3_AVERAGE_SHIFT = 12
    model.carrier.R3_SHIFT = {}
    if kind == "source":
        prefix, ch = spec
        samples, sent, design, words, offset = study.load_source(prefix, ch)
        samples = samples[:2 * symbols + 64]
        sent = np.stack((sent.real, sent.imag), axis=1).astype(np.int64)
        name = f"{os.path.basename(prefix)} channel {ch}"
    else:
        _, mod, offset, echo = study.parse_case(spec)
        samples, sent = study.case_samples(study.SOURCE_RS, mod, offset, echo, 40.0, seed, symbols)
        words = study.channel_words(mod, study.SOURCE_RS)
        name = f"{spec} seed {seed}"
        ch = 0
    channel = GridChannel(ch, words, trials)
    channel.run(samples)
    for entry in channel.log:
        del entry["y"]
    wrong = study.wrong_decisions(channel.records, sent)
    grid_error = [{name: ((value - offset / study.SOURCE_RS * 2**32 + GRID / 2) % GRID - GRID / 2) / 2**32
                   for name, value in fines.items()} for fines in channel.fines]
    return name, study.SOURCE_RS, offset, channel.log, wrong, (channel.recovery.moved, grid_error)


def main():
    parser = argparse.ArgumentParser(
        description="512-QAM behind an echo from the start with its search windows moved onto the "
        "grid of the lag-16 fourth-power line, on the channel model of cross_echo_study.py")
    parser.add_argument("cases", nargs="*", help="name=modulation:offset kHz:gain:delay:degrees")
    parser.add_argument("--set", choices=sorted(study.SETS), default="512")
    parser.add_argument("--seeds", default="1,2,3")
    parser.add_argument("--symbols", type=int, default=50000)
    parser.add_argument("--trials", default="grid", help="comma-separated: " + ", ".join(
                            f"{name} ({text})" for name, text in TRIALS.items())
                        + ", those of cross_echo_study.py, or none")
    parser.add_argument("--shift", type=int, default=SHIFT[0], help="leaky shift of the line")
    parser.add_argument("--line", choices=("input", "ffe"), default="ffe",
                        help="samples of the lag-16 line that the trials use")
    parser.add_argument("--source", action="append", default=[], metavar="PREFIX:CH")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--trace", action="store_true")
    args = parser.parse_args()
    SHIFT[0] = args.shift
    SOURCE[0] = args.line
    trials = set(filter(None, args.trials.replace("none", "").split(",")))
    if trials - set(TRIALS) - set(study.TRIALS):
        parser.error("unknown trials")
    if args.source:
        cases = [("source", (text.rsplit(":", 1)[0], int(text.rsplit(":", 1)[1])), 0, args.symbols,
                  trials) for text in args.source]
    else:
        cases = [("case", text, int(seed), args.symbols, trials)
                 for text in args.cases or study.SETS[args.set] for seed in args.seeds.split(",")]
    outcomes = []
    with Pool(args.jobs) as pool:
        for name, rs, offset, log, wrong, (moved, grid_error) in pool.imap(run, cases):
            if args.trace:
                print(f"== {name}")
                study.trace(rs, offset, log)
            good, on_alias, first = study.summary(name, rs, offset, log, wrong)
            print("    moves " + " ".join(f"p{position}:{move / 2**32:+.4f}"
                                        for position, move in moved))
            for source in ("input", "ffe"):
                print(f"    {source} line error, every {PROBE_EVERY}: "
                      + " ".join(f"{entry[source]:+.4f}" for entry in grid_error), flush=True)
            outcomes.append((good, on_alias, first if good else 0, wrong[0]))
    good, aliased, firsts, wrong = (list(column) for column in zip(*outcomes))
    print(f"{sum(good)} of {len(cases)} qualified a true lock within {args.symbols} symbols, "
          f"the slowest at {max(firsts)}, {sum(aliased)} ended qualified on an alias, "
          f"{sum(wrong)} wrong valid decisions")
    return 1 if sum(aliased) or sum(wrong) else 0

if __name__ == "__main__":
    sys.exit(main())
