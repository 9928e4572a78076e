#!/usr/bin/env python3
import argparse
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "toprec"))

from channel_replay import find_skip, fit_alignment, read_log  # noqa: E402
from echo_start_study import LEVEL_DBFS, channel_words, parse_case  # noqa: E402
from model import channel as channel_module  # noqa: E402
from model import gen_case  # noqa: E402
from model.channel import Channel, hold_back  # noqa: E402
from model.eq import EQ_CMA, EQ_DD, EQ_FINE, EQ_GATED, ONE, TAPS  # noqa: E402
from model.agc import target  # noqa: E402
from model.fixed import rnd, sat  # noqa: E402
from model.recovery import STATE_NAMES  # noqa: E402
from model.samplepath import timing_fields  # noqa: E402
from model.slicer import slice_point  # noqa: E402

TRACK = STATE_NAMES.index("TRACK")
MODE_NAMES = {EQ_CMA: "CMA", EQ_GATED: "GATED", EQ_DD: "DD", EQ_FINE: "FINE"}
LEVEL = 512  # grid units per level
DFE_TAPS = 16
PHASE_WINDOW = 64  # records per phase estimate of the jitter split
BLOCK = 2000  # records per line of the MER trace
CASE_SYMBOLS = 40000  # length of a --case stream unless --symbols gives it


class StudyChannel(Channel):
    """Keeps each job's FFE input pair, rotator phase, mode and state."""

    def __init__(self, *args, truth=None, **kwargs):
        super().__init__(*args, **kwargs)
        self.log = []
        self.truth = truth  # aligned sent levels by record, for decisions from the truth
        self.post_leak = None  # (shift, first tap) of the trial leakage of the late FFE taps in DD
        self.ideal_agc = 0  # estimates held ideal in TRACK, 1 DC and I/Q, 2 DC, 3 I/Q
        self.image_shift = None  # kw of the trial image term y + w conj(y), in floating point
        self.image = 0j

    def trial_image(self):
        """Adds w conj(y) to the FFE output, w adapting in DD and FINE from e_ffe.

        This is the image term of the AGC datapath specification (Tracking error).
        """
        equalizer = self.equalizer
        filter_job, finish = equalizer.filter, equalizer.finish
        power = target(self.settings["mod"])[0]

        def image_filter(*args, **kwargs):
            y, centre = filter_job(*args, **kwargs)
            raw = complex(*y)
            self.raw_y = raw
            out = raw + self.image * raw.conjugate()
            equalizer.y = (sat(round(out.real), 16), sat(round(out.imag), 16))
            return equalizer.y, centre

        def image_finish(decision, err, err_ffe, mod, eq_diverge):
            if equalizer.mode in (EQ_DD, EQ_FINE):
                self.image -= 2.0 ** -self.image_shift * complex(*err_ffe) * self.raw_y / power
            return finish(decision, err, err_ffe, mod, eq_diverge)

        equalizer.filter, equalizer.finish = image_filter, image_finish

    def trial_input_image(self):
        """Corrects each new interpolant as x + v conj(x) ahead of the FFE, v adapting in DD and FINE.

        The gradient takes the FFE as a real filter turned by the phase of tap
        8, rounded to its nearest quarter turn, so that it needs y alone.
        """
        equalizer = self.equalizer
        filter_job, finish = equalizer.filter, equalizer.finish
        power = target(self.settings["mod"])[0]

        def corrected(sample):
            x = complex(*sample)
            x += self.image * x.conjugate()
            return sat(round(x.real), 16), sat(round(x.imag), 16)

        def image_filter(mid, ontime, *args, **kwargs):
            return filter_job(corrected(mid), corrected(ontime), *args, **kwargs)

        def image_finish(decision, err, err_ffe, mod, eq_diverge):
            if equalizer.mode in (EQ_DD, EQ_FINE):
                w_r, w_i = equalizer.ffe[8]
                turn = 1 if abs(w_r) >= abs(w_i) else -1
                self.image -= (turn * 2.0 ** -self.image_shift * complex(*err_ffe)
                               * complex(*equalizer.y) / power)
            return finish(decision, err, err_ffe, mod, eq_diverge)

        equalizer.filter, equalizer.finish = image_filter, image_finish

    def job(self, mid, ontime):
        agc = self.samplepath.agc
        if self.ideal_agc and self.recovery.state == TRACK:
            if self.ideal_agc in (1, 2):
                agc.dc_i = agc.dc_q = 0
            if self.ideal_agc in (1, 3):
                agc.iq_phase = 0
                agc.iq_gain = 1 << 27
        if self.post_leak is not None and self.equalizer.mode == EQ_DD:
            shift, first = self.post_leak
            self.equalizer.ffe[first:] = [(w_r - rnd(w_r, shift), w_i - rnd(w_i, shift))
                                          for w_r, w_i in self.equalizer.ffe[first:]]
        if self.truth is not None:
            index = len(self.records)
            truth = self.truth

            def known(q_i, q_q, mod):
                decision, err = slice_point(q_i, q_q, mod)
                if index < len(truth) and self.recovery.state == TRACK and truth[index] is not None:
                    level = truth[index]
                    decision = (int(level.real), int(level.imag))
                    err = (q_i - LEVEL * decision[0], q_q - LEVEL * decision[1])
                return decision, err

            channel_module.slice_point = known
        super().job(mid, ontime)
        channel_module.slice_point = slice_point
        self.log.append({"state": self.trace[-1][1], "mode": self.equalizer.mode,
                         "rotator": complex(self.carrier.cosine, self.carrier.sine) / 2**14,
                         "line": [complex(*x) for x in self.equalizer.line],
                         "agc": (agc.dc_i, agc.dc_q, agc.iq_phase, agc.iq_gain - (1 << 27)),
                         "taps": [complex(*w) for w in self.equalizer.ffe + self.equalizer.dfe]
                         + [complex(*self.equalizer.bias) / 2**8]})


