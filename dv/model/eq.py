import math

from model.constellation import points
from model.fixed import rnd, sat, trunc

TAPS = 16
REFERENCE = 8
TURNED = (7, 8, 9)  # taps that the anchor turns
ONE = 1 << 22  # Q2.22
COUNT_MAX = 65535

EQ_FREEZE, EQ_CMA, EQ_DD, EQ_GATED, EQ_FINE, EQ_MMA, EQ_GATED_DFE = range(7)
DD_MODES = (EQ_DD, EQ_GATED, EQ_FINE, EQ_MMA, EQ_GATED_DFE)  # modes of the record's eq_dd flag
BIAS_MODES = (EQ_DD, EQ_FINE)  # modes whose stored error steps the output bias
DFE_MODES = (EQ_DD, EQ_FINE, EQ_MMA, EQ_GATED_DFE)  # modes whose DFE adapts
BLANK_DFE_MODES = (EQ_CMA, EQ_GATED)  # modes that clear the DFE
FAST_MODES = (EQ_CMA, EQ_GATED, EQ_MMA, EQ_GATED_DFE)  # modes that set the fast count

ANCHOR_DEFAULT = (14, 14, 14, 14, 14, 14, 14, 14)  # turn shift s by modulation
ANCHOR_OFF = 31
SPIKE = 1 << 8  # EQ_ANCHOR bit 8, tap 8 alone as the reset taps

# Growth of the CMA step and the leakage shift by modulation
CMA_STEP_ADD = (-6, -4, -3, -2, -1, 0, 2, 4)
LEAK_ADD = (6, 4, 3, 2, 1, 0, 0, 4)
STEP_MAX = 15

# DD shifts that an EQ_STEP field of 0 selects, and the extra shift of EQ_FINE for FINE 0
DD_FFE_DEFAULT = (2, 4, 5, 6, 7, 8, 9, 7)
DD_DFE_DEFAULT = (3, 5, 6, 7, 8, 9, 10, 8)
FINE_DEFAULT = (0, 0, 0, 0, 0, 0, 0, 3)
FINE_OFF = 15

# Fast DFE step after a CMA or gated job: shifts below g by modulation, and the DD jobs it lasts
DFE_FAST = (2, 2, 2, 2, 2, 2, 2, 0)
FAST_JOBS = 4095

START_ROLLOFF = 0.15

# Multimodulus error of 1024-QAM, the only modulation that runs EQ_MMA
MMA_MODULUS = 160694272  # R1, the modulus of one axis on the common grid
MMA_SHIFT = 15
MMA_DFE_STEP = 10

# Selection flag of the multimodulus phase: the start taps 10 and 12 at the multipliers, which
# the flag turns into the quadrant of tap 8, and the shift of tap 8's magnitude
SELECT_START = {10: -330, 12: 308}
SELECT_SHIFT = 4


def rrc(t, rolloff):
    """Unit-energy RRC pulse, t in symbols."""
    if t == 0:
        return 1 - rolloff + 4 * rolloff / math.pi
    numerator = (math.sin(math.pi * t * (1 - rolloff))
                 + 4 * rolloff * t * math.cos(math.pi * t * (1 + rolloff)))
    return numerator / (math.pi * t * (1 - (4 * rolloff * t) ** 2))


def start_taps(rolloff=START_ROLLOFF):
    """RRC matched filter at T/2, tap 8 on the symbol centre, unit gain on the sampled pulse."""
    pulse = [rrc((k - REFERENCE) / 2, rolloff) for k in range(TAPS)]
    energy = sum(value * value for value in pulse)
    return tuple((math.floor(ONE * value / energy + 0.5), 0) for value in pulse)


START_TAPS = start_taps()
SPIKE_TAPS = tuple((ONE, 0) if k == REFERENCE else (0, 0) for k in range(TAPS))


def reset_taps(eq_anchor):
    """The FFE reset taps that SPIKE selects."""
    return list(SPIKE_TAPS if eq_anchor & SPIKE else START_TAPS)


def cma_constants(mod):
    """CMA modulus R on the common grid and its shift S."""
    grid = points(mod).astype(float)
    power = (grid ** 2).sum(axis=1)
    modulus = round(2**18 * (power ** 2).mean() / power.mean())
    return modulus, round(math.log2(modulus)) - 13


