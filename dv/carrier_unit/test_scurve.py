#!/usr/bin/env python3
"""S-curve mode: fixed phase, forced detector, window statistics against NumPy."""
import os
import sys

import numpy as np

import carrier_ref as ref
import signals
import unit_run

SEED = int(os.environ.get("SEED", "1"))
WINDOW = 2048
SYMBOLS = 2 * WINDOW + 100
# (modulation, detector, tau, phase error in degrees, RING_W)
CASES = [(5, 0, 17.9, -40, 0), (5, 0, 17.9, -20, 0), (5, 0, 17.9, -5, 0), (5, 0, 17.9, 0, 0),
         (5, 0, 17.9, 5, 0), (5, 0, 17.9, 20, 0), (5, 0, 17.9, 40, 0), (5, 0, 15.4, 10, 0),
         (5, 2, 0, -3, 0), (5, 2, 0, 0, 0), (5, 2, 0, 3, 0), (7, 1, 0, 12, 0), (3, 0, 63.0, 5, 0),
         (0, 2, 0, -30, 0), (1, 1, 0, -10, 0), (3, 1, 0, 20, 0), (5, 1, 0, 0, 0), (5, 1, 0, -5, 0),
         (6, 1, 0, 30, 0), (5, 1, 0, 8, 0x12345678), (3, 1, 0, -2, 0x00000008)]


def float_detector(z, mod, detector, tau, ring_w):
    """Detector output in units of 1.0 from the unit's own z, in floating point.

    The CPD output is a table entry times a weight, with no rounding, so its
    reference is the table lookup itself.
    """
    outer = ref.MODULATIONS[mod][0]
    if detector == 1:
        pairs = [ref.cpd_detector(int(v.real), int(v.imag), mod, ring_w or ref.DEFAULT_RING_W[mod])
                 for v in z]
        return np.array([a for a, _ in pairs]), np.array([e for _, e in pairs]) / 8192
    if detector == 2:
        dec = np.array([complex(*ref.slicer(int(v.real), int(v.imag), mod)) for v in z])
        norm = np.maximum(np.abs(dec) ** 2, ref.DD_FLOOR[mod])
        return np.ones(len(z), bool), np.imag(z * np.conj(dec)) / (512 * norm)
    if tau == 0:
        tau = ref.DEFAULT_TAU[mod][0] / 1024
    active = np.abs(z) ** 2 > (np.round(tau * 1024) / 2) ** 2
    sign = np.where(z.real < 0, -1, 1) + 1j * np.where(z.imag < 0, -1, 1)
    return active, np.where(active, np.imag(z / (outer * 512 * sign)), 0.0)


def main():
    rng = np.random.default_rng(SEED)
    profiles = [unit_run.profile_word((1, 4), (3, 9), (4, 11))] * 4
    jobs = []
    streams = [signals.rotated_stream(rng, mod, SYMBOLS, snr_db=40 if det == 2 else None)
               for mod, det, _, _, _ in CASES]
    for n in range(SYMBOLS):
        for ch, (mod, det, tau, degrees, ring_w) in enumerate(CASES):
            y, ym = streams[ch]
            jobs.append(unit_run.make_job(
                ch=ch, reinit=int(n == 0), mod=mod, scurve=1, scurve_det=det,
                tau_acq=round(tau * 1024), scurve_phase=round(-degrees / 360 * 65536) % 65536,
                gear=n % 3, y=y[n], ym=ym[n], ring_weight=ring_w))
    results = unit_run.run_jobs("scurve", profiles, WINDOW, jobs, seed=SEED)
    errors, _ = unit_run.compare(jobs, results, profiles, WINDOW)
    print(f"{len(jobs)} jobs, {errors} differ from the reference")

    for ch, (mod, det, tau, degrees, ring_w) in enumerate(CASES):
        mine = [(i, results[i]) for i, job in enumerate(jobs) if job["ch"] == ch]
        z = np.array([complex(*result["z"]) for _, result in mine])
        active, value = float_detector(z, mod, det, tau, ring_w)
        ends = [k for k, (_, result) in enumerate(mine) if result["stats_valid"]]
        if ends != [WINDOW - 1, 2 * WINDOW - 1]:
            errors += 1
            print(f"case {ch}: windows end at {ends}")
            continue
        for number, end in enumerate(ends):
            symbols, count, total, squares = mine[end][1]["stats"]
            span = slice(end - WINDOW + 1, end + 1)
            want_count = int(np.sum(active[span]))
            starved = mine[end][1]["starvation"]
            if symbols != WINDOW or count != want_count or starved != int(want_count == 0):
                errors += 1
                print(f"case {ch} window {number}: {symbols} symbols, {count} active "
                      f"(want {want_count}), starvation {starved}")
                continue
            if count == 0:
                continue
            mean = total / count / 8192
            spread = squares / count / 8192 ** 2 - mean ** 2
            want_mean = np.sum(value[span]) / want_count
            want_spread = np.sum(value[span] ** 2) / want_count - want_mean ** 2
            if number == 0:
                print(f"case {ch} mod {mod} det {det} tau {tau} at {degrees:+d} deg: "
                      f"{count} active, mean {mean:+.4f} (NumPy {want_mean:+.4f}), "
                      f"variance {spread:.5f} (NumPy {want_spread:.5f})")
            if abs(mean - want_mean) > 2 ** -12 or abs(spread - want_spread) > 2 ** -10:
                errors += 1
                print(f"case {ch} window {number}: mean or variance off")
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
