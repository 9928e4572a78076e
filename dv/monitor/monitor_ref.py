import math
from dataclasses import dataclass, field

MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1
POWER_MAX = (1 << 26) - 1
MER_SHIFT = 6
LONG_SHIFT = 12
HIT_WINDOW = 32
OCC_WINDOW = 32
JOB_COUNT = 8192
QUALIFY_FLOOR = 1024  # least TRACK dwell of a lock
HIT_QUAD_SHIFT = 5

# Fourth-power lock detector per MOD code: right shift K, log2 window W, threshold H
QUAD_SHIFT = [5, 8, 9, 10, 11, 12, 13, 14]
LOCK_WINDOW = [10, 10, 13, 10, 13, 10, 13, 10]
LOCK_HALF = [134217728, 35651584, 9961472, 35782656, 9994240, 35790848, 9996288, 35791360]

# Drift detector per MOD code: phase bound in 2^-9 rad, decision energy bounds of a window
DRIFT_BIAS = [255, 154, 92, 66, 42, 31, 20, 15]
DRIFT_LOW = [0, 128, 256, 512, 1016, 2040, 4080, 8176]
DRIFT_HIGH = [65535, 512, 1000, 2304, 4280, 9456, 17416, 38064]
DRIFT_OUTER = [0, 0, 1, 0, 0, 0, 0, 0]  # a window needs an outer decision
BIAS_SUM_BITS = 27
ENERGY_BITS = 16
JUMP_SHIFT = 3
RISE_SHIFT = 5
PART_SHIFT = 2

# Lag detector: averages over 2^LAG_SHIFT jobs, phase bound per MOD code in 2^-11 rad
LAG_SHIFT = 6
LAG_BOUND = [255, 143, 86, 61, 39, 29, 19, 14]
LAG_SCALE_SHIFT = 2
LAG_RISE_SHIFT = 5  # power average above twice the long-term mean
SURGE_SHIFT = 4  # power average above 4 times the long-term mean

# Burst detector: three jobs against a reference of 2^BURST_SHIFT times the mean error power
BURST_SHIFT = 8
BURST_CLIP_SHIFT = BURST_SHIFT - 2
BURST_LIMIT_SHIFT = 10

# Reference gear: R starts on a time constant of 2^GEAR_SHIFT jobs after qualification
GEAR_SHIFT = 5
GEAR_TOP = 7
GEAR_FULL_LIMIT = 5  # the burst limit drops its (q R) >> 10 term below this gear

# Single-symbol test against the long-term average
SINGLE_SHIFT = 7  # one error power above 32 times the mean
PAIR_SHIFT = 8  # two in a row above 16 times the mean

ST_NARROW = 3
ST_TRACK = 4

EVT_LOSS_OF_LOCK = 1
EVT_FALSE_LOCK = 2
EVT_PHASE_HIT = 3
EVT_RUNAWAY = 9
EVT_SYMBOL_PARITY = 11
EVT_CYCLE_SLIP = 13
EVT_QUAD_JUMP = 14

# MOD code: (levels per axis, largest level kept on both axes of a cross constellation)
MODULATIONS = {0: (2, None), 1: (4, None), 2: (6, 3), 3: (8, None),
               4: (12, 7), 5: (16, None), 6: (24, 15), 7: (32, None)}


def outer_level(code):
    return MODULATIONS[code][0] - 1


def mean_energy(code):
    levels, corner = MODULATIONS[code]
    axis = range(-(levels - 1), levels, 2)
    points = [(i, q) for i in axis for q in axis
              if corner is None or not (abs(i) > corner and abs(q) > corner)]
    return sum(i * i + q * q for i, q in points) / len(points) * 512 ** 2


def half_up(value):
    return math.floor(value + 0.5)


