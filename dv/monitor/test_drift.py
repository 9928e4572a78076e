#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from drift_design import SHAPES, points, slice_points
from monitor_ref import DRIFT_BIAS, Config, HitDetect
from monitor_run import Job, compare, schedule, simulate

ST_ACQ, ST_NARROW, ST_TRACK = 2, 3, 4
EVT_PHASE_HIT = 3
HOLD_BACK = 64
EQ_LEAD = 4
LATENCY_LIMIT = HOLD_BACK - 1 - EQ_LEAD  # jobs from the first affected one
SETTLE = 400  # NARROW jobs, the MER average settles
QUALIFY = 600  # TRACK jobs before the fault, the lock bit is set after DWELL
DWELL = 64
FAULT = 1500  # jobs after the fault's onset
HIT_DETECT = HitDetect(ratio=42, outer_thresh=32, outer_needed=2)  # HIT_DETECT reset value


def stimulus(rng, modulation, length, esn0_db, phase_deg, gain):
    """Sent points and the slicer's decision and error, per-job phase and gain."""
    grid = points(modulation)
    energy = (grid ** 2).sum(axis=1).mean()
    sigma = np.sqrt(energy / 10 ** (esn0_db / 10) / 2)
    sent = grid[rng.integers(len(grid), size=length)]
    turn = np.exp(1j * np.radians(phase_deg)) * gain
    received = (sent[:, 0] + 1j * sent[:, 1]) * turn
    received += sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    dec_i, dec_q = slice_points(modulation, received.real, received.imag)
    err_i = np.clip(np.round(512 * (received.real - dec_i)), -32768, 32767).astype(np.int64)
    err_q = np.clip(np.round(512 * (received.imag - dec_q)), -32768, 32767).astype(np.int64)
    wrong = (dec_i != sent[:, 0]) | (dec_q != sent[:, 1])
    return dec_i, dec_q, err_i, err_q, wrong


def turn_stimulus(rng, modulation, length, onset, size):
    """Correct decisions with noise, and from the onset a tangential error of size times
    the bias bound. The noise keeps the window power within 3.5 times its mean, so only
    the bias test can flag the turn."""
    grid = points(modulation)
    sent = grid[rng.integers(len(grid), size=length)]
    point = sent[:, 0] + 1j * sent[:, 1]
    theta = size * DRIFT_BIAS[modulation] / 512
    tangential = np.zeros(length)
    tangential[onset:] = 512 * theta * np.abs(point[onset:])
    spread = 512 * theta * np.sqrt((np.abs(point) ** 2).mean() / 2.5 / 2)
    noise = spread * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    error = noise + 1j * tangential * point / np.abs(point)
    err_i = np.clip(np.round(error.real), -32768, 32767).astype(np.int64)
    err_q = np.clip(np.round(error.imag), -32768, 32767).astype(np.int64)
    return sent[:, 0], sent[:, 1], err_i, err_q, np.zeros(length, dtype=bool)


def channel_stream(ch, rng, modulation, esn0_db, fault, size, quiet=0):
    """NARROW, TRACK until qualified, then the fault (or quiet TRACK), then ACQ."""
    cfg = Config(modulation=modulation, mer_lock=10 * 256, mer_loss=5 * 256, dwell=DWELL,
                 occ_radius=16, occ_thresh=0)
    # The onset falls anywhere between two window ends
    onset = SETTLE + QUALIFY + int(rng.integers(16))
    length = onset + (quiet or FAULT)
    state = np.full(length, ST_TRACK)
    state[:SETTLE] = ST_NARROW
    phase = np.zeros(length)
    gain = np.ones(length)
    after = np.arange(length - onset)
    if fault == "ramp":
        # phase of a frequency ramp, size in degrees per symbol squared
        phase[onset:] = 0.5 * size * after ** 2
    elif fault == "step":
        gain[onset:] = 10 ** (size / 20)
    if fault == "turn":
        dec_i, dec_q, err_i, err_q, wrong = turn_stimulus(rng, modulation, length, onset, size)
    else:
        dec_i, dec_q, err_i, err_q, wrong = stimulus(rng, modulation, length, esn0_db, phase,
                                                     gain)
    jobs = [Job(ch=ch, state=int(state[k]), cfg=cfg, hit=HIT_DETECT, dec_i=int(dec_i[k]),
                dec_q=int(dec_q[k]), err_i=int(err_i[k]), err_q=int(err_q[k]))
            for k in range(length)]
    jobs += [Job(ch=ch, state=ST_ACQ, cfg=cfg, hit=HIT_DETECT) for _ in range(30)]
    jobs[0].reinit = 1
    return jobs, onset, wrong, phase


