import numpy as np


def trunc(x, s):
    return x >> s


def rnd(x, s):
    if s == 0:
        return x
    return (x + (1 << (s - 1))) >> s


def rnds(x, s):
    """Rounds half away from zero."""
    if s == 0:
        return x
    half = 1 << (s - 1)
    if isinstance(x, np.ndarray):
        return np.where(x >= 0, (x + half) >> s, (x + half - 1) >> s)
    return (x + half) >> s if x >= 0 else (x + half - 1) >> s


def sat(x, w):
    low = -(1 << (w - 1))
    high = (1 << (w - 1)) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, low, high)
    return low if x < low else high if x > high else x


def wrap(x, w):
    """Two's complement wrap to w bits."""
    half = 1 << (w - 1)
    return ((x + half) & ((1 << w) - 1)) - half


def wrap_unsigned(x, w):
    return x & ((1 << w) - 1)


def fits(x, w):
    return -(1 << (w - 1)) <= x < (1 << (w - 1))
