import math

from model.constellation import outer_level, points
from model.fixed import wrap

ST_NARROW, ST_TRACK = 3, 4
X_MAX = (1 << 26) - 1
U32 = (1 << 32) - 1
HALF_SLIP = 1 << 29  # 45 degrees
WIDE_SLIP = 0x30000000  # 67.5 degrees
SETTLED = 1 << 27
SETTLE_JOBS = 63
JOB_COUNT = 8192
QUALIFY_FLOOR = 1024  # least TRACK dwell of a lock, whatever DWELL

# Fourth-power lock detector by MOD: term shift K, window 2^W, threshold H
LOCK_SHIFT = (5, 8, 9, 10, 11, 12, 13, 14)
LOCK_WINDOW = (10, 10, 13, 10, 13, 10, 13, 10)
LOCK_THRESHOLD = (134217728, 35651584, 9961472, 35782656, 9994240, 35790848, 9996288, 35791360)

# Drift detector by MOD: phase bound BIAS / 512 rad, decision energy bounds
DRIFT_ELOW = (0, 128, 256, 512, 1016, 2040, 4080, 8176)
DRIFT_EHIGH = (65535, 512, 1000, 2304, 4280, 9456, 17416, 38064)
DRIFT_OUTER = (False, False, True, False, False, False, False, False)  # outer decision needed
TANGENT_BITS = 27
ENERGY_BITS = 16

# Lag detector: averages over 2^LAG_SHIFT jobs, phase bound LAG / 2048 rad
LAG_SHIFT = 6
LAG_BOUND = (255, 143, 86, 61, 39, 29, 19, 14)
LAG_RISE_SHIFT = 5  # power average above twice the long-term mean
SURGE_SHIFT = 4  # power average above 4 times the long-term mean

# Burst detector: three jobs against a reference of 2^BURST_SHIFT times the mean error power
BURST_SHIFT = 8
BURST_CLIP_SHIFT = BURST_SHIFT - 2  # reference input clipped at 4 times its mean
BURST_LIMIT_SHIFT = 10  # the limit is 12 x ratio x mean, (3 q R) / 2^10 as two shifts

# Single-symbol test against the long-term average, 2^12 times the mean error power
SINGLE_SHIFT = 7  # one error power above 32 times the mean
PAIR_SHIFT = 8  # two in a row above 16 times the mean

# Reference gear: the time constant of R starts at 2^GEAR_SHIFT jobs after qualification
GEAR_SHIFT = 5
GEAR_TOP = 7
GEAR_FULL_LIMIT = 5  # below this gear the burst limit is 8 x ratio x mean, (q R) / 2^9


def round_half_up(value):
    return math.floor(value + 0.5)


OCT = [round_half_up(2560 * math.log10(2) * n) for n in range(64)]
MAN = [round_half_up(2560 * math.log10(1 + (k + 0.5) / 128)) for k in range(128)]


def mer_reference(mod):
    energy = (points(mod).astype(float) ** 2).sum(axis=1).mean() * 512**2
    return round_half_up(2560 * math.log10(64 * energy))


