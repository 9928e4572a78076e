#!/usr/bin/env python3
"""Diagonal lock in the channel model for each steady rule given with --rules.

A rule B:K judges the steady band [-2^B, 2^B) on the leaky average of
LOOP_FREQ that moves 2^-K of the way to it every ACQ job. K = 0 judges the
previous job's LOOP_FREQ, which is the rule without an average one job late.

Every run starts one channel from its add at the recommended settings and
ends at its first LOCK or at --symbols. The groups are these.

  grid    every constellation at 7 and 1 Msym/s, at 40 dB, at 30 dB and at the
          Es/N0 of a symbol error rate of 1e-6 where that lies 1 dB or more from
          both, carrier +30 kHz, with the PD (PROFILE 0) and the CPD (PROFILE 1,
          ACQ_DET 1)
  miss    every constellation at 7 Msym/s and 40 dB, +30 kHz, PD and CPD, with the
          coarse estimate the controller takes moved by Rs/16 and by Rs/8, so
          the first windows miss the carrier
  target  256-QAM at 5 Msym/s and 30 dB, offsets uniform in +-300 kHz, --seeds
          runs with the PD and as many with the CPD

A diagonal lock is counted false when LOOP_FREQ lies more than Rs/256 from
the offset on the job that enters NARROW, or when a lock window fails in that
NARROW. For the miss group the table also counts the attempts whose window
centre lay more than FREQ_WINDOW from the carrier, and those of them that
reached NARROW, and the locks qualified more than Rs/256 off the carrier.
"""
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))),
                                "monitor"))

import model.recovery as recovery  # noqa: E402
from drift_model_trace import NOMINAL_DBFS, recommended_words  # noqa: E402
from model import gen_case  # noqa: E402
from model.channel import Channel  # noqa: E402
from model.recovery import ST_ACQ, ST_NARROW, ST_TRACK  # noqa: E402

NAMES = ("QPSK", "16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM", "512-QAM", "1024-QAM")
SWEEP_ESN0 = (13.8, 20.9, 24.0, 27.2, 30.1, 33.3, 36.2, 39.3)  # symbol error rate 1e-6
OFFSET = 30e3
WINDOW = 1 / 32  # FREQ_WINDOW, Rs
FALSE_ERROR = 1 / 256  # Rs
DETECTORS = {"PD": 0, "CPD": (1 << 6) | (1 << 8)}  # PROFILE and ACQ_DET bits of CFG


class Stop(Exception):
    pass


class StudyRecovery(recovery.Recovery):
    """Takes the coarse estimate moved by bias, and keeps the lock verdict of every job."""

    def __init__(self, bias):
        self.bias = bias
        self.lock_fail = False
        super().__init__()

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        self.lock_fail = bool(inputs["lock_fail"])
        inputs = dict(inputs, coarse_freq=(inputs["coarse_freq"] + self.bias) & 0xFFFFFFFF)
        return super().decide(pair, inputs, cfg, eq_phase, mod)


class StudyChannel(Channel):
    def __init__(self, words, bias):
        super().__init__(0, words)
        self.recovery = StudyRecovery(bias)
        self.log = []
        self.lock = None

    def job(self, mid, ontime):
        super().job(mid, ontime)
        before, after, events = self.trace[-1]
        self.log.append((before, after, self.status["loop_freq"], self.carrier.centre,
                         self.recovery.lock_fail))
        if "LOCK" in events:
            self.lock = len(self.log)
            raise Stop


def turns(value, true):
    """value (2^32 a turn) less true (turns), wrapped to half a turn."""
    return (value / 2**32 - true + 0.5) % 1 - 0.5


def run(case):
    group, mod, det, rs, esn0, offset, bias, seed, symbols, rule = case
    recovery.STEADY = 1 << rule[0]
    recovery.AVERAGE_SHIFT = rule[1]
    rng = np.random.default_rng(seed + 7919)
    signal, _, _ = gen_case.synthesize(rs, mod, symbols + 2 * gen_case.SPAN + 4, offset=offset,
                                       phase=rng.uniform(0, 2 * np.pi), delay=rng.uniform(0, 1),
                                       esn0=esn0, seed=seed, level_dbfs=NOMINAL_DBFS)
    samples, _ = gen_case.quantize(signal[:int(symbols * gen_case.FS / rs)])
    words = recommended_words(mod, rs)
    words["cfg"] |= DETECTORS[det]
    channel = StudyChannel(words, int(round(bias * 2**32)))
    try:
        channel.run(samples)
    except Stop:
        pass
    return case, judge(channel.log, channel.lock, offset / rs)


