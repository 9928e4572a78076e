#!/usr/bin/env python3
"""Diagonal lock behind an echo from the start at low symbol rates, in the channel model.

Each case runs from reset at a chosen symbol rate. The line of a case gives
the ACQ windows, the longest steady run of each and the job-to-job spread of
LOOP_FREQ, against the band that diagonal lock asks for.
"""
import argparse
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)

from eq.echo_start_study import (case_samples, channel_words, ideal_mer,  # noqa: E402
                                  parse_case)
from model import gen_case  # noqa: E402
from model.channel import Channel  # noqa: E402
import model.recovery  # noqa: E402
from model.recovery import CROSS, KEPT_ACQ_SHIFT, STATE_NAMES, Recovery  # noqa: E402
from model.channel import hold_back  # noqa: E402
from recovery.cross_echo_study import wrong_decisions  # noqa: E402
from toprec.channel_replay import read_log, find_skip  # noqa: E402

ST_ACQ, ST_NARROW, ST_TRACK = (STATE_NAMES.index(name) for name in ("ACQ", "NARROW", "TRACK"))
TURN = 2**32


def signed32(value):
    value &= 0xFFFFFFFF
    return value - TURN if value >> 31 else value


class RecentreRecovery(Recovery):
    """Trial rule: a square-constellation window that has run 4 x DWELL ACQ jobs with no
    diagonal lock, and whose centre lies more than FREQ_WINDOW from the present COARSE_FREQ,
    starts again on that estimate. The search keeps its place and no attempt is counted."""

    def __init__(self, freq_window):
        super().__init__()
        self.freq_window = freq_window

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        before = self.state
        out = super().decide(pair, inputs, cfg, eq_phase, mod)
        bound = max(cfg["dwell"], 1) << KEPT_ACQ_SHIFT
        if (mod not in CROSS and before == ST_ACQ and out["state"] == ST_ACQ and not self.kept
                and not out["events"] and not self.load and self.timer == bound):
            apart = signed32(inputs["coarse_freq"] - self.centre)
            if abs(apart) > self.freq_window:
                self.coarse = self.centre = inputs["coarse_freq"] & 0xFFFFFFFF
                self.load = True
                self.timer = self.count = 0
        return out


def turned(pair, angle):
    value = complex(*pair) * np.exp(1j * angle)
    return (int(round(value.real)), int(round(value.imag)))


class StudyChannel(Channel):
    """Logs every job. A Gardner source other than none gives the detector samples turned
    back by a carrier frequency, the true offset or the carrier's COARSE_FREQ."""

    def __init__(self, ch, words, globals_=None, gardner="none", offset=0.0, recentre=False):
        super().__init__(ch, words, globals_)
        self.log = []
        if recentre:
            self.recovery = RecentreRecovery(self.settings["carrier"]["freq_window"])
        self.gardner = gardner
        self.offset = offset
        if gardner != "none":
            timing = self.samplepath.timing
            step = timing.step

            def turned_step(*args, **kwargs):
                # Re{M conj(P) e^(-j phi) - M conj(y) e^(j phi)}, phi = pi f T, from M and P alone
                phi = math.pi * self.frequency()
                mid, previous = timing.mid, timing.previous
                timing.mid, timing.previous = turned(mid, phi), turned(previous, 2 * phi)
                turned_mid, turned_previous = timing.mid, timing.previous
                out = step(*args, **kwargs)
                if timing.mid is turned_mid:
                    timing.mid = mid
                if timing.previous is turned_previous:
                    timing.previous = previous
                return out

            timing.step = turned_step

    def frequency(self):
        if self.gardner == "offset":
            return self.offset
        if self.status is None:
            return 0.0
        return signed32(self.status["coarse_freq"]) / TURN

    def job(self, mid, ontime):
        super().job(mid, ontime)
        recovery, timing = self.recovery, self.samplepath.timing
        self.log.append({"state": self.trace[-1][1], "events": self.trace[-1][2],
                         "loop": signed32(self.status["loop_freq"]),
                         "coarse": signed32(self.status["coarse_freq"]),
                         "count": recovery.count, "mer": self.status["mer"],
                         "mode": self.equalizer.mode, "timing_lock": ontime["timing_lock"],
                         "timing": timing.integrator, "pinned": self.carrier.pin != 0,
                         "centre": signed32(recovery.centre), "load": recovery.load,
                         "y": self.equalizer.y})


