#!/usr/bin/env python3
import argparse
import cmath
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import gen_case  # noqa: E402
from model.channel import FREQ_LIMIT_RESET, GLOBAL_RESET, Channel  # noqa: E402
from model.eq import ONE  # noqa: E402
from model.recovery import STATE_NAMES  # noqa: E402

# Per-channel words of the testbench's recommended configuration
RECOMMENDED = {"tau": 0, "ring_w": 0, "mer_thr": 0, "dwell": 0x10000400, "timeout": 0x92009C40,
               "freq_step": 0x04000000, "freq_window": 0x08000000, "freq_limit": FREQ_LIMIT_RESET,
               "scurve_phase": 0, "los": 0x00100000, "occ": 0x00000010}
LEVEL_DBFS = 20 * math.log10(400 / 2048)  # unit path RMS of the testbench source
FIT_WINDOW = 256  # jobs per fit of the ideal-carrier MER
ACQ, NARROW, TRACK = (STATE_NAMES.index(name) for name in ("ACQ", "NARROW", "TRACK"))

# The channels of toprec_echo_start_phases, QPSK on even channels
PHASES = ["c0=qpsk:0:0.316:0.5:90", "c1=qam64:0:0.316:0.5:90", "c2=qpsk:0:0.316:0.5:-90",
          "c3=qam64:0:0.316:0.5:-90", "c4=qpsk:30:0.316:0.5:90", "c5=qam64:30:0.316:0.5:90",
          "c6=qpsk:-30:0.316:0.5:-90", "c7=qam64:-30:0.316:0.5:-90", "c8=qpsk:30:0.316:0.5:0",
          "c9=qam64:-30:0.316:0.5:90", "c10=qpsk:30:0.316:0.5:180", "c11=qam64:-30:0.316:0.5:270",
          "c12=qpsk:30:0.316:2:0", "c13=qam64:-30:0.316:2:90", "c14=qpsk:30:0.316:2:180",
          "c15=qam64:-30:0.316:2:270"]



def register_overrides(texts):
    """The --global register=value pairs as integers by register name."""
    return {key: int(value, 0) for key, value in (text.split("=") for text in texts)}


