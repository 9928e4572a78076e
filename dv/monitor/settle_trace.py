#!/usr/bin/env python3
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import gen_case, monitor as monitor_model  # noqa: E402
from model import recovery as recovery_model  # noqa: E402
from model.channel import HOLD_DEPTH, Channel  # noqa: E402
from model.monitor import ST_TRACK, U32, X_MAX, decibels, mer_reference  # noqa: E402

# STUDY RULES
RULE = {"name": "none", "floor": 1024, "fraction": 2, "span": 8, "rise": 1.0, "where": "both"}
RULE_HELP = (
    "none, floor[:FLOOR], ratio[:F] or rise[:N:X]. Every rule but floor runs without the "
    "qualification floor that the model has. With floor a DWELL below FLOOR acts as "
    "FLOOR for qualification. With ratio R runs from TRACK entry with its nominal time "
    "constant, and qualification also needs T / 64 >= (1 - 2^-F) R / 256. With rise the MER "
    "is sampled every 2^N jobs in TRACK, and qualification also needs the last sample to be "
    "less than X dB above the one before.")

ORIGINAL_STEP = monitor_model.Monitor.step
ORIGINAL_DECIDE = recovery_model.Recovery.decide
QUALIFY_LINE = ("elif state == ST_TRACK and not self.qualified and self.count >= qualify_dwell and "
                "\\\n                self.converged(eq_phase, mod):")
QUALIFY_STUDY = ("elif state == ST_TRACK and not self.qualified and self.count >= qualify_dwell and "
                 "\\\n                self.converged(eq_phase, mod) and inputs.get(\"settled\", True):")


def study_decide():
    """The controller's decide with the qualification row gated by the study rule."""
    with open(recovery_model.__file__) as handle:
        source = handle.read()
    if source.count(QUALIFY_LINE) != 1:
        raise RuntimeError("qualification row of the controller not found")
    space = {"__name__": "model.recovery_study"}
    code = compile(source.replace(QUALIFY_LINE, QUALIFY_STUDY), recovery_model.__file__, "exec")
    exec(code, space)
    return space["Recovery"].decide, space


STUDY_DECIDE, STUDY_SPACE = study_decide()


def decide(self, pair, inputs, cfg, eq_phase, mod):
    link = getattr(self, "link", None)
    if link is not None:
        inputs = dict(inputs, settled=link.settled)
    return STUDY_DECIDE(self, pair, inputs, cfg, eq_phase, mod)


def step(self, decision, err, state, cfg, hit_detect, runaway=False, reinit=False):
    """The monitor's job with the study rule on its lock bit."""
    if reinit or not hasattr(self, "settled"):
        self.settled = RULE["name"] in ("none", "floor")
        self.was_track = False
        self.snapshot = None
    track = state == ST_TRACK
    x = min(err[0] ** 2 + err[1] ** 2, X_MAX)
    average = self.average - (self.average >> 6) + x
    ref_before, x2_before, lock_before = self.burst_ref, self.recent[1], self.lock
    continued = track and self.was_track and not reinit
    running = continued and not lock_before

    # Settled verdict on this job
    name = RULE["name"]
    if name == "ratio":
        reference = ref_before if continued else min(self.average << 2, U32)
        self.settled = track and (average << 2) >= reference - (reference >> RULE["fraction"])
    elif name == "rise":
        if not track or reinit:
            self.settled, self.snapshot = False, None
        else:
            span = (1 << RULE["span"]) - 1
            if self.jobs & span == span:
                mer = max(mer_reference(cfg["mod"]) - decibels(max(average - 32, 0)), 0)
                if self.snapshot is not None:
                    self.settled = mer - self.snapshot < round(256 * RULE["rise"])
                self.snapshot = mer

    dwell = max(cfg["dwell"], 1)
    if name == "floor":
        dwell = max(dwell, RULE["floor"])
    if RULE["where"] == "controller":
        dwell = max(cfg["dwell"], 1)
    elif not self.settled:
        dwell = 1 << 17  # beyond the saturated count
    result = ORIGINAL_STEP(self, decision, err, state, dict(cfg, dwell=dwell), hit_detect,
                           runaway=runaway, reinit=reinit)

    # R runs with its nominal time constant in TRACK before the lock under the ratio rule
    if name == "ratio" and running:
        leaving = min(x2_before, ref_before >> monitor_model.BURST_CLIP_SHIFT)
        self.burst_ref = min(ref_before - (ref_before >> monitor_model.BURST_SHIFT) + leaving, U32)
    self.was_track = track
    return result


def channel_init(self, ch, words, globals_=None):
    CHANNEL_INIT(self, ch, words, globals_)
    self.recovery.link = self.monitor


CHANNEL_INIT = Channel.__init__
monitor_model.Monitor.step = step
recovery_model.Recovery.decide = decide
Channel.__init__ = channel_init

import lock_turn_trace as trace  # noqa: E402  (takes the study step as its own)

MOD_NAMES = trace.MOD_NAMES
LATENCY = 76  # puts the step about 290 records after LOCK, as in toprec_hit90_early_40db
RUN = 150


