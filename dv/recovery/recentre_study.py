#!/usr/bin/env python3
"""Re-centring of a square constellation's first ACQ window on a coarse estimate that has moved.

Runs the echo-from-the-start channel sets of the top-level runs in the
channel model, drawn as the testbench draws them, with the controller as
built and with trial rules. A run in which no rule finds its condition at
the bound of 4 x DWELL gives the same records with every rule, so only the
runs where one does are run again.
"""
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)

from eq.echo_start_study import case_samples, channel_words  # noqa: E402
from model.constellation import MODULATIONS  # noqa: E402
from model.channel import Channel, hold_back  # noqa: E402
from model.fixed import wrap  # noqa: E402
from model.recovery import CROSS, KEPT_ACQ_SHIFT, ST_ACQ, Recovery  # noqa: E402
from recovery.cross_echo_study import wrong_decisions  # noqa: E402

MASK = (1 << 64) - 1
TURN = 2**32
POINT_LIST = (0, 1, 3, 5)  # QPSK, 16-, 64- and 256-QAM in turn
TAIL = 2000  # jobs run after the first LOCK
FLOOR = 4096  # least ACQ jobs before the floor rules read the estimate again


class TbRandom:
    """The testbench's tb_rng: a SplitMix64 seed and xorshift64*."""

    def __init__(self, seed):
        z = (seed + 0x9E3779B97F4A7C15) & MASK
        z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & MASK
        z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & MASK
        z ^= z >> 31
        self.state = z or 1

    def next(self):
        x = self.state
        x ^= x >> 12
        x = (x ^ (x << 25)) & MASK
        x ^= x >> 27
        self.state = x
        return (x * 0x2545F4914F6CDD1D) & MASK

    def uniform(self):
        return (self.next() >> 11) / 2.0**53

    def below(self, count):
        return ((self.next() >> 32) * count) >> 32


def random_channels(seed, mods=POINT_LIST, gain=0.316, span=300e3, channels=16):
    """(name, modulation, offset Hz, echo) of echo_start_random."""
    found = []
    for ch in range(channels):
        draw = TbRandom(((seed * 1000 + ch + 1) ^ 0xEC40000000000003) & MASK)
        delay = 0.5 if draw.below(2) == 0 else 2.0
        degrees = 360.0 * draw.uniform()
        amplitude = gain * draw.uniform()
        offset = span * (2.0 * draw.uniform() - 1.0)
        echo = (amplitude * np.exp(1j * np.radians(degrees)), delay) if amplitude else None
        found.append((f"c{ch}", mods[ch % len(mods)], offset, echo,
                      f"{delay:g}T {amplitude:.3f} at {degrees:.0f} deg, {offset / 1e3:+.1f} kHz"))
    return found