def drift_bias(mod):
    """min(round(460.8 / L), 255), rounded half up."""
    level = outer_level(mod)
    return min((4608 + 5 * level) // (10 * level), 255)


def sat16(value):
    return max(-32768, min(32767, value))


def lock_term(decision, err, mod):
    """Re(q^4) / 2^(2K) of one job, q rebuilt from the decision and error."""
    x = sat16(512 * decision[0] + err[0])
    y = sat16(512 * decision[1] + err[1])
    shift = LOCK_SHIFT[mod]
    u_scaled = sat16((x * x - y * y) >> shift)
    v_scaled = sat16((x * y) >> (shift - 1))
    return u_scaled * u_scaled - v_scaled * v_scaled


def decibels(power):
    """10 log10(power) in 1/256 dB, from the tables."""
    lead = max(power.bit_length() - 1, 0)
    fraction = ((power << 7) >> lead) % 128
    return OCT[lead] + MAN[fraction]


class Monitor:
    """One channel's MER, lock qualification, occupancy, fast and drift detectors and slip tracker."""

    def __init__(self):
        self.reset()

    def reset(self):
        # Level word
        self.average = 0  # T
        self.long_term = 0  # A
        self.gear = 0  # g
        self.dwell = 0
        self.lock = False
        self.jobs = 0  # modulo JOB_COUNT
        self.window_sum = [0, 0]  # windows A and B
        self.window_big = [0, 0]
        self.window_fourth = [0, 0]  # G
        self.window_tangent = [0, 0]  # C
        self.window_energy = [0, 0]  # E
        self.window_outer = [False, False]
        self.lag_tangent = 0  # M
        self.lag_energy = 0  # N
        self.burst_ref = 0  # R
        self.recent = [0, 0]  # error powers of the two jobs before
        self.loud_last = False  # previous error power above the pair limit
        self.lock_sum = 0  # F
        self.lock_jobs = 0  # NARROW and TRACK jobs of the lock window
        self.outer = 0
        self.close = 0
        self.occupancy = 0

        # Slip word
        self.previous = None  # (phase, frequency, from TRACK)
        self.armed = False
        self.ref = 0
        self.freq_ref = 0  # Q32.16
        self.quadrant = 0
        self.settled_quadrant = 0
        self.direction = 0
        self.settle_count = 0
        self.slips = 0
        self.jumps = 0

    def step(self, decision, err, state, cfg, hit_detect, runaway=False, reinit=False):
        """Results of one job before its carrier phase is known."""
        if reinit:
            self.reset()
        track = state == ST_TRACK
        level = outer_level(cfg["mod"])
        events = set()
        x = min(err[0] ** 2 + err[1] ** 2, X_MAX)

        # MER
        average_before = self.average
        self.average = self.average - (self.average >> 6) + x
        power = max(self.average - 32, 0)
        mer = max(mer_reference(cfg["mod"]) - decibels(power), 0)

        # Fourth-power lock detector
        mod = cfg["mod"]
        term = lock_term(decision, err, mod)
        threshold_lock = LOCK_THRESHOLD[mod]
        lock_pass = lock_fail = False
        if state in (ST_NARROW, ST_TRACK):
            self.lock_sum += term >> LOCK_WINDOW[mod]
            end = self.lock_jobs % (1 << LOCK_WINDOW[mod]) == (1 << LOCK_WINDOW[mod]) - 1
            self.lock_jobs = (self.lock_jobs + 1) % (1 << LOCK_WINDOW[mod])
            if end:
                lock_pass = self.lock_sum <= -threshold_lock
                lock_fail = not lock_pass
                if self.lock_sum >= threshold_lock:
                    events.add("FALSE_LOCK")
                self.lock_sum = 0
        else:
            self.lock_jobs = 0
            self.lock_sum = 0

        # Lock qualification
        ok = mer >= cfg["mer_lock"]
        low = mer < cfg["mer_loss"]
        self.dwell = min(self.dwell + 1, 65535) if (track and ok and not lock_fail) else 0
        if track and self.lock and (low or lock_fail):
            events.add("LOSS_OF_LOCK")
        lock_before = self.lock
        qualify = ok and not lock_fail and self.dwell >= max(cfg["dwell"], QUALIFY_FLOOR)
        self.lock = track and ((self.lock and not low and not lock_fail) or qualify)

        # Ring occupancy
        outer = abs(decision[0]) == level or abs(decision[1]) == level
        occ_update = False
        if outer:
            self.outer += 1
            self.close += int(x < (32 * cfg["occ_radius"]) ** 2)
            if self.outer == 32:
                self.occupancy = min(8 * self.close, 255)
                self.outer = self.close = 0
                occ_update = True
                if state in (ST_NARROW, ST_TRACK) and self.occupancy < cfg["occ_thresh"]:
                    events.add("FALSE_LOCK")

        # Fast and drift detectors
        ratio, threshold, needed = hit_detect & 0xFF, (hit_detect >> 8) & 0xFF, (hit_detect >> 16) & 0xF
        big = outer and x > (32 * threshold) ** 2
        tangent = err[1] * decision[0] - err[0] * decision[1]
        energy = decision[0] ** 2 + decision[1] ** 2
        hit = drift = False
        for window, end in ((0, 31), (1, 15)):
            self.window_sum[window] += x
            self.window_big[window] = min(self.window_big[window] + int(big), 15)
            self.window_fourth[window] += term >> 5
            self.window_tangent[window] = wrap(self.window_tangent[window] + tangent, TANGENT_BITS)
            self.window_energy[window] = (self.window_energy[window] + energy) % (1 << ENERGY_BITS)
            self.window_outer[window] = self.window_outer[window] or outer
            if self.jobs % 32 == end:
                unlocked = self.window_fourth[window] > -(threshold_lock + (threshold_lock >> 1))
                if unlocked and ((ratio and self.window_sum[window] > (ratio * self.long_term) >> 11)
                                 or (needed and self.window_big[window] >= needed)):
                    hit = True
                if self.drift_flag(window, mod):
                    drift = True
                self.window_sum[window] = 0
                self.window_big[window] = 0
                self.window_fourth[window] = 0
                self.window_tangent[window] = 0
                self.window_energy[window] = 0
                self.window_outer[window] = False

        # Lag detector
        lag = False
        if track:
            self.lag_tangent += tangent - (self.lag_tangent >> LAG_SHIFT)
            self.lag_energy += energy - (self.lag_energy >> LAG_SHIFT)
            limit = LAG_BOUND[mod] * (self.lag_energy >> 2)
            risen = average_before << LAG_RISE_SHIFT > self.long_term
            surge = average_before << SURGE_SHIFT > self.long_term
            lag = surge or (risen and not -limit <= self.lag_tangent <= limit)
        else:
            self.lag_tangent = self.lag_energy = 0

        # Burst detector
        burst_sum = x + self.recent[0] + self.recent[1]
        product = ratio * self.burst_ref
        gear = self.gear
        limit = product >> (BURST_LIMIT_SHIFT - 1)
        if gear >= GEAR_FULL_LIMIT:
            limit += product >> BURST_LIMIT_SHIFT
        burst = ratio != 0 and burst_sum > limit
        if track and lock_before:
            shift = min(GEAR_SHIFT + gear, BURST_SHIFT)
            leaving = min(self.recent[1], self.burst_ref >> BURST_CLIP_SHIFT)
            self.burst_ref = min(self.burst_ref - (self.burst_ref >> shift)
                                 + (leaving << (BURST_SHIFT - shift)), U32)
        else:
            self.burst_ref = min(average_before << (BURST_SHIFT - 6), U32)
        self.recent = [x, self.recent[0]]

        # Single-symbol test
        loud = x > self.long_term >> PAIR_SHIFT
        single = x > self.long_term >> SINGLE_SHIFT or (loud and self.loud_last)
        self.loud_last = loud

        if (hit or burst or single or drift or lag) and track and lock_before:
            events.add("PHASE_HIT")
        if track and lock_before:
            self.long_term = min(self.long_term - (self.long_term >> 12)
                                 + min(x, self.long_term >> 10), U32)
            span = (1 << (GEAR_SHIFT + 1 + gear)) - 1
            if gear < GEAR_TOP and self.jobs & span == span:
                self.gear = gear + 1
        else:
            self.long_term = min(64 * self.average, U32)
            self.gear = 0
        self.jobs = (self.jobs + 1) % JOB_COUNT

        if runaway:
            events.add("RUNAWAY")

        # Slip tracker on the phase of the previous job
        if self.previous is not None and self.previous[2]:
            phase, frequency, _ = self.previous
            if not self.armed:
                self.armed = True
                self.ref = wrap(phase + frequency, 32)
                self.freq_ref = frequency << 16
                self.quadrant = self.settled_quadrant = self.direction = self.settle_count = 0
            else:
                events |= self.track_slip(phase)
        else:
            self.armed = False

        return {"mer": mer, "mer_ok": ok, "mer_low": low, "qualified": self.lock,
                "lock_pass": lock_pass, "lock_fail": lock_fail, "drift": drift, "lag": lag,
                "burst": burst, "single": single,
                "occupancy": self.occupancy, "occ_update": occ_update, "events": events,
                "slips": self.slips, "quad_jumps": self.jumps}

    def drift_flag(self, window, mod):
        """Drift verdict of a window on its last job, A as read for the job."""
        tangent = self.window_tangent[window]
        energy = self.window_energy[window]
        power = self.window_sum[window]
        bound = drift_bias(mod) * energy
        quarter = bound >> 2
        return (tangent > bound or tangent < -bound
                or energy < DRIFT_ELOW[mod]
                or energy > DRIFT_EHIGH[mod]
                or (DRIFT_OUTER[mod] and not self.window_outer[window])
                or power > self.long_term >> 3
                or (power > self.long_term >> 5 and (tangent > quarter or tangent < -quarter)))

    def track_slip(self, phase):
        events = set()
        d = wrap(phase - self.ref, 32)
        up = d >= (WIDE_SLIP if self.direction < 0 else HALF_SLIP)
        down = d < -(WIDE_SLIP if self.direction > 0 else HALF_SLIP)
        adjust = 0
        if up or down:
            adjust = (1 << 30) if up else -(1 << 30)
            self.quadrant = (self.quadrant + (1 if up else -1)) % 4
            self.direction = 1 if up else -1
            self.slips = min(self.slips + 1, 65535)
            events.add("CYCLE_SLIP")
        self.ref = wrap(self.ref + (self.freq_ref >> 16) + (d >> 10) + adjust, 32)
        self.freq_ref = wrap(self.freq_ref + (d >> 6), 48)

        if -SETTLED <= d < SETTLED:
            self.direction = 0
            before = self.settle_count
            self.settle_count = min(before + 1, SETTLE_JOBS)
            if before == SETTLE_JOBS - 1 and self.settled_quadrant != self.quadrant:
                self.settled_quadrant = self.quadrant
                self.jumps = min(self.jumps + 1, 65535)
                events.add("QUAD_JUMP")
        else:
            self.settle_count = 0
        return events

    def carrier(self, phase, frequency, state):
        """Stores the job's carrier phase and frequency for the next job."""
        self.previous = (phase, frequency, state == ST_TRACK)
