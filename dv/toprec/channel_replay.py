#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import eq  # noqa: E402
from model.channel import WORDS, Channel, hold_back, unpack_record  # noqa: E402
from model.eq import EQ_CMA, EQ_DD, EQ_FINE, EQ_FREEZE, EQ_GATED  # noqa: E402
from model.recovery import STATE_NAMES  # noqa: E402

FIELDS = ("eq_i", "eq_q", "dec_i", "dec_q", "err_i", "err_q", "valid", "carrier_lock",
          "timing_lock", "eq_dd", "gap", "cycle_slip", "quad_jump")
MODE_NAMES = {EQ_FREEZE: "FREEZE", EQ_CMA: "CMA", EQ_DD: "DD", EQ_GATED: "GATED", EQ_FINE: "FINE"}
MATCH_RECORDS = 200  # records that must equal the design's to fix the first sample
BLOCK = 512  # records per block of the error split
LAGS = range(-20, 10)  # symbol lags of the ISI fit, negative for earlier symbols
TURN = 2**32


class TraceChannel(Channel):
    """Keeps each job's controller, carrier and monitor state beside the records."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.log = []
        self.monitor_out = None
        step = self.monitor.step

        def kept_step(*step_args, **step_kwargs):
            self.monitor_out = step(*step_args, **step_kwargs)
            return self.monitor_out

        self.monitor.step = kept_step

    def job(self, mid, ontime):
        super().job(mid, ontime)
        recovery = self.recovery
        self.log.append({"state": self.trace[-1][1], "events": self.trace[-1][2],
                         "mode": self.equalizer.mode, "mer": self.status["mer"],
                         "coarse": signed32(self.status["coarse_freq"]),
                         "loop": signed32(self.status["loop_freq"]),
                         "centre": signed32(self.carrier.centre & 0xFFFFFFFF),
                         "attempts": recovery.attempts, "position": recovery.position,
                         "kept": recovery.kept, "lock_pass": self.monitor_out["lock_pass"],
                         "lock_fail": self.monitor_out["lock_fail"],
                         "fast": getattr(self.equalizer, "fast", 0)})


def signed32(value):
    return value - TURN if value >> 31 else value


def read_log(prefix, ch):
    """Samples, sent symbols, the design's records, the channel words and the offset."""
    name = f"{prefix}_ch{ch:02d}"
    samples = np.loadtxt(name + "_samples.txt", comments="#", dtype=np.int64)
    sent = np.loadtxt(name + "_symbols.txt", comments="#", dtype=np.int64)
    records = []
    words = offset = None
    with open(name + "_records.txt") as handle:
        for line in handle:
            if line.startswith("#"):
                fields = line.split()
                if words is None:
                    words = dict(zip(WORDS, (int(word, 16) for word in fields[fields.index("words") + 1:])))
                    offset = float(fields[fields.index("offset") + 1])
                continue
            records.append(unpack_record(int(line.split()[1], 16)))
    return samples[:, 2:4], sent[:, 1] + 1j * sent[:, 2], records, words, offset


def first_difference(model, design):
    for index, (want, seen) in enumerate(zip(model, design)):
        for field in FIELDS:
            if int(want[field]) != int(seen[field]):
                return index, field, int(want[field]), int(seen[field])
    return None


def find_skip(samples, records, words, ch, limit):
    """Samples sent before the channel was added, found by matching the first records."""
    for skip in range(limit):
        channel = Channel(ch, words)
        for x_i, x_q in samples[skip:]:
            channel.push(x_i, x_q)
            if len(channel.records) >= MATCH_RECORDS:
                break
        held = hold_back(channel.records, removed=False)
        if first_difference(held, records[:MATCH_RECORDS]) is None:
            return skip
    return None


def fit_alignment(decisions, sent, valid):
    """Delay and quarter turn from sent symbol to decision over the first valid records."""
    first = [n for n in valid if n + 64 < len(sent)][:300]
    best = (-1, 0, 0)
    for delay in range(-40, 41):
        for quarters in range(4):
            hits = sum(decisions[n] == sent[n + delay] * 1j ** quarters for n in first
                       if 0 <= n + delay < len(sent))
            best = max(best, (hits, delay, quarters))
    return best[1], best[2]


def khz(value, rate):
    return value * rate / TURN / 1e3


def print_path(log, rate, offset):
    print(f"states, offset {offset / 1e3:+.1f} kHz:")
    passes = fails = 0
    for n, entry in enumerate(log):
        passes += entry["lock_pass"]
        fails += entry["lock_fail"]
        if n and entry["state"] == log[n - 1]["state"] and not entry["events"]:
            continue
        print(f"  job {n:6d} {STATE_NAMES[entry['state']]:7s} {' '.join(entry['events']) or '-':12s} "
              f"mode {MODE_NAMES[entry['mode']]:6s} MER {entry['mer'] / 256:5.2f} dB, "
              f"COARSE {khz(entry['coarse'], rate):+7.1f} kHz, centre {khz(entry['centre'], rate):+7.1f} kHz, "
              f"LOOP {khz(entry['loop'], rate):+7.1f} kHz, attempts {entry['attempts']}, "
              f"search position {entry['position']}, kept {int(entry['kept'])}, "
              f"lock windows passed {passes} failed {fails}")


