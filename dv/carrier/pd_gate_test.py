#!/usr/bin/env python3
"""The PD's ACQ gate on 512-QAM: its characteristic and the model's loop, at the default radius and at 23.366."""
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from model.carrier import pd_detector  # noqa: E402
from model.carrier_loop import DET_PD, GEAR_ACQ, TAU_DEFAULT, CarrierLoop  # noqa: E402
from model.constellation import points  # noqa: E402
from model.recovery import AVERAGE_SHIFT, STEADY  # noqa: E402

PROFILE_PD = 0x16430861  # PROFILE0 reset value
DWELL = 1024  # reset DWELL, jobs of steady LOOP_FREQ that end ACQ
WINDOW = 1 << 27  # reset FREQ_WINDOW, Rs/32
SYMBOLS = 16000
OFFSET = 0.005  # Rs from the window centre
TURN = 2 ** 32
MOD = 6
WIDE_TAU = 23927  # 23.366, the radius that passes 16% of the points
LINEAR_DEGREES = 20  # the default's characteristic must rise up to here
# In ACQ the CMA equalizer leaves 512-QAM 25 to 29 dB of MER against the sent symbols
ESN0_DB = (25, 28, 40)
STREAMS = 3
STEADY_BY = 8000  # jobs
TRUE_LOCK = 1 / 1024  # Rs, LOOP_FREQ from the offset on the job that completes the dwell
SETTLE_JOBS = 2000  # jobs before slips are counted
AVERAGE = 64  # jobs of the phase error average that slips are judged on


def characteristic(tau, degrees):
    """Mean PD output over the noiseless constellation turned by each angle, in units of 1.0."""
    grid = points(MOD)
    values = []
    for angle in degrees:
        turned = (grid[:, 0] + 1j * grid[:, 1]) * np.exp(1j * math.radians(angle)) * 512
        values.append(np.mean([pd_detector(int(np.floor(x.real + 0.5)), int(np.floor(x.imag + 0.5)),
                                           tau, MOD)[1] for x in turned]) / 8192)
    return np.array(values)


def stream(rng, esn0_db):
    """Slicer inputs on the common grid, and the carrier phase of each symbol in radians."""
    grid = points(MOD).astype(float)
    energy = np.mean(np.sum(grid ** 2, axis=1))
    symbols = grid[rng.integers(len(grid), size=SYMBOLS)]
    noise = rng.normal(0, math.sqrt(energy / 10 ** (esn0_db / 10) / 2), (SYMBOLS, 2))
    turn = rng.uniform(0, 2 * math.pi) + 2 * math.pi * OFFSET * np.arange(SYMBOLS)
    value = (symbols[:, 0] + 1j * symbols[:, 1] + noise[:, 0] + 1j * noise[:, 1]) * np.exp(1j * turn)
    value *= 512
    return (np.clip(np.floor(value.real + 0.5), -32768, 32767).astype(int),
            np.clip(np.floor(value.imag + 0.5), -32768, 32767).astype(int), turn)


def acquire(y_i, y_q, turn, tau):
    """First job of DWELL steady jobs by the controller's cross rule, LOOP_FREQ and phase error."""
    loop = CarrierLoop()
    cfg = {"mod": MOD, "acq_det": DET_PD, "scurve": 0, "scurve_det": 0, "scurve_phase": 0,
           "tau_acq": tau, "tau_narrow": tau, "ring_w": 0, "freq_window": WINDOW,
           "freq_limit": TURN - 1}
    ctl = {"gear": GEAR_ACQ, "freeze": 0, "centre_load": 0, "centre": 0}
    reference, average, count, steady_at = 0, 0, 0, None
    freqs = np.zeros(SYMBOLS)
    errors = np.zeros(SYMBOLS)
    for n in range(SYMBOLS):
        errors[n] = turn[n] - 2 * math.pi * loop.phase / TURN
        z = loop.derotate((int(y_i[n]), int(y_q[n])), ((0, 0), (0, 0)), cfg)
        out = loop.update(z, (1, 1), (0, 0), ctl, cfg, PROFILE_PD, 1 << 20)
        freqs[n] = out["loop_freq"]
        base = average if count else out["loop_freq"]
        move = (out["loop_freq"] - average) >> AVERAGE_SHIFT if count else 0
        steady = count and -STEADY <= average - reference < STEADY
        average = base + move
        if steady:
            count += 1
        else:
            reference, count = base, 1
        if count >= DWELL and steady_at is None:
            steady_at = n + 1
    return steady_at, freqs / TURN, errors