OCTAVE_DB = [half_up(2560 * math.log10(2) * n) for n in range(32)]
MANTISSA_DB = [half_up(2560 * math.log10(1 + (k + 0.5) / 128)) for k in range(128)]
REFERENCE_DB = [half_up(2560 * math.log10(64 * mean_energy(code))) for code in range(8)]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat16(value):
    return max(-32768, min(32767, value))


def quad_term(dec_i, dec_q, err_i, err_q, modulation):
    """Re(q^4) / 2^(2K) of the equalized symbol, as the unit forms it."""
    x = sat16(512 * dec_i + err_i)
    y = sat16(512 * dec_q + err_q)
    shift = QUAD_SHIFT[modulation]
    us = sat16((x * x - y * y) >> shift)
    vs = sat16((x * y) >> (shift - 1))
    return us * us - vs * vs


def drifted(bias, energy, power_sum, long_avg, modulation, outer_seen=True):
    """Drift flag of a window on its last job, from its sums after the job's terms."""
    limit = DRIFT_BIAS[modulation] * energy
    turned = bias > limit or bias < -limit
    part_turned = bias > limit >> PART_SHIFT or bias < -(limit >> PART_SHIFT)
    risen = power_sum > long_avg >> RISE_SHIFT
    return (turned or energy < DRIFT_LOW[modulation] or energy > DRIFT_HIGH[modulation]
            or power_sum > long_avg >> JUMP_SHIFT or (part_turned and risen)
            or (DRIFT_OUTER[modulation] and not outer_seen))


def lagged(bias, energy, mer_avg, long_avg, modulation):
    """Lag flag of a job, from the lag averages after its terms and T and A as read for it."""
    limit = LAG_BOUND[modulation] * (energy >> LAG_SCALE_SHIFT)
    turned = bias > limit or bias < -limit
    return mer_avg << SURGE_SHIFT > long_avg or (mer_avg << LAG_RISE_SHIFT > long_avg and turned)


def lock_window_ends(states, window):
    """Jobs that end a lock window, which restarts after every job outside NARROW and TRACK."""
    ends, count = [], 0
    for job, state in enumerate(states):
        if state in (ST_NARROW, ST_TRACK):
            if count == window - 1:
                ends.append(job)
            count = (count + 1) % window
        else:
            count = 0
    return ends


def mer_db(power, modulation):
    """MER in 1/256 dB for an average P = 64 x mean |e|^2."""
    power = max(power, 1)
    octave = power.bit_length() - 1
    mantissa = ((power << 7) >> octave) & 127
    level = OCTAVE_DB[octave] + MANTISSA_DB[mantissa]
    return max(REFERENCE_DB[modulation] - level, 0)


@dataclass
class Level:
    mer_avg: int = 0
    long_avg: int = 0
    gear: int = 0
    dwell: int = 0
    locked: int = 0
    job_count: int = 0
    quad_sum: int = 0
    lock_jobs: int = 0
    quad_a: int = 0
    quad_b: int = 0
    sum_a: int = 0
    sum_b: int = 0
    big_a: int = 0
    big_b: int = 0
    bias_a: int = 0
    bias_b: int = 0
    energy_a: int = 0
    energy_b: int = 0
    outer_a: int = 0
    outer_b: int = 0
    lag_bias: int = 0
    lag_energy: int = 0
    burst_ref: int = 0
    previous_power: int = 0
    earlier_power: int = 0
    loud_last: int = 0
    occ_outer: int = 0
    occ_within: int = 0
    occupancy: int = 0


@dataclass
class Slip:
    last_phase: int = 0
    last_freq: int = 0
    last_track: int = 0
    armed: int = 0
    ref_phase: int = 0
    ref_freq: int = 0  # Q32.16, 48 bits, two's complement
    quadrant: int = 0
    settled: int = 0
    slipped_up: int = 0
    slipped_down: int = 0
    settle_count: int = 0
    slips: int = 0
    jumps: int = 0


@dataclass
class Config:
    modulation: int = 5
    mer_lock: int = 0
    mer_loss: int = 0
    dwell: int = 0
    occ_radius: int = 0
    occ_thresh: int = 0


