#!/usr/bin/env python3
"""Pull-in of the 512-QAM ACQ loop from a window started at a set distance from the carrier.

The model channel runs from reset with one long ACQ window (no diagonal lock,
no missed window) up to the probe job, so the equalizer has had exactly the
CMA of the normal search by then. A window is then started at each distance
from the true carrier in turn, on a copy of that channel, with the ACQ gains,
gate and steady band of the trial, and the ACQ jobs to diagonal lock are
counted. With --narrow the copy runs on through NARROW to its lock window.
"""
import argparse
import copy
import os
import sys
from multiprocessing import Pool

import numpy as np

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)

from eq.echo_start_study import case_samples, channel_words, parse_case  # noqa: E402
from model.channel import Channel  # noqa: E402
from model.monitor import LOCK_THRESHOLD, lock_term  # noqa: E402
import model.recovery  # noqa: E402
from model.recovery import ST_ACQ, ST_NARROW, ST_TRACK  # noqa: E402

# 512-QAM cases of cross_echo_study.py, by echo (offset kHz, gain, delay, degrees)
CASES = {"t2m90": "qam512:0:0.316:0.5:-90", "t2p90": "qam512:0:0.316:0.5:90",
         "t2p90o": "qam512:30:0.316:0.5:90", "2t90": "qam512:-30:0.316:2:90",
         "2t270": "qam512:-30:0.316:2:270", "2t150": "qam512:30:0.294:2:150",
         "2t0": "qam512:30:0.316:2:0", "none": "qam512:0:0:0.5:0",
         "noneo": "qam512:-150:0:0.5:0"}
LONG_DWELL = 0xFFFF  # DWELL of the run up to the probe, so ACQ never ends
RECOMMENDED_DWELL = 1024


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def acq_profile(word, kp, ki):
    """The profile word with its ACQ Kp and Ki replaced where given."""
    if kp is not None:
        word = (word & ~0x1F) | kp
    if ki is not None:
        word = (word & ~(0x1F << 5)) | (ki << 5)
    return word


def prepare(case, seed, probe, symbols):
    """The channel at the probe job and the samples left, with the true carrier in carrier units."""
    name, mod, offset, echo = parse_case(f"{case}={CASES[case]}")
    rs = 7.0e6
    samples, sent = case_samples(rs, mod, offset, echo, 40.0, seed, symbols)
    words = dict(channel_words(mod, rs))
    words["dwell"] = (words["dwell"] & 0xFFFF0000) | LONG_DWELL
    channel = Channel(0, words)
    used = 0
    while len(channel.records) < probe:
        channel.push(*samples[used])
        used += 1
    return channel, samples[used:], offset / rs


def error(value, carrier):
    return ((signed32(value) / 2**32 - carrier) + 0.5) % 1 - 0.5


def probe_window(channel, samples, carrier, distance, trial, jobs, window, narrow):
    """Starts a window distance Rs from the carrier and runs it. Returns the probe's figures."""
    channel = copy.deepcopy(channel)
    recovery = channel.recovery
    channel.settings["recovery"]["dwell"] = RECOMMENDED_DWELL
    channel.settings["monitor"]["dwell"] = RECOMMENDED_DWELL
    profile = channel.settings["profile"]
    profiles = list(channel.globals["profiles"])
    profiles[profile] = acq_profile(profiles[profile], trial.get("kp"), trial.get("ki"))
    channel.globals["profiles"] = tuple(profiles)
    if trial.get("tau"):
        channel.settings["carrier"]["tau_acq"] = trial["tau"]
    model.recovery.STEADY = trial.get("steady", 1 << 21)
    model.recovery.AVERAGE_SHIFT = trial.get("average", 6)
    model.recovery.KEPT_ACQ_SHIFT = 16  # the probe, not the bound, ends the window
    recovery.state = ST_ACQ
    recovery.load = True
    recovery.centre = int(round((carrier + distance) * 2**32)) & 0xFFFFFFFF
    recovery.count = recovery.timer = 0
    recovery.pending = model.recovery.LOAD_KEEP
    start = len(channel.records)
    errors, states = [], []
    used = 0
    narrow_at = verdict = None
    terms = []  # fourth-power terms of the NARROW jobs
    mod = channel.settings["mod"]
    while len(channel.records) - start < jobs and used < len(samples):
        channel.push(*samples[used])
        used += 1
        while len(errors) < len(channel.records) - start:
            errors.append(error(channel.status["loop_freq"], carrier))
            state = channel.trace[-1][1]
            states.append(state)
            n = len(states) - 1
            if narrow_at is None and state == ST_NARROW:
                narrow_at = n + 1
                if not narrow:
                    break
            if channel.trace[-1][0] == ST_NARROW and len(terms) < 8192:
                record = channel.records[-1]
                terms.append(lock_term((record["dec_i"], record["dec_q"]),
                                       (record["err_i"], record["err_q"]), mod))
            if narrow_at is not None and state != ST_NARROW:
                verdict = "pass" if state == ST_TRACK else "fail"
        if (narrow_at is not None and not narrow) or verdict is not None:
            break
        if narrow_at is None and len(errors) >= window:
            break
    errors = np.array(errors)
    near = np.abs(errors) < 0.001
    reached = int(np.argmax(near)) if near.any() else None
    # The lock sums of the first and second 4,096 NARROW jobs and of all 8,192, on a window
    # of 4,096 and of 8,192 jobs, against the threshold
    threshold = LOCK_THRESHOLD[mod]
    sums = None
    if len(terms) == 8192:
        sums = (sum(term >> 12 for term in terms[:4096]) / threshold,
                sum(term >> 12 for term in terms[4096:]) / threshold,
                sum(term >> 13 for term in terms) / threshold)
    return {"narrow": narrow_at, "verdict": verdict, "reached": reached, "sums": sums,
            "final": float(errors[-1]), "at_narrow": float(errors[narrow_at - 1]) if narrow_at
            else None, "near": float(near[:4096].mean()),
            "spread": float(np.std(errors[1024:4096])) if len(errors) > 2048 else None}