def slips(errors):
    """Moves of the 64-job mean phase error from one lock point to the next, after SETTLE_JOBS."""
    mean = np.convolve(np.unwrap(4 * errors) / 4, np.ones(AVERAGE) / AVERAGE, mode="valid")
    quarter = math.pi / 2
    point, count = round(mean[SETTLE_JOBS] / quarter), 0
    for value in mean[SETTLE_JOBS:]:
        if abs(value - point * quarter) > 0.75 * quarter:
            point, count = round(value / quarter), count + 1
    return count


def rising_to(values, degrees):
    """Last angle up to which the characteristic rises at every step."""
    last = degrees[0]
    for n in range(1, len(values)):
        if values[n] <= values[n - 1]:
            break
        last = degrees[n]
    return last


def main():
    rng = np.random.default_rng(int(os.environ.get("SEED", "1")))
    default_tau = TAU_DEFAULT[MOD][0]
    taus = {"default": default_tau, "23.366": WIDE_TAU}
    errors = 0

    # Noiseless characteristic
    degrees = list(range(0, 46))
    rises = {}
    for label, tau in taus.items():
        values = characteristic(tau, degrees)
        rises[label] = rising_to(values, degrees)
        peak = int(np.argmax(values))
        print(f"tau {label} ({tau / 1024:.3f}): characteristic rises to {rises[label]} degrees, "
              f"peak {values[peak]:.4f} at {degrees[peak]} degrees")
    if rises["default"] < LINEAR_DEGREES:
        errors += 1
        print(f"  the default's characteristic stops rising before {LINEAR_DEGREES} degrees")

    # Loop at the ACQ gains
    locks = {label: 0 for label in taus}
    slipped = {label: 0 for label in taus}
    for esn0_db in ESN0_DB:
        for count in range(STREAMS):
            y_i, y_q, turn = stream(rng, esn0_db)
            for label, tau in taus.items():
                steady_at, freqs, phase = acquire(y_i, y_q, turn, tau)
                found = steady_at is not None and steady_at <= STEADY_BY
                miss = abs(freqs[steady_at - 1] - OFFSET) if found else None
                locked = found and miss <= TRUE_LOCK
                locks[label] += locked
                moves = slips(phase)
                slipped[label] += moves
                wrapped = (phase[SETTLE_JOBS:] + math.pi / 4) % (math.pi / 2) - math.pi / 4
                rms = math.degrees(math.sqrt(np.mean(wrapped ** 2)))
                print(f"512-QAM at {esn0_db} dB, stream {count}, tau {label}: steady from job "
                      f"{steady_at if steady_at else 'never'}"
                      f"{f' at {miss * 1024:.3f} Rs/1024 from the offset' if found else ''}, "
                      f"{moves} slips, phase error {rms:.1f} degrees rms")
    total = len(ESN0_DB) * STREAMS
    for label in taus:
        print(f"tau {label}: {locks[label]} of {total} streams reach diagonal lock within Rs/1024 "
              f"of the offset by job {STEADY_BY}, {slipped[label]} slips in all")
    if locks["default"] <= locks["23.366"] or 4 * slipped["default"] >= slipped["23.366"]:
        errors += 1
        print("  the default gate does not hold the loop better than 23.366")
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
