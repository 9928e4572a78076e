#!/usr/bin/env python3
"""ACQ windows of 32- and 128-QAM behind an echo at low symbol rates, replayed from top-level logs.

Each channel of a top-level log (+log=PREFIX) is run in the channel model
from the sample that gives the design's first records. Without a trial the
records are compared with the design's. One line per ACQ window gives its
centre, the loop's path against the true carrier, the longest steady run and
how the window ended. Trial rules subclass the model's controller.
"""
import argparse
import inspect
import os
import sys
import textwrap
from multiprocessing import Pool

import numpy as np

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, DV)

from eq.echo_start_study import ideal_mer  # noqa: E402
from model import gen_case  # noqa: E402
from model.channel import Channel, hold_back  # noqa: E402
import model.recovery  # noqa: E402
from model.fixed import wrap  # noqa: E402
from model.recovery import LOOP_SECOND, STATE_NAMES, Recovery  # noqa: E402
from recovery.cross_echo_study import wrong_decisions  # noqa: E402
from toprec.channel_replay import find_skip, first_difference, read_log  # noqa: E402

ST_SETTLE, ST_ACQ, ST_NARROW, ST_TRACK = (STATE_NAMES.index(name)
                                          for name in ("SETTLE", "ACQ", "NARROW", "TRACK"))
TURN = 2**32
NEAR = 0.002  # Rs, a loop this close to the carrier counts as on it

# Trial rules, each a set of line edits of the model's decide() and a description
TRIALS = {
    "steady_wide": ({"steady = -band <= wrap(self.average - self.ref, 32) < band":
                     "steady = -(2 * band if mod in LOOP_SECOND else band) <= "
                     "wrap(self.average - self.ref, 32) < (2 * band if mod in LOOP_SECOND else band)"},
                    "the steady band of 32- and 128-QAM is Rs/1024 on the average"),
    "closing_half": ({'far = not -cfg["freq_step"] <= apart <= cfg["freq_step"]':
                      'far = not -(cfg["freq_step"] >> 1) <= apart <= cfg["freq_step"] >> 1'},
                     "a first window of 32- or 128-QAM runs on with the loop FREQ_STEP / 2 from "
                     "the coarse estimate, in place of FREQ_STEP"),
    "offset_behind": ({"if mod in OFFSET_BEHIND:": "if mod in OFFSET_BEHIND + LOOP_SECOND:"},
                      "32- and 128-QAM take the offsets of 512-QAM, one FREQ_STEP short of their "
                      "magnitude"),
    "inner_pair": ({"                if mod in OFFSET_BEHIND:\n":
               "                if mod in LOOP_SECOND and magnitude == 2 * cfg['freq_step']:\n"
               "                    magnitude = cfg['freq_step']\n"
               "                elif mod in OFFSET_BEHIND:\n"},
              "on 32- and 128-QAM the windows of magnitude 2 x FREQ_STEP are centred at "
              "+-FREQ_STEP about the coarse estimate"),
    "r3_near": ({"if self.pending in (LOAD_R3, LOAD_LOOP) and r3_freq is None:":
                 "if self.pending in (LOAD_R3, LOAD_LOOP) and (r3_freq is None or (mod in LOOP_SECOND "
                 "and abs(wrap(r3_centre - self.coarse, 32)) <= NEAR_STEPS * cfg['freq_step'])):"},
                "on 32- and 128-QAM a window of magnitude FREQ_STEP whose R3_FREQ lies within "
                "NEAR_STEPS x FREQ_STEP of the coarse estimate takes its offset about the estimate"),
}
NEAR_STEPS = 4

# Search orders from position 3 on, as (multiple of FREQ_STEP, +1 away from R3_FREQ or -1 towards it)
SIDE_ORDERS = {
    "away_first": {3: (2, 1), 4: (2, -1), 5: (3, 1), 6: (3, -1), 7: (4, 1), 8: (4, -1)},
    "away_inner": {3: (1, 1), 4: (2, 1), 5: (2, -1), 6: (3, 1), 7: (3, -1), 8: (4, 1)},
    "away_only": {3: (1, 1), 4: (2, 1), 5: (3, 1), 6: (4, 1), 7: (2, -1), 8: (3, -1)},
}
SIDE_EDITS = {"                base = r3_centre\n":
              "                base = r3_centre\n"
              "                self.r3_above = wrap(r3_centre - self.coarse, 32) >= 0\n",
              "offset = -magnitude if self.negative else magnitude":
              "offset = side_offset(self, magnitude, cfg, mod)"}
for order in SIDE_ORDERS:
    TRIALS[order] = (SIDE_EDITS, f"32- and 128-QAM take the order {order} from position 3, with the side "
                     "away from R3_FREQ read against the coarse estimate on the last R3 load")


