#!/usr/bin/env python3
import argparse
import copy
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from drift_model_trace import NOMINAL_DBFS, recommended_words  # noqa: E402
from model import gen_case, monitor as monitor_model  # noqa: E402
from model.channel import HOLD_DEPTH, Channel  # noqa: E402
from model.monitor import (BURST_SHIFT, GEAR_FULL_LIMIT, LOCK_THRESHOLD, ST_TRACK,  # noqa: E402
                           X_MAX, Monitor, lock_term)
from model.constellation import outer_level  # noqa: E402

DETECTORS = ("burst", "single", "window", "drift", "lag")
LONG_SCALE = 4096  # A is 4096 times the mean error power
BURST_LIMIT = 39  # mean error powers over three jobs at the reset ratio of 3.25
EARLY_LIMIT = 26  # the same below gear GEAR_FULL_LIMIT
AFTER = 112  # symbols run after a turn
POWER_JOBS = 64  # jobs of the copy without the turn that give the error power at the turn
MOD_NAMES = {0: "QPSK", 1: "16-QAM", 3: "64-QAM", 5: "256-QAM", 7: "1024-QAM"}
STEP = Monitor.step


def geared(enabled):
    """Runs the monitor with the reference gear, or pinned at its top, where R takes its
    nominal time constant and the burst limit its nominal value from the qualification on."""
    if enabled:
        Monitor.step = STEP
        return

    def pinned(self, *args, **kwargs):
        self.gear = monitor_model.GEAR_TOP
        return STEP(self, *args, **kwargs)

    Monitor.step = pinned


class Tap:
    """Keeps, job by job, what the detectors read and what each of them flagged. A blind tap
    takes PHASE_HIT out of the events, so the channel stays in TRACK and every detector is
    seen over the whole hold-back."""

    def __init__(self, channel, blind=False):
        self.rows = []
        monitor = channel.monitor
        step = monitor.step

        def traced(decision, err, state, cfg, hit_detect, **kwargs):
            x = min(err[0] ** 2 + err[1] ** 2, X_MAX)
            before = {"lock": monitor.lock, "long": monitor.long_term, "ref": monitor.burst_ref,
                      "gear": monitor.gear,
                      "x1": monitor.recent[0], "x2": monitor.recent[1], "jobs": monitor.jobs,
                      "sum": list(monitor.window_sum), "big": list(monitor.window_big),
                      "fourth": list(monitor.window_fourth)}
            result = step(decision, err, state, cfg, hit_detect, **kwargs)
            row = {"decision": decision, "err": err, "state": state, "lock": before["lock"],
                   "long": before["long"], "ref": before["ref"], "gear": before["gear"], "x": x,
                   "sum3": x + before["x1"] + before["x2"],
                   "hit": "PHASE_HIT" in result["events"],
                   "window": window_flag(before, decision, err, x, cfg["mod"], hit_detect)}
            for name in ("burst", "single", "drift", "lag"):
                row[name] = bool(result[name])
            armed = state == ST_TRACK and before["lock"]
            if row["hit"] != (armed and any(row[name] for name in DETECTORS)):
                raise RuntimeError(f"PHASE_HIT {row['hit']} against the detectors' flags {row}")
            self.rows.append(row)
            if blind:
                result["events"].discard("PHASE_HIT")
            return result

        monitor.step = traced


def window_flag(before, decision, err, x, mod, hit_detect):
    """Flag of a fast-detector window that ends on this job, from the sums before it."""
    ratio, threshold, needed = hit_detect & 0xFF, (hit_detect >> 8) & 0xFF, (hit_detect >> 16) & 0xF
    level = outer_level(mod)
    outer = abs(decision[0]) == level or abs(decision[1]) == level
    big = outer and x > (32 * threshold) ** 2
    term = lock_term(decision, err, mod) >> 5
    bound = -(LOCK_THRESHOLD[mod] + (LOCK_THRESHOLD[mod] >> 1))
    flag = False
    for window, end in ((0, 31), (1, 15)):
        if before["jobs"] % 32 != end:
            continue
        total = before["sum"][window] + x
        count = min(before["big"][window] + int(big), 15)
        if before["fourth"][window] + term > bound and (
                (ratio and total > (ratio * before["long"]) >> 11) or (needed and count >= needed)):
            flag = True
    return flag


