from model.constellation import outer_level, points
from model.fixed import rnd, rnds, sat, trunc, wrap

ERR_W = 16


def pd_gain(mod):
    level = outer_level(mod)
    return ((1 << 16) + level) // (2 * level)  # round(2^15 / L)


def power_gate(q_i, q_q, tau):
    """q_I^2 + q_Q^2 > tau^2, with tau in UQ6.10 level units and q on the common grid."""
    return q_i * q_i + q_q * q_q > trunc(tau * tau, 2)


def pd_detector(q_i, q_q, tau, mod):
    """Polarity-decision detector, returns (active, err) in Q3.13."""
    active = power_gate(q_i, q_q, tau)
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
    return {5: 0x44444444, 6: 0x11111118}.get(mod, 0x22222228)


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


# COARSE FREQUENCY ESTIMATOR

COARSE_ATAN = (1073741824, 633866811, 334917815, 170009512, 85334662, 42708931, 21359677,
               10680490, 5340327, 2670173, 1335088, 667544, 333772, 166886, 83443, 41722)
FOURTH_STEPS = 10
FOURTH_SCALE = (9, 11, 12, 13, 14, 15, 16, 17)  # u to v by MOD
FOURTH_SHIFT = 11  # leaky average of the fourth-power line
CROSS_MODS = (2, 4, 6)
R3_SHIFT = {}  # R3 averaging shift by MOD where it is not 10, set by the echo studies' trials
CORR_W = 31
FOURTH_W = 25
NORM_W = 14  # largest magnitude bit of the normalized correlations


def cordic_vector(r_i, r_q, steps=16):
    """Vectoring CORDIC. Returns z (half turns times 2^32, mod 2^32) and the fold."""
    fold = r_i < 0
    x, y = (-r_i, -r_q) if fold else (r_i, r_q)
    x, y, z = trunc(x, 1), trunc(y, 1), 0
    for step in range(steps):
        angle = COARSE_ATAN[step]
        if y >= 0:
            x, y, z = x + trunc(y, step), y - trunc(x, step), z + angle
        else:
            x, y, z = x - trunc(y, step), y + trunc(x, step), z - angle
    return wrap(z, 32), fold


def lag_pair(late, early, late2, early2):
    """t(late conj(early)) + t(late2 conj(early2)), each real product truncated by 3 bits."""
    (a_i, a_q), (b_i, b_q), (c_i, c_q), (d_i, d_q) = late, early, late2, early2
    r_i = trunc(a_i * b_i, 3) + trunc(a_q * b_q, 3) + trunc(c_i * d_i, 3) + trunc(c_q * d_q, 3)
    r_q = trunc(a_q * b_i, 3) - trunc(a_i * b_q, 3) + trunc(c_q * d_i, 3) - trunc(c_i * d_q, 3)
    return r_i, r_q


def leaky(average, value, shift=10):
    return tuple(a + trunc(v - a, shift) for a, v in zip(average, value))


def leaky_round(average, value, shift):
    return tuple(a + trunc(v - a + (1 << (shift - 1)), shift) for a, v in zip(average, value))


def square(value, shift):
    v_i, v_q = value
    return (sat(trunc(v_i * v_i - v_q * v_q, shift), 12), sat(trunc(v_i * v_q, shift - 1), 12))


def fourth_term(ontime, previous, mod):
    """(x(n) conj(x(n-1)))^4 with the truncations and saturations of the datapath."""
    (o_i, o_q), (p_i, p_q) = ontime, previous
    u_i = trunc(o_i * p_i, 3) + trunc(o_q * p_q, 3)
    u_q = trunc(o_q * p_i, 3) - trunc(o_i * p_q, 3)
    shift = FOURTH_SCALE[mod]
    v = (sat(trunc(u_i, shift), 12), sat(trunc(u_q, shift), 12))
    w_i, w_q = square(v, 8)
    return w_i * w_i - w_q * w_q, 2 * w_i * w_q


def normalize(r1, r3):
    """Shifts both correlations alike so that the largest part fits NORM_W + 1 bits."""
    magnitude = 0
    for part in r1 + r3:
        magnitude |= part if part >= 0 else ~part
    shift = max(0, magnitude.bit_length() - NORM_W)
    return tuple(trunc(p, shift) for p in r1), tuple(trunc(p, shift) for p in r3)


def root2(value):
    """value x 1.4140625"""
    return value + trunc(value, 2) + trunc(value, 3) + trunc(value, 5) + trunc(value, 7)


AGREE_RANGE = 2**25  # Rs/128
NEAR_STEPS = 10
R3_STEPS = 10


