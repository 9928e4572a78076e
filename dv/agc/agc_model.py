import math

TARGET = {0: 524288, 1: 2621440, 2: 5242880, 3: 11010048,
          4: 21495808, 5: 44564480, 6: 86507520, 7: 178782208}
NORM_SHIFT = {0: 7, 1: 9, 2: 10, 3: 11, 4: 12, 5: 13, 6: 14, 7: 15}

GAIN_RESET = {m: round(2**23 * math.sqrt(TARGET[m] / TARGET[5])) for m in TARGET}
RESET_RMS = math.sqrt(TARGET[5]) / 16  # input LSBs that the reset gain takes to every target

LATENCY = 11
WRITE_DELAY = 20

RESET_STATE = {"dc_i": 0, "dc_q": 0, "p": 0, "c": 1 << 27, "g": None, "age": 0,
               "quarter": 0, "acc_up": 0, "acc_down": 0, "acc_mid": 0, "run": 0, "armed": 0,
               "pending": 0, "hold": 0}
AGE_MAX = (1 << 20) - 1

# Level-step detector
LEVEL_STEP_RESET = 0x26680  # UP 2.0, DOWN 0.398, COUNT 2
TARGET_NORM = {m: TARGET[m] >> (NORM_SHIFT[m] + 4) for m in TARGET}
BLOCK_QUARTERS = 64  # T/4 interpolants in a block of 16 symbols
ACC_W = 22
RUN_MAX = 15
POWER_MAX = 4095
NEAR_WEIGHT = 3  # arming band, a quarter of the way from the target to each threshold
ARM_BLOCKS = 4  # blocks in a row near the target that arm the detector
ARM_GEAR = 2  # any block inside the ratio arms it from an age of 2^(k_agc + 2)


def trunc(x, s):
    return x >> s


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


# How often each saturation or clamp acted, for the coverage report
HITS = {}


def limit(name, x, low, high):
    if x < low or x > high:
        HITS[name] = HITS.get(name, 0) + 1
        return low if x < low else high
    return x


def sat_named(name, x, w):
    return limit(name, x, -(1 << (w - 1)), (1 << (w - 1)) - 1)


SHIFT_MAX = 22  # largest TRACK shift in use


def loop_shifts(agc_loop, age=0, agc_track=None):
    """Shifts in use, each raised with the bit length of the age up to GEAR steps.

    A job of a tracking channel takes the AGC_TRACK fields instead (given as the unit's 20-bit
    port), limited to 22, with no gear. A field of zero leaves its loop geared.
    """
    tracked = {}
    if agc_track is not None:
        HITS["track"] = HITS.get("track", 0) + 1
        for name, lsb in (("dc", 0), ("gain", 5), ("phase", 10), ("agc", 15)):
            field = (agc_track >> lsb) & 31
            if field == 0:
                HITS["track_geared"] = HITS.get("track_geared", 0) + 1
                continue
            tracked[name] = min(field, SHIFT_MAX)
            if field > SHIFT_MAX:
                HITS["track_limit"] = HITS.get("track_limit", 0) + 1
    gear = (agc_loop >> 16) & 7
    length = age.bit_length()
    shifts = {}
    for name, lsb in (("dc", 0), ("gain", 4), ("phase", 8), ("agc", 12)):
        field = (agc_loop >> lsb) & 15
        shifts[name] = field if length <= field else min(length, field + gear)
        if shifts[name] > field:
            HITS["gear"] = HITS.get("gear", 0) + 1
    shifts.update(tracked)
    return shifts


def level_step(state, power, modulation, repeat, los, tracked, owed, level, arm_ages):
    """Detector fields after the job, and whether the job detects a step."""
    hold = int(state["hold"] and tracked)
    if los:
        HITS["step_los"] = HITS.get("step_los", 0) + 1
        return dict(quarter=0, acc_up=0, acc_down=0, acc_mid=0, run=0, armed=0, pending=0,
                    hold=hold), False
    up, down, count = level & 255, (level >> 8) & 255, (level >> 16) & 15
    h_up = (TARGET_NORM[modulation] * up) >> 6
    h_down = (TARGET_NORM[modulation] * down) >> 8
    p_n = limit("p_n", power >> (NORM_SHIFT[modulation] + 4), 0, POWER_MAX)
    acc_up, acc_down, acc_mid = state["acc_up"], state["acc_down"], state["acc_mid"]
    if not repeat:
        acc_up = sat_named("acc", acc_up + p_n - h_up, ACC_W)
        acc_down = sat_named("acc", acc_down + p_n - h_down, ACC_W)
        acc_mid = sat_named("acc", acc_mid + p_n - TARGET_NORM[modulation], ACC_W)
    quarter = state["quarter"] + owed
    fields = dict(quarter=quarter % BLOCK_QUARTERS, acc_up=acc_up, acc_down=acc_down,
                  acc_mid=acc_mid, run=state["run"], armed=state["armed"], pending=0, hold=hold)
    if quarter < BLOCK_QUARTERS:
        return fields, False
    outside = acc_up > 0 or acc_down < 0
    near = NEAR_WEIGHT * acc_mid + acc_down >= 0 and NEAR_WEIGHT * acc_mid + acc_up <= 0
    run_inc = min(state["run"] + 1, RUN_MAX)
    detect = bool(state["armed"] and outside and count != 0 and run_inc >= count)
    fields.update(acc_up=0, acc_down=0, acc_mid=0)
    if detect:
        HITS["step_detect"] = HITS.get("step_detect", 0) + 1
        fields.update(armed=0, run=0, pending=1, hold=1)
    elif not state["armed"]:
        near_age, late_age = arm_ages
        if not outside and late_age:
            HITS["step_arm"] = HITS.get("step_arm", 0) + 1
            fields.update(armed=1, run=0)
        elif not outside and near and near_age:
            if run_inc >= ARM_BLOCKS:
                HITS["step_arm"] = HITS.get("step_arm", 0) + 1
                fields.update(armed=1, run=0)
            else:
                fields.update(run=run_inc)
        else:
            fields.update(run=0)
    elif not outside:
        fields.update(run=0)
    else:
        HITS["step_run"] = HITS.get("step_run", 0) + 1
        fields.update(run=run_inc)
    return fields, detect


