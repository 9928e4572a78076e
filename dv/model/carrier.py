from model.constellation import outer_level
from model.fixed import rnd, rnds, sat, trunc

ERR_W = 16


def pd_gain(mod):
    level = outer_level(mod)
    return ((1 << 16) + level) // (2 * level)  # round(2^15 / L)


def pd_detector(q_i, q_q, tau, mod):
    """Polarity-decision detector, returns (active, err) in Q3.13."""
    power = q_i * q_i + q_q * q_q
    gate = trunc(tau * tau, 2)
    active = power > gate
    sign_i = 1 if q_i >= 0 else -1
    sign_q = 1 if q_q >= 0 else -1
    cross = sign_i * q_q - sign_q * q_i
    err = sat(rnds(cross * pd_gain(mod), 12), ERR_W)
    return active, err if active else 0


def dd_reciprocal(mag_i, mag_q):
    """(exponent, mantissa) of the table entry for odd magnitudes."""
    mag_i -= 1 - (mag_i & 1)
    mag_q -= 1 - (mag_q & 1)
    norm = mag_i * mag_i + mag_q * mag_q
    exponent = (norm - 1).bit_length()  # ceil(log2(norm))
    mantissa = ((1 << (16 + exponent)) + norm) // (2 * norm)
    return exponent, mantissa


def dd_detector(q_i, q_q, dec_i, dec_q):
    cross = q_q * dec_i - q_i * dec_q
    exponent, mantissa = dd_reciprocal(abs(dec_i), abs(dec_q))
    return sat(rnd(cross * mantissa, 11 + exponent), ERR_W)
