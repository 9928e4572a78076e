#!/usr/bin/env python3
"""Acquisition of cross constellations behind an echo from the start, with trial controller rules.

Runs the model channel from reset, one line per case and seed, and counts the
wrong decisions of the valid records against the sent symbols. The trials are
made by subclassing the model's controller.
"""
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)

from eq.echo_start_study import (LEVEL_DBFS, PHASES, case_samples, channel_words, ideal_mer,  # noqa: E402
                                  parse_case)
from model import gen_case  # noqa: E402
from model.channel import WORDS, Channel, hold_back  # noqa: E402
from model.monitor import LOCK_THRESHOLD, Monitor  # noqa: E402
import model.carrier  # noqa: E402
import model.carrier_loop  # noqa: E402
import model.monitor  # noqa: E402
import model.recovery  # noqa: E402
from model.recovery import LOAD_RESOLVED, PHASE_OFF, STATE_NAMES, Recovery  # noqa: E402
from toprec.channel_replay import find_skip, first_difference, read_log  # noqa: E402

ST_ACQ, ST_NARROW, ST_TRACK = (STATE_NAMES.index(name) for name in ("ACQ", "NARROW", "TRACK"))

# The cases of the echo-from-the-start runs, from the QPSK and 64-QAM channels of
# toprec_echo_start_phases
SETS = {
    "512": [text.replace("qam64", "qam512") for text in PHASES[1::2]],
    "512_none": [f"n{n}=qam512:{offset}:0:0.5:0"
                 for n, offset in enumerate((-280, -150, -30, 0, 30, 100, 210, 290))],
    "32_128": [text.replace("qpsk", "qam32").replace("qam64", "qam128") for text in PHASES],
    "square": PHASES + [text.replace("qpsk", "qam256").replace("qam64", "qam256") for text in PHASES]
    + [f"n{n}={mod}:{offset}:0:0.5:0" for n, (mod, offset) in enumerate(
        (mod, offset) for mod in ("qpsk", "qam64", "qam256") for offset in (0, 30))],
}

TRIALS = {
    "no_track_resolved": "a failure in TRACK before qualification moves the search on, and a "
                         "level step may take it back",
    "no_r3_both": "the second window of magnitude FREQ_STEP is centred on -FREQ_STEP about the "
                  "coarse estimate",
    "track_patient": "on a cross constellation unqualified TRACK ignores MER_LOSS, so only a "
                     "failed lock window is a loss of lock there",
    "gated": "512-QAM starts TRACK with 2,000 jobs of the gated phase",
    "track_mean": "TRACK entry on 512-QAM loads the mean LOOP_FREQ of its NARROW as the centre",
    "no_track_average": "TRACK entry on 512-QAM keeps the loop's frequency, with no load of the "
                        "NARROW average",
    "r3_second": "a missed first R3 window is followed by a second one centred on R3_FREQ, not "
                 "on LOOP_FREQ",
    "long_window": "a missed window of a cross constellation ends after 8 x DWELL ACQ jobs",
    "steady_wide": "the steady band of a cross constellation is Rs/1024 on the average",
    "steady_512": "the steady band of 512-QAM is Rs/1024 on the average",
    "no_offset_behind": "512-QAM offsets take their whole magnitude, so the search leaves out "
                        "+-FREQ_STEP about the coarse estimate",
    "r3_raw": "the R3 windows of 512-QAM are centred on R3_FREQ itself, not on its average",
    "r3_long": "512-QAM averages R3 over 4,096 symbols in the carrier, in place of 1,024",
    "no_handover_128": "128-QAM enters TRACK with the loop's own frequency and no hand-over",
    "loop_first": "a missed first window of 32- or 128-QAM whose loop ends more than FREQ_STEP "
                  "from the coarse estimate centres the next on LOOP_FREQ, not on R3_FREQ",
    "missed_steady": "a missed window of 512-QAM ends on the first job past 4 x DWELL that "
                     "breaks its steady run",
    "half_offset": "512-QAM offsets about the coarse estimate are half their size",
    "fresh_coarse": "512-QAM offsets are taken about the COARSE_FREQ of the job that loads "
                    "the centre",
    "mirror": "each pair of 512-QAM offsets starts on the side of the coarse estimate away "
              "from the R3 average when the two lie more than 2 x FREQ_STEP apart",
    "r3_gear": "the R3 average starts as a running mean, its shift floor(log2(n)) on its n-th "
               "job up to the limit",
    "window_512": "the monitor's lock window of 512-QAM is 4,096 jobs, its threshold unchanged",
}
BASELINE = "no_track_resolved,no_r3_both"  # the controller before the two rules


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


