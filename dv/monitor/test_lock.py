#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from monitor_ref import Config, HitDetect
from monitor_run import Job, compare, schedule, simulate

ST_ACQ, ST_NARROW, ST_TRACK = 2, 3, 4
EVT_LOSS_OF_LOCK = 1
MER_LOCK = 28 * 256
MER_LOSS = 24 * 256
LOSS_LIMIT = 47  # loss of lock within 48 symbols of a step down to 18 dB
# constant in-phase errors in LSB for about 32, 26 and 18 dB on 256-QAM
GOOD, MIDDLE, BAD = 168, 334, 840
PHASES = [  # state, symbols, error
    (ST_NARROW, 300, GOOD),
    (ST_TRACK, 200, GOOD),
    (ST_TRACK, 200, MIDDLE),
    (ST_TRACK, 100, BAD),
    (ST_TRACK, 400, GOOD),
    (ST_ACQ, 50, GOOD),
    (ST_TRACK, 200, GOOD),
]
DWELLS = [0, 1, 2, 3, 10, 50, 100, 150]


def expected_flags(states, mers, dwell):
    """Qualification and loss of lock by the rule, from the reported MER."""
    count, locked = 0, False
    qualified, loss = [], []
    for state, mer in zip(states, mers):
        track = state == ST_TRACK
        above, below = mer >= MER_LOCK, mer < MER_LOSS
        loss.append(track and locked and below)
        count = count + 1 if track and above else 0
        locked = track and ((locked and not below) or (above and count >= max(dwell, 1)))
        qualified.append(locked)
    return np.array(qualified), np.array(loss)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    streams, starts = {}, {}
    for ch in range(32):
        cfg = Config(modulation=5, mer_lock=MER_LOCK, mer_loss=MER_LOSS,
                     dwell=DWELLS[ch % len(DWELLS)])
        jobs, begin = [], []
        for state, length, error in PHASES:
            begin.append(len(jobs))
            for _ in range(length):
                sign_i, sign_q = rng.choice([-1, 1], 2)
                jobs.append(Job(ch=ch, state=state, cfg=cfg, hit=HitDetect(),
                                dec_i=int(rng.integers(-7, 8)) * 2 + 1, dec_q=15,
                                err_i=int(sign_i * error) if ch % 2 else 0,
                                err_q=0 if ch % 2 else int(sign_q * error)))
        # ACQ jobs at the start and at the end of NARROW keep every run of NARROW and TRACK
        # jobs shorter than a lock window, so no lock verdict falls inside the stream and
        # only the MER rules act.
        jobs[0].reinit = 1
        jobs[0].state = ST_ACQ
        jobs[begin[1] - 1].state = ST_ACQ
        streams[ch], starts[ch] = jobs, begin
    jobs = schedule(streams, rng, idle=0.2)
    got, injections = simulate(f"lock_{args.seed}", jobs, seed=args.seed)
    failures, _ = compare(jobs, got, injections)

    latencies = []
    for ch in range(32):
        dwell = DWELLS[ch % len(DWELLS)]
        mine = got[got[:, 1] == ch]
        states = [job.state for job in streams[ch]]
        qualified, loss = expected_flags(states, mine[:, 2], dwell)
        got_loss = ((mine[:, 6] >> EVT_LOSS_OF_LOCK) & 1).astype(bool)
        if mine[:, 11:13].any():
            print(f"ch {ch}: lock verdict on a stream without a whole lock window")
            failures += 1
        errors = int(np.sum(qualified != mine[:, 3].astype(bool)) + np.sum(loss != got_loss))
        begin = starts[ch]
        # qualified in the three good tracking phases, not in NARROW or ACQ
        for phase in (1, 4, 6):
            if not mine[begin[phase]:begin[phase] + PHASES[phase][1], 3].any():
                print(f"ch {ch}: never qualified in phase {phase}")
                errors += 1
        for phase in (0, 5):
            if mine[begin[phase]:begin[phase] + PHASES[phase][1], 3].any():
                print(f"ch {ch}: qualified outside TRACK in phase {phase}")
                errors += 1
        first_track = begin[1] + np.argmax(mine[begin[1]:, 3])
        if first_track != begin[1] + max(dwell, 1) - 1:
            print(f"ch {ch}: first qualified {first_track - begin[1]} jobs into TRACK, "
                  f"DWELL {dwell}")
            errors += 1
        losses = np.flatnonzero(got_loss)
        if len(losses) != 1 or not begin[3] <= losses[0] < begin[4]:
            print(f"ch {ch}: loss of lock on jobs {losses.tolist()}, expected one in phase 3")
            errors += 1
        else:
            latencies.append(int(losses[0] - begin[3]))
            if mine[losses[0], 3]:
                print(f"ch {ch}: still qualified on the loss of lock")
                errors += 1
        if mine[begin[2]:begin[3], 3].min() == 0:
            print(f"ch {ch}: lock dropped between MER_LOSS and MER_LOCK")
            errors += 1
        failures += errors
    if latencies:
        print(f"loss of lock {min(latencies)} to {max(latencies)} symbols after the step down "
              f"(limit {LOSS_LIMIT})")
        failures += int(max(latencies) > LOSS_LIMIT)
    print("PASS" if failures == 0 else f"FAIL: {failures} errors")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
