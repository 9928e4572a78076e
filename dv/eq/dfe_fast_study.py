#!/usr/bin/env python3
import argparse
import cmath
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import eq, gen_case  # noqa: E402
from model.channel import Channel, hold_back  # noqa: E402
from model.constellation import mod_code  # noqa: E402
from model.recovery import STATE_NAMES  # noqa: E402
from echo_start_study import LEVEL_DBFS, channel_words  # noqa: E402

TRACK = STATE_NAMES.index("TRACK")
BEFORE = 256  # records before the first valid one
AFTER = 1000  # records after it
WINDOW_START, WINDOW_END = 1200, 21200  # records after TRACK entry, as in the MER target runs

# The 2T channels of toprec_echo_start_phases: echo phase in degrees and offset in kHz
ECHO_2T = {12: (0, 30), 13: (90, -30), 14: (180, 30), 15: (270, -30)}
BUILT = eq.DFE_FAST
PAD = 64  # symbols either side of the sent ones, for the delay search


def run(case):
    variant, mod, rs, esn0, offset, echo, seed, symbols, globals_ = case
    eq.DFE_FAST = (0,) * 8 if variant == "g" else BUILT
    if variant.startswith("v"):
        eq.DFE_FAST = tuple(min(int(variant[1:]), shift) for shift in BUILT)
    rng = np.random.default_rng(seed + 7919)
    signal, sent, _ = gen_case.synthesize(rs, mod, symbols + 2 * gen_case.SPAN + 8, offset=offset,
                                          phase=rng.uniform(0, 2 * math.pi),
                                          delay=rng.uniform(0, 1), esn0=esn0, seed=seed,
                                          echo=echo, level_dbfs=LEVEL_DBFS)
    samples, _ = gen_case.quantize(signal)
    channel = Channel(0, channel_words(mod, rs), globals_)
    channel.run(samples)
    records = hold_back(channel.records, removed=False)
    valid = [n for n, record in enumerate(records) if record["valid"]]
    track = next((n for n, step in enumerate(channel.trace) if step[1] == TRACK), None)
    left = sum(1 for n in range(1, len(channel.trace))
               if channel.trace[n - 1][1] == TRACK and channel.trace[n][1] != TRACK
               and (not valid or n < valid[0]))
    if not valid:
        return {"track": track, "first": None, "left": left}

    # Alignment of the records to the sent symbols from the first valid ones
    decisions = np.array([complex(record["dec_i"], record["dec_q"]) for record in records])
    q = np.array([complex(record["eq_i"], record["eq_q"]) for record in records]) / 512
    symbols_sent = np.concatenate([np.zeros(PAD), sent[:, 0] + 1j * sent[:, 1],
                                   np.zeros(len(records) + PAD)])
    fit = [n for n in valid if n + PAD < len(sent)][:300]
    best = max((sum(decisions[n] == symbols_sent[PAD + n + delay] * 1j ** quarters for n in fit),
                delay, quarters) for delay in range(-PAD, PAD) for quarters in range(4))
    _, delay, quarters = best
    ref = symbols_sent[PAD + delay:PAD + delay + len(records)] * 1j ** quarters
    usable = len(sent) - delay
    valid = [n for n in valid if n < usable]
    wrong = [n for n in valid if decisions[n] != ref[n]]

    def mer(first, last):
        first, last = max(first, 0), min(last, usable)
        if last - first < BEFORE:
            return None
        error = q[first:last] - ref[first:last]
        return 10 * math.log10(np.mean(abs(ref[first:last]) ** 2) / np.mean(abs(error) ** 2))

    first = valid[0]
    return {"track": track, "first": first, "left": left, "valid": len(valid), "wrong": wrong,
            "before": mer(first - BEFORE, first), "after": mer(first, first + AFTER),
            "window": mer(track + WINDOW_START, track + WINDOW_END)}


def text(value):
    return "-" if value is None else f"{value:.2f}"


def main():
    parser = argparse.ArgumentParser(
        description="The model channel from reset with the fast DFE step as built and with g "
        "alone: MER against the sent symbols around the first valid record of 2T echoes "
        "present from the start, or over the MER target window of a channel without echo.")
    parser.add_argument("--mod", default="qam256")
    parser.add_argument("--seeds", default="1,2,3,4,5,6", help="comma separated")
    parser.add_argument("--channels", default="12,13,14,15",
                        help="2T channels of toprec_echo_start_phases")
    parser.add_argument("--esn0", type=float, default=40.0)
    parser.add_argument("--symbols", type=int, default=24000)
    parser.add_argument("--steady", default="",
                        help="comma separated Msym/s: no echo, MER over the target window")
    parser.add_argument("--variants", default="built,g",
                        help="comma separated: built, g alone, or vN for a fast shift of at most N")
    parser.add_argument("--global", dest="globals_", action="append", default=[],
                        help="register=value in place of its reset value, for example eq_step=0x7000C708")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    globals_ = {key: int(value, 0) for key, value in (item.split("=") for item in args.globals_)}
    mod = mod_code(args.mod)
    seeds = [int(part) for part in args.seeds.split(",")]
    variants = args.variants.split(",")
    cases, names = [], []
    for seed in seeds:
        if args.steady:
            for rate in (float(part) for part in args.steady.split(",")):
                for variant in variants:
                    cases.append((variant, mod, rate * 1e6, args.esn0, 10e3, None, seed,
                                  args.symbols, globals_))
                    names.append(f"{variant:5s} {rate} Msym/s seed {seed}")
            continue
        for ch in (int(part) for part in args.channels.split(",")):
            degrees, khz = ECHO_2T[ch]
            echo = (0.316 * cmath.exp(1j * math.radians(degrees)), 2.0)
            for variant in variants:
                cases.append((variant, mod, 7e6, args.esn0, khz * 1e3, echo, seed, args.symbols,
                              globals_))
                names.append(f"{variant:5s} channel {ch} seed {seed}")

    results = {variant: [] for variant in variants}
    with Pool(args.jobs) as pool:
        for name, case, result in zip(names, cases, pool.imap(run, cases)):
            results[case[0]].append(result)
            if result["first"] is None:
                print(f"{name}: TRACK from job {result['track']}, left {result['left']} times, "
                      "no valid record", flush=True)
                continue
            window = (f"{text(result['window'])} dB over records {WINDOW_START} to {WINDOW_END} "
                      "of the first TRACK, " if args.steady else "")
            print(f"{name}: TRACK from job {result['track']}, left {result['left']} times before "
                  f"the first valid record {result['first']}, "
                  f"MER {text(result['before'])} dB over the {BEFORE} records before it and "
                  f"{text(result['after'])} dB over the {AFTER} after, {window}"
                  f"{len(result['wrong'])} wrong of {result['valid']} valid {result['wrong'][:5]}",
                  flush=True)

    faults = []
    for variant, found in results.items():
        locked = [result for result in found if result["first"] is not None]
        key = "window" if args.steady else "before"
        values = [result[key] for result in locked if result[key] is not None]
        wrong = sum(len(result["wrong"]) for result in locked)
        left = sum(result["left"] for result in found)
        if values:
            print(f"{variant}: {len(locked)} of {len(found)} runs valid, MER {key} "
                  f"{min(values):.2f} to {max(values):.2f} dB, {wrong} wrong valid decisions, "
                  f"TRACK left {left} times before a valid record")
        if variant == "built" and not args.steady and wrong:
            faults.append(f"{wrong} wrong valid decisions at {args.esn0} dB with the fast step")
        if variant == "built" and not locked:
            faults.append("no run reached a valid record, so none was judged")
    if faults:
        print("FAIL: " + ", ".join(faults))
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
