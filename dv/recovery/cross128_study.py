#!/usr/bin/env python3
"""Replays one channel of a top-level log up to a chosen job, then runs trial rules from there.

Each trial replays the channel with the model's rules up to that job, so the
runs differ only from there on. Blocks of jobs give the controller's state,
the loop frequency against the carrier, the MER, the FFE MER with an ideal
carrier and the slicer MER against the sent symbols.
"""
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)

from eq.echo_start_study import ideal_mer  # noqa: E402
from model.channel import hold_back  # noqa: E402
from model.eq import EQ_CMA, EQ_DD, EQ_FINE, EQ_FREEZE, EQ_GATED  # noqa: E402
import model.eq  # noqa: E402
import model.recovery  # noqa: E402
from model.recovery import STATE_NAMES  # noqa: E402
from recovery.cross_echo_study import (StudyChannel, error, load_source,  # noqa: E402
                                       wrong_decisions)
from toprec.channel_replay import first_difference  # noqa: E402

MODE_NAMES = {EQ_FREEZE: "FREEZE", EQ_CMA: "CMA", EQ_DD: "DD", EQ_GATED: "GATED", EQ_FINE: "FINE"}
RS = 7.0e6

# Trial rules, each a change of the model's controller or equalizer settings
# Every trial but the first three takes the hand-over of 128-QAM out again, so that it changes
# the TRACK entry that the channel had before
TRIALS = {
    "built": "the model as it stands, 128-QAM entering TRACK on its NARROW average through the "
             "hand-over",
    "handover_only": "the hand-over on 128-QAM, with no centre load at TRACK entry",
    "centre_only": "128-QAM loads its NARROW average as the centre at TRACK entry, with no hand-over",
    "no_handover": "128-QAM enters TRACK with the loop's own frequency and no hand-over",
    "gated": "128-QAM starts TRACK with 2,000 jobs of the gated phase",
    "dd_slow": "DD steps 9 and 10 (EQ_STEP 0x7000CA98)",
    "dd_slower": "DD steps 10 and 11 (EQ_STEP 0x7000CBA8)",
    "no_fast": "no fast DFE step after CMA",
}
WITH_HANDOVER = ("built", "handover_only", "centre_only")


class ModeChannel(StudyChannel):
    def job(self, mid, ontime):
        super().job(mid, ontime)
        self.log[-1]["mode"] = MODE_NAMES[self.equalizer.mode]


def apply_trial(name, channel):
    if name not in WITH_HANDOVER:
        model.recovery.TRACK_CENTRE = (6,)
    if name == "handover_only":
        recovery = channel.recovery
        decide = recovery.decide

        def unloaded(pair, inputs, cfg, eq_phase=0, mod=0):
            before = recovery.state
            out = decide(pair, inputs, cfg, eq_phase, mod)
            if before == model.recovery.ST_NARROW and recovery.state == model.recovery.ST_TRACK:
                recovery.load = False
            return out

        recovery.decide = unloaded
    if name == "centre_only":
        model.recovery.HANDOVER_JOBS = 0
    if name == "gated":
        model.recovery.GATED_DEFAULT[4] = 125
    if name == "dd_slow":
        channel.globals["eq_step"] = 0x7000CA98
    if name == "dd_slower":
        channel.globals["eq_step"] = 0x7000CBA8
    if name == "no_fast":
        model.eq.DFE_FAST = (0,) * 8


def run_to(channel, samples, start, jobs):
    """Pushes samples from start until the channel has run the given number of jobs."""
    n = start
    while len(channel.records) < jobs and n < len(samples):
        channel.push(*samples[n])
        n += 1
    return n


