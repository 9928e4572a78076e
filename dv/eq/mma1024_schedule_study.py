#!/usr/bin/env python3
import argparse
import copy
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from model import eq as eq_model  # noqa: E402
from model import recovery as recovery_model  # noqa: E402
from model.channel import Channel, hold_back  # noqa: E402
from model.recovery import DD_FINE, DD_FULL, DD_GATED_DFE, DD_MMA, STATE_NAMES  # noqa: E402
import echo_start_study as study  # noqa: E402
from cma_echo_study import case_of, random_cases, synthesize  # noqa: E402

TRACK = STATE_NAMES.index("TRACK")
MODE_NAMES = {eq_model.EQ_FREEZE: "freeze", eq_model.EQ_CMA: "cma", eq_model.EQ_DD: "dd",
              eq_model.EQ_GATED: "gated", eq_model.EQ_FINE: "fine", eq_model.EQ_MMA: "mma",
              eq_model.EQ_GATED_DFE: "gated_dfe"}
PHASE_NAMES = {DD_MMA: "MMA", DD_GATED_DFE: "GATED_DFE", DD_FULL: "DD", DD_FINE: "FINE"}
FIT = 256  # jobs per fit of the FFE output to the sent symbols
LAGS = range(-12, 12)


class TrialEqualizer(eq_model.Equalizer):
    """EQ_GATED_DFE as the trial sets it. The DFE takes shift gdfe for the phase's first
    gdfe_switch jobs and gdfe_late after them (g for the DD shift). The FFE takes gffe_err: gated
    (as built), mma (e_mma rotated back, which the carrier then returns in place of e) or hold,
    at shift gffe (cma for the CMA step)."""

    trial = {}
    gated_dfe_jobs = 0

    def back_error(self, q, err):
        if self.mode == eq_model.EQ_GATED_DFE and self.trial.get("gffe_err") == "mma":
            self.e_mma = eq_model.mma_error(q)
            return self.e_mma
        return super().back_error(q, err)

    def finish(self, decision, err, err_ffe, mod, eq_diverge):
        diverged = super().finish(decision, err, err_ffe, mod, eq_diverge)
        cma_step = max(min((self.eq_step & 0xF) + eq_model.CMA_STEP_ADD[mod], eq_model.STEP_MAX), 0)
        if self.mode != eq_model.EQ_GATED_DFE:
            self.gated_dfe_jobs = 0
            if self.mode == eq_model.EQ_MMA and "mma_dfe" in self.trial:
                self.mu_d = self.trial["mma_dfe"]
            return diverged
        self.gated_dfe_jobs += 1
        shift = self.trial.get("gdfe", eq_model.MMA_DFE_STEP)
        if self.gated_dfe_jobs > self.trial.get("gdfe_switch", 1 << 30):
            shift = self.trial["gdfe_late"]
        if shift == "g":
            shift = eq_model.dd_steps(self.eq_step, mod)[1]
        self.mu_d = shift
        ffe = self.trial.get("gffe_err", "gated")
        if ffe == "mma":
            self.s = err_ffe
        elif ffe == "hold":
            self.s = (0, 0)
        if "gffe" in self.trial:
            self.mu_s = cma_step if self.trial["gffe"] == "cma" else self.trial["gffe"]
        elif ffe == "mma":
            self.mu_s = cma_step
        return diverged


class TrialRecovery(recovery_model.Recovery):
    """The phase lengths of an attempt that started TRACK in the multimodulus phase as the trial
    sets them (mma, gated and dwell in TRACK jobs), every other attempt as the design. With
    mma_window:0 a failed lock window in the multimodulus phase does not end the attempt."""

    trial = {}
    flagged = False

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        before = self.state
        if self.trial.get("mma_window", 1) == 0 and before == TRACK and self.eq_phase == DD_MMA:
            inputs = dict(inputs, lock_fail=False)
        word = eq_phase
        if self.flagged or before != TRACK:
            word = self.flagged_word(eq_phase, mod)
        unit = recovery_model.MMA_UNIT
        if "mma" in self.trial:
            recovery_model.MMA_UNIT = self.trial["mma"]
        try:
            result = super().decide(pair, inputs, cfg, word, mod)
        finally:
            recovery_model.MMA_UNIT = unit
        if self.state != TRACK:
            self.flagged = False
        elif before != TRACK:
            self.flagged = self.eq_phase == DD_MMA
        return result

    def flagged_word(self, eq_phase, mod):
        gated, dwell = recovery_model.phase_lengths(eq_phase, mod)
        if "gated" in self.trial:
            gated = self.trial["gated"] // 16
        if "dwell" in self.trial:
            dwell = self.trial["dwell"] // 16
        mma = ((eq_phase >> 28) & 0xF) or recovery_model.MMA_DEFAULT
        if "mma" in self.trial:
            mma = 1
        return (eq_phase & 0x0F000000) | (mma << 28) | (dwell << 12) | gated


