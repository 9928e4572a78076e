#!/usr/bin/env python3
"""Checks the stream source's analysis channels from their sample and symbol logs."""
import argparse
import filecmp
import os
import subprocess
import sys

import numpy as np
from scipy import signal

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SAMPLE_RATE = 14.0e6
SPAN = 16
LEVELS = {0: (2, None), 1: (4, None), 2: (6, 3), 3: (8, None),
          4: (12, 7), 5: (16, None), 6: (24, 15), 7: (32, None)}

failures = []


def check(condition, text):
    print(("ok    " if condition else "FAIL: ") + text)
    if not condition:
        failures.append(text)


def symbol_energy(mod):
    levels, corner = LEVELS[mod]
    axis = np.arange(-(levels - 1), levels, 2)
    i, q = np.meshgrid(axis, axis)
    keep = np.ones(i.shape, bool) if corner is None else ~((abs(i) > corner) & (abs(q) > corner))
    return float(np.mean(i[keep] ** 2 + q[keep] ** 2))


def rrc(tau, beta):
    tau = np.asarray(tau, float)
    out = np.empty_like(tau)
    zero = np.abs(tau) < 1e-9
    corner = np.abs(np.abs(tau) - 1 / (4 * beta)) < 1e-9
    rest = ~(zero | corner)
    t = tau[rest]
    out[rest] = ((np.sin(np.pi * t * (1 - beta)) + 4 * beta * t * np.cos(np.pi * t * (1 + beta)))
                 / (np.pi * t * (1 - (4 * beta * t) ** 2)))
    out[zero] = 1 - beta + 4 * beta / np.pi
    out[corner] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                       + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return out


def raised_cosine(tau, beta):
    tau = np.asarray(tau, float)
    denominator = 1 - (2 * beta * tau) ** 2
    safe = np.abs(denominator) > 1e-9
    out = np.full(tau.shape, np.pi / 4 * np.sinc(1 / (2 * beta)))
    out[safe] = np.sinc(tau[safe]) * np.cos(np.pi * beta * tau[safe]) / denominator[safe]
    return out


def parse_settings(line):
    words = line.lstrip("#").split()
    settings = {"path": [], "hit": [], "dropout": []}
    position = 0
    while position < len(words):
        key = words[position]
        if key == "path":
            settings["path"].append(tuple(float(x) for x in words[position + 1:position + 4]))
            position += 4
        elif key == "hit":
            settings["hit"].append((int(words[position + 1]), float(words[position + 2])))
            position += 3
        elif key == "dropout":
            settings["dropout"].append(tuple(int(x) for x in words[position + 1:position + 4]))
            position += 4
        else:
            settings[key] = float(words[position + 1])
            position += 2
    return settings


def load(prefix, ch):
    with open(f"{prefix}_ch{ch:02d}_samples.txt") as handle:
        header = handle.readline()
        changes = [line for line in handle if line.startswith("#")]
    if changes:
        sys.exit(f"channel {ch} settings change during the run, which this script does not follow")
    settings = parse_settings(header)
    samples = np.loadtxt(f"{prefix}_ch{ch:02d}_samples.txt", comments="#", dtype=np.int64)
    symbols = np.loadtxt(f"{prefix}_ch{ch:02d}_symbols.txt", comments="#", dtype=np.int64)
    if not np.array_equal(symbols[:, 0], np.arange(len(symbols))):
        sys.exit(f"channel {ch} symbol log is not in order")
    return settings, samples, symbols


def matched_filter(settings, samples):
    """Matched filter output at every symbol instant, with the known drift."""
    rate = settings["symbol_rate"] * (1 + settings["drift"] * 1e-6)
    t = samples[:, 1] * rate / SAMPLE_RATE
    x = samples[:, 2] + 1j * samples[:, 3]
    count = int(np.floor(t[-1])) + 1
    y = np.zeros(count + SPAN + 1, complex)
    base = np.floor(t).astype(np.int64)
    for offset in range(-SPAN + 1, SPAN + 1):
        k = base + offset
        keep = k >= 0
        np.add.at(y, k[keep], x[keep] * rrc(t[keep] - k[keep], settings["rolloff"]))
    return y[:count] * rate / SAMPLE_RATE


def symbols_complex(symbols, count):
    a = symbols[:count, 1] + 1j * symbols[:count, 2]
    return a.astype(complex)


