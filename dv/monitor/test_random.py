#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from monitor_ref import Config, HitDetect, MODULATIONS, outer_level, mean_energy
from monitor_run import Job, compare, schedule, simulate

STATES = [0, 1, 2, 3, 4, 5, 6, 7]  # 7 is not a state, the unit must treat it as not TRACK


def random_config(rng):
    modulation = int(rng.integers(8))
    return Config(modulation=modulation,
                  mer_lock=int(rng.integers(20 * 256, 34 * 256)),
                  mer_loss=int(rng.integers(16 * 256, 30 * 256)),
                  dwell=int(rng.choice([0, 1, 2, 5, 17, 40])),
                  occ_radius=int(rng.integers(0, 256)) if rng.random() < 0.3
                  else int(rng.integers(6, 16)),
                  occ_thresh=int(rng.integers(0, 256)))


def random_hit(rng):
    return HitDetect(ratio=int(rng.choice([0, 16, 24, 32, 44, 255, int(rng.integers(256))])),
                     outer_thresh=int(rng.choice([0, 8, 16, 24, 255])),
                     outer_needed=int(rng.integers(16)))


def channel_stream(ch, count, rng):
    jobs = []
    cfg = random_config(rng)
    hit = random_hit(rng)
    state = 4
    state_left = 0
    sigma = 200.0
    phase = int(rng.integers(1 << 32))
    freq = int(rng.integers(-(1 << 28), 1 << 28))
    slip_left = 0
    slip_step = 0
    for index in range(count):
        if state_left == 0:
            state = int(rng.choice(STATES, p=[.03, .03, .08, .12, .64, .04, .03, .03]))
            state_left = int(rng.integers(5, 300))
            sigma = float(np.exp(rng.uniform(np.log(15), np.log(4000))))
        state_left -= 1
        if rng.random() < 0.004:
            cfg = random_config(rng)
        if rng.random() < 0.01:
            hit = random_hit(rng)

        # decision and error
        top = outer_level(cfg.modulation)
        if rng.random() < 0.3:
            dec_i = int(rng.choice([-top, top]))
        else:
            dec_i = int(rng.integers(-top // 2, top // 2 + 1)) * 2 + 1
        dec_q = int(rng.integers(-top // 2, top // 2 + 1)) * 2 + 1
        dec_i, dec_q = (dec_q, dec_i) if rng.random() < 0.5 else (dec_i, dec_q)
        dec_i, dec_q = int(np.clip(dec_i, -31, 31)), int(np.clip(dec_q, -31, 31))
        if rng.random() < 0.005:
            err_i, err_q = int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768))
        else:
            err_i = int(np.clip(round(rng.normal(0, sigma)), -32768, 32767))
            err_q = int(np.clip(round(rng.normal(0, sigma)), -32768, 32767))

        # carrier phase with slips and jumps
        if slip_left == 0 and rng.random() < 0.01:
            slip_left = int(rng.integers(1, 60))
            slip_step = int(rng.choice([-1, 1]) * (1 << 30) // slip_left)
        prop = int(rng.normal(0, 2e6))
        if slip_left:
            prop += slip_step
            slip_left -= 1
        if rng.random() < 0.002:
            prop += int(rng.integers(1 << 32))
        freq = (freq + int(rng.normal(0, 3e3))) & 0xFFFFFFFF
        phase = (phase + freq + prop) & 0xFFFFFFFF
        jobs.append(Job(ch=ch, state=state, cfg=cfg, hit=hit, dec_i=dec_i, dec_q=dec_q,
                        err_i=err_i, err_q=err_q, phase=phase,
                        freq=freq - (1 << 32) if freq >> 31 else freq,
                        reinit=int(index == 0 or rng.random() < 0.005),
                        runaway=int(rng.random() < 0.01),
                        inject=int(rng.random() < 0.01)))
    return jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=700, help="jobs per channel")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    streams = {ch: channel_stream(ch, args.jobs, rng) for ch in range(32)}
    jobs = schedule(streams, rng, idle=0.05)
    got, injections = simulate(f"random_{args.seed}", jobs, seed=args.seed)
    failures, want = compare(jobs, got, injections)

    # the stream must reach every event and counter path, or the comparison proves little
    events = np.bitwise_or.reduce(want[:, 6])
    names = {1: "LOSS_OF_LOCK", 2: "FALSE_LOCK", 3: "PHASE_HIT", 9: "RUNAWAY",
             11: "SYMBOL_PARITY", 13: "CYCLE_SLIP", 14: "QUAD_JUMP"}
    for bit, name in names.items():
        hits = int(np.sum((want[:, 6] >> bit) & 1))
        print(f"{name:14s} {hits} jobs")
        if not events >> bit & 1:
            print(f"{name} never raised")
            failures += 1
    print(f"qualified on {int(want[:, 3].sum())} jobs, {len(jobs)} jobs in all")
    print("PASS" if failures == 0 else f"FAIL: {failures} errors")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
