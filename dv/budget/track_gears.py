#!/usr/bin/env python3
"""AGC and timing shares of the tracking budget with the TRACK gears, for choosing AGC_TRACK.

The track on command lands at the first TRACK symbol, so from there the AGC takes the
AGC_TRACK shifts of each candidate and the timing loop its lock gear. The candidate "gear"
sends no command and keeps the AGC_LOOP shifts and their gear in TRACK, with the lock gear
folded into KP and KI. The budget schedule, cases and shares are those of budget.py.
"""
import argparse
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

import budget  # noqa: E402
from model import gen_case  # noqa: E402
from model.constellation import points  # noqa: E402

SHIFT_MAX = 22


def track_word(shifts):
    """AGC_TRACK with the dc, gain, phase and agc shifts in bits 4:0, 12:8, 20:16 and 28:24."""
    word = 0
    for n, shift in enumerate(shifts):
        word |= min(shift, SHIFT_MAX) << (8 * n)
    return word


def lock_gear(timing_loop):
    """TIMING_LOOP with the lock gear folded into KP and KI, so it holds without lock."""
    kp, ki = timing_loop & 0xFF, (timing_loop >> 8) & 0xFF
    kp = min((kp & 0x1F) + (kp >> 5), 31)
    ki = min((ki & 0x1F) + (ki >> 5), 31)
    return (timing_loop & 0xFFFF0000) | ki << 8 | kp


def decibels(ratio):
    return 10 * math.log10(ratio) if ratio > 0 else -math.inf


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cases", default="qam256:35:5,qam256:35:6.952,qam1024:38:5")
    parser.add_argument("--shifts", default="18:18:18:16",
                        help="AGC_TRACK candidates dc:gain:phase:agc, comma separated, or gear "
                        "for the AGC_LOOP shifts and their gear in TRACK as well")
    parser.add_argument("--measure", type=int, default=20000)
    parser.add_argument("--track", type=int, default=8000)
    parser.add_argument("--freeze", type=int, default=16000)
    parser.add_argument("--drift", type=float, default=50.0)
    parser.add_argument("--seeds", default="3", help="noise and data seeds, comma separated")
    parser.add_argument("--sources", default="agc,timing",
                        help="shares to measure: agc, timing, or one AGC loop held alone "
                        "(agc_dc, agc_iq, agc_gain), comma separated")
    parser.add_argument("--start-taps", default="reference",
                        help="FFE taps after reset: reference (tap 8 alone) or rrc")
    parser.add_argument("--eq-step", type=lambda text: int(text, 0), default=budget.EQ_STEP)
    parser.add_argument("--timing-loop", type=lambda text: int(text, 0), default=budget.TIMING_LOOP)
    parser.add_argument("--agc-loop", type=lambda text: int(text, 0), default=budget.AGC_LOOP)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--agc-limit", type=float, default=None,
                        help="fail when the AGC share of a 256-QAM case is above this, dB")
    args = parser.parse_args()

    candidates = [text if text == "gear" else tuple(int(v) for v in text.split(":"))
                  for text in args.shifts.split(",")]
    cases = []
    for text in args.cases.split(","):
        mod_name, esn0, rate = text.split(":")
        cases.append((text, float(rate) * 1e6, gen_case.mod_code(mod_name), float(esn0)))

    sources = args.sources.split(",")
    seeds = [int(seed) for seed in args.seeds.split(",")]
    runs = []
    for shifts, seed in ((shifts, seed) for shifts in candidates for seed in seeds):
        settings = {"schedule": (args.track - 4000, args.track - 4000, args.track, args.freeze,
                                 args.measure),
                    "drift": args.drift, "seed": seed, "eq_step": args.eq_step,
                    "start_taps": args.start_taps,
                    "profile": budget.PROFILE, "timing_loop": args.timing_loop,
                    "agc_loop": args.agc_loop, "track_command": shifts != "gear",
                    "agc_track": budget.AGC_TRACK if shifts == "gear" else track_word(shifts),
                    "gears": [(args.track, args.eq_step, budget.PROFILE,
                               lock_gear(args.timing_loop), args.agc_loop)]}
        for name, rs, mod, esn0 in cases:
            for ideal in [()] + [(source,) for source in sources]:
                runs.append(((shifts, seed), (name, rs, mod, esn0, ideal, settings)))
    with Pool(args.jobs) as pool:
        results = pool.map(budget.run_case, [run for _, run in runs])

    print(f"AGC_LOOP 0x{args.agc_loop:05X}, EQ_STEP 0x{args.eq_step:08X}, TIMING_LOOP 0x{args.timing_loop:08X} with its lock "
          f"gear from symbol {args.track}, {args.measure} symbols from symbol {args.freeze}, "
          f"FFE start taps {args.start_taps}")
    print(" | ".join(f"{text:>12}" for text in ["AGC_TRACK", "seed", "case", "MER dB"]
                     + [f"{source} dB" for source in sources]))
    failed = []
    for shifts, seed in ((shifts, seed) for shifts in candidates for seed in seeds):
        for name, rs, mod, esn0 in cases:
            power = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1)) * 512**2
            by_ideal = {ideal: errors for (candidate, _), (case, ideal, errors, _)
                        in zip(runs, results) if candidate == (shifts, seed) and case == name}
            total = np.mean(by_ideal[()])
            shares = [total - np.mean(by_ideal[(source,)]) for source in sources]
            label = shifts if shifts == "gear" else ":".join(map(str, shifts))
            cells = [label, str(seed), name, f"{decibels(power / total):.2f}"]
            cells += [f"{decibels(share / power):.1f}" if share > 0 else "< -60"
                      for share in shares]
            print(" | ".join(f"{text:>12}" for text in cells))
            if (args.agc_limit is not None and mod == gen_case.mod_code("qam256")
                    and "agc" in sources
                    and decibels(shares[sources.index("agc")] / power) > args.agc_limit):
                failed.append(f"{name} AGC share with {label}, seed {seed}")
    print("FAIL: " + ", ".join(failed) if failed else "DONE")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