def check_esn0(ch, settings, samples, symbols):
    y = matched_filter(settings, samples)
    count = min(len(y), len(symbols)) - SPAN
    a = symbols_complex(symbols, count)[SPAN:]
    y = y[SPAN:count]
    gain = np.vdot(a, y) / np.vdot(a, a)
    error = y - gain * a
    measured = 10 * np.log10(abs(gain) ** 2 * symbol_energy(int(settings["mod"]))
                             / np.mean(abs(error) ** 2))
    expected_gain = settings["level"] / np.sqrt(symbol_energy(int(settings["mod"])))
    check(abs(measured - settings["esn0"]) < 0.2,
          f"channel {ch} Es/N0 {measured:.3f} dB over {len(a)} symbols, set {settings['esn0']:.1f} dB")
    check(abs(abs(gain) / expected_gain - 1) < 0.01 and abs(np.angle(gain)) < 0.01,
          f"channel {ch} gain {abs(gain):.2f} at {np.degrees(np.angle(gain)):.2f} degrees, "
          f"expected {expected_gain:.2f}")


def check_spectrum(ch, settings, samples):
    x = samples[:, 2] + 1j * samples[:, 3]
    frequency, power = signal.welch(x, fs=SAMPLE_RATE, nperseg=2048, return_onesided=False)
    frequency = np.fft.fftshift(frequency)
    power = np.fft.fftshift(power)
    best = None
    for rate in settings["symbol_rate"] * np.linspace(0.97, 1.03, 121):
        for beta in np.linspace(0.06, 0.35, 59):
            edge = np.abs(frequency) / rate
            shape = np.where(edge <= (1 - beta) / 2, 1.0,
                             np.where(edge >= (1 + beta) / 2, 0.0,
                                      0.5 * (1 + np.cos(np.pi / beta * (edge - (1 - beta) / 2)))))
            model = np.column_stack([shape, np.ones_like(shape)])
            weights, *_ = np.linalg.lstsq(model, power, rcond=None)
            residual = np.sum((model @ weights - power) ** 2)
            if best is None or residual < best[0]:
                best = (residual, rate, beta)
    _, rate, beta = best
    check(abs(rate / settings["symbol_rate"] - 1) < 0.005,
          f"channel {ch} spectrum symbol rate {rate / 1e6:.4f} Msym/s, set "
          f"{settings['symbol_rate'] / 1e6:.4f}")
    check(abs(beta - settings["rolloff"]) < 0.02,
          f"channel {ch} spectrum roll-off {beta:.3f}, set {settings['rolloff']:.3f}")


def check_carrier(ch, settings, samples, symbols):
    y = matched_filter(settings, samples)
    count = min(len(y), len(symbols)) - SPAN
    a = symbols_complex(symbols, count)
    k = np.arange(SPAN, count)
    z = y[SPAN:count] * np.conj(a[SPAN:])
    hit_symbol, hit_radians = settings["hit"][0]
    before = k < hit_symbol - 2 * SPAN
    rate = settings["symbol_rate"]

    # Coarse by lag product, then a fine search of the periodogram
    pair = before[1:] & before[:-1]
    coarse = np.angle(np.sum(z[1:][pair] * np.conj(z[:-1][pair]))) * rate / (2 * np.pi)
    grid = coarse + np.linspace(-5e3, 5e3, 2001)
    spectrum = [abs(np.sum(z[before] * np.exp(-2j * np.pi * f / rate * k[before]))) for f in grid]
    estimate = grid[int(np.argmax(spectrum))]
    check(abs(estimate - settings["carrier"]) < 100,
          f"channel {ch} carrier offset {estimate / 1e3:.3f} kHz, set {settings['carrier'] / 1e3:.3f}")

    # Phase step at the hit after removing the offset
    w = z * np.exp(-2j * np.pi * settings["carrier"] / rate * k)
    first = (k > hit_symbol - 1000) & (k < hit_symbol - 2 * SPAN)
    second = (k > hit_symbol + 2 * SPAN) & (k < hit_symbol + 1000)
    step = np.degrees(np.angle(np.sum(w[second]) * np.conj(np.sum(w[first]))))
    check(abs(step - np.degrees(hit_radians)) < 1.0,
          f"channel {ch} phase hit {step:.2f} degrees at symbol {hit_symbol}, "
          f"set {np.degrees(hit_radians):.2f}")


def check_multipath(ch, settings, samples, symbols):
    y = matched_filter(settings, samples)
    count = min(len(y), len(symbols)) - SPAN
    a = symbols_complex(symbols, count)
    lags = np.arange(-6, 11)
    rows = np.arange(2 * SPAN, count - 2 * SPAN)
    matrix = np.column_stack([a[rows - lag] for lag in lags])
    taps, *_ = np.linalg.lstsq(matrix, y[rows], rcond=None)
    taps /= settings["level"] / np.sqrt(symbol_energy(int(settings["mod"])))
    expected = np.zeros(len(lags), complex)
    for delay, gain_re, gain_im in settings["path"]:
        expected += (gain_re + 1j * gain_im) * raised_cosine(lags - delay, settings["rolloff"])
    worst = np.max(np.abs(taps - expected))
    check(worst < 0.003, f"channel {ch} symbol-spaced response within {worst:.4f} of the "
          f"{len(settings['path'])} paths")


