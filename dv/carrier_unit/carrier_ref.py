"""Bit-accurate reference of the carrier unit, written from its datapath section."""
import math

import numpy as np

# MODULATIONS, CODE: (OUTER LEVEL, CORNER LIMIT OR NONE)
MODULATIONS = {0: (1, None), 1: (3, None), 2: (5, 3), 3: (7, None),
               4: (11, 7), 5: (15, None), 6: (23, 15), 7: (31, None)}
DEFAULT_TAU = {0: (1024, 1024), 1: (3791, 3791), 2: (5596, 5596), 3: (8304, 9473),
               4: (12024, 12024), 5: (17194, 18369), 6: (25040, 25040), 7: (34604, 36492)}
GEAR_ACQ, GEAR_NARROW, GEAR_TRACK, GEAR_HANDOVER = 0, 1, 2, 3
DET_PD, DET_CPD, DET_DD = 0, 1, 2


def trunc(x, s):
    return x >> s


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def rnds(x, s):
    return rnd(x, s) if x >= 0 else (x + (1 << (s - 1)) - 1) >> s


def sat(x, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, x))


def wrap(x, w):
    half = 1 << (w - 1)
    return ((x + half) & ((1 << w) - 1)) - half


def points(mod):
    outer, corner = MODULATIONS[mod]
    axis = range(-outer, outer + 1, 2)
    return [(i, q) for i in axis for q in axis
            if corner is None or not (abs(i) > corner and abs(q) > corner)]


def slicer(q_i, q_q, mod):
    """Nearest odd level per axis, then the nearest valid point of a cross constellation."""
    outer, corner = MODULATIONS[mod]

    def axis(value):
        level = 2 * math.floor(value / 1024) + 1
        return max(-outer, min(outer, level))

    dec_i, dec_q = axis(q_i), axis(q_q)
    if corner is not None and abs(dec_i) > corner and abs(dec_q) > corner:
        # move along the axis that is farther inside the corner
        if abs(q_i) - corner * 512 < abs(q_q) - corner * 512:
            dec_i = corner if dec_i > 0 else -corner
        else:
            dec_q = corner if dec_q > 0 else -corner
    return dec_i, dec_q


# DETECTORS
def pd_gain(mod):
    outer = MODULATIONS[mod][0]
    return ((1 << 16) + outer) // (2 * outer)


def power_gate(q_i, q_q, tau):
    return q_i * q_i + q_q * q_q > trunc(tau * tau, 2)


def pd_detector(q_i, q_q, tau, mod):
    active = power_gate(q_i, q_q, tau)
    sign_i = -1 if q_i < 0 else 1
    sign_q = -1 if q_q < 0 else 1
    cross = sign_i * q_q - sign_q * q_i
    err = sat(rnds(cross * pd_gain(mod), 12), 16)
    return active, err if active else 0


DD_FLOOR = (2, 2, 2, 5, 10, 21, 41, 85)


def recip_entry(mag_i, mag_q, mod):
    norm = max(mag_i * mag_i + mag_q * mag_q, DD_FLOOR[mod])
    exponent = (norm - 1).bit_length()
    return ((1 << (16 + exponent)) + norm) // (2 * norm), exponent


def dd_fold(level):
    mag = abs(level)
    if mag == 0:
        return 1
    return mag if mag & 1 else mag - 1


def dd_detector(q_i, q_q, dec_i, dec_q, mod):
    cross = q_q * dec_i - q_i * dec_q
    mantissa, exponent = recip_entry(dd_fold(dec_i), dd_fold(dec_q), mod)
    return sat(rnd(cross * mantissa, 11 + exponent), 16)


DEFAULT_RING_W = {mod: {5: 0x44444444, 6: 0x11111118}.get(mod, 0x22222228) for mod in range(8)}
CPD_TABLE = {}


def cpd_rings(mod):
    """Squared radii in ascending order and the points of each."""
    rings = {}
    for i, q in points(mod):
        rings.setdefault(i * i + q * q, []).append((i, q))
    return sorted(rings.items())


