#!/usr/bin/env python3
"""Missed windows of 32- and 128-QAM whose loop is still closing, with trial rules.

Adds trials to cross_echo_study.py and runs it with the same options. --windows
prints the end of every ACQ window: how it ended, the steady count the last
job found, the loop and its average against the carrier, and the loop's
distance from the coarse estimate and from the window centre.
"""
import os
import sys

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)


import model.recovery  # noqa: E402
from model.recovery import LOAD_LOOP, LOAD_R3, STATE_NAMES  # noqa: E402
import recovery.cross_echo_study as study  # noqa: E402

ST_ACQ = STATE_NAMES.index("ACQ")
BUILT_STEADY = model.recovery.CLOSING_STEADY
SETTLED = int(os.environ.get("SETTLED", "0"))  # steady jobs that count as a settled loop
EXTEND = int(os.environ.get("EXTEND", "2"))  # DWELL multiples a closing window runs on

TRIALS = {
    "loop_settled": "a missed first window of 32- or 128-QAM whose loop ends more than "
                    "FREQ_STEP from the coarse estimate with SETTLED steady jobs or more "
                    "centres the next on LOOP_FREQ, not on R3_FREQ",
    "loop_any": "as loop_settled with no steady jobs asked for (loop_first)",
    "then_r3": "after a window on LOOP_FREQ at position 1 that misses, position 2 is centred on "
               "R3_FREQ",
    "extend_settled": "a missed window of 32- or 128-QAM with SETTLED steady jobs or more at its "
                      "bound runs on for up to EXTEND x DWELL jobs, and ends on the first job "
                      "past one DWELL that finds fewer than SETTLED",
    "extend_far": "as extend_settled, only for a loop more than FREQ_STEP/2 from its window "
                  "centre",
    "extend_first": "a missed first window (search magnitude 0) of 32- or 128-QAM whose loop "
                    "lies more than FREQ_STEP from the coarse estimate with SETTLED steady jobs "
                    "or more on its last job runs on for EXTEND x DWELL jobs",
    "free": "with extend_first, only when the carrier's pinned flag is clear on that job",
    "no_closing": "a missed first window of 32- or 128-QAM ends on its bound whatever its loop "
                  "does, as before the closing rule",
}


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


class WindowRecovery(study.TrialRecovery):
    def __init__(self, trials):
        self.extended = 0  # ACQ job that ends the present window's extension, 0 when none
        self.window_centre = None
        self.found = 0  # steady count as the present job finds it
        self.loop_window = False  # the present window is centred on LOOP_FREQ
        self.job_inputs = None
        super().__init__(trials)

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        self.found = self.count if self.state == ST_ACQ else 0
        self.job_inputs = inputs
        self.job_cfg = cfg
        self.loop_load = False
        model.recovery.CLOSING_STEADY = 1 << 20 if "no_closing" in self.trials else BUILT_STEADY
        before = self.state
        out = super().decide(pair, inputs, cfg, eq_phase, mod)
        if self.state != ST_ACQ or before != ST_ACQ or self.load:
            self.extended = 0
        if self.load:
            self.window_centre = self.centre
            self.loop_window = self.loop_load
        return out

    def steady_run(self, mod):
        """The built bound is held off on this job (an extension, or a trial of the study)."""
        if super().steady_run(mod):
            return True
        if (self.state != ST_ACQ or mod not in model.recovery.LOOP_SECOND or self.kept
                or not self.timeout):
            return False
        dwell = max(self.job_cfg["dwell"], 1)
        bound = dwell << 2
        jobs = self.timer + 1
        if "extend_first" in self.trials:
            # Only an extended window has jobs past the bound
            if self.magnitude or jobs < bound:
                return False
            if jobs > bound:
                return jobs < bound + EXTEND * dwell
            apart = signed32(self.coarse - self.job_inputs["loop_freq"])
            far = abs(apart) > self.job_cfg["freq_step"]
            pinned = "free" in self.trials and self.job_inputs.get("pinned", False)
            if far and self.found >= SETTLED and not pinned:
                self.extended = bound + EXTEND * dwell
                return True
            return False
        if not self.trials & {"extend_settled", "extend_far"}:
            return False
        if self.extended:
            if jobs > bound + dwell and self.found < SETTLED:
                return False
            return jobs < self.extended
        if jobs < bound or self.found < SETTLED:
            return False
        if "extend_far" in self.trials:
            apart = signed32(self.job_inputs["loop_freq"] - self.window_centre)
            if abs(apart) <= self.job_cfg["freq_step"] // 2:
                return False
        self.extended = bound + EXTEND * dwell
        return True

    def failed(self, pair, cfg, events, alias=False, direct=False):
        first = self.loop_second and not alias and direct and not self.magnitude
        second = (self.loop_second and not alias and direct and self.magnitude
                  and self.magnitude == cfg["freq_step"] and not self.negative)
        out = super().failed(pair, cfg, events, alias, direct)
        apart = signed32(self.coarse - self.inputs["loop_freq"])
        settled = "loop_any" in self.trials or self.found >= SETTLED
        if (self.trials & {"loop_settled", "loop_any"} and first and self.pending == LOAD_R3
                and abs(apart) > cfg["freq_step"] and settled):
            self.pending = LOAD_LOOP
        if "then_r3" in self.trials and second and self.loop_window and self.pending == LOAD_LOOP:
            self.pending = LOAD_R3
        self.loop_load = self.pending == LOAD_LOOP
        self.step_pending = self.pending
        return out