def retune(samplepath, key, value):
    """The sample path takes these registers when it is made, so a change later is copied in."""
    if key == "timing_loop":
        samplepath.kp, samplepath.ki, samplepath.runaway = timing_fields(value)
    elif key in ("agc_loop", "agc_track", "level_step"):
        setattr(samplepath, key, value)


def aligned_reference(model, sent):
    decisions = np.array([complex(r["dec_i"], r["dec_q"]) for r in model])
    valid = [n for n, r in enumerate(model) if r["valid"]]
    delay, quarters = fit_alignment(decisions, sent, valid)
    padded = np.concatenate([sent, np.zeros(len(model) + 64, dtype=complex)])
    ref = padded[max(delay, 0):max(delay, 0) + len(model)] * 1j ** quarters
    if delay < 0:
        ref = np.concatenate([np.zeros(-delay, dtype=complex), ref[:delay]])
    usable = len(sent) - max(delay, 0)
    return ref, decisions, valid, usable, delay, quarters


def mer(q, ref):
    return 10 * np.log10(np.mean(abs(ref) ** 2) / np.mean(abs(q - ref) ** 2))


def ls_mer(columns, target, train, test):
    """MER of the least-squares fit of target on the columns, fitted on train and judged on test."""
    coef = np.linalg.lstsq(columns[train], target[train], rcond=None)[0]
    error = target[test] - columns[test] @ coef
    return 10 * np.log10(np.mean(abs(target[test]) ** 2) / np.mean(abs(error) ** 2))


def smooth_phase(rotator, span):
    """A quadratic fitted to the rotator's phase over span, and the loop's jitter about it."""
    phase = np.unwrap(np.angle(rotator[span]))
    n = np.arange(len(phase))
    fit = np.polyval(np.polyfit(n, phase, 2), n)
    return np.exp(1j * fit), phase - fit


def bounds(log, ref, span):
    """Least-squares MER of the FFE, DFE and bias on the span, with the loop's and a smooth phase."""
    lines = np.array([entry["line"] for entry in log])[span]  # FFE delay line after the shift
    rotator = np.array([entry["rotator"] for entry in log])
    smooth, jitter = smooth_phase(rotator, span)
    target = ref[span]
    past = np.stack([ref[np.asarray(span) - 1 - k] for k in range(DFE_TAPS)], axis=1)
    half = len(span) // 2
    train, test = np.arange(half), np.arange(half, len(span))
    results = {}
    for name, turn in (("loop phase", np.conj(rotator[span])), ("smooth phase", np.conj(smooth))):
        ffe = lines * turn[:, None]
        bias = turn[:, None]
        results[f"FFE, {name}"] = ls_mer(np.hstack([ffe, bias]), target, train, test)
        results[f"FFE+DFE, {name}"] = ls_mer(np.hstack([ffe, bias, past]), target, train, test)
        image = np.conj(lines) * turn[:, None]
        results[f"FFE+DFE+image, {name}"] = ls_mer(np.hstack([ffe, bias, past, image]), target,
                                                   train, test)
    results["loop phase jitter about a smooth fit, deg rms"] = np.degrees(np.std(jitter))
    modes(log, lines, np.conj(rotator[span]), past, target, span)
    return results


