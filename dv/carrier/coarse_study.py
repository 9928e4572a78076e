#!/usr/bin/env python3
"""Coarse frequency error of the bit-accurate estimator over constellations, rates, Es/N0 and echoes.

Every case feeds one RRC-shaped T/2 stream (roll-off 0.15) through the
model's estimator from a reinit and reads COARSE_FREQ after 256 and after
4,096 jobs, the short and the recommended SETTLE. A row holds one
constellation, symbol rate, Es/N0 and channel over the offsets, and gives
the largest error at each SETTLE, and at the recommended one also the
largest error of the angle of R1 and of the resolved fourth-power
frequency F. The acceptance is an estimate within FREQ_WINDOW at reset
(Rs/32) at the recommended SETTLE and within Rs/8 at both.
"""
import argparse
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import carrier  # noqa: E402
from model.carrier import CoarseEstimator, cordic_vector, resolve  # noqa: E402
from model.carrier_loop import rotate, sincos  # noqa: E402
from coarse_echo import stream, wrapped  # noqa: E402

TURN = 2**32
WINDOW = 1 / 32
ALIAS = 1 / 8
SHORT = 256
RECOMMENDED = 4096
NAMES = ("QPSK", "16", "32", "64", "128", "256", "512", "1024")
CHANNELS = [(0.0, 0)] + [(delay, degrees) for delay in (0.5, 2.0) for degrees in (0, 90, 180, 270)]
OFFSETS_HZ = (-300e3, -120e3, 45e3, 300e3)


def add_case_arguments(parser, mods):
    """Options that choose the cases of study_cases."""
    parser.add_argument("--mods", default=mods)
    parser.add_argument("--rates", default="7e6,1e6")
    parser.add_argument("--esn0", default="40,30")
    parser.add_argument("--gain", type=float, default=0.316)
    parser.add_argument("--seed", type=int, default=1)


def study_cases(args, channels):
    """Every constellation, rate, Es/N0, channel and offset, each with its own seed."""
    cases = []
    for mod in (int(m) for m in args.mods.split(",")):
        for rate in (float(r) for r in args.rates.split(",")):
            for esn0 in (float(e) for e in args.esn0.split(",")):
                for delay, degrees in channels:
                    for index, offset_hz in enumerate(OFFSETS_HZ):
                        seed = args.seed + 1000 * mod + 100 * index + 10 * int(2 * delay) + degrees
                        seed += 7 * int(esn0) + int(rate / 1e5)
                        cases.append((mod, rate, esn0, args.gain, delay, degrees, offset_hz, seed))
    return cases


def case_stream(arguments, count):
    """Offset in Rs and the on-time and mid samples of one case."""
    mod, rate, esn0, gain, delay, degrees, offset_hz, seed = arguments
    offset = offset_hz / rate
    echo = gain * np.exp(1j * np.radians(degrees)) if delay else 0.0
    ontime, mid = stream(mod, count, offset, echo, delay or 0.5, esn0, seed)
    return offset, ontime, mid


def case(arguments):
    mod = arguments[0]
    offset, ontime, mid = case_stream(arguments, RECOMMENDED + 2)
    estimator = CoarseEstimator()
    errors = {}
    for n in range(1, RECOMMENDED + 1):
        coarse = estimator.step((mid[n], ontime[n]), mod, sincos, rotate)
        if n == SHORT:
            errors["short"] = wrapped(coarse / TURN - offset)
    errors["estimate"] = wrapped(coarse / TURN - offset)
    lag, _ = cordic_vector(*estimator.r1)
    errors["lag"] = wrapped(lag / TURN - offset)
    fourth, _ = resolve(estimator.r1, estimator.r3, estimator.line, sincos, rotate)
    errors["fourth"] = wrapped(fourth / TURN - offset)
    return arguments, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    add_case_arguments(parser, "0,1,2,3,4,5,6,7")
    parser.add_argument("--agree", type=int, default=carrier.AGREE_RANGE,
                        help="agreement band of the two estimates, carrier units")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    carrier.AGREE_RANGE = args.agree

    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(case, study_cases(args, CHANNELS))

    rows = {}
    for (mod, rate, esn0, _, delay, degrees, _, _), errors in results:
        rows.setdefault((mod, rate, esn0, delay, degrees), []).append(errors)

    print(f"agreement band {args.agree / TURN:.5f} Rs, echo {args.gain}, "
          f"{len(OFFSETS_HZ)} offsets from {min(OFFSETS_HZ) / 1e3:.0f} to "
          f"{max(OFFSETS_HZ) / 1e3:.0f} kHz per row, largest errors in Rs")
    print("QAM  Msym/s  dB  echo     | SETTLE 256 | SETTLE 4096 | R1 angle |     F")
    misses = ("short", "estimate")
    worst = {"short": 0.0, "estimate": 0.0, "lag": 0.0, "fourth": 0.0}
    for (mod, rate, esn0, delay, degrees), entries in rows.items():
        peak = {name: max(abs(entry[name]) for entry in entries) for name in worst}
        for name in worst:
            worst[name] = max(worst[name], peak[name])
        channel = "none    " if not delay else f"{delay:3.1f}T {degrees:3d}"
        flag = " *" if peak["estimate"] > WINDOW else ""
        print(f"{NAMES[mod]:>4} {rate / 1e6:7.1f} {esn0:3.0f}  {channel} | {peak['short']:10.4f} |"
              f" {peak['estimate']:11.4f} | {peak['lag']:8.4f} | {peak['fourth']:.4f}{flag}")
    print("cases beyond Rs/32 at SETTLE 4096 and 256, and at or beyond Rs/8 at either:")
    for family, mods in (("square", (0, 1, 3, 5, 7)), ("cross", (2, 4, 6))):
        for label, echoed in (("no echo", False), ("echo", True)):
            chosen = [errors for (mod, _, _, _, delay, _, _, _), errors in results
                      if mod in mods and bool(delay) == echoed]
            if not chosen:
                continue
            counts = [sum(abs(errors[name]) > WINDOW for errors in chosen) for name in misses]
            wide = sum(max(abs(errors["short"]), abs(errors["estimate"])) >= ALIAS
                       for errors in chosen)
            print(f"  {family} {label}: {len(chosen)} cases, {counts[1]} and {counts[0]}, {wide}")
    print("largest errors: " + ", ".join(f"{name} {value:.4f}" for name, value in worst.items()))


if __name__ == "__main__":
    main()
