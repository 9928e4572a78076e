#!/usr/bin/env python3
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)
sys.path.insert(0, os.path.join(DV, "carrier"))

from coarse_echo import stream, wrapped  # noqa: E402
from model.carrier import FOURTH_SCALE, square  # noqa: E402

MOD = 6
RS = 7.0e6
PULL_IN = 0.004  # distance from which a window of 512-QAM reaches diagonal lock
LINE_SHIFTS = (11, 13, 15)
LAGS = (1, 2, 3, 4, 9, 16)
CHAIN = (1, 3, 9)

# Echo (delay in symbols, degrees) and offset in kHz, after the 512-QAM channels of
# toprec_echo_start_phases_16_512_40db and channel 4 of toprec_echo_start_random_512_40db
CASES = {
    "none": [(None, 0, offset) for offset in (-150, 0, 30, 290)],
    "T/2": [(0.5, 90, 0), (0.5, -90, 0), (0.5, 90, 30), (0.5, -90, -30), (0.5, 90, -30),
            (0.5, 270, -30), (0.5, 0, 30), (0.5, 180, 30)],
    "2T": [(2.0, 90, -30), (2.0, 270, -30), (2.0, 0, 30), (2.0, 180, 30), (2.0, 150, 30)],
}


def line_terms(ontime):
    """(x(n) conj(x(n-1)))^4 with the datapath's truncations, as model.carrier.fourth_term."""
    x = np.array(ontime, dtype=np.int64)
    o_i, o_q, p_i, p_q = x[1:, 0], x[1:, 1], x[:-1, 0], x[:-1, 1]
    u_i = ((o_i * p_i) >> 3) + ((o_q * p_q) >> 3)
    u_q = ((o_q * p_i) >> 3) - ((o_i * p_q) >> 3)
    shift = FOURTH_SCALE[MOD]
    v = (np.clip(u_i >> shift, -2048, 2047), np.clip(u_q >> shift, -2048, 2047))
    w_i, w_q = square(v, 8)
    return np.concatenate([[0], w_i * w_i - w_q * w_q]), np.concatenate([[0], 2 * w_i * w_q])


def line_average(terms, shift):
    """L = L + trunc(l - L + 2^(shift-1), shift) per part."""
    out = []
    for part in terms:
        value, trace = 0, np.empty(len(part), dtype=np.int64)
        for n, term in enumerate(part.tolist()):
            value += (term - value + (1 << (shift - 1))) >> shift
            trace[n] = value
        out.append(trace)
    return out[0] + 1j * out[1]


def leaky(values, shift):
    """y(n) = y(n-1) + 2^-shift (x(n) - y(n-1)), as a scaled running sum."""
    alpha = 2.0 ** -shift
    decay = (1 - alpha) ** np.arange(len(values))
    return alpha * decay * np.cumsum(values / decay)


def case(arguments):
    (delay, degrees, offset_khz), seed, symbols, shift, reads = arguments
    offset = offset_khz * 1e3 / RS
    echo = 0.316 * np.exp(1j * np.radians(degrees)) if delay else 0.0
    ontime, _ = stream(MOD, symbols + 2, offset, echo, delay or 0.5, 40.0, seed)
    errors = {}
    terms = line_terms(ontime)
    for line_shift in LINE_SHIFTS:
        line = line_average(terms, line_shift)
        errors[f"line {line_shift}"] = [wrapped(np.angle(line[n]) / (8 * np.pi) - offset, 0.25)
                                        for n in reads]
    x = np.array([complex(*value) for value in ontime]) / 2**14
    fourth = x ** 4
    estimates = {}
    for lag in LAGS:
        product = np.zeros(len(x), dtype=complex)
        product[lag:] = fourth[lag:] * np.conj(fourth[:-lag])
        average = leaky(product, shift)
        estimates[lag] = [np.angle(average[n]) / (8 * np.pi * lag) for n in reads]
        errors[f"lag {lag}"] = [wrapped(value - offset, 0.25 / lag) for value in estimates[lag]]
    chain = []
    for index in range(len(reads)):
        value = estimates[CHAIN[0]][index]
        for lag in CHAIN[1:]:
            fine = estimates[lag][index]
            value = fine + np.round((value - fine) * 4 * lag) / (4 * lag)
        chain.append(wrapped(value - offset, 0.25))
    errors["chain"] = chain
    return delay, errors


def main():
    parser = argparse.ArgumentParser(
        description="Error of fourth-power frequency estimates of 512-QAM behind an echo, each "
        "modulo its own ambiguity: the line L of the coarse estimator (bit-accurate, its average "
        "at each shift of LINE_SHIFTS), the lag-D products x(n)^4 conj(x(n-D)^4) of the on-time "
        "samples in floating point (modulo Rs/(4 D)), and the chain of lags 1, 3 and 9, each "
        "resolved by the one before. The streams are those of coarse_echo.py.")
    parser.add_argument("--seeds", default="1,2,3,4")
    parser.add_argument("--symbols", type=int, default=32768)
    parser.add_argument("--reads", default="8192,16384,32768")
    parser.add_argument("--shift", type=int, default=13, help="leaky shift of the lag-D averages")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    reads = [int(text) for text in args.reads.split(",")]
    cases = [(entry, int(seed), args.symbols, args.shift, reads)
             for group in CASES.values() for entry in group for seed in args.seeds.split(",")]
    with Pool(args.jobs) as pool:
        results = pool.map(case, cases)
    names = list(results[0][1])
    print(f"512-QAM, 40 dB, echo 0.316, seeds {args.seeds}, lag-D shift {args.shift}; "
          f"RMS error / largest error / share within {PULL_IN} Rs, in Rs")
    for group, entries in CASES.items():
        chosen = [errors for (entry, _, _, _, _), (_, errors) in zip(cases, results) if entry in entries]
        print(f"{group}, {len(chosen)} runs")
        for name in names:
            cells = []
            for index, read in enumerate(reads):
                values = np.array([errors[name][index] for errors in chosen])
                within = np.mean(np.abs(values) < PULL_IN)
                cells.append(f"{read:6d}: {np.sqrt(np.mean(values ** 2)):.4f} "
                             f"{np.max(np.abs(values)):.4f} {within:4.0%}")
            print(f"  {name:8s} " + " | ".join(cells))


if __name__ == "__main__":
    main()
