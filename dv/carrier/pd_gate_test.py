#!/usr/bin/env python3
"""The PD's ACQ gate on 512-QAM: its characteristic and the model's loop, at the default radius and at 23.366."""
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from model.carrier import pd_detector  # noqa: E402
from carrier.gate_loop import OFFSET, acquire, stream  # noqa: E402
from model.carrier_loop import DET_PD, TAU_DEFAULT  # noqa: E402
from model.constellation import points  # noqa: E402

PROFILE_PD = 0x16430861  # PROFILE0 reset value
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
            y_i, y_q, turn = stream(rng, MOD, esn0_db)
            for label, tau in taus.items():
                steady_at, freqs, phase = acquire(y_i, y_q, turn, MOD, tau, DET_PD, PROFILE_PD)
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