def clone(channel):
    """A copy of the channel without the tap of its monitor."""
    traced = channel.monitor.__dict__.pop("step", None)
    other = copy.deepcopy(channel)
    if traced is not None:
        channel.monitor.step = traced
    return other


def turned(samples, degrees):
    """Samples turned by a carrier phase step, rounded to the integer grid."""
    top = 2 ** (gen_case.ADC_W - 1) - 1
    turn = np.exp(1j * np.radians(degrees))
    value = (samples[:, 0] + 1j * samples[:, 1]) * turn
    out = np.stack([np.round(value.real), np.round(value.imag)], axis=1).astype(np.int64)
    return np.clip(out, -top - 1, top)


def locked(channel):
    return channel.monitor.lock and channel.trace[-1][1] == ST_TRACK


def judge(rows, plain, first):
    """Detectors that flag a locked TRACK job within the hold-back of the first record that
    differs from the copy without the turn, and the figures of the turn."""
    count = min(len(rows), len(plain))
    differ = next((n for n in range(count) if (rows[n]["decision"], rows[n]["err"])
                   != (plain[n]["decision"], plain[n]["err"])), None)
    if differ is None:
        return None
    span = range(differ, min(differ + HOLD_DEPTH, count))
    at = rows[differ]
    flagged = {name: any(rows[n][name] and rows[n]["state"] == ST_TRACK and rows[n]["lock"]
                         for n in span) for name in DETECTORS}
    power = np.mean([row["x"] for row in plain[:POWER_JOBS]])
    peak_sum = max(rows[n]["sum3"] for n in span)
    peak_x = max(rows[n]["x"] for n in span)
    return {"differ": differ + first, **flagged, "gear": at["gear"],
            "any": any(flagged.values()),
            "power": power,
            "ref_ratio": at["ref"] / 2 ** BURST_SHIFT / power,
            "long_ratio": at["long"] / LONG_SCALE / power,
            "sum_power": peak_sum / power, "x_power": peak_x / power,
            "sum_ref": max(rows[n]["sum3"] / max(rows[n]["ref"] / 2 ** BURST_SHIFT, 1.0)
                           for n in span),
            "x_long": max(rows[n]["x"] / max(rows[n]["long"] / LONG_SCALE, 1.0) for n in span)}


def invalidated(records, differ, start):
    """A record within the hold-back of the first one that differs was invalidated."""
    index = differ - start
    return any(record["invalidate"] for record in records[index:index + HOLD_DEPTH])


def run_case(item):
    mod, esn0, ch, gear, args = item
    geared(gear)
    rng = np.random.default_rng([args.seed, mod, int(esn0 * 10), ch])
    rs = args.rs * 1e6
    per_symbol = gen_case.FS / rs
    total = args.symbols
    signal, _, _ = gen_case.synthesize(rs, mod, total + 2 * gen_case.SPAN + 4,
                                       offset=rng.uniform(-args.offset, args.offset),
                                       phase=rng.uniform(0, 6.28), drift_ppm=args.drift,
                                       esn0=esn0, level_dbfs=NOMINAL_DBFS, delay=rng.random(),
                                       seed=int(rng.integers(1 << 30)))
    samples, _ = gen_case.quantize(signal[:int(total * gen_case.FS / rs)])
    channel = Channel(ch, channel_words(mod, rs, args))
    chunk = int(np.ceil(per_symbol))
    used = 0
    while used < len(samples) and not locked(channel):
        channel.run(samples[used:used + chunk])
        used += chunk
    if not locked(channel):
        return mod, esn0, ch, gear, None, []
    qualified = len(channel.records)
    turns = []
    degrees = [float(value) for value in args.degrees.split(",")]
    for after in map(int, args.after.split(",")):
        at = used + int((after + rng.random() * args.jitter) * per_symbol)
        end = at + int(AFTER * per_symbol)
        if end > len(samples):
            break
        base = clone(channel)
        base.run(samples[used:at])
        if not locked(base):
            turns.append({"after": after, "lost": True})
            continue
        start = len(base.records)
        plain = clone(base)
        plain_tap = Tap(plain)
        plain.run(samples[at:end])
        for angle in degrees:
            blind = clone(base)
            blind_tap = Tap(blind, blind=True)
            blind.run(turned(samples[at:end], angle))
            real = clone(base)
            Tap(real)
            real.run(turned(samples[at:end], angle))
            figures = judge(blind_tap.rows, plain_tap.rows, start)
            if figures is None:
                continue
            figures["after"] = after
            figures["degrees"] = angle
            figures["lag_records"] = figures["differ"] - qualified
            figures["invalidated"] = invalidated(real.records[start:], figures["differ"], start)
            turns.append(figures)
    return mod, esn0, ch, gear, qualified, turns


