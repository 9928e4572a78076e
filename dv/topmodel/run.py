#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import random
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

from model import gen_case  # noqa: E402
from model.eq import EQ_GATED, EQ_GATED_DFE, EQ_MMA  # noqa: E402
from model.channel import (FREQ_LIMIT_RESET, GLOBAL_RESET, WORDS, Channel, hold_back,  # noqa: E402
                           pack_record, unpack_record)
from model.recovery import (EVENTS, HELD_FULL, HELD_TRACK_OFF, HELD_TRACK_ON, ST_ACQ,  # noqa: E402
                            ST_SETTLE, ST_TRACK, STATE_NAMES)
from model.sched import CMD_RESTART, CMD_TRACK_OFF, CMD_TRACK_ON  # noqa: E402

CPD_PROFILE = 0x16440C81  # recommended for a CPD channel, the PROFILE1 reset value
NOMINAL_DBFS = 20 * math.log10(400 / 2048)  # the harness's nominal input level
# Per-channel words at their reset values, the recommended settings
RECOMMENDED = {"tau": 0, "ring_w": 0, "mer_thr": 0, "dwell": 0x10000400, "timeout": 0x92009C40,
               "freq_step": 0x04000000, "freq_window": 0x08000000, "freq_limit": FREQ_LIMIT_RESET,
               "scurve_phase": 0, "los": 0x00100000, "occ": 0x00000010}
RATES = (1.0, 1.75, 2.5, 3.6, 5.0, 6.952, 7.0, 4.2)  # Msym/s
TB_LIST = os.path.join("dv", "topmodel", "tb.f")
STATUS_NAMES = ("STATE", "MER", "COARSE_FREQ", "LOOP_FREQ", "DET_SYMBOLS", "DET_ACTIVE",
                "DET_SUM", "DET_SUMSQ_LO", "DET_SUMSQ_HI", "SLIPS", "RELOCKS", "OCCUPANCY")
STATUS_KEYS = ("state", "mer", "coarse_freq", "loop_freq", "det_symbols", "det_active",
               "det_sum", "det_sumsq_lo", "det_sumsq_hi", "slips", "relocks", "occupancy")
FIELDS = ("eq_i", "eq_q", "dec_i", "dec_q", "err_i", "err_q", "ch", "valid", "carrier_lock",
          "timing_lock", "eq_dd", "gap", "cycle_slip", "quad_jump", "reserved")


# CASES

def carrier_units(hz, rs):
    return round(2**32 * hz / rs) & 0xFFFFFFFF


def decibels(db):
    return round(db * 256) & 0xFFFF