def step(state, x_i, x_q, modulation, agc_loop, repeat, los, agc_track=None, owed=0,
         level=LEVEL_STEP_RESET):
    """One job on a selected state. Returns (y_i, y_q, next state).

    agc_track is None on a job without the tracking bit. A channel whose detector holds the
    tracking bit off after a step takes the geared shifts.
    """
    age = state["age"]
    tracked = agc_track is not None
    k = loop_shifts(agc_loop, age, agc_track if not state["hold"] else None)
    dc_i, dc_q, p, c, g = (state[name] for name in ("dc_i", "dc_q", "p", "c", "g"))

    d_i = 16 * x_i - trunc(dc_i, 8)
    d_q = 16 * x_q - trunc(dc_q, 8)

    p16 = trunc(p, 12)
    c16 = trunc(c, 12)
    u_q = sat_named("u_q", d_q - trunc(d_i * p16, 16), 17)
    v_q = trunc(u_q * c16, 15)

    g24 = trunc(g, 6)
    y_i = sat_named("y", rnd(d_i * g24, 17), 16)
    y_q = sat_named("y", rnd(v_q * g24, 17), 16)
    if repeat:
        y_i = y_q = 0

    shift = NORM_SHIFT[modulation]
    s_ii = y_i * y_i
    s_qq = y_q * y_q
    e_agc = sat_named("e_agc", trunc(TARGET[modulation] - s_ii - s_qq, shift), 16)
    e_gain = sat_named("e_gain", trunc(s_ii - s_qq, shift), 16)
    e_phase = sat_named("e_phase", trunc(y_i * y_q, shift), 16)

    field = (agc_loop >> 12) & 15
    arm_ages = (age.bit_length() > field, age.bit_length() > field + ARM_GEAR)
    fields, detect = level_step(state, s_ii + s_qq, modulation, repeat, los, tracked, owed, level,
                                arm_ages)
    if repeat:
        return y_i, y_q, dict(state, **fields, age=0 if detect else state["age"])
    if los:
        return y_i, y_q, dict(state, **fields, age=0)
    p_step = sat_named("p_step", trunc(65536 * e_phase, k["phase"]), 29)
    c_step = sat_named("c_step", trunc(32768 * e_gain, k["gain"]), 29)
    g_step = sat_named("g_step", trunc(g24 * e_agc, 6 + k["agc"]), 31)
    return y_i, y_q, {
        "dc_i": dc_i + rnd(256 * d_i, k["dc"]),
        "dc_q": dc_q + rnd(256 * d_q, k["dc"]),
        "p": sat_named("p", p + p_step, 28),
        "c": limit("c", c + c_step, 0, (1 << 28) - 1),
        "g": limit("g", g + g_step, 1 << 14, (1 << 30) - 1),
        "age": 0 if detect else min(age + 1, AGE_MAX),
        **fields,
    }


class AgcModel:
    """Context RAM 0 and the per-job rule for reinit and parity."""

    def __init__(self, trace=None):
        self.ram = {}  # channel -> (state, parity good)
        self.trace = trace  # (channel, age, hold, tracking bit) of every job, as read

    def job(self, ch, x_i, x_q, modulation, agc_loop, repeat, los, reinit, inject, agc_track=None,
            owed=0, level=LEVEL_STEP_RESET):
        """Returns (y_i, y_q, sparity, step flag)."""
        sparity = 0
        if reinit:
            state = dict(RESET_STATE, g=GAIN_RESET[modulation])
        else:
            if ch not in self.ram:
                raise ValueError(f"channel {ch} read before any write")
            state, good = self.ram[ch]
            if not good:
                state = dict(RESET_STATE, g=GAIN_RESET[modulation])
                sparity = 1
        flag = state["pending"]
        if self.trace is not None:
            self.trace.append((ch, state["age"], state["hold"], agc_track is not None))
        y_i, y_q, state = step(state, x_i, x_q, modulation, agc_loop, repeat, los, agc_track, owed,
                               level)
        self.ram[ch] = (state, not inject)
        return y_i, y_q, sparity, flag

    def state(self, ch):
        return self.ram[ch][0]
