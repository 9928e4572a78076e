#!/usr/bin/env python3
import argparse
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import gen_case  # noqa: E402
from model.carrier_loop import GEAR_ACQ, GEAR_NARROW, GEAR_TRACK  # noqa: E402
from model.constellation import points  # noqa: E402
from model.eq import EQ_CMA, EQ_DD, EQ_FREEZE, SPIKE  # noqa: E402
from model.monitor import Monitor, ST_TRACK  # noqa: E402
from model.recovery import EQ_FINE, EQ_GATED, PHASE_OFF, phase_lengths  # noqa: E402
from model.samplepath import SamplePath, timing_fields  # noqa: E402
from model.sched import CMD_TRACK_ON  # noqa: E402
from model.symbolpath import SymbolPath, carrier_cfg  # noqa: E402
from model.twin import sample_path as twin_sample_path  # noqa: E402

# Register reset values
EQ_STEP = 0x7000C008
PROFILE = 0x16430861
TIMING_LOOP = 0x02585026
AGC_LOOP = 0x0004CEEE
AGC_TRACK = 0x00000000
EQ_PHASE = 0x00000000
FLOOR_LIMIT = -60.0  # sample path against the float twin, dB
ESTIMATE_LIMIT = 0.25  # MER register against the measured MER, dB

SOURCES = ("carrier", "eq", "timing", "agc")
AGC_LOOPS = ("gain", "iq", "dc")  # held together as the source agc, or alone as agc_<loop>
AVERAGE = 4000  # symbols averaged for a frozen state


class FrozenAgc:
    """The model's AGC, held at its average state once frozen."""

    def __init__(self, agc):
        self.agc = agc
        self.frozen = False
        self.held = {}
        self.history = []

    def __getattr__(self, name):
        return getattr(self.agc, name)

    def reset(self):
        self.agc.reset()

    def record(self):
        a = self.agc
        self.history.append((a.gain, a.iq_gain, a.iq_phase, a.dc_i, a.dc_q))
        del self.history[:-AVERAGE * 3]

    def freeze(self, loops=AGC_LOOPS):
        """The cases carry no DC or I/Q imbalance, so those take their ideal values."""
        a = self.agc
        held = {}
        if "gain" in loops:
            held["gain"] = int(round(np.mean([state[0] for state in self.history])))
        if "iq" in loops:
            held.update(iq_gain=1 << 27, iq_phase=0)
        if "dc" in loops:
            held.update(dc_i=0, dc_q=0)
        self.held = held
        self.frozen = len(held) == 5
        for name, value in held.items():
            setattr(a, name, value)

    def step(self, *args, **kwargs):
        if self.frozen:
            kwargs["los"] = True
        elif not self.held:
            self.record()
        out = self.agc.step(*args, **kwargs)

        # Loops held alone keep their value, the others run on
        for name, value in self.held.items():
            setattr(self.agc, name, value)
        return out