@dataclass
class HitDetect:
    ratio: int = 0
    outer_thresh: int = 0
    outer_needed: int = 0


@dataclass
class Result:
    mer: int
    mer_ok: int
    mer_low: int
    qualified: int
    occupancy: int
    occ_update: int
    events: int
    slips: int
    jumps: int
    lock_pass: int = 0
    lock_fail: int = 0


@dataclass
class Channel:
    level: Level = field(default_factory=Level)
    slip: Slip = field(default_factory=Slip)
    bad_parity: bool = False  # both words were last written with inverted parity


class MonitorRef:
    def __init__(self, channels=32, floor=QUALIFY_FLOOR):
        self.channels = [Channel() for _ in range(channels)]
        self.floor = floor

    def job(self, ch, reinit, runaway, state, cfg, hit, dec_i, dec_q, err_i, err_q,
            phase, loop_freq, inject=False):
        channel = self.channels[ch]
        events = 0
        if reinit:
            level, slip = Level(), Slip()
        elif channel.bad_parity:
            level, slip = Level(), Slip()
            events |= 1 << EVT_SYMBOL_PARITY
        else:
            level, slip = channel.level, channel.slip
        new_level = Level(**vars(level))
        track = state == ST_TRACK

        # error power and outer decision
        power = min(err_i * err_i + err_q * err_q, POWER_MAX)
        top = outer_level(cfg.modulation)
        outer = abs(dec_i) == top or abs(dec_q) == top

        # MER average and dB value
        new_level.mer_avg = level.mer_avg - (level.mer_avg >> MER_SHIFT) + power
        mer = mer_db(max(new_level.mer_avg - 32, 0), cfg.modulation)

        # long-term average and reference gear
        gear = level.gear
        if track and level.locked:
            clipped = min(power, level.long_avg >> (LONG_SHIFT - 2))
            new_level.long_avg = min(level.long_avg - (level.long_avg >> LONG_SHIFT) + clipped,
                                     MASK32)
            span = (1 << (GEAR_SHIFT + 1 + gear)) - 1
            stepped = gear < GEAR_TOP and level.job_count & span == span
            new_level.gear = gear + 1 if stepped else gear
        else:
            new_level.long_avg = min(new_level.mer_avg << (LONG_SHIFT - MER_SHIFT), MASK32)
            new_level.gear = 0

        # fast detector windows
        end_a = level.job_count % HIT_WINDOW == HIT_WINDOW - 1
        end_b = level.job_count % HIT_WINDOW == HIT_WINDOW // 2 - 1
        new_level.job_count = (level.job_count + 1) % JOB_COUNT
        threshold = (hit.ratio * level.long_avg) >> 11
        big = outer and power > (hit.outer_thresh * 32) ** 2
        sum_a = level.sum_a + power
        sum_b = level.sum_b + power
        big_a = min(level.big_a + big, 15)
        big_b = min(level.big_b + big, 15)
        # A window whose fourth-power sum still shows the phase locked is not a hit
        term = quad_term(dec_i, dec_q, err_i, err_q, cfg.modulation)
        half = LOCK_HALF[cfg.modulation]
        veto = -(half + (half >> 1))
        quad_a = level.quad_a + (term >> HIT_QUAD_SHIFT)
        quad_b = level.quad_b + (term >> HIT_QUAD_SHIFT)
        hit_a = end_a and quad_a > veto and (
            (hit.ratio != 0 and sum_a > threshold)
            or (hit.outer_needed != 0 and big_a >= hit.outer_needed))
        hit_b = end_b and quad_b > veto and (
            (hit.ratio != 0 and sum_b > threshold)
            or (hit.outer_needed != 0 and big_b >= hit.outer_needed))
        if track and level.locked and (hit_a or hit_b):
            events |= 1 << EVT_PHASE_HIT

        # burst detector, which a quarter turn does not hide behind the veto
        burst_sum = power + level.previous_power + level.earlier_power
        product = hit.ratio * level.burst_ref
        limit = product >> (BURST_LIMIT_SHIFT - 1)
        if gear >= GEAR_FULL_LIMIT:
            limit += product >> BURST_LIMIT_SHIFT
        if track and level.locked and hit.ratio != 0 and burst_sum > limit:
            events |= 1 << EVT_PHASE_HIT
        if track and level.locked:
            shift = min(GEAR_SHIFT + gear, BURST_SHIFT)
            leaving = min(level.earlier_power, level.burst_ref >> BURST_CLIP_SHIFT)
            new_level.burst_ref = min(level.burst_ref - (level.burst_ref >> shift)
                                      + (leaving << (BURST_SHIFT - shift)), MASK32)
        else:
            new_level.burst_ref = min(level.mer_avg << (BURST_SHIFT - MER_SHIFT), MASK32)
        new_level.previous_power = power
        new_level.earlier_power = level.previous_power

        # single-symbol test against the long-term average, also without a veto
        loud = power > level.long_avg >> PAIR_SHIFT
        single = power > level.long_avg >> SINGLE_SHIFT or (loud and level.loud_last)
        if track and level.locked and single:
            events |= 1 << EVT_PHASE_HIT
        new_level.loud_last = int(loud)
        new_level.sum_a, new_level.big_a = (0, 0) if end_a else (sum_a, big_a)
        new_level.sum_b, new_level.big_b = (0, 0) if end_b else (sum_b, big_b)
        new_level.quad_a = 0 if end_a else quad_a
        new_level.quad_b = 0 if end_b else quad_b

        # drift detector on the same windows
        tangent = err_q * dec_i - err_i * dec_q
        weight = dec_i * dec_i + dec_q * dec_q
        bias_a = signed(level.bias_a + tangent, BIAS_SUM_BITS)
        bias_b = signed(level.bias_b + tangent, BIAS_SUM_BITS)
        energy_a = (level.energy_a + weight) % (1 << ENERGY_BITS)
        energy_b = (level.energy_b + weight) % (1 << ENERGY_BITS)
        outer_a = level.outer_a or outer
        outer_b = level.outer_b or outer
        drift_a = end_a and drifted(bias_a, energy_a, sum_a, level.long_avg, cfg.modulation,
                                    outer_a)
        drift_b = end_b and drifted(bias_b, energy_b, sum_b, level.long_avg, cfg.modulation,
                                    outer_b)
        new_level.outer_a = int(outer_a and not end_a)
        new_level.outer_b = int(outer_b and not end_b)

        # lag detector
        if track:
            new_level.lag_bias = level.lag_bias - (level.lag_bias >> LAG_SHIFT) + tangent
            new_level.lag_energy = level.lag_energy - (level.lag_energy >> LAG_SHIFT) + weight
        else:
            new_level.lag_bias = new_level.lag_energy = 0
        if track and level.locked and lagged(new_level.lag_bias, new_level.lag_energy,
                                             level.mer_avg, level.long_avg, cfg.modulation):
            events |= 1 << EVT_PHASE_HIT
        if track and level.locked and (drift_a or drift_b):
            events |= 1 << EVT_PHASE_HIT
        new_level.bias_a, new_level.energy_a = (0, 0) if end_a else (bias_a, energy_a)
        new_level.bias_b, new_level.energy_b = (0, 0) if end_b else (bias_b, energy_b)

        # ring occupancy
        within = outer and power < (cfg.occ_radius * 32) ** 2
        occ_outer = level.occ_outer + outer
        occ_within = level.occ_within + within
        occ_update = occ_outer == OCC_WINDOW
        if occ_update:
            new_level.occupancy = min(occ_within * 8, 255)
            new_level.occ_outer = new_level.occ_within = 0
            if state in (ST_NARROW, ST_TRACK) and new_level.occupancy < cfg.occ_thresh:
                events |= 1 << EVT_FALSE_LOCK
        else:
            new_level.occ_outer, new_level.occ_within = occ_outer, occ_within

        # fourth-power lock window
        window = 1 << LOCK_WINDOW[cfg.modulation]
        counted = state in (ST_NARROW, ST_TRACK)
        quad_sum = level.quad_sum + (term >> LOCK_WINDOW[cfg.modulation])
        lock_end = counted and level.lock_jobs % window == window - 1
        lock_pass = lock_end and quad_sum <= -half
        lock_fail = lock_end and quad_sum > -half
        if lock_end and quad_sum >= half:
            events |= 1 << EVT_FALSE_LOCK
        if counted and not lock_end:
            new_level.quad_sum = quad_sum
            new_level.lock_jobs = (level.lock_jobs + 1) % window
        else:
            new_level.quad_sum = new_level.lock_jobs = 0

        # qualification
        above = mer >= cfg.mer_lock
        below = mer < cfg.mer_loss
        ok = track and above and not lock_fail
        new_level.dwell = min(level.dwell + 1, 65535) if ok else 0
        qualify = ok and new_level.dwell >= max(cfg.dwell, self.floor)
        if track and level.locked and (below or lock_fail):
            events |= 1 << EVT_LOSS_OF_LOCK
        new_level.locked = int(track and ((level.locked and not below and not lock_fail)
                                          or qualify))

        # slip tracker on the previous job's phase
        new_slip = Slip(**vars(slip))
        slipped = jumped = False
        if slip.last_track and slip.armed:
            deviation = signed(slip.last_phase - slip.ref_phase, 32)
            # a slip back right after a slip needs 67.5 degrees
            up = deviation >= (0x30000000 if slip.slipped_down else 1 << 29)
            down = deviation < -(0x30000000 if slip.slipped_up else 1 << 29)
            settled = -(1 << 27) <= deviation < 1 << 27
            adjust = (1 << 30) if up else (-(1 << 30) if down else 0)
            new_slip.ref_phase = (slip.ref_phase + (signed(slip.ref_freq, 48) >> 16)
                                  + (deviation >> 10) + adjust) & MASK32
            new_slip.ref_freq = (slip.ref_freq + (deviation >> 6)) & MASK48
            new_slip.quadrant = (slip.quadrant + up - down) % 4
            slipped = up or down
            steady = settled and slip.settle_count >= 62
            jumped = steady and slip.quadrant != slip.settled
            if steady:
                new_slip.settled = slip.quadrant
            new_slip.settle_count = min(slip.settle_count + 1, 63) if settled else 0
            new_slip.slipped_up = int(not settled and (up or (slip.slipped_up and not down)))
            new_slip.slipped_down = int(not settled and (down or (slip.slipped_down and not up)))
        elif slip.last_track:
            new_slip.ref_phase = (slip.last_phase + slip.last_freq) & MASK32
            new_slip.ref_freq = (slip.last_freq << 16) & MASK48
            new_slip.quadrant = new_slip.settled = new_slip.settle_count = 0
            new_slip.slipped_up = new_slip.slipped_down = 0
            new_slip.armed = 1
        else:
            new_slip.armed = 0
        new_slip.slips = min(slip.slips + slipped, 65535)
        new_slip.jumps = min(slip.jumps + jumped, 65535)
        if slipped:
            events |= 1 << EVT_CYCLE_SLIP
        if jumped:
            events |= 1 << EVT_QUAD_JUMP
        new_slip.last_phase = phase & MASK32
        new_slip.last_freq = loop_freq & MASK32
        new_slip.last_track = int(track)

        if runaway:
            events |= 1 << EVT_RUNAWAY
        channel.level, channel.slip = new_level, new_slip
        channel.bad_parity = inject
        return Result(mer, int(above), int(below), new_level.locked, new_level.occupancy,
                      int(occ_update), events, new_slip.slips, new_slip.jumps, int(lock_pass),
                      int(lock_fail))
