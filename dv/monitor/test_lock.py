#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from monitor_ref import QUALIFY_FLOOR, Config, HitDetect
from monitor_run import UNIT_FLOOR, Job, compare, schedule, simulate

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

# With the qualification floor the good TRACK phases are longer, and 128-QAM keeps its lock
# window of 8,192 jobs beyond every run of NARROW and TRACK jobs. The errors give about 32, 26
# and 18 dB on 128-QAM.
FLOOR_MODULATION = 4
FLOOR_ERRORS = (120, 236, 600)
FLOOR_EXTRA = 1300  # jobs added to the good TRACK phases
FLOOR_DWELLS = [0, 1, 256, 1000, 1023, 1024, 1025, 1200]


def expected_flags(states, mers, dwell, floor):
    """Qualification and loss of lock by the rule, from the reported MER."""
    count, locked = 0, False
    qualified, loss = [], []
    for state, mer in zip(states, mers):
        track = state == ST_TRACK
        above, below = mer >= MER_LOCK, mer < MER_LOSS
        loss.append(track and locked and below)
        count = count + 1 if track and above else 0
        locked = track and ((locked and not below) or (above and count >= max(dwell, floor)))
        qualified.append(locked)
    return np.array(qualified), np.array(loss)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--floor", action="store_true",
                        help="the bench with the qualification floor, on 128-QAM")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    floor, modulation, dwells, phases = UNIT_FLOOR, 5, DWELLS, PHASES
    errors_of = {GOOD: GOOD, MIDDLE: MIDDLE, BAD: BAD}
    if args.floor:
        floor, modulation, dwells = QUALIFY_FLOOR, FLOOR_MODULATION, FLOOR_DWELLS
        errors_of = dict(zip((GOOD, MIDDLE, BAD), FLOOR_ERRORS))
        phases = [(state, length + FLOOR_EXTRA * (n in (1, 4, 6)), error)
                  for n, (state, length, error) in enumerate(PHASES)]
    streams, starts = {}, {}
    for ch in range(32):
        cfg = Config(modulation=modulation, mer_lock=MER_LOCK, mer_loss=MER_LOSS,
                     dwell=dwells[ch % len(dwells)])
        jobs, begin = [], []
        for state, length, error in phases:
            begin.append(len(jobs))
            for _ in range(length):
                sign_i, sign_q = rng.choice([-1, 1], 2)
                if args.floor:
                    dec_i, dec_q = int(rng.integers(-4, 4)) * 2 + 1, 11
                else:
                    dec_i, dec_q = int(rng.integers(-7, 8)) * 2 + 1, 15
                jobs.append(Job(ch=ch, state=state, cfg=cfg, hit=HitDetect(),
                                dec_i=dec_i, dec_q=dec_q,
                                err_i=int(sign_i * errors_of[error]) if ch % 2 else 0,
                                err_q=0 if ch % 2 else int(sign_q * errors_of[error])))
        # ACQ jobs at the start and at the end of NARROW keep every run of NARROW and TRACK
        # jobs shorter than a lock window, so no lock verdict falls inside the stream and
        # only the MER rules act.
        jobs[0].reinit = 1
        jobs[0].state = ST_ACQ
        jobs[begin[1] - 1].state = ST_ACQ
        streams[ch], starts[ch] = jobs, begin
    jobs = schedule(streams, rng, idle=0.2)
    got, injections = simulate(f"lock_{args.seed}", jobs, seed=args.seed, floor=floor)
    failures, _ = compare(jobs, got, injections, floor=floor)

    latencies = []
    for ch in range(32):
        dwell = dwells[ch % len(dwells)]
        mine = got[got[:, 1] == ch]
        states = [job.state for job in streams[ch]]
        qualified, loss = expected_flags(states, mine[:, 2], dwell, floor)
        got_loss = ((mine[:, 6] >> EVT_LOSS_OF_LOCK) & 1).astype(bool)
        if mine[:, 11:13].any():
            print(f"ch {ch}: lock verdict on a stream without a whole lock window")
            failures += 1
        errors = int(np.sum(qualified != mine[:, 3].astype(bool)) + np.sum(loss != got_loss))
        begin = starts[ch]
        # qualified in the three good tracking phases, not in NARROW or ACQ
        for phase in (1, 4, 6):
            if not mine[begin[phase]:begin[phase] + phases[phase][1], 3].any():
                print(f"ch {ch}: never qualified in phase {phase}")
                errors += 1
        for phase in (0, 5):
            if mine[begin[phase]:begin[phase] + phases[phase][1], 3].any():
                print(f"ch {ch}: qualified outside TRACK in phase {phase}")
                errors += 1
        first_track = begin[1] + np.argmax(mine[begin[1]:, 3])
        if first_track != begin[1] + max(dwell, floor) - 1:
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
