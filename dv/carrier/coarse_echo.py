#!/usr/bin/env python3
"""Coarse frequency error with one echo in the FFE input, for the estimator and the ones weighed.

Each case is an RRC-shaped T/2 stream (roll-off 0.15) with one echo, fed to
the bit-accurate coarse estimator of the model as the FFE's centre pair.
The table gives the error at the end of a SETTLE of 4,096 symbols and the
worst error over its last 1,024 symbols, in Rs, for these estimates:

  lag-T/2    the angle of R1, the estimate of a cross constellation
  4th T/2    the fourth power of the lag-T/2 products, resolved modulo
             Rs/2 by the angle of R1
  4th T      the fourth-power line L, resolved modulo Rs/4 by the angle
             of R1
  estimate   COARSE_FREQ, L resolved by the R1 and R3 metric
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.carrier import CoarseEstimator  # noqa: E402
from model.carrier_loop import rotate, sincos  # noqa: E402
from model.constellation import points  # noqa: E402
from model.gen_case import rrc  # noqa: E402

SETTLE = 4096
TURN = 2**32


def stream(mod, count, offset, gain, delay, esn0, seed):
    """On-time and mid samples on the common grid, the echo delay in symbols."""
    rng = np.random.default_rng(seed)
    grid = points(mod)
    pick = grid[rng.integers(len(grid), size=count)]
    data = (pick[:, 0] + 1j * pick[:, 1]) * 512.0
    upsampled = np.zeros(2 * count, dtype=complex)
    upsampled[::2] = data
    taps = np.arange(-32, 33) / 2
    pulse = rrc(taps, 0.15) + gain * rrc(taps - delay, 0.15)
    samples = np.convolve(upsampled, pulse, mode="same")
    samples *= np.exp(1j * np.pi * offset * np.arange(2 * count))
    sigma = np.sqrt(np.mean(np.abs(data) ** 2) / 10 ** (esn0 / 10) / 2)
    samples += sigma * (rng.standard_normal(2 * count) + 1j * rng.standard_normal(2 * count))
    grid_value = np.clip(np.floor(np.stack([samples.real, samples.imag]) + 0.5), -32768, 32767)
    values = [(int(i), int(q)) for i, q in grid_value.T]
    return values[2::2], values[1::2]


def wrapped(value, period=1.0):
    return (value + period / 2) % period - period / 2


def measure(mod, offset, gain, delay, esn0, seed):
    ontime, mid = stream(mod, SETTLE + 2, offset, gain, delay, esn0, seed)
    estimator = CoarseEstimator()
    fourth_half = 0j
    errors = {"lag-T/2": [], "4th T/2": [], "4th T": [], "estimate": []}
    for n in range(1, SETTLE + 1):
        pair = (mid[n], ontime[n])
        coarse = estimator.step(pair, mod, sincos, rotate)
        x, x_mid = complex(*ontime[n]), complex(*mid[n])
        x_prev = complex(*ontime[n - 1])
        sample = ((x_mid * np.conj(x_prev)) / 2**24) ** 4 + ((x * np.conj(x_mid)) / 2**24) ** 4
        fourth_half += (sample - fourth_half) / 1024
        if n <= SETTLE - 1024:
            continue
        lag = np.angle(complex(*estimator.r1)) / np.pi
        half = np.angle(fourth_half) / (4 * np.pi)
        half += np.round((lag - half) * 2) / 2
        line = np.angle(complex(*estimator.line)) / (8 * np.pi)
        line += np.round((lag - line) * 4) / 4
        for name, value in (("lag-T/2", lag), ("4th T/2", half), ("4th T", line),
                            ("estimate", coarse / TURN)):
            errors[name].append(wrapped(value - offset))
    return {name: (values[-1], max(abs(v) for v in values)) for name, values in errors.items()}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--esn0", type=float, default=40.0)
    parser.add_argument("--gain", type=float, default=0.316)
    parser.add_argument("--mods", default="0,3,5,7")
    parser.add_argument("--offsets", default="0,0.3,-0.26")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    names = ("lag-T/2", "4th T/2", "4th T", "estimate")
    print("MOD delay degrees offset | " + " | ".join(f"{name:>15}" for name in names))
    worst = {name: 0.0 for name in names}
    for mod in (int(m) for m in args.mods.split(",")):
        for delay in (0.5, 2.0):
            for degrees in (0, 90, 180, 270):
                for offset in (float(f) for f in args.offsets.split(",")):
                    gain = args.gain * np.exp(1j * np.radians(degrees))
                    result = measure(mod, offset, gain, delay, args.esn0,
                                     args.seed + degrees + int(100 * delay))
                    cells = []
                    for name in names:
                        end, peak = result[name]
                        worst[name] = max(worst[name], peak)
                        cells.append(f"{end:+.4f} ({peak:.4f})")
                    print(f"{mod:3d} {delay:5.1f} {degrees:7d} {offset:+6.2f} | " + " | ".join(cells),
                          flush=True)
    print("worst " + ", ".join(f"{name} {worst[name]:.4f}" for name in names))


if __name__ == "__main__":
    main()
