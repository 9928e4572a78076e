#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from channel_replay import TraceChannel, find_skip, first_difference, khz, read_log  # noqa: E402
from model.channel import hold_back  # noqa: E402
from model.monitor import LOCK_THRESHOLD  # noqa: E402
from model.recovery import STATE_NAMES  # noqa: E402

PULL_JOBS = (0, 16, 32, 64, 128)  # ACQ jobs at which the loop frequency is shown


class AttemptChannel(TraceChannel):
    """Keeps the lock detector's sum before each job beside the trace."""

    def job(self, mid, ontime):
        lock_sum = self.monitor.lock_sum
        super().job(mid, ontime)
        self.log[-1]["lock_sum"] = lock_sum


def print_attempts(log, mod, rate, offset):
    def from_carrier(value):
        return khz(value, rate) - offset / 1e3

    acq_entry = narrow_entry = None
    for n, entry in enumerate(log):
        state = STATE_NAMES[entry["state"]]
        before = STATE_NAMES[log[n - 1]["state"]] if n else None
        if state != before:
            text = f"job {n:6d} {before or '-'} -> {state} {' '.join(entry['events'])}"
            if state == "ACQ":
                # The first ACQ job loads the centre, which the carrier shows a job later
                acq_entry = n
                centre = log[min(n + 2, len(log) - 1)]["centre"]
                text += (f" centre {from_carrier(centre):+8.1f} kHz from the carrier, coarse "
                         f"{from_carrier(entry['coarse']):+8.1f} kHz, position {entry['position']}, "
                         f"attempts {entry['attempts']}, kept {int(entry['kept'])}")
            if state == "NARROW" and before == "ACQ":
                narrow_entry = n
                loop = [from_carrier(item["loop"]) for item in log[acq_entry:n]]
                text += (f" diagonal lock after {n - acq_entry} ACQ jobs, LOOP_FREQ {loop[-1]:+8.1f} kHz "
                         "from the carrier, on ACQ jobs " + "/".join(map(str, PULL_JOBS)) + " "
                         + " ".join(f"{loop[min(k, len(loop) - 1)]:+7.1f}" for k in PULL_JOBS)
                         + f", MER {entry['mer'] / 256:.1f} dB")
            print(text)
        if entry["lock_pass"] or entry["lock_fail"]:
            # The sum before the window's last job, within one term of the verdict's
            since = n - narrow_entry if narrow_entry is not None else -1
            print(f"    job {n:6d} lock window {'pass' if entry['lock_pass'] else 'fail'}, "
                  f"{since} jobs after NARROW entry, F about {entry['lock_sum'] / LOCK_THRESHOLD[mod]:+.2f} H, "
                  f"LOOP_FREQ {from_carrier(entry['loop']):+8.1f} kHz from the carrier "
                  f"{' '.join(entry['events'])}")
        elif entry["events"] and n and state == before:
            print(f"    job {n:6d} {' '.join(entry['events'])}")


def main():
    parser = argparse.ArgumentParser(
        description="Replay one channel of a top-level testbench log (+log=PREFIX) through the "
        "channel model and list each attempt: the window centre, the ACQ jobs to diagonal lock, "
        "the loop frequency against the carrier and the lock windows.")
    parser.add_argument("prefix")
    parser.add_argument("--ch", type=int, required=True)
    parser.add_argument("--rate", type=float, required=True, help="symbol rate, Msym/s")
    parser.add_argument("--skip", type=int,
                        help="samples sent before the add, found from the records when not given")
    parser.add_argument("--jobs", type=int, help="jobs replayed, all samples when not given")
    parser.add_argument("--dwell", type=int,
                        help="DWELL in place of the logged one, which needs --skip")
    args = parser.parse_args()

    samples, _, design, words, offset = read_log(args.prefix, args.ch)
    skip = args.skip
    if skip is None:
        if args.dwell is not None:
            sys.exit("FAIL: --dwell changes the records, so the first sample must be given by --skip")
        skip = find_skip(samples, design, words, args.ch, 400)
        if skip is None:
            sys.exit("FAIL: no first sample below 400 gives the design's first records")
    if args.dwell is not None:
        words = dict(words, dwell=(words["dwell"] & 0xFFFF0000) | args.dwell)
    channel = AttemptChannel(args.ch, words)
    for x_i, x_q in samples[skip:]:
        channel.push(x_i, x_q)
        if args.jobs is not None and len(channel.log) >= args.jobs:
            break
    model = hold_back(channel.records, removed=False)
    print(f"channel {args.ch}: added after sample {skip}, offset {offset / 1e3:+.2f} kHz, "
          f"{len(model)} model records, {len(design)} design records")
    if args.dwell is None:
        found = first_difference(model, design)
        print("every field of the compared records is equal" if found is None else
              "first difference: record {}, {} model {} design {}".format(*found))

    print_attempts(channel.log, channel.settings["mod"], args.rate * 1e6, offset)
    valid = np.count_nonzero([record["valid"] for record in model])
    print(f"end on job {len(channel.log)} in {STATE_NAMES[channel.log[-1]['state']]}, "
          f"{valid} valid records")


if __name__ == "__main__":
    main()
