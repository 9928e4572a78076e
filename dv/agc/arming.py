#!/usr/bin/env python3
"""Arming age and false steps of the level-step detector from a reinit, on the bit-accurate model.

Each trial starts a channel at a random level, modulation and symbol rate with no step in
its input, and runs the model's AGC for a fixed number of samples. Any detection is a false
step and fails the run. The age at which the detector armed is printed by rate, with the
trials that did not arm.
"""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.agc import Agc, LEVEL_STEP_RESET  # noqa: E402
from test_agc import impaired_signal  # noqa: E402

AGC_LOOP = 0x4CEEE
FS = 14.0  # Msample/s
RATES = (1.0, 2.0, 3.5, 14 / 3, 7.0)  # Msym/s, whole samples per symbol
MODULATIONS = (0, 5, 7)
FULL_SCALE = 2048  # 12-bit input


def owed_counts(rate, count):
    """T/4 interpolants owed by each input sample at the rate."""
    quarters = np.floor(np.arange(count + 1) * 4 * rate / FS).astype(int)
    return np.diff(quarters)


def trial(rng, modulation, rate, level_db, esn0, count):
    sps = round(FS / rate)
    clean = impaired_signal(rng, modulation, count + 64 * sps, sps)[0][:count]
    clean /= math.sqrt(np.mean(np.abs(clean) ** 2))
    noise = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) \
        * math.sqrt(sps * 10 ** (-esn0 / 10) / 2)
    rms = FULL_SCALE * 10 ** (level_db / 20)
    signal = (clean + noise) * rms
    x_i = np.clip(np.round(signal.real), -2048, 2047).astype(int)
    x_q = np.clip(np.round(signal.imag), -2048, 2047).astype(int)
    owed = owed_counts(rate, count)

    agc = Agc(modulation)
    armed_at, steps = None, []
    for n in range(count):
        agc.step(int(x_i[n]), int(x_q[n]), modulation, AGC_LOOP, owed=int(owed[n]),
                 level_step=LEVEL_STEP_RESET)
        if agc.armed and armed_at is None:
            armed_at = n + 1
        if agc.pending:
            steps.append(n)
    return armed_at, steps


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--trials", type=int, default=60)
    parser.add_argument("--samples", type=int, default=24000)
    parser.add_argument("--levels", default="-30:-6",
                        help="input RMS range in dB of full scale, low:high")
    parser.add_argument("--esn0", type=float, default=30.0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    low, high = (float(value) for value in args.levels.split(":"))

    late = 1 << (((AGC_LOOP >> 12) & 0xF) + 2)  # the age at which the detector used to arm
    false_steps = 0
    armed = {rate: [] for rate in RATES}
    never = 0
    for number in range(args.trials):
        modulation = MODULATIONS[number % len(MODULATIONS)]
        rate = RATES[(number // len(MODULATIONS)) % len(RATES)]
        level_db = rng.uniform(low, high)
        armed_at, steps = trial(rng, modulation, rate, level_db, args.esn0, args.samples)
        if steps:
            false_steps += len(steps)
            print(f"trial {number}: mod {modulation}, {rate:.2f} Msym/s, "
                  f"level {level_db:.1f} dBFS, false steps at {steps[:4]}, armed at {armed_at}")
        if armed_at is None:
            never += 1
            print(f"trial {number}: mod {modulation}, {rate:.2f} Msym/s, "
                  f"level {level_db:.1f} dBFS, not armed in {args.samples} samples")
        else:
            armed[rate].append((armed_at, level_db))
    print(f"rate Msym/s | trials | armed before {late} samples | median | latest (samples) | "
          "latest (symbols) | its level dBFS")
    for rate in RATES:
        ages = sorted(armed[rate])
        if ages:
            early = sum(age < late for age, _ in ages)
            print(f"{rate:10.2f} | {len(ages):6d} | {early:6d} | {ages[len(ages) // 2][0]:6d} | "
                  f"{ages[-1][0]:6d} | {ages[-1][0] * rate / FS:6.0f} | {ages[-1][1]:.1f}")
    print(f"{args.trials} trials, {never} not armed, {false_steps} false steps")
    print("PASS" if false_steps == 0 else "FAIL")
    sys.exit(0 if false_steps == 0 else 1)

if __name__ == "__main__":
    main()
