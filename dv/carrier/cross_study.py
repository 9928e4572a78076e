#!/usr/bin/env python3
"""Frequency measures that could centre the window and judge the Rs/4 alias on cross constellations.

Every case feeds one RRC-shaped T/2 stream (roll-off 0.15) through the
model's FFE in CMA from a reinit, as in SETTLE, and through the model's
coarse estimator on the FFE's centre pair. It reads these measures at the
end of the recommended SETTLE (4,096 symbols) and at 8,192 symbols, about
where the alias check qualifies a lock after DWELL in ACQ and in TRACK:

  R1 in      the angle of R1 of the FFE input, COARSE_FREQ of a cross
             constellation
  R3 in      the angle of R3 of the FFE input, resolved by the angle of R1
  R3_FREQ    the same estimate as the carrier unit forms it, bit-accurate
  R1/R3      the angle of R3 where it lies more than Rs/16 from that of R1,
             else the angle of R1
  R1 out     the lag-T/2 angle of the FFE output, with the mid output
             formed from the same taps in floating point (the FFE has no
             mid filter), leaky average of 1,024 symbols from the reinit
  L in       the fourth-power line of the FFE input at its time constant
             of 2,048 symbols, resolved by the R1 and R3 metric
  L long     the same line with a time constant of 8,192 symbols
  L out      the fourth-power line of the FFE output at 2,048 symbols,
             resolved by the same metric
  COARSE     COARSE_FREQ of the model as it stands

Errors are in Rs. A measure centres the first window when it lies within
Rs/32, and it tells the true lock from the alias when it lies within Rs/8.
The alias check at the loop frequency (column "pick") runs the resolver's
metric about the loop frequency instead of the fourth-power frequency, with
the loop at the true frequency and at the two aliases. It counts the cases
where it picks the true multiple for all three, with the least margin of the
true candidate's metric over the best other one, relative to the largest
metric, and the tolerance, the largest error of the loop frequency in Rs
(true or aliased, up to Rs/8 in steps of Rs/512) at which every pick is
still right. The script fails when a pick is wrong in any case.
"""
import argparse
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.carrier import (CoarseEstimator, cordic_vector, fourth_term, leaky_round,  # noqa: E402
                           quarter_metrics, quarter_pick, resolve)
from model.carrier_loop import rotate, sincos  # noqa: E402
from model.eq import EQ_CMA, Equalizer  # noqa: E402
from model.fixed import wrap  # noqa: E402
from coarse_echo import wrapped  # noqa: E402
from coarse_study import OFFSETS_HZ, add_case_arguments, case_stream, study_cases  # noqa: E402

TURN = 2**32
WINDOW = 1 / 32
ALIAS = 1 / 8
SETTLE = 4096
QUALIFY = 8192
EQ_STEP = 0x7000C008  # global reset values
EQ_DIVERGE = 0x01004000
LONG_SHIFT = 13
NAMES = ("QPSK", "16", "32", "64", "128", "256", "512", "1024")
MEASURES = ("R1 in", "R3 in", "R3_FREQ", "R1/R3", "R1 out", "L in", "L long", "L out",
            "COARSE")
DISAGREE = 1 / 16  # R1/R3 takes the angle of R3 when the two differ by more


def metrics_at(r1, r3, fine):
    """The resolver's metrics M(0), M(+1), M(-1), M(+2), M(-2) about a given frequency."""
    return quarter_metrics(r1, r3, fine, sincos, rotate)


def alias_margin(r1, r3, offset):
    """Least margin of the true multiple with the loop at the true frequency and at both aliases.

    The loop frequency is split as the resolver needs it, into a fine part
    within Rs/8 and a multiple of Rs/4. M(+2) and M(-2) name one frequency.
    """
    worst = 1.0
    for shift in (0.0, 0.25, -0.25):
        loop = offset + shift
        fine = loop - np.round(loop * 4) / 4
        values = list(metrics_at(r1, r3, wrap(int(round(fine * TURN)), 32)))
        values[3] = values[4] = max(values[3], values[4])
        multiple = int(np.round((offset - fine) * 4)) % 4
        index = (0, 1, 3, 2)[multiple]
        scale = max(abs(value) for value in values) or 1
        others = max(value for k, value in enumerate(values)
                     if k != index and not (index >= 3 and k >= 3))
        worst = min(worst, (values[index] - others) / scale)
    return worst


