#!/usr/bin/env python3
"""Checks that each sweep Es/N0 is the 0.1 dB step nearest a symbol error rate of 1e-6."""
import os
import re
import sys

from check_ser import BITS, symbol_error_rate

TARGET = 1.0e-6
HALF_STEP = 0.05  # dB, half the rounding step
NAMES = ["QPSK", "16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM", "512-QAM", "1024-QAM"]


def sweep_esn0(path):
    text = open(path).read()
    body = text[text.index("task automatic run_sweep"):]
    match = re.search(r"real esn0\[8\] = '\{([^}]*)\}", body)
    if not match:
        sys.exit(f"FAIL: no esn0 table in the sweep of {path}")
    return [float(value) for value in match.group(1).split(",")]


def main():
    bench = os.path.join(os.path.dirname(os.path.abspath(__file__)), "tb_top_system.sv")
    values = sweep_esn0(bench)
    if len(values) != len(BITS):
        print(f"FAIL: {len(values)} Es/N0 values, {len(BITS)} constellations")
        return 1
    failures = 0
    for name, bits, esn0 in zip(NAMES, BITS, values):
        low = symbol_error_rate(bits, esn0 - HALF_STEP)
        here = symbol_error_rate(bits, esn0)
        high = symbol_error_rate(bits, esn0 + HALF_STEP)
        ok = high <= TARGET <= low
        failures += not ok
        print(f"{name:9s} {esn0:5.1f} dB: SER {here:.3e}, {low:.3e} at -{HALF_STEP} dB, "
              f"{high:.3e} at +{HALF_STEP} dB{'' if ok else ' FAIL'}")
    print("FAIL" if failures else "PASS", f"{len(values)} sweep levels, {failures} off the 1e-6 point")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
