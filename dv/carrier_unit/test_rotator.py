#!/usr/bin/env python3
"""Sin/cos table and rotator against NumPy, through the S-curve phase of the unit."""
import os
import random
import sys

import numpy as np

import unit_run

SEED = int(os.environ.get("SEED", "1"))


def main():
    rng = random.Random(SEED)
    profiles = [unit_run.profile_word((4, 10), (6, 14), (7, 16))] * 4
    jobs = []
    for index in range(6000):
        ch = index % 24
        phase = rng.randrange(1 << 16)
        y = (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
        if index % 3 == 0:
            y = (rng.randint(-16000, 16000), rng.randint(-16000, 16000))
        jobs.append(unit_run.make_job(ch=ch, reinit=int(index < 24), scurve=1, scurve_phase=phase,
                                      mod=rng.randint(0, 7), y=y, ym=y))
    results = unit_run.run_jobs("rotator", profiles, 4096, jobs, seed=SEED)
    errors, _ = unit_run.compare(jobs, results, profiles, 4096)
    print(f"{len(jobs)} jobs, {errors} differ from the reference")

    # accuracy against floating point, where no output saturates
    y = np.array([complex(*job["y"]) for job in jobs])
    angle = 2 * np.pi * np.array([job["scurve_phase"] for job in jobs]) / 65536
    z = np.array([complex(*result["z"]) for result in results])
    ideal = y * np.exp(-1j * angle)
    inside = (np.abs(ideal.real) < 32000) & (np.abs(ideal.imag) < 32000)
    bound = np.abs(y) * (np.pi / 4096 + 2.0 ** -14 * 1.5) + 1.0
    worst = np.max(np.abs(z - ideal)[inside] - bound[inside])
    snr = 10 * np.log10(np.sum(np.abs(ideal[inside]) ** 2) / np.sum(np.abs(z - ideal)[inside] ** 2))
    print(f"rotator error against exact rotation: worst margin {worst:.2f} LSB, {snr:.1f} dB")
    if worst > 0:
        errors += 1
        print("rotator error above |y| (pi/4096 + 1.5 x 2^-14) + 1 LSB")

    # against rotation by the table angle, each part within half an LSB of output rounding
    # plus half an LSB of Q2.14 on each of the two table values
    index = np.floor(np.array([job["scurve_phase"] for job in jobs]) / 16 + 0.5)
    exact = y * np.exp(-2j * np.pi * index / 4096)
    slack = 0.5 + (np.abs(y.real) + np.abs(y.imag)) * 2.0 ** -15 + 1e-9
    over = np.maximum(np.abs(z.real - exact.real), np.abs(z.imag - exact.imag)) - slack
    worst_table = np.max(over[inside])
    print(f"against rotation by the table angle: worst margin {worst_table:.3f} LSB")
    if worst_table > 0:
        errors += 1
        print("table or rounding error above its bound")
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
