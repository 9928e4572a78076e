#!/usr/bin/env python3
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from drift_model_trace import NOMINAL_DBFS, recommended_words  # noqa: E402
from model import gen_case  # noqa: E402
from model.channel import Channel  # noqa: E402

WINDOW = 32
EARLY = 8  # symbols before the onset that the pulse tails and the FFE lead reach
HOLD_BACK = 64
SEARCH = 256


def alignment(records, symbols, first, last):
    """Delay and quarter turn that map records first to last onto the sent symbols."""
    index = np.array([r for r in range(first, last) if records[r]["valid"]][:SEARCH])
    dec = np.array([(records[r]["dec_i"], records[r]["dec_q"]) for r in index])
    best = (-1, 0, 0)
    for delay in range(0, 700):
        if index[-1] + delay >= len(symbols):
            break
        sent = symbols[index + delay]
        for quarter in range(4):
            hits = int(np.sum((sent[:, 0] == dec[:, 0]) & (sent[:, 1] == dec[:, 1])))
            if hits > best[0]:
                best = (hits, delay, quarter)
            sent = np.stack([-sent[:, 1], sent[:, 0]], axis=1)
    return best


def run_case(item):
    ch, args = item
    rng = np.random.default_rng(args.seed * 100 + ch)
    rs = args.rs * 1e6
    symbols_total = args.symbols + 2 * gen_case.SPAN + 4
    offset = rng.uniform(-args.offset, args.offset)
    signal, symbols, when = gen_case.synthesize(rs, 5, symbols_total, offset=offset,
                                                phase=rng.uniform(0, 6.28), drift_ppm=args.drift,
                                                esn0=args.esn0, level_dbfs=NOMINAL_DBFS,
                                                delay=rng.random(), seed=args.seed * 1000 + ch)
    after = when >= args.onset
    if args.fault == "level":
        step = args.size if ch % 2 == 0 else -args.size
        signal[after] *= 10 ** (step / 20)
        label = f"level step {step:+.1f} dB"
    else:
        rise = args.size * 1e3 / 1000 / rs  # cycles per symbol, per symbol
        t = np.clip(when - args.onset, 0, None)
        held = float(args.ramp_symbols)
        turns = np.where(t <= held, 0.5 * rise * t ** 2,
                         0.5 * rise * held ** 2 + rise * held * (t - held))
        signal *= np.exp(2j * np.pi * turns)
        label = f"ramp {args.size:g} kHz per 1,000 symbols"
    samples, _ = gen_case.quantize(signal[:int(args.symbols * gen_case.FS / rs)])
    channel = Channel(ch, recommended_words(5, rs))
    channel.run(samples)
    records = channel.records

    # Alignment from the valid records of the lock before the onset
    valid = [r for r, record in enumerate(records) if record["valid"]]
    before = [r for r in valid if r < args.onset - 2000]
    if len(before) < SEARCH:
        return ch, label, None, "not tracking before the onset"
    hits, delay, quarter = alignment(records, symbols, before[0], before[-1] + 1)
    if hits < SEARCH // 2:
        return ch, label, None, f"no alignment ({hits} of {SEARCH})"
    sent = symbols.copy()
    for _ in range(quarter):
        sent = np.stack([-sent[:, 1], sent[:, 0]], axis=1)
    onset_record = args.onset - delay
    if not records[onset_record - 1]["valid"]:
        return ch, label, None, "not valid at the onset"

    # Wrong valid decisions of the lock in the 5,000 records before the onset
    background = sum(1 for r in range(onset_record - 5000 - EARLY, onset_record - EARLY)
                     if records[r]["valid"]
                     and (records[r]["dec_i"], records[r]["dec_q"]) != tuple(sent[r + delay]))

    # First wrong decision from the onset on
    first = None
    for r in range(onset_record - EARLY, len(records)):
        decision = (records[r]["dec_i"], records[r]["dec_q"])
        if r + delay < len(sent) and decision != tuple(sent[r + delay]):
            first = r
            break

    # The first event that invalidates records, from the model's own monitor and
    # recovery controller, so every detector counts and the channel reacts as sdm_top does
    detected = next((r for r in range(onset_record - EARLY, len(records))
                     if records[r]["invalidate"]), None)
    events = sorted(channel.trace[detected][2]) if detected is not None else []
    early = [r for r in range(before[0] + 1, onset_record - EARLY)
             if records[r]["invalidate"] and records[r - 1]["valid"]]

    # Wrong valid records that the hold-back lets out ahead of the event
    last_out = detected - HOLD_BACK if detected is not None else len(records) - 1
    leaked = sum(1 for r in range(onset_record - EARLY, last_out + 1)
                 if records[r]["valid"] and r + delay < len(sent)
                 and (records[r]["dec_i"], records[r]["dec_q"]) != tuple(sent[r + delay]))
    return ch, label, (onset_record, first, detected, events, background, leaked, early), ""


def main():
    parser = argparse.ArgumentParser(
        description="Monitor latency through a fault on the channel model's input.")
    parser.add_argument("--fault", choices=("level", "ramp"), default="level")
    parser.add_argument("--size", type=float, default=6.0,
                        help="dB (even channels down, odd up) or kHz per 1,000 symbols")
    parser.add_argument("--ramp-symbols", type=int, default=5000)
    parser.add_argument("--channels", type=int, default=8)
    parser.add_argument("--symbols", type=int, default=32000)
    parser.add_argument("--onset", type=int, default=28000, help="symbol of the onset")
    parser.add_argument("--rs", type=float, default=5.0)
    parser.add_argument("--esn0", type=float, default=35.0)
    parser.add_argument("--offset", type=float, default=20e3)
    parser.add_argument("--drift", type=float, default=20.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    failures = []
    latencies = []
    with Pool(args.jobs) as pool:
        items = [(ch, args) for ch in range(args.channels)]
        for ch, label, result, problem in pool.imap(run_case, items):
            if result is None:
                print(f"channel {ch}: {label}, {problem}")
                failures.append(f"channel {ch}: {problem}")
                continue
            onset, first, detected, events, background, leaked, early = result
            if early:
                print(f"channel {ch}: {label}, {len(early)} events on valid records before the "
                      f"onset, the first {onset - early[0]} records before it")
                failures.append(f"channel {ch}: false alarm before the fault")
            if first is None or detected is None:
                print(f"channel {ch}: {label}, first wrong record {first}, detected {detected}")
                failures.append(f"channel {ch}: no wrong decision or no detection")
                continue
            latency = detected - first
            latencies.append(latency)
            print(f"channel {ch}: {label}, onset record {onset}, first wrong record "
                  f"{first - onset:+d}, flagged on record {detected - onset:+d} by "
                  f"{' '.join(events)}, latency {latency} records, {leaked} wrong valid records "
                  f"past the hold-back, {background} wrong valid decisions in the 5,000 "
                  f"records before the onset")
            if latency >= HOLD_BACK:
                failures.append(f"channel {ch}: latency {latency} records")
            if leaked:
                failures.append(f"channel {ch}: {leaked} wrong valid records of the old lock")
    if latencies:
        print(f"largest latency {max(latencies)} records, limit {HOLD_BACK - 1}")
    for text in failures:
        print("FAIL:", text)
    if failures:
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