def error(value, rs, offset):
    """Carrier-unit frequency less the offset, in Rs."""
    return ((value / TURN - offset / rs) + 0.5) % 1 - 0.5


def windows(log):
    """(first job, last job) of every stay in ACQ."""
    found, start = [], None
    for n, entry in enumerate(log):
        if entry["state"] == ST_ACQ and (start is None):
            start = n
        if start is not None and (entry["state"] != ST_ACQ or n == len(log) - 1):
            found.append((start, n))
            start = None
    return found


def trace(rs, offset, log, every):
    """State changes, events and every N-th job."""
    lines = []
    for n, entry in enumerate(log):
        changed = n and (entry["state"] != log[n - 1]["state"] or entry["events"])
        if not (changed or entry["load"] or (every and n % every == 0)):
            continue
        lines.append(f"    {n:6d} {STATE_NAMES[entry['state']]:7s} {' '.join(entry['events']) or '-':10s} "
                     f"loop {error(entry['loop'], rs, offset):+.5f} Rs, coarse "
                     f"{error(entry['coarse'], rs, offset):+.4f} Rs, count {entry['count']:5d}, "
                     f"MER {entry['mer'] / 256:4.1f} dB, ideal {entry.get('ideal', 0):4.1f} dB, timing "
                     f"{entry['timing']:+7d} lock {int(entry['timing_lock'])}, pinned {int(entry['pinned'])}"
                     + (f", load {error(entry['centre'], rs, offset):+.4f} Rs" if entry["load"] else ""))
    return lines


