#!/usr/bin/env python3
"""Acquisition of cross constellations behind an echo, with the alias judged about the loop.

Every case runs the model channel from reset on one channel of the
echo-from-the-start runs. The model judges the alias of a cross constellation
(32-, 128- and 512-QAM) by the resolver run about the previous applied
frequency. The controller and the carrier loop are changed as follows for a
cross constellation, and square constellations run the model as it stands.

  centre    an attempt that ends on that ALIAS, or fails in NARROW or in
            unqualified TRACK, centres the next window on the resolved
            frequency of its last job instead of on COARSE_FREQ
  step      the search offsets use FREQ_STEP shifted left by --step bits
  wide      the first attempt after INIT runs with FREQ_WINDOW shifted left
            by --wide bits (at most Rs/4)
  directed  a window that ends on a pinned ALIAS moves the next centre by
            FREQ_STEP shifted left by --directed bits towards the side where
            the integrator was held
  edge      with --edge, an ACQ job whose integrator lies within an eighth
            of the window from its edge counts as pinned

With --plain the model runs unchanged. The script prints one line per case
and fails when a channel ends qualified on an alias or, with the changes,
when a channel has not qualified a true lock by the end of the run.
"""
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from eq.echo_start_study import LEVEL_DBFS, PHASES, channel_words, parse_case  # noqa: E402
from model import gen_case  # noqa: E402
from model.carrier import CROSS_MODS  # noqa: E402
from model.carrier_loop import CarrierLoop  # noqa: E402
from model.channel import Channel  # noqa: E402
from model.fixed import trunc, wrap  # noqa: E402
from model.recovery import (LOAD_STEP, ST_ACQ, ST_INIT, ST_NARROW, ST_SETTLE,  # noqa: E402
                            ST_TRACK, STATE_NAMES, TIMER_MAX, Recovery, search_offset)

LOAD_RESOLVED = 3
QUARTER = 2**30

# The channels of toprec_echo_start_phases_32_128_40db, and 64-QAM controls
CROSS = [text.replace("qpsk", "qam32").replace("qam64", "qam128") for text in PHASES]
CONTROLS = [text.replace("qpsk", "qam64") for text in PHASES[::2]]


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


class CrossLoop(CarrierLoop):
    def __init__(self, wide):
        self.wide = wide
        self.near_edge = False
        super().__init__()

    def update(self, q, decision, err, ctl, cfg, profile_word, stats_window):
        if ctl.get("wide"):
            cfg = dict(cfg, freq_window=min(cfg["freq_window"] << self.wide, QUARTER))
        out = super().update(q, decision, err, ctl, cfg, profile_word, stats_window)
        window = min(cfg["freq_window"], QUARTER)
        self.near_edge = abs(trunc(self.dev, 16)) >= window - trunc(window, 3)
        return out


class CrossRecovery(Recovery):
    def __init__(self, loop, mod, wide, centre, step, directed, edge):
        self.loop, self.cross = loop, mod in CROSS_MODS
        self.step_shift = step if self.cross else 0
        self.directed = directed if self.cross else None
        self.edge = edge and self.cross
        self.use_wide, self.use_centre = wide and self.cross, centre and self.cross
        self.wide_attempt = False
        self.resolved_centre = 0
        super().__init__()

    def control(self, *args, **kwargs):
        ctl = super().control(*args, **kwargs)
        ctl["wide"] = self.use_wide and self.wide_attempt
        return ctl

    def failed(self, pair, cfg, events, alias=False):
        state = self.state
        nxt, request = super().failed(pair, cfg, events, alias)
        self.wide_attempt = False
        locked = alias or state in (ST_NARROW, ST_TRACK)
        if self.use_centre and nxt == ST_SETTLE and locked:
            self.pending = LOAD_RESOLVED
            self.resolved_centre = self.loop.resolved
        elif self.directed is not None and nxt == ST_SETTLE and "ALIAS" in events:
            step = cfg["freq_step"] << self.directed
            self.pending = LOAD_RESOLVED
            self.resolved_centre = wrap(self.loop.centre + (step if self.loop.dev > 0 else -step), 32)
        return nxt, request

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        before, pending = self.state, self.pending
        if self.edge and before == ST_ACQ and self.loop.near_edge:
            inputs = dict(inputs, pinned=True)
        out = super().decide(pair, inputs, cfg, eq_phase, mod)
        if before == ST_INIT and self.state == ST_SETTLE:
            self.wide_attempt = True
        if before == ST_SETTLE and self.state == ST_ACQ and self.load:
            if pending == LOAD_RESOLVED:
                self.centre = self.resolved_centre
            elif pending == LOAD_STEP:
                step = min(cfg["freq_step"] << self.step_shift, TIMER_MAX)
                self.centre = wrap(self.coarse + search_offset(self.position, step), 32)
        return out


