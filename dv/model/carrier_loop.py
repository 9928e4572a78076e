import math

from model.carrier import (CROSS_MODS, DD_FLOOR, CoarseEstimator, cpd_detector, dd_detector,
                           pd_detector, power_gate, ring_weights_default)
from model.fixed import rnd, sat, trunc, wrap

GEAR_ACQ, GEAR_NARROW, GEAR_TRACK = 0, 1, 2
GEAR_HANDOVER = 3  # first TRACK jobs of 128- and 512-QAM, NARROW detector and tau at TRACK gains
DET_PD, DET_CPD, DET_DD = 0, 1, 2

# Default tau by MOD, ACQ and NARROW, UQ6.10
TAU_DEFAULT = ((1024, 1024), (3791, 3791), (5596, 5596), (8304, 9473),
               (12024, 12024), (17194, 18369), (25040, 25040), (34604, 36492))

CORDIC = (1073741824, 633866811, 334917815, 170009512, 85334662, 42708931, 21359677,
          10680490, 5340327, 2670173, 1335088, 667544, 333772, 166886, 83443, 41722)

SUMSQ_W = 54
MEAN_SHIFT = 8  # leaky mean of the proportional step, time constant 256 symbols
PIN_HOLD = 255  # jobs after a window clamp that still count as pinned


def sincos_table():
    """First octant, S[k] and C[k] for k = 0 to 512, rounded half up."""
    sine = [math.floor(2**14 * math.sin(2 * math.pi * k / 4096) + 0.5) for k in range(513)]
    cosine = [math.floor(2**14 * math.cos(2 * math.pi * k / 4096) + 0.5) for k in range(513)]
    return sine, cosine


SINE, COSINE = sincos_table()


def sincos(phase):
    index = trunc((phase & 0xFFFFFFFF) + 2**19, 20) % 4096
    quadrant, rest = index >> 10, index % 1024
    if rest <= 512:
        s0, c0 = SINE[rest], COSINE[rest]
    else:
        s0, c0 = COSINE[1024 - rest], SINE[1024 - rest]
    return ((s0, c0), (c0, -s0), (-s0, -c0), (-c0, s0))[quadrant]


def rotate(y, sine, cosine):
    """Derotation of y by the phase, z = y e^(-j phase)."""
    return (sat(rnd(y[0] * cosine + y[1] * sine, 14), 16),
            sat(rnd(y[1] * cosine - y[0] * sine, 14), 16))


def rotate_back(e, sine, cosine):
    return (sat(rnd(e[0] * cosine - e[1] * sine, 14), 16),
            sat(rnd(e[1] * cosine + e[0] * sine, 14), 16))


def cordic_angle(r_i, r_q):
    """Vectoring CORDIC, the angle of (r_i, r_q) in half turns times 2^32."""
    x, y = (-r_i, -r_q) if r_i < 0 else (r_i, r_q)
    x, y, z = trunc(x, 1), trunc(y, 1), 0
    for step, angle in enumerate(CORDIC):
        if y >= 0:
            x, y, z = x + trunc(y, step), y - trunc(x, step), z + angle
        else:
            x, y, z = x - trunc(y, step), y + trunc(x, step), z - angle
    return wrap(z, 32)


def profile_gains(profile_word, gear):
    shift = {GEAR_ACQ: 0, GEAR_NARROW: 10, GEAR_TRACK: 20, GEAR_HANDOVER: 20}[gear]
    return (profile_word >> shift) & 0x1F, (profile_word >> (shift + 5)) & 0x1F


