from model.constellation import outer_level, points
from model.fixed import rnd, rnds, sat, trunc

ERR_W = 16


def pd_gain(mod):
    level = outer_level(mod)
    return ((1 << 16) + level) // (2 * level)  # round(2^15 / L)


def pd_detector(q_i, q_q, tau, mod):
    """Polarity-decision detector, returns (active, err) in Q3.13."""
    power = q_i * q_i + q_q * q_q
    gate = trunc(tau * tau, 2)
    active = power > gate
    sign_i = 1 if q_i >= 0 else -1
    sign_q = 1 if q_q >= 0 else -1
    cross = sign_i * q_q - sign_q * q_i
    err = sat(rnds(cross * pd_gain(mod), 12), ERR_W)
    return active, err if active else 0


# Floor of the DD norm by MOD, an eighth of the mean symbol energy in level units
DD_FLOOR = (2, 2, 2, 5, 10, 21, 41, 85)


def reciprocal(norm):
    exponent = (norm - 1).bit_length()  # ceil(log2(norm))
    mantissa = ((1 << (16 + exponent)) + norm) // (2 * norm)
    return exponent, mantissa


def dd_reciprocal(mag_i, mag_q, floor=0):
    """(exponent, mantissa) of the table entry for odd magnitudes, the norm raised to the floor."""
    mag_i -= 1 - (mag_i & 1)
    mag_q -= 1 - (mag_q & 1)
    return reciprocal(max(mag_i * mag_i + mag_q * mag_q, floor))


def dd_detector(q_i, q_q, dec_i, dec_q, floor=0):
    cross = q_q * dec_i - q_i * dec_q
    exponent, mantissa = dd_reciprocal(abs(dec_i), abs(dec_q), floor)
    return sat(rnd(cross * mantissa, 11 + exponent), ERR_W)


# CONDITIONAL POLAR-DECISION DETECTOR

def ring_weights_default(mod):
    return 0x11111118 if mod == 6 else 0x22222228


def cpd_cell(centre_x, centre_y, rings):
    """Entry (active, negative, class) of the cell whose centre is (X/4, Y/4) in level units.

    Everything is compared in integers: radii through squared sums, the nearest
    nominal angle through the dot product with points of one ring, whose norms
    are equal.
    """
    if centre_x == centre_y:
        return 0, 0, 0
    norm = centre_x * centre_x + centre_y * centre_y

    # Ring by the midpoints of the radii, with the centre scaled by 4
    ring = len(rings) - 1
    for index in range(len(rings) - 1):
        inner, outer = 4 * rings[index][0], 4 * rings[index + 1][0]
        excess = norm - inner - outer
        if excess < 0 or excess * excess < 4 * inner * outer:
            ring = index
            break
    _, ring_points, ring_class = rings[ring]

    # Nearest nominal angle
    dots = [centre_x * a + centre_y * b for a, b in ring_points]
    best = max(dots)
    nearest = [point for point, dot in zip(ring_points, dots) if dot == best]
    if len(nearest) > 1:
        return 0, 0, 0
    a, b = nearest[0]
    cross = a * centre_y - b * centre_x  # positive when the centre is counter-clockwise
    if cross == 0:
        return 0, 0, 0
    return 1, int(cross < 0), ring_class


def cpd_rings(mod):
    """(squared radius, points, class) of every ring, innermost first."""
    grid = [tuple(int(c) for c in p) for p in points(mod)]
    rings = []
    for radius in sorted({a * a + b * b for a, b in grid}):
        ring_points = [(a, b) for a, b in grid if a * a + b * b == radius]
        per_quadrant = sum(1 for a, b in ring_points if a > 0 and b > 0)
        rings.append((radius, ring_points, min(per_quadrant, 8) - 1))
    return rings


def cpd_table(mod):
    """Entries by (u, v) below the diagonal, 0 <= v < u <= 2L + 1."""
    rings = cpd_rings(mod)
    top = 2 * outer_level(mod) + 1
    return {(u, v): cpd_cell(2 * u + 1, 2 * v + 1, rings)
            for u in range(top + 1) for v in range(u)}


CPD_TABLES = {}


def cpd_detector(q_i, q_q, mod, ring_w):
    """Conditional polar decision, returns (active, err) in Q3.13. ring_w is used as given."""
    if mod not in CPD_TABLES:
        CPD_TABLES[mod] = cpd_table(mod)
    top = 2 * outer_level(mod) + 1
    a, b = abs(q_i), abs(q_q)
    flip = (q_i < 0) != (q_q < 0)
    u, v = min(trunc(a, 8), top), min(trunc(b, 8), top)
    if trunc(b, 8) > trunc(a, 8):
        u, v, flip = v, u, not flip
    active, negative, ring_class = CPD_TABLES[mod].get((u, v), (0, 0, 0))
    weight = (ring_w >> (4 * ring_class)) & 0xF
    if not (active and weight):
        return False, 0
    err = weight << 10
    return True, -err if bool(negative) != flip else err