def parse_trial(text):
    trial = {}
    for item in filter(None, text.split(",")):
        key, value = item.split("=")
        trial[key] = int(value, 0)
    return trial


def run(job):
    case, seed, probe, distances, trials, window, narrow = job
    jobs = window + (9000 if narrow else 0)
    channel, samples, carrier = prepare(case, seed, probe, probe + jobs + 64)
    out = []
    for label, trial in trials:
        for distance in distances:
            out.append((label, distance, probe_window(channel, samples, carrier, distance, trial,
                                                      jobs, window, narrow)))
    return case, seed, probe, out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", help=", ".join(CASES))
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--probes", default="8200,20500", help="jobs at which the windows start")
    parser.add_argument("--distances", default="0,0.002,-0.002,0.004,-0.004,0.008,-0.008",
                        help="window centre less the carrier, in Rs")
    parser.add_argument("--trial", action="append", default=[],
                        help="LABEL:kp=N,ki=N,tau=N,steady=N,average=N, the ACQ gains, the ACQ "
                        "gate radius (UQ6.10), the steady band and average shift; repeatable")
    parser.add_argument("--window", type=int, default=8192, help="ACQ jobs the probe runs at most")
    parser.add_argument("--narrow", action="store_true",
                        help="run on through NARROW to the verdict of the lock window")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    trials = [(text.split(":")[0], parse_trial(text.split(":", 1)[1] if ":" in text else ""))
              for text in args.trial] or [("built", {})]
    distances = [float(text) for text in args.distances.split(",")]
    work = [(case, int(seed), int(probe), distances, trials, args.window, args.narrow)
            for case in args.cases or ["2t90", "2t270", "t2m90", "none"]
            for seed in args.seeds.split(",") for probe in args.probes.split(",")]
    totals = {}
    with Pool(args.jobs) as pool:
        for case, seed, probe, out in pool.imap(run, work):
            for label, distance, result in out:
                narrow = result["narrow"]
                within = narrow is not None and narrow <= 4 * RECOMMENDED_DWELL
                count = totals.setdefault((label, abs(distance)), [0, 0])
                count[0] += within
                count[1] += 1
                text = (f"{case} seed {seed} job {probe} {label} {distance:+.4f}: "
                        f"NARROW {narrow if narrow else 'none'}")
                if narrow:
                    text += f" at {result['at_narrow']:+.4f}"
                if result["verdict"]:
                    text += f" lock window {result['verdict']}"
                if result["sums"]:
                    text += " (sums {:+.2f} {:+.2f}, {:+.2f})".format(*result["sums"])
                reached = result["reached"]
                text += (f", within 0.001 Rs from job {reached if reached is not None else 'none'}"
                         f" ({100 * result['near']:.0f}% of the first 4096), ends {result['final']:+.4f}")
                if result["spread"] is not None:
                    text += f", rms {result['spread']:.4f}"
                print(text, flush=True)
    for (label, distance), (within, runs) in sorted(totals.items()):
        print(f"{label} {distance:.4f} Rs: diagonal lock within 4 x DWELL in {within} of {runs}")


if __name__ == "__main__":
    main()
