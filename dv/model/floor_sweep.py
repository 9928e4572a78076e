#!/usr/bin/env python3
import argparse
import math
import os
import sys
from fractions import Fraction

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "scripts"))

from gen_timing_coef import HB_FRAC_W, design_halfband  # noqa: E402

FS = 14e6
FRAC_W = 28
ONE = 1 << FRAC_W
MU_W = 16
ESN0_DB = 38.0  # white noise at the channelizer output, highest SNR the MER targets use
LIMIT_DB = -45.0
MIN_SYMBOLS = 600
HB_DELAY = 9  # halfband center tap

HB_ODD = np.array(design_halfband()) / 2 ** HB_FRAC_W


# RATE PLAN, AS SOFTWARE SETS IT
def rate_words(rs):
    if rs > 3.5e6:
        return 0, round(ONE * 2 * FS / (4 * rs))
    if rs >= 1.75e6:
        return 1, round(ONE * FS / (4 * rs))
    return 2, round(ONE * FS / (8 * rs))


# FILTERS
def halfband_taps():
    taps = np.zeros(4 * len(HB_ODD) - 1)
    taps[HB_DELAY] = 0.5
    for k, value in enumerate(HB_ODD):
        taps[HB_DELAY - 2 * k - 1] = value
        taps[HB_DELAY + 2 * k + 1] = value
    return taps


def halfband_response(cycles):
    odd = 2 * np.arange(len(HB_ODD)) + 1
    return 0.5 + 2 * np.sum(HB_ODD[:, None] * np.cos(2 * np.pi * odd[:, None] * cycles[None, :]),
                            axis=0)


def lowpass(x):
    return np.convolve(x, halfband_taps())[:len(x)]


def rate_plan_filters(x, plan):
    """Farrow inputs, the input time of Farrow input 0, and the input samples per Farrow input."""
    if plan == 0:
        # Odd phase: midpoint of X[5] and X[4], then X[4] itself
        odd = np.zeros(len(x), dtype=complex)
        for k, value in enumerate(HB_ODD):
            odd += 2 * value * (np.roll(x, 4 - k) + np.roll(x, 5 + k))
        odd[:HB_DELAY + 1] = 0
        delayed = np.concatenate([np.zeros(4), x[:-4]])
        farrow_in = np.empty(2 * len(x), dtype=complex)
        farrow_in[0::2] = odd
        farrow_in[1::2] = delayed
        return farrow_in, -4.5, 0.5
    if plan == 1:
        return lowpass(x), -float(HB_DELAY), 1.0
    decimated = lowpass(x)[1::2]
    return lowpass(decimated), 1.0 - HB_DELAY - 2 * HB_DELAY, 2.0


def plan_response(freqs, plan):
    if plan == 0:
        return halfband_response(freqs / (2 * FS))
    if plan == 1:
        return halfband_response(freqs / FS)
    return halfband_response(freqs / FS) * halfband_response(freqs / (FS / 2))


# TIMING NCO AND CUBIC FARROW
def nco_positions(count, inc, farrow_new, start):
    """Farrow input positions (newest index minus base plus mu) of the T/4 interpolants."""
    p = start
    newest = -1
    positions = []
    for new in farrow_new:
        newest += new
        p -= new * ONE
        taken = 0
        while p < -ONE and taken < 2:
            base = -(p >> FRAC_W)
            mu = (p & (ONE - 1)) >> (FRAC_W - MU_W)
            positions.append((newest - base, mu / 2 ** MU_W, p))
            p += inc
            taken += 1
        if len(positions) >= count:
            break
    return positions


def farrow(farrow_in, positions):
    out = np.empty(len(positions), dtype=complex)
    for n, (index, mu, _) in enumerate(positions):
        xm1, x0, x1, x2 = farrow_in[index - 1:index + 3]
        k3 = (x2 - xm1 + 3 * (x0 - x1)) / 6
        k2 = (xm1 + x1) / 2 - x0
        k1 = x1 - x0 - k2 - k3
        out[n] = x0 + mu * (k1 + mu * (k2 + mu * k3))
    return out


def farrow_new_pattern(plan, jobs):
    if plan == 0:
        return [2] * jobs
    if plan == 1:
        return [1] * jobs
    return [n % 2 for n in range(jobs)]


