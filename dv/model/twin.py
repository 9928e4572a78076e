#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np
from scipy import signal as sps

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.agc import GAIN_RESET, target  # noqa: E402
from model.sched import LOOP_LAG  # noqa: E402
from model.timing import GARDNER_SHIFT, HB_TAP  # noqa: E402

ONE = 2.0**28


def halfband_taps():
    """The 19-tap lowpass as real coefficients, index 0 for the newest sample."""
    taps = np.zeros(19)
    taps[9] = 0.5
    for k, tap in enumerate(HB_TAP):
        taps[9 - (2 * k + 1)] = taps[9 + (2 * k + 1)] = tap / 2**16
    return taps


def interpolator_taps():
    """Odd phase of the x2 halfband, midway between the 4th and 5th newest samples."""
    half = np.array(HB_TAP[::-1], dtype=float) / 2**16
    return 2 * np.concatenate([half, half[::-1]])


def lagrange(x_m1, x_0, x_1, x_2, mu):
    return (-mu * (mu - 1) * (mu - 2) / 6 * x_m1 + (mu + 1) * (mu - 1) * (mu - 2) / 2 * x_0
            - (mu + 1) * mu * (mu - 2) / 2 * x_1 + (mu + 1) * mu * (mu - 1) / 6 * x_2)


def agc(samples, mod, agc_loop, los=None, track=None, agc_track=0):
    """Floating AGC with the model's loops and steps, output on the common grid.

    Samples whose track flag is set take the AGC_TRACK shifts, where a field is not zero.
    """
    power, shift = target(mod)
    norm = 2.0**shift
    steps = [2.0 ** -((agc_loop >> (4 * n)) & 0xF) for n in range(4)]
    track_fields = [(agc_track >> (8 * n)) & 0x1F for n in range(4)]
    track_steps = [2.0 ** -min(field, 22) if field else step
                   for field, step in zip(track_fields, steps)]
    dc_i = dc_q = phase = 0.0
    gain_iq = 1.0
    gain = GAIN_RESET[mod] / 2.0**23
    out = np.empty(len(samples), dtype=complex)
    for n, (x_i, x_q) in enumerate(samples):
        d_i = 16.0 * x_i - dc_i
        d_q = 16.0 * x_q - dc_q
        v_q = (d_q - d_i * phase) * gain_iq
        y_i = d_i * gain
        y_q = v_q * gain
        out[n] = complex(y_i, y_q)
        if los is not None and los[n]:
            continue
        tracking = track is not None and track[n]
        k_dc, k_gain, k_phase, k_agc = track_steps if tracking else steps
        dc_i += d_i * k_dc
        dc_q += d_q * k_dc
        phase += y_i * y_q / norm * k_phase
        gain_iq = min(max(gain_iq + (y_i * y_i - y_q * y_q) / norm * k_gain, 0.0), 2.0)
        gain = min(max(gain + gain * (power - y_i * y_i - y_q * y_q) / norm * k_agc, 2.0**-9), 128.0)
    return out


def farrow_stream(y, rate_plan):
    """Farrow inputs in order, and how many each input sample delivers."""
    lowpass = halfband_taps()
    count = len(y)
    if rate_plan == 0:
        mid = sps.lfilter(interpolator_taps(), 1.0, y)
        late = np.concatenate([np.zeros(4, dtype=complex), y[:-4]])
        stream = np.stack([mid, late], axis=1).reshape(-1)
        new = np.full(count, 2)
    elif rate_plan == 2:
        decimated = sps.lfilter(lowpass, 1.0, y)[1::2]
        stream = sps.lfilter(lowpass, 1.0, decimated)
        new = np.arange(count) % 2
    else:
        stream = sps.lfilter(lowpass, 1.0, y)
        new = np.ones(count, dtype=int)
    return stream, new


