"""Slicer-input streams and the model's carrier loop in ACQ, shared by the gate tests."""
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from model.carrier_loop import GEAR_ACQ, CarrierLoop  # noqa: E402
from model.constellation import points  # noqa: E402
from model.recovery import AVERAGE_SHIFT, CROSS, SQUARE_STEADY, STEADY  # noqa: E402

DWELL = 1024  # reset DWELL, jobs of steady LOOP_FREQ that end ACQ
WINDOW = 1 << 27  # reset FREQ_WINDOW, Rs/32
SYMBOLS = 16000
OFFSET = 0.005  # Rs from the window centre, 25 kHz at 5 Msym/s
TURN = 2 ** 32


def stream(rng, mod, esn0_db):
    """Slicer inputs on the common grid, and the carrier phase of each symbol in radians."""
    grid = points(mod).astype(float)
    energy = np.mean(np.sum(grid ** 2, axis=1))
    symbols = grid[rng.integers(len(grid), size=SYMBOLS)]
    noise = rng.normal(0, math.sqrt(energy / 10 ** (esn0_db / 10) / 2), (SYMBOLS, 2))
    turn = rng.uniform(0, 2 * math.pi) + 2 * math.pi * OFFSET * np.arange(SYMBOLS)
    value = (symbols[:, 0] + 1j * symbols[:, 1] + noise[:, 0] + 1j * noise[:, 1]) * np.exp(1j * turn)
    value *= 512
    return (np.clip(np.floor(value.real + 0.5), -32768, 32767).astype(int),
            np.clip(np.floor(value.imag + 0.5), -32768, 32767).astype(int), turn)


def acquire(y_i, y_q, turn, mod, tau, detector, profile):
    """First job of DWELL steady jobs by the controller's rule, LOOP_FREQ in Rs and phase error."""
    loop = CarrierLoop()
    cfg = {"mod": mod, "acq_det": detector, "scurve": 0, "scurve_det": 0, "scurve_phase": 0,
           "tau_acq": tau, "tau_narrow": tau, "ring_w": 0, "freq_window": WINDOW,
           "freq_limit": TURN - 1}
    ctl = {"gear": GEAR_ACQ, "freeze": 0, "centre_load": 0, "centre": 0}
    reference, average, count, steady_at = 0, 0, 0, None
    shift, band = (AVERAGE_SHIFT, STEADY) if mod in CROSS else (0, SQUARE_STEADY)
    freqs = np.zeros(SYMBOLS)
    errors = np.zeros(SYMBOLS)
    for n in range(SYMBOLS):
        errors[n] = turn[n] - 2 * math.pi * loop.phase / TURN
        z = loop.derotate((int(y_i[n]), int(y_q[n])), ((0, 0), (0, 0)), cfg)
        out = loop.update(z, (1, 1), (0, 0), ctl, cfg, profile, 1 << 20)
        freqs[n] = out["loop_freq"]
        base = average if count else out["loop_freq"]
        move = (out["loop_freq"] - average) >> shift if count else 0
        steady = count and -band <= average - reference < band
        average = base + move
        if steady:
            count += 1
        else:
            reference, count = base, 1
        if count >= DWELL and steady_at is None:
            steady_at = n + 1
    return steady_at, freqs / TURN, errors
