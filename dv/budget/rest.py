#!/usr/bin/env python3
import argparse
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import budget  # noqa: E402
from model import gen_case  # noqa: E402
from model.constellation import points  # noqa: E402
from model.eq import EQ_FREEZE, ONE, TAPS  # noqa: E402
from model.symbolpath import SymbolPath, carrier_cfg  # noqa: E402

ARITHMETIC_LIMIT = -60.0  # held chain against its float copy, dB


def hold_average(agc):
    """Holds every AGC loop at its average state, the DC and I/Q estimate errors included."""
    names = ("gain", "iq_gain", "iq_phase", "dc_i", "dc_q")
    state = np.mean(np.array(agc.history, dtype=float), axis=0)
    agc.held = {name: int(round(value)) for name, value in zip(names, state)}
    agc.frozen = True
    for name, value in agc.held.items():
        setattr(agc.agc, name, value)


def held_run(job):
    """The budget's run with all four loops held, logged over the measured symbols."""
    name, rs, mod, esn0, settings, agc_hold = job
    cma, narrow, track, freeze, measure = settings["schedule"]
    signal, _, _ = gen_case.synthesize(rs, mod, freeze + measure + 400, drift_ppm=settings["drift"],
                                       esn0=esn0, seed=settings["seed"])
    samples, _ = gen_case.quantize(signal)
    plan, inc = gen_case.rate_words(rs)
    path = budget.BudgetSamplePath(plan, inc, mod, settings["agc_loop"], settings["timing_loop"],
                                   agc_track=settings["agc_track"])
    path.plan = {"agc": freeze, "timing": freeze}
    if agc_hold == "average":
        path.agc.freeze = lambda loops=None: hold_average(path.agc)
    path.track_at = track
    farrow_rate = {0: 2.0, 1: 1.0, 2: 0.5}[plan] * gen_case.FS
    path.exact_loop = round(2**28 * farrow_rate / (4 * rs * (1 + settings["drift"] * 1e-6))) - inc
    t2 = path.run(samples)

    symbols = SymbolPath(mod, carrier_cfg(mod, freq_window=2**28), eq_step=settings["eq_step"],
                         profile=settings["profile"], eq_anchor=0, eq_phase=settings["eq_phase"])
    phases = budget.phase_starts(settings["eq_phase"], mod, track)
    ffe_history, dfe_history = [], []
    log = {"x": [], "y": [], "z": [], "q": [], "a": [], "err": []}
    for n in range(min(len(t2) // 2, freeze + measure)):
        mid, ontime = t2[2 * n], t2[2 * n + 1]
        gear, mode = budget.schedule(n, cma, narrow, track, phases)
        if n >= freeze:
            if n == freeze:
                symbols.eq.ffe = budget.average_taps(ffe_history)
                symbols.eq.dfe = budget.average_taps(dfe_history)
                symbols.carrier.dev = 0
            mode = EQ_FREEZE
        if n >= freeze - budget.AVERAGE:
            ffe_history.append(symbols.eq.ffe)
            dfe_history.append(symbols.eq.dfe)
        ctl = {"gear": gear, "freeze": n >= freeze, "centre_load": n == 0, "centre": 0,
               "eq_mode": mode}
        out = symbols.step((mid["i"], mid["q"]), (ontime["i"], ontime["q"]), ctl, reinit=n == 0)
        if n >= freeze - TAPS:
            log["x"].append((complex(ontime["i"], ontime["q"]), complex(mid["i"], mid["q"])))
            log["y"].append(complex(*out["y"]))
            log["z"].append(complex(*out["z"]))
            log["q"].append(complex(*out["q"]))
            log["a"].append(complex(*out["decision"]))
            log["err"].append(complex(*out["err"]))
    held = {"ffe": np.array([complex(*tap) for tap in symbols.eq.ffe]) / ONE,
            "dfe": np.array([complex(*tap) for tap in symbols.eq.dfe]) / 2**13,
            "rotation": complex(symbols.carrier.cosine, -symbols.carrier.sine) / 2**14}
    state = np.mean(np.array(path.agc.history, dtype=float), axis=0)
    held["iq"] = (100 * (state[1] / 2**27 - 1), math.degrees(math.asin(state[2] / 2**28)))
    return name, esn0, {key: np.array(value) for key, value in log.items()}, held


def regressors(log, span, first, count, extra=0):
    """FFE rows of 2 * span T/2 samples, extra pairs either side of the design's, and 16 past decisions."""
    rows = []
    x, a = log["x"], log["a"]
    for n in range(first, first + count):
        row = []
        for k in range(-extra, span + extra):
            row += [x[n - k][0], x[n - k][1]] if n - k < len(x) else [0, 0]
        rows.append(row + list(a[n - 1 - np.arange(TAPS)]))
    return np.array(rows)


def least_squares(matrix, target):
    taps = np.linalg.lstsq(matrix, target, rcond=None)[0]
    return np.mean(np.abs(target - matrix @ taps) ** 2)


def analyse(job):
    name, esn0, log, held = held_run(job)
    mod = job[2]
    first = TAPS + 8
    count = len(log["err"]) - first
    window = slice(first, first + count)
    power = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1)) * 512**2
    target = 512 * log["a"][window]

    # Float copy of the held chain on the same stream and decisions
    rows = regressors(log, TAPS // 2, first, count)
    ffe_part = rows[:, :TAPS] @ held["ffe"]
    dfe_part = rows[:, TAPS:] @ held["dfe"]
    q_float = ffe_part * held["rotation"] - dfe_part
    scalar = np.vdot(q_float, target) / np.vdot(q_float, q_float)
    result = {"name": name, "power": power,
              "noise": power * 10 ** (-esn0 / 10) if esn0 is not None else 0.0,
              "model": np.mean(np.abs(log["err"][window]) ** 2),
              "arithmetic": np.mean(np.abs(log["q"][window] - q_float) ** 2),
              "float": np.mean(np.abs(q_float - target) ** 2),
              "scalar": np.mean(np.abs(scalar * q_float - target) ** 2),
              "iq": held["iq"], "gain_db": 20 * math.log10(abs(scalar)),
              "phase_deg": math.degrees(np.angle(scalar)),
              "ls": least_squares(rows, target),
              "ls_long": least_squares(regressors(log, TAPS // 2, first, count, extra=4), target)}
    return result


def decibels(ratio):
    return 10 * math.log10(ratio) if ratio > 0 else -math.inf


def main():
    parser = argparse.ArgumentParser(
        description="Splits the budget's rest, the error left with all four loops held, on the held stream.")
    parser.add_argument("--cases", default="qam256:35:5,qam1024:38:5",
                        help="modulation:Es/N0 dB (inf for no noise):Msym/s, comma separated")
    parser.add_argument("--track", type=int, default=6000)
    parser.add_argument("--freeze", type=int, default=10000)
    parser.add_argument("--measure", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--agc-hold", choices=("ideal", "average"), default="ideal",
                        help="DC and I/Q corrections held at their ideal values, as in the budget, "
                             "or every AGC loop at its average state")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    settings = {"schedule": (args.track - 4000, args.track - 4000, args.track, args.freeze, args.measure),
                "drift": 50.0, "seed": args.seed, "eq_step": budget.EQ_STEP, "profile": budget.PROFILE,
                "timing_loop": budget.TIMING_LOOP, "agc_loop": budget.AGC_LOOP,
                "agc_track": budget.AGC_TRACK, "eq_phase": budget.EQ_PHASE}
    jobs = []
    for text in args.cases.split(","):
        mod_name, esn0, rate = text.split(":")
        jobs.append((text, float(rate) * 1e6, gen_case.mod_code(mod_name),
                     None if esn0 == "inf" else float(esn0), settings, args.agc_hold))
    with Pool(args.jobs) as pool:
        results = pool.map(analyse, jobs)

    failed = []
    print("case | MER held dB | rest dB | symbol-side arithmetic | held gain and phase | held tap shape | "
          "fixed 16+16 bound less noise | gain of 8 more FFE taps | best complex gain dB, deg | "
          "I/Q estimate gain %, phase deg")
    for r in results:
        p = r["power"]
        arithmetic = r["arithmetic"]
        cells = [decibels(p / r["model"]), decibels((r["model"] - r["noise"]) / p),
                 decibels(arithmetic / p), decibels((r["float"] - r["scalar"]) / p),
                 decibels((r["scalar"] - r["ls"]) / p), decibels((r["ls"] - r["noise"]) / p),
                 decibels((r["ls"] - r["ls_long"]) / p)]
        print(" | ".join([r["name"]] + [f"{value:.1f}" if value > -60 else "< -60" for value in cells])
              + f" | {r['gain_db']:+.3f} {r['phase_deg']:+.3f} | {r['iq'][0]:+.3f} {r['iq'][1]:+.3f}")
        if decibels(arithmetic / p) > ARITHMETIC_LIMIT:
            failed.append(f"{r['name']} symbol-side arithmetic {decibels(arithmetic / p):.1f} dB")
    print(f"AGC held at its {args.agc_hold} state. Powers in dB relative to the signal. The "
          "arithmetic is the power of the difference between the model's slicer input and its float "
          "copy with the held taps and phase. The next parts are differences of two error powers on "
          "the same symbols: the float copy against the same with its best complex gain, that "
          "against the best fixed FFE and DFE of the design's lengths, that against the channel "
          "noise, and that against an FFE with 8 more T/2 taps.")
    print("FAIL: " + ", ".join(failed) if failed else
          f"PASS: rest split, symbol-side arithmetic below {ARITHMETIC_LIMIT:g} dB")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
