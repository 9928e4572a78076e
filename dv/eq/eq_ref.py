import numpy as np

from eq_spec import CMA_GROWTH, DD_DEFAULTS, DFE_FAST, FAST_JOBS, LEAK_GROWTH, MMA, START_TAPS

NUM_TAPS = 16
REF_TAP = 8
FREEZE, CMA, DD, GATED, FINE, MMA_MODE, GATED_DFE = range(7)
BLANK_DFE = (CMA, GATED)  # modes that clear the DFE
TRACK_MODES = (GATED, DD, FINE, MMA_MODE, GATED_DFE)  # modes of the EQ_DD flag
FINE_OFF = 15

CMA_MODULUS = [524288, 3460301, 6868173, 15204352, 28861415, 62180557, 116833609, 250085376]
CMA_SHIFT = [6, 9, 10, 11, 12, 13, 14, 15]
LEVELS = [2, 4, 6, 8, 12, 16, 24, 32]
ANCHOR_DEFAULT = [14, 14, 14, 14, 14, 14, 14, 14]
ANCHOR_OFF = 31
SPIKE_BIT = 8  # EQ_ANCHOR.SPIKE


def trunc(value, shift):
    return np.right_shift(value, shift)


def rnd(value, shift):
    if shift == 0:
        return value
    return np.right_shift(value + (1 << (shift - 1)), shift)


