#!/usr/bin/env python3
"""Block power of RRC-shaped QAM against the level-step detector's ratios, in floating point."""
import argparse
import math

import numpy as np

from test_agc import impaired_signal

UP = 128 / 64  # LEVEL_STEP reset value
DOWN = 102 / 256
BLOCK = 16  # symbols


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--symbols", type=int, default=400000)
    parser.add_argument("--esn0", type=float, default=30.0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    print("mod  sps  blocks  std    min    max    below DOWN  above UP  two in a row")
    for modulation in (0, 5, 7):
        for sps in (2, 4, 8, 14):
            count = args.symbols * sps
            clean = impaired_signal(rng, modulation, count + 64 * sps, sps)[0][:count]
            noise = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) \
                * math.sqrt(sps * 10 ** (-args.esn0 / 10) * np.mean(np.abs(clean) ** 2) / 2)
            power = np.abs(clean + noise) ** 2
            power /= power.mean()
            blocks = power[:count // (BLOCK * sps) * BLOCK * sps].reshape(-1, BLOCK * sps).mean(1)
            outside = (blocks < DOWN) | (blocks > UP)
            pairs = int(np.sum(outside[1:] & outside[:-1]))
            print(f"{modulation:3d} {sps:4d} {len(blocks):7d}  {blocks.std():.3f}  "
                  f"{blocks.min():.3f}  {blocks.max():.3f}  {int(np.sum(blocks < DOWN)):10d}  "
                  f"{int(np.sum(blocks > UP)):8d}  {pairs:12d}")


if __name__ == "__main__":
    main()
