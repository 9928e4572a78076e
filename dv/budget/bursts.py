#!/usr/bin/env python3
import argparse
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from budget import AGC_LOOP, EQ_STEP, PROFILE, TIMING_LOOP, BudgetSamplePath  # noqa: E402
from frontend import half_stream, quarter_stream  # noqa: E402
from lms import LEVEL, anchor, geared_step  # noqa: E402
from model import gen_case  # noqa: E402
from model.carrier_loop import GEAR_ACQ, GEAR_NARROW, GEAR_TRACK  # noqa: E402
from model.constellation import points  # noqa: E402
from model.eq import EQ_CMA, EQ_DD, ONE, SPIKE  # noqa: E402
from model.symbolpath import SymbolPath, carrier_cfg  # noqa: E402

WINDOW = 32  # symbols of the error average that marks a burst
BURST_RATIO = 1.5  # burst when the window error exceeds the run's mean by this factor
LOOK_BACK = 8  # symbols before an onset searched for a wrong decision
DENSE_SPAN = 16  # symbols over which the densest run of wrong decisions is counted
DENSE_FALSE = 0.01  # chance that the noise alone fails the burst check of a run

# FFE response beyond the roll-off 0.15 band edge, in cycles per T/2 sample, tap k delayed k samples
OUT_FREQ = np.concatenate([np.linspace(-0.5, -0.3, 21), np.linspace(0.3, 0.5, 21)])
OUT_OF_BAND = np.exp(-2j * np.pi * OUT_FREQ[:, None] * np.arange(16)[None, :])