class BudgetSamplePath(SamplePath):
    """Sample path whose AGC and timing loop can be frozen at their average state."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.agc = FrozenAgc(self.agc)
        self.loop_history = []
        self.timing_frozen = None
        self.plan = {}
        self.gears = []  # (symbol, AGC_LOOP, TIMING_LOOP) in order
        self.track_at = None  # symbol of the track on command

    def run_job(self, word):
        symbol = len(self.outputs) // 2
        if self.track_at is not None and symbol >= self.track_at:
            self.sched.request(CMD_TRACK_ON, self.sched.t2_count + 16)
            self.track_at = None
        while self.gears and symbol >= self.gears[0][0]:
            _, self.agc_loop, timing_loop = self.gears.pop(0)
            self.kp, self.ki, self.runaway = timing_fields(timing_loop)
        for source, at in list(self.plan.items()):
            if symbol >= at:
                if source == "agc":
                    self.agc.freeze()
                elif source.startswith("agc_"):
                    self.agc.freeze((source[4:],))
                else:
                    self.timing_frozen = self.exact_loop

                del self.plan[source]
        original = self.timing.step

        def step(*args):
            sample, loop = original(*args)
            if loop is not None:
                if self.timing_frozen is not None:
                    loop = self.timing_frozen
                else:
                    self.loop_history.append(loop)
                    del self.loop_history[:-AVERAGE]
            return sample, loop

        self.timing.step = step
        try:
            super().run_job(word)
        finally:
            del self.timing.step


def average_taps(history):
    taps = np.mean(np.array(history, dtype=float), axis=0)
    return [(int(round(r)), int(round(i))) for r, i in taps]


def phase_starts(eq_phase, mod, track):
    """Symbols at which full DD and the fine phase start, as the recovery controller runs them."""
    gated, dwell = phase_lengths(eq_phase, mod)
    full_at = track if gated == PHASE_OFF else track + 16 * gated
    fine_at = None if dwell == PHASE_OFF else full_at + 16 * dwell
    return full_at, fine_at


def schedule(n, cma, narrow, track, phases):
    """Carrier gear and equalizer mode of symbol n."""
    full_at, fine_at = phases
    if n < narrow:
        gear, mode = GEAR_ACQ, EQ_CMA
    elif n < track:
        gear, mode = GEAR_NARROW, EQ_CMA
    else:
        gear, mode = GEAR_TRACK, EQ_DD
        if n < full_at:
            mode = EQ_GATED
        elif fine_at is not None and n >= fine_at:
            mode = EQ_FINE
    if n < cma:
        mode = EQ_CMA
    return gear, mode


def run_case(job):
    """Slicer error power per symbol after the freeze point, and the monitor's MER."""
    name, rs, mod, esn0, ideal, settings = job
    cma, narrow, track, freeze, measure = settings["schedule"]
    signal, _, _ = gen_case.synthesize(rs, mod, freeze + measure + 400, rolloff=settings.get("rolloff", 0.15),
                                       drift_ppm=settings["drift"],
                                       esn0=esn0, seed=settings["seed"])
    samples, _ = gen_case.quantize(signal)
    plan, inc = gen_case.rate_words(rs)
    path = BudgetSamplePath(plan, inc, mod, settings["agc_loop"], settings["timing_loop"],
                            agc_track=settings.get("agc_track", AGC_TRACK))
    path.plan = {source: freeze for source in ideal
                 if source in ("agc", "timing") or source.startswith("agc_")}
    path.track_at = track if settings.get("track_command", True) else None
    farrow_rate = {0: 2.0, 1: 1.0, 2: 0.5}[plan] * gen_case.FS
    path.exact_loop = round(2**28 * farrow_rate / (4 * rs * (1 + settings["drift"] * 1e-6))) - inc
    gears = settings.get("gears", ())
    path.gears = [(at, agc_loop, timing_loop) for at, _, _, timing_loop, agc_loop in gears]
    t2 = path.run(samples)

    eq_anchor = 0 if settings.get("start_taps") == "rrc" else SPIKE
    symbols = SymbolPath(mod, carrier_cfg(mod, freq_window=2**28), eq_step=settings["eq_step"],
                         profile=settings["profile"], eq_anchor=eq_anchor,
                         eq_phase=settings.get("eq_phase", EQ_PHASE))
    phases = phase_starts(symbols.eq_phase, mod, track)
    monitor = Monitor()
    monitor_cfg = {"mod": mod, "mer_lock": 0, "mer_loss": 0, "dwell": 1, "occ_radius": 16,
                   "occ_thresh": 0}
    ffe_history, dfe_history = [], []
    errors, reported = [], []
    for n in range(min(len(t2) // 2, freeze + measure)):
        mid, ontime = t2[2 * n], t2[2 * n + 1]
        for at, eq_step, profile, _, _ in gears:
            if n == at:
                symbols.eq_step, symbols.profile = eq_step, profile
        gear, mode = schedule(n, cma, narrow, track, phases)
        hold = False
        if n >= freeze and "eq" in ideal:
            if n == freeze:
                symbols.eq.ffe = average_taps(ffe_history)
                symbols.eq.dfe = average_taps(dfe_history)
            mode = EQ_FREEZE
        if n >= freeze and "carrier" in ideal:
            if n == freeze:
                symbols.carrier.dev = 0
            hold = True
        if n >= freeze - AVERAGE:
            ffe_history.append(symbols.eq.ffe)
            dfe_history.append(symbols.eq.dfe)
        ctl = {"gear": gear, "freeze": hold, "centre_load": n == 0, "centre": 0, "eq_mode": mode}
        out = symbols.step((mid["i"], mid["q"]), (ontime["i"], ontime["q"]), ctl, reinit=n == 0)
        state = monitor.step(out["decision"], out["err"], ST_TRACK, monitor_cfg, 0)
        if n >= freeze:
            errors.append(out["err"][0] ** 2 + out["err"][1] ** 2)
            reported.append(state["mer"] / 256)
    return name, ideal, np.array(errors, dtype=float), np.array(reported)


def quantization(rs, mod, esn0, settings):
    """Sample-path fixed-point error against the float twin at the model's phases."""
    signal, _, _ = gen_case.synthesize(rs, mod, 3000, drift_ppm=settings["drift"], esn0=esn0,
                                       seed=settings["seed"])
    samples, _ = gen_case.quantize(signal)
    plan, inc = gen_case.rate_words(rs)
    # The twin has no AGC age gear, so both run with it off. The floor is a
    # property of the arithmetic, not of the loop schedule.
    agc_loop = settings["agc_loop"] & 0xFFFF
    model = SamplePath(plan, inc, mod, agc_loop, settings["timing_loop"])
    model.trace = []
    out = model.run(samples)
    schedule = [job for job, _, _, _ in model.trace]
    twin = twin_sample_path(samples, plan, inc, mod, model.agc_loop, model.kp, model.ki,
                            model.runaway, schedule=schedule)
    count = min(len(out), len(twin))
    got = np.array([complex(o["i"], o["q"]) for o in out[400:count]])
    want = np.array([value for value, _ in twin[400:count]])
    return np.mean(np.abs(got - want) ** 2) / np.mean(np.abs(want) ** 2)


def least_squares(job):
    """MER of the best fixed FFE and DFE on the sample path output, given the sent symbols.

    This bounds what the symbol side can reach on the T/2 stream, so the gap to
    it belongs to the sample path. The AGC is held from symbol 2,000 when asked.
    """
    rs, mod, esn0, hold_agc, settings = job
    count = 12000
    signal, sent, _ = gen_case.synthesize(rs, mod, count, drift_ppm=settings["drift"], esn0=esn0,
                                          seed=settings["seed"])
    samples, _ = gen_case.quantize(signal)
    plan, inc = gen_case.rate_words(rs)
    path = BudgetSamplePath(plan, inc, mod, settings["agc_loop"], settings["timing_loop"],
                            agc_track=settings.get("agc_track", AGC_TRACK))
    path.track_at = settings["schedule"][2] if settings.get("track_command", True) else None
    if hold_agc:
        path.plan = {"agc": 2000}
    t2 = path.run(samples)
    values = np.array([complex(o["i"], o["q"]) for o in t2])
    pairs = len(values) // 2
    mid, ontime = values[0:2 * pairs:2], values[1:2 * pairs:2]
    symbols = (sent[:, 0] + 1j * sent[:, 1]) * 512.0

    def fit(lag, first, last, feedback):
        rows = []
        for n in range(first, last):
            row = []
            for k in range(8):
                row += [ontime[n - k], mid[n - k]]
            if feedback:
                row += list(symbols[n - lag - 1 - np.arange(16)])
            rows.append(row)
        matrix = np.array(rows)
        target = symbols[np.arange(first, last) - lag]
        taps = np.linalg.lstsq(matrix, target, rcond=None)[0]
        return np.mean(np.abs(target - matrix @ taps) ** 2)

    first, last = 5000, pairs - 20
    lag = min(range(-24, 8), key=lambda lag: fit(lag, first, first + 1500, False))
    power = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1)) * 512**2
    return 10 * math.log10(power / fit(lag, first, last, True))