def phase_channels(even, odd, offset_hz, gain=0.316, channels=16):
    """(name, modulation, offset Hz, echo) of echo_start_phases."""
    found = []
    for ch in range(channels):
        if ch < 8:
            delay, degrees = 0.5, 90.0 if (ch // 2) % 2 == 0 else -90.0
            offset = (0.0, 0.0, offset_hz, -offset_hz)[(ch // 2) % 4]
        else:
            delay, degrees = (0.5 if ch % 8 < 4 else 2.0), 90.0 * (ch % 4)
            offset = offset_hz if ch % 2 == 0 else -offset_hz
        echo = (gain * np.exp(1j * np.radians(degrees)), delay)
        found.append((f"c{ch}", odd if ch % 2 else even, offset, echo,
                      f"{delay:g}T at {degrees:.0f} deg, {offset / 1e3:+.1f} kHz"))
    return found


SETS = {
    "random": lambda: random_channels(1),
    "random2": lambda: random_channels(2),
    "phases": lambda: phase_channels(0, 3, 30e3),
    "phases_low": lambda: phase_channels(0, 3, 300e3),
    "phases_16_256": lambda: phase_channels(1, 5, 30e3),
    "phases_16_256_low": lambda: phase_channels(1, 5, 300e3),
    "phases_256": lambda: phase_channels(5, 5, 30e3),
    "phases_1024": lambda: phase_channels(7, 7, 30e3),
    "none": lambda: [(f"c{ch}", POINT_LIST[ch % 4], offset, None, f"{offset / 1e3:+.1f} kHz")
                     for ch, (_, _, offset, _, _) in enumerate(random_channels(1))],
}


class Bound(Recovery):
    """Notes the bound of every ACQ entry of a square constellation without kept, and applies
    the rule named by rule there.

    trial: the centre against the present COARSE_FREQ with FREQ_WINDOW, at any position, and
    the timer starts over. first, first1: search magnitude 0 alone, the present COARSE_FREQ
    against the one the window was worked out from, with 2 x FREQ_STEP or FREQ_STEP, and the
    timer runs on, so the rule acts at most once per ACQ entry. floor, floor1: as first and
    first1 on the job that completes max(4 x DWELL, FLOOR) jobs, so that the estimate has had
    that long to settle. The controller builds floor, so a model that holds it runs it in the
    baseline as well.
    """

    def __init__(self, rule, freq_window):
        super().__init__()
        self.rule = rule
        self.freq_window = freq_window
        self.seen = []  # (job, magnitude, centre, stored coarse, present coarse, loop)
        self.acted = []
        self.jobs = 0

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        before = self.state
        out = super().decide(pair, inputs, cfg, eq_phase, mod)
        self.jobs += 1
        bound = max(cfg["dwell"], 1) << KEPT_ACQ_SHIFT
        later = max(bound, FLOOR)
        if (mod in CROSS or before != ST_ACQ or out["state"] != ST_ACQ or self.kept
                or out["events"] or self.load or self.timer not in (bound, later)):
            return out
        present = inputs["coarse_freq"] & 0xFFFFFFFF
        seen = (self.jobs - 1, self.magnitude, self.centre, self.coarse, present,
                inputs["loop_freq"], self.timer == bound, self.timer == later)
        self.seen.append(seen)
        act = acts(self.rule, seen, cfg["freq_step"], self.freq_window)
        if act:
            self.acted.append(self.jobs - 1)
            self.coarse = self.centre = present
            self.load = True
            self.count = 0
            if self.rule == "trial":
                self.timer = 0
        return out


def acts(rule, seen, freq_step, freq_window):
    _, magnitude, centre, coarse, present, _, at_bound, at_floor = seen
    if rule == "trial":
        return at_bound and abs(wrap(present - centre, 32)) > freq_window
    if rule not in ("first", "first1", "floor", "floor1"):
        return False
    limit = freq_step * (1 if rule.endswith("1") else 2)
    when = at_bound if rule.startswith("first") else at_floor
    return when and not magnitude and abs(wrap(present - coarse, 32)) > limit


def would_act(rule, seen, freq_step, freq_window):
    return any(acts(rule, entry, freq_step, freq_window) for entry in seen)


class Stop(Exception):
    pass


class StudyChannel(Channel):
    def __init__(self, words, rule, symbols):
        super().__init__(0, words)
        self.recovery = Bound(rule, self.settings["carrier"]["freq_window"])
        self.limit = symbols
        self.lock = None

    def job(self, mid, ontime):
        super().job(mid, ontime)
        if self.lock is None and "LOCK" in self.trace[-1][2]:
            self.lock = len(self.records) - 1
        if len(self.records) >= self.limit or (self.lock is not None and
                                               len(self.records) >= self.lock + TAIL):
            raise Stop


def run_one(job):
    name, mod, rs, offset, echo, seed, symbols, words_over, rule = job
    samples, sent = case_samples(rs, mod, offset, echo, 40.0, seed, symbols)
    words = dict(channel_words(mod, rs), **words_over)
    channel = StudyChannel(words, rule, symbols)
    try:
        channel.run(samples)
    except Stop:
        pass
    wrong, valid, _ = wrong_decisions(hold_back(channel.records, removed=False), sent)
    recovery = channel.recovery
    return {"lock": channel.lock, "wrong": wrong, "valid": valid, "seen": recovery.seen,
            "acted": recovery.acted, "jobs": len(channel.records), "state": recovery.state,
            "freq_step": words["freq_step"], "freq_window": words["freq_window"]}


def error(value, rs, offset):
    return ((wrap(value, 32) / TURN - offset / rs) + 0.5) % 1 - 0.5


def describe(result, rs, offset):
    lock = f"LOCK {result['lock']}" if result["lock"] is not None else f"no LOCK in {result['jobs']}"
    return f"{lock}, {result['wrong']} wrong of {result['valid']} valid"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("sets", nargs="+", choices=sorted(SETS))
    parser.add_argument("--rate", type=float, default=7.0, help="Msym/s")
    parser.add_argument("--seeds", default="1", help="noise seeds, comma separated")
    parser.add_argument("--symbols", type=int, default=50000)
    parser.add_argument("--settle", type=int, default=4096)
    parser.add_argument("--dwell", type=int, default=1024)
    parser.add_argument("--rules", default="trial,first,first1,floor,floor1")
    parser.add_argument("--channels", default="", help="channel numbers, comma separated")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    rs = args.rate * 1e6
    rules = args.rules.split(",")
    words = {"dwell": (args.settle << 16) | args.dwell}
    chosen = {int(ch) for ch in args.channels.split(",")} if args.channels else None
    cases = []
    for set_name in args.sets:
        for seed in (int(text) for text in args.seeds.split(",")):
            for ch, (name, mod, offset, echo, text) in enumerate(SETS[set_name]()):
                if chosen is None or ch in chosen:
                    cases.append((f"{set_name} {name} seed {seed} ({MODULATIONS[mod][0]}, "
                                  f"{text})", (name, mod, rs, offset, echo, seed, args.symbols,
                                               words)))
    with Pool(args.jobs) as pool:
        bases = pool.map(run_one, [case + ("none",) for _, case in cases])
        again = [(n, rule) for n, base in enumerate(bases) for rule in rules
                 if would_act(rule, base["seen"], base["freq_step"], base["freq_window"])]
        trials = pool.map(run_one, [cases[n][1] + (rule,) for n, rule in again])
    changed = {key: result for key, result in zip(again, trials)}

    totals = {rule: [0, 0, 0] for rule in ["none"] + rules}  # locked, gained, lost
    for n, (title, case) in enumerate(cases):
        offset = case[3]
        base = bases[n]
        line = [f"{title}: {describe(base, rs, offset)}"]
        for _, magnitude, centre, coarse, present, loop, at_bound, _ in base["seen"]:
            line.append(f"  {'bound' if at_bound else 'floor'}: magnitude {magnitude}, centre {error(centre, rs, offset):+.4f}, "
                        f"stored coarse {error(coarse, rs, offset):+.4f}, present "
                        f"{error(present, rs, offset):+.4f}, loop {error(loop, rs, offset):+.4f} Rs")
        totals["none"][0] += base["lock"] is not None
        for rule in rules:
            result = changed.get((n, rule), base)
            if (n, rule) in changed:
                line.append(f"  {rule}: acted on job {', '.join(map(str, result['acted']))}, "
                            f"{describe(result, rs, offset)}")
            locked = result["lock"] is not None
            totals[rule][0] += locked
            totals[rule][1] += locked and base["lock"] is None
            totals[rule][2] += base["lock"] is not None and not locked
        print("\n".join(line), flush=True)
    for rule, (locked, gained, lost) in totals.items():
        print(f"{rule}: {locked} of {len(cases)} with LOCK, {gained} gained, {lost} lost")


if __name__ == "__main__":
    main()