def print_blocks(q, ref, log, first, last):
    """Error against the sent symbols per block, with the part that symbols at other lags explain."""
    print(f"error against the sent symbols in blocks of {BLOCK} records:")
    for start in range(first, last - BLOCK, BLOCK):
        index = np.arange(start, start + BLOCK)
        error = q[index] - ref[index]
        lagged = np.stack([ref[np.clip(index + lag, 0, len(ref) - 1)] for lag in LAGS], axis=1)
        coef = np.linalg.lstsq(lagged, error, rcond=None)[0]
        rest = error - lagged @ coef
        power = np.mean(abs(ref[index]) ** 2)
        largest = sorted(zip(abs(coef), LAGS), reverse=True)[:3]
        phase = np.degrees(np.angle(np.vdot(ref[index], q[index])))
        entry = log[start]
        print(f"  records {start:6d} on, {STATE_NAMES[entry['state']]:6s} {MODE_NAMES[entry['mode']]:5s} "
              f"k {entry['fast']:4d}: MER {10 * np.log10(power / np.mean(abs(error) ** 2)):5.2f} dB, "
              f"{10 * np.log10(power / np.mean(abs(rest) ** 2)):5.2f} dB without ISI, "
              f"ISI {10 * np.log10(np.sum(abs(coef) ** 2)):6.1f} dB (largest at lags "
              + ", ".join(f"{lag:+d} {value:.3f}" for value, lag in largest)
              + f"), phase {phase:+.2f} deg")


def main():
    parser = argparse.ArgumentParser(
        description="Replay one channel of a top-level testbench log (+log=PREFIX) through the "
        "channel model, compare its records with the design's and trace its lock.")
    parser.add_argument("prefix")
    parser.add_argument("--ch", type=int, required=True)
    parser.add_argument("--rate", type=float, required=True, help="symbol rate, Msym/s")
    parser.add_argument("--skip-limit", type=int, default=400,
                        help="largest number of samples sent before the add")
    parser.add_argument("--around", type=int, default=8,
                        help="records shown either side of each wrong valid decision")
    parser.add_argument("--skip", type=int,
                        help="samples sent before the add, found from the records when not given")
    parser.add_argument("--no-fast", action="store_true",
                        help="DFE at g alone, as the design was before its fast step")
    parser.add_argument("--global", dest="globals_", action="append", default=[],
                        help="register=value in place of its reset value, for example "
                        "eq_step=0x7000C708, which needs --skip")
    args = parser.parse_args()

    if args.no_fast:
        eq.DFE_FAST = (0,) * len(eq.DFE_FAST)
    samples, sent, design, words, offset = read_log(args.prefix, args.ch)
    rate = args.rate * 1e6
    globals_ = {key: int(value, 0) for key, value in (text.split("=") for text in args.globals_)}
    skip = args.skip
    if skip is None:
        if globals_:
            sys.exit("FAIL: --global changes the records, so the first sample must be given by --skip")
        skip = find_skip(samples, design, words, args.ch, args.skip_limit)
        if skip is None:
            sys.exit(f"FAIL: no first sample below {args.skip_limit} gives the design's first records")
    channel = TraceChannel(args.ch, words, globals_)
    channel.run(samples[skip:])
    model = hold_back(channel.records, removed=False)
    print(f"channel {args.ch}: added after sample {skip}, {len(model)} model records, "
          f"{len(design)} design records")
    if not globals_:
        found = first_difference(model, design)
        if found is None:
            print(f"every field of the {min(len(model), len(design))} records is equal")
        else:
            print("first difference: record {}, {} model {} design {}".format(*found))

    log = channel.log
    print_path(log, rate, offset)
    decisions = np.array([complex(record["dec_i"], record["dec_q"]) for record in model])
    q = np.array([complex(record["eq_i"], record["eq_q"]) for record in model]) / 512
    valid = [n for n, record in enumerate(model) if record["valid"]]
    if not valid:
        print("no valid record")
        return
    delay, quarters = fit_alignment(decisions, sent, valid)
    padded = np.concatenate([sent, np.zeros(len(model) + 64, dtype=complex)])
    ref = padded[max(delay, 0):max(delay, 0) + len(model)] * 1j ** quarters
    if delay < 0:
        ref = np.concatenate([np.zeros(-delay, dtype=complex), ref[:delay]])
    valid = [n for n in valid if n + delay < len(sent)]
    wrong = [n for n in valid if decisions[n] != ref[n]]
    print(f"first valid record {valid[0]}, {len(valid)} valid, delay {delay}, rotation "
          f"{90 * quarters} degrees, {len(wrong)} wrong: {wrong[:20]}")
    track = next((n for n, entry in enumerate(log) if entry["state"] == STATE_NAMES.index("TRACK")), None)
    if track is not None:
        print_blocks(q, ref, log, track, min(len(model), len(sent) - max(delay, 0)))
    for n in wrong[:5]:
        print(f"records around wrong record {n}:")
        for m in range(max(n - args.around, 0), min(n + args.around + 1, len(model))):
            entry = log[m]
            print(f"  {m:6d} valid {model[m]['valid']} decision {decisions[m].real:+3.0f} {decisions[m].imag:+3.0f} "
                  f"sent {ref[m].real:+3.0f} {ref[m].imag:+3.0f} q {q[m].real:+7.3f} {q[m].imag:+7.3f} "
                  f"MER {entry['mer'] / 256:5.2f} dB {MODE_NAMES[entry['mode']]} "
                  f"{' '.join(entry['events'])}")


if __name__ == "__main__":
    main()
