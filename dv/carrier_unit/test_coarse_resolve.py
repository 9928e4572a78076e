#!/usr/bin/env python3
"""Coarse resolver alone against the model's resolve, on random, tone and directed vectors."""
import math
import os
import sys

import numpy as np

import sim

sys.path.insert(0, os.path.join(sim.ROOT, "dv"))
from model.carrier import CORR_W, FOURTH_W, resolve  # noqa: E402
from model.carrier_loop import rotate, sincos  # noqa: E402
from model.fixed import sat, wrap  # noqa: E402

SEED = int(os.environ.get("SEED", "1"))
RANDOM_VECTORS = 20000
TONE_VECTORS = 8000
SWEEPS = 600
SWEEP_POINTS = 12
MIN_BOUNDARIES = 300
AXES = ("r1_i", "r1_q", "r3_i", "r3_q")


def model(vector):
    r1_i, r1_q, r3_i, r3_q, line_i, line_q = vector
    freq, near = resolve((r1_i, r1_q), (r3_i, r3_q), (line_i, line_q), sincos, rotate)
    return wrap(freq, 32), int(near)


def random_part(rng, width):
    bits = int(rng.integers(1, width + 1))
    return int(rng.integers(-(1 << (bits - 1)), 1 << (bits - 1)))


def random_vector(rng):
    parts = [random_part(rng, CORR_W) for _ in range(4)]
    return tuple(parts + [random_part(rng, FOURTH_W) for _ in range(2)])


def tone_vector(rng, freq=None):
    """Correlations of a raised-cosine signal at freq (Rs units), with gain and noise at random."""
    if freq is None:
        freq = rng.uniform(-0.5, 0.5)
    size = 2.0 ** rng.uniform(6, CORR_W - 2)
    ratio = -0.32 * rng.uniform(0.3, 1.7)
    spread = rng.uniform(0, 0.3)

    def noisy(value, scale, width):
        value += spread * scale * complex(rng.standard_normal(), rng.standard_normal())
        limit = (1 << (width - 1)) - 1
        if abs(value) > limit:
            value *= limit / abs(value)
        return [int(sat(round(value.real), width)), int(sat(round(value.imag), width))]

    r1 = noisy(size * np.exp(1j * math.pi * freq), size, CORR_W)
    r3 = noisy(ratio * size * np.exp(3j * math.pi * freq), size, CORR_W)
    line_size = 2.0 ** rng.uniform(4, FOURTH_W - 2)
    line = noisy(line_size * np.exp(8j * math.pi * freq), line_size, FOURTH_W)
    return tuple(r1 + r3 + line)


def directed_vectors():
    """Parts on the axes only, where metrics tie exactly, and the extremes of every input."""
    size = 1 << 20
    phasors = [(0, 0), (size, 0), (-size, 0), (0, size), (0, -size), (size, size), (-size, size)]
    lines = [(0, 0), (1 << 20, 0), (-(1 << 20), 0), (0, 1 << 20), (0, -(1 << 20))]
    vectors = [r1 + r3 + line for r1 in phasors for r3 in phasors for line in lines]
    low, high = -(1 << (CORR_W - 1)), (1 << (CORR_W - 1)) - 1
    line_low, line_high = -(1 << (FOURTH_W - 1)), (1 << (FOURTH_W - 1)) - 1
    for r1 in [(low, low), (high, high), (low, high), (high, 0), (0, low)]:
        for r3 in [(low, high), (high, low), (0, 0), (-1, -1)]:
            for line in [(line_low, line_low), (line_high, 0), (line_low, line_high), (-1, 0)]:
                vectors.append(r1 + r3 + line)
    return vectors


def boundary_vectors(rng):
    """Vectors on both sides of a change of the model's result along one input part.

    Each sweep moves one part of R1 or R3 of a tone vector and bisects between
    samples whose results differ, which places the pair where two candidate
    metrics tie or where the lag-T/2 angle meets the edge of the agreement band.
    """
    vectors = []
    boundaries = 0
    for _ in range(SWEEPS):
        base = list(tone_vector(rng))
        axis = int(rng.integers(len(AXES)))
        reach = max(abs(part) for part in base[:4]) * 2 + 8
        low = max(-(1 << (CORR_W - 1)), base[axis] - reach)
        high = min((1 << (CORR_W - 1)) - 1, base[axis] + reach)

        def at(value):
            vector = list(base)
            vector[axis] = value
            return tuple(vector)

        samples = sorted({int(value) for value in np.linspace(low, high, SWEEP_POINTS)})
        results = [model(at(value)) for value in samples]
        for index in range(len(samples) - 1):
            left, right = samples[index], samples[index + 1]
            if results[index] == results[index + 1]:
                continue
            left_result = results[index]
            while right - left > 1:
                middle = (left + right) // 2
                if model(at(middle)) == left_result:
                    left = middle
                else:
                    right = middle
            boundaries += 1
            vectors += [at(value) for value in range(left - 2, right + 3) if low <= value <= high]
    return vectors, boundaries


def run(vectors):
    work = os.path.join(sim.BUILD, "coarse_resolve")
    os.makedirs(work, exist_ok=True)
    in_name = os.path.join(work, "vectors.txt")
    out_name = os.path.join(work, "results.txt")
    with open(in_name, "w") as handle:
        for vector in vectors:
            handle.write(" ".join(str(part) for part in vector) + "\n")
    binary = sim.build("tb_coarse_resolve", ["dv/carrier_unit/tb_coarse_resolve.sv"])
    sim.run(binary, [f"+in={in_name}", f"+out={out_name}"], seed=SEED)
    results = {}
    with open(out_name) as handle:
        for line in handle:
            index, freq, near = (int(field) for field in line.split())
            results[index] = (wrap(freq, 32), near)
    return results


def main():
    rng = np.random.default_rng(SEED)
    groups = [("directed", directed_vectors()),
              ("random", [random_vector(rng) for _ in range(RANDOM_VECTORS)]),
              ("tone", [tone_vector(rng) for _ in range(TONE_VECTORS)])]
    near_ties, boundaries = boundary_vectors(rng)
    groups.append(("near ties", near_ties))
    print(f"{boundaries} result changes bisected")

    vectors = [vector for _, vector_list in groups for vector in vector_list]
    results = run(vectors)

    errors = 0
    if boundaries < MIN_BOUNDARIES:
        print(f"only {boundaries} result changes found, {MIN_BOUNDARIES} needed")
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
        print(f"{name}: {len(vector_list)} vectors, {mismatches} mismatches")
        errors += mismatches
        start += len(vector_list)
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