class StudyMonitor(Monitor):
    def step(self, decision, err, state, cfg, *args, **kwargs):
        total = self.lock_sum
        out = super().step(decision, err, state, cfg, *args, **kwargs)
        self.verdict = None
        if out["lock_pass"] or out["lock_fail"]:
            self.verdict = total / LOCK_THRESHOLD[cfg["mod"]]
        return out


class TrialRecovery(Recovery):
    """The model's controller, less the cross rules named in trials or with a trial rule added."""

    def __init__(self, trials):
        self.trials = trials
        self.narrow_sum = self.narrow_jobs = 0
        self.r3_age = 0
        self.r3_limit = model.recovery.R3_AVERAGE_SHIFT
        super().__init__()

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        if ("track_patient" in self.trials and mod in model.recovery.CROSS
                and self.state == ST_TRACK and not self.qualified):
            inputs = dict(inputs, mer_loss=False)
        cross = mod in model.recovery.CROSS
        model.recovery.KEPT_ACQ_SHIFT = 3 if "long_window" in self.trials and cross else 2
        wide = "steady_wide" in self.trials or ("steady_512" in self.trials and mod == 6)
        model.recovery.STEADY = 1 << (22 if wide else 21)
        model.recovery.OFFSET_BEHIND = () if "no_offset_behind" in self.trials else (6,)
        model.recovery.R3_AVERAGE = () if "r3_raw" in self.trials else (6,)
        model.recovery.KEPT_ACQ_SHIFT = 16 if self.steady_run(mod) else \
            model.recovery.KEPT_ACQ_SHIFT
        if "r3_gear" in self.trials:
            # Jobs since the average started, this one included
            self.r3_age = self.r3_age + 1 if self.r3_running else 0
            shift = (self.r3_age + 1).bit_length() - 1
            model.recovery.R3_AVERAGE_SHIFT = min(shift, self.r3_limit)
        self.inputs = inputs
        before = self.state
        if before != ST_NARROW:
            self.narrow_sum = self.narrow_jobs = 0
        else:
            self.narrow_sum += signed32(inputs["loop_freq"])
            self.narrow_jobs += 1
        self.step_pending = self.pending
        out = super().decide(pair, inputs, cfg, eq_phase, mod)
        if mod == 6 and self.load and self.step_pending == model.recovery.LOAD_STEP:
            self.move_centre(inputs, cfg)
        if mod == 6 and before == ST_NARROW and self.state == ST_TRACK:
            if "track_mean" in self.trials:
                self.load = True
                self.centre = (self.narrow_sum // self.narrow_jobs) & 0xFFFFFFFF
            elif "no_track_average" in self.trials:
                self.load = False
        return out

    def steady_run(self, mod):
        """This ACQ job of 512-QAM carries on a steady run (trial missed_steady)."""
        if "missed_steady" not in self.trials or mod != 6 or self.state != ST_ACQ or self.kept:
            return False
        if not self.count:
            return False
        band = model.recovery.STEADY
        return -band <= signed32(self.average - self.ref) < band

    def move_centre(self, inputs, cfg):
        """The offset trials, on a centre loaded at a search offset from the coarse estimate."""
        offset = signed32(self.centre - self.coarse)
        base = self.coarse
        if "fresh_coarse" in self.trials:
            base = inputs["coarse_freq"]
        if "half_offset" in self.trials:
            offset = -(-offset >> 1) if offset < 0 else offset >> 1
        apart = signed32(self.r3_average - self.coarse)
        if "mirror" in self.trials and apart > 2 * cfg["freq_step"]:
            offset = -offset
        self.centre = (base + offset) & 0xFFFFFFFF

    def failed(self, pair, cfg, events, alias=False, direct=False):
        if "no_track_resolved" in self.trials and alias == LOAD_RESOLVED and "ALIAS" not in events:
            alias = False
        second = (self.cross_mod and not alias and self.magnitude
                  and self.magnitude == cfg["freq_step"] and not self.negative)
        first = self.loop_second and not alias and direct and not self.magnitude
        out = super().failed(pair, cfg, events, alias, direct)
        apart = signed32(self.coarse - self.inputs["loop_freq"])
        if ("loop_first" in self.trials and first and self.pending == model.recovery.LOAD_R3
                and abs(apart) > cfg["freq_step"]):
            self.pending = model.recovery.LOAD_LOOP
        second_load = (model.recovery.LOAD_R3, model.recovery.LOAD_LOOP)
        if "no_r3_both" in self.trials and second and self.pending in second_load:
            self.pending = model.recovery.LOAD_STEP
        elif "r3_second" in self.trials and second and self.pending == model.recovery.LOAD_LOOP:
            self.pending = model.recovery.LOAD_R3
        self.step_pending = self.pending
        return out


class StudyChannel(Channel):
    def __init__(self, ch, words, trials):
        super().__init__(ch, words)
        self.monitor = StudyMonitor()
        self.recovery = TrialRecovery(trials)
        self.log = []

    def job(self, mid, ontime):
        super().job(mid, ontime)
        carrier, recovery = self.carrier, self.recovery
        self.log.append({"state": self.trace[-1][1], "events": self.trace[-1][2],
                         "loop": signed32(self.status["loop_freq"]),
                         "coarse": signed32(self.status["coarse_freq"]),
                         "r3": signed32(carrier.r3_freq), "load": recovery.load,
                         "centre": signed32(recovery.centre), "pinned": carrier.pin != 0,
                         "verdict": self.monitor.verdict, "mer": self.status["mer"],
                         "qualified": recovery.qualified, "y": self.equalizer.y})


def model_trials(trials):
    """Module settings of the trials that take a built rule out again."""
    model.recovery.TRACK_CENTRE = (6,) if "no_handover_128" in trials else (4, 6)
    windows = list(model.monitor.LOCK_WINDOW)
    windows[6] = 12 if "window_512" in trials else 13
    model.monitor.LOCK_WINDOW = tuple(windows)


def run_case(case):
    text, seed, symbols, trials, tau, r3_shift = case
    model_trials(trials)
    name, mod, offset, echo = parse_case(text)
    model.recovery.R3_AVERAGE_SHIFT = r3_shift
    model.recovery.GATED_DEFAULT[6] = 125 if "gated" in trials else PHASE_OFF
    model.carrier.R3_SHIFT = {6: 12} if "r3_long" in trials else {}
    if tau:
        taus = list(model.carrier_loop.TAU_DEFAULT)
        taus[6] = (tau, taus[6][1])
        model.carrier_loop.TAU_DEFAULT = tuple(taus)
    rs = 7.0e6
    samples, sent = case_samples(rs, mod, offset, echo, 40.0, seed, symbols)
    channel = StudyChannel(0, channel_words(mod, rs), trials)
    channel.run(samples)
    ideal_mer(channel.log, sent, offset / rs)
    for entry in channel.log:
        del entry["y"]
    wrong = wrong_decisions(channel.records, sent)
    return f"{text.split('=')[0]} {text.split('=')[1]} seed {seed}", rs, offset, channel.log, wrong


SOURCE_RS = 7.0e6  # symbol rate of the logged top-level runs


def load_source(prefix, ch):
    """One channel of a top-level log (+log=PREFIX) from the sample that gives its first records.

    The bench writes CFG, NCO_INC, FREQ_LIMIT and LOS only, so the other words
    are the reset values, whatever the log's header says of them.
    """
    samples, sent, design, header, offset = read_log(prefix, ch)
    mod = header["cfg"] >> 1 & 7
    words = dict(channel_words(mod, SOURCE_RS), **{name: header[name] for name in
                                                    ("cfg", "nco_inc", "freq_limit", "los")})
    words = {name: words[name] for name in WORDS}
    skip = find_skip(samples, design, words, ch, 400)
    if skip is None:
        sys.exit(f"FAIL: channel {ch}: no first sample gives the design's first records")
    return samples[skip:], sent, design, words, offset


def run_source(case):
    """One channel of a top-level log, run through the study's controller."""
    prefix, ch, symbols, trials, _, r3_shift = case
    model_trials(trials)
    model.recovery.R3_AVERAGE_SHIFT = r3_shift
    model.carrier.R3_SHIFT = {6: 12} if "r3_long" in trials else {}
    samples, sent, design, words, offset = load_source(prefix, ch)
    rs = SOURCE_RS
    channel = StudyChannel(ch, words, trials)
    channel.run(samples[:2 * symbols + 64])
    if not trials:
        found = first_difference(hold_back(channel.records, removed=False), design)
        if found is not None:
            print("channel {}: first difference from the design at record {}, {} model {} "
                  "design {}".format(ch, *found))
    sent = np.stack((sent.real, sent.imag), axis=1).astype(np.int64)
    ideal_mer(channel.log, sent, offset / rs)
    for entry in channel.log:
        del entry["y"]
    wrong = wrong_decisions(channel.records, sent)
    return f"{os.path.basename(prefix)} channel {ch}", rs, offset, channel.log, wrong


def wrong_decisions(records, sent):
    """(wrong, valid) decisions of the valid records, at the delay and rotation of the first ones."""
    valid = [n for n, record in enumerate(records) if record["valid"]]
    if not valid:
        return 0, 0, []
    decided = np.array([(records[n]["dec_i"], records[n]["dec_q"]) for n in valid])
    sent = np.asarray(sent)
    index = np.array(valid)
    best = None
    for lag in range(-40, 40):
        ahead = index - lag
        if ahead[0] < 0 or ahead[-1] >= len(sent):
            continue
        reference = sent[ahead]
        for turn in range(4):
            matched = np.all(decided[:500] == reference[:500], axis=1).sum()
            if best is None or matched > best[0]:
                best = (matched, lag, turn)
            reference = np.stack((-reference[:, 1], reference[:, 0]), axis=1)
    _, lag, turn = best
    reference = sent[index - lag]
    for _ in range(turn):
        reference = np.stack((-reference[:, 1], reference[:, 0]), axis=1)
    errors = index[np.any(decided != reference, axis=1)]
    return len(errors), len(valid), [int(n) for n in errors[:4]]


def error(value, rs, offset):
    """Frequency in carrier units less the offset, in Rs."""
    return ((value / 2**32 - offset / rs) + 0.5) % 1 - 0.5


def trace(rs, offset, log, every=0):
    verdicts = []
    for n, entry in enumerate(log):
        if entry["verdict"] is not None and n and log[n - 1]["state"] in (ST_NARROW, ST_TRACK):
            verdicts.append(f"{entry['verdict']:+.2f}")
        last = n == len(log) - 1
        sample = every and n % every == 0
        if not n or (entry["state"] == log[n - 1]["state"] and not entry["events"]
                     and not entry["load"] and not last and not sample):
            continue
        text = (f"  {n:6d} {STATE_NAMES[log[n - 1]['state']]:>7s}>{STATE_NAMES[entry['state']]:7s}"
                f" loop {error(entry['loop'], rs, offset):+.4f} coarse "
                f"{error(entry['coarse'], rs, offset):+.4f} r3 {error(entry['r3'], rs, offset):+.4f}"
                f" MER {entry['mer'] / 256:4.1f} ideal {entry.get('ideal', 0):4.1f}")
        if entry["load"]:
            text += f" load {error(entry['centre'], rs, offset):+.4f}"
        if verdicts:
            text += f" windows {' '.join(verdicts)}"
            verdicts = []
        if entry["events"]:
            text += " " + " ".join(entry["events"])
        print(text)


def valid_from(log):
    return next(n for n, entry in enumerate(log) if "LOCK" in entry["events"])


def summary(name, rs, offset, log, wrong):
    """One line for the case, and (qualified on the true lock, qualified on an alias, first LOCK)."""
    locks = [n for n, entry in enumerate(log) if "LOCK" in entry["events"]]
    last = log[-1]
    loop_error = error(last["loop"], rs, offset)
    on_alias = last["qualified"] and abs(loop_error) >= 1 / 8
    attempts = sum(1 for n in range(1, len(log))
                   if log[n]["state"] == ST_ACQ and log[n]["load"])
    narrow = sum(1 for n in range(1, len(log))
                 if log[n]["state"] == ST_NARROW and log[n - 1]["state"] != ST_NARROW)
    print(f"{name}: coarse at 4096 {error(log[4095]['coarse'], rs, offset):+.3f} Rs, "
          f"{f'LOCK at {locks[0]}' if locks else 'no LOCK'}, {attempts} windows, "
          f"{narrow} NARROW, ends in {STATE_NAMES[last['state']]}"
          f"{' qualified' if last['qualified'] else ''}, loop {loop_error:+.4f} Rs, "
          f"{wrong[0]} wrong of {wrong[1]} valid"
          f"{' from record ' + str(valid_from(log)) + ', at ' + ' '.join(map(str, wrong[2])) if wrong[0] else ''}")
    return bool(locks) and last["qualified"] and not on_alias, on_alias, locks[0] if locks else None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", help="name=modulation:offset kHz:gain:delay:degrees")
    parser.add_argument("--set", choices=sorted(SETS), default="512",
                        help="cases run when none are given")
    parser.add_argument("--seeds", default="1,2,3")
    parser.add_argument("--symbols", type=int, default=50000)
    parser.add_argument("--trials", default="",
                        help="comma-separated trial changes: " + ", ".join(
                            f"{name} ({text})" for name, text in TRIALS.items())
                        + f", or baseline for {BASELINE}")
    parser.add_argument("--tau512", type=lambda text: int(text, 0), default=0,
                        help="default ACQ gate radius of 512-QAM, raw UQ6.10 (23927 for 23.366)")
    parser.add_argument("--r3-shift", type=int, default=model.recovery.R3_AVERAGE_SHIFT,
                        help="time constant of the R3 average of 512-QAM, log2 of the jobs")
    parser.add_argument("--source", action="append", default=[], metavar="PREFIX:CH",
                        help="replay channel CH of a top-level log (+log=PREFIX) in place of the cases")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--trace", action="store_true", help="print every state change")
    parser.add_argument("--every", type=int, default=0, help="with --trace, also every N jobs")
    args = parser.parse_args()

    trials = set(filter(None, args.trials.replace("baseline", BASELINE).split(",")))
    unknown = trials - set(TRIALS)
    if unknown:
        parser.error(f"unknown trials {', '.join(sorted(unknown))}")
    cases = [(text, int(seed), args.symbols, trials, args.tau512, args.r3_shift)
             for text in args.cases or SETS[args.set] for seed in args.seeds.split(",")]
    runner = run_case
    if args.source:
        cases = [(text.rsplit(":", 1)[0], int(text.rsplit(":", 1)[1]), args.symbols, trials,
                  args.tau512, args.r3_shift) for text in args.source]
        runner = run_source
    qualified = aliased = wrong_total = 0
    times = []
    with Pool(args.jobs) as pool:
        for name, rs, offset, log, wrong in pool.imap(runner, cases):
            if args.trace:
                print(f"== {name}")
                trace(rs, offset, log, args.every)
            good, on_alias, first = summary(name, rs, offset, log, wrong)
            wrong_total += wrong[0]
            qualified += good
            aliased += on_alias
            if good:
                times.append(first)
    slowest = f", the slowest at {max(times)}" if times else ""
    print(f"{qualified} of {len(cases)} qualified a true lock within {args.symbols} symbols"
          f"{slowest}, {aliased} ended qualified on an alias, {wrong_total} wrong valid decisions")
    return 1 if aliased or wrong_total else 0


if __name__ == "__main__":
    sys.exit(main())
