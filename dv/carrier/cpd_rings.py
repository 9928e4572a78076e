#!/usr/bin/env python3
"""Area of the CPD characteristic lost per ring, and with the table reaching further out."""
import numpy as np

import cpd_model

DEGREES = np.arange(-45, 45)
MODS = {1: "16-QAM", 3: "64-QAM", 5: "256-QAM"}
EXTRA_CELLS = (0, 2, 4, 8)


def table_output(detector, point, mod, weights, extra):
    """The detector of cpd_model with its last cell moved out by extra cells."""
    q_i, q_q = int(round(point.real * cpd_model.GRID)), int(round(point.imag * cpd_model.GRID))
    flip = (q_i < 0) != (q_q < 0)
    limit = 2 * cpd_model.OUTER[mod] + 1 + extra
    u, v = min(min(abs(q_i), 32767) >> 8, limit), min(min(abs(q_q), 32767) >> 8, limit)
    if v > u:
        u, v, flip = v, u, not flip
    active, negative, ring_class = detector.cell(mod, u, v)
    if not active or weights[ring_class] == 0:
        return 0.0
    value = weights[ring_class] / 8
    return -value if negative != flip else value


def main():
    detector = cpd_model.Detector()
    for mod, name in MODS.items():
        rings = cpd_model.Rings(mod)
        points = cpd_model.constellation(mod)
        weights = cpd_model.DEFAULT_WEIGHTS[mod]
        norms = np.rint(np.abs(points) ** 2).astype(int)
        paper = cpd_model.characteristic(mod, DEGREES, weights)
        sign = np.sign(paper)
        lost = {}
        areas = []
        for extra in EXTRA_CELLS:
            curve = np.zeros(DEGREES.size)
            for k, phase in enumerate(DEGREES):
                rotated = points * np.exp(1j * np.radians(phase))
                for point, norm in zip(rotated, norms):
                    value = table_output(detector, point, mod, weights, extra)
                    curve[k] += value / points.size
                    if extra == 0:
                        ring = int(rings.ring(abs(point)))
                        delta, tied = rings.offset(ring, np.angle(point))
                        exact = 0.0 if tied or abs(delta) < 1e-12 else \
                            weights[rings.classes[ring]] / 8 * np.sign(delta)
                        lost[norm] = lost.get(norm, 0.0) + \
                            (exact - value) * sign[k] / points.size / DEGREES.size
            areas.append(np.mean(np.abs(curve)))
        print(f"{name}: area {areas[0]:.3f}, paper {np.mean(np.abs(paper)):.3f}")
        worst = sorted(lost.items(), key=lambda item: -item[1])[:6]
        print("  area lost by ring (norm in level units): "
              + ", ".join(f"{norm} {value:.4f}" for norm, value in worst))
        print("  with the last cell at 2L + 1 + " + ", ".join(
            f"{extra}: {area:.3f}" for extra, area in zip(EXTRA_CELLS, areas)))


if __name__ == "__main__":
    main()