class TrialChannel(Channel):
    """The model channel with the trial's equalizer and controller, and a trace of each job."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.equalizer = TrialEqualizer(self.globals["eq_anchor"])
        self.recovery = TrialRecovery()
        self.log = []  # (state, mode, MER, phase, phase count, y)

    def job(self, mid, ontime):
        super().job(mid, ontime)
        self.log.append((self.trace[-1][1], self.equalizer.mode, self.status["mer"] / 256,
                         self.recovery.eq_phase, self.recovery.phase_count,
                         complex(*self.equalizer.y)))

    def set_trial(self, trial):
        self.equalizer.trial = trial
        self.recovery.trial = trial

    def flagged_entry(self):
        return bool(self.log) and self.log[-1][0] == TRACK and self.recovery.eq_phase == DD_MMA


def parse_trial(text):
    """name=key:value;key:value, the values integers where they are numbers."""
    name, _, body = text.partition("=")
    trial = {}
    for item in filter(None, body.split(";")):
        key, value = item.split(":")
        trial[key] = int(value) if value.isdigit() else value
    return name, trial


def case_stream(spec, esn0, symbols):
    """Samples, sent symbols (x512), channel number, channel words and offset (Hz) of a case."""
    if spec.startswith("replay:"):
        from toprec.channel_replay import find_skip, read_log
        _, prefix, ch = spec.split(":")
        samples, sent, design, words, offset = read_log(prefix, int(ch))
        skip = find_skip(samples, design, words, int(ch), 400)
        if skip is None:
            raise RuntimeError(f"{spec}: the design's first records were not found")
        return samples[skip:], sent * 512, int(ch), words, offset
    mod = 7
    offset_khz, gain, delay, degrees, seed = case_of_seeded(spec)
    samples, sent = synthesize(mod, offset_khz, gain, delay, degrees, esn0, seed, symbols, 7e6)
    return samples, sent * 512, 0, study.channel_words(mod, 7e6), offset_khz * 1e3


def case_of_seeded(spec):
    name, _, seed = spec.rpartition("@")
    offset_khz, gain, delay, degrees = case_of(name)
    return offset_khz, gain, delay, degrees, int(seed)


def fitted(values, sent, first, last, lags):
    """The sent symbols at the best lag over jobs first to last, and the complex gain from them
    to values."""
    part = values[first:last]
    lag = max((k for k in lags if first - k >= 0 and last - k <= len(sent)),
              key=lambda k: abs(np.vdot(sent[first - k:last - k], part)))
    ref = sent[first - lag:last - lag]
    return ref, np.vdot(ref, part) / np.vdot(ref, ref).real


def ideal(outputs, sent, n):
    """MER of the FFE output over the FIT jobs before job n with a complex gain fitted."""
    ref, gain = fitted(outputs, sent, n - FIT, n, LAGS)
    error = outputs[n - FIT:n] - gain * ref
    return 10 * math.log10(np.mean(np.abs(gain * ref) ** 2) / np.mean(np.abs(error) ** 2))


def summary(channel, sent, every):
    """First valid record, counts, TRACK spans with their phases, and the trace."""
    log = channel.log
    records = hold_back(channel.records)
    decisions = np.array([r["dec_i"] + 1j * r["dec_q"] for r in records])
    valid = np.nonzero([r["valid"] for r in records])[0]
    outputs = np.array([entry[5] for entry in log]) * np.exp(channel.spin * np.arange(len(log)))
    lines = []
    states = [entry[0] for entry in log]
    for n, state in enumerate(states):
        if state != TRACK or (n and states[n - 1] == TRACK):
            continue
        end = next((m for m in range(n, len(states)) if states[m] != TRACK), len(states))
        phases = [f"{PHASE_NAMES.get(log[m][3], log[m][3])}@{m}" for m in range(n, end)
                  if m == n or log[m][3] != log[m - 1][3]]
        ending = "run end" if end == len(states) else STATE_NAMES[states[end]]
        lines.append(f"  TRACK {n}+{end - n} to {ending}, ideal {ideal(outputs, sent, n):.1f} dB at "
                     f"entry, phases {' '.join(phases)}")
    first = wrong = None
    text = "no valid record"
    if len(valid):
        tail = valid[-min(len(valid), 500):]
        _, lag, turn = max((np.mean(decisions[tail] * 1j ** turn * 512 == sent[tail - lag]), lag, turn)
                           for lag in range(-64, 64) for turn in range(4)
                           if tail[0] - lag >= 0 and tail[-1] - lag < len(sent))
        inside = valid[valid - lag < len(sent)]
        bad = inside[decisions[inside] * 1j ** turn * 512 != sent[inside - lag]]
        first, wrong = int(valid[0]), len(bad)
        q = np.array([r["eq_i"] + 1j * r["eq_q"] for r in records])
        reference = sent[inside - lag]
        mer = 10 * math.log10(np.mean(np.abs(reference) ** 2)
                              / np.mean(np.abs(q[inside] * 1j ** turn - reference) ** 2))
        text = (f"valid from {first}, {len(valid)} valid, {wrong} wrong"
                + (f" at {', '.join(str(n) for n in bad[:6])}" if wrong else "")
                + f", MER {mer:.2f} dB over the valid records")
    if every:
        lines.extend(trace(channel, records, sent, every))
    return first, wrong, text, lines


def trace(channel, records, sent, every):
    """Per window of TRACK jobs: modes, FFE fitted, slicer against the sent symbols, decisions
    right, mean MER."""
    log = channel.log
    outputs = np.array([entry[5] for entry in log]) * np.exp(channel.spin * np.arange(len(log)))
    q = np.array([r["eq_i"] + 1j * r["eq_q"] for r in channel.records])
    decided = np.array([r["dec_i"] + 1j * r["dec_q"] for r in channel.records]) * 512
    lines = []
    for first in range(every, len(log) - every + 1, every):
        last = first + every
        if not any(entry[0] == TRACK for entry in log[first:last]):
            continue
        ref, gain = fitted(q, sent, first, last, range(-64, 64))
        error = q[first:last] / gain * abs(gain) - ref
        slicer = 10 * math.log10(np.mean(np.abs(ref) ** 2) / np.mean(np.abs(error) ** 2))
        turn = 1j ** round(np.angle(gain) / (np.pi / 2))
        right = np.mean(decided[first:last] == turn * ref)
        modes = sorted({MODE_NAMES[entry[1]] for entry in log[first:last]})
        lines.append(f"  window {first}: {'/'.join(modes)}, FFE {ideal(outputs, sent, last):.1f}, "
                     f"slicer {slicer:.1f}, turn {math.degrees(np.angle(gain / turn)):+.2f} deg, "
                     f"right {right:.3f}, MER {np.mean([entry[2] for entry in log[first:last]]):.1f}")
    return lines


def run(job):
    """The design up to the first flagged TRACK entry, then each trial from that job on."""
    spec, trials, esn0, symbols, every = job
    samples, sent, ch, words, offset = case_stream(spec, esn0, symbols)
    channel = TrialChannel(ch, words)
    channel.spin = -2j * np.pi * offset / 7e6
    used = len(samples)
    for n, (x_i, x_q) in enumerate(samples):
        channel.push(x_i, x_q)
        if channel.flagged_entry():
            used = n + 1
            break
    results = []
    for name, trial in trials:
        branch = copy.deepcopy(channel)
        branch.set_trial(trial)
        branch.run(samples[used:])
        results.append((name,) + summary(branch, sent, every))
        if used == len(samples):
            # Never flagged, so every trial runs as the design
            break
    return spec, used < len(samples), results


def cases_of(texts):
    specs = []
    for text in texts:
        if text.startswith("random:"):
            # The 2T echoes of a draw of the bench's random echo start, strong enough to flag
            _, count, seed, floor = text.split(":")
            specs.extend(f"{name}@{seed}" for name in random_cases(int(count), int(seed))
                         if name.split(":")[1] == "2" and float(name.split(":")[2]) >= float(floor))
        else:
            specs.append(text)
    return specs


def main():
    parser = argparse.ArgumentParser(
        description="Schedules of the multimodulus phase and the gated phase with the DFE on "
        "flagged 1024-QAM entries, tried in the model channel from its first flagged TRACK entry.")
    parser.add_argument("cases", nargs="+",
                        help="NAME@SEED (a case of cma_echo_study or echo:DELAY:GAIN:DEGREES:KHZ), "
                        "random:COUNT:SEED:MIN_GAIN for the 2T echoes of a random draw, or "
                        "replay:PREFIX:CH for a channel of a top-level log (+log=PREFIX)")
    parser.add_argument("--trial", action="append", default=[],
                        help="NAME=KEY:VALUE;... with keys mma, gated, dwell (TRACK jobs of an "
                        "attempt that started in the multimodulus phase), gdfe, gdfe_late, "
                        "gdfe_switch (DFE shift of EQ_GATED_DFE, g for the DD shift), gffe_err "
                        "(gated, mma or hold) and gffe (its FFE shift, cma for the CMA step), "
                        "mma_dfe (the DFE shift of EQ_MMA) and mma_window (0 keeps the attempt "
                        "through a failed lock window of the multimodulus phase)")
    parser.add_argument("--esn0", type=float, default=40.0)
    parser.add_argument("--symbols", type=int, default=50000)
    parser.add_argument("--trace", type=int, default=0, help="trace per window of N TRACK jobs")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    trials = [("design", {})] + [parse_trial(text) for text in args.trial]
    jobs = [(spec, trials, args.esn0, args.symbols, args.trace) for spec in cases_of(args.cases)]
    with Pool(args.jobs) as pool:
        for spec, flagged, results in pool.imap(run, jobs):
            print(f"{spec}: " + ("flagged" if flagged else "never flagged, every trial as the design"))
            for name, first, wrong, text, lines in results:
                print(f" {name}: {text}")
                for line in lines:
                    print(line)
            sys.stdout.flush()


if __name__ == "__main__":
    main()
