#!/usr/bin/env python3
"""AGC share of the tracking budget with decision-aided DC and image terms after the FFE.

The candidate design holds the DC and I/Q loops in TRACK (AGC_TRACK fields of 22) and
lets two terms on the FFE output take what they leave: a bias b and a conjugate
coefficient w, so that the FFE output becomes y + w conj(y) + b. Both adapt from the
slicer error turned back into the FFE's frame, in DD mode only. The terms here are a
floating-point sketch on top of the bit-accurate model, not a specification of widths.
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
import track_gears  # noqa: E402
from model import gen_case  # noqa: E402
from model.agc import target  # noqa: E402
from model.constellation import points  # noqa: E402
from model.eq import DD_MODES, Equalizer, EQ_GATED  # noqa: E402
from model.fixed import sat  # noqa: E402
from model.symbolpath import SymbolPath  # noqa: E402

DECISION = {"on": False, "bias_shift": 8, "image_shift": 8}


class DecisionAidedEqualizer(Equalizer):
    """FFE output plus a conjugate term and a bias, both decision aided."""

    def reset(self, eq_anchor=0):
        super().reset(eq_anchor)
        self.bias = 0j
        self.image = 0j

    def filter(self, *args, **kwargs):
        y, centre = super().filter(*args, **kwargs)
        self.y_ffe = complex(*y)
        out = self.y_ffe + self.image * self.y_ffe.conjugate() + self.bias
        self.y = (sat(round(out.real), 16), sat(round(out.imag), 16))
        return self.y, centre

    def finish(self, decision, err, err_ffe, mod, eq_diverge):
        if self.mode in DD_MODES and self.mode != EQ_GATED:
            error = complex(*err_ffe)
            power, _ = target(mod)
            self.bias -= error / 2 ** DECISION["bias_shift"]
            self.image -= error * self.y_ffe / power / 2 ** DECISION["image_shift"]
        return super().finish(decision, err, err_ffe, mod, eq_diverge)


class DecisionAidedPath(SymbolPath):
    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        if DECISION["on"]:
            self.eq = DecisionAidedEqualizer(self.eq_anchor)


budget.SymbolPath = DecisionAidedPath


def run(job):
    DECISION.update(job[5]["decision"])
    return budget.run_case(job)


def decibels(ratio):
    return 10 * math.log10(ratio) if ratio > 0 else -math.inf


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cases", default="qam256:35:5")
    parser.add_argument("--designs", default="gear,hold,hold+da,gear+da",
                        help="gear (AGC_TRACK 0), hold (22 on DC and I/Q), each with +da "
                        "for the decision-aided terms, comma separated")
    parser.add_argument("--bias-shift", type=int, default=8)
    parser.add_argument("--image-shift", type=int, default=8)
    parser.add_argument("--measure", type=int, default=20000)
    parser.add_argument("--track", type=int, default=6000)
    parser.add_argument("--freeze", type=int, default=6500)
    parser.add_argument("--seeds", default="3")
    parser.add_argument("--start-taps", default="rrc")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    cases = []
    for text in args.cases.split(","):
        mod_name, esn0, rate = text.split(":")
        cases.append((text, float(rate) * 1e6, gen_case.mod_code(mod_name), float(esn0)))
    seeds = [int(seed) for seed in args.seeds.split(",")]
    designs = args.designs.split(",")
    shifts = {"bias_shift": args.bias_shift, "image_shift": args.image_shift}

    def settings(seed, hold, decision):
        return {"schedule": (args.track - 4000, args.track - 4000, args.track, args.freeze,
                             args.measure),
                "drift": 50.0, "seed": seed, "eq_step": budget.EQ_STEP,
                "start_taps": args.start_taps, "profile": budget.PROFILE,
                "timing_loop": budget.TIMING_LOOP, "agc_loop": budget.AGC_LOOP,
                "track_command": True,
                "agc_track": track_gears.track_word((22, 22, 22, 0)) if hold else 0,
                "gears": [(args.track, budget.EQ_STEP, budget.PROFILE,
                           track_gears.lock_gear(budget.TIMING_LOOP), budget.AGC_LOOP)],
                "decision": dict(shifts, on=decision)}

    runs = []
    for seed in seeds:
        for name, rs, mod, esn0 in cases:
            runs.append((("ideal", seed, name),
                         (name, rs, mod, esn0, ("agc",), settings(seed, False, False))))
            for design in designs:
                job = settings(seed, design.startswith("hold"), design.endswith("+da"))
                runs.append(((design, seed, name), (name, rs, mod, esn0, (), job)))
    with Pool(args.jobs) as pool:
        results = pool.map(run, [job for _, job in runs])
    errors = {key: np.mean(result[2]) for (key, _), result in zip(runs, results)}

    print(f"AGC_LOOP 0x{budget.AGC_LOOP:05X}, track on at symbol {args.track}, "
          f"{args.measure} symbols from symbol {args.freeze}, bias shift {args.bias_shift}, "
          f"image shift {args.image_shift}, FFE start taps {args.start_taps}")
    header = ["design", "seed", "case", "MER dB", "AGC share dB"]
    print(" | ".join(f"{text:>14}" for text in header))
    for seed in seeds:
        for name, _, mod, _ in cases:
            power = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1)) * 512**2
            ideal = errors[("ideal", seed, name)]
            for design in ["ideal"] + designs:
                total = errors[(design, seed, name)]
                share = total - ideal
                cells = [design, str(seed), name, f"{decibels(power / total):.2f}",
                         "" if design == "ideal" else
                         f"{decibels(share / power):.1f}" if share > 0 else "< -60"]
                print(" | ".join(f"{text:>14}" for text in cells))
    print("DONE")


if __name__ == "__main__":
    main()