class WindowChannel(study.StudyChannel):
    def __init__(self, ch, words, trials):
        super().__init__(ch, words, trials)
        self.recovery = WindowRecovery(trials)

    def job(self, mid, ontime):
        super().job(mid, ontime)
        recovery = self.recovery
        self.log[-1].update(found=recovery.found, average=signed32(recovery.average),
                            position=recovery.position, extended=recovery.extended)


def windows(rs, offset, log):
    """One line for the end of every ACQ window."""
    error = study.error
    centre = None
    start = 0
    for n, entry in enumerate(log):
        before = log[n - 1]["state"] if n else None
        if before != ST_ACQ or (entry["state"] == ST_ACQ and not entry["load"]):
            if entry["load"]:
                centre, start = entry["centre"], n + 1
            continue
        ended = STATE_NAMES[entry["state"]] if not entry["load"] else "missed"
        if entry["events"]:
            ended += " " + " ".join(sorted(entry["events"]))
        step = 2**26  # FREQ_STEP at the recommended settings
        print(f"    window {start:6d} to {n:6d} ({n - start + 1:5d} jobs) {ended:14s} "
              f"centre {error(centre, rs, offset) if centre is not None else 0:+.4f} "
              f"loop {error(entry['loop'], rs, offset):+.4f} "
              f"average {error(entry['average'], rs, offset):+.4f} steady {entry['found']:4d} "
              f"from coarse {(entry['loop'] - entry['coarse']) / step:+5.2f} df, "
              f"from centre {(entry['loop'] - centre) / step if centre is not None else 0:+5.2f} df"
              f"{' extended' if entry['extended'] else ''}")
        if entry["load"]:
            centre, start = entry["centre"], n + 1


def sweep_cases():
    """The 32- and 128-QAM channels of top_sweep, with their rates, Es/N0 and offsets."""
    cases = []
    for ch in (8, 9, 10, 11, 16, 17, 18, 19):
        mod, esn0 = ("qam32", 24.0) if ch < 16 else ("qam128", 30.1)
        rate = (1.0, 3.0, 5.0, 6.952)[ch % 4]
        offset = -300.0 + 600.0 * ((13 * ch) % 32) / 31
        cases.append(f"s{ch}={mod}:{offset:.3f}:0:0:0@{rate}:{esn0}")
    return cases


def run_case(case):
    """A case of cross_echo_study.py, or one with its own rate and Es/N0 after an @."""
    text, seed, symbols, trials, tau, r3_shift = case
    if "@" not in text:
        return built_run_case(case)
    text, condition = text.split("@")
    rs, esn0 = (float(field) for field in condition.split(":"))
    rs *= 1e6
    study.model_trials(trials)
    name, mod, offset, echo = study.parse_case(text)
    model.recovery.R3_AVERAGE_SHIFT = r3_shift
    samples, sent = study.case_samples(rs, mod, offset, echo, esn0, seed, symbols)
    channel = study.StudyChannel(0, study.channel_words(mod, rs), trials)
    channel.run(samples)
    study.ideal_mer(channel.log, sent, offset / rs)
    for entry in channel.log:
        del entry["y"]
    wrong = study.wrong_decisions(channel.records, sent)
    name = f"{text.split('=')[0]} {text.split('=')[1]} at {rs / 1e6} Msym/s, {esn0} dB, seed {seed}"
    return name, rs, offset, channel.log, wrong


built_run_case = study.run_case


def main():
    study.TRIALS.update(TRIALS)
    offsets = (-280, -150, -30, 0, 30, 100, 210, 290)
    study.SETS["32_128_none"] = [f"n{n}={mod}:{offset}:0:0.5:0" for mod in ("qam32", "qam128")
                                 for n, offset in enumerate(offsets)]
    study.SETS["sweep_32_128"] = sweep_cases()
    study.run_case = run_case
    study.StudyChannel = WindowChannel
    show = "--windows" in sys.argv
    if show:
        sys.argv.remove("--windows")
        summary = study.summary

        def with_windows(name, rs, offset, log, wrong):
            print(f"== {name}")
            windows(rs, offset, log)
            return summary(name, rs, offset, log, wrong)

        study.summary = with_windows
    return study.main()


if __name__ == "__main__":
    sys.exit(main())
