#!/usr/bin/env python3
"""Coarse frequency estimator on T/2 samples of a raised-cosine signal, offsets across +-Rs/2."""
import os
import sys

import numpy as np

import signals
import unit_run

SEED = int(os.environ.get("SEED", "1"))
SYMBOLS = 6000
SETTLE = 3000
OFFSETS = [-0.47, -0.35, -0.24, -0.13, -0.02, 0.0, 0.06, 0.17, 0.26, 0.38, 0.49]
TURN = 2 ** 32


def raised_cosine(rolloff, span):
    """Raised-cosine pulse sampled at T/2, peak 1."""
    t = np.arange(-span, span + 0.5, 0.5)
    pulse = np.sinc(t) * np.cos(np.pi * rolloff * t)
    denominator = 1 - (2 * rolloff * t) ** 2
    edge = np.abs(denominator) < 1e-9
    pulse[~edge] /= denominator[~edge]
    pulse[edge] = np.pi / 4 * np.sinc(1 / (2 * rolloff))
    return pulse


def t2_stream(rng, mod, count, freq, snr_db, rolloff):
    data = signals.symbols(rng, mod, count) * 512
    upsampled = np.zeros(2 * count, dtype=complex)
    upsampled[::2] = data
    samples = np.convolve(upsampled, raised_cosine(rolloff, 8), mode="same")
    t = np.arange(2 * count) / 2
    samples = samples * np.exp(2j * np.pi * freq * t)
    sigma = np.sqrt(np.mean(np.abs(data) ** 2) / 10 ** (snr_db / 10) / 2)
    samples += sigma * (rng.standard_normal(2 * count) + 1j * rng.standard_normal(2 * count))
    mid = signals.to_grid(samples[1::2])  # between on-time n-1 and n, so mid of pair n
    ontime = signals.to_grid(samples[2::2])
    return ontime[: count - 1], mid[: count - 1]


def main():
    rng = np.random.default_rng(SEED)
    profiles = [unit_run.profile_word((1, 4), (3, 9), (4, 11))] * 4
    streams = []
    for index, freq in enumerate(OFFSETS):
        mod = [5, 0, 3, 7][index % 4]
        rolloff = [0.12, 0.15, 0.25][index % 3]
        streams.append(t2_stream(rng, mod, SYMBOLS + 1, freq, 30, rolloff) + (mod,))
    # The estimator takes the FFE's centre pair x and x_m. The FFE output y is given the
    # opposite offset, so an estimate taken from y would fail every nonzero offset.
    jobs = []
    for n in range(SYMBOLS):
        for ch, (ontime, mid, mod) in enumerate(streams):
            mirrored = (ontime[n][0], min(-ontime[n][1], 32767))
            jobs.append(unit_run.make_job(ch=ch, reinit=int(n == 0), mod=mod, y=mirrored,
                                          x=ontime[n], ym=mid[n], window=1 << 26))
    results = unit_run.run_jobs("coarse", profiles, 4096, jobs, seed=SEED)
    errors, _ = unit_run.compare(jobs, results, profiles, 4096)
    print(f"{len(jobs)} jobs, {errors} differ from the reference")

    for ch, freq in enumerate(OFFSETS):
        estimate = np.array([results[i]["coarse"] for i, job in enumerate(jobs) if job["ch"] == ch])
        error = ((estimate[SETTLE:] - freq * TURN + TURN / 2) % TURN - TURN / 2) / TURN
        mean, worst = np.mean(error), np.max(np.abs(error))
        print(f"offset {freq:+.2f} Rs: mean error {mean:+.5f} Rs, worst {worst:.5f} Rs")
        if abs(mean) > 1 / 32 or worst > 1 / 16:
            errors += 1
            print("  outside Rs/32 mean or Rs/16 worst")
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
