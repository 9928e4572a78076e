import os
import re

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COEF_PKG = os.path.join(ROOT, "rtl", "timing", "sdm_timing_coef_pkg.sv")

HB_LEN = 19
HB_CENTER = 9
FARROW_LEN = 5
INTEG_W = 25
TLOOP_W = 24
LOCK_W = 24
GARDNER_NORM = [8, 6, 5, 4, 3, 2, 1, 0]
RAMS = (1, 2, 3)


def read_coefficients():
    with open(COEF_PKG) as handle:
        text = handle.read()
    body = re.search(r"HB_TAP\[HB_PAIRS\] = '\{(.*?)\};", text, re.S).group(1)
    taps = [int(value.replace("16'sd", "")) for value in re.findall(r"-?16'sd\d+", body)]
    sixth = int(re.search(r"FARROW_SIXTH = 17'd(\d+)", text).group(1))
    return taps, sixth


HB_TAP, FARROW_SIXTH = read_coefficients()


def trunc(x, s):
    return x >> s


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def sat(x, w):
    low = -(1 << (w - 1))
    high = (1 << (w - 1)) - 1
    return low if x < low else high if x > high else x


# HALFBAND
def halfband(pairs_a, pairs_b, center, interp):
    acc = sum(trunc(tap * (a + b), 4) for tap, a, b in zip(HB_TAP, pairs_a, pairs_b))
    acc = 2 * acc if interp else acc + (center << 11)
    return sat(rnd(acc, 12), 16)


def lowpass(line):
    return halfband([line[HB_CENTER - 1 - 2 * k] for k in range(5)],
                    [line[HB_CENTER + 1 + 2 * k] for k in range(5)], line[HB_CENTER], False)


def interpolate(line):
    return halfband([line[4 - k] for k in range(5)], [line[5 + k] for k in range(5)], 0, True)


def shift_in(line, values):
    """values oldest first, line[0] newest."""
    for value in values:
        line = [value] + line[:-1]
    return line


# FARROW
def farrow(xm1, x0, x1, x2, mu):
    e = x2 - xm1
    d = x1 - x0
    s = xm1 + x1
    t = s - 2 * x0
    k3 = e - 3 * d
    k2 = 3 * t
    k1 = 9 * d - e - k2
    k0 = 6 * x0
    h2 = k2 + rnd(k3 * mu, 16)
    h1 = k1 + rnd(h2 * mu, 16)
    h0 = k0 + rnd(h1 * mu, 16)
    return sat(rnd(h0 * FARROW_SIXTH, 18), 16)


def abs_lock(value):
    return min(abs(value), (1 << (LOCK_W - 1)) - 1)


class Channel:
    def __init__(self):
        self.reset_all()
        self.bad = {ram: False for ram in RAMS}

    def reset_all(self):
        self.reset_rate()
        self.reset_interp()
        self.reset_loop()

    def reset_rate(self):
        self.x_line = [(0, 0)] * HB_LEN
        self.d_line = [(0, 0)] * HB_LEN

    def reset_interp(self):
        self.f_line = [(0, 0)] * FARROW_LEN
        self.t_line = [(0, 0)] * HB_LEN

    def reset_loop(self):
        self.ontime = (0, 0)
        self.mid = (0, 0)
        self.integ = 0
        self.mean = 0
        self.magnitude = 0
        self.count = 0
        self.lock = 0
        self.runaway = 0
        self.pending = {"gap": 0, "los": 0, "restart": 0, "sparity": 0, "step": 0}


def per_component(function, *args):
    return tuple(function(*[arg[part] if isinstance(arg, tuple) else arg for arg in args])
                 for part in (0, 1))


def per_line(function, line):
    return tuple(function([value[part] for value in line]) for part in (0, 1))


