#!/usr/bin/env python3
"""Lag-3T/2 estimate R3_FREQ against the model.

Without options the estimate runs alone on random, tone, directed and near-tie
pairs of R1 and R3. With --echo the carrier unit runs 32- and 128-QAM streams
behind an echo, and every job's R3_FREQ is compared with the model's coarse
estimator.
"""
import argparse
import math
import os
import sys

import numpy as np

import sim
import test_coarse
import unit_run

sys.path.insert(0, os.path.join(sim.ROOT, "dv"))
from model.carrier import (COARSE_ATAN, CORR_W, R3_STEPS, CoarseEstimator,  # noqa: E402
                           cordic_vector, r3_frequency)
from model.carrier_loop import rotate, sincos  # noqa: E402
from model.fixed import wrap  # noqa: E402

SEED = int(os.environ.get("SEED", "1"))
TURN = 2**32
RANDOM_VECTORS = 20000
TONE_VECTORS = 20000
TIE_SWEEPS = 400
MIN_TIES = 200
BIAS = 0.16  # largest bias of the tone's R1, in Rs, inside the Rs/6 of a right pick
CLEAN_SIZE = 2**16  # least magnitude of R3 for the accuracy check
ACCURACY = 2.2e-4  # R3_FREQ of a clean tone, in Rs: ten CORDIC steps and the rounding
SYMBOLS = 6000
SETTLE = 3000


def model(vector):
    r1, r3 = vector[:2], vector[2:]
    angle, _ = cordic_vector(*r1)
    return wrap(angle, 32), r3_frequency(angle, r3)


def random_part(rng):
    bits = int(rng.integers(1, CORR_W + 1))
    return int(rng.integers(-(1 << (bits - 1)), 1 << (bits - 1)))


def tone_vector(rng, freq, bias, size, noise=0.0):
    """R1 at freq + bias and R3 of a raised-cosine signal at freq, in Rs."""
    r1 = size * np.exp(1j * math.pi * (freq + bias))
    r3 = -0.32 * size * np.exp(3j * math.pi * freq)
    parts = []
    for value in (r1, r3):
        value += noise * size * complex(rng.standard_normal(), rng.standard_normal())
        limit = (1 << (CORR_W - 1)) - 1
        if abs(value) > limit:
            value *= limit / abs(value)
        parts += [int(round(value.real)), int(round(value.imag))]
    return tuple(parts)


def directed_vectors():
    """Parts on the axes and diagonals, zeros and the extremes of every part."""
    size = 1 << 24
    phasors = [(0, 0), (size, 0), (-size, 0), (0, size), (0, -size), (size, size),
               (-size, size), (size, -size), (-size, -size), (1, 0), (0, -1), (-1, -1)]
    low, high = -(1 << (CORR_W - 1)), (1 << (CORR_W - 1)) - 1
    phasors += [(low, low), (high, high), (low, high), (high, low), (high, 0), (0, low)]
    return [r1 + r3 for r1 in phasors for r3 in phasors]


def tie_vectors(rng):
    """Pairs on both sides of a change of candidate, found by bisection along one part of R1.

    The candidate changes where a lies halfway between two candidates, so the
    pairs around it hold d = -2^31 and its neighbours.
    """
    vectors = []
    ties = 0
    for _ in range(TIE_SWEEPS):
        size = 2.0 ** rng.uniform(14, CORR_W - 2)
        base = list(tone_vector(rng, rng.uniform(-0.5, 0.5), 0.0, size))
        axis = int(rng.integers(2))
        reach = int(2 * size)
        low = max(-(1 << (CORR_W - 1)), base[axis] - reach)
        high = min((1 << (CORR_W - 1)) - 1, base[axis] + reach)

        def at(value):
            vector = list(base)
            vector[axis] = value
            return tuple(vector)

        samples = sorted({int(value) for value in np.linspace(low, high, 24)})
        first = model(at(samples[0]))[1]

        def branch(value):
            return round(wrap(model(at(value))[1] - first, 32) * 3 / TURN)

        branches = [branch(value) for value in samples]
        for index in range(len(samples) - 1):
            left, right = samples[index], samples[index + 1]
            if branches[index] == branches[index + 1]:
                continue
            left_branch = branches[index]
            while right - left > 1:
                middle = (left + right) // 2
                if branch(middle) == left_branch:
                    left = middle
                else:
                    right = middle
            ties += 1
            vectors += [at(value) for value in range(left - 2, right + 3) if low <= value <= high]
    return vectors, ties


