#!/usr/bin/env python3
import os
import sys

import numpy as np

import signals
import unit_run

SEED = int(os.environ.get("SEED", "1"))
SYMBOLS = 24000
SETTLE = 4000  # symbols before the measurement
TURN = 2 ** 32
PROFILE_RESET = 0x16430861
WINDOW_RESET = 1 << 27  # FREQ_WINDOW, Rs/32

# Modulation, Es/N0 in dB and the jitter allocation in dB
CASES = [(7, 38.0, -53.0), (7, 38.0, -53.0), (5, 35.0, -50.0), (5, 35.0, -50.0)]

# 2^12 carrier units is 1e-6 Rs, more than ten times the spread that the
# integrator's own wander gives the mean of a run this long.
FREQ_BOUND = 1 << 12


def rotator_angle(phase):
    """Angle of the rotator's table entry for a loop phase, rad."""
    index = ((np.asarray(phase, dtype=np.int64) + (1 << 19)) >> 20) % 4096
    return np.angle(np.exp(2j * np.pi * index / 4096))


def main():
    rng = np.random.default_rng(SEED)
    profiles = [PROFILE_RESET] * 4
    streams = [signals.rotated_stream(rng, mod, SYMBOLS, snr_db=snr) for mod, snr, _ in CASES]
    jobs = []
    for n in range(SYMBOLS):
        for ch, ((mod, _, _), (y, ym)) in enumerate(zip(CASES, streams)):
            jobs.append(unit_run.make_job(ch=ch, reinit=int(n == 0), mod=mod, gear=2, y=y[n],
                                          ym=ym[n], window=WINDOW_RESET,
                                          centre_load=int(n == 0), centre=0))
    results = unit_run.run_jobs("track", profiles, 4096, jobs, seed=SEED)
    errors, _ = unit_run.compare(jobs, results, profiles, 4096)
    print(f"{len(jobs)} jobs, {errors} differ from the reference")

    for ch, (mod, snr, allocation) in enumerate(CASES):
        mine = [results[i] for i, job in enumerate(jobs) if job["ch"] == ch][SETTLE:]
        angle = rotator_angle([result["phase"] for result in mine])
        jitter = 10 * np.log10(np.mean(angle ** 2))
        freq = np.array([result["loop_freq"] for result in mine], dtype=float)
        line = (f"channel {ch}, MOD {mod} at {snr:.0f} dB: jitter {jitter:.1f} dB "
                f"(allocation {allocation:.0f} dB), LOOP_FREQ mean {freq.mean():+.0f} "
                f"rms {np.sqrt(np.mean(freq ** 2)):.0f} (bound {FREQ_BOUND})")
        print(line)
        if jitter > allocation or abs(freq.mean()) > FREQ_BOUND:
            errors += 1
            print("  jitter above its allocation or mean loop frequency beyond the bound")
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