def slicer_mer(records, sent, first, last, window):
    """Slicer input against the sent symbols per window, with lag and gain fitted per window."""
    q = np.array([complex(r["eq_i"], r["eq_q"]) for r in records[first:last]])
    ref_all = sent[:, 0] + 1j * sent[:, 1]
    out = []
    for start in range(0, len(q) - window + 1, window):
        part = q[start:start + window]
        best = None
        for lag in range(-40, 40):
            lo = first + start - lag
            if lo < 0 or lo + window > len(ref_all):
                continue
            ref = ref_all[lo:lo + window]
            score = abs(np.vdot(ref, part))
            if best is None or score > best[0]:
                best = (score, ref)
        ref = best[1]
        gain = np.vdot(ref, part) / np.vdot(ref, ref).real
        noise = max(np.mean(abs(part - gain * ref) ** 2), 1e-9)
        mer = 10 * np.log10(abs(gain) ** 2 * np.mean(abs(ref) ** 2) / noise)
        turn = (np.degrees(np.angle(gain)) + 45) % 90 - 45
        out.append((mer, turn))
    return out


def run_trial(case):
    prefix, ch, snap_job, trial, symbols, window = case
    samples, sent, design, words, offset = load_source(prefix, ch)
    channel = ModeChannel(ch, words, set())
    n = run_to(channel, samples, 0, snap_job)
    apply_trial(trial, channel)
    run_to(channel, samples, n, symbols)
    sent2 = np.stack((sent.real, sent.imag), axis=1).astype(np.int64)
    ideal_mer(channel.log, sent2, offset / RS)
    modes = [channel.log[k].get("mode") for k in range(len(channel.log))]
    blocks = slicer_mer(channel.records, sent2, snap_job, len(channel.records), window)
    lines = []
    for b, (mer, turn) in enumerate(blocks):
        k = snap_job + b * window
        entry = channel.log[k]
        end = channel.log[k + window - 1]
        states = sorted({STATE_NAMES[channel.log[j]["state"]] for j in range(k, k + window)})
        events = sorted({e for j in range(k, k + window) for e in channel.log[j]["events"]})
        lines.append(f"  jobs {k:6d} {'/'.join(states):14s} {modes[k] or '':6s} loop "
                     f"{error(entry['loop'], RS, offset) * RS:+6.0f} to {error(end['loop'], RS, offset) * RS:+6.0f} Hz, "
                     f"MER {min(channel.log[j]['mer'] for j in range(k, k + window)) / 256:4.1f} to "
                     f"{max(channel.log[j]['mer'] for j in range(k, k + window)) / 256:4.1f}, "
                     f"FFE {entry.get('ideal', 0):5.1f}, slicer {mer:5.1f} dB, turn {turn:+5.1f} "
                     f"{' '.join(events)}")
    locks = [k for k, entry in enumerate(channel.log) if "LOCK" in entry["events"]]
    wrong = wrong_decisions(hold_back(channel.records, removed=False), sent2)
    found = first_difference(hold_back(channel.records, removed=False), design)
    same = ", the design's records" if found is None else f", differs from the design at {found[0]}"
    head = (f"{os.path.basename(prefix)} channel {ch}, {trial}: "
            f"{'LOCK at ' + str(locks[0]) if locks else 'no LOCK'}, ends in "
            f"{STATE_NAMES[channel.log[-1]['state']]}, {wrong[0]} wrong of {wrong[1]} valid{same}")
    return head, lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("source", help="PREFIX:CH of a top-level log (+log=PREFIX)")
    parser.add_argument("--at", type=int, required=True, help="job from which the trials run")
    parser.add_argument("--trials", default="built", help=", ".join(
        f"{name} ({text})" for name, text in TRIALS.items()))
    parser.add_argument("--symbols", type=int, default=50000)
    parser.add_argument("--window", type=int, default=512)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    prefix, ch = args.source.rsplit(":", 1)
    trials = args.trials.split(",")
    unknown = set(trials) - set(TRIALS)
    if unknown:
        parser.error(f"unknown trials {', '.join(sorted(unknown))}")
    cases = [(prefix, int(ch), args.at, trial, args.symbols, args.window) for trial in trials]
    with Pool(args.jobs, maxtasksperchild=1) as pool:
        for head, lines in pool.imap(run_trial, cases):
            print(head)
            print("\n".join(lines))


if __name__ == "__main__":
    main()
