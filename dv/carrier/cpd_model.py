"""Conditional polar detector: the integer detector and the paper's characteristic."""
import math

import numpy as np

GRID = 512
OUTER = [1, 3, 5, 7, 11, 15, 23, 31]
CORNER = [None, None, 3, None, 7, None, 15, None]

# RING-CLASS WEIGHTS OF HOFFMANN'S EQUATION (42), UQ1.3, CLASS 0 FIRST
# The unit's 256-QAM default (0.5 on every class) is not among them.
DEFAULT_WEIGHTS = [[8, 2, 2, 2, 2, 2, 2, 2]] * 6 + [[8, 1, 1, 1, 1, 1, 1, 1]] + [[8, 2, 2, 2, 2, 2, 2, 2]]


def constellation(mod):
    axis = np.arange(-OUTER[mod], OUTER[mod] + 1, 2)
    i, q = np.meshgrid(axis, axis)
    keep = np.ones(i.shape, bool) if CORNER[mod] is None else ~(
        (np.abs(i) > CORNER[mod]) & (np.abs(q) > CORNER[mod]))
    return (i[keep] + 1j * q[keep]).ravel()


class Rings:
    """Nominal amplitudes of one constellation, their thresholds, angles and classes."""

    def __init__(self, mod):
        pts = constellation(mod)
        norms = np.rint(np.abs(pts) ** 2).astype(int)
        self.norms = np.unique(norms)
        radii = np.sqrt(self.norms)
        self.thresholds = (radii[:-1] + radii[1:]) / 2
        self.angles = [np.angle(pts[norms == n]) for n in self.norms]
        first = (pts.real > 0) & (pts.imag > 0)
        self.classes = np.array([min(int(np.sum(first & (norms == n))), 8) - 1 for n in self.norms])

    def ring(self, radius):
        return np.searchsorted(self.thresholds, radius, side="right")

    def offset(self, ring, angle):
        """Signed angle from the nearest nominal angle, and whether two are equally near."""
        delta = np.angle(np.exp(1j * (angle - self.angles[ring])))
        order = np.argsort(np.abs(delta))
        tied = len(delta) > 1 and abs(delta[order[1]]) - abs(delta[order[0]]) < 1e-9
        return delta[order[0]], tied


# INTEGER DETECTOR
class Detector:
    def __init__(self):
        self.rings = [Rings(mod) for mod in range(8)]
        self.cache = {}

    def cell(self, mod, u, v):
        key = (mod, u, v)
        if key not in self.cache:
            rings = self.rings[mod]
            if u == v:
                self.cache[key] = (0, 0, 0)
            else:
                ring = int(rings.ring(math.hypot(2 * u + 1, 2 * v + 1) / 4))
                delta, tied = rings.offset(ring, math.atan2(2 * v + 1, 2 * u + 1))
                on_point = abs(delta) < 1e-12
                active = not (tied or on_point)
                self.cache[key] = (int(active), int(active and delta < 0), int(rings.classes[ring]))
        return self.cache[key]

    def run(self, q_i, q_q, mod, weights):
        """(active, err) of one job. weights are the eight resolved UQ1.3 weights."""
        mag_i = min(abs(q_i), 32767)
        mag_q = min(abs(q_q), 32767)
        flip = (q_i < 0) != (q_q < 0)
        u = mag_i >> 8
        v = mag_q >> 8
        limit = 2 * OUTER[mod] + 1
        u, v = min(u, limit), min(v, limit)
        if v > u:
            u, v, flip = v, u, not flip
        active, negative, ring_class = self.cell(mod, u, v)
        weight = weights[ring_class]
        if not active or weight == 0:
            return 0, 0
        value = weight << 10
        return 1, -value if negative != flip else value


def resolve(register, mod):
    """RING_W word to the eight weights in use."""
    if register == 0:
        return list(DEFAULT_WEIGHTS[mod])
    return [(register >> (4 * k)) & 15 for k in range(8)]


# PAPER'S CHARACTERISTIC, HOFFMANN SECTION 4, EQUATIONS (40) AND (41)
def characteristic(mod, degrees, weights):
    """Mean of w(R) sgn(theta) over the noiseless constellation rotated by each phase, in units of 1.0."""
    rings = Rings(mod)
    pts = constellation(mod)
    result = []
    for phase in np.atleast_1d(degrees):
        rotated = pts * np.exp(1j * np.radians(phase))
        total = 0.0
        for point in rotated:
            ring = int(rings.ring(abs(point)))
            delta, tied = rings.offset(ring, np.angle(point))
            if not tied and abs(delta) > 1e-12:
                total += weights[rings.classes[ring]] / 8 * np.sign(delta)
        result.append(total / len(pts))
    return np.array(result)