# SIGNAL
def periodic_setup(rs, min_symbols):
    ratio = Fraction(FS / rs).limit_denominator(2000)
    symbols = ratio.denominator * math.ceil(min_symbols / ratio.denominator)
    samples = symbols * ratio.numerator // ratio.denominator
    return symbols, samples, ratio


def rrc_spectrum(freqs, rs, rolloff):
    f = np.abs(freqs) / rs
    low = (1 - rolloff) / 2
    high = (1 + rolloff) / 2
    out = np.where(f <= low, 1.0, 0.0)
    edge = (f > low) & (f < high)
    out[edge] = np.sqrt(0.5 * (1 + np.cos(np.pi / rolloff * (f[edge] - low))))
    return out


def evaluate(bins, coefficients, period, times):
    """Band-limited periodic signal at arbitrary times (seconds)."""
    out = np.empty(len(times), dtype=complex)
    for start in range(0, len(times), 2048):
        chunk = times[start:start + 2048]
        out[start:start + 2048] = np.exp(2j * np.pi * np.outer(chunk, bins / period)) @ coefficients
    return out


# ONE SYMBOL RATE
def run_rate(rs, rolloff, rng, min_symbols=MIN_SYMBOLS, offset=0.0, noise=True):
    plan, inc = rate_words(rs)
    symbols, samples, _ = periodic_setup(rs, min_symbols)
    period = symbols / rs
    levels = np.arange(-7, 8, 2)
    data = rng.choice(levels, symbols) + 1j * rng.choice(levels, symbols)

    # Signal spectrum on the period's bins
    spectrum = np.fft.fft(data)
    bins = np.fft.fftfreq(symbols, 1 / symbols)
    band = np.abs(bins / period) <= (1 + rolloff) * rs / 2
    wide_bins = np.concatenate([bins[band] + m * symbols for m in (-1, 0, 1)])
    wide_spec = np.concatenate([spectrum[band]] * 3)
    shape = rrc_spectrum(wide_bins / period, rs, rolloff)
    keep = shape > 0
    bins_used = wide_bins[keep]
    coefficients = wide_spec[keep] * shape[keep] / symbols
    # A positive offset moves the signal earlier, so the samples fall late in the symbol
    shift = offset / rs
    x = evaluate(bins_used, coefficients, period, np.arange(samples) / FS + shift)
    x = np.tile(x, 3)  # three periods, the first settles the filters

    # Front end on the signal
    farrow_in, time0, step = rate_plan_filters(x, plan)
    pattern = farrow_new_pattern(plan, len(x))
    count = int(len(farrow_in) / (inc / ONE)) - 16
    positions = nco_positions(count, inc, pattern, -ONE)
    positions = [pos for pos in positions if pos[0] >= 1 and pos[0] + 2 < len(farrow_in)]
    t4 = farrow(farrow_in, positions)

    # Exact resampling of the same band through the same fixed filters
    times = np.array([(time0 + step * (index + p_frac)) / FS
                      for index, _, p_frac in ((i, m, (p & (ONE - 1)) / ONE)
                                               for i, m, p in positions)])
    ideal_t4 = evaluate(bins_used, coefficients * plan_response(bins_used / period, plan),
                        period, times + shift)

    # Decimate to T/2 on the interpolants of parity 1
    taps = halfband_taps()
    t2 = np.convolve(t4, taps)[:len(t4)][1::2]
    ideal_t2 = np.convolve(ideal_t4, taps)[:len(t4)][1::2]
    t2_times = times[1::2] - HB_DELAY * (times[1] - times[0]) + shift
    third = len(t2) // 3
    window = slice(third, 2 * third)
    signal_power = np.mean(np.abs(ideal_t2[window]) ** 2)
    interp_error = np.mean(np.abs(t2[window] - ideal_t2[window]) ** 2)

    folded = 0.0
    if noise:
        folded = folded_noise(rs, rolloff, plan, inc, samples, pattern, signal_power, rng)
    result = {
        "plan": plan,
        "interp_db": 10 * np.log10(interp_error / signal_power),
        "fold_db": 10 * np.log10(folded / signal_power) if folded > 0 else -np.inf,
        "floor_db": 10 * np.log10((interp_error + folded) / signal_power),
        "t2": t2[window],
        "t2_times": t2_times[window],
        "signal_power": signal_power,
    }
    return result