def set_rule(text, where="both"):
    parts = text.split(":")
    RULE["where"] = where
    RULE["name"] = parts[0]
    if parts[0] == "floor" and len(parts) > 1:
        RULE["floor"] = int(parts[1])
    if parts[0] == "ratio" and len(parts) > 1:
        RULE["fraction"] = int(parts[1])
    if parts[0] == "rise" and len(parts) > 1:
        RULE["span"], RULE["rise"] = int(parts[1]), float(parts[2])
    floor = RULE["floor"] if parts[0] == "floor" else 1
    STUDY_SPACE["QUALIFY_FLOOR"] = floor
    monitor_model.QUALIFY_FLOOR = 1 if where == "controller" else floor


def stream(mod, esn0, ch, args):
    rng = np.random.default_rng([args.seed, mod, int(esn0 * 10), ch])
    rs = args.rs * 1e6
    signal, _, _ = gen_case.synthesize(rs, mod, args.symbols + 2 * gen_case.SPAN + 4,
                                       offset=rng.uniform(-args.offset, args.offset),
                                       phase=rng.uniform(0, 6.28), drift_ppm=args.drift,
                                       esn0=esn0, level_dbfs=trace.NOMINAL_DBFS, delay=rng.random(),
                                       seed=int(rng.integers(1 << 30)))
    samples, _ = gen_case.quantize(signal[:int(args.symbols * gen_case.FS / rs)])
    return rng, samples


def qualified(channel):
    return bool(channel.records) and channel.records[-1]["valid"] and channel.monitor.lock


def track_entry(channel, index):
    """Record of the TRACK entry of the attempt that qualified on record index."""
    n = index
    while n > 0 and channel.trace[n - 1][0] == ST_TRACK:
        n -= 1
    return n


def run_to(channel, samples, used, chunk, done):
    while used < len(samples) and not done(channel):
        channel.run(samples[used:used + chunk])
        used += chunk
    return used


def output_run(records, first):
    """Valid records in a row from first on that have left the hold-back."""
    left = len(records) - HOLD_DEPTH
    run = 0
    for n in range(first, left):
        blocked = any(record["invalidate"] for record in records[n:n + HOLD_DEPTH + 1])
        if records[n]["valid"] and not blocked:
            run += 1
        else:
            run = 0
    return run


def run_case(item):
    mod, esn0, ch, args = item
    set_rule(args.rule, args.where)
    rng, samples = stream(mod, esn0, ch, args)
    rs = args.rs * 1e6
    per_symbol = gen_case.FS / rs
    chunk = int(np.ceil(per_symbol))
    channel = Channel(ch, trace.channel_words(mod, rs, args))
    monitor_at = None

    def done(chan):
        nonlocal monitor_at
        if monitor_at is None and chan.monitor.lock:
            monitor_at = len(chan.records) - 1
        return qualified(chan)

    used = run_to(channel, samples, 0, chunk, done)
    info = {"mod": mod, "esn0": esn0, "ch": ch, "turns": []}
    if not qualified(channel):
        info["qualified"] = None
        return info
    first = next(n for n in range(len(channel.records) - 1, -1, -1)
                 if not channel.records[n - 1]["valid"] or n == 0)
    entry = track_entry(channel, first)
    info.update(qualified=first, entry=entry, wait=first - entry, monitor=monitor_at,
                attempts=sum(1 for n in range(1, first + 1)
                             if channel.trace[n][0] == ST_TRACK
                             and channel.trace[n - 1][0] != ST_TRACK))
    if args.no_steps:
        return info
    degrees = [float(value) for value in args.degrees.split(",")]
    places = [("run150", None)]
    places += [("after", int(value)) for value in args.after.split(",") if value]
    for place, after in places:
        base = trace.clone(channel)
        if place == "run150":
            target = None

            def reached(chan):
                nonlocal target
                if target is None and output_run(chan.records, first) >= RUN:
                    target = len(chan.records) + LATENCY
                return target is not None and len(chan.records) >= target
            at = run_to(base, samples, used, chunk, reached) + int(rng.random() * per_symbol)
            base = trace.clone(channel)
            base.run(samples[used:at])
        else:
            at = used + int((after + rng.random() * args.jitter) * per_symbol)
            base.run(samples[used:at])
        end = at + int(trace.AFTER * per_symbol)
        if end > len(samples):
            break
        if not (base.records[-1]["valid"] and base.monitor.lock):
            info["turns"].append({"place": place, "lost": True})
            continue
        start = len(base.records)
        plain = trace.clone(base)
        plain_tap = trace.Tap(plain)
        plain.run(samples[at:end])
        for angle in degrees:
            blind = trace.clone(base)
            blind_tap = trace.Tap(blind, blind=True)
            blind.run(trace.turned(samples[at:end], angle))
            real = trace.clone(base)
            trace.Tap(real)
            real.run(trace.turned(samples[at:end], angle))
            figures = trace.judge(blind_tap.rows, plain_tap.rows, start)
            if figures is None:
                continue
            figures.update(place=place, degrees=angle, lag_records=figures["differ"] - first,
                           invalidated=trace.invalidated(real.records[start:], figures["differ"],
                                                         start))
            info["turns"].append(figures)
    return info