def at_multiplier(tap):
    return trunc(tap[0], 8), trunc(tap[1], 8)


def mma_error(q):
    """Multimodulus error of the slicer input, each part on its own."""
    error = []
    for v in q:
        u = sat(rnd(v * v - MMA_MODULUS, MMA_SHIFT), 16)
        error.append(sat(rnd(v * u, 15), 16))
    return tuple(error)


def quadrant(tap):
    """Quadrant 0 to 3 of a tap at the multipliers, the real axis when both parts are equal."""
    w_r, w_i = at_multiplier(tap)
    if abs(w_r) >= abs(w_i):
        return 0 if w_r >= 0 else 2
    return 1 if w_i > 0 else 3


def far_echo(taps):
    """Selection flag of the multimodulus phase from the FFE taps."""
    turn = quadrant(taps[REFERENCE])
    deviation = {}
    for k, start in SELECT_START.items():
        t_r, t_i = ((start, 0), (0, start), (-start, 0), (0, -start))[turn]
        w_r, w_i = at_multiplier(taps[k])
        deviation[k] = abs(w_r - t_r) + abs(w_i - t_i)
    w_r, w_i = at_multiplier(taps[REFERENCE])
    return (deviation[12] > trunc(abs(w_r) + abs(w_i), SELECT_SHIFT)
            and deviation[12] > 2 * deviation[10])


def anchor_shift(eq_anchor, mod):
    """Shift s of the phase anchor turn, None when the turn is off."""
    shift = eq_anchor & 0x1F
    if shift == ANCHOR_OFF:
        return None
    return shift or ANCHOR_DEFAULT[mod]


def anchor_direction(tap):
    """d = -sign(sin 4 theta) of the reference tap, 0 on an axis or a diagonal."""
    w_r, w_i = tap
    if w_r == 0 or w_i == 0 or abs(w_r) == abs(w_i):
        return 0
    sigma = 1 if (w_r > 0) == (w_i > 0) else -1
    tau = 1 if abs(w_r) > abs(w_i) else -1
    return -sigma * tau


def dd_steps(eq_step, mod):
    """FFE and DD steps of EQ_STEP, a field of 0 taking the modulation's default."""
    ffe, dfe = (eq_step >> 4) & 0xF, (eq_step >> 8) & 0xF
    return ffe or DD_FFE_DEFAULT[mod], dfe or DD_DFE_DEFAULT[mod]


def fine_shift(eq_fine, mod):
    """Extra DD shift of an EQ_FINE job from the EQ_PHASE FINE field."""
    field = eq_fine & 0xF
    if field == FINE_OFF:
        return 0
    return field or FINE_DEFAULT[mod]


def fast_dfe_step(dfe_step, mod):
    """The DFE step of a DD job whose fast count is not 0."""
    return max(dfe_step - DFE_FAST[mod], 0)


def same_sign(dd, blind):
    """The DD error component where its sign bit equals the blind error's, else 0."""
    return dd if (dd < 0) == (blind < 0) else 0


def leak(tap, leakage, mod):
    """lk(w) with L from EQ_STEP, 0 when L is 0."""
    if leakage == 0:
        return (0, 0)
    shift = 6 + leakage + LEAK_ADD[mod]
    return rnd(tap[0], shift), rnd(tap[1], shift)