def main():
    parser = argparse.ArgumentParser(
        description="Drift detector: ramps, level steps and quiet tracking.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--quiet", type=int, default=12000, help="TRACK jobs of a quiet channel")
    parser.add_argument("--turn", action="store_true",
                        help="constellations turned beyond the bias bound with no power rise")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # channel: (modulation, Es/N0, fault, size)
    plan = {}
    if args.turn:
        # Below 64-QAM the noise that hides the turn from the power tests also trips the
        # fast detectors before the onset.
        for n, modulation in enumerate(range(3, 8)):
            plan[n] = (modulation, 0.0, "turn", 1.25)
            plan[8 + n] = (modulation, 0.0, "turn", -1.25)
        run(args, rng, plan)
        return
    ramps = [2e-5, 5e-5, 1e-4, 2e-4, 5e-4, 1e-3, 2e-3, 5e-3]
    for n, rate in enumerate(ramps):
        plan[n] = (5, 35.0, "ramp", rate)
    steps = [(1, 20.9), (3, 27.2), (4, 30.1), (5, 33.3), (5, 30.0), (6, 36.2), (7, 39.3), (2, 24.0)]
    for n, (modulation, esn0_db) in enumerate(steps):
        plan[8 + n] = (modulation, esn0_db, "step", -6.0)
        plan[16 + n] = (modulation, esn0_db, "step", 6.0)
    quiet = [(5, 30.0), (5, 30.0), (5, 35.0), (5, 35.0), (1, 20.9), (3, 27.2), (7, 39.3), (0, 13.8)]
    for n, (modulation, esn0_db) in enumerate(quiet):
        plan[24 + n] = (modulation, esn0_db, "quiet", 0.0)
    run(args, rng, plan)


def run(args, rng, plan):

    streams, onsets, wrongs, phases = {}, {}, {}, {}
    for ch, (modulation, esn0_db, fault, size) in plan.items():
        streams[ch], onsets[ch], wrongs[ch], phases[ch] = channel_stream(
            ch, rng, modulation, esn0_db, fault, size, args.quiet if fault == "quiet" else 0)
    jobs = schedule(streams, rng, idle=0.0)
    got, injections = simulate(f"drift_{args.seed}", jobs, seed=args.seed)
    failures, _ = compare(jobs, got, injections)
    if failures:
        print(f"FAIL: {failures} mismatches with the reference")
        sys.exit(1)

    problems = []
    names = ["QPSK", "16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM", "512-QAM", "1024-QAM"]
    for ch, (modulation, esn0_db, fault, size) in plan.items():
        mine = got[got[:, 1] == ch]
        flagged = np.flatnonzero((mine[:, 6] >> EVT_PHASE_HIT) & 1)
        onset = onsets[ch]
        label = f"channel {ch:2d} {names[modulation]:>8} at {esn0_db:4.1f} dB"
        if fault == "turn":
            label = f"channel {ch:2d} {names[modulation]:>8} turned"
        early = flagged[flagged < onset]
        if len(early):
            problems.append(f"{label}: phase hit on job {early[0]} before the fault")
        if fault == "quiet":
            print(f"{label}: quiet TRACK for {args.quiet} jobs, {len(flagged)} phase hits")
            continue
        later = flagged[flagged >= onset]
        wrong = np.flatnonzero(wrongs[ch][onset:len(wrongs[ch])]) + onset
        first = int(wrong[0]) if len(wrong) else None
        if fault in ("step", "turn"):
            first = onset
        if first is None:
            print(f"{label}: {fault} {size:g}, no wrong decision, "
                  f"{len(later)} phase hits")
            continue
        if len(later) == 0:
            problems.append(f"{label}: {fault} {size:g} not detected")
            continue
        latency = int(later[0]) - first
        text = f"{label}: {fault} {size:g}, first affected job {first - onset} after the onset, "
        text += f"detected {latency} jobs later"
        if fault == "ramp":
            bound = 31 / 512 * 180 / np.pi
            crossing = int(np.argmax(phases[ch] >= bound))
            text += (f", phase {phases[ch][first]:.2f} deg at the first wrong decision, "
                     f"{bound:.2f} deg crossed {crossing - first} jobs after it")
        print(text)
        if latency > LATENCY_LIMIT:
            problems.append(f"{label}: detected {latency} jobs after the first affected one, "
                            f"limit {LATENCY_LIMIT}")
    for text in problems:
        print("FAIL:", text)
    if problems:
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