class StudyChannel(Channel):
    """Keeps the loop states, the FFE output and the status of every job."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.log = []

    def job(self, mid, ontime):
        super().job(mid, ontime)
        timing = self.samplepath.timing
        self.log.append({"state": self.trace[-1][1], "events": self.trace[-1][2],
                         "integrator": timing.integrator, "timing_lock": timing.lock,
                         "mer": self.status["mer"], "coarse": signed32(self.status["coarse_freq"]),
                         "loop": signed32(self.status["loop_freq"]),
                         "ffe": list(self.equalizer.ffe), "y": self.equalizer.y})


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


def channel_words(mod, rs):
    plan, inc = gen_case.rate_words(rs)
    return dict(RECOMMENDED, cfg=1 | (mod << 1) | (plan << 4), nco_inc=inc)


def ideal_mer(log, sent, cycles):
    """MER of the FFE output on windows of FIT_WINDOW jobs, derotated by the true offset.

    The complex gain and the symbol delay are fitted on the sent symbols, so
    the figure shows the equalizer and the timing as an ideal carrier loop
    would see them. It leaves out the DFE.
    """
    y = np.array([complex(*entry["y"]) for entry in log])
    y *= np.exp(-2j * np.pi * cycles * np.arange(len(y)))
    sent = sent[:, 0] + 1j * sent[:, 1]
    lag = None
    for end in range(FIT_WINDOW, len(y) + 1, FIT_WINDOW):
        part = y[end - FIT_WINDOW:end]

        def match(d):
            if end - FIT_WINDOW - d < 0 or end - d > len(sent):
                return 0
            return abs(np.vdot(sent[end - FIT_WINDOW - d:end - d], part))

        if lag is None or end % (8 * FIT_WINDOW) == 0:
            lag = max(range(-40, 40), key=match)
        ref = sent[end - FIT_WINDOW - lag:end - lag]
        gain = np.vdot(ref, part) / np.vdot(ref, ref).real
        noise = max(np.mean(np.abs(part - gain * ref) ** 2), 1e-9)
        mer = 10 * np.log10(abs(gain) ** 2 * np.mean(np.abs(ref) ** 2) / noise)
        for entry in log[end - FIT_WINDOW:end]:
            entry["ideal"] = mer


def case_samples(rs, mod, offset, echo, esn0, seed, symbols):
    """Quantized samples of a channel case and its sent symbols, as every echo study draws them."""
    rng = np.random.default_rng(seed + 7919)
    signal, sent, _ = gen_case.synthesize(rs, mod, symbols + 2 * gen_case.SPAN + 4, offset=offset,
                                          phase=rng.uniform(0, 2 * math.pi),
                                          delay=rng.uniform(0, 1), esn0=esn0, seed=seed,
                                          echo=echo, level_dbfs=LEVEL_DBFS)
    samples, _ = gen_case.quantize(signal)
    return samples, sent


def run_case(case):
    name, mod, rs, offset, echo, esn0, seed, symbols, globals_ = case
    samples, sent = case_samples(rs, mod, offset, echo, esn0, seed, symbols)
    channel = StudyChannel(0, channel_words(mod, rs), globals_)
    channel.run(samples)
    ideal_mer(channel.log, sent, offset / rs)
    return f"{name} seed {seed}", rs, offset, channel.log


def run_source(case):
    """One channel of a testbench source log, from sample skip on."""
    name, path, skip, mod, rs, offset, globals_ = case
    rows = np.loadtxt(path, comments="#", dtype=np.int64)
    sent = np.loadtxt(path.replace("_samples", "_symbols"), comments="#", dtype=np.int64)
    channel = StudyChannel(0, channel_words(mod, rs), globals_)
    channel.run(rows[skip:, 2:4])
    ideal_mer(channel.log, sent[:, 1:3], offset / rs)
    return name, rs, offset, channel.log


def attempts(log, rs, offset):
    """(first job, coarse error in Hz, state that ended it or None) of every ACQ attempt."""
    found = []
    for n, entry in enumerate(log):
        if n and entry["state"] == ACQ and log[n - 1]["state"] != ACQ:
            end = next((m for m in range(n, len(log)) if log[m]["state"] != ACQ), None)
            error = entry["coarse"] * rs / 2**32 - offset
            found.append((n, error, None if end is None else (log[end]["state"], end - n)))
    return found


def summary(name, rs, offset, log, runaway_limit):
    """One line for the case, and the reasons it fails the check."""
    track = next((n for n, entry in enumerate(log) if entry["state"] == TRACK), None)
    events = sorted({event for entry in log for event in entry["events"]})
    peak = max(abs(entry["integrator"]) for entry in log)
    tried = attempts(log, rs, offset)
    parts = []
    for first, error, outcome in tried:
        ending = "run end" if outcome is None else f"{STATE_NAMES[outcome[0]]} after {outcome[1]}"
        parts.append(f"{error / 1e3:+.0f} kHz ({error / rs:+.4f} Rs), "
                     f"ideal {log[first].get('ideal', 0):.1f} dB, {ending}")
    print(f"{name}: TRACK from job {track}, ends in {STATE_NAMES[log[-1]['state']]}, "
          f"events {' '.join(events) or 'none'}, timing integrator peak {peak} "
          f"({100 * peak / runaway_limit:.0f}% of the limit) | " + " | ".join(parts))

    faults = [f"{name} raised {event}" for event in ("DIVERGENCE", "RUNAWAY") if event in events]
    judged = bool(tried) and abs(tried[0][1]) <= rs / 64
    if judged and track is None:
        faults.append(f"{name} does not track after an estimate {tried[0][1] / 1e3:+.0f} kHz off")
    return judged, faults


def report(name, rs, offset, log, every):
    print(f"== {name}")
    seen = set()
    for n, entry in enumerate(log):
        if n and entry["state"] != log[n - 1]["state"]:
            print(f"{n:6d} enters {STATE_NAMES[entry['state']]}, coarse "
                  f"{entry['coarse'] * rs / 2**32 / 1e3:+.1f} kHz, loop "
                  f"{entry['loop'] * rs / 2**32 / 1e3:+.1f} kHz, offset {offset / 1e3:+.1f} kHz")
        first = [event for event in entry["events"] if event not in seen]
        seen.update(entry["events"])
        if n % every and not first:
            continue
        print(f"{n:6d} {STATE_NAMES[entry['state']]:7s} I {entry['integrator']:+8d} "
              f"lock {int(entry['timing_lock'])} MER {entry['mer'] / 256:5.1f} "
              f"ideal {entry.get('ideal', 0):5.1f} coarse {entry['coarse'] * rs / 2**32 / 1e3:+7.1f} "
              f"loop {entry['loop'] * rs / 2**32 / 1e3:+7.1f} {' '.join(first)}")
        if n % every == 0:
            taps = [complex(*tap) / ONE for tap in entry["ffe"]]
            print("       FFE " + " ".join(f"{abs(t):.2f}<{math.degrees(cmath.phase(t)):+.0f}"
                                           for t in taps))


def pulse(t, echo):
    """RRC pulse of roll-off 0.15 with the echo added, t in symbols."""
    t = np.asarray(t, dtype=float)
    value = gen_case.rrc(t, 0.15).astype(complex)
    if echo is not None:
        value += echo[0] * gen_case.rrc(t - echo[1], 0.15)
    return value


def gardner_point(echo):
    """Falling zero of the mean Gardner output and the on-time point of best SIR, in symbols.

    The mean of Re{M conj(P - y)} over independent symbols is summed over
    the pulse, for on-time samples at tau + k. Both are searched within
    half a symbol of the main path's centre.
    """
    symbols = np.arange(-40, 41)

    def mean(tau):
        return np.sum(np.real(pulse(tau - 0.5 - symbols, echo)
                              * np.conj(pulse(tau - 1 - symbols, echo) - pulse(tau - symbols, echo))))

    def sir(tau):
        taps = np.abs(pulse(tau - symbols, echo)) ** 2
        return 10 * np.log10(taps.max() / (taps.sum() - taps.max()))

    grid = np.linspace(-0.5, 0.5, 1001)
    values = [mean(1 + tau) for tau in grid]
    zeros = [grid[n] for n in range(len(grid) - 1) if values[n] > 0 >= values[n + 1]]
    zero = min(zeros, key=abs) if zeros else None
    best = max(grid, key=sir)
    return zero, best, sir(0.0 if zero is None else zero), sir(best)


def parse_case(text):
    """name=modulation:offset kHz:echo gain:echo delay in symbols:echo degrees"""
    name, spec = text.split("=")
    mod_name, offset, gain, delay, degrees = spec.split(":")
    echo = None
    if float(gain):
        echo = (float(gain) * cmath.exp(1j * math.radians(float(degrees))), float(delay))
    return name, gen_case.mod_code(mod_name), float(offset) * 1e3, echo


def main():
    parser = argparse.ArgumentParser(
        description="Acquisition of the model channel with an echo present from the first sample.")
    parser.add_argument("cases", nargs="*",
                        help="name=modulation:offset kHz:echo gain:delay symbols:degrees, "
                        "the channels of toprec_echo_start_phases by default")
    parser.add_argument("--rs", type=float, default=7.0, help="Msym/s")
    parser.add_argument("--esn0", type=float, default=40.0)
    parser.add_argument("--seeds", default="1", help="comma separated")
    parser.add_argument("--symbols", type=int, default=16000)
    parser.add_argument("--global", dest="globals_", action="append", default=[],
                        help="register=value in place of its reset value, for example eq_step=0x7000C007")
    parser.add_argument("--trace", type=int, default=0,
                        help="log every job's state changes and every N-th job in full")
    parser.add_argument("--source", help="testbench source log (PREFIX_chNN_samples.txt) of the first case")
    parser.add_argument("--skip", type=int, default=0,
                        help="source samples sent before the channel was added")
    parser.add_argument("--gardner", action="store_true",
                        help="print the Gardner detector's zero against the best on-time point of each echo")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    globals_ = register_overrides(args.globals_)
    runaway_limit = (dict(GLOBAL_RESET, **globals_)["timing_loop"] >> 16 & 0xFFFF) << 8
    texts = args.cases or PHASES
    if args.gardner:
        for text in texts:
            name, _, _, echo = parse_case(text)
            zero, best, at_zero, at_best = gardner_point(echo)
            zero_text = "none" if zero is None else f"{zero:+.3f} T"
            print(f"{name}: Gardner zero {zero_text}, SIR there {at_zero:.1f} dB, "
                  f"best on-time point {best:+.3f} T at {at_best:.1f} dB")
        return
    if args.source:
        name, mod, offset, _ = parse_case(texts[0])
        result = run_source((name, args.source, args.skip, mod, args.rs * 1e6, offset, globals_))
        report(*result, args.trace or 1000)
        return

    cases = []
    for text in texts:
        name, mod, offset, echo = parse_case(text)
        for seed in (int(part) for part in args.seeds.split(",")):
            cases.append((name, mod, args.rs * 1e6, offset, echo, args.esn0, seed, args.symbols,
                          globals_))
    judged = 0
    faults = []
    with Pool(args.jobs) as pool:
        for result in pool.imap(run_case, cases):
            if args.trace:
                report(*result, args.trace)
            counted, found = summary(*result, runaway_limit)
            judged += counted
            faults += found
    print(f"{judged} of {len(cases)} cases had a first coarse estimate within Rs/64 of the offset")
    if not judged:
        faults.append("no case reached ACQ with an estimate within Rs/64, so none was judged")
    if faults:
        print("FAIL: " + ", ".join(faults))
        sys.exit(1)
    print("PASS: no DIVERGENCE or RUNAWAY, and every case with a first estimate within Rs/64 tracks")


if __name__ == "__main__":
    main()