class Equalizer:
    """One channel's FFE and DFE."""

    def __init__(self, eq_anchor=0):
        self.reset(eq_anchor)

    def reset(self, eq_anchor=0):
        self.reset_taps(eq_anchor)
        self.reset_lines()
        self.reset_errors()

    # RESET VALUES BY RAM

    def reset_taps(self, eq_anchor):
        self.ffe = reset_taps(eq_anchor)
        self.bias = (0, 0)  # Q16.8 on the FFE output

    def reset_lines(self):
        self.line = [(0, 0)] * TAPS  # x[0] newest
        self.dfe = [(0, 0)] * TAPS
        self.decisions = [(0, 0)] * TAPS  # a(n-2) to a(n-17)

    def reset_errors(self):
        self.s = (0, 0)
        self.mu_s = 0
        self.e_d = (0, 0)
        self.mu_d = 0
        self.newest = (0, 0)  # a(n-1)
        self.count = 0
        self.fast = 0  # DD jobs left at the fast DFE step
        self.bias_err = False  # s is a DD or FINE error
        self.pending_reset = False
        self.select = False  # selection flag of the taps written back

    def filter(self, mid, ontime, mode, eq_step, reinit=False, eq_anchor=0, mod=0, bad_parity=(),
               eq_fine=0):
        """Tap update and filter of one job. Returns y and the centre pair (x_c,m, x_c).

        bad_parity names the RAMs (4, 5, 6) whose read this job finds with
        bad parity. A reinit ignores them. eq_fine is the FINE field of EQ_PHASE.
        """
        self.parity_err = False
        if reinit:
            self.reset(eq_anchor)
        elif bad_parity:
            self.parity_err = True
            if 4 in bad_parity:
                self.reset_taps(eq_anchor)
            if 5 in bad_parity:
                self.reset_lines()
            if 6 in bad_parity:
                self.reset_errors()
        if self.pending_reset:
            self.ffe = reset_taps(eq_anchor)
            self.bias = (0, 0)
            self.dfe = [(0, 0)] * TAPS
            self.s = self.e_d = (0, 0)
            self.mu_s = self.mu_d = 0
            self.count = 0
            self.fast = 0
            self.bias_err = False
            self.pending_reset = False
        self.mode = mode
        self.eq_step = eq_step
        self.eq_fine = eq_fine
        leakage = (eq_step >> 12) & 0xF

        # Tap updates from the errors and regressors of the previous symbol
        if mode != EQ_FREEZE:
            shift = anchor_shift(eq_anchor, mod)
            turn = 0 if shift is None else anchor_direction(self.ffe[REFERENCE])
            s_r, s_i = self.s
            for k in range(TAPS):
                x_r, x_i = self.line[k]
                g_r = trunc(x_r * s_r, 2) + trunc(x_i * s_i, 2)
                g_i = trunc(x_r * s_i, 2) - trunc(x_i * s_r, 2)
                d_r = sat(rnd(g_r, 2 + self.mu_s), 24)
                d_i = sat(rnd(g_i, 2 + self.mu_s), 24)
                l_r, l_i = leak(self.ffe[k], leakage, mod)
                w_r, w_i = self.ffe[k]
                t_r = -turn * rnd(w_i, shift) if turn and k in TURNED else 0
                t_i = turn * rnd(w_r, shift) if turn and k in TURNED else 0
                self.ffe[k] = (sat(w_r - l_r - d_r + t_r, 24), sat(w_i - l_i - d_i + t_i, 24))
            if self.bias_err:
                self.bias = (sat(self.bias[0] - s_r, 24), sat(self.bias[1] - s_i, 24))
        if mode in BLANK_DFE_MODES:
            self.dfe = [(0, 0)] * TAPS
        elif mode in DFE_MODES:
            e_r, e_i = self.e_d
            for k in range(TAPS):
                a_r, a_i = self.decisions[k]
                h_r = 16 * (a_r * e_r + a_i * e_i)
                h_i = 16 * (a_r * e_i - a_i * e_r)
                l_r, l_i = leak(self.dfe[k], leakage, mod)
                b_r, b_i = self.dfe[k]
                self.dfe[k] = (sat(b_r - l_r + sat(rnd(h_r, self.mu_d), 24), 24),
                               sat(b_i - l_i + sat(rnd(h_i, self.mu_d), 24), 24))

        self.select = far_echo(self.ffe)

        # Shift in the pair and the newest decision
        d = [ontime, mid] + self.line[:15]
        self.line = d[:TAPS]
        self.dfe_line = [self.newest] + self.decisions[:15]
        self.decisions = self.dfe_line

        # FFE output
        y_r = y_i = 0
        for k in range(TAPS):
            w_r, w_i = at_multiplier(self.ffe[k])
            x_r, x_i = d[k]
            y_r += trunc(w_r * x_r, 6) - trunc(w_i * x_i, 6)
            y_i += trunc(w_r * x_i, 6) + trunc(w_i * x_r, 6)
        self.y = (sat(rnd(y_r + self.bias[0], 8), 16), sat(rnd(y_i + self.bias[1], 8), 16))
        return self.y, (d[REFERENCE + 1], d[REFERENCE])

    def dfe_output(self):
        acc_r = acc_i = 0
        for k in range(TAPS):
            b_r, b_i = at_multiplier(self.dfe[k])
            a_r, a_i = self.dfe_line[k]
            acc_r += b_r * a_r - b_i * a_i
            acc_i += b_r * a_i + b_i * a_r
        return sat(rnd(acc_r, 5), 16), sat(rnd(acc_i, 5), 16)

    def slicer_input(self, z):
        dfe = self.dfe_output()
        return sat(z[0] - dfe[0], 16), sat(z[1] - dfe[1], 16)

    def back_error(self, q, err):
        """The error that the carrier rotates back into the FFE frame for this job."""
        self.e_mma = mma_error(q) if self.mode == EQ_MMA else None
        return self.e_mma if self.mode == EQ_MMA else err

    def finish(self, decision, err, err_ffe, mod, eq_diverge):
        """Stores the errors for the next symbol. Returns True on divergence."""
        mu_ffe, mu_dfe = dd_steps(self.eq_step, mod)
        if self.mode in (EQ_CMA, EQ_GATED, EQ_GATED_DFE):
            modulus, shift = cma_constants(mod)
            y_r, y_i = self.y
            u = sat(rnd(y_r * y_r + y_i * y_i - modulus, shift), 16)
            e_cma = (sat(rnd(y_r * u, 15), 16), sat(rnd(y_i * u, 15), 16))
        if self.mode == EQ_CMA:
            self.s = e_cma
            self.mu_s = max(min((self.eq_step & 0xF) + CMA_STEP_ADD[mod], STEP_MAX), 0)
            self.e_d, self.mu_d = (0, 0), 0
            self.fast = FAST_JOBS
        elif self.mode == EQ_GATED:
            self.s = (same_sign(err_ffe[0], e_cma[0]), same_sign(err_ffe[1], e_cma[1]))
            self.mu_s = mu_ffe
            self.e_d, self.mu_d = (0, 0), 0
            self.fast = FAST_JOBS
        elif self.mode == EQ_MMA:
            self.s = err_ffe
            self.mu_s = max(min((self.eq_step & 0xF) + CMA_STEP_ADD[mod], STEP_MAX), 0)
            self.e_d, self.mu_d = self.e_mma, MMA_DFE_STEP
            self.fast = FAST_JOBS
        elif self.mode == EQ_GATED_DFE:
            self.s = (same_sign(err_ffe[0], e_cma[0]), same_sign(err_ffe[1], e_cma[1]))
            self.mu_s = max(min((self.eq_step & 0xF) + CMA_STEP_ADD[mod], STEP_MAX), 0)
            self.e_d, self.mu_d = err, MMA_DFE_STEP
            self.fast = FAST_JOBS
        elif self.mode == EQ_DD:
            self.s, self.mu_s = err_ffe, mu_ffe
            self.e_d, self.mu_d = err, fast_dfe_step(mu_dfe, mod) if self.fast else mu_dfe
            self.fast = max(self.fast - 1, 0)
        elif self.mode == EQ_FINE:
            extra = fine_shift(self.eq_fine, mod)
            self.s, self.mu_s = err_ffe, min(mu_ffe + extra, STEP_MAX)
            self.e_d, self.mu_d = err, min(mu_dfe + extra, STEP_MAX)
            self.fast = max(self.fast - 1, 0)
        else:
            self.s = self.e_d = (0, 0)
            self.mu_s = self.mu_d = 0
        self.bias_err = self.mode in BIAS_MODES
        self.newest = decision
        return self.divergence(eq_diverge)

    def divergence(self, eq_diverge):
        bound = self.eq_step >> 16
        taps = [at_multiplier(tap) for tap in self.ffe + self.dfe]
        over = any(abs(part) > bound for tap in taps for part in tap)
        limit, needed = eq_diverge & 0xFFFF, eq_diverge >> 16
        if self.mode != EQ_FREEZE:
            power = trunc(self.s[0] ** 2 + self.s[1] ** 2, 16)
            self.count = min(COUNT_MAX, self.count + 1) if power > limit else 0
        diverged = over or (needed != 0 and self.count >= needed)
        if diverged:
            self.pending_reset = True
        return diverged
