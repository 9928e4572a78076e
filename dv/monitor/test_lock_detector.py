#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from lock_design import FLOOR_DB, WINDOW_W, constellation
from monitor_ref import Config, HitDetect, lock_window_ends
from monitor_run import Job, compare, schedule, simulate

ST_ACQ, ST_NARROW, ST_TRACK = 2, 3, 4
EVT_LOSS_OF_LOCK = 1
EVT_FALSE_LOCK = 2
LEVEL = 512
PASS_COLUMN, FAIL_COLUMN = 11, 12


def slicer_jobs(rng, mod, count, esn0_db, rotation_deg, turns_per_symbol=0.0):
    """Decisions and errors of a noisy, rotated stream, as the slicer hands them over."""
    points = constellation(mod)
    outer = int(points.real.max())
    symbols = rng.choice(points, count)
    es = np.mean(np.abs(points) ** 2)
    sigma = np.sqrt(es / 10 ** (esn0_db / 10) / 2)
    phase = np.deg2rad(rotation_deg) + 2 * np.pi * turns_per_symbol * np.arange(count)
    received = symbols * np.exp(1j * phase) + sigma * (
        rng.standard_normal(count) + 1j * rng.standard_normal(count))
    grid_i = np.clip(np.round(received.real * LEVEL), -32768, 32767).astype(np.int64)
    grid_q = np.clip(np.round(received.imag * LEVEL), -32768, 32767).astype(np.int64)
    dec_i = np.clip(2 * np.floor(grid_i / 1024) + 1, -outer, outer).astype(np.int64)
    dec_q = np.clip(2 * np.floor(grid_q / 1024) + 1, -outer, outer).astype(np.int64)
    return dec_i, dec_q, grid_i - LEVEL * dec_i, grid_q - LEVEL * dec_q


def build(ch, mod, states, stream, cfg):
    dec_i, dec_q, err_i, err_q = stream
    return [Job(ch=ch, state=int(states[k]), cfg=cfg, hit=HitDetect(), dec_i=int(dec_i[k]),
                dec_q=int(dec_q[k]), err_i=int(err_i[k]), err_q=int(err_q[k]),
                reinit=int(k == 0)) for k in range(len(states))]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    streams, kinds, states_of = {}, {}, {}

    # Every modulation correctly locked and at 45 degrees, at its Es/N0 floor
    for mod in range(8):
        window = 1 << WINDOW_W[mod]
        windows = 1 if WINDOW_W[mod] > 10 else 2
        count = windows * window + 40
        cfg = Config(modulation=mod, mer_lock=0, mer_loss=0, dwell=64)
        states = np.full(count, ST_NARROW)
        states[window:] = ST_TRACK
        streams[mod] = build(mod, mod, states, slicer_jobs(rng, mod, count, FLOOR_DB[mod], 0.0),
                             cfg)
        kinds[mod] = ("correct", mod)
        states_of[mod] = states
        states = np.full(count, ST_NARROW)
        streams[8 + mod] = build(8 + mod, mod, states,
                                 slicer_jobs(rng, mod, count, FLOOR_DB[mod], 45.0), cfg)
        kinds[8 + mod] = ("false", mod)
        states_of[8 + mod] = states

    # Qualified 256-QAM whose carrier starts to turn in the second window
    for ch in range(16, 20):
        count = 2048 + 40
        cfg = Config(modulation=5, mer_lock=0, mer_loss=0, dwell=32)
        states = np.full(count, ST_TRACK)
        first = slicer_jobs(rng, 5, 1024 + 200, FLOOR_DB[5], 0.0)
        second = slicer_jobs(rng, 5, count - 1224, FLOOR_DB[5], 0.0, 1 / (150 + 50 * (ch - 16)))
        stream = tuple(np.concatenate([a, b]) for a, b in zip(first, second))
        streams[ch] = build(ch, 5, states, stream, cfg)
        kinds[ch] = ("lost", 5)
        states_of[ch] = states

    # A job outside NARROW and TRACK restarts the window
    for ch in range(20, 24):
        mod = [1, 3, 5, 7][ch - 20]
        count = 3 * 1024 + 40
        cfg = Config(modulation=mod, mer_lock=0, mer_loss=0, dwell=1)
        states = np.full(count, ST_TRACK)
        states[int(rng.integers(0, 1024))] = ST_ACQ
        states[1024 + int(rng.integers(0, 1024))] = int(rng.choice([0, 1, 5, 6, 7]))
        streams[ch] = build(ch, mod, states, slicer_jobs(rng, mod, count, FLOOR_DB[mod], 0.0),
                            cfg)
        kinds[ch] = ("restart", mod)
        states_of[ch] = states

    jobs = schedule(streams, rng, idle=0.05)
    got, injections = simulate(f"lock_detector_{args.seed}", jobs, seed=args.seed)
    failures, _ = compare(jobs, got, injections)

    verdicts = {"correct": 0, "false": 0, "lost": 0, "restart": 0}
    for ch, (kind, mod) in kinds.items():
        mine = got[got[:, 1] == ch]
        window = 1 << WINDOW_W[mod]
        ends = lock_window_ends(states_of[ch], window)
        passed = np.flatnonzero(mine[:, PASS_COLUMN])
        failed = np.flatnonzero(mine[:, FAIL_COLUMN])
        false_lock = np.flatnonzero((mine[:, 6] >> EVT_FALSE_LOCK) & 1)
        loss = np.flatnonzero((mine[:, 6] >> EVT_LOSS_OF_LOCK) & 1)
        expected = {
            "correct": (ends, [], [], []),
            "false": ([], ends, ends, []),
            "lost": (ends[:1], ends[1:], [], ends[1:]),
            "restart": (ends, [], [], []),
        }[kind]
        for name, seen, want in zip(["pass", "fail", "FALSE_LOCK", "LOSS_OF_LOCK"],
                                    [passed, failed, false_lock, loss], expected):
            if not np.array_equal(seen, np.asarray(want, dtype=np.int64)):
                print(f"ch {ch} ({kind}, MOD {mod}): {name} on jobs {seen[:6].tolist()}, "
                      f"expected {list(want)[:6]}")
                failures += 1
        if kind == "lost" and mine[ends[1], 3]:
            print(f"ch {ch}: still qualified after the failed window")
            failures += 1
        if kind == "lost" and not mine[ends[0], 3]:
            print(f"ch {ch}: not qualified at the end of the first window")
            failures += 1
        verdicts[kind] += len(passed) + len(failed)
    print(f"lock verdicts: {verdicts['correct']} on correct locks (all pass), "
          f"{verdicts['false']} on 45 degree locks (all false), {verdicts['lost']} on turning "
          f"carriers (pass, then fail), {verdicts['restart']} on restarted windows (all pass)")
    print("PASS" if failures == 0 else f"FAIL: {failures} errors")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