def plan_channel(ch, args, rng):
    """Signal and register words of one channel.

    Short settle, dwell and timeout values make a short run pass through
    every state, including timeouts, escalations and qualified TRACK.
    """
    rs = RATES[ch % len(RATES)] * 1e6
    mod = (ch + ch // 8) % 8
    los = ch in args.los_channels
    rolloff, offset = rng.choice((0.12, 0.15, 0.2)), rng.uniform(-0.02, 0.02) * rs
    phase, drift, esn0 = rng.uniform(0, 6.28), rng.uniform(-100, 100), rng.uniform(24, 40)
    level, delay = rng.uniform(-15, -10), rng.random()
    echo = None
    if ch in args.echo_start:
        # The echo-from-the-start case at the recommended settings, with the phase and timing
        # offset of the draws above
        delay_symbols, gain, degrees, offset_khz, rate, mod = args.echo_start[ch]
        rs, esn0 = rate * 1e6, args.echo_esn0
        rolloff, offset, drift, level = 0.15, offset_khz * 1e3, 0.0, NOMINAL_DBFS
        if gain:
            echo = (gain * complex(math.cos(math.radians(degrees)),
                                   math.sin(math.radians(degrees))), delay_symbols)
    plan, inc = gen_case.rate_words(rs)
    symbols = int(args.samples * rs / gen_case.FS) + 2 * gen_case.SPAN + 4
    signal, _, _ = gen_case.synthesize(
        rs, mod, symbols, rolloff=rolloff, offset=offset, phase=phase, drift_ppm=drift, esn0=esn0,
        level_dbfs=level, delay=delay, seed=args.seed * 1000 + ch,
        dropout=(args.samples // 2, 600) if los else None, level_steps=args.level_steps.get(ch, ()),
        echo=echo)
    samples, _ = gen_case.quantize(signal[:args.samples])

    if args.long:
        settle, dwell, timeout, failures = 4096, 3072, 40000, 3
        mer_lock, mer_loss = 22.0, 18.0
    elif args.early_lock:
        # A starved first attempt raises events and the next one qualifies at once
        settle, dwell, timeout, failures = 16, 4, 0, 0
        mer_lock, mer_loss = 6.0, 0.0
    else:
        settle = rng.choice((64, 128, 200))
        dwell = rng.choice((4, 16, 64))
        timeout = rng.choice((150, 400, 1000))
        failures = rng.choice((0, 2, 3))
        mer_lock = rng.uniform(8, 26)
        mer_loss = mer_lock - rng.uniform(2, 8)
        if ch % 3 == 0 and args.loss_above_lock:
            mer_loss = mer_lock + 2.0
    first_timeout = 0 if ch in args.untimed_channels else timeout
    # A lock window must fit wholly in NARROW before TRACK, so these channels settle long
    # enough for the coarse estimate and run without a timeout
    if ch in args.track_channels:
        settle, dwell, first_timeout = args.track_settle, args.track_dwell, 0
    acq_det = 2 if ch % 5 == 4 else 0
    profile = ch % 4
    if ch in args.cpd_channels:
        acq_det, profile = 1, 3
    tau = 0
    if ch in args.starve_channels or args.early_lock:
        tau = 0xFFFF  # beyond every point, so the detector starves
    words = {
        "cfg": 1 | (mod << 1) | (plan << 4) | (profile << 6) | (acq_det << 8),
        "nco_inc": inc,
        "tau": tau | (tau << 16),
        "ring_w": args.ring_w.get(ch, 0),
        "mer_thr": 0 if ch in args.mer_default else (decibels(mer_loss) << 16) | decibels(mer_lock),
        "dwell": (settle << 16) | dwell,
        "timeout": (failures << 28) | (rng.choice((0, 1, 2)) << 24) | first_timeout,
        "freq_step": carrier_units(rs / 64, rs),
        "freq_window": carrier_units(rs / rng.choice((8, 16, 32)), rs),
        "freq_limit": FREQ_LIMIT_RESET,
        "scurve_phase": 0,
        "los": 16 if los else 0,
        "occ": (rng.choice((0, 48, 128)) << 8) | rng.choice((10, 16)),
    }
    if ch in args.echo_start:
        # LOS by timeout shows in status only, after the last sample, so it is off as elsewhere
        words = dict(RECOMMENDED, cfg=1 | (mod << 1) | (plan << 4), nco_inc=inc, los=0)
        if ch in args.echo_dwell:
            words["dwell"] = (args.echo_dwell[ch][0] << 16) | args.echo_dwell[ch][1]
    return {"ch": ch, "words": words, "samples": samples, "rs": rs, "mod": mod, "esn0": esn0,
            "offset": offset, "level_steps": args.level_steps.get(ch, ())}


def plan_cases(args, folder):
    rng = random.Random(args.seed)
    globals_ = dict(GLOBAL_RESET)
    if not args.recommended:
        globals_["stats_window"] = args.stats_window
    if args.eq_diverge is not None:
        globals_["eq_diverge"] = args.eq_diverge
    if args.agc_track is not None:
        globals_["agc_track"] = args.agc_track
    if args.agc_loop is not None:
        globals_["agc_loop"] = args.agc_loop
    if args.eq_anchor is not None:
        globals_["eq_anchor"] = args.eq_anchor
    if args.eq_phase is not None:
        globals_["eq_phase"] = args.eq_phase
    if not args.recommended:
        globals_["profiles"] = (0x12330861, 0x12330820, 0x1A4520C3, 0x12330861)
    if args.cpd_channels:
        globals_["profiles"] = globals_["profiles"][:3] + (CPD_PROFILE,)
    cases = [plan_channel(ch, args, rng) for ch in args.channels]
    write_cases(cases, globals_, folder)
    return cases, globals_


def write_cases(cases, globals_, folder):
    with open(os.path.join(folder, "cases.txt"), "w") as handle:
        handle.write(" ".join(f"{globals_[name]:08x}" for name in
                              ("stats_window", "timing_loop", "eq_step", "eq_diverge", "agc_loop",
                               "hit_detect", "agc_track")))
        handle.write(" " + " ".join(f"{word:08x}" for word in globals_["profiles"]))
        handle.write(" " + " ".join(f"{globals_[name]:08x}" for name in
                                    ("eq_anchor", "level_step", "eq_phase")) + "\n")
        for case in cases:
            path = os.path.join(folder, f"ch{case['ch']:02d}.hex")
            with open(path, "w") as samples:
                samples.write("\n".join(f"{word:08x}" for word in gen_case.tdata(case["samples"])))
                samples.write("\n")
            handle.write(f"{case['ch']} " + " ".join(f"{case['words'][name]:08x}" for name in WORDS)
                         + f" {path}\n")


# COMMAND GAPS

GAP_REQUEST = {"loss": HELD_TRACK_OFF, "off": HELD_TRACK_OFF, "restart": HELD_FULL}
MER_LOSS_ALWAYS = 0xFF00  # 255 dB, so the first TRACK job loses lock


def trace_channel(item):
    case, globals_ = item
    channel = Channel(case["ch"], case["words"], globals_)
    channel.run(case["samples"])
    return case["ch"], channel.trace


def track_entry(trace):
    """Record of the first entry into TRACK and the SETTLE job that started its attempt."""
    for n, (before, after, _) in enumerate(trace):
        if after == ST_TRACK and before != ST_TRACK:
            start = max(m for m in range(n) if trace[m][:2] == (ST_SETTLE, ST_ACQ))
            return n, start
    return None, None


def place_gaps(cases, globals_, gaps, jobs):
    """Words that make each named channel request its next command k pairs after track on.

    A first model run finds the channel's TRACK entry. Loss of lock (k = 1) comes
    from a MER_LOSS that no MER reaches. For the others the attempt timeout, no
    longer doubled, expires on the job k after the entry, with escalation after
    one failure for a restart and without escalation for a track off.
    """
    planned = [case for case in cases if case["ch"] in gaps]
    with multiprocessing.Pool(jobs) as pool:
        traces = dict(pool.imap_unordered(trace_channel, [(case, globals_) for case in planned]))
    for case in planned:
        ch = case["ch"]
        k, action = gaps[ch]
        entry, start = track_entry(traces[ch])
        if entry is None:
            fail(f"channel {ch} does not reach TRACK, so no command gap can be placed")
        words = case["words"]
        if action == "loss":
            words["mer_thr"] = (MER_LOSS_ALWAYS << 16) | (words["mer_thr"] & 0xFFFF)
            words["timeout"] = 0
        else:
            words["timeout"] = (int(action == "restart") << 28) | (entry + k - start)
        case["gap"] = (entry, k, action)
        print(f"channel {ch:2d}: TRACK entry on record {entry}, {action} requested {k} pairs later")


def check_gaps(cases, models):
    """Each gap channel must request track on and then its command exactly k pairs later."""
    errors = 0
    for case in cases:
        if "gap" not in case:
            continue
        entry, k, action = case["gap"]
        # A sample-side restart in SETTLE can come before the track on
        requests = [request for request in models[case["ch"]]["requests"] if request[0] >= entry]
        want = [(entry, HELD_TRACK_ON), (entry + k, GAP_REQUEST[action])]
        sent = [(record, command["kind"]) for record, command in models[case["ch"]]["commands"]
                if entry <= record <= entry + k + 8]
        if requests[:2] != want:
            print(f"    channel {case['ch']}: requests {requests[:2]}, planned {want}")
            errors += 1
        else:
            print(f"channel {case['ch']:2d}: track on requested on record {entry} and {action} "
                  f"{k} pairs later, sent on records {', '.join(str(record) for record, _ in sent)}")
    return errors


def check_level_steps(cases, models):
    """Each channel given a level step must raise LEVEL_STEP in the model."""
    errors = 0
    for case in cases:
        steps = case.get("level_steps")
        if not steps:
            continue
        model = models[case["ch"]]
        if not model["sticky"] >> EVENTS.index("LEVEL_STEP") & 1:
            print(f"    channel {case['ch']}: no LEVEL_STEP in the model after its level step")
            errors += 1
        else:
            print(f"channel {case['ch']:2d}: level step of {steps[0][1]:+.0f} dB at sample "
                  f"{steps[0][0]}, states {path_text(model['path'])}")
    return errors


def run_filter(cases, channels):
    return [case for case in cases if case["ch"] in channels]


# SIMULATION

def simulate(args, folder, name, cases):
    """Runs the bench on the cases, returns the sink log and the bench log."""
    cases_file = os.path.join(folder, f"{name}_cases.txt")
    with open(os.path.join(folder, "cases.txt")) as handle:
        lines = handle.readlines()
    keep = {case["ch"] for case in cases}
    with open(cases_file, "w") as handle:
        handle.write(lines[0])
        handle.writelines(line for line in lines[1:] if int(line.split()[0]) in keep)
    log = os.path.join(folder, f"{name}.log")
    sink_log = os.path.join(folder, f"{name}_records.log")
    build = os.path.join(ROOT, "build", "tests", "topmodel", "bench")
    command = ["dv/vsim", "tb_topmodel", TB_LIST, build, f"+cases={cases_file}", f"+status_log={log}",
               f"+sink_log={sink_log}", f"+ready_low={args.ready_low}",
               f"+sink_seed={args.seed}", f"+max_cycles={args.max_cycles}"]
    env = dict(os.environ, SEED=str(args.seed))
    return subprocess.Popen(command, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True), log, sink_log


def finish(process, title):
    output, _ = process.communicate()
    print(f"--- {title}")
    print(output.strip())
    if process.returncode != 0 or "FAIL" in output or "PASS tb_topmodel" not in output:
        fail(f"the {title} simulation stopped")


def read_logs(log, sink_log):
    records, status, sticky, delivered = {}, {}, {}, {}
    with open(sink_log) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) < 2:
                continue
            word = int(parts[1], 16)
            records.setdefault((word >> 76) & 0x1F, []).append(word)
    with open(log) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "T":
                status.setdefault(int(parts[1]), {})[STATUS_KEYS[int(parts[2])]] = int(parts[3], 16)
            elif parts[0] == "K":
                sticky[int(parts[1])] = int(parts[2], 16)
            elif parts[0] == "D":
                delivered[int(parts[1])] = int(parts[2])
    return records, status, sticky, delivered


# MODEL

def model_channel(item):
    case, globals_ = item
    start = time.time()
    channel = Channel(case["ch"], case["words"], globals_)
    modes = {}
    control = channel.recovery.control

    def counted(*args, **kwargs):
        ctl = control(*args, **kwargs)
        modes[ctl["eq_mode"]] = modes.get(ctl["eq_mode"], 0) + 1
        return ctl

    channel.recovery.control = counted
    decide = channel.recovery.decide
    recentred = []

    def noted(*args, **kwargs):
        out = decide(*args, **kwargs)
        if out["recentre"]:
            recentred.append(len(channel.trace))
        return out

    channel.recovery.decide = noted
    channel.run(case["samples"])
    records = hold_back(channel.records)
    path, last = [], None
    for number, (_, after, _) in enumerate(channel.trace):
        if after != last:
            path.append((number, after))
        last = after
    return {"ch": case["ch"], "records": [pack_record(r) for r in records],
            "raw_valid": sum(r["valid"] for r in channel.records),
            "status": channel.status, "sticky": channel.sticky, "path": path,
            "commands": channel.commands, "requests": channel.requests,
            "collision": channel.collision, "modes": modes, "recentred": recentred,
            "seconds": time.time() - start}


def run_models(cases, globals_, jobs):
    with multiprocessing.Pool(jobs) as pool:
        return {result["ch"]: result for result in
                pool.imap_unordered(model_channel, [(case, globals_) for case in cases])}


# COMPARISON

def first_difference(expected, seen):
    for index, (want, have) in enumerate(zip(expected, seen)):
        if want != have:
            want_fields, have_fields = unpack_record(want), unpack_record(have)
            for name in FIELDS:
                if want_fields[name] != have_fields[name]:
                    return index, name, want_fields[name], have_fields[name]
    if len(expected) != len(seen):
        return min(len(expected), len(seen)), "count", len(expected), len(seen)
    return None


def path_text(path, upto=None):
    steps = [f"{STATE_NAMES[state]}@{number}" for number, state in path
             if upto is None or number <= upto]
    return " ".join(steps[-8:])


def mode_text(modes):
    """Jobs of the multimodulus phase, where there are any."""
    jobs = [modes.get(EQ_MMA, 0), modes.get(EQ_GATED_DFE, 0)]
    return f", {jobs[0]} EQ_MMA and {jobs[1]} EQ_GATED_DFE jobs" if any(jobs) else ""


def command_text(commands):
    kinds = [command["kind"] for _, command in commands]
    return ", ".join(f"{kinds.count(kind)} {name}" for kind, name in
                     ((CMD_RESTART, "restart"), (CMD_TRACK_ON, "track on"), (CMD_TRACK_OFF, "track off")))


def compare_model(cases, models, records, status, sticky, delivered):
    errors = 0
    for case in cases:
        ch = case["ch"]
        model = models[ch]
        seen = records.get(ch, [])
        expected = model["records"]
        valid = sum((word >> 81) & 1 for word in seen)
        print(f"channel {ch:2d}: {case['rs'] / 1e6:.3f} Msym/s, mod {case['mod']}, "
              f"Es/N0 {case['esn0']:.1f} dB, offset {case['offset'] / 1e3:.1f} kHz, "
              f"{delivered.get(ch, 0)} samples, {len(seen)} records ({len(expected)} expected, "
              f"{valid} valid out, {model['raw_valid']} valid before the hold-back), "
              f"commands {command_text(model['commands'])}, states {path_text(model['path'])}"
              + mode_text(model["modes"]))
        if delivered.get(ch) != len(case["samples"]):
            print(f"    channel {ch}: {delivered.get(ch)} samples delivered, "
                  f"{len(case['samples'])} in the case")
            errors += 1
            continue

        if model["collision"] is not None:
            print(f"    channel {ch}: the command of record {model['collision']} found the "
                  "sample side's slot occupied in the model")
            errors += 1
        difference = first_difference(expected, seen)
        if difference:
            index, field, want, have = difference
            print(f"    mismatch: channel {ch}, record {index}, field {field}: expected {want}, "
                  f"seen {have}; model states up to it {path_text(model['path'], index)}")
            errors += 1
            continue
        for key, name in zip(STATUS_KEYS, STATUS_NAMES):
            want, have = model["status"][key], status.get(ch, {}).get(key)
            if want != have:
                print(f"    mismatch: channel {ch}, status {name}: expected 0x{want:08x}, "
                      f"seen 0x{have:08x}")
                errors += 1
                break
        else:
            if model["sticky"] != sticky.get(ch):
                print(f"    mismatch: channel {ch}, STICKY: expected 0x{model['sticky']:04x} "
                      f"({event_names(model['sticky'])}), seen 0x{sticky.get(ch, 0):04x} "
                      f"({event_names(sticky.get(ch, 0))})")
                errors += 1
    return errors


def valid_compared(cases, models, records):
    """Valid records that match the model, up to each channel's first difference."""
    count = 0
    for case in cases:
        for want, have in zip(models[case["ch"]]["records"], records.get(case["ch"], [])):
            if want != have:
                break
            count += (want >> 81) & 1
    return count


def check_valid(cases, models, records, least):
    """The run must compare at least the number of valid records that its purpose needs."""
    count = valid_compared(cases, models, records)
    if count < least:
        print(f"    {count} valid records compared, fewer than the {least} required")
        return 1
    print(f"{count} valid records compared, at least {least} required")
    return 0


def tracking_channels(models):
    return sorted(ch for ch, model in models.items()
                  if any(state == ST_TRACK for _, state in model["path"]))


def event_summary(models):
    counts = [sum(1 for model in models.values() if model["sticky"] >> bit & 1)
              for bit in range(len(EVENTS))]
    tracking = tracking_channels(models)
    valid = sum(sum((word >> 81) & 1 for word in model["records"]) for model in models.values())
    return (f"{len(tracking)} channels reach TRACK ({', '.join(map(str, tracking)) or 'none'}), "
            f"{valid} valid records, "
            "sticky events on "
            + ", ".join(f"{name} {count}" for name, count in zip(EVENTS, counts) if count))


def event_names(word):
    return " ".join(name for bit, name in enumerate(EVENTS) if word >> bit & 1) or "none"


def compare_alone(channels, records, alone_records):
    errors = 0
    for ch in channels:
        difference = first_difference(records.get(ch, []), alone_records.get(ch, []))
        if difference:
            index, field, among, alone = difference
            print(f"    alone against 32: channel {ch}, record {index}, field {field}: "
                  f"{among} among 32, {alone} alone")
            errors += 1
        else:
            print(f"channel {ch:2d} alone: {len(alone_records.get(ch, []))} records, "
                  "bit-identical to the run among 32")
    return errors


def check_phases(mma, gated, models):
    """The channels named run the multimodulus phase, or enter TRACK in the gated phase alone."""
    errors = 0
    for ch in mma:
        if not models[ch]["modes"].get(EQ_MMA):
            print(f"    channel {ch} runs no EQ_MMA job in the model")
            errors += 1
    for ch in gated:
        modes = models[ch]["modes"]
        if modes.get(EQ_MMA) or not modes.get(EQ_GATED):
            print(f"    channel {ch} runs {modes.get(EQ_MMA, 0)} EQ_MMA and "
                  f"{modes.get(EQ_GATED, 0)} EQ_GATED jobs in the model")
            errors += 1
    return errors


def check_recentred(channels, models):
    """The channels named must re-centre a first window in the model."""
    errors = 0
    for ch in channels:
        jobs = models[ch]["recentred"]
        if not jobs:
            print(f"    channel {ch} re-centres no window in the model")
            errors += 1
        else:
            print(f"channel {ch:2d} re-centres its window on records {', '.join(map(str, jobs))}")
    return errors


def check_tracking(channels, models):
    """The channels named must reach TRACK with every record comparable."""
    errors = 0
    for ch in channels:
        model = models[ch]
        entries = [number for number, state in model["path"] if state == ST_TRACK]
        if not entries:
            print(f"    channel {ch} does not reach TRACK in the model")
            errors += 1
        else:
            print(f"channel {ch:2d} enters TRACK on records {', '.join(map(str, entries))}")
    return errors


def fail(text):
    print(f"FAIL: {text}")
    sys.exit(1)


def channel_list(text):
    channels = []
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        channels += list(range(int(first), int(last or first) + 1))
    return channels


def main():
    parser = argparse.ArgumentParser(description="sdm_top against the channel model, record by record.")
    parser.add_argument("--name", default="topmodel")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--samples", type=int, default=6000, help="input samples per channel")
    parser.add_argument("--channels", default="0-31")
    parser.add_argument("--los-channels", default="6,21")
    parser.add_argument("--starve-channels", default="13")
    parser.add_argument("--track-channels", default="",
                        help="channels with the attempt timeout off, so that they can reach TRACK")
    parser.add_argument("--untimed-channels", default="",
                        help="channels with the attempt timeout off and their own SETTLE and DWELL, "
                             "so that a lock can stay in TRACK until it qualifies")
    parser.add_argument("--track-settle", type=int, default=1024,
                        help="SETTLE of the tracking channels, 4,096 recommended")
    parser.add_argument("--track-dwell", type=int, default=64,
                        help="DWELL of the tracking channels, 1,024 recommended")
    parser.add_argument("--cpd-channels", default="",
                        help="channels that acquire with the CPD, on profile 3 with the CPD gains")
    parser.add_argument("--ring-w", default="",
                        help="programmed RING_W words, for example 9:0x70000000,27:0x11224468")
    parser.add_argument("--alone", default="", help="channels also run alone, for example 3,17")
    parser.add_argument("--mer-default", default="",
                        help="channels with MER_THR left at 0, the modulation's default thresholds")
    parser.add_argument("--gaps", default="",
                        help="channels that request a command k pairs after track on, as ch:k:action "
                             "with action loss (k = 1), off or restart, for example 5:1:loss,12:20:restart")
    parser.add_argument("--level-steps", default="",
                        help="input level steps as ch:sample:dB, for example 12:10500:-6,3:6000:6")
    parser.add_argument("--expect-track", default="",
                        help="channels that must enter TRACK in the model and be compared in full")
    parser.add_argument("--expect-mma", default="",
                        help="channels that must run the multimodulus phase in the model")
    parser.add_argument("--expect-gated", default="",
                        help="channels that must enter TRACK in the gated phase and run no "
                             "multimodulus phase in the model")
    parser.add_argument("--expect-recentre", default="",
                        help="channels that must re-centre a square constellation's first "
                             "window in the model")
    parser.add_argument("--min-valid", type=int, default=0,
                        help="least number of valid records that must match the model")
    parser.add_argument("--ready-low", type=float, default=0.0, help="share of cycles with TREADY low")
    parser.add_argument("--stats-window", type=int, default=256)
    parser.add_argument("--eq-diverge", type=lambda text: int(text, 0), default=None,
                        help="EQ_DIVERGE, the reset value by default")
    parser.add_argument("--agc-loop", type=lambda text: int(text, 0), default=None,
                        help="AGC_LOOP, the reset value by default")
    parser.add_argument("--agc-track", type=lambda text: int(text, 0), default=None,
                        help="AGC_TRACK, the reset value by default")
    parser.add_argument("--eq-anchor", type=lambda text: int(text, 0), default=None,
                        help="EQ_ANCHOR, the reset value by default")
    parser.add_argument("--eq-phase", type=lambda text: int(text, 0), default=None,
                        help="EQ_PHASE, the reset value by default")
    parser.add_argument("--echo-start", default="",
                        help="channels of the echo-from-the-start case at the recommended "
                             "settings, as ch:delay:gain:degrees:offset with the delay in "
                             "symbols and the offset in kHz, for example 3:2:0.316:90:-30; a "
                             "channel may add its own rate and modulation, as in "
                             "3:2:0.316:90:-300:1:qam64")
    parser.add_argument("--echo-mod", default="qam1024",
                        help="modulation of --echo-start where a channel names none")
    parser.add_argument("--echo-rate", type=float, default=7.0,
                        help="Msym/s of --echo-start where a channel names none")
    parser.add_argument("--echo-dwell", default="",
                        help="SETTLE and DWELL of named --echo-start channels in place of the "
                             "reset value, as ch:settle:dwell, for example 3:1024:64")
    parser.add_argument("--echo-esn0", type=float, default=40.0, help="Es/N0 of --echo-start")
    parser.add_argument("--recommended", action="store_true",
                        help="every global register at its reset value")
    parser.add_argument("--loss-above-lock", action="store_true",
                        help="MER_LOSS 2 dB above MER_LOCK on every third channel, for loss of lock")
    parser.add_argument("--long", action="store_true", help="acquisition settings of the long run")
    parser.add_argument("--early-lock", action="store_true",
                        help="SETTLE short enough to qualify lock within 64 records of the add")
    parser.add_argument("--model-channels", default=None,
                        help="channels compared with the model, all by default; the others are "
                             "simulated and checked by the sink only")
    parser.add_argument("--jobs", type=int, default=3, help="model processes beside the simulation")
    parser.add_argument("--max-cycles", type=int, default=20_000_000)
    parser.add_argument("--model-only", action="store_true",
                        help="compare the model with a log written by itself, to check the harness")
    parser.add_argument("--corrupt", action="store_true",
                        help="with --model-only, change one logged record and expect a mismatch")
    args = parser.parse_args()
    args.channels = channel_list(args.channels)
    args.los_channels = channel_list(args.los_channels)
    args.starve_channels = channel_list(args.starve_channels)
    args.alone = channel_list(args.alone)
    args.expect_track = channel_list(args.expect_track)
    args.expect_mma = channel_list(args.expect_mma)
    args.expect_gated = channel_list(args.expect_gated)
    args.expect_recentre = channel_list(args.expect_recentre)
    args.cpd_channels = channel_list(args.cpd_channels)
    args.track_channels = channel_list(args.track_channels)
    args.untimed_channels = channel_list(args.untimed_channels)
    args.mer_default = channel_list(args.mer_default)
    args.ring_w = {int(ch): int(word, 0) for ch, word in
                   (item.split(":") for item in filter(None, args.ring_w.split(",")))}
    args.model_channels = channel_list(args.model_channels) if args.model_channels else args.channels
    level_steps = {}
    for item in filter(None, args.level_steps.split(",")):
        ch, first, step_db = item.split(":")
        level_steps.setdefault(int(ch), []).append((int(first), float(step_db)))
    args.level_steps = level_steps
    echo_start = {}
    for item in filter(None, args.echo_start.split(",")):
        ch, *rest = item.split(":")
        if not 4 <= len(rest) <= 6:
            parser.error("--echo-start takes ch:delay:gain:degrees:offset[:rate[:mod]]")
        rest += [args.echo_rate, args.echo_mod][len(rest) - 4:]
        echo_start[int(ch)] = (*(float(value) for value in rest[:5]), gen_case.mod_code(rest[5]))
    args.echo_start = echo_start
    args.echo_dwell = {int(ch): (int(settle), int(dwell)) for ch, settle, dwell in
                       (item.split(":") for item in filter(None, args.echo_dwell.split(",")))}
    if not set(args.echo_dwell) <= set(echo_start):
        parser.error("--echo-dwell names a channel that --echo-start does not")
    args.gaps = {int(ch): (int(k), action) for ch, k, action in
                 (item.split(":") for item in filter(None, args.gaps.split(",")))}
    for ch, (k, action) in args.gaps.items():
        if action not in GAP_REQUEST or k < 1 or (action == "loss" and k != 1):
            parser.error(f"--gaps {ch}:{k}:{action}")
        args.track_channels.append(ch)

    folder = os.path.join(ROOT, "build", "tests", "topmodel", args.name)
    os.makedirs(folder, exist_ok=True)
    start = time.time()
    cases, globals_ = plan_cases(args, folder)
    if args.gaps:
        place_gaps(cases, globals_, args.gaps, args.jobs)
        write_cases(cases, globals_, folder)

    # The models run while the simulations do
    simulations = []
    if not args.model_only:
        simulations.append(("32 channels", *simulate(args, folder, "all", cases)))
        if args.alone:
            simulations.append(("alone", *simulate(args, folder, "alone",
                                                   run_filter(cases, args.alone))))
    compared = run_filter(cases, args.model_channels)
    models = run_models(compared, globals_, args.jobs)
    print(f"model: {sum(model['seconds'] for model in models.values()):.0f} s over "
          f"{len(models)} channels")

    if args.model_only:
        records = {ch: list(model["records"]) for ch, model in models.items()}
        status = {ch: dict(model["status"]) for ch, model in models.items()}
        sticky = {ch: model["sticky"] for ch, model in models.items()}
        delivered = {case["ch"]: len(case["samples"]) for case in compared}
        if args.corrupt:
            ch = random.Random(args.seed).choice(sorted(records))
            index = random.Random(args.seed).randrange(len(records[ch]))
            records[ch][index] ^= 1 << random.Random(args.seed).randrange(88)
        errors = compare_model(compared, models, records, status, sticky, delivered)
        if args.corrupt:
            if not errors:
                fail("a corrupted record passed the comparison")
            print("PASS: the corrupted record was caught")
            return
    else:
        logs = {}
        for title, process, log, sink_log in simulations:
            finish(process, title)
            logs[title] = read_logs(log, sink_log)
        errors = compare_model(compared, models, *logs["32 channels"])
        records = logs["32 channels"][0]
        if args.alone:
            alone_records, _, _, _ = logs["alone"]
            errors += compare_alone(args.alone, logs["32 channels"][0], alone_records)
    print(event_summary(models))
    errors += check_tracking(args.expect_track, models)
    errors += check_phases(args.expect_mma, args.expect_gated, models)
    errors += check_recentred(args.expect_recentre, models)
    errors += check_gaps(compared, models)
    errors += check_level_steps(compared, models)
    errors += check_valid(compared, models, records, args.min_valid)
    print(f"wall time {time.time() - start:.0f} s")
    if errors:
        fail(f"{errors} differences")
    print("PASS")


if __name__ == "__main__":
    main()