def quarter_metrics(r1, r3, fine, sincos, rotate):
    """The resolver's metrics M(0), M(+1), M(-1), M(+2), M(-2) about a fine frequency."""
    phase = trunc(fine, 1)  # pi fine in turns times 2^32
    n1, n3 = normalize(r1, r3)
    n3 = tuple(-(trunc(p, 2) + trunc(p, 4) + trunc(p, 7)) for p in n3)  # R3 weight -0.3203
    v1 = rotate(n1, *sincos(phase))
    v3 = rotate(n3, *sincos(wrap(3 * phase, 32)))
    return (root2(v1[0]) + root2(v3[0]),
            v1[0] + v1[1] - v3[0] + v3[1],
            v1[0] - v1[1] - v3[0] - v3[1],
            root2(v1[1]) - root2(v3[1]),
            root2(v3[1]) - root2(v1[1]))


def quarter_pick(metrics):
    """The multiple of Rs/4 whose metric is largest, the earlier one on a tie."""
    first = (1, metrics[1]) if metrics[1] > metrics[0] else (0, metrics[0])
    second = (2, metrics[3]) if metrics[3] > metrics[2] else (-1, metrics[2])
    best = second if second[1] > first[1] else first
    best = (-2, metrics[4]) if metrics[4] > best[1] else best
    return best[0]


def resolve(r1, r3, line, sincos, rotate, fine=None):
    """Fourth-power frequency, resolved modulo Rs/4 by the lag-T/2 and lag-3T/2 correlations.

    A given fine frequency takes the place of the line's. Returns the
    resolved frequency and whether the lag-T/2 angle lies within Rs/128 of it.
    """
    lag, _ = cordic_vector(*r1, NEAR_STEPS)
    if fine is None:
        z, fold = cordic_vector(*line, FOURTH_STEPS)
        angle = wrap(trunc(z, 1) + (2**31 if fold else 0), 32)  # whole turns times 2^32
        fine = trunc(angle, 2)
    multiple = quarter_pick(quarter_metrics(r1, r3, fine, sincos, rotate))
    candidate = wrap(fine + multiple * 2**30, 32)
    return candidate, -AGREE_RANGE <= wrap(lag - candidate, 32) < AGREE_RANGE


def r3_frequency(angle, r3):
    """The lag-3T/2 frequency nearest the lag-T/2 angle, in carrier units.

    The angle of R3 counts half turns, so R3 and -R3 give the same three
    candidates. d / 3 is taken as d x floor(2^32 / 3) / 2^32, in two steps.
    """
    angle3, _ = cordic_vector(*r3, R3_STEPS)
    difference = wrap(angle3 - 3 * angle, 32)
    third = sum(trunc(difference, shift) for shift in (4, 6, 8, 10))
    return wrap(angle + 4 * third + trunc(third, 6) + trunc(third, 14) + trunc(third, 22), 32)


class CoarseEstimator:
    """Lag-T/2, lag-3T/2 and fourth-power lag-T averages of the FFE's centre pair."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.previous = (0, 0)  # x(n-1)
        self.previous2 = (0, 0)  # x(n-2)
        self.previous_mid = (0, 0)  # x_m(n-1)
        self.r1 = (0, 0)
        self.r3 = (0, 0)
        self.line = (0, 0)
        self.coarse = 0
        self.resolved = 0
        self.r3_freq = 0

    def step(self, centre, mod, sincos, rotate, applied=0):
        """One job with the centre pair (x_m, x). Returns COARSE_FREQ.

        applied is the channel's applied frequency after its previous job. A
        cross constellation resolves about its low 30 bits instead of the line.
        """
        mid, ontime = centre
        fine = wrap(applied, 30) if mod in CROSS_MODS else None
        candidate, near = resolve(self.r1, self.r3, self.line, sincos, rotate, fine)
        self.resolved = candidate
        self.r1 = leaky(self.r1, lag_pair(mid, self.previous, ontime, mid))
        self.r3 = leaky(self.r3, lag_pair(mid, self.previous2, ontime, self.previous_mid),
                        R3_SHIFT.get(mod, 10))
        self.line = leaky_round(self.line, fourth_term(ontime, self.previous, mod), FOURTH_SHIFT)
        angle, _ = cordic_vector(*self.r1)
        self.coarse = angle if mod in CROSS_MODS or near else candidate
        self.r3_freq = r3_frequency(angle, self.r3)
        self.previous2, self.previous, self.previous_mid = self.previous, ontime, mid
        return self.coarse