def cpd_cell(mod, u, v):
    """(active, negative, ring class) of the folded cell (u, v)."""
    key = (mod, u, v)
    if key in CPD_TABLE:
        return CPD_TABLE[key]
    rings = cpd_rings(mod)
    x, y = (2 * u + 1) / 4, (2 * v + 1) / 4
    radius = math.hypot(x, y)
    ring = 0
    while ring + 1 < len(rings) and radius >= (math.sqrt(rings[ring][0]) + math.sqrt(rings[ring + 1][0])) / 2:
        ring += 1
    members = rings[ring][1]
    ring_class = min(sum(1 for i, q in members if i > 0 and q > 0), 8) - 1
    angle = math.atan2(y, x)
    offsets = sorted((abs(d), d) for d in
                     (math.remainder(angle - math.atan2(q, i), 2 * math.pi) for i, q in members))
    tied = len(offsets) > 1 and offsets[1][0] - offsets[0][0] < 1e-9
    on_point = any((2 * u + 1) * q == (2 * v + 1) * i for i, q in members if i > 0 and q > 0)
    if u == v or tied or on_point:
        entry = (False, False, ring_class)
    else:
        entry = (True, offsets[0][1] < 0, ring_class)
    CPD_TABLE[key] = entry
    return entry


def cpd_detector(q_i, q_q, mod, ring_w):
    """Conditional polar detector with the eight weights of ring_w (UQ1.3 nibbles) as given."""
    limit = 2 * MODULATIONS[mod][0] + 1
    u = min(abs(q_i) >> 8, limit)
    v = min(abs(q_q) >> 8, limit)
    flip = (q_i < 0) != (q_q < 0)
    if v > u:
        u, v, flip = v, u, not flip
    active, negative, ring_class = cpd_cell(mod, u, v)
    weight = (ring_w >> (4 * ring_class)) & 15
    if not active or weight == 0:
        return False, 0
    return True, -(weight << 10) if negative != flip else weight << 10


# SIN/COS AND ROTATOR
TRIG_POINTS = 4096


def trig_table(k):
    angle = 2 * math.pi * k / TRIG_POINTS
    return math.floor(16384 * math.sin(angle) + 0.5), math.floor(16384 * math.cos(angle) + 0.5)


