#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from monitor_ref import Config, HitDetect
from monitor_run import Job, compare, schedule, simulate

ST_NARROW, ST_TRACK = 3, 4
EVT_CYCLE_SLIP, EVT_QUAD_JUMP = 13, 14
TURN = 2 ** 32
SYMBOLS = 3000
JITTER_DEG = 1.0  # rms, white

# name: (steps in degrees as (start, size), slips, jumps). A start of None follows the
# previous step straight away, so the phase turns back as soon as it arrives.
CLASSES = {
    "steady": ([], 0, 0),
    "slip up": ([(1000, 90)], 1, 1),
    "slip down": ([(1000, -90)], 1, 1),
    "half turn": ([(1000, 180)], 2, 1),
    "two slips": ([(800, 90), (2000, -90)], 2, 2),
    "to 35 and back": ([(1000, 35), (None, -35)], 0, 0),
    "to 65 and back": ([(1000, 65), (None, -65)], 2, 0),
    "slip outside track": ([(1000, 90)], 0, 0),
}


def track(shapes, duration):
    """Loop phase in degrees relative to the ideal ramp, the steps as linear ramps."""
    excursion = np.zeros(SYMBOLS)
    start = 0
    for begin, size in shapes:
        start = start + duration if begin is None else begin
        excursion += size * np.clip((np.arange(SYMBOLS) - start + 1) / duration, 0, 1)
    return excursion


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    names = list(CLASSES)
    streams, truth = {}, {}
    for ch in range(32):
        name = names[ch % len(names)]
        shapes, slips, jumps = CLASSES[name]
        duration = int(rng.choice([1, 5, 40, 150, 300]))
        excursion = track(shapes, duration)
        freq = int(rng.integers(-TURN // 4, TURN // 4))
        drift = rng.normal(0, 20.0, SYMBOLS).cumsum()
        freqs = (freq + drift).astype(np.int64)
        start = int(rng.integers(TURN))
        jitter = rng.normal(0, JITTER_DEG, SYMBOLS)
        phases = (start + np.cumsum(freqs)
                  + np.round((excursion + jitter) / 360 * TURN).astype(np.int64))
        states = np.full(SYMBOLS, ST_TRACK)
        if name == "slip outside track":
            states[900:1000 + duration + 200] = ST_NARROW
        cfg = Config(modulation=5)
        streams[ch] = [Job(ch=ch, state=int(states[k]), cfg=cfg, hit=HitDetect(),
                           phase=int(phases[k]) % TURN, freq=int(freqs[k]), reinit=int(k == 0))
                       for k in range(SYMBOLS)]
        crossings = np.flatnonzero(np.abs(np.diff(np.floor((excursion + 45) / 90))) > 0) + 1
        truth[ch] = (name, slips, jumps, crossings, duration)
    jobs = schedule(streams, rng, idle=0.1)
    got, injections = simulate(f"slip_{args.seed}", jobs, seed=args.seed)
    failures, _ = compare(jobs, got, injections)

    delays = []
    for ch in range(32):
        name, slips, jumps, crossings, duration = truth[ch]
        mine = got[got[:, 1] == ch]
        slip_jobs = np.flatnonzero((mine[:, 6] >> EVT_CYCLE_SLIP) & 1)
        jump_jobs = np.flatnonzero((mine[:, 6] >> EVT_QUAD_JUMP) & 1)
        ok = (len(slip_jobs) == slips and len(jump_jobs) == jumps
              and mine[-1, 7] == slips and mine[-1, 8] == jumps)
        # The first slip is judged on the job after the true crossing of 45 degrees, later
        # when the slow reference has followed part of a slow step.
        if ok and slips:
            delay = int(slip_jobs[0] - crossings[0])
            delays.append(delay)
            ok = 1 <= delay <= 1 + duration // 4
        print(f"ch {ch:2d} {name:20s} over {duration:3d}: slips {slip_jobs.tolist()} jumps "
              f"{jump_jobs.tolist()} counts {mine[-1, 7]} {mine[-1, 8]}"
              + ("" if ok else f"  expected {slips} and {jumps} near {crossings.tolist()}"))
        failures += int(not ok)
    print(f"slip flagged {min(delays)} to {max(delays)} jobs after the true 45 degree crossing")
    print("PASS" if failures == 0 else f"FAIL: {failures} errors")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