def run_quiet(item):
    """Detector flags of locked TRACK jobs in the first --quiet jobs of every lock of a channel
    without a turn. The tap is blind, so a flag does not end the lock."""
    mod, esn0, ch, gear, args = item
    geared(gear)
    rng = np.random.default_rng([args.seed, mod, int(esn0 * 10), ch])
    rs = args.rs * 1e6
    signal, _, _ = gen_case.synthesize(rs, mod, args.symbols + 2 * gen_case.SPAN + 4,
                                       offset=rng.uniform(-args.offset, args.offset),
                                       phase=rng.uniform(0, 6.28), drift_ppm=args.drift,
                                       esn0=esn0, level_dbfs=NOMINAL_DBFS, delay=rng.random(),
                                       seed=int(rng.integers(1 << 30)))
    samples, _ = gen_case.quantize(signal[:int(args.symbols * gen_case.FS / rs)])
    channel = Channel(ch, channel_words(mod, rs, args))
    tap = Tap(channel, blind=True)
    channel.run(samples)
    locks = []
    start = None
    for n, row in enumerate(tap.rows):
        counted = row["state"] == ST_TRACK and row["lock"]
        if counted and start is None:
            start = n
            locks.append({"start": n, "jobs": 0, "early_jobs": 0, "peak_ref": 0.0,
                          "peak_ref_early": 0.0, "peak_long": 0.0,
                          "power": [], "ref": [], "long": [],
                          **{name: [] for name in DETECTORS}})
        elif not counted:
            start = None
        if start is None or n - start >= args.quiet:
            continue
        lock = locks[-1]
        lock["jobs"] += 1
        burst_ratio = row["sum3"] / max(row["ref"] / 2 ** BURST_SHIFT, 1.0)
        if row["gear"] < GEAR_FULL_LIMIT:
            lock["early_jobs"] += 1
            lock["peak_ref_early"] = max(lock["peak_ref_early"], burst_ratio)
        else:
            lock["peak_ref"] = max(lock["peak_ref"], burst_ratio)
        lock["peak_long"] = max(lock["peak_long"], row["x"] / max(row["long"] / LONG_SCALE, 1.0))
        lock["power"].append(row["x"])
        lock["ref"].append(row["ref"] / 2 ** BURST_SHIFT)
        lock["long"].append(row["long"] / LONG_SCALE)
        for name in DETECTORS:
            if row[name]:
                lock[name].append(n - start)
    for lock in locks:
        lock["profile"] = []
        for first, last in zip(PROFILE_EDGES[:-1], PROFILE_EDGES[1:]):
            if lock["jobs"] >= last:
                power = np.mean(lock["power"][first:last])
                lock["profile"].append((power, np.mean(lock["ref"][first:last]) / power,
                                        np.mean(lock["long"][first:last]) / power))
        del lock["power"], lock["ref"], lock["long"]
    return mod, esn0, ch, gear, locks


def channel_words(mod, rs, args):
    words = recommended_words(mod, rs)
    if args.dwell != "recommended":
        dwell, settle = map(int, args.dwell.split(","))
        words["dwell"] = (settle << 16) | dwell
    return words


