import numpy as np

# CONSTELLATIONS
MODULATIONS = {
    "qpsk": (0, 2, None),
    "qam16": (1, 4, None),
    "qam32": (2, 6, 3),
    "qam64": (3, 8, None),
    "qam128": (4, 12, 7),
    "qam256": (5, 16, None),
    "qam512": (6, 24, 15),
    "qam1024": (7, 32, None),
}


def mod_code(name):
    return MODULATIONS[name][0]


def constellation(name):
    """Every point of the modulation, cross corners removed."""
    _, levels, corner = MODULATIONS[name]
    axis = np.arange(-(levels - 1), levels, 2)
    i_axis, q_axis = np.meshgrid(axis, axis, indexing="ij")
    i_axis = i_axis.ravel()
    q_axis = q_axis.ravel()
    keep = np.ones(i_axis.size, dtype=bool)
    if corner is not None:
        keep = ~((np.abs(i_axis) > corner) & (np.abs(q_axis) > corner))
    return (i_axis[keep] + 1j * q_axis[keep]).astype(complex)


def outer_radius(name):
    return np.max(np.abs(constellation(name)))


def mean_energy(name):
    return np.mean(np.abs(constellation(name)) ** 2)


# POWER GATE
def tau_count(points, tau):
    return int(np.count_nonzero(np.abs(points) ** 2 > tau**2))


def radii_squared(points):
    """Distinct squared radii with their point counts, largest first."""
    values, counts = np.unique(np.rint(np.abs(points) ** 2).astype(int), return_counts=True)
    return [(int(value), int(count)) for value, count in zip(values[::-1], counts[::-1])]


def gate_taus(points):
    """One tau inside each gap between adjacent radii, plus zero."""
    radii = np.sqrt([value for value, _ in radii_squared(points)][::-1])
    return [0.0] + [float((low + high) / 2) for low, high in zip(radii, radii[1:])]


# POLARITY DECISION
def polarity(values):
    """Sign decision with zero taken as positive, as a sign bit gives it."""
    return np.where(values >= 0, 1.0, -1.0)


def pd_output(q, tau):
    """Im(q/p) with p = A(P_I + jP_Q) and A = 1, zero where gated off.

    Returns (output, active). The detector scale is applied by the caller.
    """
    p_i = polarity(q.real)
    p_q = polarity(q.imag)
    active = np.abs(q) ** 2 > tau**2
    out = 0.5 * (p_i * q.imag - p_q * q.real)
    return np.where(active, out, 0.0), active


def eq8_mean(points, tau, theta, amplitude=1.0, polarity_i=None, polarity_q=None):
    """Mean PD output over the N selected points at phase theta, equation (8)
    of Kim, Cho and Choi, section III.1, with every A_k equal to amplitude.

    theta is the phase error in radians. polarity_i and polarity_q may give
    the polarity decisions of the received points when they are known from
    the quantized stimulus (they only differ from the float ones on an axis).
    """
    gate = np.abs(points) ** 2 > tau**2
    rotated = points[gate] * np.exp(1j * theta)
    radius = np.abs(rotated)
    angle = np.angle(rotated)
    p_i = polarity(rotated.real) if polarity_i is None else polarity_i[gate]
    p_q = polarity(rotated.imag) if polarity_q is None else polarity_q[gate]
    count = rotated.size
    if count == 0:
        return 0.0
    terms = radius / amplitude * (p_i * np.sin(angle) - p_q * np.cos(angle))
    return float(np.sum(terms) / (2 * count))


def eq9_variance(points, tau, theta, amplitude=1.0, polarity_i=None, polarity_q=None):
    """Variance of the PD output over the selected points, equation (9) of
    Kim, Cho and Choi, section III.1."""
    gate = np.abs(points) ** 2 > tau**2
    rotated = points[gate] * np.exp(1j * theta)
    radius = np.abs(rotated)
    angle = np.angle(rotated)
    p_i = polarity(rotated.real) if polarity_i is None else polarity_i[gate]
    p_q = polarity(rotated.imag) if polarity_q is None else polarity_q[gate]
    count = rotated.size
    if count == 0:
        return 0.0
    square = (radius / (2 * amplitude)) ** 2 * (1 - 2 * p_i * p_q * np.sin(angle) * np.cos(angle))
    mean = eq8_mean(points, tau, theta, amplitude, polarity_i, polarity_q)
    return float(np.sum(square) / count - mean**2)


# DECISION DIRECTED
def slice_points(q, name):
    """Nearest point per axis, clamped to the outer level, cross corners moved in."""
    _, levels, corner = MODULATIONS[name]
    outer = levels - 1

    def axis(values):
        return np.clip(2 * np.floor(values / 2) + 1, -outer, outer)

    dec_i = axis(q.real)
    dec_q = axis(q.imag)
    if corner is not None:
        # a point in a missing corner goes to the nearer of the two edge points
        inside = (np.abs(dec_i) > corner) & (np.abs(dec_q) > corner)
        move_i = inside & (np.abs(q.real) - corner <= np.abs(q.imag) - corner)
        move_q = inside & ~move_i
        dec_i = np.where(move_i, np.sign(dec_i) * corner, dec_i)
        dec_q = np.where(move_q, np.sign(dec_q) * corner, dec_q)
    return dec_i + 1j * dec_q


DD_FLOOR = {"qpsk": 2, "qam16": 2, "qam32": 2, "qam64": 5, "qam128": 10, "qam256": 21,
            "qam512": 41, "qam1024": 85}


def dd_output(q, name):
    """Im(q / a) with a the decision, equation (3) of Kim, Cho and Choi, the norm floored."""
    decision = slice_points(q, name)
    return (q * np.conj(decision)).imag / np.maximum(np.abs(decision) ** 2, DD_FLOOR[name])


# LINEAR RANGE
def sine_deviation(limit, step):
    """Deviation of sin from its least-squares line through zero, as a
    fraction of sin(limit), on the grid the linearity check uses."""
    theta = np.radians(np.arange(-limit, limit + step / 2, step))
    return line_deviation(theta, np.sin(theta))[1]


def line_deviation(theta, mean):
    """Least-squares slope through zero and the largest deviation from that
    line as a fraction of the largest output in the range."""
    slope = float(theta @ mean / (theta @ theta))
    deviation = np.max(np.abs(mean - slope * theta)) / np.max(np.abs(mean))
    return slope, float(deviation)


def is_linear(theta, mean, tolerance):
    slope, deviation = line_deviation(theta, mean)
    monotonic = bool(np.all(np.diff(mean) > 0))
    return monotonic and deviation <= tolerance, monotonic, slope, deviation


# NOISE
def noise_sigma(name, snr_db):
    """Per-axis noise deviation in level units for an Es/N0 in dB."""
    return float(np.sqrt(mean_energy(name) / 10 ** (snr_db / 10) / 2))