def sample_path(samples, rate_plan, nco_inc, mod, agc_loop, kp, ki, runaway, los=None,
                schedule=None, agc_track=0):
    """T/2 samples of one channel as (value, ontime) pairs, in floating point.

    With a schedule (the model's jobs) the twin takes the model's interpolant
    positions at full precision instead of running its own timing loop, so the
    comparison leaves out the difference between the two loop trajectories.
    The AGC then also takes the TRACK shifts on the samples whose jobs carry
    the tracking bit. The twin's own loop has no gears.
    """
    if rate_plan == 3:
        rate_plan = 1
    track = None
    if schedule is not None:
        track = [job["track"] for job in schedule if job["word"] is not None]
    y = agc(samples, mod, agc_loop, los, track, agc_track)
    stream, new = farrow_stream(y, rate_plan)
    lowpass = halfband_taps()
    detector_gain = 2.0 ** GARDNER_SHIFT[mod]

    p = -1.0
    newest = -1
    t4_phase = 0
    ontime = 0
    t_line = np.zeros(19, dtype=complex)
    previous = mid_sample = 0j
    integrator = 0.0
    limit = runaway * 2.0**8
    pending = []
    in_force = 0.0
    outputs = []
    job = 0

    def window(base):
        index = newest - base
        return [stream[index + k] if index + k >= 0 else 0j for k in (-1, 0, 1, 2)]

    jobs = iter(schedule) if schedule is not None else None
    for farrow_new in new:
        owes = True
        first = True
        while owes:
            while pending and pending[0][0] + LOOP_LAG <= job:
                in_force = pending.pop(0)[1]
            delivered = int(farrow_new) if first else 0
            first = False
            newest += delivered
            p -= delivered
            inc = (nco_inc + in_force) / ONE
            if jobs is not None:
                given = next(jobs)
                positions = [phase / ONE for phase in given["phases"]]
                if given["reinit"] and job > 0:
                    raise ValueError("the twin does not follow restarts")
            taken = 0
            loop = None
            while (p < -1 if jobs is None else taken < len(positions)) and taken < 2:
                if jobs is not None:
                    p = positions[taken]
                base = -math.floor(p)
                mu = p - math.floor(p)
                t_line = np.roll(t_line, 1)
                t_line[0] = lagrange(*window(base), mu)
                taken += 1
                p += inc
                if t4_phase == 1:
                    t2 = np.dot(lowpass, t_line)
                    outputs.append((t2, ontime))
                    if ontime:
                        g = (mid_sample.real * (previous.real - t2.real)
                             + mid_sample.imag * (previous.imag - t2.imag)) / 4 * detector_gain
                        previous = t2
                        integrator = min(max(integrator + g / 2**ki, -limit), limit)
                        loop = g / 2**kp + integrator
                    else:
                        mid_sample = t2
                    ontime ^= 1
                t4_phase ^= 1
            owes = p < -1 if jobs is None else given["repeat_owed"]
            if loop is not None:
                pending.append((job, loop))
            job += 1
    return outputs


def mer_against(model_outputs, twin_outputs, skip):
    """Error of the model's T/2 samples against the twin's, in dB below the twin's power."""
    count = min(len(model_outputs), len(twin_outputs))
    model_values = np.array([complex(o["i"], o["q"]) for o in model_outputs[skip:count]])
    twin_values = np.array([value for value, _ in twin_outputs[skip:count]])
    error = model_values - twin_values
    return 10 * np.log10(np.mean(np.abs(twin_values) ** 2) / np.mean(np.abs(error) ** 2))