def summary(results, args):
    lines = []
    for (mod, esn0), infos in sorted(results.items()):
        done = [info for info in infos if info["qualified"] is not None]
        waits = [info["wait"] for info in done]
        starts = [info["qualified"] for info in done]
        apart = [info["qualified"] - info["monitor"] for info in done
                 if info["monitor"] is not None]
        lines.append(
            f"{MOD_NAMES.get(mod, mod)} {esn0:g} dB rule {args.rule} ({args.where}): "
            f"{len(done)} of {len(infos)} "
            f"qualified within {args.symbols} symbols, TRACK entry to qualification median "
            f"{np.median(waits) if waits else float('nan'):.0f} largest {max(waits, default=0)}, "
            f"first valid record median {np.median(starts) if starts else float('nan'):.0f} "
            f"largest {max(starts, default=0)}, attempts largest "
            f"{max((info['attempts'] for info in done), default=0)}, controller after monitor "
            f"{min(apart, default=0)} to {max(apart, default=0)} records")
        turns = [turn for info in done for turn in info["turns"] if not turn.get("lost")]
        lost = sum(1 for info in done for turn in info["turns"] if turn.get("lost"))
        if lost:
            lines.append(f"    {lost} locks lost before the step")
        for place in ("run150", "after"):
            for angle in [float(value) for value in args.degrees.split(",")]:
                chosen = [turn for turn in turns if turn["place"] == place
                          and turn["degrees"] == angle]
                if not chosen:
                    continue
                lags = [turn["lag_records"] for turn in chosen]
                missed = [turn for turn in chosen if not turn["any"]]
                lines.append(
                    f"    {place} {angle:+g} deg: {len(chosen)} steps, "
                    f"caught {len(chosen) - len(missed)}"
                    f" (burst {sum(turn['burst'] for turn in chosen)}), invalidated "
                    f"{sum(turn['invalidated'] for turn in chosen)}, "
                    f"step {min(lags)} to {max(lags)} "
                    f"records after the first valid one, median R/256/P "
                    f"{np.median([turn['ref_ratio'] for turn in chosen]):.2f}, misses peak U/P "
                    + (", ".join(f"{turn['sum_power']:.1f}" for turn in missed) or "-"))
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(
        description="Qualification rules that wait for the error power to settle, with the time "
        "to the first valid record and carrier phase steps early in the lock.")
    parser.add_argument("--rule", default="none", help=RULE_HELP)
    parser.add_argument("--where", default="both", choices=("both", "controller"),
                        help="qualifications that take the rule, the monitor's lock bit keeping "
                        "the present rule with controller")
    parser.add_argument("--cases", default="0:40,3:40", help="MOD:Es/N0 pairs")
    parser.add_argument("--channels", type=int, default=32)
    parser.add_argument("--symbols", type=int, default=14000, help="symbols of each stream")
    parser.add_argument("--after", default="200", help="symbols after qualification of each step")
    parser.add_argument("--jitter", type=float, default=30.0, help="random symbols added")
    parser.add_argument("--degrees", default="90,-90,-80")
    parser.add_argument("--dwell", default="256,256", help="DWELL,SETTLE or recommended")
    parser.add_argument("--no-steps", action="store_true", help="time to qualification only")
    parser.add_argument("--rs", type=float, default=7.0, help="Msym/s")
    parser.add_argument("--offset", type=float, default=10e3, help="largest carrier offset, Hz")
    parser.add_argument("--drift", type=float, default=20.0, help="ppm")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--turns", action="store_true", help="print every step")
    args = parser.parse_args()
    set_rule(args.rule, args.where)
    pairs = [(int(item.split(":")[0]), float(item.split(":")[1])) for item in args.cases.split(",")]
    items = [(mod, esn0, ch, args) for mod, esn0 in pairs for ch in range(args.channels)]
    results = {}
    with Pool(args.jobs) as pool:
        for info in pool.imap_unordered(run_case, items):
            results.setdefault((info["mod"], info["esn0"]), []).append(info)
            print(f"MOD {info['mod']} {info['esn0']:g} dB channel {info['ch']}: first valid record "
                  f"{info['qualified']}, TRACK entry {info.get('entry')}, monitor lock "
                  f"{info.get('monitor')}, {len(info['turns'])} steps", flush=True)
            if args.turns:
                for turn in info["turns"]:
                    if turn.get("lost"):
                        continue
                    print("    {place} {degrees:+g} deg at record {differ}: caught {any}, "
                          "R/256/P {ref_ratio:.2f}, P {power:.0f}, peak U/P {sum_power:.1f}, "
                          "peak U/(R/256) {sum_ref:.1f}".format(**turn))
    print(summary(results, args))


if __name__ == "__main__":
    main()
