#!/usr/bin/env python3
"""ACQ with the gated CPD in the model's carrier loop, against the recovery controller's steady rule."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from carrier.gate_loop import OFFSET, acquire, stream  # noqa: E402
from model.carrier_loop import DET_CPD  # noqa: E402

PROFILE_CPD = 0x16440C81  # PROFILE1 reset value
TAIL = 4000
# (MOD, Es/N0 in dB). In ACQ the CMA equalizer leaves 256-QAM about 20 dB of MER.
CASES = [(5, 20), (5, 25), (5, 30), (1, 20), (3, 25), (4, 25), (7, 25)]
# 512-QAM holds LOOP_FREQ steady off the offset at 25 dB, although its noiseless gated
# characteristic has one rising zero
CASES_512 = [(6, 25)]
NAMES = ("QPSK", "16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM", "512-QAM", "1024-QAM")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--qam512", action="store_true", help="the 512-QAM case alone")
    args = parser.parse_args()
    rng = np.random.default_rng(int(os.environ.get("SEED", "1")))
    errors = 0
    for mod, esn0_db in CASES_512 if args.qam512 else CASES:
        y_i, y_q, turn = stream(rng, mod, esn0_db)
        lines = []
        for label, tau in (("gated", 0), ("ungated", 1)):
            steady_at, freqs, _ = acquire(y_i, y_q, turn, mod, tau, DET_CPD, PROFILE_CPD)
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