def cordic_angles(steps):
    """Every angle that a CORDIC of the given steps can return, the sums of +-A_i."""
    angles = np.zeros(1, dtype=np.int64)
    for constant in COARSE_ATAN[:steps]:
        angles = np.concatenate([angles + constant, angles - constant])
    return angles % TURN


def closest_tie():
    """Least distance of 3 a + 2^31 from an angle of R3, modulo 2^32, over every pair of angles."""
    third = np.unique(cordic_angles(R3_STEPS))
    target = (3 * cordic_angles(16) + 2**31) % TURN
    place = np.searchsorted(third, target) % len(third)
    above = (third[place] - target) % TURN
    below = (target - third[place - 1]) % TURN
    return int(min(above.min(), below.min()))


def run_pairs(vectors):
    work = os.path.join(sim.BUILD, "coarse_r3")
    os.makedirs(work, exist_ok=True)
    in_name = os.path.join(work, "vectors.txt")
    out_name = os.path.join(work, "results.txt")
    with open(in_name, "w") as handle:
        for vector in vectors:
            handle.write(" ".join(str(part) for part in vector) + "\n")
    binary = sim.build("tb_coarse_r3", ["dv/carrier_unit/tb_coarse_r3.sv"])
    sim.run(binary, [f"+in={in_name}", f"+out={out_name}"], seed=SEED)
    results = {}
    with open(out_name) as handle:
        for line in handle:
            index, angle, freq = (int(field) for field in line.split())
            results[index] = (wrap(angle, 32), wrap(freq, 32))
    return results


