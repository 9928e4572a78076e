#!/usr/bin/env python3
"""Coarse resolver alone against the model's resolve, on random, tone and directed vectors.

Every vector is resolved once about the fourth-power line and once about a given
fine frequency, as for a cross constellation.
"""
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
AXES = ("r1_i", "r1_q", "r3_i", "r3_q", "fine")
FINE_AXIS = 7
FINE_W = 30
TURN = 2**32
NEAR_LOOP = 1 / 64  # loop error up to which a noiseless tone must resolve to its own multiple


def model(vector):
    r1_i, r1_q, r3_i, r3_q, line_i, line_q, about, fine = vector
    freq, near = resolve((r1_i, r1_q), (r3_i, r3_q), (line_i, line_q), sincos, rotate,
                         fine if about else None)
    return wrap(freq, 32), int(near)


def given(vector, about, fine):
    """The vector with its mode and fine frequency, the fine frequency read as signed."""
    return tuple(vector[:6]) + (int(about), wrap(int(fine), FINE_W))


def random_fine(rng):
    return int(rng.integers(-(1 << (FINE_W - 1)), 1 << (FINE_W - 1)))


def random_part(rng, width):
    bits = int(rng.integers(1, width + 1))
    return int(rng.integers(-(1 << (bits - 1)), 1 << (bits - 1)))


def random_vector(rng):
    parts = [random_part(rng, CORR_W) for _ in range(4)]
    return tuple(parts + [random_part(rng, FOURTH_W) for _ in range(2)])


def tone_vector(rng, freq=None, clean=False):
    """Correlations of a raised-cosine signal at freq (Rs units), with gain and noise at random.

    A clean tone has no noise and the raised-cosine ratio of R3 to R1.
    """
    if freq is None:
        freq = rng.uniform(-0.5, 0.5)
    size = 2.0 ** rng.uniform(12 if clean else 6, CORR_W - 2)
    ratio = -0.32 * (1.0 if clean else rng.uniform(0.3, 1.7))
    spread = 0.0 if clean else rng.uniform(0, 0.3)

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


def boundary_vectors(rng, about):
    """Vectors on both sides of a change of the model's result along one input part.

    Each sweep moves one part of R1 or R3 of a tone vector, or the given fine
    frequency, and bisects between samples whose results differ, which places
    the pair where two candidate metrics tie or where the lag-T/2 angle meets
    the edge of the agreement band.
    """
    vectors = []
    boundaries = 0
    for _ in range(SWEEPS):
        base = list(given(tone_vector(rng), about, random_fine(rng)))
        axis = int(rng.integers(len(AXES) if about else len(AXES) - 1))
        if axis == len(AXES) - 1:
            axis = FINE_AXIS
            low, high = -(1 << (FINE_W - 1)), (1 << (FINE_W - 1)) - 1
        else:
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


def loop_vectors(rng):
    """Clean tones resolved about a loop near the tone or near one of its aliases at Rs/4.

    Returns the vectors and the tone and loop frequencies of each in carrier units.
    """
    vectors, frequencies = [], []
    for _ in range(TONE_VECTORS // 4):
        freq = rng.uniform(-0.5, 0.5)
        tone = tone_vector(rng, freq, clean=True)
        for shift in (0, 1, -1, 2):
            loop = round((freq + shift / 4 + rng.uniform(-NEAR_LOOP, NEAR_LOOP)) * TURN)
            vectors.append(given(tone, True, loop))
            frequencies.append((round(freq * TURN), loop))
    return vectors, frequencies


def directed_about():
    """Directed correlations about the extremes of the fine frequency and the points between."""
    fines = [-(1 << (FINE_W - 1)), (1 << (FINE_W - 1)) - 1, 0, -1, 1, 1 << (FINE_W - 2),
             -(1 << (FINE_W - 2)), 1 << (FINE_W - 3), -(1 << (FINE_W - 3))]
    return [given(vector, True, fine) for vector in directed_vectors() for fine in fines]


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
    line_groups = [("directed", directed_vectors()),
                   ("random", [random_vector(rng) for _ in range(RANDOM_VECTORS)]),
                   ("tone", [tone_vector(rng) for _ in range(TONE_VECTORS)])]
    groups = [(name, [given(vector, False, random_fine(rng)) for vector in vector_list])
              for name, vector_list in line_groups]
    near_ties, boundaries = boundary_vectors(rng, False)
    groups.append(("near ties", near_ties))
    print(f"{boundaries} result changes bisected about the line")

    # Resolved about a given fine frequency
    loops, frequencies = loop_vectors(rng)
    groups += [("about, directed", directed_about()),
               ("about, random", [given(random_vector(rng), True, random_fine(rng))
                                  for _ in range(RANDOM_VECTORS)]),
               ("about, tone", [given(tone_vector(rng), True, random_fine(rng))
                                for _ in range(TONE_VECTORS)]),
               ("about, loop", loops)]
    about_ties, about_boundaries = boundary_vectors(rng, True)
    groups.append(("about, ties", about_ties))
    print(f"{about_boundaries} result changes bisected about the fine frequency")

    vectors = [vector for _, vector_list in groups for vector in vector_list]
    results = run(vectors)

    errors = 0
    for name, count in (("line", boundaries), ("fine frequency", about_boundaries)):
        if count < MIN_BOUNDARIES:
            print(f"only {count} result changes found about the {name}, {MIN_BOUNDARIES} needed")
            errors += 1

    # A loop within NEAR_LOOP of a clean tone or of one of its aliases
    # resolves to the tone plus the loop's own error
    wrong = 0
    for vector, (tone, loop) in zip(loops, frequencies):
        freq, _ = model(vector)
        error = wrap(loop - tone, 32) - round(wrap(loop - tone, 32) / 2**30) * 2**30
        if wrap(freq - tone, 32) != error:
            wrong += 1
            if wrong <= 5:
                print(f"tone {tone}, loop {loop} (carrier units): resolved {freq}")
    print(f"about, loop: {wrong} of {len(loops)} loops resolved to another multiple")
    errors += wrong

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