def side_offset(recovery, magnitude, cfg, mod, trial):
    """Offset of a search window under a side trial, the controller's own before position 3."""
    if mod not in LOOP_SECOND or recovery.position < 3:
        return -magnitude if recovery.negative else magnitude
    away = -1 if getattr(recovery, "r3_above", False) else 1
    if recovery.position in SIDE_ORDERS[trial]:
        steps, side = SIDE_ORDERS[trial][recovery.position]
        return away * side * steps * cfg["freq_step"]
    return away * (-magnitude if recovery.negative else magnitude)


def trial_recovery(trial, near):
    """A Recovery whose decide() carries the trial's line edits."""
    source = textwrap.dedent(inspect.getsource(Recovery.decide))
    for old, new in TRIALS[trial][0].items():
        if source.count(old) != 1:
            sys.exit(f"FAIL: trial {trial}: '{old}' is not one line of decide()")
        source = source.replace(old, new)
    space = dict(vars(model.recovery), NEAR_STEPS=near,
                 side_offset=lambda *args: side_offset(*args, trial))
    exec(source, space)
    return type(f"Trial_{trial}", (Recovery,), {"decide": space["decide"]})()


def error(value, rs, offset):
    """Carrier-unit frequency less the offset, in Rs."""
    return ((value / TURN - offset / rs) + 0.5) % 1 - 0.5


class StudyChannel(Channel):
    """Logs the controller's own state, the carrier's outputs and the FFE output of every job."""

    def __init__(self, ch, words, recovery=None):
        super().__init__(ch, words)
        if recovery is not None:
            self.recovery = recovery
        self.log = []
        self.carrier_out = {}
        update = self.carrier.update

        def kept_update(*args, **kwargs):
            self.carrier_out = update(*args, **kwargs)
            return self.carrier_out

        self.carrier.update = kept_update

    def job(self, mid, ontime):
        super().job(mid, ontime)
        recovery, out = self.recovery, self.carrier_out
        self.log.append({"state": self.trace[-1][0], "next": self.trace[-1][1],
                         "events": self.trace[-1][2], "loop": wrap(out["loop_freq"], 32),
                         "coarse": wrap(out["coarse_freq"], 32),
                         "r3": wrap(out.get("r3_freq") or 0, 32), "count": recovery.count,
                         "average": wrap(recovery.average, 32), "mer": self.status["mer"],
                         "pinned": bool(out["pinned"]), "load": recovery.load,
                         "centre": wrap(recovery.centre, 32), "position": recovery.position,
                         "attempts": recovery.attempts, "timing": self.samplepath.timing.integrator,
                         "y": self.equalizer.y})


def acq_windows(log):
    """(first job, last job) of every ACQ window, a centre load starting a new one."""
    found, start = [], None
    for n, entry in enumerate(log):
        fresh = entry["state"] == ST_ACQ and (n == 0 or log[n - 1]["state"] != ST_ACQ or log[n - 1]["load"])
        if start is not None and (entry["state"] != ST_ACQ or fresh):
            found.append((start, n - 1))
            start = None
        if fresh:
            start = n
    if start is not None:
        found.append((start, len(log) - 1))
    return found


def window_lines(log, rs, offset):
    lines = []
    for first, last in acq_windows(log):
        loop = np.array([error(log[n]["loop"], rs, offset) for n in range(first, last + 1)])
        centre = error(log[first - 1]["centre"], rs, offset) if log[first - 1]["load"] else None
        near = np.flatnonzero(abs(loop) < NEAR)
        closest = int(np.argmin(abs(loop)))
        ideal = [log[n].get("ideal", 0) for n in range(first, last + 1)]
        end = log[last]
        how = STATE_NAMES[end["next"]] + (" " + " ".join(end["events"]) if end["events"] else "")
        if end["next"] == ST_ACQ and end["load"]:
            how = "missed"
        lines.append(
            f"  ACQ {first:6d} to {last:6d} position {log[first]['position']} centre "
            + (f"{centre:+.4f}" if centre is not None else "kept   ")
            + f" Rs, coarse {error(log[first - 1]['coarse'], rs, offset):+.4f}, loop {loop[0]:+.4f}"
            f" to {loop[-1]:+.4f} Rs, closest {loop[closest]:+.4f} at {first + closest}, within "
            f"{NEAR} Rs from " + (f"{first + near[0]} ({len(near)} jobs)" if len(near) else "never")
            + f", longest steady run {max(log[n]['count'] for n in range(first, last + 1))}, FFE "
            f"{np.median(ideal):.1f} dB, MER {np.median([log[n]['mer'] for n in range(first, last + 1)]) / 256:.1f}"
            f" dB, ends {how}")
    return lines