def quiet_summary(results):
    lines = []
    for (mod, esn0, gear), locks in sorted(results.items()):
        jobs = sum(lock["jobs"] for lock in locks)
        full = sum(lock["jobs"] == QUIET_JOBS[0] for lock in locks)
        counts = {name: sum(len(lock[name]) for lock in locks) for name in DETECTORS}
        early = {name: sum(sum(1 for job in lock[name] if job < 512) for lock in locks)
                 for name in DETECTORS}
        early_jobs = sum(lock["early_jobs"] for lock in locks)
        peak_ref = max((lock["peak_ref"] for lock in locks), default=0.0)
        peak_early = max((lock["peak_ref_early"] for lock in locks), default=0.0)
        peak_long = max((lock["peak_long"] for lock in locks), default=0.0)
        lines.append(
            f"{MOD_NAMES.get(mod, mod)} {esn0:g} dB gear {'on' if gear else 'off'}: {len(locks)} "
            f"locks ({full} of {QUIET_JOBS[0]} jobs), {jobs} locked TRACK jobs, flagged jobs "
            + ", ".join(f"{name} {counts[name]} ({early[name]} in the first 512)"
                        for name in DETECTORS)
            + f", largest U/(R/256) {peak_early:.1f} over {early_jobs} jobs below gear "
            f"{GEAR_FULL_LIMIT} (limit {EARLY_LIMIT}) and {peak_ref:.1f} from it on (limit "
            f"{BURST_LIMIT}), largest x/(A/4096) {peak_long:.1f}")
        for k, (first, last) in enumerate(zip(PROFILE_EDGES[:-1], PROFILE_EDGES[1:])):
            spans = [lock["profile"][k] for lock in locks if len(lock["profile"]) > k]
            if spans:
                power, ref, long = np.median(np.array(spans), axis=0)
                lines.append(f"    jobs {first} to {last - 1} of {len(spans)} locks: median error "
                             f"power P {power:.0f} LSB^2, R/256/P {ref:.2f}, A/4096/P {long:.2f}")
    return "\n".join(lines)


QUIET_JOBS = [10000]
PROFILE_EDGES = (0, 32, 64, 128, 256, 512, 1024, 2048, 4096, 8192)  # jobs after the lock


