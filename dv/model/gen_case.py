#!/usr/bin/env python3
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.constellation import mod_code, points  # noqa: E402

FS = 14e6
ADC_W = 12
SPAN = 16  # RRC half-length in symbols


def rrc(t, beta):
    """Unit-energy root-raised-cosine pulse, t in symbols."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    centre = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * beta * t) - 1) < 1e-9
    rest = ~(centre | edge)
    out[centre] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    x = t[rest]
    out[rest] = ((np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta)))
                 / (np.pi * x * (1 - (4 * beta * x) ** 2)))
    out[np.abs(t) > SPAN] = 0
    return out


def rate_words(rs):
    """RATE_PLAN and NCO_INC for a symbol rate, as software sets them."""
    if 3.5e6 < rs <= 7e6:
        return 0, round(2**28 * 2 * FS / (4 * rs))
    if 1.75e6 <= rs <= 3.5e6:
        return 1, round(2**28 * FS / (4 * rs))
    if 1e6 <= rs < 1.75e6:
        return 2, round(2**28 * FS / (8 * rs))
    raise ValueError(f"symbol rate {rs} outside 1 to 7 Msym/s")


def synthesize(rs, mod, num_symbols, rolloff=0.15, offset=0.0, phase=0.0, drift_ppm=0.0,
               esn0=None, level_dbfs=-12.0, delay=0.0, seed=1, dropout=None, level_steps=(),
               echo=None):
    """Complex baseband at FS and its symbols, before quantization.

    A dropout (first sample, length) zeroes the input, noise included, as a
    loss of signal ahead of the channelizer would. A level step (first
    sample, dB) scales the input from that sample on, noise included. An
    echo (complex gain, delay in symbols) adds a late copy of the signal
    before the noise, and Es/N0 stays that of the main path.
    """
    rng = np.random.default_rng(seed)
    grid = points(mod)
    symbols = grid[rng.integers(len(grid), size=num_symbols)]
    energy = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1))
    values = (symbols[:, 0] + 1j * symbols[:, 1]) / np.sqrt(energy)

    # Symbol time of each sample, the transmit clock drifting against FS
    rate = rs * (1 + drift_ppm * 1e-6)
    num_samples = int(np.floor((num_symbols - 2 * SPAN) * FS / rate))
    if num_samples <= 0:
        raise ValueError("too few symbols for the pulse span")
    when = np.arange(num_samples) * rate / FS + SPAN + delay

    signal = np.zeros(num_samples, dtype=complex)
    chunk = 65536
    taps = np.arange(-SPAN, SPAN + 1)
    paths = [(1.0, 0.0)] if echo is None else [(1.0, 0.0), echo]
    for gain, lag in paths:
        for start in range(0, num_samples, chunk):
            u = when[start:start + chunk] - lag
            index = np.floor(u).astype(int)[:, None] + taps[None, :]
            valid = (index >= 0) & (index < num_symbols)
            pulse = rrc(u[:, None] - index, rolloff) * valid
            signal[start:start + chunk] += gain * np.sum(
                pulse * values[np.clip(index, 0, num_symbols - 1)], axis=1)

    time = np.arange(num_samples) / FS
    signal *= np.exp(1j * (2 * np.pi * offset * time + phase))

    sps = FS / rs
    if esn0 is not None:
        sigma2 = sps / 10 ** (esn0 / 10)  # signal power is 1
        noise = rng.normal(size=(num_samples, 2)) @ np.array([1, 1j]) * np.sqrt(sigma2 / 2)
        signal = signal + noise

    if dropout is not None:
        signal[dropout[0]:dropout[0] + dropout[1]] = 0
    for first, step_db in level_steps:
        signal[first:] *= 10 ** (step_db / 20)

    scale = 2 ** (ADC_W - 1) * 10 ** (level_dbfs / 20)
    return signal * scale, symbols, when


def quantize(signal):
    top = 2 ** (ADC_W - 1) - 1
    raw = np.stack([np.rint(signal.real), np.rint(signal.imag)], axis=1).astype(np.int64)
    clipped = int(np.count_nonzero(np.abs(raw) > top) + np.count_nonzero(raw < -top - 1))
    return np.clip(raw, -top - 1, top), clipped


def tdata(samples):
    mask = (1 << ADC_W) - 1
    return ((samples[:, 1] & mask) << 16) | (samples[:, 0] & mask)


def write_case(prefix, samples, symbols, when, meta):
    os.makedirs(os.path.dirname(os.path.abspath(prefix)), exist_ok=True)
    np.savez(prefix + ".npz", samples=samples, symbols=symbols, symbol_time=when,
             meta=json.dumps(meta))
    with open(prefix + ".hex", "w") as handle:
        handle.write("\n".join(f"{word:08x}" for word in tdata(samples)) + "\n")
    with open(prefix + ".json", "w") as handle:
        json.dump(meta, handle, indent=1)
        handle.write("\n")


def load_case(prefix):
    data = np.load(prefix + ".npz")
    return data["samples"], data["symbols"], json.loads(str(data["meta"]))


def main():
    parser = argparse.ArgumentParser(description="Write one channel's input samples.")
    parser.add_argument("out", help="output prefix, writes .npz, .hex and .json")
    parser.add_argument("--rs", type=float, default=5.0, help="symbol rate, Msym/s")
    parser.add_argument("--mod", default="qam256")
    parser.add_argument("--symbols", type=int, default=2000)
    parser.add_argument("--rolloff", type=float, default=0.15)
    parser.add_argument("--offset", type=float, default=0.0, help="carrier offset, Hz")
    parser.add_argument("--phase", type=float, default=0.0, help="carrier phase, degrees")
    parser.add_argument("--drift", type=float, default=0.0, help="symbol clock offset, ppm")
    parser.add_argument("--delay", type=float, default=0.0, help="timing offset, symbols")
    parser.add_argument("--esn0", type=float, default=None, help="Es/N0 in dB, none for no noise")
    parser.add_argument("--level", type=float, default=-12.0, help="signal rms, dBFS")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dropout", type=int, nargs=2, metavar=("START", "LENGTH"),
                        help="zero the input from sample START for LENGTH samples")
    parser.add_argument("--level-step", type=float, nargs=2, action="append", default=[],
                        metavar=("START", "DB"), help="scale the input from sample START by DB")
    args = parser.parse_args()

    mod = mod_code(args.mod)
    rs = args.rs * 1e6
    signal, symbols, when = synthesize(rs, mod, args.symbols, args.rolloff, args.offset,
                                       np.radians(args.phase), args.drift, args.esn0,
                                       args.level, args.delay, args.seed, args.dropout,
                                       [(int(first), step_db) for first, step_db in args.level_step])
    samples, clipped = quantize(signal)
    plan, inc = rate_words(rs)
    meta = {"rs": rs, "mod": mod, "rolloff": args.rolloff, "offset": args.offset,
            "phase": args.phase, "drift_ppm": args.drift, "delay": args.delay,
            "esn0": args.esn0, "level_dbfs": args.level, "seed": args.seed,
            "rate_plan": plan, "nco_inc": inc, "num_samples": len(samples),
            "num_symbols": len(symbols), "first_symbol_time": float(when[0]),
            "clipped": clipped, "dropout": args.dropout, "level_steps": args.level_step}
    write_case(args.out, samples, symbols, when, meta)
    print(f"{args.out}: {len(samples)} samples, {len(symbols)} symbols, rate plan {plan}, "
          f"NCO_INC {inc:#010x}, {clipped} clipped")


if __name__ == "__main__":
    main()
