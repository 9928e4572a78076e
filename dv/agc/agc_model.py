TARGET = {0: 524288, 1: 2621440, 2: 5242880, 3: 11010048,
          4: 21495808, 5: 44564480, 6: 86507520, 7: 178782208}
NORM_SHIFT = {0: 7, 1: 9, 2: 10, 3: 11, 4: 12, 5: 13, 6: 14, 7: 15}

LATENCY = 11
WRITE_DELAY = 20

RESET_STATE = {"dc_i": 0, "dc_q": 0, "p": 0, "c": 1 << 27, "g": 1 << 23, "age": 0}
AGE_MAX = (1 << 20) - 1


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


def step(state, x_i, x_q, modulation, agc_loop, repeat, los, agc_track=None):
    """One job on a selected state. Returns (y_i, y_q, next state)."""
    age = state["age"]
    k = loop_shifts(agc_loop, age, agc_track)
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

    if repeat:
        return y_i, y_q, dict(state)
    if los:
        return y_i, y_q, dict(state, age=0)
    p_step = sat_named("p_step", trunc(65536 * e_phase, k["phase"]), 29)
    c_step = sat_named("c_step", trunc(32768 * e_gain, k["gain"]), 29)
    g_step = sat_named("g_step", trunc(g24 * e_agc, 6 + k["agc"]), 31)
    return y_i, y_q, {
        "dc_i": dc_i + rnd(256 * d_i, k["dc"]),
        "dc_q": dc_q + rnd(256 * d_q, k["dc"]),
        "p": sat_named("p", p + p_step, 28),
        "c": limit("c", c + c_step, 0, (1 << 28) - 1),
        "g": limit("g", g + g_step, 1 << 14, (1 << 30) - 1),
        "age": min(age + 1, AGE_MAX),
    }


class AgcModel:
    """Context RAM 0 and the per-job rule for reinit and parity."""

    def __init__(self):
        self.ram = {}  # channel -> (state, parity good)

    def job(self, ch, x_i, x_q, modulation, agc_loop, repeat, los, reinit, inject, agc_track=None):
        sparity = 0
        if reinit:
            state = RESET_STATE
        else:
            if ch not in self.ram:
                raise ValueError(f"channel {ch} read before any write")
            state, good = self.ram[ch]
            if not good:
                state = RESET_STATE
                sparity = 1
        y_i, y_q, state = step(state, x_i, x_q, modulation, agc_loop, repeat, los, agc_track)
        self.ram[ch] = (state, not inject)
        return y_i, y_q, sparity

    def state(self, ch):
        return self.ram[ch][0]