def summary(results, degrees_list, after_list):
    lines = []
    for (mod, esn0, gear), turns in sorted(results.items()):
        for after, angle in ((after, angle) for after in after_list for angle in degrees_list):
            chosen = [turn for turn in turns
                      if turn.get("degrees") == angle and turn.get("after") == after]
            if not chosen:
                continue
            caught = {name: sum(turn[name] for turn in chosen) for name in DETECTORS}
            line = (f"{MOD_NAMES.get(mod, mod)} {esn0:g} dB gear {'on' if gear else 'off'} "
                    f"{angle:+g} deg {after} symbols after the lock: {len(chosen)} turns, caught "
                    + ", ".join(f"{name} {caught[name]}" for name in DETECTORS)
                    + f", any detector {sum(turn['any'] for turn in chosen)}, records invalidated "
                    f"{sum(turn['invalidated'] for turn in chosen)}, peak U above {EARLY_LIMIT} P "
                    f"{sum(turn['sum_power'] > EARLY_LIMIT for turn in chosen)} and above "
                    f"{BURST_LIMIT} P {sum(turn['sum_power'] > BURST_LIMIT for turn in chosen)}, "
                    f"below gear {GEAR_FULL_LIMIT} at the first differing record "
                    f"{sum(turn['gear'] < GEAR_FULL_LIMIT for turn in chosen)}")
            medians = {key: np.median([turn[key] for turn in chosen])
                       for key in ("ref_ratio", "long_ratio", "sum_power", "x_power", "sum_ref",
                                   "x_long", "power", "lag_records")}
            low = {key: np.percentile([turn[key] for turn in chosen], 10)
                   for key in ("sum_power", "sum_ref")}
            high = {key: np.percentile([turn[key] for turn in chosen], 90)
                    for key in ("ref_ratio", "long_ratio")}
            line += ("\n    10th percentile of peak U/P {sum_power:.1f} and of peak U/(R/256) "
                     "{sum_ref:.1f}").format(**low)
            line += (", 90th percentile of R/256/P {ref_ratio:.2f} and of A/4096/P "
                     "{long_ratio:.2f}").format(**high)
            line += ("\n    median R/256/P {ref_ratio:.2f}, A/4096/P {long_ratio:.2f}, "
                     "peak U/P {sum_power:.1f}, peak x/P {x_power:.1f}, peak U/(R/256) "
                     "{sum_ref:.1f}, peak x/(A/4096) {x_long:.1f}, P {power:.0f} LSB^2, "
                     "first differing record {lag_records:.0f} after the lock").format(**medians)
            lines.append(line)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(
        description="Carrier phase steps on model channels a set number of symbols after their "
        "lock is qualified, with the detectors that catch them within the hold-back.")
    parser.add_argument("--cases", default="0:40,3:40", help="MOD:Es/N0 pairs")
    parser.add_argument("--channels", type=int, default=16)
    parser.add_argument("--symbols", type=int, default=12000, help="symbols of each stream")
    parser.add_argument("--after", default="200", help="symbols after the lock of each turn")
    parser.add_argument("--jitter", type=float, default=30.0, help="random symbols added")
    parser.add_argument("--degrees", default="90,-90,-80")
    parser.add_argument("--dwell", default="256,256", help="DWELL,SETTLE or recommended")
    parser.add_argument("--gear", default="on,off", help="runs with the gear on, off or both")
    parser.add_argument("--rs", type=float, default=7.0, help="Msym/s")
    parser.add_argument("--offset", type=float, default=10e3, help="largest carrier offset, Hz")
    parser.add_argument("--drift", type=float, default=20.0, help="ppm")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--turns", action="store_true", help="print every turn")
    parser.add_argument("--quiet", type=int, default=0,
                        help="count the flags in the first QUIET jobs of every lock, with no turn")
    args = parser.parse_args()
    pairs = [(int(item.split(":")[0]), float(item.split(":")[1])) for item in args.cases.split(",")]
    gears = [value == "on" for value in args.gear.split(",")]
    items = [(mod, esn0, ch, gear, args) for gear in gears for mod, esn0 in pairs
             for ch in range(args.channels)]
    results = {}
    if args.quiet:
        QUIET_JOBS[0] = args.quiet
        with Pool(args.jobs) as pool:
            for mod, esn0, ch, gear, locks in pool.imap_unordered(run_quiet, items):
                results.setdefault((mod, esn0, gear), []).extend(locks)
                flagged = " ".join(f"{name} {[lock[name] for lock in locks]}" for name in DETECTORS
                                   if any(lock[name] for lock in locks))
                print(f"MOD {mod} {esn0:g} dB channel {ch} gear {'on' if gear else 'off'}: locks at "
                      f"{[lock['start'] for lock in locks]}, {flagged or 'no flag'}", flush=True)
        print(quiet_summary(results))
        return
    with Pool(args.jobs) as pool:
        for mod, esn0, ch, gear, qualified, turns in pool.imap_unordered(run_case, items):
            results.setdefault((mod, esn0, gear), []).extend(
                turn for turn in turns if not turn.get("lost"))
            lost = sum(1 for turn in turns if turn.get("lost"))
            print(f"MOD {mod} {esn0:g} dB channel {ch} gear {'on' if gear else 'off'}: "
                  f"qualified at job {qualified}, {len(turns) - lost} turns, {lost} locks lost "
                  "before the turn", flush=True)
            for turn in turns:
                if args.turns and not turn.get("lost"):
                    print("    {degrees:+g} deg at record {differ}, gear {gear}: caught by "
                          "{names}, R/256/P {ref_ratio:.2f}, A/4096/P {long_ratio:.2f}, "
                          "P {power:.0f}, peak U/P {sum_power:.1f}, peak x/P {x_power:.1f}, "
                          "peak U/(R/256) {sum_ref:.1f}, peak x/(A/4096) {x_long:.1f}".format(
                              names=" ".join(name for name in DETECTORS if turn[name]) or "none",
                              **turn))
    print(summary(results, [float(value) for value in args.degrees.split(",")],
                  [int(value) for value in args.after.split(",")]))


if __name__ == "__main__":
    main()