def picks_right(r1, r3, loop, offset):
    """Whether the resolved frequency agrees with the loop exactly when the loop is within Rs/8."""
    fine = loop - np.round(loop * 4) / 4
    multiple = quarter_pick(metrics_at(r1, r3, wrap(int(round(fine * TURN)), 32)))
    kept = (multiple - int(np.round(loop * 4))) % 4 == 0
    return kept == (abs(wrapped(loop - offset)) < ALIAS)


def pick_tolerance(r1, r3, offset, step=1 / 512):
    """Largest loop frequency error, true or aliased, up to which every pick is right."""
    error = 0.0
    while error < ALIAS:
        trial = error + step
        for alias in (0.0, 0.25, -0.25):
            for sign in (1, -1):
                if not picks_right(r1, r3, offset + alias + sign * trial, offset):
                    return error
        error = trial
    return error


def select(lag, third):
    """The angle of R3 where it lies more than Rs/16 from that of R1, else the angle of R1."""
    return third if abs(third - lag) > DISAGREE else lag


def resolved_angle(lag, r3):
    """Angle of R3 in Rs, the multiple of 2/3 Rs taken from the angle of R1."""
    base = (np.angle(-complex(*r3)) / np.pi) / 3
    return base + np.round((lag - base) * 1.5) / 1.5