def modes(log, lines, turn, past, target, span):
    """Excess error of the design's taps over the least-squares taps, by eigenmode of the regressors."""
    columns = np.hstack([lines * turn[:, None], turn[:, None], -past * LEVEL])
    power = np.mean(abs(target) ** 2)
    optimum = np.linalg.lstsq(columns, target * LEVEL, rcond=None)[0]
    correlation = columns.conj().T @ columns / len(span)
    values, vectors = np.linalg.eigh(correlation)
    for at in (span[0], span[len(span) // 2], span[-1]):
        stored = np.array(log[at]["taps"])
        taps = np.concatenate([stored[:TAPS] / ONE, stored[-1:], stored[TAPS:TAPS + DFE_TAPS] / ONE])
        error = vectors.conj().T @ (taps - optimum)
        excess = values * abs(error) ** 2 / LEVEL**2 / power
        order = np.argsort(values)
        parts = ", ".join(f"{10 * np.log10(values[k] / values.max()):.0f} dB: "
                          f"{10 * np.log10(excess[k] + 1e-30):.1f}" for k in order[:6])
        print(f"  taps at record {at}: excess {10 * np.log10(excess.sum()):.2f} dB of the signal, "
              f"six slowest modes (eigenvalue against the largest: excess) {parts}, "
              f"modes above -20 dB {10 * np.log10(excess[values > values.max() / 100].sum()):.2f} dB")


def split(q, ref, span):
    """Parts of the error on the span: a slow phase, DC, image, ISI and the rest."""
    q, ref = q[span], ref[span]
    power = np.mean(abs(ref) ** 2)
    parts = {}
    error = q - ref
    parts["total"] = np.mean(abs(error) ** 2)
    count = len(q) // PHASE_WINDOW * PHASE_WINDOW
    blocks = (q[:count] * np.conj(ref[:count])).reshape(-1, PHASE_WINDOW).sum(axis=1)
    phase = np.repeat(np.angle(blocks), PHASE_WINDOW)
    phase -= np.mean(phase)
    slow = ref[:count] * (np.exp(1j * phase) - 1)
    parts["slow phase (64-record means)"] = np.mean(abs(slow) ** 2)
    rest = error[:count] - slow
    columns = np.stack([np.ones(count), np.conj(ref[:count])]
                       + [np.roll(ref, lag)[:count] for lag in range(-8, 9) if lag], axis=1)
    coef = np.linalg.lstsq(columns, rest, rcond=None)[0]
    parts["DC"] = abs(coef[0]) ** 2
    parts["image"] = abs(coef[1]) ** 2 * power
    parts["ISI (lags -8 to 8)"] = np.sum(abs(coef[2:]) ** 2) * power
    parts["rest"] = np.mean(abs(rest - columns @ coef) ** 2)
    return {name: 10 * np.log10(value / power) for name, value in parts.items()}


def structure_bound(echo, esn0, ffe_taps=TAPS, reference=8, dfe_taps=DFE_TAPS):
    """MMSE of the T/2 FFE and the DFE on the RRC pulse of roll-off 0.15 with the echo in white noise.

    Tap k takes the sample (reference - k) / 2 symbols from the symbol
    decided, and the DFE cancels the dfe_taps symbols before it. Returns the
    unbiased SNR in dB.
    """
    symbols = np.arange(-80, 81)
    pulse = np.zeros((ffe_taps, len(symbols)), dtype=complex)
    for k in range(ffe_taps):
        t = (reference - k) / 2 - symbols
        pulse[k] = gen_case.rrc(t, 0.15)
        if echo is not None:
            pulse[k] += echo[0] * gen_case.rrc(t - echo[1], 0.15)
    kept = [n for n, m in enumerate(symbols) if not -dfe_taps <= m <= -1]
    cursor = pulse[:, list(symbols).index(0)]
    noise = 2 / 10 ** (esn0 / 10)
    correlation = pulse[:, kept] @ pulse[:, kept].conj().T + noise * np.eye(ffe_taps)
    mmse = 1 - np.real(cursor.conj() @ np.linalg.solve(correlation, cursor))
    return 10 * np.log10((1 - mmse) / mmse)


def synthesized(args):
    """Samples, sent symbols and channel words of a --case stream made here."""
    name, mod, offset, echo = parse_case(args.case)
    rate = args.rate * 1e6
    rng = np.random.default_rng(args.seed + 7919)
    count = (args.symbols or CASE_SYMBOLS) + 2 * gen_case.SPAN + 4
    signal, symbols, _ = gen_case.synthesize(rate, mod, count,
                                             offset=offset, phase=rng.uniform(0, 2 * np.pi),
                                             delay=rng.uniform(0, 1), esn0=args.esn0,
                                             seed=args.seed, echo=echo, level_dbfs=LEVEL_DBFS)
    samples, _ = gen_case.quantize(signal)
    sent = symbols[:, 0] + 1j * symbols[:, 1]
    return samples, sent, channel_words(mod, rate)


def run(args, globals_, truth_ref=None):
    if args.case:
        samples, sent, words = synthesized(args)
        channel = StudyChannel(0, words, globals_, truth=truth_ref)
        channel.run(samples)
        return channel, hold_back(channel.records, removed=False), sent, 0, None
    samples, sent, design, words, _ = read_log(args.prefix, args.ch)
    skip = args.skip
    if skip is None:
        skip = find_skip(samples, design, words, args.ch, 400)
        if skip is None:
            sys.exit("FAIL: no first sample matches the design's records")
    channel = StudyChannel(args.ch, words, globals_, truth=truth_ref)
    if args.symbols:
        samples = samples[:skip + args.symbols * len(samples) // len(sent)]
    channel.run(samples[skip:])
    model = hold_back(channel.records, removed=False)
    same = None
    if not globals_ and truth_ref is None:
        same = all(all(int(m[f]) == int(d[f]) for f in ("eq_i", "eq_q", "dec_i", "dec_q", "valid"))
                   for m, d in zip(model, design))
    return channel, model, sent, skip, same


def report(label, channel, model, sent, args, detail):
    q = np.array([complex(r["eq_i"], r["eq_q"]) for r in model]) / LEVEL
    ref, decisions, valid, usable, delay, quarters = aligned_reference(model, sent)
    log = channel.log
    states = np.array([entry["state"] for entry in log])
    end = min(len(model), usable)
    track = [n for n in range(end) if states[n] == TRACK]
    if not track or not valid:
        print(f"{label}: no TRACK or no valid record")
        return None
    entry = track[0]
    for n in range(len(track) - 1, 0, -1):
        if track[n] - track[n - 1] > 1:
            entry = track[n]
            break
    span = [n for n in range(entry, end) if states[n] == TRACK]
    checked = [n for n in valid if n < end]
    wrong = [n for n in checked if decisions[n] != ref[n]]
    print(f"{label}: TRACK from record {entry}, first valid {checked[0]}, {len(checked)} valid, "
          f"{len(wrong)} wrong {wrong[:12]}, "
          f"MER over the valid records {mer(q[checked], ref[checked]):.2f} dB, "
          f"over TRACK {mer(q[span], ref[span]):.2f} dB")
    phases = {}
    for n in span:
        phases.setdefault(log[n]["mode"], []).append(n)
    print("  by phase: " + ", ".join(f"{MODE_NAMES.get(m, m)} {len(ns)} records {mer(q[ns], ref[ns]):.2f} dB"
                                       for m, ns in sorted(phases.items(), key=lambda kv: kv[1][0])))
    print("  blocks: " + " ".join(f"{n}:{mer(q[n:n + BLOCK], ref[n:n + BLOCK]):.2f}"
                                  for n in range(entry, end - BLOCK + 1, BLOCK)))
    if detail:
        late = [n for n in span if n >= span[0] + args.settle]
        for name, value in split(q, ref, late).items():
            print(f"  error part {name}: {value:.2f} dB")
        estimates = np.array([log[n]["agc"] for n in late], dtype=float)
        names = ("DC I", "DC Q", "I/Q phase", "I/Q gain - 1")
        print("  AGC estimates over the split (mean, rms about it, in their LSBs): " + ", ".join(
            f"{name} {np.mean(column):.0f} {np.std(column):.0f}" for name, column in zip(names, estimates.T)))
        for name, value in bounds(log, ref, late).items():
            print(f"  bound {name}: {value:.2f}")
    return {"ref": ref, "span": span, "valid": checked, "wrong": wrong}


def main():
    parser = argparse.ArgumentParser(
        description="Tracking MER of one logged channel through the channel model, its least-squares "
        "bounds and the parts of its error.")
    parser.add_argument("prefix", nargs="?", help="testbench log prefix (+log=PREFIX)")
    parser.add_argument("--ch", type=int, default=0)
    parser.add_argument("--case", help="a stream made here in place of the log, "
                        "modulation:offset kHz:echo gain:delay symbols:degrees")
    parser.add_argument("--esn0", type=float, default=None, help="dB of the --case stream, none for no noise")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--structure", help="comma separated cases whose least-squares bound on the "
                        "ideal channel is printed, and nothing else")
    parser.add_argument("--rate", type=float, default=7.0, help="Msym/s")
    parser.add_argument("--skip", type=int, help="samples sent before the add")
    parser.add_argument("--symbols", type=int, default=0, help="stop after about this many symbols")
    parser.add_argument("--settle", type=int, default=10000,
                        help="TRACK records left out of the error split and the bounds")
    parser.add_argument("--global", dest="globals_", action="append", default=[],
                        help="one run per option with register=value in place of the reset value, "
                        "ideal_agc=1, 2 or 3 for the AGC's DC and I/Q, DC or I/Q estimates held ideal in "
                        "TRACK, image=K or input_image=K for a trial image term on the FFE output or input "
                        "with step 2^-K, "
                        "or post_leak=SHIFT:TAP for a trial leakage of FFE taps TAP to 15 in DD; "
                        "several joined by commas")
    parser.add_argument("--from", dest="start", type=int, default=0,
                        help="apply each --global from this record on, the records before it shared")
    parser.add_argument("--truth", action="store_true",
                        help="also run with the sent symbols in place of the decisions "
                        "from the first valid record on")
    args = parser.parse_args()

    if args.structure:
        for text in args.structure.split(","):
            name, _, _, echo = parse_case(text)
            print(f"{name}: 16-tap T/2 FFE and 16-tap DFE on the ideal channel at {args.esn0 or 40} dB, "
                  f"{structure_bound(echo, args.esn0 or 40):.2f} dB, FFE alone "
                  f"{structure_bound(echo, args.esn0 or 40, dfe_taps=0):.2f} dB")
        return
    channel, model, sent, skip, same = run(args, {})
    args.skip = skip
    if args.case:
        print(f"{args.case} seed {args.seed} at {args.esn0} dB")
    else:
        print(f"channel {args.ch}: first sample {skip}, records equal to the design's: {same}")
    found = report("reset values", channel, model, sent, args, True)
    if args.globals_:
        if args.case:
            samples, sent, words = synthesized(args)
            ch = 0
        else:
            samples, sent, _, words, _ = read_log(args.prefix, args.ch)
            samples, ch = samples[skip:], args.ch
        shared = StudyChannel(ch, words)
        rows = iter(samples)
        while len(shared.records) < args.start:
            shared.push(*next(rows))
        rest = list(rows)
        for text in args.globals_:
            channel = copy.deepcopy(shared)
            for part in text.split(","):
                key, value = part.split("=")
                if key == "ideal_agc":
                    channel.ideal_agc = int(value)
                elif key == "image":
                    channel.image_shift = int(value)
                    channel.trial_image()
                elif key == "input_image":
                    channel.image_shift = int(value)
                    channel.trial_input_image()
                elif key == "post_leak":
                    channel.post_leak = tuple(int(field) for field in value.split(":"))
                else:
                    channel.globals[key] = int(value, 0)
                    retune(channel.samplepath, key, int(value, 0))
            channel.run(rest)
            report(f"{text} from record {args.start}", channel,
                   hold_back(channel.records, removed=False), sent, args, False)
    if args.truth and found is not None:
        ref = found["ref"]
        # The rotation is known from the first valid record on
        truth = [ref[n] if n >= found["valid"][0] and ref[n] != 0 else None for n in range(len(ref))]
        channel, model, sent, _, _ = run(args, {}, truth_ref=truth)
        report("sent symbols as decisions from the first valid record", channel, model, sent, args, False)


if __name__ == "__main__":
    main()