def sat(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def gate(dd, blind):
    """Each component of the DD error kept where its sign equals the blind error's."""
    return np.where((dd < 0) == (blind < 0), dd, 0)


def reset_taps(spike):
    """Tap 8 alone when EQ_ANCHOR.SPIKE is 1, the RRC start taps when 0."""
    taps = np.zeros((NUM_TAPS, 2), dtype=np.int64)
    if spike:
        taps[REF_TAP, 0] = 1 << 22
    else:
        taps[:, 0] = START_TAPS
    return taps


class Context:
    """One channel's three context words, held as arrays."""

    def __init__(self):
        self.reset(1)

    def reset(self, spike):
        self.ffe = reset_taps(spike)
        self.bias = np.zeros(2, dtype=np.int64)  # Q16.8 on the FFE output
        self.xline = np.zeros((NUM_TAPS, 2), dtype=np.int64)
        self.dfe = np.zeros((NUM_TAPS, 2), dtype=np.int64)
        self.dline = np.zeros((NUM_TAPS, 2), dtype=np.int64)
        self.ffe_err = np.zeros(2, dtype=np.int64)
        self.ffe_step = 0
        self.dfe_err = np.zeros(2, dtype=np.int64)
        self.dfe_step = 0
        self.last_dec = np.zeros(2, dtype=np.int64)
        self.count = 0
        self.fast = 0
        self.bias_err = False  # ffe_err came from a DD or FINE job
        self.pending = False


class Loop:
    """Behavioural rotator, slicer and back-rotation of the testbench."""

    def __init__(self, cos_value, sin_value, modulation):
        self.cos = cos_value
        self.sin = sin_value
        self.levels = LEVELS[modulation]

    def rotate(self, y):
        real = sat(rnd(y[0] * self.cos - y[1] * self.sin, 14), 16)
        imag = sat(rnd(y[0] * self.sin + y[1] * self.cos, 14), 16)
        return np.array([real, imag], dtype=np.int64)

    def rotate_back(self, e):
        real = sat(rnd(e[0] * self.cos + e[1] * self.sin, 14), 16)
        imag = sat(rnd(e[1] * self.cos - e[0] * self.sin, 14), 16)
        return np.array([real, imag], dtype=np.int64)

    def slice(self, q):
        top = self.levels - 1
        dec = np.clip(2 * np.right_shift(q, 10) + 1, -top, top)
        err = sat(q - 512 * dec, 16)
        return dec, err


def complex_mul_trunc(coef, data, shift):
    """Real and imaginary parts of coef * data, each real product truncated first."""
    real = trunc(coef[..., 0] * data[..., 0], shift) - trunc(coef[..., 1] * data[..., 1], shift)
    imag = trunc(coef[..., 0] * data[..., 1], shift) + trunc(coef[..., 1] * data[..., 0], shift)
    return real, imag


def conj_mul_trunc(regressor, error, shift):
    """conj(regressor) * error with each real product truncated first."""
    real = trunc(regressor[..., 0] * error[0], shift) + trunc(regressor[..., 1] * error[1], shift)
    imag = trunc(regressor[..., 0] * error[1], shift) - trunc(regressor[..., 1] * error[0], shift)
    return np.stack([real, imag], axis=-1)


def leak_shift(leak, modulation):
    """The leakage shift 6 + L + m_l, or 0 with leakage off."""
    return 0 if leak == 0 else 6 + leak + LEAK_GROWTH[modulation]


def leakage(taps, shift):
    if shift == 0:
        return np.zeros_like(taps)
    return rnd(taps, shift)


def turn_direction(reference):
    """d from the reference tap: -sign(sin 4 theta), written as the sign and magnitude rule."""
    wr, wi = int(reference[0]), int(reference[1])
    if wr == 0 or wi == 0 or abs(wr) == abs(wi):
        return 0
    sigma = 1 if (wr > 0) == (wi > 0) else -1
    tau = 1 if abs(wr) > abs(wi) else -1
    return -sigma * tau


def anchor_turn(taps, anchor, modulation):
    """The anchor turn t of the FFE taps, from the taps before the update. Taps 7 to 9 turn."""
    turn = np.zeros_like(taps)
    if anchor == ANCHOR_OFF:
        return turn
    shift = ANCHOR_DEFAULT[modulation] if anchor == 0 else anchor
    d = turn_direction(taps[REF_TAP])
    for k in range(REF_TAP - 1, REF_TAP + 2):
        turn[k, 0] = -d * rnd(taps[k, 1], shift)
        turn[k, 1] = d * rnd(taps[k, 0], shift)
    return turn


def mma_error(q):
    """The multimodulus error of each part of q alone, with the CMA shift of 1024-QAM."""
    scale = sat(rnd(q * q - MMA["modulus"], CMA_SHIFT[7]), 16)
    return sat(rnd(q * scale, 15), 16)


def selection(taps):
    """The far-echo flag: taps 10 and 12 against the start taps turned to tap 8's quadrant."""
    parts = trunc(taps, 8)
    wr, wi = int(parts[REF_TAP, 0]), int(parts[REF_TAP, 1])
    if abs(wr) >= abs(wi):
        turn = (1, 0) if wr >= 0 else (-1, 0)
    else:
        turn = (0, 1) if wi > 0 else (0, -1)
    deviation = {}
    for k, start in MMA["start"].items():
        target = np.array([start * turn[0], start * turn[1]])
        deviation[k] = int(np.abs(parts[k] - target).sum())
    return deviation[12] > trunc(abs(wr) + abs(wi), MMA["shift"]) and \
        deviation[12] > 2 * deviation[10]


def bound_hit(taps, bound):
    return bool(np.any(np.abs(trunc(taps, 8)) > bound))


class Equalizer:
    """The unit for any number of channels. Each job is processed to the end at once."""

    def __init__(self, num_ch=32):
        self.ctx = [Context() for _ in range(num_ch)]
        self.parity_bad = [set() for _ in range(num_ch)]

    def inject(self, ch, ram):
        """The job's write of RAM ram stores bad parity."""
        self.parity_bad[ch].add(ram)

    def job(self, ch, mid, ontime, reinit, mode, modulation, eq_step, eq_diverge, loop,
            inject_ram=None, eq_anchor=0, eq_fine=0):
        ctx = self.ctx[ch]
        cma_step = max(min(field(eq_step, 0, 4) + CMA_GROWTH[modulation], 15), 0)
        ffe_default, dfe_default, fine_default = DD_DEFAULTS[modulation]
        ffe_dd_step = field(eq_step, 4, 4) or ffe_default
        dfe_dd_step = field(eq_step, 8, 4) or dfe_default
        fine = 0 if eq_fine == FINE_OFF else eq_fine or fine_default
        leak = leak_shift(field(eq_step, 12, 4), modulation)
        tap_bound = field(eq_step, 16, 16)
        limit = field(eq_diverge, 0, 16)
        symbols = field(eq_diverge, 16, 16)
        anchor = field(eq_anchor, 0, 5)
        spike = field(eq_anchor, SPIKE_BIT, 1)

        # clean reads
        bad = self.parity_bad[ch]
        self.parity_bad[ch] = set()
        parity_err = (not reinit) and bool(bad)
        if reinit:
            ctx.reset(spike)
        else:
            pending = ctx.pending and 6 not in bad
            if 4 in bad or pending:
                ctx.ffe = reset_taps(spike)
                ctx.bias[:] = 0
            if 5 in bad:
                ctx.xline[:] = 0
                ctx.dline[:] = 0
                ctx.dfe[:] = 0
            if pending:
                ctx.dfe[:] = 0
            if 6 in bad or pending:
                last_dec = ctx.last_dec.copy()
                ctx.ffe_err[:] = 0
                ctx.dfe_err[:] = 0
                ctx.ffe_step = 0
                ctx.dfe_step = 0
                ctx.count = 0
                ctx.fast = 0
                ctx.bias_err = False
                ctx.pending = False
                ctx.last_dec = np.zeros(2, dtype=np.int64) if 6 in bad else last_dec

        # tap updates
        bias = ctx.bias.copy()
        if mode != FREEZE and ctx.bias_err:
            bias = sat(ctx.bias - ctx.ffe_err, 24)
        if mode == FREEZE:
            ffe = ctx.ffe.copy()
            dfe = ctx.dfe.copy()
        else:
            gradient = conj_mul_trunc(ctx.xline, ctx.ffe_err, 2)
            step = sat(rnd(gradient, 2 + ctx.ffe_step), 24)
            turn = anchor_turn(ctx.ffe, anchor, modulation)
            ffe = sat(ctx.ffe - leakage(ctx.ffe, leak) - step + turn, 24)
            if mode in BLANK_DFE:
                dfe = np.zeros_like(ctx.dfe)
            else:
                gradient = 16 * conj_mul_trunc(ctx.dline, ctx.dfe_err, 0)
                step = sat(rnd(gradient, ctx.dfe_step), 24)
                dfe = sat(ctx.dfe - leakage(ctx.dfe, leak) + step, 24)

        # filters
        x_new = np.vstack([ontime, mid, ctx.xline[:NUM_TAPS - 1]])
        dec_new = np.vstack([ctx.last_dec, ctx.dline[:NUM_TAPS - 1]])
        coef = trunc(ffe, 8)
        real, imag = complex_mul_trunc(coef, x_new[:NUM_TAPS], 6)
        y = sat(rnd(np.array([real.sum(), imag.sum()]) + bias, 8), 16)
        real, imag = complex_mul_trunc(trunc(dfe, 8), dec_new, 0)
        dfe_out = sat(rnd(np.array([real.sum(), imag.sum()]), 5), 16)

        # loop
        z = loop.rotate(y)
        q = sat(z - dfe_out, 16)
        dec, err = loop.slice(q)
        err_mma = mma_error(q)
        err_ffe = loop.rotate_back(err_mma if mode == MMA_MODE else err)

        # cma error
        power = int(y[0]) ** 2 + int(y[1]) ** 2
        scale = int(sat(rnd(power - CMA_MODULUS[modulation], CMA_SHIFT[modulation]), 16))
        err_cma = sat(rnd(y * scale, 15), 16)

        # stored errors
        zero = np.zeros(2, dtype=np.int64)
        fast = ctx.fast
        if mode == CMA:
            ffe_err, ffe_step, dfe_err, dfe_step = err_cma, cma_step, zero, 0
            fast = FAST_JOBS
        elif mode == GATED:
            ffe_err, ffe_step, dfe_err, dfe_step = gate(err_ffe, err_cma), ffe_dd_step, zero, 0
            fast = FAST_JOBS
        elif mode == MMA_MODE:
            ffe_err, ffe_step, dfe_err, dfe_step = err_ffe, cma_step, err_mma, MMA["dfe_step"]
            fast = FAST_JOBS
        elif mode == GATED_DFE:
            ffe_err, ffe_step = gate(err_ffe, err_cma), cma_step
            dfe_err, dfe_step = err, MMA["dfe_step"]
            fast = FAST_JOBS
        elif mode == DD:
            if ctx.fast:
                dfe_dd_step = max(dfe_dd_step - DFE_FAST[modulation], 0)
            ffe_err, ffe_step, dfe_err, dfe_step = err_ffe, ffe_dd_step, err, dfe_dd_step
            fast = max(ctx.fast - 1, 0)
        elif mode == FINE:
            ffe_err, dfe_err = err_ffe, err
            ffe_step, dfe_step = min(ffe_dd_step + fine, 15), min(dfe_dd_step + fine, 15)
            fast = max(ctx.fast - 1, 0)
        else:
            ffe_err, ffe_step, dfe_err, dfe_step = zero, 0, zero, 0

        # divergence
        err_power = (int(ffe_err[0]) ** 2 + int(ffe_err[1]) ** 2) >> 16
        above = err_power > limit
        count_inc = min(ctx.count + 1, 0xFFFF)
        if mode == FREEZE:
            count, reached = ctx.count, False
        else:
            count = count_inc if above else 0
            reached = above and symbols != 0 and count_inc >= symbols
        diverge = reached or bound_hit(ffe, tap_bound) or bound_hit(dfe, tap_bound)

        # write back
        ctx.ffe = ffe
        ctx.bias = bias
        ctx.bias_err = mode in (DD, FINE)
        ctx.dfe = dfe
        ctx.xline = x_new[:NUM_TAPS].copy()
        ctx.dline = dec_new.copy()
        ctx.ffe_err = ffe_err.copy()
        ctx.ffe_step = ffe_step
        ctx.dfe_err = dfe_err.copy()
        ctx.dfe_step = dfe_step
        ctx.last_dec = dec.copy()
        ctx.count = count
        ctx.fast = fast
        ctx.pending = diverge
        if inject_ram is not None:
            self.inject(ch, inject_ram)

        return {
            "y": y, "x": x_new[REF_TAP].copy(), "x_mid": x_new[REF_TAP + 1].copy(), "q": q, "dec": dec, "err": err,
            "eq_dd": int(mode in TRACK_MODES), "parity": int(parity_err), "diverge": int(diverge),
            "select": int(selection(ffe)), "err_back": loop.rotate_back(err_mma) if mode == MMA_MODE
            else err_ffe, "err_mma": err_mma,
        }

    def words(self, ch):
        """The three context words of a channel as integers, laid out as in the RAMs."""
        ctx = self.ctx[ch]

        def pack(values, width):
            word = 0
            for index, value in enumerate(values):
                word |= (int(value) & ((1 << width) - 1)) << (index * width)
            return word

        ffe_word = pack(ctx.ffe.reshape(-1), 24) | pack(ctx.bias, 24) << 768
        line_word = (pack(ctx.xline.reshape(-1), 16)
                     | pack(ctx.dfe.reshape(-1), 24) << 512
                     | pack(ctx.dline.reshape(-1), 6) << 1280)
        err_word = (pack(ctx.ffe_err, 16) | ctx.ffe_step << 32
                    | pack(ctx.dfe_err, 16) << 36 | ctx.dfe_step << 68
                    | pack(ctx.last_dec, 6) << 72 | ctx.count << 84 | int(ctx.pending) << 100
                    | ctx.fast << 101 | int(ctx.bias_err) << 113)
        return ffe_word, line_word, err_word