class StudyChannel(Channel):
    def __init__(self, ch, words, plain, wide, step, directed, edge):
        super().__init__(ch, words)
        mod = self.settings["mod"]
        if not plain:
            self.carrier = CrossLoop(wide)
            self.recovery = CrossRecovery(self.carrier, mod, bool(wide), True, step,
                                          directed, edge)
        self.log = []

    def job(self, mid, ontime):
        super().job(mid, ontime)
        self.log.append((self.trace[-1][1], self.trace[-1][2], signed32(self.status["loop_freq"]),
                         signed32(self.status["coarse_freq"]), self.recovery.qualified))


def run_case(case):
    name, mod, rs, offset, echo, esn0, seed, symbols, plain, wide, step, directed, edge = case
    rng = np.random.default_rng(seed + 7919)
    signal, _, _ = gen_case.synthesize(rs, mod, symbols + 2 * gen_case.SPAN + 4, offset=offset,
                                       phase=rng.uniform(0, 2 * np.pi), delay=rng.uniform(0, 1),
                                       esn0=esn0, seed=seed, echo=echo, level_dbfs=LEVEL_DBFS)
    samples, _ = gen_case.quantize(signal)
    channel = StudyChannel(0, channel_words(mod, rs), plain, wide, step, directed, edge)
    channel.run(samples)
    return name, mod, rs, offset, channel.log


def transitions(rs, offset, log):
    for n, (state, events, loop, coarse, _) in enumerate(log):
        if n and (state != log[n - 1][0] or events):
            print(f"  {n:6d} {STATE_NAMES[state]:7s} {' '.join(events)} loop "
                  f"{((loop / 2**32 - offset / rs) + 0.5) % 1 - 0.5:+.4f} coarse "
                  f"{((coarse / 2**32 - offset / rs) + 0.5) % 1 - 0.5:+.4f} Rs from the offset")


def summary(name, mod, rs, offset, log):
    """One line for the case, whether it qualified, and whether it ended on the alias."""
    true = offset / rs
    locks = [n for n, entry in enumerate(log) if "LOCK" in entry[1]]
    aliases = sum("ALIAS" in entry[1] for entry in log)
    restarts = sum("RESTART" in entry[1] for entry in log)
    state, _, loop, coarse, qualified = log[-1]
    error = ((loop / 2**32 - true) + 0.5) % 1 - 0.5
    coarse_error = ((log[4095][3] / 2**32 - true) + 0.5) % 1 - 0.5
    on_alias = qualified and abs(error) >= 1 / 8
    lock_text = f"LOCK at {locks[0]}" if locks else "no LOCK"
    print(f"{name}: "
          f"COARSE at 4096 {coarse_error:+.3f} Rs, {lock_text}, ALIAS {aliases}, "
          f"RESTART {restarts}, ends in {STATE_NAMES[state]}"
          f"{' qualified' if qualified else ''}, loop {error:+.4f} Rs from the offset")
    return bool(locks) and qualified and not on_alias, on_alias


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", help="name=modulation:offset kHz:gain:delay:degrees")
    parser.add_argument("--controls", action="store_true", help="the 64-QAM controls")
    parser.add_argument("--plain", action="store_true", help="the model as it stands")
    parser.add_argument("--wide", type=int, default=0, help="first window shift, 0 for none")
    parser.add_argument("--step", type=int, default=3, help="search step shift, 0 for none")
    parser.add_argument("--directed", type=int, default=None,
                        help="after a pinned window, step FREQ_STEP shifted by this towards the pin")
    parser.add_argument("--edge", action="store_true",
                        help="count ACQ jobs with the integrator within an eighth of the edge as pinned")
    parser.add_argument("--rs", type=float, default=7.0, help="Msym/s")
    parser.add_argument("--esn0", type=float, default=40.0)
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--symbols", type=int, default=50000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--trace", action="store_true", help="print every state change")
    args = parser.parse_args()

    texts = args.cases or (CONTROLS if args.controls else CROSS)
    cases = []
    for text in texts:
        name, mod, offset, echo = parse_case(text)
        for seed in (int(part) for part in args.seeds.split(",")):
            cases.append((f"{text.split(':')[0]} seed {seed}", mod, args.rs * 1e6, offset, echo, args.esn0,
                          seed, args.symbols, args.plain, args.wide, args.step, args.directed,
                          args.edge))
    qualified = aliased = 0
    with Pool(args.jobs) as pool:
        for result in pool.imap(run_case, cases):
            if args.trace:
                transitions(*result[2:])
            good, on_alias = summary(*result)
            qualified += good
            aliased += on_alias
    print(f"{qualified} of {len(cases)} qualified a true lock, {aliased} ended qualified on an alias")
    if aliased or (not args.plain and qualified < len(cases)):
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
