#!/usr/bin/env python3
"""Coarse frequency estimator on T/2 samples, offsets across +-Rs/2, with and without an echo."""
import argparse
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


def root_raised_cosine(rolloff, span, delay=0.0):
    """Unit-energy root-raised-cosine pulse sampled at T/2, late by delay symbols."""
    t = np.arange(-span, span + 0.5, 0.5) - delay
    pulse = np.empty_like(t)
    for index, x in enumerate(t):
        if abs(x) < 1e-9:
            pulse[index] = 1 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(4 * rolloff * x) - 1) < 1e-9:
            pulse[index] = rolloff / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                                                  + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            pulse[index] = ((np.sin(np.pi * x * (1 - rolloff))
                             + 4 * rolloff * x * np.cos(np.pi * x * (1 + rolloff)))
                            / (np.pi * x * (1 - (4 * rolloff * x) ** 2)))
    return pulse


def t2_stream(rng, mod, count, freq, snr_db, rolloff, echo=None):
    """On-time and mid samples; raised-cosine pulses, or with an echo RRC pulses as the FFE sees them."""
    data = signals.symbols(rng, mod, count) * 512
    upsampled = np.zeros(2 * count, dtype=complex)
    upsampled[::2] = data
    if echo is None:
        samples = np.convolve(upsampled, raised_cosine(rolloff, 8), mode="same")
    else:
        gain, delay = echo
        pulse = root_raised_cosine(rolloff, 8) + gain * root_raised_cosine(rolloff, 8, delay)
        samples = np.convolve(upsampled, pulse, mode="same")
    t = np.arange(2 * count) / 2
    samples = samples * np.exp(2j * np.pi * freq * t)
    sigma = np.sqrt(np.mean(np.abs(data) ** 2) / 10 ** (snr_db / 10) / 2)
    samples += sigma * (rng.standard_normal(2 * count) + 1j * rng.standard_normal(2 * count))
    mid = signals.to_grid(samples[1::2])  # between on-time n-1 and n, so mid of pair n
    ontime = signals.to_grid(samples[2::2])
    return ontime[: count - 1], mid[: count - 1]


def plain_streams(rng):
    streams = []
    for index, freq in enumerate(OFFSETS):
        mod = [5, 0, 3, 7, 4][index % 5]
        rolloff = [0.12, 0.15, 0.25][index % 3]
        streams.append((freq, t2_stream(rng, mod, SYMBOLS + 1, freq, 30, rolloff) + (mod,)))
    return streams


def echo_streams(rng):
    """A -10 dB echo at T/2 and 2T in four phases on QPSK, 64-, 256- and 1024-QAM at 40 dB."""
    streams = []
    index = 0
    for delay in (0.5, 2.0):
        for degrees in (0, 90, 180, 270):
            for mod in (0, 3, 5, 7):
                freq = [0.0, 0.3, -0.26, 0.13][index % 4]
                gain = 0.316 * np.exp(1j * np.radians(degrees))
                stream = t2_stream(rng, mod, SYMBOLS + 1, freq, 40, 0.15, (gain, delay))
                streams.append((freq, stream + (mod,)))
                index += 1
    return streams


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--echo", action="store_true", help="RRC pulses with one -10 dB echo")
    args = parser.parse_args()
    rng = np.random.default_rng(SEED)
    profiles = [unit_run.profile_word((1, 4), (3, 9), (4, 11))] * 4
    streams = echo_streams(rng) if args.echo else plain_streams(rng)
    # The estimator takes the FFE's centre pair x and x_m. The FFE output y is given the
    # opposite offset, so an estimate taken from y would fail every nonzero offset.
    jobs = []
    for n in range(SYMBOLS):
        for ch, (_, (ontime, mid, mod)) in enumerate(streams):
            mirrored = (ontime[n][0], min(-ontime[n][1], 32767))
            jobs.append(unit_run.make_job(ch=ch, reinit=int(n == 0), mod=mod, y=mirrored,
                                          x=ontime[n], ym=mid[n], window=1 << 26))
    results = unit_run.run_jobs("coarse_echo" if args.echo else "coarse", profiles, 4096, jobs,
                                seed=SEED)
    errors, _ = unit_run.compare(jobs, results, profiles, 4096)
    print(f"{len(jobs)} jobs, {errors} differ from the reference")

    for ch, (freq, (_, _, mod)) in enumerate(streams):
        estimate = np.array([results[i]["coarse"] for i, job in enumerate(jobs) if job["ch"] == ch])
        error = ((estimate[SETTLE:] - freq * TURN + TURN / 2) % TURN - TURN / 2) / TURN
        mean, worst = np.mean(error), np.max(np.abs(error))
        print(f"channel {ch} MOD {mod} offset {freq:+.2f} Rs: mean error {mean:+.5f} Rs, "
              f"worst {worst:.5f} Rs")
        if abs(mean) > 1 / 32 or worst > 1 / 16:
            errors += 1
            print("  outside Rs/32 mean or Rs/16 worst")
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
