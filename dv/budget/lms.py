#!/usr/bin/env python3
import argparse
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from frontend import half_stream, quarter_stream  # noqa: E402
from model import gen_case  # noqa: E402
from model.constellation import points  # noqa: E402
from model.eq import EQ_CMA, EQ_DD, ONE, REFERENCE, SPIKE, TAPS, Equalizer, reset_taps  # noqa: E402
from model.fixed import rnd, sat  # noqa: E402
from model.slicer import slice_point  # noqa: E402

EQ_STEP = 0x7000C008  # reset value
WINDOW = 2000  # symbols per reported MER
LEVEL = 10 ** (-12.0 / 20)  # the generator's default signal level


def anchor(eq):
    """Turns the FFE taps towards the nearest multiple of 90 degrees of the reference tap."""
    w_r, w_i = eq.ffe[REFERENCE]
    sign = (1 if w_r * w_i > 0 else -1 if w_r * w_i < 0 else 0)
    size = (1 if abs(w_r) > abs(w_i) else -1 if abs(w_r) < abs(w_i) else 0)
    d = -sign * size
    if d == 0:
        return
    taps = []
    for t_r, t_i in eq.ffe:
        taps.append((sat(t_r - d * rnd(t_i, 14), 24), sat(t_i + d * rnd(t_r, 14), 24)))
    eq.ffe = taps


def ls_taps(mid, ontime, sent, lag, first, last):
    """Least-squares FFE on the model's tap order, as Q2.22 integer taps."""
    rows, targets = [], []
    for n in range(first, last):
        line = []
        for k in range(TAPS // 2):
            line += [ontime[n - k], mid[n - k]]
        rows.append(line)
        targets.append(sent[n - lag])
    weights = np.linalg.lstsq(np.array(rows), np.array(targets), rcond=None)[0]
    return [(int(round(w.real * ONE)), int(round(w.imag * ONE))) for w in weights]


def rrc_start_taps(rolloff=0.15):
    """RRC matched filter as FFE taps, reference tap on the symbol centre, unit gain."""
    pulse = gen_case.rrc((np.arange(TAPS) - REFERENCE) / 2.0, rolloff)
    pulse = pulse / np.sum(pulse ** 2)
    return [(int(round(value * ONE)), 0) for value in pulse]


def geared_step(text, n):
    """EQ_STEP of symbol n from A or A/B@N (B from symbol N on)."""
    if "/" not in text:
        return int(text, 0)
    first, rest = text.split("/")
    second, at = rest.split("@")
    return int(first, 0) if n < int(at) else int(second, 0)


def run(job):
    """MER per window of the model's equalizer on the float front end, no carrier loop.

    A CMA start is turned once to the sent symbols' phase at the DD entry.
    """
    (name, mod, esn0, rate_ms, drift, count, seed, eq_step, start, cma, anchored, shaping,
     rolloff, filter_rolloff) = job
    rs = rate_ms * 1e6
    rate = rs * (1 + drift * 1e-6)
    plan, _ = gen_case.rate_words(rs)
    signal, sent_points, _ = gen_case.synthesize(rs, mod, count + 2 * gen_case.SPAN + 40,
                                                 rolloff=rolloff, drift_ppm=drift, esn0=esn0,
                                                 seed=seed)
    samples, _ = gen_case.quantize(signal)
    received = (samples[:, 0] + 1j * samples[:, 1]) / (2 ** (gen_case.ADC_W - 1) * LEVEL)
    energy = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1))
    grid = 512 * math.sqrt(energy)
    half = half_stream(quarter_stream(received, plan, rate, count, False, 0.0), shaping,
                      filter_rolloff)
    half = half * grid
    ontime = half[0::2]
    mid = np.concatenate([[0], half[1::2]])[:len(ontime)]
    sent = (sent_points[:, 0] + 1j * sent_points[:, 1]) * 512.0

    # Lag of the reference tap, from a short fit
    def short(lag):
        taps = ls_taps(mid, ontime, sent, lag, 200, 1500)
        w = np.array([complex(*t) for t in taps]) / ONE
        error = 0
        for n in range(1500, 2500):
            x = np.array([v for k in range(8) for v in (ontime[n - k], mid[n - k])])
            error += abs(sent[n - lag] - np.dot(w, x)) ** 2
        return error
    lag = min(range(0, 12), key=short)

    eq = Equalizer(SPIKE)
    if start == "rrc":
        eq.ffe = rrc_start_taps(filter_rolloff)
    if start == "reset":
        eq.ffe = reset_taps(0)
    if start == "ls":
        eq.ffe = ls_taps(mid, ontime, sent, lag, 200, 4200)
    errors, wrong, dfe_power = [], 0, []
    outputs = []
    for n in range(count - 20):
        mode = EQ_CMA if n < cma else EQ_DD
        if n == cma and cma > 0:
            # Ideal carrier at DD entry: the taps take the phase of the sent symbols
            recent = np.array(outputs[cma - 1000:cma])

            def correlation(shift):
                return np.sum(sent[cma - 1000 - shift:cma - shift] * np.conj(recent))
            lag = max(range(0, 16), key=lambda shift: abs(correlation(shift)))
            gain = correlation(lag)
            turn = gain / abs(gain)
            fitted = recent * gain / np.sum(np.abs(recent) ** 2)
            truth = sent[cma - 1000 - lag:cma - lag]
            print(f"{name} CMA end: lag {lag}, gain {abs(gain) / np.sum(np.abs(recent) ** 2):.3f}, "
                  f"phase {np.degrees(np.angle(gain)):.1f}, MER "
                  f"{10 * np.log10(np.mean(np.abs(truth) ** 2) / np.mean(np.abs(fitted - truth) ** 2)):.2f}")
            eq.ffe = [(int(round((complex(*t) * turn).real)), int(round((complex(*t) * turn).imag)))
                      for t in eq.ffe]
        x_mid = (int(round(mid[n].real)), int(round(mid[n].imag)))
        x_on = (int(round(ontime[n].real)), int(round(ontime[n].imag)))
        y, _ = eq.filter(x_mid, x_on, mode, geared_step(eq_step, n), eq_anchor=SPIKE)
        if anchored:
            anchor(eq)
        outputs.append(complex(*y))
        q = eq.slicer_input(y)
        decision, err = slice_point(q[0], q[1], mod)
        eq.finish(decision, err, err, mod, 0)
        if n >= lag:
            truth = sent[n - lag]
            e = complex(*q) - truth
            errors.append(abs(e) ** 2)
            wrong += complex(*decision) * 512 != truth and n >= cma
        dfe_power.append(sum(b_r ** 2 + b_i ** 2 for b_r, b_i in eq.dfe) / ONE ** 2)
    power = energy * 512**2
    windows = [10 * math.log10(power / np.mean(errors[k:k + WINDOW]))
               for k in range(0, len(errors) - WINDOW + 1, WINDOW)]
    return name, windows, wrong, dfe_power[-1]