def main():
    from model import gen_case
    from model.agc import AGC_TRACK_RESET
    from model.samplepath import AGC_LOOP_RESET, TIMING_LOOP_RESET, SamplePath
    from model.sched import CMD_TRACK_ON

    parser = argparse.ArgumentParser(description="Fixed-point loss of the sample path.")
    parser.add_argument("cases", nargs="*", help="case prefixes written by gen_case.py")
    parser.add_argument("--rates", default="", help="symbol rates in Msym/s for cases made here")
    parser.add_argument("--mod", default="qam256", help="modulation of the cases made here")
    parser.add_argument("--symbols", type=int, default=3000)
    parser.add_argument("--skip", type=int, default=400, help="T/2 samples left out at the start")
    parser.add_argument("--min-mer", type=float, default=None, help="fail below this, dB")
    parser.add_argument("--agc-loop", type=lambda text: int(text, 0), default=AGC_LOOP_RESET)
    parser.add_argument("--timing-loop", type=lambda text: int(text, 0), default=TIMING_LOOP_RESET)
    parser.add_argument("--agc-track", type=lambda text: int(text, 0), default=AGC_TRACK_RESET)
    parser.add_argument("--track-at", type=int, default=None,
                        help="T/2 count at which a track on command lands")
    parser.add_argument("--handoff", action="store_true",
                        help="run the float equalizer on a noiseless channel instead")
    parser.add_argument("--schedule", default="cma:0,gated:6000,dd:8000,fine:14000",
                        help="equalizer modes and the symbols where they start")
    parser.add_argument("--steps", default="8,0,0,12", help="CMA, FFE DD, DFE DD and leakage "
                        "fields of EQ_STEP")
    parser.add_argument("--fine", type=int, default=0, help="FINE field of EQ_PHASE")
    parser.add_argument("--span", type=int, default=32, help="pulse half-length of the channel")
    parser.add_argument("--drift", type=float, default=50.0, help="ppm")
    parser.add_argument("--esn0", type=float, default=None, help="dB, noiseless without")
    parser.add_argument("--seeds", default="1", help="comma separated")
    parser.add_argument("--fixed", action="store_true", help="the bit-accurate equalizer instead")
    parser.add_argument("--start", default="rrc", choices=("rrc", "fitted", "shifted"),
                        help="FFE start taps: the RRC table, a least-squares fit, or the RRC "
                        "table moved to the carrier offset")
    parser.add_argument("--offset", type=float, default=0.0,
                        help="carrier offset in units of Rs, removed exactly after the FFE")
    parser.add_argument("--window", type=int, default=2000)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.handoff:
        handoff(args)
        return

    cases = []
    for prefix in args.cases:
        samples, _, meta = gen_case.load_case(prefix)
        cases.append((prefix, samples, meta))
    for number, text in enumerate(filter(None, args.rates.split(","))):
        rs = float(text) * 1e6
        mod = gen_case.mod_code(args.mod)
        signal, _, _ = gen_case.synthesize(rs, mod, args.symbols, offset=50e3, drift_ppm=60,
                                           esn0=38, seed=number + 1)
        samples, _ = gen_case.quantize(signal)
        plan, inc = gen_case.rate_words(rs)
        cases.append((f"case {number}", samples, {"rs": rs, "mod": mod, "rate_plan": plan,
                                                  "nco_inc": inc}))

    worst = math.inf
    for name, samples, meta in cases:
        model = SamplePath(meta["rate_plan"], meta["nco_inc"], meta["mod"], args.agc_loop,
                           args.timing_loop, agc_track=args.agc_track)
        if args.track_at is not None:
            model.sched.request(CMD_TRACK_ON, args.track_at)
        model.trace = []
        model_out = model.run(samples)
        settings = (samples, meta["rate_plan"], meta["nco_inc"], meta["mod"], model.agc_loop,
                    model.kp & 0x1F, model.ki & 0x1F, model.runaway)
        closed = mer_against(model_out, sample_path(*settings), args.skip)
        schedule = [job for job, _, _, _ in model.trace]
        datapath = mer_against(model_out, sample_path(*settings, schedule=schedule,
                                                      agc_track=args.agc_track), args.skip)
        if args.track_at is not None:
            tracked = sum(job["track"] for job in schedule)
            if tracked < len(schedule) // 2:
                print(f"{name}: only {tracked} of {len(schedule)} jobs carry the tracking bit")
                worst = -math.inf
        worst = min(worst, datapath)
        print(f"{name}: {meta['rs'] / 1e6:.3f} Msym/s, {len(model_out)} T/2 samples, "
              f"model against twin {datapath:.1f} dB at the model's phases, "
              f"{closed:.1f} dB with the twin's own timing loop")
    if args.min_mer is not None:
        if worst >= args.min_mer:
            print(f"PASS: worst {worst:.1f} dB")
        else:
            print(f"FAIL: {worst:.1f} dB is below {args.min_mer} dB")
        sys.exit(0 if worst >= args.min_mer else 1)


