#!/usr/bin/env python3
"""ACQ with the gated CPD in the model's carrier loop, against the recovery controller's steady rule."""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from model.carrier_loop import DET_CPD, GEAR_ACQ, CarrierLoop  # noqa: E402
from model.constellation import points  # noqa: E402
from model.recovery import AVERAGE_SHIFT, CROSS, SQUARE_STEADY, STEADY  # noqa: E402

PROFILE_CPD = 0x16440C81  # PROFILE1 reset value
DWELL = 1024  # reset DWELL, jobs of steady LOOP_FREQ that end ACQ
WINDOW = 1 << 27  # reset FREQ_WINDOW, Rs/32
SYMBOLS = 16000
TAIL = 4000
OFFSET = 0.005  # Rs from the window centre, 25 kHz at 5 Msym/s
TURN = 2 ** 32
# (MOD, Es/N0 in dB). In ACQ the CMA equalizer leaves 256-QAM about 20 dB of MER.
CASES = [(5, 20), (5, 25), (5, 30), (1, 20), (3, 25), (4, 25), (7, 25)]
# 512-QAM holds LOOP_FREQ steady off the offset at 25 dB, although its noiseless gated
# characteristic has one rising zero
CASES_512 = [(6, 25)]
NAMES = ("QPSK", "16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM", "512-QAM", "1024-QAM")


def stream(rng, mod, esn0_db):
    grid = points(mod).astype(float)
    energy = np.mean(np.sum(grid ** 2, axis=1))
    symbols = grid[rng.integers(len(grid), size=SYMBOLS)]
    noise = rng.normal(0, math.sqrt(energy / 10 ** (esn0_db / 10) / 2), (SYMBOLS, 2))
    turn = rng.uniform(0, 2 * math.pi) + 2 * math.pi * OFFSET * np.arange(SYMBOLS)
    value = (symbols[:, 0] + 1j * symbols[:, 1] + noise[:, 0] + 1j * noise[:, 1]) * np.exp(1j * turn)
    value *= 512
    return np.clip(np.floor(value.real + 0.5), -32768, 32767).astype(int), \
        np.clip(np.floor(value.imag + 0.5), -32768, 32767).astype(int)


def acquire(y_i, y_q, mod, tau):
    """Jobs until LOOP_FREQ first holds steady for DWELL jobs by the controller's rule, and the loop frequencies."""
    loop = CarrierLoop()
    cfg = {"mod": mod, "acq_det": DET_CPD, "scurve": 0, "scurve_det": 0, "scurve_phase": 0,
           "tau_acq": tau, "tau_narrow": tau, "ring_w": 0, "freq_window": WINDOW,
           "freq_limit": TURN - 1}
    ctl = {"gear": GEAR_ACQ, "freeze": 0, "centre_load": 0, "centre": 0}
    reference, average, count, steady_at = 0, 0, 0, None
    shift, band = (AVERAGE_SHIFT, STEADY) if mod in CROSS else (0, SQUARE_STEADY)
    freqs = np.zeros(SYMBOLS)
    for n in range(SYMBOLS):
        z = loop.derotate((int(y_i[n]), int(y_q[n])), ((0, 0), (0, 0)), cfg)
        out = loop.update(z, (1, 1), (0, 0), ctl, cfg, PROFILE_CPD, 1 << 20)
        freqs[n] = out["loop_freq"]
        base = average if count else out["loop_freq"]
        move = (out["loop_freq"] - average) >> shift if count else 0
        steady = count and -band <= average - reference < band
        average = base + move
        if steady:
            count += 1
        else:
            reference, count = base, 1
        if count >= DWELL and steady_at is None:
            steady_at = n + 1
    return steady_at, freqs / TURN


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--qam512", action="store_true", help="the 512-QAM case alone")
    args = parser.parse_args()
    rng = np.random.default_rng(int(os.environ.get("SEED", "1")))
    errors = 0
    for mod, esn0_db in CASES_512 if args.qam512 else CASES:
        y_i, y_q = stream(rng, mod, esn0_db)
        lines = []
        for label, tau in (("gated", 0), ("ungated", 1)):
            steady_at, freqs = acquire(y_i, y_q, mod, tau)
            tail = freqs[-TAIL:] - OFFSET
            lines.append((label, steady_at, np.mean(tail), np.std(tail)))
        for label, steady_at, mean, deviation in lines:
            print(f"{NAMES[mod]} at {esn0_db} dB, {label}: steady from job "
                  f"{steady_at if steady_at else 'never'}, LOOP_FREQ over the last {TAIL} jobs "
                  f"{mean * 1024:+.3f} Rs/1024 from the offset, deviation {deviation * 1024:.3f} Rs/1024")
        _, steady_at, mean, deviation = lines[0]
        if steady_at is None or abs(mean) * 1024 > 0.25 or deviation * 1024 > 0.75:
            errors += 1
            print("  the gated CPD does not hold LOOP_FREQ steady at the offset")
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