def decibels(ratio):
    return 10 * math.log10(ratio) if ratio > 0 else -math.inf


def main():
    parser = argparse.ArgumentParser(description="Tracking MER loss budget of one channel.")
    parser.add_argument("--cases", default="qam256:35:5,qam256:35:6.952,qam1024:38:5,qam1024:38:6.952",
                        help="modulation:Es/N0 dB:Msym/s, comma separated")
    parser.add_argument("--measure", type=int, default=20000, help="symbols measured after the freeze")
    parser.add_argument("--track", type=int, default=8000, help="first symbol in TRACK with DD")
    parser.add_argument("--freeze", type=int, default=16000, help="symbol at which sources are frozen")
    parser.add_argument("--drift", type=float, default=50.0, help="symbol clock offset, ppm")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--eq-step", type=lambda text: int(text, 0), default=EQ_STEP)
    parser.add_argument("--profile", type=lambda text: int(text, 0), default=PROFILE)
    parser.add_argument("--timing-loop", type=lambda text: int(text, 0), default=TIMING_LOOP)
    parser.add_argument("--agc-loop", type=lambda text: int(text, 0), default=AGC_LOOP)
    parser.add_argument("--agc-track", type=lambda text: int(text, 0), default=AGC_TRACK)
    parser.add_argument("--eq-phase", type=lambda text: int(text, 0), default=EQ_PHASE)
    parser.add_argument("--start-taps", default="rrc",
                        help="FFE taps after reset: rrc (the reset value) or reference (tap 8 alone)")
    parser.add_argument("--hold", choices=("one", "others"), default="one",
                        help="a share is what holding its source alone removes (one), or what its "
                             "source adds while the others are held (others)")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--max-loss", type=float, default=None,
                        help="also fail when a case's MER is more than this below its Es/N0, dB")
    args = parser.parse_args()

    settings = {"schedule": (args.track - 4000, args.track - 4000, args.track, args.freeze,
                             args.measure),
                "drift": args.drift, "seed": args.seed, "eq_step": args.eq_step,
                "profile": args.profile, "timing_loop": args.timing_loop,
                "agc_loop": args.agc_loop, "agc_track": args.agc_track,
                "eq_phase": args.eq_phase, "start_taps": args.start_taps}
    print(f"EQ_STEP 0x{args.eq_step:08X}, PROFILE 0x{args.profile:08X}, "
          f"TIMING_LOOP 0x{args.timing_loop:08X}, AGC_LOOP 0x{args.agc_loop:04X}, "
          f"AGC_TRACK 0x{args.agc_track:08X}, EQ_PHASE 0x{args.eq_phase:08X}, "
          f"drift {args.drift:g} ppm, {args.measure} symbols from symbol {args.freeze}, "
          f"DD from symbol {args.track}, FFE start taps {args.start_taps}, hold {args.hold}")

    cases = []
    for text in args.cases.split(","):
        mod_name, esn0, rate = text.split(":")
        cases.append((text, float(rate) * 1e6, gen_case.mod_code(mod_name), float(esn0)))
    if args.hold == "one":
        trials = {source: (source,) for source in SOURCES}
    else:
        trials = {source: tuple(other for other in SOURCES if other != source) for source in SOURCES}
    runs = []
    for name, rs, mod, esn0 in cases:
        for ideal in ((),) + tuple(trials.values()) + (SOURCES,):
            runs.append((name, rs, mod, esn0, ideal, settings))
    with Pool(args.jobs) as pool:
        results = pool.map(run_case, runs)
        floors = pool.starmap(quantization, [(rs, mod, esn0, settings) for _, rs, mod, esn0 in cases])
        fits = pool.map(least_squares, [(rs, mod, esn0, hold, settings)
                                        for _, rs, mod, esn0 in cases for hold in (False, True)])

    failed = []
    header = ("case", "MER dB", "added dB", "carrier", "equalizer", "timing", "AGC", "rest",
              "sample q.", "estimate", "LS dB", "LS held")
    print(" | ".join(f"{text:>10}" for text in header))
    for number, ((name, rs, mod, esn0), floor) in enumerate(zip(cases, floors)):
        power = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1)) * 512**2
        noise = power * 10 ** (-esn0 / 10)
        by_ideal = {ideal: (errors, reported) for case, ideal, errors, reported in results
                    if case == name}
        base, reported = by_ideal[()]
        total = np.mean(base)
        mer = decibels(power / total)
        cells = [name, f"{mer:.2f}", f"{decibels((total - noise) / power):.1f}"]
        held = np.mean(by_ideal[SOURCES][0])
        for source in SOURCES:
            if args.hold == "one":
                share = total - np.mean(by_ideal[trials[source]][0])
            else:
                share = np.mean(by_ideal[trials[source]][0]) - held
            cells.append(f"{decibels(share / power):.1f}" if share > 0 else "< -60")
        rest = held - noise
        cells.append(f"{decibels(rest / power):.1f}" if rest > 0 else "< -60")
        cells.append(f"{decibels(floor):.1f}")
        cells.append(f"{np.mean(reported) - mer:+.2f}")
        cells += [f"{fits[2 * number]:.2f}", f"{fits[2 * number + 1]:.2f}"]
        print(" | ".join(f"{text:>10}" for text in cells))
        if decibels(floor) > FLOOR_LIMIT:
            failed.append(f"{name} sample path {decibels(floor):.1f} dB from the twin")
        if abs(np.mean(reported) - mer) > ESTIMATE_LIMIT:
            failed.append(f"{name} MER register {np.mean(reported) - mer:+.2f} dB off")
        if args.max_loss is not None and mer < esn0 - args.max_loss:
            failed.append(f"{name} MER {mer:.2f} dB, more than {args.max_loss} dB below Es/N0")
    print("Columns: MER over the measured symbols, implementation error power added to the "
          "channel noise, the share of each loop (" + ("error power removed by holding it at its "
          "average state" if args.hold == "one" else "error power it adds while the other three "
          "are held") + "), what is left with all four held, the sample path against the float "
          "twin, the monitor's MER register against the measured MER, and the MER of the best "
          "fixed equalizer fitted to the sent symbols on the T/2 stream, with the loops as set "
          "and with the AGC held. Powers in dB relative to the signal.")
    print("FAIL: " + ", ".join(failed) if failed else
          "PASS: budget measured, fixed-point floor and MER register within their limits"
          + ("" if args.max_loss is None else f", every MER within {args.max_loss} dB of Es/N0"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