def handoff(args):
    from multiprocessing import Pool
    from model import gen_case

    steps = tuple(int(text) for text in args.steps.split(","))
    rate = float(args.rates or "5")
    jobs = [(gen_case.mod_code(args.mod), rate, args.drift, args.symbols, int(seed), args.span,
             args.schedule, steps, args.fine, args.fixed, args.window, args.esn0, args.start,
             args.offset)
            for seed in args.seeds.split(",")]
    worst = math.inf
    with Pool(min(args.jobs, len(jobs))) as pool:
        for job, (windows, wrong) in zip(jobs, pool.imap(handoff_run, jobs)):
            late = windows[-1]
            worst = min(worst, late)
            print(f"{args.mod} seed {job[4]} {'fixed' if args.fixed else 'float'} "
                  f"{args.schedule} steps {args.steps} fine {args.fine}: MER per "
                  f"{args.window}: " + " ".join(f"{value:.2f}" for value in windows)
                  + "; wrong " + " ".join(str(count) for count in wrong), flush=True)
    if args.min_mer is not None:
        print(f"{'PASS' if worst >= args.min_mer else 'FAIL'}: worst last window {worst:.2f} dB")
        sys.exit(0 if worst >= args.min_mer else 1)


# FLOAT EQUALIZER

# Stream sample n of each rate plan sits at input sample a * n + b
STREAM_TIME = {0: (0.5, -4.5), 1: (1.0, -9.0), 2: (2.0, -26.0)}
EQ_MODES = {"freeze": 0, "cma": 1, "dd": 2, "gated": 3, "fine": 4}


