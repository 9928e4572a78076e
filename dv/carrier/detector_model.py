import numpy as np

GRID = 512  # LSBs per level unit
ERR_ONE = 8192  # Q3.13
OUTER_LEVEL = [1, 3, 5, 7, 11, 15, 23, 31]  # by mod code
DD_FLOOR = [2, 2, 2, 5, 10, 21, 41, 85]  # DD norm floor in level units, by mod code


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def rnds(value, shift):
    value = np.asarray(value, dtype=np.int64)
    return np.where(value >= 0, rnd(value, shift), (value + (1 << (shift - 1)) - 1) >> shift)


def sat(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def pd_gain(mod):
    level = OUTER_LEVEL[mod]
    return ((1 << 16) + level) // (2 * level)


def tau_register(tau):
    return int(round(tau * 1024))


def pd_model(q_i, q_q, tau, mod):
    """Returns (active, err) for the polarity-decision detector."""
    q_i = np.asarray(q_i, dtype=np.int64)
    q_q = np.asarray(q_q, dtype=np.int64)
    tau = np.asarray(tau, dtype=np.int64)
    mod = np.asarray(mod, dtype=np.int64)
    power = q_i * q_i + q_q * q_q
    gate = (tau * tau) >> 2
    active = power > gate
    sign_i = np.where(q_i >= 0, 1, -1)
    sign_q = np.where(q_q >= 0, 1, -1)
    cross = sign_i * q_q - sign_q * q_i
    gain = np.array([pd_gain(code) for code in range(8)], dtype=np.int64)[mod]
    err = sat(rnds(cross * gain, 12), 16)
    return active, np.where(active, err, 0)


def dd_entry(mag_i, mag_q, floor=0):
    """Table entry (n, x, m) for odd magnitudes, n raised to the floor."""
    norm = max(mag_i * mag_i + mag_q * mag_q, floor)
    exponent = (norm - 1).bit_length()
    mantissa = ((1 << (16 + exponent)) + norm) // (2 * norm)
    return norm, exponent, mantissa


def dd_model(q_i, q_q, dec_i, dec_q, mod):
    q_i = np.asarray(q_i, dtype=np.int64)
    q_q = np.asarray(q_q, dtype=np.int64)
    dec_i = np.asarray(dec_i, dtype=np.int64)
    dec_q = np.asarray(dec_q, dtype=np.int64)
    mod = np.broadcast_to(np.asarray(mod, dtype=np.int64), q_i.shape)
    cross = q_q * dec_i - q_i * dec_q
    exponent = np.zeros(cross.shape, dtype=np.int64)
    mantissa = np.zeros(cross.shape, dtype=np.int64)
    # an even magnitude reads the entry of the odd level below it
    odd_i = np.abs(dec_i) - (np.abs(dec_i) % 2 == 0)
    odd_q = np.abs(dec_q) - (np.abs(dec_q) % 2 == 0)
    for code in np.unique(mod):
        for mag_i in range(1, 32, 2):
            for mag_q in range(1, 32, 2):
                _, x, m = dd_entry(mag_i, mag_q, DD_FLOOR[code])
                hit = (odd_i == mag_i) & (odd_q == mag_q) & (mod == code)
                exponent[hit] = x
                mantissa[hit] = m
    shift = 11 + exponent
    err = (cross * mantissa + (np.int64(1) << (shift - 1))) >> shift
    return sat(err, 16)
