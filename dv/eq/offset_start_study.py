#!/usr/bin/env python3
import argparse
import cmath
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)

from eq.echo_start_study import case_samples, channel_words, ideal_mer, parse_case  # noqa: E402
from model import gen_case  # noqa: E402
from model.channel import hold_back  # noqa: E402
from model.eq import ONE, REFERENCE, TAPS, Equalizer, START_TAPS  # noqa: E402
from model.recovery import CROSS, STATE_NAMES  # noqa: E402
from recovery.low_rate_study import StudyChannel, signed32  # noqa: E402
from toprec.channel_replay import find_skip, read_log  # noqa: E402

TURN = 2**32
READ_AT = (1024, 2048, 3072, 4095, 6000, 8000, 10000, 14000, 18000, 22000)


def shifted_taps(frequency, taps=START_TAPS, grid=0):
    """Start taps moved to a carrier frequency in Rs, w[k] e^(j pi f (k - 8)), float then rounded.

    A grid of q moves them to the nearest multiple of 1/q Rs instead.
    """
    if grid:
        frequency = math.floor(frequency * grid + 0.5) / grid
    out = []
    for k, (w_r, _) in enumerate(taps):
        value = w_r * cmath.exp(1j * math.pi * frequency * (k - REFERENCE))
        out.append((math.floor(value.real + 0.5), math.floor(value.imag + 0.5)))
    return out


SPIKE = [(ONE, 0) if k == REFERENCE else (0, 0) for k in range(TAPS)]


class StartEqualizer(Equalizer):
    """Reset taps of the variant in place of the start taps."""

    def __init__(self, eq_anchor, taps):
        self.taps = taps
        super().__init__(eq_anchor)

    def reset_taps(self, eq_anchor):
        super().reset_taps(eq_anchor)
        if self.taps is not None:
            self.ffe = list(self.taps)


class OffsetChannel(StudyChannel):
    """The model channel with one start variant, parts joined by +.

    matched and spike take those reset taps, and true the start taps moved
    to the true offset. coarse@J:limit:q replaces the FFE taps on job J by
    the start taps moved to the COARSE_FREQ of job J - 1, on a grid of 1/q
    Rs when q is given, where |f| is at least limit (Rs), and clears the
    bias. r3@ takes R3_FREQ instead, est@ takes R3_FREQ on a cross
    constellation and COARSE_FREQ on a square one, and spikecoarse@ puts
    tap 8 alone in their place. gear@J:c runs CMA at shift c (EQ_STEP bits
    3:0) before job J. gardner turns the detector's samples back by the
    true offset.
    """

    def __init__(self, ch, words, globals_, variant, offset):
        parts = variant.split("+")
        super().__init__(ch, words, globals_, "offset" if "gardner" in parts else "none", offset)
        self.reload_job = None
        self.reloaded = None
        self.gear = None
        taps = None
        for part in parts:
            if part == "spike":
                taps = SPIKE
            elif part == "true":
                taps = shifted_taps(offset)
            elif "@" in part and part.split("@")[0] in ("coarse", "spikecoarse", "r3", "est"):
                name, rest = part.split("@")
                fields = rest.split(":")
                self.reload_job = int(fields[0])
                self.reload_limit = float(fields[1]) if len(fields) > 1 else 0.0
                self.reload_grid = int(fields[2]) if len(fields) > 2 else 0
                self.reload_spike = name == "spikecoarse"
                self.reload_r3 = name == "r3" or (name == "est" and self.settings["mod"] in CROSS)
            elif part.startswith("gear@"):
                job, shift = part[5:].split(":")
                self.gear = (int(job), int(shift), self.globals["eq_step"])
        self.equalizer = StartEqualizer(self.globals["eq_anchor"], taps)

    def job(self, mid, ontime):
        jobs = len(self.log)
        if jobs == self.reload_job and self.status is not None:
            frequency = signed32(self.carrier.r3_freq if self.reload_r3
                                 else self.status["coarse_freq"]) / TURN
            if abs(frequency) >= self.reload_limit:
                eq = self.equalizer
                eq.ffe = (list(SPIKE) if self.reload_spike
                          else shifted_taps(frequency, grid=self.reload_grid))
                eq.bias = (0, 0)
                self.reloaded = frequency
        if self.gear is not None:
            job, shift, word = self.gear
            self.globals["eq_step"] = (word & ~0xF) | shift if jobs < job else word
        super().job(mid, ontime)
        self.log[-1]["gain"] = self.samplepath.agc.gain


def error(value, offset):
    return ((value / TURN - offset) + 0.5) % 1 - 0.5