class TimingModel:
    def __init__(self, kp, ki, runaway):
        self.kp = kp  # KP in bits 4:0, KP_TRACK in bits 7:5
        self.ki = ki
        self.limit = runaway << 8
        self.near = runaway * 224
        self.channels = {}

    @staticmethod
    def shift(field, lock):
        return min((field & 0x1F) + ((field >> 5) & 0x7 if lock else 0), 31)

    def job(self, job):
        """Runs one job, returns (t2 or None, loop value or None)."""
        channel = self.channels.setdefault(job["ch"], Channel())
        plan = job["plan"] if job["plan"] in (0, 2) else 1
        flags = {name: job[name] for name in ("gap", "los", "restart", "sparity", "step")}

        # Context reads
        if job["reinit"]:
            channel.reset_all()
        else:
            if channel.bad[1]:
                channel.reset_rate()
            if channel.bad[2]:
                channel.reset_interp()
            if channel.bad[3]:
                channel.reset_loop()
            if any(channel.bad.values()):
                flags["sparity"] = 1
        for ram in RAMS:
            channel.bad[ram] = ram == job.get("flip_ram", 0)

        # Rate-plan filters
        if not job["repeat_job"]:
            channel.x_line = shift_in(channel.x_line, [(job["i"], job["q"])])
        if plan == 0:
            y_a = per_line(interpolate, channel.x_line)
        else:
            y_a = per_line(lowpass, channel.x_line)
        if plan == 2 and job["farrow_new"] != 0:
            channel.d_line = shift_in(channel.d_line, [y_a])
        y_b = per_line(lowpass, channel.d_line)
        v0, v1 = {0: (y_a, channel.x_line[4]), 1: (y_a, y_a), 2: (y_b, y_b)}[plan]
        new = {0: [], 1: [v1], 2: [v0, v1]}[job["farrow_new"]]
        channel.f_line = shift_in(channel.f_line, new)

        # Farrow
        t4 = []
        for path in range(job["owed"]):
            b = job[f"base{path}"]
            mu = job[f"mu{path}"]
            window = [channel.f_line[b + 3], channel.f_line[b + 2], channel.f_line[b + 1],
                      channel.f_line[b]]
            t4.append(per_component(farrow, *window, mu))

        # Decimator
        t2 = None
        for n, value in enumerate(t4):
            channel.t_line = shift_in(channel.t_line, [value])
            parity = job["t4_phase"] ^ (n & 1)
            if parity == 1:
                t2 = per_line(lowpass, channel.t_line)

        # Flags and snapshot
        if t2 is None:
            for name in flags:
                channel.pending[name] |= flags[name]
            return None, None
        out = {name: flags[name] | channel.pending[name] for name in flags}
        for name in channel.pending:
            channel.pending[name] = 0
        out.update({
            "i": t2[0], "q": t2[1], "ontime": job["first_ontime"],
            "timing_lock": channel.lock,
            "tsnap": (channel.runaway << 11) | (trunc(channel.integ, 14) & 0x7FF),
        })
        if not job["first_ontime"]:
            channel.mid = t2
            return out, None

        # Gardner detector and loop filter
        g = (trunc(channel.mid[0] * (channel.ontime[0] - t2[0]), 2)
             + trunc(channel.mid[1] * (channel.ontime[1] - t2[1]), 2))
        g = sat(g << GARDNER_NORM[job["modulation"]], 32)
        channel.ontime = t2
        narrow = channel.lock or job.get("track", 0)
        kp = self.shift(self.kp, narrow)
        ki = self.shift(self.ki, narrow)
        u = channel.integ + trunc(g, ki)
        channel.runaway = int(u >= self.limit or u <= -self.limit)
        channel.integ = max(-self.limit, min(self.limit, u))
        value = sat(trunc(g, kp) + channel.integ, TLOOP_W)

        # Lock
        v = trunc(g, 8)
        channel.mean = channel.mean + trunc(v - channel.mean, 6)
        channel.magnitude = channel.magnitude + trunc(abs_lock(v) - channel.magnitude, 6)
        near = u >= self.near or u <= -self.near
        good = 4 * abs_lock(channel.mean) < channel.magnitude and not near
        if good:
            channel.count = min(channel.count + 1, 255)
        else:
            channel.count = max(channel.count - 16, 0)
        if channel.count == 255:
            channel.lock = 1
        elif channel.count == 0:
            channel.lock = 0
        return out, value
