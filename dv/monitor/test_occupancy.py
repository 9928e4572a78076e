#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from hit_design import OUTER, slicer_stream
from monitor_ref import Config, HitDetect, lock_window_ends
from monitor_run import Job, compare, schedule, simulate

ST_ACQ, ST_NARROW, ST_TRACK = 2, 3, 4
EVT_FALSE_LOCK = 2
RADIUS = 10  # 0.3125 level spacings
THRESHOLD = 128  # 0.5
SYMBOLS = 3000
LOCK_JOBS = 1024  # lock window of 256-QAM
ES_N0_DB = 30.0
CORRECT_LOW = 0.8  # mean occupancy of a correct lock at least this
ROTATED_HIGH = 0.15  # and of a 45 degree false lock at most this


def rotation_of(ch):
    return 45.0 if ch >= 16 else 0.0


def window_occupancy(dec_i, dec_q, err_i, err_q):
    """Occupancy of each complete window of 32 outer decisions, straight from the stream."""
    outer = (np.abs(dec_i) == OUTER) | (np.abs(dec_q) == OUTER)
    close = outer & (err_i ** 2 + err_q ** 2 < (RADIUS * 32) ** 2)
    ends = np.flatnonzero(outer)[31::32]
    values, start = [], 0
    for end in ends:
        values.append(min(int(close[start:end + 1].sum()) * 8, 255))
        start = end + 1
    return ends, np.array(values)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    es = 2 * np.mean(np.arange(-OUTER, OUTER + 1, 2) ** 2)
    sigma = np.sqrt(es / 10 ** (ES_N0_DB / 10) / 2)
    cfg = Config(modulation=5, occ_radius=RADIUS, occ_thresh=THRESHOLD)

    streams, inputs = {}, {}
    for ch in range(32):
        rotation = rotation_of(ch)
        states = rng.choice([ST_ACQ, ST_NARROW, ST_TRACK], SYMBOLS, p=[0.2, 0.4, 0.4])
        states = np.repeat(states[::100], 100)[:SYMBOLS]
        dec_i, dec_q, err_i, err_q = slicer_stream(rng, SYMBOLS, rotation, sigma)
        inputs[ch] = (states, dec_i, dec_q, err_i, err_q)
        streams[ch] = [Job(ch=ch, state=int(states[k]), cfg=cfg, hit=HitDetect(),
                           dec_i=int(dec_i[k]), dec_q=int(dec_q[k]), err_i=int(err_i[k]),
                           err_q=int(err_q[k]), reinit=int(k == 0)) for k in range(SYMBOLS)]
    jobs = schedule(streams, rng, idle=0.1)
    got, injections = simulate(f"occupancy_{args.seed}", jobs, seed=args.seed)
    failures, _ = compare(jobs, got, injections)

    share = {False: [], True: []}
    lock_windows = {False: 0, True: 0}
    for ch in range(32):
        states, dec_i, dec_q, err_i, err_q = inputs[ch]
        ends, values = window_occupancy(dec_i, dec_q, err_i, err_q)
        mine = got[got[:, 1] == ch]
        updates = np.flatnonzero(mine[:, 5])
        if not np.array_equal(updates, ends) or not np.array_equal(mine[ends, 4], values):
            print(f"ch {ch}: windows end on {updates[:5]}, expected {ends[:5]}")
            failures += 1
        false_lock = np.flatnonzero((mine[:, 6] >> EVT_FALSE_LOCK) & 1)
        want = ends[(values < THRESHOLD) & np.isin(states[ends], [ST_NARROW, ST_TRACK])]
        # Lock windows end on their own jobs, where the lock detector may add FALSE_LOCK
        lock_ends = lock_window_ends(states, LOCK_JOBS)
        other = ~np.isin(false_lock, lock_ends)
        if not np.array_equal(false_lock[other], want[~np.isin(want, lock_ends)]):
            print(f"ch {ch}: false lock on {false_lock[:5]}, expected {want[:5]}")
            failures += 1
        for end in lock_ends:
            raised = end in false_lock
            if raised != (rotation_of(ch) == 45.0 or end in want):
                print(f"ch {ch}: FALSE_LOCK {'raised' if raised else 'missing'} at the end of "
                      f"the lock window at job {end}")
                failures += 1
        lock_windows[ch >= 16] += len(lock_ends)
        share[ch >= 16].append(values / 256)
    correct, rotated = np.concatenate(share[False]), np.concatenate(share[True])
    print(f"correct lock: {len(correct)} windows, mean occupancy {correct.mean():.3f}, "
          f"lowest {correct.min():.3f}")
    print(f"45 degree false lock: {len(rotated)} windows, mean occupancy {rotated.mean():.3f}, "
          f"highest {rotated.max():.3f}")
    print(f"lock windows: {lock_windows[False]} correct, {lock_windows[True]} rotated")
    failures += int(correct.mean() < CORRECT_LOW or correct.min() < THRESHOLD / 256)
    failures += int(rotated.mean() > ROTATED_HIGH or rotated.max() >= THRESHOLD / 256)
    print("PASS" if failures == 0 else f"FAIL: {failures} errors")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
