#!/usr/bin/env python3
"""Closed-loop pull-in of 256-QAM at 30 dB with offsets up to 0.06 Rs (300 kHz at 5 Msym/s)."""
import argparse
import os
import sys

import numpy as np

import signals
import unit_run

SEED = int(os.environ.get("SEED", "1"))
SYMBOLS = 12000
ACQ_END = 6000
NARROW_END = 9000
SNR_DB = 30
# The small offsets are pulled in blind from a window at zero. The large ones start from a
# window of Rs/32 placed where a coarse estimate about Rs/100 off would put it, because the PD
# alone can settle on a false lock that far out.
OFFSETS = [0.02, -0.035, 0.06, -0.055]
CENTRES = [0.0, 0.0, 0.072, -0.045]
WINDOWS = [0.1, 0.1, 1 / 32, 1 / 32]
# The gated CPD drives the loop from the outer rings alone, so it starts every offset from a
# placed window, as the recovery controller does. --blind keeps the two blind starts.
PLACED_CENTRES = [0.01, -0.047, 0.072, -0.045]
PLACED_WINDOWS = [1 / 32] * 4
TURN = 2 ** 32
# The CPD gives a full weight on every active symbol, so it needs smaller shifts than the PD.
GAINS = {"pd": ((0, 1), (2, 6), (3, 9)), "cpd": ((1, 4), (3, 8), (3, 9))}
ACQ_DET = {"pd": 0, "cpd": 1}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--detector", choices=sorted(GAINS), default="pd")
    parser.add_argument("--blind", action="store_true",
                        help="the two small offsets from a window at zero, also for the CPD")
    args = parser.parse_args()
    placed = args.detector == "cpd" and not args.blind
    centres = PLACED_CENTRES if placed else CENTRES
    windows = PLACED_WINDOWS if placed else WINDOWS
    rng = np.random.default_rng(SEED)
    profiles = [unit_run.profile_word(*GAINS[args.detector])] * 4
    streams = [signals.rotated_stream(rng, 5, SYMBOLS, freq=freq, phase0=rng.uniform(0, 6.28),
                                      snr_db=SNR_DB) for freq in OFFSETS]
    jobs = []
    for n in range(SYMBOLS):
        gear = 0 if n < ACQ_END else 1 if n < NARROW_END else 2
        for ch, (y, ym) in enumerate(streams):
            jobs.append(unit_run.make_job(ch=ch, reinit=int(n == 0), mod=5, gear=gear,
                                          acq_det=ACQ_DET[args.detector], y=y[n],
                                          ym=ym[n], window=int(windows[ch] * TURN),
                                          centre_load=int(n == 0),
                                          centre=int(centres[ch] * TURN)))
    name = "pullin_" + args.detector + ("_blind" if args.blind else "")
    results = unit_run.run_jobs(name, profiles, 4096, jobs, seed=SEED)
    errors, _ = unit_run.compare(jobs, results, profiles, 4096)
    print(f"{len(jobs)} jobs, {errors} differ from the reference")

    signal_power = np.mean(np.abs(signals.symbols(rng, 5, 100000) * 512) ** 2)
    for ch, freq in enumerate(OFFSETS):
        mine = [results[i] for i, job in enumerate(jobs) if job["ch"] == ch]
        loop = np.array([result["loop_freq"] for result in mine]) / TURN
        error = np.array([complex(*result["err_ffe"]) for result in mine[-2000:]])
        mer = 10 * np.log10(signal_power / np.mean(np.abs(error) ** 2))
        locked = np.abs(loop - freq) < 1e-3
        first = int(np.argmax(locked)) if locked.any() else -1
        residual = np.mean(loop[-1000:]) - freq
        print(f"offset {freq:+.3f} Rs: within 1e-3 from symbol {first}, final error "
              f"{residual:+.2e} Rs, MER {mer:.1f} dB over the last 2000 symbols")
        if first < 0 or first > ACQ_END or abs(residual) > 2e-5 or mer < SNR_DB - 1:
            errors += 1
            print("  no pull-in, residual above 2e-5 Rs or MER more than 1 dB below the SNR")
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