def case(arguments):
    mod = arguments[0]
    offset, ontime, mid = case_stream(arguments, QUALIFY + 2)
    estimator = CoarseEstimator()
    equalizer = Equalizer()
    history = [0j] * 18  # T/2 inputs, newest first
    r1_out = 0j
    previous_y = 0j
    previous_out = (0, 0)
    line_long = (0, 0)
    line_out = (0, 0)
    readings = {}
    for n in range(1, QUALIFY + 1):
        coarse = estimator.step((mid[n], ontime[n]), mod, sincos, rotate)
        line_long = leaky_round(line_long, fourth_term(ontime[n], ontime[n - 1], mod),
                                LONG_SHIFT)

        # FFE in CMA and its mid output from the same taps
        y, _ = equalizer.filter(mid[n], ontime[n], EQ_CMA, EQ_STEP, n == 1, 0, mod)
        equalizer.finish((0, 0), (0, 0), (0, 0), mod, EQ_DIVERGE)
        history = [complex(*ontime[n]), complex(*mid[n])] + history[:16]
        taps = np.array([complex(*tap) for tap in equalizer.ffe]) / 2**22
        y_mid = np.dot(taps, history[1:17])
        y_now = complex(*y)
        r1_out += (y_mid * np.conj(previous_y) + y_now * np.conj(y_mid) - r1_out) / 1024
        previous_y = y_now
        line_out = leaky_round(line_out, fourth_term(y, previous_out, mod), 11)
        previous_out = y

        if n in (SETTLE, QUALIFY):
            lag, _ = cordic_vector(*estimator.r1)
            lag = lag / TURN
            values = {
                "R1 in": lag,
                "R3 in": resolved_angle(lag, estimator.r3),
                "R3_FREQ": estimator.r3_freq / TURN,
                "R1/R3": select(lag, resolved_angle(lag, estimator.r3)),
                "R1 out": np.angle(r1_out) / np.pi,
                "L in": resolve(estimator.r1, estimator.r3, estimator.line, sincos, rotate)[0] / TURN,
                "L long": resolve(estimator.r1, estimator.r3, line_long, sincos, rotate)[0] / TURN,
                "L out": resolve(estimator.r1, estimator.r3, line_out, sincos, rotate)[0] / TURN,
                "COARSE": coarse / TURN,
            }
            readings[n] = {name: wrapped(value - offset) for name, value in values.items()}
            readings[n]["pick"] = alias_margin(estimator.r1, estimator.r3, offset)
            readings[n]["tolerance"] = pick_tolerance(estimator.r1, estimator.r3, offset)
        if n == 2048:
            readings["R1 out 2048"] = wrapped(np.angle(r1_out) / np.pi - offset)
    return arguments, readings


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    add_case_arguments(parser, "2,4,6,3")
    parser.add_argument("--delays", default="0.5,2", help="echo delays in symbols")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    channels = [(0.0, 0)] + [(float(delay), degrees) for delay in args.delays.split(",")
                             for degrees in (0, 90, 180, 270)]

    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(case, study_cases(args, channels))

    rows = {}
    for (mod, rate, esn0, _, delay, degrees, _, _), readings in results:
        rows.setdefault((mod, rate, esn0, delay, degrees), []).append(readings)

    # Largest error of every row over its offsets
    print(f"echo {args.gain}, {len(OFFSETS_HZ)} offsets from {min(OFFSETS_HZ) / 1e3:.0f} to "
          f"{max(OFFSETS_HZ) / 1e3:.0f} kHz per row, largest errors in Rs at SETTLE {SETTLE} "
          f"and at {QUALIFY} (R1 out also at 2048), least alias-pick margin at {QUALIFY}")
    header = " | ".join(f"{name:>13}" for name in MEASURES)
    print(f"QAM Msym/s dB echo     | {header} | R1 out 2048 | pick  tolerance")
    for (mod, rate, esn0, delay, degrees), entries in rows.items():
        channel = "none    " if not delay else f"{delay:3.1f}T {degrees:3d}"
        cells = []
        for name in MEASURES:
            early = max(abs(entry[SETTLE][name]) for entry in entries)
            late = max(abs(entry[QUALIFY][name]) for entry in entries)
            cells.append(f"{early:6.3f} {late:6.3f}")
        first = max(abs(entry["R1 out 2048"]) for entry in entries)
        pick = min(entry[QUALIFY]["pick"] for entry in entries)
        tolerance = min(entry[QUALIFY]["tolerance"] for entry in entries)
        print(f"{NAMES[mod]:>3} {rate / 1e6:6.0f} {esn0:2.0f} {channel} | " + " | ".join(cells)
              + f" | {first:11.3f} | {pick:+.3f} {tolerance:.3f}")

    # Counts by family and channel
    print(f"cases beyond Rs/32 at SETTLE {SETTLE} / at or beyond Rs/8 at {QUALIFY}, "
          "alias picks right / cases")
    for family, mods in (("cross", (2, 4, 6)), ("64-QAM", (3,))):
        for label, echoed in (("no echo", False), ("echo", True)):
            chosen = [readings for (mod, _, _, _, delay, _, _, _), readings in results
                      if mod in mods and bool(delay) == echoed]
            if not chosen:
                continue
            cells = []
            for name in MEASURES:
                wide = sum(abs(r[SETTLE][name]) > WINDOW for r in chosen)
                alias = sum(abs(r[QUALIFY][name]) >= ALIAS for r in chosen)
                cells.append(f"{wide:3d} / {alias:3d}")
            right = sum(r[QUALIFY]["pick"] > 0 for r in chosen)
            least = min(r[QUALIFY]["pick"] for r in chosen)
            tolerance = min(r[QUALIFY]["tolerance"] for r in chosen)
            print(f"  {family} {label}, {len(chosen)} cases: "
                  + ", ".join(f"{name} {cell}" for name, cell in zip(MEASURES, cells))
                  + f", pick {right} (least margin {least:+.3f}, tolerance {tolerance:.3f} Rs)")

    # The recommended alias check must pick the true multiple in every case
    wrong = sum(readings[QUALIFY]["pick"] <= 0 for _, readings in results)
    print(f"alias picks wrong in {wrong} of {len(results)} cases")
    return 1 if wrong or not results else 0


if __name__ == "__main__":
    sys.exit(main())