def run_case(case):
    text, rs, seed, symbols, esn0, globals_, variant = case
    if text.startswith("source:"):
        # A channel of a top-level log (+log=PREFIX), from the sample that gives its first records
        _, prefix, ch = text.split(":")
        samples, sent, design, words, offset = read_log(prefix, int(ch))
        skip = find_skip(samples, design, words, int(ch), 400)
        samples = samples[skip:skip + int(symbols * gen_case.FS / rs)]
        sent = np.stack((sent.real, sent.imag), axis=1).astype(np.int64)
        name, channel = f"{os.path.basename(prefix)} ch {ch}", OffsetChannel(
            int(ch), words, globals_, variant, offset / rs)
    else:
        name, mod, offset, echo = parse_case(text)
        samples, sent = case_samples(rs, mod, offset, echo, esn0, seed, symbols)
        channel = OffsetChannel(0, channel_words(mod, rs), globals_, variant, offset / rs)
    channel.run(samples)
    log = channel.log
    ideal_mer(log, sent, offset / rs)
    settle = next((n for n, entry in enumerate(log) if STATE_NAMES[entry["state"]] == "ACQ"),
                  len(log)) - 1
    reads = {n: log[n] for n in READ_AT if n < len(log)}
    lock = next((n for n, entry in enumerate(log) if "LOCK" in entry["events"]), None)
    records = hold_back(channel.records, removed=False)
    valid = [n for n, record in enumerate(records) if record["valid"]]
    timing_peak = max(abs(entry["timing"]) for entry in log[:settle + 1]) if settle > 0 else 0
    return {"name": name, "rs": rs, "seed": seed, "variant": variant, "offset": offset / rs,
            "settle": settle,
            "ideal": {n: entry.get("ideal", 0.0) for n, entry in reads.items()},
            "coarse": {n: error(entry["coarse"], offset / rs) for n, entry in reads.items()},
            "gain": {n: entry["gain"] for n, entry in reads.items()},
            "timing_peak": timing_peak, "lock": lock, "valid": valid[0] if valid else None,
            "reloaded": channel.reloaded, "end": STATE_NAMES[log[-1]["state"]]}


def line(result, reads=False):
    ideal = " ".join(f"{result['ideal'].get(n, 0):5.1f}" for n in READ_AT)
    if reads:
        # AGC gain against its last read, in dB
        gain = result["gain"]
        last = gain[max(gain)]
        ideal += " | coarse " + " ".join(f"{result['coarse'][n]:+.3f}" for n in READ_AT
                                         if n in result["coarse"])
        ideal += " | AGC " + " ".join(f"{20 * math.log10(gain[n] / last):+.2f}" for n in READ_AT
                                      if n in gain)
    coarse = result["coarse"].get(result["settle"], 0)
    reloaded = "" if result["reloaded"] is None else f" reload {result['reloaded'] - result['offset']:+.4f}"
    return (f"{result['name']} {result['rs'] / 1e6:g} Msym/s seed {result['seed']:2d} "
            f"{result['variant']:18s} | FFE MER {ideal} | coarse at SETTLE end {coarse:+.4f} Rs, "
            f"timing peak {result['timing_peak']:6d} | LOCK {result['lock']}, valid {result['valid']}, "
            f"ends {result['end']}{reloaded}")


def response(offsets):
    """Noiseless MER of fixed taps on the RRC stream at a carrier offset, best timing phase."""
    for label, taps in (("matched", START_TAPS), ("spike", SPIKE)):
        for f in offsets:
            w = np.array([complex(*tap) for tap in taps]) / ONE
            best = -99.0
            for tau in np.linspace(-0.5, 0.5, 41):
                # y(m) = sum_k w[k] r(m - 4 - (k - 8) / 2), r carrying the offset, derotated
                n = np.arange(-60, 61)
                h = np.zeros(len(n), dtype=complex)
                for k in range(TAPS):
                    t = n + tau - (k - REFERENCE) / 2
                    h += w[k] * gen_case.rrc(t, 0.15) * np.exp(-2j * np.pi * f * (k - REFERENCE) / 2)
                centre = np.argmax(np.abs(h))
                isi = np.sum(np.abs(h) ** 2) - np.abs(h[centre]) ** 2
                best = max(best, 10 * np.log10(np.abs(h[centre]) ** 2 / isi))
            print(f"{label:8s} taps, offset {f:+.3f} Rs: {best:5.1f} dB")


def main():
    parser = argparse.ArgumentParser(
        description="CMA from the start taps at large carrier offsets, in the model channel. Each "
        "case prints the FFE MER at the true carrier on the jobs read, COARSE_FREQ and the "
        "timing integrator at the end of SETTLE, and the first LOCK.")
    parser.add_argument("cases", nargs="*", help="name=modulation:offset kHz:gain:delay:degrees, "
                        "or source:PREFIX:CH for a channel of a top-level log")
    parser.add_argument("--rates", default="1,7", help="Msym/s, comma separated")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--symbols", type=int, default=16000)
    parser.add_argument("--esn0", type=float, default=40.0)
    parser.add_argument("--variants", default="matched",
                        help="comma separated: matched, spike, true, coarse@J:limit:q, r3@J:limit:q, "
                        "est@J:limit:q, spikecoarse@J:limit, gear@J:c, any of them with +gardner")
    parser.add_argument("--global", dest="globals_", action="append", default=[],
                        help="register=value in place of its reset value")
    parser.add_argument("--response", action="store_true",
                        help="print the noiseless MER of the fixed start taps against the offset")
    parser.add_argument("--reads", action="store_true",
                        help="also print COARSE_FREQ less the offset and the AGC gain against "
                        "its last read on every job read")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    if args.response:
        response([0.0, 0.043, 0.1, 0.15, 0.2, 0.25, 0.3])
        return
    globals_ = {key: int(value, 0) for key, value in (text.split("=") for text in args.globals_)}
    cases = [(text, float(rate) * 1e6, int(seed), args.symbols, args.esn0, globals_, variant)
             for text in args.cases for rate in args.rates.split(",")
             for variant in args.variants.split(",") for seed in args.seeds.split(",")]
    print("jobs read: " + " ".join(str(n) for n in READ_AT))
    with Pool(args.jobs) as pool:
        for result in pool.imap(run_case, cases):
            print(line(result, args.reads), flush=True)


if __name__ == "__main__":
    main()
