#!/usr/bin/env python3
"""Attempts of 1024-QAM channels behind an echo from the first sample, in the channel model."""
import argparse
import functools
import math
import os
import sys
from multiprocessing import Pool

# One BLAS thread a process, since the runs go in parallel
for name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(name, "1")

import numpy as np  # noqa: E402

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)

from eq.echo_start_study import (LEVEL_DBFS, PHASES, channel_words, parse_case,  # noqa: E402
                                 register_overrides)
import model.eq  # noqa: E402
import model.carrier_loop  # noqa: E402
from model.carrier_loop import GEAR_NARROW  # noqa: E402
import model.monitor  # noqa: E402
import model.recovery  # noqa: E402
from model import gen_case  # noqa: E402
from model.channel import Channel, hold_back  # noqa: E402
from model.monitor import LOCK_THRESHOLD, LOCK_WINDOW, Monitor, lock_term  # noqa: E402
from model.recovery import (DD_FINE, DD_FULL, DD_GATED, LOAD_COARSE, LOAD_KEEP,  # noqa: E402
                            LOAD_RESOLVED, ST_ACQ, ST_NARROW, ST_SETTLE, ST_TRACK, STATE_NAMES,
                            Recovery)

# The modulation's constants, worked out once instead of on every job
model.eq.cma_constants = functools.lru_cache(maxsize=None)(model.eq.cma_constants)
model.monitor.mer_reference = functools.lru_cache(maxsize=None)(model.monitor.mer_reference)

NAMES = ("QPSK", "16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM", "512-QAM", "1024-QAM")
PHASE_NAMES = {DD_GATED: "gated", DD_FULL: "full DD", DD_FINE: "fine"}
FAILING = ("c1", "c2", "c12", "c13", "c14", "c15")  # c3 is c2 in the model
CASES = [text.replace("qpsk", "qam1024").replace("qam64", "qam1024") for text in PHASES]
RS = 7.0e6
FIT = 2048  # jobs of a least-squares fit
WINDOW = 256  # jobs of a fit of the FFE output or slicer input
LAGS = range(-40, 40)
PROGRESS = 2048  # jobs between reports of the FFE output's MER
SPELL = (256, 512, 768, 1024, 1536, 2048, 3072, 4096, 6144)  # TRACK jobs of the TRACK reports
AFTER_LOCK = 4000  # jobs run on after the first LOCK
TAPS = 16


# TRIALS

class GatedLossRecovery(Recovery):
    """TRACK before qualification ends on a lock window that fails, not on MER_LOSS.

    The MER loss test then acts only once the monitor has qualified its own
    lock, as its LOSS_OF_LOCK event does.
    """

    def __init__(self, monitor):
        self.monitor = monitor
        super().__init__()

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        if self.state == ST_TRACK and not self.monitor.lock_before:
            inputs = dict(inputs, mer_loss=False)
        return super().decide(pair, inputs, cfg, eq_phase, mod)


class TrackKeepRecovery(Recovery):
    """An attempt that fails in TRACK before qualification after a gated start keeps its frequency.

    The next window is centred on LOOP_FREQ of the failing job and the search
    keeps its place, as after an alias at qualification. A pinned integrator
    moves the search as now.
    """

    gated_start = False
    saved = None
    acted = 0

    def failed(self, pair, cfg, events, alias=False, direct=False):
        if self.state == ST_TRACK and not self.qualified and self.gated_start and not alias \
                and "ALIAS" not in events:
            self.acted += 1
            self.saved = self.loop_freq
            return super().failed(pair, cfg, events, alias=LOAD_RESOLVED)
        return super().failed(pair, cfg, events, alias, direct)

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        before = self.state
        self.loop_freq = inputs["loop_freq"]
        pending = self.pending
        out = super().decide(pair, inputs, cfg, eq_phase, mod)
        if self.state == ST_TRACK and before == ST_NARROW:
            self.gated_start = self.eq_phase == DD_GATED
        if self.state == ST_ACQ and before != ST_ACQ and self.load and pending == LOAD_RESOLVED \
                and self.saved is not None:
            self.centre = self.saved & 0xFFFFFFFF
        if self.state == ST_ACQ and before != ST_ACQ:
            self.saved = None
        return out