class CarrierLoop:
    """One channel's rotator, detector choice, loop, coarse estimator and statistics."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.phase = 0
        self.centre = 0
        self.dev = 0  # Q32.16
        self.freq = 0
        self.mean = 0  # leaky mean of the proportional step
        self.pin = 0  # jobs left in which the integrator counts as pinned
        self.applied = 0
        self.estimator = CoarseEstimator()
        self.coarse = 0
        self.resolved = 0
        self.r3_freq = 0
        self.symbols = 0
        self.active = 0
        self.sum = 0
        self.sumsq = 0

    def derotate(self, y, centre, cfg, reinit=False):
        """Rotator and coarse estimator of one job, centre the FFE's (x_c,m, x_c). Returns z."""
        if reinit:
            self.reset()
        phase = (cfg["scurve_phase"] << 16) if cfg["scurve"] else self.phase
        self.sine, self.cosine = sincos(phase)

        self.coarse = self.estimator.step(centre, cfg["mod"], sincos, rotate, self.applied)
        self.resolved = self.estimator.resolved
        self.r3_freq = self.estimator.r3_freq
        return rotate(y, self.sine, self.cosine)

    def back(self, error):
        """Another error of the job rotated back into the FFE frame, with the job's phase."""
        return rotate_back(error, self.sine, self.cosine)

    def detector(self, gear, cfg):
        if cfg["scurve"]:
            choice = cfg["scurve_det"]
        elif gear == GEAR_TRACK:
            choice = DET_DD
        elif gear in (GEAR_NARROW, GEAR_HANDOVER):
            choice = DET_CPD if cfg["acq_det"] == DET_CPD else DET_PD
        else:
            choice = cfg["acq_det"]
        if choice not in (DET_CPD, DET_DD):
            choice = DET_PD
        narrow = gear in (GEAR_NARROW, GEAR_HANDOVER) and not cfg["scurve"]
        tau = cfg["tau_narrow"] if narrow else cfg["tau_acq"]
        if tau == 0:
            tau = TAU_DEFAULT[cfg["mod"]][1 if narrow else 0]
        return choice, tau

    def update(self, q, decision, err, ctl, cfg, profile_word, stats_window):
        """Detector, loop, agreement and statistics. Returns a dict of the job's outputs."""
        gear = ctl["gear"]
        choice, tau = self.detector(gear, cfg)
        if choice == DET_DD:
            active, det = True, dd_detector(q[0], q[1], decision[0], decision[1],
                                            DD_FLOOR[cfg["mod"]])
        elif choice == DET_CPD:
            weights = cfg["ring_w"] or ring_weights_default(cfg["mod"])
            active, det = cpd_detector(q[0], q[1], cfg["mod"], weights)
            if not power_gate(q[0], q[1], tau):
                active, det = False, 0
        else:
            active, det = pd_detector(q[0], q[1], tau, cfg["mod"])
        err_ffe = rotate_back(err, self.sine, self.cosine)

        # Loop
        loop_err = 0 if (ctl["freeze"] or cfg["scurve"]) else det
        if ctl["centre_load"]:
            self.centre = ctl["centre"]
            self.dev = 0
            self.mean = 0
            self.pin = 0
        kp, ki = profile_gains(profile_word, gear)
        prop = trunc(loop_err * 2**16, kp)
        step = trunc(loop_err * 2**28, ki)
        window = min(cfg["freq_window"], 2**30)
        self.dev += step
        self.pin = max(self.pin - 1, 0)
        if trunc(self.dev, 16) > window:
            self.dev = window * 2**16 + 65535
            self.pin = PIN_HOLD
        elif trunc(self.dev, 16) < -window:
            self.dev = -window * 2**16
            self.pin = PIN_HOLD
        self.freq = wrap(self.centre + trunc(self.dev, 16), 32)
        self.mean = wrap(self.mean + trunc(prop - self.mean, MEAN_SHIFT), 32)
        applied = wrap(self.freq + self.mean, 32)
        self.applied = applied
        if not cfg["scurve"]:
            self.phase = wrap(self.phase + prop + self.freq, 32)

        # Agreement with the coarse estimate, or with the frequency resolved about the loop on a
        # cross constellation, and the limit, on the applied frequency
        reference = self.resolved if cfg["mod"] in CROSS_MODS else self.coarse
        difference = wrap(applied - reference, 32)
        agree = -2**29 < difference < 2**29
        beyond = abs(applied) > cfg["freq_limit"]
        alias = not agree or beyond

        # Window statistics
        self.symbols += 1
        self.active += int(active)
        self.sum = sat(self.sum + det, 32)
        self.sumsq += det * det
        stats = None
        if self.symbols >= stats_window:
            stats = {"symbols": self.symbols, "active": self.active, "sum": self.sum,
                     "sumsq": self.sumsq & ((1 << SUMSQ_W) - 1), "starvation": self.active == 0}
            self.symbols = self.active = self.sum = self.sumsq = 0
        return {"err_ffe": err_ffe, "active": active, "det": det, "phase": self.phase,
                "loop_freq": self.freq, "applied_freq": applied, "coarse_freq": self.coarse,
                "resolved_freq": self.resolved, "r3_freq": self.r3_freq, "alias": alias,
                "beyond": beyond, "pinned": self.pin != 0, "stats": stats}