def exact_half_stream(signal, rate_plan, rate, count, span):
    """T/2 stream of the design's filters and cubic Farrow at the exact symbol clock."""
    stream, _ = farrow_stream(signal, rate_plan)
    a, b = STREAM_TIME[rate_plan]
    quarter = np.arange(4 * count) / 4.0
    index = ((quarter - span) * 14e6 / rate - b) / a
    base = np.floor(index).astype(int)
    pick = [stream[np.clip(base + k, 0, len(stream) - 1)] for k in (-1, 0, 1, 2)]
    quarter_values = lagrange(*pick, index - base)
    lowpass = halfband_taps()
    filtered = np.convolve(quarter_values, lowpass)[:len(quarter_values)]
    return filtered[(len(lowpass) - 1) // 2::2]


def parse_schedule(text):
    """Mode phases as (mode, first symbol), from text such as cma:0,gated:6000,dd:8000."""
    phases = []
    for item in text.split(","):
        name, first = item.split(":")
        phases.append((EQ_MODES[name], int(first)))
    return phases


def mode_at(phases, n):
    mode = phases[0][0]
    for phase_mode, first in phases:
        if n >= first:
            mode = phase_mode
    return mode


class FloatEqualizer:
    """The FFE and DFE of the datapath specification without rounding or saturation.

    Taps are in units of 1.0, samples, errors and y on the common grid, decisions in levels.
    """

    def __init__(self, mod, start, cma_shift, ffe_shift, dfe_shift, leak_shift, fine_shift,
                 anchor_shift=14):
        from model.eq import cma_constants
        from model.constellation import outer_level
        self.modulus, self.cma_scale = cma_constants(mod)
        self.outer = outer_level(mod)
        self.ffe = np.array([complex(*tap) for tap in start]) / 2**22
        self.dfe = np.zeros(16, dtype=complex)
        self.line = np.zeros(16, dtype=complex)
        self.decisions = np.zeros(16, dtype=complex)
        self.newest = 0j
        self.s = self.e_d = 0j
        self.mu_s = self.mu_d = 0.0
        self.shifts = (cma_shift, ffe_shift, dfe_shift, fine_shift)
        self.leak = 2.0 ** -leak_shift if leak_shift is not None else 0.0
        self.turn = 2.0 ** -anchor_shift if anchor_shift is not None else 0.0

    def step(self, mid, ontime, mode, carrier=1.0):
        """One job, with z = carrier * y. Returns q and the decision."""
        cma_shift, ffe_shift, dfe_shift, fine_shift = self.shifts
        if mode != EQ_MODES["freeze"]:
            # The turn moves taps 7 to 9, from their values before the update
            reference = self.ffe[8]
            turn = np.zeros(16, dtype=complex)
            if reference.real and reference.imag and abs(reference.real) != abs(reference.imag):
                sigma = 1 if (reference.real > 0) == (reference.imag > 0) else -1
                tau = 1 if abs(reference.real) > abs(reference.imag) else -1
                turn[7:10] = -sigma * tau * 1j * self.turn * self.ffe[7:10]
            self.ffe = (self.ffe * (1 - self.leak)
                        - np.conj(self.line) * self.s * self.mu_s) + turn
        if mode in (EQ_MODES["cma"], EQ_MODES["gated"]):
            self.dfe[:] = 0
        elif mode in (EQ_MODES["dd"], EQ_MODES["fine"]):
            self.dfe = (self.dfe * (1 - self.leak)
                        + 16 * np.conj(self.decisions) * self.e_d * self.mu_d)

        line = np.concatenate([[ontime, mid], self.line[:15]])
        self.line = line[:16]
        self.decisions = np.concatenate([[self.newest], self.decisions[:15]])
        y = np.dot(self.ffe, line[:16])
        q = carrier * y - 512 * np.dot(self.dfe, self.decisions)
        a = complex(min(max(2 * math.floor(q.real / 1024) + 1, -self.outer), self.outer),
                    min(max(2 * math.floor(q.imag / 1024) + 1, -self.outer), self.outer))
        e = q - 512 * a
        e_ffe = e * np.conj(carrier)
        e_cma = y * (abs(y) ** 2 - self.modulus) / 2.0 ** (self.cma_scale + 15)

        fine = fine_shift if mode == EQ_MODES["fine"] else 0
        self.e_d, self.mu_d = 0j, 0.0
        if mode == EQ_MODES["cma"]:
            self.s, self.mu_s = e_cma, 2.0 ** -(26 + cma_shift)
        elif mode == EQ_MODES["gated"]:
            self.s = complex(e_ffe.real if (e_ffe.real < 0) == (e_cma.real < 0) else 0.0,
                             e_ffe.imag if (e_ffe.imag < 0) == (e_cma.imag < 0) else 0.0)
            self.mu_s = 2.0 ** -(26 + ffe_shift)
        elif mode in (EQ_MODES["dd"], EQ_MODES["fine"]):
            self.s, self.mu_s = e_ffe, 2.0 ** -(26 + min(ffe_shift + fine, 15))
            self.e_d, self.mu_d = e, 2.0 ** -(22 + min(dfe_shift + fine, 15))
        else:
            self.s, self.mu_s = 0j, 0.0
        self.newest = a
        return q, a


def fitted_start_taps(mod, rate_ms, drift, span, symbols=6000, seed=99):
    """16 FFE taps fitted by least squares to the sent symbols of a noiseless stream.

    The reference tap weights the on-time interpolant four symbols back, as in the design.
    """
    from model import gen_case
    from model.constellation import points

    rs = rate_ms * 1e6
    rate = rs * (1 + drift * 1e-6)
    plan, _ = gen_case.rate_words(rs)
    kept_span = gen_case.SPAN
    gen_case.SPAN = span
    try:
        signal, sent_points, _ = gen_case.synthesize(rs, mod, symbols + 2 * span + 40,
                                                     drift_ppm=drift, seed=seed)
    finally:
        gen_case.SPAN = kept_span
    energy = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1))
    signal = signal / (2 ** (gen_case.ADC_W - 1) * 10 ** (-12.0 / 20))
    half = exact_half_stream(signal, plan if plan != 3 else 1, rate, symbols, span)
    half *= 512 * math.sqrt(energy)
    ontime = half[0::2]
    mid = np.concatenate([[0], half[1::2]])[:len(ontime)]
    sent = (sent_points[:, 0] + 1j * sent_points[:, 1]) * 512.0
    rows = [[value for k in range(8) for value in (ontime[n - k], mid[n - k])]
            for n in range(200, symbols - 40)]
    weights = np.linalg.lstsq(np.array(rows), sent[196:symbols - 44], rcond=None)[0]
    return [(int(round(w.real * 2**22)), int(round(w.imag * 2**22))) for w in weights]