class TrackHoldRecovery(Recovery):
    """track_keep with the carrier's own centre and frequency kept through SETTLE.

    The next ACQ entry loads no centre, whatever COARSE_FREQ says, so no
    frequency needs storing.
    """

    gated_start = False
    hold = False
    acted = 0

    def failed(self, pair, cfg, events, alias=False, direct=False):
        if self.state == ST_TRACK and not self.qualified and self.gated_start and not alias \
                and "ALIAS" not in events:
            self.acted += 1
            nxt, request = super().failed(pair, cfg, events, alias=LOAD_COARSE)
            if nxt == ST_SETTLE:
                self.pending, self.hold = LOAD_KEEP, True
            return nxt, request
        return super().failed(pair, cfg, events, alias, direct)

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        before = self.state
        out = super().decide(pair, inputs, cfg, eq_phase, mod)
        if self.state == ST_TRACK and before == ST_NARROW:
            self.gated_start = self.eq_phase == DD_GATED
        if self.state == ST_ACQ and before != ST_ACQ:
            self.load = self.load and not self.hold
            self.hold = False
        return out


class TrackMeanRecovery(TrackHoldRecovery):
    """track_hold, and TRACK entry after a gated start loads the mean LOOP_FREQ of its NARROW.

    The NARROW integrator wanders by hundreds of Hz on 1024-QAM, and the DD
    loop of TRACK does not pull that in while the decisions are poor.
    """

    narrow_sum = 0
    narrow_jobs = 0

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        before = self.state
        if before != ST_NARROW:
            self.narrow_sum = self.narrow_jobs = 0
        else:
            loop = inputs["loop_freq"] & 0xFFFFFFFF
            self.narrow_sum += loop - (1 << 32) if loop >> 31 else loop
            self.narrow_jobs += 1
        out = super().decide(pair, inputs, cfg, eq_phase, mod)
        if before == ST_NARROW and self.state == ST_TRACK and self.gated_start:
            self.load = True
            self.centre = (self.narrow_sum // self.narrow_jobs) & 0xFFFFFFFF
        return out


class GatedNarrowRecovery(Recovery):
    """TRACK jobs of the gated phase run the carrier in the NARROW gear (PD, NARROW gains)."""

    def control(self, reinit=False, restart_flag=False, parity=False):
        ctl = super().control(reinit, restart_flag, parity)
        if ctl["state"] == ST_TRACK and self.eq_phase == DD_GATED:
            ctl = dict(ctl, gear=GEAR_NARROW)
        return ctl


GATED_SLOW = 3  # Kp shift added by gated_slow, and twice that on Ki


class GatedSlowRecovery(Recovery):
    """TRACK jobs of the gated phase run the DD carrier loop with narrower TRACK gains.

    Kp grows by GATED_SLOW and Ki by twice that, which keeps the damping.
    """

    def control(self, reinit=False, restart_flag=False, parity=False):
        ctl = super().control(reinit, restart_flag, parity)
        if ctl["state"] == ST_TRACK and self.eq_phase == DD_GATED:
            ctl = dict(ctl, slow=GATED_SLOW)
        return ctl


class SlowCarrier(model.carrier_loop.CarrierLoop):
    def update(self, q, decision, err, ctl, cfg, profile_word, stats_window):
        slow = ctl.get("slow", 0)
        if slow:
            kp = min(((profile_word >> 20) & 0x1F) + slow, 31)
            ki = min(((profile_word >> 25) & 0x1F) + 2 * slow, 31)
            profile_word = (profile_word & ~(0x3FF << 20)) | (kp << 20) | (ki << 25)
        return super().update(q, decision, err, ctl, cfg, profile_word, stats_window)


class GatedFixedRecovery(Recovery):
    """The gated phase as it was: exactly its length, and ended by MER_LOSS like full DD.

    A MER_LOSS job of the gated phase is passed on as a failed lock window, which takes the
    same row.
    """

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        if self.state == ST_TRACK and self.eq_phase == DD_GATED and inputs["mer_loss"]:
            inputs = dict(inputs, lock_fail=True)
        shift = model.recovery.GATED_LIMIT_SHIFT
        model.recovery.GATED_LIMIT_SHIFT = 0
        try:
            return super().decide(pair, inputs, cfg, eq_phase, mod)
        finally:
            model.recovery.GATED_LIMIT_SHIFT = shift


TRIALS = {"none": None, "gated_fixed": GatedFixedRecovery, "gated_loss": GatedLossRecovery,
          "gated_narrow": GatedNarrowRecovery, "gated_slow": GatedSlowRecovery,
          "track_keep": TrackKeepRecovery, "track_hold": TrackHoldRecovery,
          "track_mean": TrackMeanRecovery}


# TRACED UNITS

class TracedMonitor(Monitor):
    """Keeps the lock bit before each job and the sum each lock window ends on."""

    lock_before = False
    verdict_sum = None

    def step(self, decision, err, state, cfg, hit_detect, runaway=False, reinit=False):
        self.lock_before = self.lock and not reinit
        before = self.lock_sum
        term = lock_term(decision, err, cfg["mod"]) >> LOCK_WINDOW[cfg["mod"]]
        out = super().step(decision, err, state, cfg, hit_detect, runaway, reinit)
        self.verdict_sum = before + term if out["lock_pass"] or out["lock_fail"] else None
        return out


def ending(before, inputs, events, expired):
    """What ended an attempt in ACQ, NARROW or TRACK, in the controller's row order."""
    if inputs["diverge"]:
        return "divergence"
    if "FALSE_LOCK" in events:
        return "false lock"
    if before == ST_TRACK and inputs["mer_loss"]:
        return "loss of lock, MER below MER_LOSS"
    if before == ST_TRACK and inputs["lock_fail"]:
        return "loss of lock, lock window failed"
    if "ALIAS" in events:
        return "alias, pinned integrator" if inputs["pinned"] else "alias at qualification"
    if before == ST_NARROW and inputs["lock_fail"]:
        return "failed lock window"
    if "PHASE_HIT" in events:
        return "phase hit"
    if expired:
        return "timeout"
    return "kept ACQ overdue" if before == ST_ACQ else "other"


class StudyChannel(Channel):
    def __init__(self, words, trial, globals_):
        super().__init__(0, words, globals_)
        self.monitor = TracedMonitor()
        if trial is GatedSlowRecovery:
            self.carrier = SlowCarrier()
        if trial is GatedLossRecovery:
            self.recovery = trial(self.monitor)
        elif trial is not None:
            self.recovery = trial()
        self.log = []
        self.pairs = []
        self.ffe_out = []
        self.slicer_in = []
        self.lock_job = None

    def job(self, mid, ontime):
        recovery = self.recovery
        before = recovery.state
        timer, timeout = recovery.timer, recovery.timeout
        qualified = recovery.qualified
        captured = {}
        decide = recovery.decide

        def traced(pair, inputs, cfg, eq_phase=0, mod=0):
            captured["inputs"] = inputs
            return decide(pair, inputs, cfg, eq_phase, mod)

        recovery.decide = traced
        super().job(mid, ontime)
        del recovery.decide
        inputs = captured["inputs"]
        _, after, events = self.trace[-1]
        searching = before in (ST_ACQ, ST_NARROW) or (before == ST_TRACK and not qualified)
        expired = searching and timeout and timer + 1 >= timeout
        left = before in (ST_ACQ, ST_NARROW, ST_TRACK) and (
            recovery.failure is not None or after not in (ST_ACQ, ST_NARROW, ST_TRACK))
        reason = ending(before, inputs, events, expired) if left else None
        self.pairs.append((complex(mid["i"], mid["q"]), complex(ontime["i"], ontime["q"])))
        self.ffe_out.append(complex(*self.equalizer.y))
        self.slicer_in.append(complex(self.records[-1]["eq_i"], self.records[-1]["eq_q"]))
        self.log.append({"before": before, "state": after, "events": events,
                         "mer": self.status["mer"] / 256, "loop": signed32(self.status["loop_freq"]),
                         "coarse": signed32(self.status["coarse_freq"]),
                         "centre": signed32(self.carrier.centre),
                         "window": self.monitor.verdict_sum, "phase": recovery.eq_phase,
                         "phase_count": recovery.phase_count, "kept": recovery.kept,
                         "reason": reason})
        if "LOCK" in events and self.lock_job is None:
            self.lock_job = len(self.log) - 1
        if self.lock_job is not None and len(self.log) - self.lock_job >= AFTER_LOCK:
            raise Done


class Done(Exception):
    pass


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


# FITS AGAINST THE SENT SYMBOLS

def best_lag(values, sent, end, length):
    def match(lag):
        if end - length - lag < 0 or end - lag > len(sent):
            return 0
        return abs(np.vdot(sent[end - length - lag:end - lag], values[end - length:end]))
    return max(LAGS, key=match)


def fitted(values, sent, end, length=WINDOW):
    """MER in dB and phase error in degrees (modulo 90) of values against the sent symbols."""
    if end < length:
        return None, None
    lag = best_lag(values, sent, end, length)
    ref = sent[end - length - lag:end - lag]
    part = values[end - length:end]
    gain = np.vdot(ref, part) / np.vdot(ref, ref).real
    noise = max(np.mean(np.abs(part - gain * ref) ** 2), 1e-12)
    mer = 10 * np.log10(abs(gain) ** 2 * np.mean(np.abs(ref) ** 2) / noise)
    return mer, (math.degrees(np.angle(gain)) + 45) % 90 - 45


def bounds(pairs, sent, cycles, end, ffe_lag):
    """MER of the least-squares FFE and FFE plus DFE over the FIT jobs before end, in dB.

    The input pairs are derotated by the true offset. The DFE takes the 16
    sent symbols before the target as its decisions.
    """
    if end < FIT + TAPS:
        return None, None
    samples = np.empty(2 * end, dtype=complex)
    samples[0::2] = [pair[0] for pair in pairs[:end]]
    samples[1::2] = [pair[1] for pair in pairs[:end]]
    times = np.arange(2 * end) / 2 - 0.5
    samples *= np.exp(-2j * np.pi * cycles * times)
    rows = np.arange(end - FIT, end)
    ffe = np.stack([samples[2 * rows + 1 - k] for k in range(TAPS)], axis=1)
    results = []
    for lag in range(ffe_lag - 2, ffe_lag + 3):
        if rows[0] - lag - TAPS < 0 or rows[-1] - lag >= len(sent):
            continue
        target = sent[rows - lag]
        past = np.stack([sent[rows - lag - k] for k in range(1, TAPS + 1)], axis=1)
        power = np.mean(np.abs(target) ** 2)
        pair = []
        for matrix in (ffe, np.hstack([ffe, past])):
            gram = matrix.conj().T @ matrix
            taps = np.linalg.solve(gram, matrix.conj().T @ target)
            pair.append(10 * np.log10(power / np.mean(np.abs(matrix @ taps - target) ** 2)))
        results.append(pair)
    if not results:
        return None, None
    return max(r[0] for r in results), max(r[1] for r in results)


# ONE RUN

def run_case(case):
    text, seed, symbols, trial, globals_, cma_add = case
    if cma_add is not None:
        model.eq.CMA_STEP_ADD = model.eq.CMA_STEP_ADD[:7] + (cma_add,)
    name, mod, offset, echo = parse_case(text)
    rs = RS
    rng = np.random.default_rng(seed + 7919)
    signal, sent, _ = gen_case.synthesize(rs, mod, symbols + 2 * gen_case.SPAN + 4, offset=offset,
                                          phase=rng.uniform(0, 2 * math.pi),
                                          delay=rng.uniform(0, 1), esn0=40.0, seed=seed,
                                          echo=echo, level_dbfs=LEVEL_DBFS)
    samples, _ = gen_case.quantize(signal)
    words = channel_words(mod, rs)
    channel = StudyChannel(words, TRIALS[trial], globals_)
    try:
        channel.run(samples)
    except Done:
        pass
    sent = sent[:, 0] + 1j * sent[:, 1]
    return text, seed, mod, offset / rs, words, analyse(channel, sent, offset / rs, mod, words)


def analyse(channel, sent, cycles, mod, words):
    log = channel.log
    ffe_out = np.array(channel.ffe_out) * np.exp(-2j * np.pi * cycles * np.arange(len(log)))
    slicer_in = np.array(channel.slicer_in)
    ffe_lag = best_lag(ffe_out, sent, len(ffe_out), min(FIT, len(ffe_out)))

    def marks(n):
        ffe, _ = fitted(ffe_out, sent, n)
        true, phase = fitted(slicer_in, sent, n)
        ls_ffe, ls_dfe = bounds(channel.pairs, sent, cycles, n, ffe_lag)
        return {"mer": log[n - 1]["mer"], "ffe": ffe, "true": true, "rot": phase,
                "ls_ffe": ls_ffe, "ls_dfe": ls_dfe}

    def turns(value):
        return (value / 2**32 - cycles + 0.5) % 1 - 0.5

    attempts = []
    current = None
    for n, entry in enumerate(log):
        if current is not None:
            if entry["before"] == ST_ACQ and current["centre"] is None:
                current["centre"] = turns(entry["centre"])
                current["marks"]["ACQ"] = marks(n + 1)
            if entry["before"] == ST_ACQ and entry["state"] == ST_NARROW:
                current["acq"] = n + 1 - current["start"]
                current["narrow_loop"] = turns(entry["loop"])
                current["marks"]["NARROW"] = marks(n + 1)
            if entry["before"] == ST_NARROW and entry["window"] is not None:
                current["windows"].append(entry["window"] / -LOCK_THRESHOLD[mod])
            if entry["before"] == ST_NARROW and entry["state"] == ST_TRACK:
                current["track"] = n + 1
                current["track_loop"] = turns(entry["loop"])
                current["marks"]["TRACK"] = marks(n + 1)
            if entry["before"] == ST_TRACK:
                current["track_mer"].append(entry["mer"])
            if entry["before"] == ST_TRACK and entry["state"] == ST_TRACK and entry["phase_count"] == 0 \
                    and log[n - 1]["phase"] != entry["phase"]:
                current["marks"][PHASE_NAMES[entry["phase"]]] = marks(n + 1)
            if "LOCK" in entry["events"]:
                current["lock"] = n + 1
                current["marks"]["LOCK"] = marks(n + 1)
            if current["track"] is not None and n + 1 - current["track"] in SPELL:
                ffe, _ = fitted(ffe_out, sent, n + 1)
                true, phase = fitted(slicer_in, sent, n + 1)
                current["spell"].append((n + 1 - current["track"], ffe, true, phase,
                                         PHASE_NAMES[entry["phase"]]))
            if entry["reason"]:
                current["end"] = n + 1
                current["reason"] = entry["reason"]
                current["phase_end"] = (PHASE_NAMES[log[n - 1]["phase"]], log[n - 1]["phase_count"]) \
                    if entry["before"] == ST_TRACK else None
                current["marks"]["end"] = marks(n + 1)
                current = None
        if entry["state"] == ST_ACQ and (entry["before"] != ST_ACQ or entry["reason"]):
            current = {"start": n + 1, "centre": None, "coarse": turns(entry["coarse"]),
                       "kept": entry["kept"], "acq": None, "narrow_loop": None, "windows": [],
                       "track": None, "end": None, "reason": None, "marks": {},
                       "track_mer": [], "phase_end": None, "spell": []}
            attempts.append(current)
    wrong, valid = wrong_valid(channel, sent)
    last = log[-1]
    progress = [(n, STATE_NAMES[log[n - 1]["before"]], fitted(ffe_out, sent, n, FIT)[0])
                for n in range(PROGRESS, len(log) + 1, PROGRESS)]
    return {"attempts": attempts, "lock": channel.lock_job, "jobs": len(log),
            "state": STATE_NAMES[last["state"]], "loop": turns(last["loop"]),
            "wrong": wrong, "valid": valid, "progress": progress,
            "acted": getattr(channel.recovery, "acted", None)}


def wrong_valid(channel, sent):
    """Valid decisions that differ from the sent symbols, aligned on the last valid ones."""
    records = hold_back(channel.records, removed=False)
    valid = [n for n, r in enumerate(records) if r["valid"]]
    if not valid:
        return [], 0
    decisions = np.array([complex(r["dec_i"], r["dec_q"]) for r in records])
    tail = np.array(valid[-min(500, len(valid)):])
    best = None
    for lag in LAGS:
        if tail[0] - lag < 0 or tail[-1] - lag >= len(sent):
            continue
        for turn in range(4):
            score = np.mean(decisions[tail] * 1j ** turn == sent[tail - lag])
            if best is None or score > best[0]:
                best = (score, lag, turn)
    _, lag, turn = best
    valid = np.array(valid)
    inside = valid[valid - lag < len(sent)]
    found = inside[decisions[inside] * 1j ** turn != sent[inside - lag]]
    details = [(int(n), records[n]["eq_i"], records[n]["eq_q"],
                complex(decisions[n] * 1j ** turn), complex(sent[n - lag])) for n in found]
    return details, len(inside)


# REPORT

def text_of(value, form="{:.1f}"):
    return "-" if value is None else form.format(value)


def report(text, seed, mod, result, verbose):
    attempts = result["attempts"]
    lock = result["lock"]
    lock_text = f"LOCK at job {lock}" if lock is not None else "no LOCK"
    print(f"{text} {NAMES[mod]} seed {seed}: {lock_text}, {len(attempts)} attempts, ends in "
          f"{result['state']} loop {result['loop']:+.4f} Rs from the offset, "
          f"{len(result['wrong'])} wrong of {result['valid']} valid"
          + ("" if result["acted"] is None else f", trial acted {result['acted']} times"), flush=True)
    for n, eq_i, eq_q, seen, expected in result["wrong"]:
        print(f"  wrong valid record {n}, {n - lock} after LOCK: slicer input {eq_i} {eq_q}, "
              f"decision {seen.real:.0f} {seen.imag:.0f}, sent {expected.real:.0f} {expected.imag:.0f}")
    if not verbose:
        return
    print("  FFE MER against the sent symbols, by job: " + ", ".join(
        f"{n} {state} {text_of(mer)}" for n, state, mer in result["progress"]))
    for k, attempt in enumerate(attempts):
        windows = " ".join(f"{w:+.2f}" for w in attempt["windows"]) or "none"
        track = attempt["track"]
        mer = attempt["track_mer"]
        track_text = (f"TRACK at {track} for {len(mer)} jobs, MER {min(mer):.1f} to {max(mer):.1f}"
                      if track is not None and mer else "no TRACK")
        phase = attempt["phase_end"]
        phase_text = f", {phase[0]} job {phase[1]}" if phase else ""
        print(f"  attempt {k + 1}{' kept' if attempt['kept'] else ''}: ACQ at {attempt['start']}, "
              f"centre {text_of(attempt['centre'], '{:+.4f}')} Rs, coarse {attempt['coarse']:+.4f} Rs, "
              f"diagonal lock after {text_of(attempt['acq'], '{}')} ACQ jobs at "
              f"{text_of(attempt['narrow_loop'], '{:+.4f}')} Rs, lock windows (F/-H) {windows}, "
              f"{track_text}; ends at {text_of(attempt['end'], '{}')} on "
              f"{attempt['reason'] or 'run end'}{phase_text}")
        if attempt["track"] is not None:
            print(f"      LOOP_FREQ at TRACK entry {attempt['track_loop'] * RS:+.0f} Hz from the offset; "
                  "TRACK job FFE/slicer/rotation: " + ", ".join(
                      f"{k} {text_of(ffe)}/{text_of(true)}/{text_of(phase, '{:+.1f}')} {name}"
                      for k, ffe, true, phase, name in attempt["spell"]))
        for label, mark in attempt["marks"].items():
            print(f"      {label:8s} MER {mark['mer']:5.1f}  FFE {text_of(mark['ffe']):>5s}  "
                  f"slicer {text_of(mark['true']):>5s} at {text_of(mark['rot'], '{:+.1f}'):>5s} deg  "
                  f"LS FFE {text_of(mark['ls_ffe']):>5s}  LS FFE+DFE {text_of(mark['ls_dfe']):>5s}")


def controls():
    """Square controls: the failing channels' echoes and offsets on QPSK, 64- and 256-QAM, and
    the same offsets on every modulation without the echo."""
    found = []
    picked = [text for text in CASES if text.split("=")[0] in FAILING]
    for modulation in ("qpsk", "qam64", "qam256"):
        found += [text.replace("qam1024", modulation) for text in picked]
    for modulation in ("qpsk", "qam64", "qam256", "qam1024"):
        for text in (text for text in picked if text.split("=")[0] in ("c1", "c12", "c13")):
            name, spec = text.split("=")
            parts = spec.split(":")
            parts[0], parts[2] = modulation, "0"
            found.append(f"{name}=" + ":".join(parts))  # 0, +30 and -30 kHz
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", help="name=modulation:offset kHz:gain:delay:degrees")
    parser.add_argument("--channels", default=",".join(FAILING),
                        help="channels of the 1024-QAM run, comma separated, or all")
    parser.add_argument("--controls", action="store_true", help="the square controls")
    parser.add_argument("--seeds", default="1,2,3")
    parser.add_argument("--symbols", type=int, default=50000)
    parser.add_argument("--trial", choices=sorted(TRIALS), default="none",
                        help="controller in place of the model's, described in its class")
    parser.add_argument("--global", dest="globals_", action="append", default=[],
                        help="register=value in place of its reset value, for example eq_step=0x7000C007")
    parser.add_argument("--cma-add", type=int, default=None,
                        help="growth of the CMA step shift on 1024-QAM in place of the model's 4")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--brief", action="store_true", help="one line per run")
    args = parser.parse_args()

    if args.cases:
        texts = args.cases
    elif args.controls:
        texts = controls()
    else:
        wanted = None if args.channels == "all" else set(args.channels.split(","))
        texts = [text for text in CASES if wanted is None or text.split("=")[0] in wanted]
    globals_ = register_overrides(args.globals_)
    work = [(text, int(seed), args.symbols, args.trial, globals_, args.cma_add) for seed in args.seeds.split(",")
            for text in texts]
    print(f"trial {args.trial}, {len(work)} runs of up to {args.symbols} symbols", flush=True)
    locked = wrong = 0
    with Pool(args.jobs) as pool:
        for text, seed, mod, _, _, result in pool.imap(run_case, work):
            report(text, seed, mod, result, not args.brief)
            locked += result["lock"] is not None
            wrong += len(result["wrong"])
    print(f"trial {args.trial}: {locked} of {len(work)} runs qualified a lock, "
          f"{wrong} wrong valid decisions")
    return 1 if wrong else 0


if __name__ == "__main__":
    sys.exit(main())