def check_phase_noise(ch, settings, samples, symbols, block=50):
    y = matched_filter(settings, samples)
    count = min(len(y), len(symbols)) - SPAN
    a = symbols_complex(symbols, count)
    k = np.arange(count)
    w = y[:count] * np.conj(a) * np.exp(-2j * np.pi * settings["carrier"] / settings["symbol_rate"] * k)

    # Block phases away from the start and the dropouts
    starts = np.arange(2 * SPAN, count - block, block)
    clean = np.ones(len(starts), bool)
    for start, length, _ in settings["dropout"]:
        clean &= (starts + block < start - 2 * SPAN) | (starts > start + length + 2 * SPAN)
    phase = np.array([np.angle(np.sum(w[s:s + block])) for s in starts])
    step = np.angle(np.exp(1j * (phase[1:] - phase[:-1])))
    step = step[clean[1:] & clean[:-1]]

    # A random walk of variance v per symbol moves block means by v (2B^2 + 1) / 3B
    measured = np.mean(step ** 2) * 3 * block / (2 * block ** 2 + 1)
    expected = settings["phase_noise"]
    check(abs(measured / expected - 1) < 0.2,
          f"channel {ch} phase noise {measured:.3g} rad^2 per symbol from {len(step)} block "
          f"steps, set {expected:.3g}")


def check_dropouts(ch, settings, samples):
    rate = settings["symbol_rate"] * (1 + settings["drift"] * 1e-6)
    t = samples[:, 1] * rate / SAMPLE_RATE
    last = samples[-1, 1]
    everything = np.arange(last + 1) * rate / SAMPLE_RATE
    for start, length, zeros in settings["dropout"]:
        inside = (everything >= start) & (everything < start + length)
        present = (t >= start) & (t < start + length)
        if zeros:
            ok = present.sum() == inside.sum() and not samples[present, 2:].any()
            check(ok, f"channel {ch} dropout at symbol {start} sends {present.sum()} zero samples")
        else:
            check(present.sum() == 0 and inside.sum() > 0,
                  f"channel {ch} dropout at symbol {start} leaves out {inside.sum()} samples")
    missing = np.setdiff1d(np.arange(last + 1), samples[:, 1])
    expected = sum(int(((everything >= s) & (everything < s + n)).sum())
                   for s, n, z in settings["dropout"] if not z)
    check(len(missing) == expected, f"channel {ch} misses {len(missing)} sample indices, "
          f"{expected} in dropouts")


def run_sim(prefix, cycles, others):
    command = ["dv/vsim", "tb_axis_source", "dv/bfm/source_tb.f", "build/tests/bfm_source",
               "+scenario=analysis", f"+cycles={cycles}", f"+others={others}",
               f"+source_log={prefix}"]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    print(result.stdout.strip().replace("FAIL", "failed"))
    if result.returncode != 0 or "PASS" not in result.stdout:
        check(False, f"simulation with others={others} did not pass")
        return False
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cycles", type=int, default=2000000)
    parser.add_argument("--logs", help="check the logs of an earlier run under this prefix")
    args = parser.parse_args()
    folder = os.path.join(ROOT, "build", "tests", "bfm")
    os.makedirs(folder, exist_ok=True)
    crowded = args.logs or os.path.join(folder, "crowded")
    alone = os.path.join(folder, "alone")

    if args.logs or (run_sim(crowded, args.cycles, 1) and run_sim(alone, args.cycles, 0)):
        for ch in range(5):
            for kind in ("samples", "symbols"):
                same = filecmp.cmp(f"{crowded}_ch{ch:02d}_{kind}.txt",
                                   f"{alone}_ch{ch:02d}_{kind}.txt", shallow=False)
                check(same, f"channel {ch} {kind} equal with and without the other 27 channels")

        settings, samples, symbols = load(crowded, 0)
        check_spectrum(0, settings, samples)
        check_esn0(0, settings, samples, symbols)
        settings, samples, symbols = load(crowded, 1)
        check_spectrum(1, settings, samples)
        check_esn0(1, settings, samples, symbols)
        settings, samples, symbols = load(crowded, 2)
        check_carrier(2, settings, samples, symbols)
        settings, samples, symbols = load(crowded, 3)
        check_multipath(3, settings, samples, symbols)
        settings, samples, symbols = load(crowded, 4)
        check_dropouts(4, settings, samples)
        check_phase_noise(4, settings, samples, symbols)

    if failures:
        print(f"FAIL: {len(failures)} checks failed")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