def handoff_run(job):
    """MER and wrong decisions per window of the float (or the bit-accurate) equalizer.

    The channel is an RRC stream through the design's filters at the exact symbol clock,
    noiseless unless esn0 is given. The steps are EQ_STEP fields and fine the FINE field.
    """
    from model import gen_case
    from model.constellation import points
    from model.eq import CMA_STEP_ADD, LEAK_ADD, START_TAPS, Equalizer, dd_steps, fine_shift
    from model.slicer import slice_point

    (mod, rate_ms, drift, count, seed, span, schedule, steps, fine, fixed, window, esn0,
     start, offset) = job
    phases = parse_schedule(schedule)
    rs = rate_ms * 1e6
    rate = rs * (1 + drift * 1e-6)
    plan, _ = gen_case.rate_words(rs)
    kept_span = gen_case.SPAN
    gen_case.SPAN = span
    try:
        signal, sent_points, _ = gen_case.synthesize(rs, mod, count + 2 * span + 40,
                                                     offset=offset * rs, drift_ppm=drift,
                                                     esn0=esn0, seed=seed)
    finally:
        gen_case.SPAN = kept_span
    energy = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1))
    signal = signal / (2 ** (gen_case.ADC_W - 1) * 10 ** (-12.0 / 20))
    half = exact_half_stream(signal, plan if plan != 3 else 1, rate, count, span)
    half *= 512 * math.sqrt(energy)
    ontime = half[0::2]
    mid = np.concatenate([[0], half[1::2]])[:len(ontime)]
    sent = sent_points[:, 0] + 1j * sent_points[:, 1]

    cma_shift, ffe_shift, dfe_shift, leak_shift = steps
    step_word = (0x7000 << 16) | (leak_shift << 12) | (dfe_shift << 8) | (ffe_shift << 4) \
        | cma_shift
    if start == "fitted":
        taps = fitted_start_taps(mod, rate_ms, drift, span)
    elif start == "shifted":
        # The RRC taps moved to the carrier offset, which the FFE sees ahead of the rotator
        taps = [(round(w_r * math.cos(math.pi * offset * (k - 8))),
                 round(w_r * math.sin(math.pi * offset * (k - 8))))
                for k, (w_r, _) in enumerate(START_TAPS)]
    else:
        taps = START_TAPS
    if fixed:
        eq = Equalizer(0)
        eq.ffe = list(taps)
    else:
        leak = 6 + leak_shift + LEAK_ADD[mod] if leak_shift else None
        eq = FloatEqualizer(mod, taps, cma_shift + CMA_STEP_ADD[mod],
                            *dd_steps(step_word, mod), leak, fine_shift(fine, mod))
    decisions, errors = [], []
    for n in range(len(ontime) - 4):
        mode = mode_at(phases, n)
        if fixed:
            x_mid = (int(round(mid[n].real)), int(round(mid[n].imag)))
            x_on = (int(round(ontime[n].real)), int(round(ontime[n].imag)))
            y, _ = eq.filter(x_mid, x_on, mode, step_word, mod=mod, eq_fine=fine)
            q = eq.slicer_input(y)
            a, err = slice_point(q[0], q[1], mod)
            eq.finish(a, err, err, mod, 0)
            q, a = complex(*q), complex(*a)
        else:
            phase = 2 * math.pi * offset * rs * (n - 4 - span) / rate
            q, a = eq.step(mid[n], ontime[n], mode, complex(math.cos(phase), -math.sin(phase)))
        decisions.append(a)
        errors.append(abs(q - 512 * a) ** 2)

    # Decision errors against the sent symbols at the best lag
    decisions = np.array(decisions)
    tail = slice(max(len(decisions) - 2000, len(decisions) // 2), len(decisions))
    lag = max(range(0, 16), key=lambda shift: np.sum(
        decisions[tail] == sent[tail.start - shift:tail.stop - shift]))
    power = energy * 512**2
    windows = [10 * math.log10(power / np.mean(errors[k:k + window]))
               for k in range(0, len(errors) - window + 1, window)]
    wrong = [int(np.sum(decisions[k:k + window] != sent[k - lag:k + window - lag]))
             for k in range(lag, len(errors) - window + 1, window)]
    return windows, wrong


if __name__ == "__main__":
    main()