def folded_noise(rs, rolloff, plan, inc, samples, pattern, signal_power, rng):
    """In-band T/2 power from the noise outside the band, white at the channelizer output."""
    noise = rng.standard_normal(samples) + 1j * rng.standard_normal(samples)
    noise *= np.sqrt(signal_power * (FS / rs) / 10 ** (ESN0_DB / 10) / 2)
    spectrum = np.fft.fft(noise)
    freqs = np.fft.fftfreq(samples, 1 / FS)
    spectrum[np.abs(freqs) <= (1 + rolloff) * rs / 2] = 0
    outside = np.tile(np.fft.ifft(spectrum), 3)

    farrow_in, _, _ = rate_plan_filters(outside, plan)
    count = int(len(farrow_in) / (inc / ONE)) - 16
    positions = nco_positions(count, inc, pattern, -ONE)
    positions = [pos for pos in positions if pos[0] >= 1 and pos[0] + 2 < len(farrow_in)]
    t2 = np.convolve(farrow(farrow_in, positions), halfband_taps())[:len(positions)][1::2]
    third = len(t2) // 3
    part = t2[third:2 * third]
    window = np.blackman(len(part))
    spectrum = np.fft.fft(part * window)
    freqs = np.fft.fftfreq(len(part), 1 / (2 * rs))
    band = np.abs(freqs) <= (1 + rolloff) * rs / 2
    return np.sum(np.abs(spectrum[band]) ** 2) / np.sum(window ** 2) / len(part)


# GARDNER S-CURVE
def gardner_slope(rs, rolloff, rng):
    """Mean detector output per unit signal power against the on-time sampling offset."""

    def measure(offset):
        result = run_rate(rs, rolloff, rng, min_symbols=400, offset=offset, noise=False)
        t2 = result["t2"]
        phase = result["t2_times"] * rs
        wrapped = phase - np.round(phase)

        # The on-time samples are the half nearer the symbol centers
        first = 0 if np.mean(np.abs(wrapped[0::2])) < np.mean(np.abs(wrapped[1::2])) else 1
        ontime = t2[first::2]
        mid = t2[first + 1::2]
        n = min(len(ontime) - 1, len(mid))
        error = np.real(mid[:n] * np.conj(ontime[:n] - ontime[1:n + 1]))
        return np.mean(wrapped[first::2]), np.mean(error) / result["signal_power"]

    # Sweep half a symbol and fit the points near the symbol instants
    points = [measure(offset) for offset in np.arange(0.0, 0.5, 0.04)]
    points = [point for point in points if abs(point[0]) <= 0.12]
    measured = np.array([point[0] for point in points])
    means = np.array([point[1] for point in points])
    slope = np.polyfit(measured, means, 1)[0]
    return measured, means, slope


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="named rates only")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols", type=int, default=MIN_SYMBOLS,
                        help="least symbols per period of the test signal")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    named = [1.0, 1.75, 3.5, 3.6, 5.0, 6.952, 7.0]
    fine = [] if args.quick else list(np.round(np.arange(1.0, 7.0001, 0.25), 3))
    rates = sorted(set(named + fine))
    worst = -np.inf
    print(f"{'Rs Msym/s':>10} {'plan':>4} {'rolloff':>7} {'interp dB':>9} {'fold dB':>8} "
          f"{'floor dB':>8}")
    for rate in rates:
        for rolloff in (0.12, 0.25):
            result = run_rate(rate * 1e6, rolloff, rng, min_symbols=args.symbols)
            worst = max(worst, result["floor_db"])
            print(f"{rate:10.3f} {result['plan']:4d} {rolloff:7.2f} {result['interp_db']:9.1f} "
                  f"{result['fold_db']:8.1f} {result['floor_db']:8.1f}", flush=True)

    for rate in (1.5, 5.0):
        for rolloff in (0.12, 0.25):
            offsets, means, slope = gardner_slope(rate * 1e6, rolloff, rng)
            print(f"Gardner at {rate} Msym/s, rolloff {rolloff}: slope {slope:+.3f} per T "
                  f"(offsets " + " ".join(f"{value:+.3f}" for value in offsets) + ")")

    print(f"worst floor {worst:.1f} dB, limit {LIMIT_DB} dB")
    if worst > LIMIT_DB:
        print("FAIL: error floor above the limit")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
