"""Symbol streams for the carrier tests."""
import numpy as np

import carrier_ref as ref


def symbols(rng, mod, count):
    table = np.array(ref.points(mod))
    pick = table[rng.integers(0, len(table), count)]
    return pick[:, 0] + 1j * pick[:, 1]


def to_grid(values):
    """Complex grid values to saturated 16-bit integer pairs."""
    real = np.clip(np.floor(values.real + 0.5), -32768, 32767).astype(int)
    imag = np.clip(np.floor(values.imag + 0.5), -32768, 32767).astype(int)
    return list(zip(real.tolist(), imag.tolist()))


def rotated_stream(rng, mod, count, phase0=0.0, freq=0.0, snr_db=None, gain=1.0):
    """Symbol-spaced y and a mid sample halfway, with a carrier offset of freq cycles per symbol."""
    data = symbols(rng, mod, count) * 512 * gain
    n = np.arange(count)
    y = data * np.exp(1j * (phase0 + 2 * np.pi * freq * n))
    if snr_db is not None:
        power = np.mean(np.abs(data) ** 2)
        sigma = np.sqrt(power / 10 ** (snr_db / 10) / 2)
        y = y + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    mid = (y + np.concatenate(([0], y[:-1]))) / 2
    return to_grid(y), to_grid(mid)