def describe(name, rs, offset, log, band, every=0, wrong=(0, 0, [])):
    loop = np.array([entry["loop"] for entry in log], dtype=np.int64)
    lines = [name] + (trace(rs, offset, log, every) if every else [])
    settle = next((n for n, entry in enumerate(log) if entry["state"] == ST_ACQ), len(log)) - 1
    if settle > 0:
        lines.append(f"  last SETTLE job {settle}: coarse {error(log[settle]['coarse'], rs, offset):+.4f} Rs, "
                     f"ideal MER {log[settle].get('ideal', 0):.1f} dB, largest timing integrator "
                     f"{max(abs(entry['timing']) for entry in log[:settle + 1])}")
    for first, last in windows(log):
        counts = [log[n]["count"] for n in range(first, last)]
        part = loop[first:last]
        step = np.diff(part)
        far = np.abs(part[1:] - part[0:-1])
        # Spread of LOOP_FREQ about its 256-job mean, which the steady band must hold for DWELL jobs
        tail = part[len(part) // 2:]
        spread = np.std(tail) / TURN if len(tail) > 1 else 0
        ideal = [log[n].get("ideal", 0) for n in range(first, last)]
        lines.append(
            f"  ACQ {first:6d} to {last:6d} ({STATE_NAMES[log[last]['state']]}): loop "
            f"{error(loop[first], rs, offset):+.4f} to {error(loop[last - 1], rs, offset):+.4f} Rs, "
            f"longest steady run {max(counts) if counts else 0}, spread {spread * 1024:.2f} x Rs/1024, "
            f"job step rms {np.std(step) / TURN * 1024:.3f} x Rs/1024, beyond band "
            f"{np.mean(far >= band) * 100:.1f}% of jobs, MER {log[last - 1]['mer'] / 256:.1f} dB, "
            f"ideal {np.mean(ideal[-512:]) if ideal else 0:.1f} dB, timing lock "
            f"{np.mean([log[n]['timing_lock'] for n in range(first, last)]) * 100:.0f}%, timing "
            f"integrator rms {np.std([log[n]['timing'] for n in range(first, last)]):.0f}")
    locks = [n for n, entry in enumerate(log) if "LOCK" in entry["events"]]
    lines.append(f"  {'LOCK at ' + str(locks[0]) if locks else 'no LOCK'}, ends in "
                 f"{STATE_NAMES[log[-1]['state']]}, loop {error(loop[-1], rs, offset):+.5f} Rs, "
                 f"{wrong[0]} wrong of {wrong[1]} valid decisions")
    return "\n".join(lines)


def run_case(case):
    text, rs, seed, symbols, esn0, globals_, every, gardner, recentre = case
    name, mod, offset, echo = parse_case(text)
    samples, sent = case_samples(rs, mod, offset, echo, esn0, seed, symbols)
    channel = StudyChannel(0, channel_words(mod, rs), globals_, gardner, offset / rs, recentre)
    channel.run(samples)
    ideal_mer(channel.log, sent, offset / rs)
    band = model.recovery.STEADY if mod in CROSS else model.recovery.SQUARE_STEADY
    wrong = wrong_decisions(hold_back(channel.records, removed=False), sent)
    return describe(f"{text} at {rs / 1e6:g} Msym/s seed {seed}", rs, offset, channel.log, band, every,
                    wrong)


def run_source(case):
    prefix, ch, rs, symbols, globals_, every, gardner, recentre = case
    samples, sent, design, words, offset = read_log(prefix, ch)
    skip = find_skip(samples, design, words, ch, 400)
    channel = StudyChannel(ch, words, globals_, gardner, offset / rs, recentre)
    channel.run(samples[skip:skip + int(symbols * gen_case.FS / rs)])
    mod = words["cfg"] >> 1 & 7
    sent = np.stack((sent.real, sent.imag), axis=1).astype(np.int64)
    ideal_mer(channel.log, sent, offset / rs)
    band = model.recovery.STEADY if mod in CROSS else model.recovery.SQUARE_STEADY
    return describe(f"{os.path.basename(prefix)} channel {ch}, first sample {skip}", rs, offset,
                    channel.log, band, every,
                    wrong_decisions(hold_back(channel.records, removed=False), sent))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", help="name=modulation:offset kHz:gain:delay:degrees")
    parser.add_argument("--rates", default="1,7", help="Msym/s, comma separated")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--symbols", type=int, default=16000)
    parser.add_argument("--esn0", type=float, default=40.0)
    parser.add_argument("--source", action="append", default=[], metavar="PREFIX:CH",
                        help="replay channel CH of a top-level log (+log=PREFIX), with --rates its rate")
    parser.add_argument("--global", dest="globals_", action="append", default=[],
                        help="register=value in place of its reset value, for example "
                        "timing_loop=0x02585026")
    parser.add_argument("--trace", type=int, default=0, metavar="N",
                        help="print state changes, events and every N-th job")
    parser.add_argument("--gardner", choices=("none", "offset", "coarse"), default="none",
                        help="turn the Gardner detector's samples back by the true offset or by "
                        "COARSE_FREQ (a trial, not the design)")
    parser.add_argument("--recentre", action="store_true",
                        help="trial rule: a square-constellation window whose centre lies more "
                        "than FREQ_WINDOW from COARSE_FREQ after 4 x DWELL ACQ jobs starts again on it")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    rates = [float(rate) * 1e6 for rate in args.rates.split(",")]
    globals_ = {key: int(value, 0) for key, value in (text.split("=") for text in args.globals_)}
    if args.source:
        cases = [(text.rsplit(":", 1)[0], int(text.rsplit(":", 1)[1]), rates[0], args.symbols, globals_, args.trace, args.gardner, args.recentre)
                 for text in args.source]
        runner = run_source
    else:
        cases = [(text, rs, int(seed), args.symbols, args.esn0, globals_, args.trace, args.gardner, args.recentre) for text in args.cases
                 for rs in rates for seed in args.seeds.split(",")]
        runner = run_case
    with Pool(args.jobs) as pool:
        for text in pool.imap(runner, cases):
            print(text, flush=True)


if __name__ == "__main__":
    main()