class LoggedSamplePath(BudgetSamplePath):
    """Keeps the AGC gain and the latest timing loop output with every T/2 sample."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.log = []
        self.loop = 0

    def run_job(self, word):
        before = len(self.outputs)
        super().run_job(word)
        if self.loop_history:
            self.loop = self.loop_history[-1]
        if len(self.outputs) > before:
            self.log.append((self.agc.agc.gain, self.loop))


def model_stream(rs, mod, esn0, drift, count, seed, track, hold, agc_track):
    signal, sent, _ = gen_case.synthesize(rs, mod, count + 600, drift_ppm=drift, esn0=esn0,
                                          seed=seed)
    samples, _ = gen_case.quantize(signal)
    plan, inc = gen_case.rate_words(rs)
    path = LoggedSamplePath(plan, inc, mod, AGC_LOOP, TIMING_LOOP, agc_track=agc_track)
    path.track_at = track
    path.plan = {source: track for source in hold}
    farrow_rate = {0: 2.0, 1: 1.0, 2: 0.5}[plan] * gen_case.FS
    path.exact_loop = round(2**28 * farrow_rate / (4 * rs * (1 + drift * 1e-6))) - inc
    t2 = path.run(samples)
    values = np.array([complex(o["i"], o["q"]) for o in t2])
    pairs = len(values) // 2
    gains = np.array([gain for gain, _ in path.log[1:2 * pairs:2]], dtype=float)
    loops = np.array([loop for _, loop in path.log[1:2 * pairs:2]], dtype=float)
    return values[0:2 * pairs:2], values[1:2 * pairs:2], sent, gains, loops


def ideal_stream(rs, mod, esn0, drift, count, seed, shaping):
    rate = rs * (1 + drift * 1e-6)
    plan, _ = gen_case.rate_words(rs)
    signal, sent, _ = gen_case.synthesize(rs, mod, count + 2 * gen_case.SPAN + 40,
                                          drift_ppm=drift, esn0=esn0, seed=seed)
    samples, _ = gen_case.quantize(signal)
    received = (samples[:, 0] + 1j * samples[:, 1]) / (2 ** (gen_case.ADC_W - 1) * LEVEL)
    energy = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1))
    half = half_stream(quarter_stream(received, plan, rate, count, False, 0.0), shaping, 0.15)
    half = np.round(half * 512 * math.sqrt(energy))
    ontime = half[0::2]
    mid = np.concatenate([[0], half[1::2]])[:len(ontime)]
    flat = np.zeros(len(ontime))
    return mid, ontime, sent, flat, flat


def align(decisions, sent, first, last):
    """Lag and quarter turn that map the decisions onto the sent symbols."""
    best = None
    for lag in range(-64, 64):
        for turn in range(4):
            truth = sent[first - lag:last - lag] * 1j ** turn
            hits = np.count_nonzero(decisions[first:last] == truth)
            if best is None or hits > best[0]:
                best = (hits, lag, turn)
    return best[1], best[2]


def run(job):
    (name, source, mod, esn0, rate_ms, drift, count, seed, track, genie, eq_step, hold, init,
     anchored, align_dd, hold_carrier, agc_track) = job
    rs = rate_ms * 1e6
    if source == "model":
        mid, ontime, sent_points, gains, loops = model_stream(rs, mod, esn0, drift, count, seed,
                                                              track, hold, agc_track)
    else:
        mid, ontime, sent_points, gains, loops = ideal_stream(rs, mod, esn0, drift, count, seed,
                                                              source)
    sent = sent_points[:, 0] + 1j * sent_points[:, 1]
    count = min(count, len(mid))

    def symbol_side(genie_map):
        symbols = SymbolPath(mod, carrier_cfg(mod, freq_window=2**28),
                             eq_step=geared_step(eq_step, 0), profile=PROFILE,
                             eq_anchor=0 if init == "rrc" else SPIKE)
        log = {key: [] for key in ("err", "dfe", "decision", "phase", "freq", "ffe", "ffe_step",
                                   "outband", "rotation", "diverge")}
        previous = None
        slicer_inputs = []
        handover = []
        for n in range(count):
            if hold_carrier and n == track:
                symbols.carrier.dev = 0  # zero frequency, exact for these cases
            if align_dd and n == track:
                # Carrier right at the DD entry: the FFE taps turn to the sent symbols' phase
                recent = np.array(slicer_inputs[track - 1000:track])

                def correlation(shift):
                    return np.sum(sent[track - 1000 - shift:track - shift] * np.conj(recent))
                shift = max(range(-64, 64), key=lambda value: abs(correlation(value)))
                turn = correlation(shift) / abs(correlation(shift))
                gain = correlation(shift) / np.sum(np.abs(recent) ** 2)
                truth = sent[track - 1000 - shift:track - shift]
                handover.append(10 * math.log10(np.mean(np.abs(truth) ** 2)
                                                / np.mean(np.abs(recent * gain - truth) ** 2)))
                symbols.eq.ffe = [(int(round((complex(*tap) * turn).real)),
                                   int(round((complex(*tap) * turn).imag)))
                                  for tap in symbols.eq.ffe]
            if n < track - 4000:
                gear, mode = GEAR_ACQ, EQ_CMA
            elif n < track:
                gear, mode = GEAR_NARROW, EQ_CMA
            else:
                gear, mode = GEAR_TRACK, EQ_DD
            symbols.eq_step = geared_step(eq_step, n)
            ctl = {"gear": gear, "freeze": hold_carrier and n >= track, "centre_load": n == 0,
                   "centre": 0,
                   "eq_mode": mode}
            out = symbols.step((int(mid[n].real), int(mid[n].imag)),
                               (int(ontime[n].real), int(ontime[n].imag)), ctl, reinit=n == 0)
            if anchored:
                anchor(symbols.eq)
            if genie_map is not None and n >= genie_map[0]:
                lag, turn = genie_map[1:]
                truth = sent[n - lag] * 1j ** turn
                symbols.eq.newest = (int(truth.real), int(truth.imag))
            slicer_inputs.append(complex(*out["q"]))
            log["diverge"].append(out["diverge"])
            dfe = symbols.eq.dfe_output()
            taps = np.array([complex(*tap) for tap in symbols.eq.ffe]) / ONE
            log["err"].append(out["err"][0] ** 2 + out["err"][1] ** 2)
            log["dfe"].append(dfe[0] ** 2 + dfe[1] ** 2)
            log["decision"].append(complex(*out["decision"]))
            log["phase"].append(out["phase"] / 2**32 * 360)
            log["freq"].append(out["loop_freq"])
            log["ffe"].append(np.sum(np.abs(taps) ** 2))
            log["ffe_step"].append(0 if previous is None else np.sum(np.abs(taps - previous) ** 2))
            log["outband"].append(np.mean(np.abs(OUT_OF_BAND @ taps) ** 2))
            log["rotation"].append(np.degrees(np.angle(np.sum(taps))) + out["phase"] / 2**32 * 360)
            previous = taps
        log = {key: np.array(value) for key, value in log.items()}
        log["handover"] = handover
        return log

    log = symbol_side(None)
    first = track + 1000
    lag, turn = align(log["decision"], sent, first, first + 2000)
    if genie:
        log = symbol_side((track, lag, turn))
    power = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1)) * 512**2
    span = np.arange(first, count)
    truth = sent[span - lag] * 1j ** turn
    wrong = log["decision"][span] != truth
    mer = 10 * math.log10(power / np.mean(log["err"][span]))

    # Bursts: the error over WINDOW symbols above BURST_RATIO times its mean over the run
    average = np.convolve(log["err"], np.ones(WINDOW) / WINDOW)[:len(log["err"])]
    ratio = average / np.mean(log["err"][span])
    above = ratio[span] > BURST_RATIO
    onsets = span[1:][above[1:] & ~above[:-1]] - WINDOW + 1
    lengths = []
    for onset in onsets:
        stop = onset + WINDOW
        while stop < count and ratio[stop] > BURST_RATIO:
            stop += 1
        lengths.append(stop - onset)
    wrong_all = np.zeros(count, dtype=bool)
    wrong_all[span] = wrong
    densest = int(np.max(np.convolve(wrong, np.ones(DENSE_SPAN, dtype=int), "valid"),
                         initial=0))
    preceded = sum(np.any(wrong_all[max(o - LOOK_BACK, 0):o + 4]) for o in onsets)
    in_burst = np.zeros(count, dtype=bool)
    for onset, length in zip(onsets, lengths):
        in_burst[onset:onset + length] = True
    windows = ratio[span[WINDOW:]]

    def contrast(values):
        """Mean in bursts against outside, and mean change over the 64 symbols before onsets."""
        inside = np.mean(values[span][in_burst[span]]) if np.any(in_burst[span]) else math.nan
        outside = np.mean(values[span][~in_burst[span]])
        swing = [values[o] - values[max(o - 64, 0)] for o in onsets]
        typical = np.mean(np.abs(values[span] - values[span - 64]))
        smooth = np.convolve(values, np.ones(WINDOW) / WINDOW)[:len(values)]
        correlation = np.corrcoef(smooth[span], ratio[span])[0, 1] if np.std(values[span]) > 0 else 0
        return (inside, outside, (float(np.mean(np.abs(swing))) if swing else math.nan), typical,
                correlation)

    lines = [f"{name}: MER {mer:.2f} dB over {len(span)} symbols, {np.count_nonzero(wrong)} wrong "
             f"decisions (noise alone about {expected_wrong(mod, esn0) * len(span):.0f}), "
             f"window ratio sd {np.std(windows):.3f} (Gaussian {1 / math.sqrt(WINDOW):.3f}), "
             f"{np.mean(windows > BURST_RATIO) * 100:.1f}% of windows above {BURST_RATIO} "
             f"(Gaussian {gamma_tail(BURST_RATIO) * 100:.1f}%), {len(onsets)} bursts, {int(np.sum(lengths))} symbols in bursts "
             f"({np.count_nonzero(wrong & in_burst[span])} of the wrong decisions), "
             f"longest {max(lengths, default=0)}, at most {densest} wrong decisions in "
             f"{DENSE_SPAN} symbols, {preceded} onsets with a wrong decision "
             f"within {LOOK_BACK} before to 4 after, divergence at symbols "
             f"{list(np.flatnonzero(log['diverge'])[:8])}"
             + (f", CMA state at the DD entry {log['handover'][0]:.2f} dB" if log["handover"] else "")]
    for key, values in (("error", log["err"] / power), ("DFE output", log["dfe"] / power),
                        ("FFE tap energy", log["ffe"]), ("FFE tap change", log["ffe_step"]),
                        ("FFE gain beyond the band", log["outband"]),
                        ("FFE and carrier rotation, deg", log["rotation"]),
                        ("carrier phase, deg", log["phase"]),
                        ("carrier frequency", log["freq"].astype(float)),
                        ("AGC gain", gains[:count]), ("timing loop", loops[:count])):
        inside, outside, swing, typical, correlation = contrast(values)
        lines.append(f"    {key}: in bursts {inside:.4g}, outside {outside:.4g}, "
                     f"mean change over the 64 symbols before an onset {swing:.4g}, "
                     f"over any 64 symbols {typical:.4g}, correlation with the window error "
                     f"{correlation:+.2f}")
    limit = dense_limit(expected_wrong(mod, esn0), len(span))
    return "\n".join(lines), mer, esn0, densest, limit


def dense_limit(rate, windows):
    """Fewest wrong decisions in DENSE_SPAN symbols that the noise makes less likely than 1%
    anywhere in the run."""
    count = 1
    while windows * math.comb(DENSE_SPAN, count) * rate ** count >= DENSE_FALSE:
        count += 1
    return count


def gamma_tail(ratio):
    """Share of windows above the ratio for Gaussian errors, the window power Gamma with shape WINDOW."""
    x = ratio * WINDOW
    term = total = math.exp(-x)
    for k in range(1, WINDOW):
        term *= x / k
        total += term
    return total


def expected_wrong(mod, esn0):
    """Symbol error rate of the constellation in Gaussian noise at the given Es/N0."""
    grid = points(mod).astype(float)
    sigma = math.sqrt(np.mean(np.sum(grid ** 2, axis=1)) * 10 ** (-esn0 / 10) / 2)
    levels = int(np.max(grid)) + 1
    inner = 1 - 1 / (levels // 2)
    tail = 0.5 * math.erfc(1 / (sigma * math.sqrt(2)))
    per_axis = 2 * inner * tail + (1 - inner) * tail
    return 1 - (1 - per_axis) ** 2


def main():
    parser = argparse.ArgumentParser(description="Error bursts of a tracking channel and their onsets.")
    parser.add_argument("--cases", default="qam256:30:5", help="modulation:Es/N0 dB:Msym/s")
    parser.add_argument("--sources", default="model",
                        help="model, halfband or an RRC half-span in symbols, comma separated")
    parser.add_argument("--drift", type=float, default=50.0)
    parser.add_argument("--symbols", type=int, default=30000)
    parser.add_argument("--track", type=int, default=6000)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--genie", default="0", help="0, 1 or both (0,1): DFE fed the sent symbols")
    parser.add_argument("--eq-step", default=f"{EQ_STEP:#x}",
                        help="EQ_STEP, or A/B@N for B from symbol N on")
    parser.add_argument("--hold", default="-",
                        help="model loops held from the DD start, agc and timing joined by +, "
                             "- for none, comma separated")
    parser.add_argument("--init", default="reference",
                        help="FFE taps after reset: reference (tap 8 alone) or rrc, comma separated")
    parser.add_argument("--anchor", default="0",
                        help="1 turns the FFE taps towards a multiple of 90 degrees every symbol, "
                             "0, 1 or both (0,1)")
    parser.add_argument("--align-dd", action="store_true",
                        help="turn the FFE taps to the sent symbols' phase at the DD entry")
    parser.add_argument("--hold-carrier", action="store_true",
                        help="freeze the carrier loop from the DD entry")
    parser.add_argument("--max-loss", type=float, default=None,
                        help="fail when a run's MER is more than this below Es/N0, dB")
    parser.add_argument("--agc-track", type=lambda text: int(text, 0), default=0,
                        help="AGC_TRACK, taken by the sample side from the track on command")
    parser.add_argument("--dense-check", action="store_true",
                        help=f"fail when {DENSE_SPAN} symbols hold as many wrong decisions as the "
                        f"noise gives with a chance below {DENSE_FALSE} over the run")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    jobs = []
    for text in args.cases.split(","):
        mod_name, esn0, rate = text.split(":")
        for source in args.sources.split(","):
            for genie in args.genie.split(","):
                for hold_text in args.hold.split(","):
                    for init in args.init.split(","):
                        for anchored in args.anchor.split(","):
                            hold = tuple(part for part in hold_text.split("+") if part != "-")
                            name = (f"{text} seed {args.seed} {source}"
                                    f"{' genie DFE' if genie == '1' else ''}"
                                    f"{' held ' + '+'.join(hold) if hold else ''}"
                                    f"{' RRC start taps' if init == 'rrc' else ''}"
                                    f"{' anchored' if anchored == '1' else ''}"
                                    f"{' aligned at DD' if args.align_dd else ''}"
                                    f"{' carrier held' if args.hold_carrier else ''}"
                                    f" EQ_STEP {args.eq_step}"
                                    f" AGC_TRACK 0x{args.agc_track:08X}")
                            jobs.append((name, source, gen_case.mod_code(mod_name), float(esn0),
                                         float(rate), args.drift, args.symbols, args.seed,
                                         args.track, genie == "1", args.eq_step, hold, init,
                                         anchored == "1", args.align_dd, args.hold_carrier,
                                         args.agc_track))
    failed = []
    with Pool(args.jobs) as pool:
        for (text, mer, esn0, densest, limit), job in zip(pool.imap(run, jobs), jobs):
            print(text, flush=True)
            if args.max_loss is not None and mer < esn0 - args.max_loss:
                failed.append(f"{job[0]} {mer:.2f} dB")
            if args.dense_check and densest >= limit:
                failed.append(f"{job[0]} {densest} wrong decisions in {DENSE_SPAN} symbols, "
                              f"the noise gives {limit} or more with a chance below {DENSE_FALSE}")
    if args.max_loss is not None or args.dense_check:
        checks = ([f"every run within {args.max_loss} dB of Es/N0"] if args.max_loss is not None
                  else []) + (["no burst of wrong decisions beyond the noise"]
                              if args.dense_check else [])
        print("FAIL: " + ", ".join(failed) if failed else "PASS: " + " and ".join(checks))
        sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
