#!/usr/bin/env python3
"""Checks the harness's symbol error rate and allowance against SciPy."""
import sys

import numpy as np
from scipy.special import erfc, ndtr, roots_legendre
from scipy.stats import poisson

BITS = [2, 4, 5, 6, 7, 8, 9, 10]
ERFC_TOLERANCE = 2.0e-7
SER_TOLERANCE = 1.0e-4
SPAN = 10.0  # noise deviations integrated either side of a point


def constellation(bits):
    """Odd-level points, the cross constellations cut from a 3 x 2^k square."""
    if bits % 2 == 0:
        side = 1 << (bits // 2)
        cut = 0
    else:
        side = 3 << ((bits - 3) // 2)
        cut = side // 6
    levels = np.arange(-(side - 1), side, 2)
    i, q = np.meshgrid(levels, levels)
    i = i.ravel()
    q = q.ravel()
    keep = ~((np.abs(i) > side - 1 - 2 * cut) & (np.abs(q) > side - 1 - 2 * cut))
    return np.stack([i[keep], q[keep]], axis=1).astype(float)


def correct_probability(point, others, sigma, nodes, weights):
    """Gaussian mass of the point's nearest-point cell, over y by
    Gauss-Legendre on half-unit pieces, the x interval from every neighbour's
    half-plane."""
    near = others[np.max(np.abs(others - point), axis=1) <= 6.0]
    near = near[np.any(near != point, axis=1)]
    edges = np.arange(np.floor(point[1] - SPAN * sigma) - 0.5, point[1] + SPAN * sigma + 1.0, 0.5)
    y = ((edges[:-1, None] + edges[1:, None]) / 2.0
         + (edges[1:, None] - edges[:-1, None]) / 2.0 * nodes[None, :]).ravel()
    w = ((edges[1:, None] - edges[:-1, None]) / 2.0 * weights[None, :]).ravel()
    low = np.full(y.shape, -np.inf)
    high = np.full(y.shape, np.inf)
    inside = np.ones(y.shape, dtype=bool)
    for other in near:
        dx, dy = other - point
        # 2 (other - point) . (x, y) < |other|^2 - |point|^2
        right = other @ other - point @ point - 2.0 * dy * y
        if dx > 0:
            high = np.minimum(high, right / (2.0 * dx))
        elif dx < 0:
            low = np.maximum(low, right / (2.0 * dx))
        else:
            inside &= right > 0
    across = np.where(inside & (high > low),
                      ndtr((high - point[0]) / sigma) - ndtr((low - point[0]) / sigma), 0.0)
    density = np.exp(-0.5 * ((y - point[1]) / sigma) ** 2) / (sigma * np.sqrt(2.0 * np.pi))
    return np.sum(w * density * across)


def symbol_error_rate(bits, esn0_db):
    points = constellation(bits)
    energy = np.mean(np.sum(points ** 2, axis=1))
    sigma = np.sqrt(energy / 10.0 ** (esn0_db / 10.0) / 2.0)
    nodes, weights = roots_legendre(24)
    # One point of each orbit of the square's symmetry group
    total = 0.0
    for point in points:
        if point[0] < 0 or point[1] < point[0]:
            continue
        orbit = 8 if 0 < point[0] < point[1] else 4
        total += orbit * (1.0 - correct_probability(point, points, sigma, nodes, weights))
    return total / len(points)


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_ser.py OUTPUT_OF_TB_SER")
    failures = 0
    seen = {"ser": 0, "quantile": 0, "erfc": 0}
    for line in open(sys.argv[1]):
        fields = line.split()
        if not fields or fields[0] not in seen:
            continue
        seen[fields[0]] += 1
        if fields[0] == "ser":
            modulation, esn0_db, value = int(fields[1]), float(fields[2]), float(fields[3])
            want = symbol_error_rate(BITS[modulation], esn0_db)
            error = abs(value - want) / want
            ok = error <= SER_TOLERANCE
            print(f"{2 ** BITS[modulation]:5d} points at {esn0_db:5.2f} dB: harness {value:.6e}, "
                  f"SciPy {want:.6e}, relative difference {error:.1e}{'' if ok else ' FAIL'}")
        elif fields[0] == "quantile":
            mean, value = float(fields[1]), int(fields[2])
            want = 0 if mean == 0.0 else int(poisson.ppf(1.0 - 1.0e-6, mean))
            ok = value == want
            print(f"Poisson quantile at 1e-6 of mean {mean:g}: harness {value}, SciPy {want}"
                  f"{'' if ok else ' FAIL'}")
        else:
            x, value = float(fields[1]), float(fields[2])
            want = erfc(x)
            error = abs(value - want) / want
            ok = error <= ERFC_TOLERANCE
            print(f"erfc({x:g}): harness {value:.9e}, SciPy {want:.9e}{'' if ok else ' FAIL'}")
        failures += not ok
    if min(seen.values()) == 0:
        print(f"FAIL: the bench output lacks a kind of line, counts {seen}")
        return 1
    print("FAIL" if failures else "PASS", f"{sum(seen.values())} values compared, {failures} differ")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