TRIG = [trig_table(k) for k in range(TRIG_POINTS // 8 + 1)]


def sincos(phase):
    """(sin, cos) in Q2.14 for a 32-bit phase, one turn is 2^32."""
    index = ((phase >> 19) + 1) >> 1 & (TRIG_POINTS - 1)
    quadrant, position = index >> 10, index & 1023
    if position <= 512:
        first_sin, first_cos = TRIG[position]
    else:
        first_cos, first_sin = TRIG[1024 - position]
    return [(first_sin, first_cos), (first_cos, -first_sin),
            (-first_sin, -first_cos), (-first_cos, first_sin)][quadrant]


def derotate(x_i, x_q, sin, cos):
    return sat(rnd(x_i * cos + x_q * sin, 14), 16), sat(rnd(x_q * cos - x_i * sin, 14), 16)


def rotate(x_i, x_q, sin, cos):
    return sat(rnd(x_i * cos - x_q * sin, 14), 16), sat(rnd(x_q * cos + x_i * sin, 14), 16)


# COARSE FREQUENCY
COARSE_SHIFT = 10
LINE_SHIFT = 11
LINE_STEPS = 10
LINE_SCALE = (9, 11, 12, 13, 14, 15, 16, 17)
CROSS = (2, 4, 6)
ATAN = [math.floor(math.atan(2.0 ** -i) / math.pi * 2 ** 32 + 0.5) for i in range(16)]


def lag_sample(late, early, late2, early2):
    """late conj(early) + late2 conj(early2), each real product truncated by 3 bits."""
    def term(a, b):
        return (a * b) >> 3

    return (term(late[0], early[0]) + term(late[1], early[1])
            + term(late2[0], early2[0]) + term(late2[1], early2[1]),
            term(late[1], early[0]) - term(late[0], early[1])
            + term(late2[1], early2[0]) - term(late2[0], early2[1]))


def average(old_value, sample, shift=COARSE_SHIFT, rounded=False):
    half = 1 << (shift - 1) if rounded else 0
    return tuple(old + ((new - old + half) >> shift) for old, new in zip(old_value, sample))


def line_sample(x, prev, mod):
    """(x conj(prev))^4 through the scaling, truncations and saturations of the datapath."""
    u_i = ((x[0] * prev[0]) >> 3) + ((x[1] * prev[1]) >> 3)
    u_q = ((x[1] * prev[0]) >> 3) - ((x[0] * prev[1]) >> 3)
    v_i, v_q = sat(u_i >> LINE_SCALE[mod], 12), sat(u_q >> LINE_SCALE[mod], 12)
    w_i, w_q = sat((v_i * v_i - v_q * v_q) >> 8, 12), sat((v_i * v_q) >> 7, 12)
    return w_i * w_i - w_q * w_q, 2 * w_i * w_q


def cordic(corr, steps=16):
    """Twice the angle of the correlation, one turn per symbol is 2^32, and the fold."""
    x, y = corr
    fold = x < 0
    if fold:
        x, y = -x, -y
    x, y, z = x >> 1, y >> 1, 0
    for step in range(steps):
        if y >= 0:
            x, y, z = x + (y >> step), y - (x >> step), z + ATAN[step]
        else:
            x, y, z = x - (y >> step), y + (x >> step), z - ATAN[step]
    return z & 0xFFFFFFFF, fold


def cordic_freq(corr):
    return cordic(corr)[0]


def root2(value):
    return value + (value >> 2) + (value >> 3) + (value >> 5) + (value >> 7)


def resolved_freq(corr, corr3, line, fine=None):
    """Fourth-power frequency, or the given fine frequency, plus the multiple of Rs/4 that the
    two correlations favour."""
    if fine is None:
        z, fold = cordic(line, LINE_STEPS)
        turns = wrap(((z >> 1) | (z & 0x80000000)) ^ (fold << 31), 32)
        fine = turns >> 2
    phase1 = (fine >> 1) & 0xFFFFFFFF
    magnitude = 0
    for part in corr + corr3:
        magnitude |= part if part >= 0 else ~part
    shift = max(0, magnitude.bit_length() - 14)
    n1 = [p >> shift for p in corr]
    n3 = [-((p >> shift >> 2) + (p >> shift >> 4) + (p >> shift >> 7)) for p in corr3]
    v1 = derotate(n1[0], n1[1], *sincos(phase1))
    v3 = derotate(n3[0], n3[1], *sincos(3 * phase1 & 0xFFFFFFFF))
    candidates = [(0, root2(v1[0]) + root2(v3[0])), (1, v1[0] + v1[1] - v3[0] + v3[1]),
                  (-1, v1[0] - v1[1] - v3[0] - v3[1]), (2, root2(v1[1]) - root2(v3[1])),
                  (-2, root2(v3[1]) - root2(v1[1]))]
    first = candidates[1] if candidates[1][1] > candidates[0][1] else candidates[0]
    second = candidates[3] if candidates[3][1] > candidates[2][1] else candidates[2]
    best = second if second[1] > first[1] else first
    if candidates[4][1] > best[1]:
        best = candidates[4]
    candidate = (fine + best[0] * 2 ** 30) & 0xFFFFFFFF
    lag = cordic(corr, 10)[0]
    return candidate, -2 ** 25 <= wrap(lag - candidate, 32) < 2 ** 25


R3_STEPS = 10


def r3_freq(corr, corr3):
    """The candidate of the lag-3T/2 angle nearest the angle a of the lag-T/2 correlation."""
    a = cordic_freq(corr)
    d = wrap(cordic(corr3, R3_STEPS)[0] - 3 * a, 32)
    h = (d >> 4) + (d >> 6) + (d >> 8) + (d >> 10)
    return (a + 4 * h + (h >> 6) + (h >> 14) + (h >> 22)) & 0xFFFFFFFF


# LOOP
def loop_update(err, phase, dev, centre, kp, ki, window, freeze, hold, mean=0, pin=0):
    """New (phase, dev, freq, mean, pin, applied) of the second-order loop.

    mean is the leaky mean of the proportional step, pin the jobs left in
    which the integrator counts as held at the window edge.
    """
    if freeze or hold:
        err = 0
    prop = (err << 16) >> kp
    inc = (err << 28) >> ki
    width = min(window, 1 << 30)
    dev = dev + inc
    pin = max(pin - 1, 0)
    if dev >> 16 > width:
        dev = (width << 16) | 0xFFFF
        pin = 255
    elif dev >> 16 < -width:
        dev = -width << 16
        pin = 255
    freq = wrap(centre + (dev >> 16), 32)
    mean = wrap(mean + ((prop - mean) >> 8), 32)
    if not hold:
        phase = (phase + prop + freq) & 0xFFFFFFFF
    return phase, dev, freq, mean, pin, wrap(freq + mean, 32)


# STATISTICS
def stats_update(stats, err, active, window):
    symbols, count, total, squares = stats
    symbols += 1
    count += int(active)
    total = sat(total + err, 32)
    squares += err * err
    new = (symbols, count, total, squares)
    if symbols >= window:
        return (0, 0, 0, 0), new
    return new, None


def unpack_profile(word):
    fields = [(word >> (5 * k)) & 31 for k in range(6)]
    return {"acq": (fields[0], fields[1]), "narrow": (fields[2], fields[3]),
            "track": (fields[4], fields[5])}


class Channel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.phase_top = 0  # rotator slice, phase bits 31:19
        self.applied = 0  # and the applied frequency, of which bits 29:0 are kept
        self.prev = (0, 0)
        self.prev2 = (0, 0)
        self.prev_mid = (0, 0)
        self.corr = (0, 0)
        self.corr3 = (0, 0)
        self.line = (0, 0)
        self.phase = 0
        self.dev = 0
        self.centre = 0
        self.mean = 0
        self.pin = 0
        self.stats = (0, 0, 0, 0)


class CarrierModel:
    """One carrier unit, many channels, fed job by job in issue order."""

    def __init__(self, profiles, stats_window):
        self.profiles = [unpack_profile(word) for word in profiles]
        self.stats_window = stats_window
        self.channels = {}

    def job(self, job, slicer_fn=None):
        channel = self.channels.setdefault(job["ch"], Channel())
        if job["reinit"] or job.get("parity_hit"):
            channel.reset()
        mod = job["mod"]
        gear = job["gear"]
        scurve = job["scurve"]

        # rotation
        if scurve:
            rotate_phase = job["scurve_phase"] << 16
        else:
            rotate_phase = channel.phase_top << 19
        sin, cos = sincos(rotate_phase)
        z = derotate(job["y"][0], job["y"][1], sin, cos)

        # slicer of the testbench, q = z
        q = z
        dec = slicer(q[0], q[1], mod)
        err_vec = (sat(q[0] - dec[0] * 512, 16), sat(q[1] - dec[1] * 512, 16))
        err_ffe = rotate(err_vec[0], err_vec[1], sin, cos)

        # coarse estimator
        x, mid = job["x"], job["ym"]
        fine = wrap(channel.applied, 30) if mod in CROSS else None
        candidate, near = resolved_freq(channel.corr, channel.corr3, channel.line, fine)
        channel.corr = average(channel.corr, lag_sample(mid, channel.prev, x, mid))
        channel.corr3 = average(channel.corr3, lag_sample(mid, channel.prev2, x, channel.prev_mid))
        channel.line = average(channel.line, line_sample(x, channel.prev, mod), LINE_SHIFT, True)
        coarse = cordic_freq(channel.corr) if mod in CROSS or near else candidate
        r3 = r3_freq(channel.corr, channel.corr3)
        channel.prev2, channel.prev, channel.prev_mid = channel.prev, x, mid

        # detector
        narrow = not scurve and gear != GEAR_ACQ
        tau = job["tau_narrow"] if narrow else job["tau_acq"]
        if tau == 0:
            tau = DEFAULT_TAU[mod][1 if narrow else 0]
        if scurve:
            detector = job["scurve_det"]
        elif gear == GEAR_TRACK:
            detector = DET_DD
        elif gear in (GEAR_NARROW, GEAR_HANDOVER):
            detector = DET_CPD if job["acq_det"] == DET_CPD else DET_PD
        else:
            detector = job["acq_det"]
        ring_w = job.get("ring_weight", 0) or DEFAULT_RING_W[mod]
        if detector == DET_DD:
            active, err = True, dd_detector(q[0], q[1], dec[0], dec[1], mod)
        elif detector == DET_CPD:
            active, err = cpd_detector(q[0], q[1], mod, ring_w)
            if not power_gate(q[0], q[1], tau):
                active, err = False, 0
        else:
            active, err = pd_detector(q[0], q[1], tau, mod)

        # loop
        profile = self.profiles[job["profile"]]
        kp, ki = profile["track" if gear in (GEAR_TRACK, GEAR_HANDOVER) else
                         "narrow" if gear == GEAR_NARROW else "acq"]
        if job["centre_load"]:
            channel.centre = job["centre"]
            channel.dev = 0
            channel.mean = 0
            channel.pin = 0
        channel.phase, channel.dev, freq, channel.mean, channel.pin, applied = loop_update(
            err, channel.phase, channel.dev, channel.centre, kp, ki, job["window"],
            job["freeze"], scurve, channel.mean, channel.pin)
        channel.phase_top = channel.phase >> 19
        channel.applied = applied

        # statistics and agreement
        channel.stats, window = stats_update(channel.stats, err, active, self.stats_window)
        diff = wrap(applied - (candidate if mod in CROSS else coarse), 32)
        agree = -(1 << 29) < diff < (1 << 29)
        within = abs(applied) <= job["limit"]
        return {"z": z, "err_ffe": err_ffe, "parity": int(bool(job.get("parity_hit")) and not job["reinit"]), "phase": channel.phase, "loop_freq": freq,
                "coarse": wrap(coarse, 32), "resolved": wrap(candidate, 32), "r3": wrap(r3, 32),
                "alias": int(not (agree and within)),
                "beyond": int(not within), "pinned": int(channel.pin != 0),
                "det_active": int(active), "det_err": err,
                "stats_valid": int(window is not None),
                "stats": window if window is not None else None,
                "starvation": int(window is not None and window[1] == 0)}