def main():
    parser = argparse.ArgumentParser(description="The model's equalizer on an ideal-timing front end.")
    parser.add_argument("--cases", default="qam256:35:5", help="modulation:Es/N0 dB:Msym/s")
    parser.add_argument("--esn0-none", action="store_true", help="no noise")
    parser.add_argument("--drift", type=float, default=0.0)
    parser.add_argument("--symbols", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--steps", default=f"{EQ_STEP:#x}", help="EQ_STEP values, comma separated")
    parser.add_argument("--start", default="cma",
                        help="cma (tap 8 alone), rrc (an RRC of --filter-rolloff), reset (the "
                             "design's reset taps) or ls, comma separated")
    parser.add_argument("--cma", type=int, default=4000, help="CMA symbols before DD")
    parser.add_argument("--anchor", default="0", help="0 or 1, comma separated")
    parser.add_argument("--rolloff", type=float, default=0.15, help="of the signal")
    parser.add_argument("--filter-rolloff", type=float, default=0.15,
                        help="of the fixed RRC and of the RRC starting taps")
    parser.add_argument("--shaping", default="halfband",
                        help="halfband, or the half-span in symbols of a fixed RRC at T/4, comma separated")
    parser.add_argument("--max-loss", type=float, default=None,
                        help="fail when the MER over the last half of the run is more than this "
                             "below Es/N0, dB")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    jobs = []
    for text in args.cases.split(","):
        mod_name, esn0, rate = text.split(":")
        for step in args.steps.split(","):
            for start in args.start.split(","):
                for anchored in args.anchor.split(","):
                    for shaping in args.shaping.split(","):
                        cma = args.cma if start in ("cma", "rrc", "reset") else 0
                        name = (f"{text} {shaping} EQ_STEP {step} start {start} "
                                f"anchor {anchored}")
                        jobs.append((name, gen_case.mod_code(mod_name),
                                     None if args.esn0_none else float(esn0), float(rate),
                                     args.drift, args.symbols, args.seed, step, start,
                                     cma, anchored == "1", shaping, args.rolloff,
                                     args.filter_rolloff))
    failed = []
    with Pool(args.jobs) as pool:
        for (name, windows, wrong, dfe), job in zip(pool.imap(run, jobs), jobs):
            print(f"{name}: wrong {wrong}, DFE tap power {dfe:.2e}, MER per {WINDOW}: "
                  + " ".join(f"{value:.2f}" for value in windows), flush=True)
            late = windows[len(windows) // 2:]
            mer = -10 * math.log10(np.mean([10 ** (-value / 10) for value in late]))
            esn0 = job[2]
            if args.max_loss is not None and (esn0 is None or mer < esn0 - args.max_loss):
                failed.append(f"{name} {mer:.2f} dB over the last half")
    if args.max_loss is not None:
        print("FAIL: " + ", ".join(failed) if failed else
              f"PASS: every case within {args.max_loss} dB of Es/N0 over the last half")
        sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