def judge(log, lock, true):
    acq = 0
    result = {"acq": None, "track": None, "lock": None, "false": 0, "missed": 0,
              "missed_narrow": 0, "off_lock": False}
    narrow_entry = None
    missed = False
    for n, (before, after, loop, centre, lock_fail) in enumerate(log):
        if before == ST_ACQ:
            acq += 1
            if n == 0 or log[n - 1][0] != ST_ACQ:
                missed = abs(turns(centre, true)) > WINDOW
                result["missed"] += missed
        if before == ST_ACQ and after == ST_NARROW:
            if result["acq"] is None:
                result["acq"] = acq
            narrow_entry = n
            result["missed_narrow"] += missed
            if abs(turns(loop, true)) > FALSE_ERROR:
                result["false"] += 1
                narrow_entry = None
        if before == ST_NARROW and lock_fail and narrow_entry is not None:
            result["false"] += 1
            narrow_entry = None
        if after == ST_TRACK and result["track"] is None:
            result["track"] = n + 1
    if lock is not None:
        result["lock"] = lock
        result["off_lock"] = abs(turns(log[-1][2], true)) > FALSE_ERROR
    return result


def cases(args, rule):
    found = []
    if "grid" in args.groups:
        for mod in range(8):
            levels = [40.0, 30.0]
            if min(abs(SWEEP_ESN0[mod] - level) for level in levels) >= 1.0:
                levels.append(SWEEP_ESN0[mod])
            for rs in (7e6, 1e6):
                for esn0 in levels:
                    for det in DETECTORS:
                        found.append(("grid", mod, det, rs, esn0, OFFSET, 0.0, mod + 1,
                                      args.symbols, rule))
    if "miss" in args.groups:
        for mod in range(8):
            for bias in (1 / 16, 1 / 8):
                for det in DETECTORS:
                    found.append(("miss", mod, det, 7e6, 40.0, OFFSET, bias, mod + 11,
                                  args.miss_symbols, rule))
    if "target" in args.groups:
        for det in DETECTORS:
            for seed in range(args.seeds):
                offset = np.random.default_rng(1000 + seed).uniform(-300e3, 300e3)
                found.append(("target", 5, det, 5e6, 30.0, offset, 0.0, seed, args.symbols, rule))
    return found


def text(values, largest=True):
    values = [v for v in values if v is not None]
    if not values:
        return "-"
    return f"{int(np.median(values))}/{max(values)}" if largest else str(len(values))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--rules", default="22:0,23:0,21:6", help="band and average shift, B:K")
    parser.add_argument("--groups", default="grid,miss,target")
    parser.add_argument("--seeds", type=int, default=96, help="target runs per detector")
    parser.add_argument("--symbols", type=int, default=50000)
    parser.add_argument("--miss-symbols", type=int, default=30000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--verbose", action="store_true", help="one line per run")
    args = parser.parse_args()

    rules = [tuple(int(value) for value in part.split(":")) for part in args.rules.split(",")]
    work = [case for rule in rules for case in cases(args, rule)]
    rows = {}
    with Pool(args.jobs) as pool:
        for case, result in pool.imap_unordered(run, work):
            group, mod, det, rs, esn0, offset, bias, seed, _, rule = case
            if args.verbose:
                print(f"{rule[0]}:{rule[1]} {group} {NAMES[mod]} {det} {rs / 1e6:g} Msym/s "
                      f"{esn0} dB {offset / 1e3:+.1f} kHz bias {bias:g} seed {seed}: {result}",
                      flush=True)
            name = NAMES[mod] if group == "grid" else group
            rows.setdefault((rule, group, name, det), []).append(result)

    # Summary, with the grid's totals by detector and over both
    for (rule, group, name, det), results in list(rows.items()):
        if group == "grid":
            for total in (det, "both"):
                rows.setdefault((rule, group, "all", total), []).extend(results)
    order = {name: index for index, name in enumerate(NAMES + ("all",))}
    print(f"{'rule':5s} {'group':6s} {'case':9s} {'det':4s} {'runs':>4s} {'NARROW':>6s} "
          f"{'ACQ jobs med/max':>16s} {'TRACK med/max':>14s} {'LOCK':>4s} {'false':>5s} "
          f"{'off':>3s} {'missed':>6s} {'to NARROW':>9s}")
    for key in sorted(rows, key=lambda k: (k[0], k[1], order.get(k[2], 0), k[3])):
        rule, group, name, det = key
        results = rows[key]
        false = sum(r["false"] for r in results)
        off = sum(r["off_lock"] for r in results)
        missed_narrow = sum(r["missed_narrow"] for r in results)
        print(f"{rule[0]}:{rule[1]:<3d} {group:6s} {name:9s} {det:4s} {len(results):4d} "
              f"{text([r['acq'] for r in results], False):>6s} "
              f"{text([r['acq'] for r in results]):>16s} "
              f"{text([r['track'] for r in results]):>14s} "
              f"{sum(r['lock'] is not None for r in results):4d} {false:5d} {off:3d} "
              f"{sum(r['missed'] for r in results):6d} {missed_narrow:9d}")


if __name__ == "__main__":
    main()