def narrow_lines(log, rs, offset):
    lines = []
    for n, entry in enumerate(log):
        if entry["state"] == ST_NARROW and (n == 0 or log[n - 1]["state"] != ST_NARROW):
            stop = next((m for m in range(n, len(log)) if log[m]["state"] != ST_NARROW), len(log))
            loop = np.array([error(log[m]["loop"], rs, offset) for m in range(n, stop)])
            lines.append(f"  NARROW {n:6d} to {stop - 1:6d}: loop mean {loop.mean():+.5f} Rs, rms "
                         f"{loop.std():.5f}, average at the end "
                         f"{error(log[stop - 1]['average'], rs, offset):+.5f} Rs, ends "
                         f"{STATE_NAMES[log[stop - 1]['next']]} {' '.join(log[stop - 1]['events'])}")
    return lines


def trace_lines(log, rs, offset, every, span):
    lines = []
    for n in range(span[0], min(span[1], len(log))):
        entry = log[n]
        changed = n and (entry["state"] != log[n - 1]["state"] or entry["events"] or log[n - 1]["load"])
        if not (changed or n % every == 0):
            continue
        lines.append(f"    {n:6d} {STATE_NAMES[entry['state']]:7s} {' '.join(entry['events']) or '-':10s} "
                     f"loop {error(entry['loop'], rs, offset):+.5f} average "
                     f"{error(entry['average'], rs, offset):+.5f} Rs, count {entry['count']:5d}, MER "
                     f"{entry['mer'] / 256:4.1f} dB, FFE {entry.get('ideal', 0):4.1f} dB, timing "
                     f"{entry['timing']:+7d}, pinned {int(entry['pinned'])}")
    return lines


def replay(case):
    prefix, ch, rs, symbols, trial, near, verbose, every, span = case
    samples, sent, design, words, offset = read_log(prefix, ch)
    skip = find_skip(samples, design, words, ch, 400)
    if skip is None:
        return f"{os.path.basename(prefix)} channel {ch}: FAIL, no first sample gives the design's records"
    recovery = trial_recovery(trial, near) if trial else None
    channel = StudyChannel(ch, words, recovery)
    channel.run(samples[skip:skip + int(symbols * gen_case.FS / rs)])
    records = hold_back(channel.records, removed=False)
    mod = words["cfg"] >> 1 & 7
    name = {2: "32-QAM", 4: "128-QAM"}.get(mod, f"mod {mod}")
    head = f"{os.path.basename(prefix)} channel {ch} ({name}, {offset / 1e3:+.1f} kHz, {offset / rs:+.4f} Rs)"
    if not trial:
        found = first_difference(records, design)
        head += (f", all {min(len(records), len(design))} records equal the design's" if found is None
                 else ", FAIL: differs from the design at record {}, {} model {} design {}".format(*found))
    sent = np.stack((sent.real, sent.imag), axis=1).astype(np.int64)
    ideal_mer(channel.log, sent, offset / rs)
    wrong, valid, _ = wrong_decisions(records, sent)
    first = next((n for n, record in enumerate(records) if record["valid"]), None)
    lines = [head]
    if verbose:
        settle = next((n for n, entry in enumerate(channel.log) if entry["state"] == ST_ACQ), 1) - 1
        lines.append(f"  last SETTLE job {settle}: coarse {error(channel.log[settle]['coarse'], rs, offset):+.4f}"
                     f" Rs, R3 {error(channel.log[settle]['r3'], rs, offset):+.4f} Rs, FFE "
                     f"{channel.log[settle].get('ideal', 0):.1f} dB")
        lines += window_lines(channel.log, rs, offset) + narrow_lines(channel.log, rs, offset)
    if every:
        lines += trace_lines(channel.log, rs, offset, every, span)
    lines.append(f"  {'first valid record ' + str(first) if first is not None else 'no valid record'}, "
                 f"{wrong} wrong of {valid} valid decisions, ends in {STATE_NAMES[channel.log[-1]['next']]}")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("sources", nargs="+", metavar="PREFIX:CH")
    parser.add_argument("--rate", type=float, required=True, help="Msym/s of the logged run")
    parser.add_argument("--symbols", type=int, default=50000)
    parser.add_argument("--trial", choices=sorted(TRIALS), help="trial rule in place of the controller's")
    parser.add_argument("--near", type=int, default=NEAR_STEPS,
                        help="FREQ_STEP multiples of the trial r3_near")
    parser.add_argument("--brief", action="store_true", help="one line a channel, no window trace")
    parser.add_argument("--trace", type=int, default=0, metavar="N",
                        help="print state changes, events and every N-th job")
    parser.add_argument("--span", default="0,1000000", help="first and last job of the trace")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    cases = [(text.rsplit(":", 1)[0], int(text.rsplit(":", 1)[1]), args.rate * 1e6, args.symbols,
              args.trial, args.near, not args.brief, args.trace, tuple(int(job) for job in args.span.split(",")))
             for text in args.sources]
    with Pool(min(args.jobs, 2)) as pool:
        for text in pool.imap(replay, cases):
            print(text, flush=True)


if __name__ == "__main__":
    main()