def pairs():
    rng = np.random.default_rng(SEED)
    clean = []
    for _ in range(TONE_VECTORS // 2):
        freq = rng.uniform(-0.5, 0.5)
        size = 2.0 ** rng.uniform(18, CORR_W - 2)
        clean.append((freq, tone_vector(rng, freq, rng.uniform(-BIAS, BIAS), size)))
    noisy = [tone_vector(rng, rng.uniform(-0.5, 0.5), rng.uniform(-0.3, 0.3),
                         2.0 ** rng.uniform(4, CORR_W - 2), rng.uniform(0, 0.5))
             for _ in range(TONE_VECTORS // 2)]
    ties, tie_count = tie_vectors(rng)
    print(f"{tie_count} changes of candidate bisected")
    groups = [("directed", directed_vectors()),
              ("random", [tuple(random_part(rng) for _ in range(4))
                          for _ in range(RANDOM_VECTORS)]),
              ("clean tone", [vector for _, vector in clean]),
              ("noisy tone", noisy),
              ("near ties", ties)]
    vectors = [vector for _, vector_list in groups for vector in vector_list]
    results = run_pairs(vectors)

    errors = 0
    if tie_count < MIN_TIES:
        print(f"only {tie_count} changes of candidate found, {MIN_TIES} needed")
        errors += 1
    closest = closest_tie()
    print(f"every pair of CORDIC angles keeps d at least {closest} units from the tie at -2^31")
    if closest == 0:
        errors += 1

    start = 0
    for name, vector_list in groups:
        mismatches = 0
        for index in range(start, start + len(vector_list)):
            want = model(vectors[index])
            got = results.get(index)
            if got != want:
                mismatches += 1
                if errors + mismatches <= 10:
                    print(f"vector {index} ({name}) {vectors[index]}: got {got} want {want}")
        print(f"{name}: {len(vector_list)} pairs, {mismatches} mismatches")
        errors += mismatches
        start += len(vector_list)

    # A clean tone with R1 biased by less than Rs/6 gives its own frequency
    worst = 0.0
    for freq, vector in clean:
        _, estimate = model(vector)
        worst = max(worst, abs(wrap(estimate - round(freq * TURN), 32)) / TURN)
    print(f"clean tone: worst error {worst:.2e} Rs with R1 biased up to {BIAS} Rs")
    if worst > ACCURACY:
        print(f"  beyond {ACCURACY} Rs")
        errors += 1
    return errors


def echo_streams(rng):
    """32- and 128-QAM at 40 dB behind a -10 dB echo at T/2 in four phases, and at 2T."""
    streams = []
    offsets = (0.13, -0.26, 0.3, 0.0, -0.07)
    index = 0
    for mod in (2, 4):
        for delay, degrees in ((0.5, 0), (0.5, 90), (0.5, 180), (0.5, 270), (2.0, 90)):
            freq = offsets[index % len(offsets)]
            gain = 0.316 * np.exp(1j * np.radians(degrees))
            stream = test_coarse.t2_stream(rng, mod, SYMBOLS + 1, freq, 40, 0.15, (gain, delay))
            streams.append((freq, delay, degrees, stream + (mod,)))
            index += 1
    return streams


def echo():
    rng = np.random.default_rng(SEED)
    profiles = [unit_run.profile_word((1, 4), (3, 9), (4, 11))] * 4
    streams = echo_streams(rng)
    jobs = []
    for n in range(SYMBOLS):
        for ch, (_, _, _, (ontime, mid, mod)) in enumerate(streams):
            jobs.append(unit_run.make_job(ch=ch, reinit=int(n == 0), mod=mod, y=ontime[n],
                                          x=ontime[n], ym=mid[n], window=1 << 26))
    results = unit_run.run_jobs("coarse_r3_echo", profiles, 4096, jobs, seed=SEED)
    errors, _ = unit_run.compare(jobs, results, profiles, 4096)
    print(f"{len(jobs)} jobs, {errors} differ from the reference")

    # The model's estimator on the same centre pairs
    estimators = [CoarseEstimator() for _ in streams]
    differ = 0
    for index, job in enumerate(jobs):
        estimator = estimators[job["ch"]]
        estimator.step((job["ym"], job["x"]), job["mod"], sincos, rotate)
        got = results[index]
        if got is None or (got["r3"], got["coarse"]) != (estimator.r3_freq, estimator.coarse):
            differ += 1
            if differ <= 10:
                print(f"job {index} ch {job['ch']}: got {got and (got['r3'], got['coarse'])} "
                      f"want {(estimator.r3_freq, estimator.coarse)}")
    print(f"{len(jobs)} jobs, {differ} differ from the model in R3_FREQ or COARSE_FREQ")
    errors += differ

    # R3 is unbiased by an echo at T/2 and is held to the limits of carrier_coarse
    for ch, (freq, delay, degrees, (_, _, mod)) in enumerate(streams):
        line = f"channel {ch} MOD {mod} echo {delay:.1f}T {degrees:3d} offset {freq:+.2f} Rs:"
        for key in ("r3", "coarse"):
            estimate = np.array([results[i][key] for i, job in enumerate(jobs) if job["ch"] == ch])
            error = ((estimate[SETTLE:] - freq * TURN + TURN / 2) % TURN - TURN / 2) / TURN
            mean, worst = np.mean(error), np.max(np.abs(error))
            line += f" {key} mean {mean:+.4f} worst {worst:.4f}"
            if key == "r3" and delay == 0.5 and (abs(mean) > 1 / 32 or worst > 1 / 16):
                errors += 1
                line += " (outside Rs/32 mean or Rs/16 worst)"
        print(line)
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--echo", action="store_true", help="cross streams behind an echo")
    args = parser.parse_args()
    errors = echo() if args.echo else pairs()
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
