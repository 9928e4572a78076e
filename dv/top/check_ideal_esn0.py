#!/usr/bin/env python3
"""Checks the harness's ideal-receiver Es/N0 behind an echo against NumPy and SciPy."""
import sys

import numpy as np
from scipy.integrate import quad

TOLERANCE_DB = 1.0e-4
TAPS = 4000  # symbol-spaced autocorrelation lags either side of zero


def raised_cosine(tau, rolloff):
    """Pulse of the source's root-raised-cosine pair, 1 at tau 0."""
    tau = np.asarray(tau, dtype=float)
    denominator = 1.0 - (2.0 * rolloff * tau) ** 2
    edge = np.abs(denominator) < 1.0e-10
    safe = np.where(edge, 1.0, denominator)
    value = np.sinc(tau) * np.cos(np.pi * rolloff * tau) / safe
    return np.where(edge, np.pi / 4.0 * np.sinc(1.0 / (2.0 * rolloff)), value)


def folded_spectrum(rolloff, delay, gain):
    """S(f) from the symbol-spaced autocorrelation of the pulse through the
    unit path and one echo, summed as a Fourier series."""
    lags = np.arange(-TAPS, TAPS + 1, dtype=float)
    correlation = ((1.0 + abs(gain) ** 2) * raised_cosine(lags, rolloff)
                   + np.conj(gain) * raised_cosine(lags + delay, rolloff)
                   + gain * raised_cosine(lags - delay, rolloff))

    def spectrum(f):
        return float(np.real(np.sum(correlation * np.exp(-2j * np.pi * f * lags))))

    return spectrum


def ideal_esn0_db(esn0_db, rolloff, delay, gain):
    """Unconstrained MMSE-DFE SNR, exp of the mean of ln(1 + SNR S(f)) less 1."""
    snr = 10.0 ** (esn0_db / 10.0)
    spectrum = folded_spectrum(rolloff, delay, gain)
    edges = [-(1.0 - rolloff) / 2.0, (1.0 - rolloff) / 2.0]
    mean, _ = quad(lambda f: np.log(1.0 + snr * spectrum(f)), -0.5, 0.5, points=edges,
                   limit=400, epsabs=1.0e-11, epsrel=1.0e-11)
    return 10.0 * np.log10(np.exp(mean) - 1.0)


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_ideal_esn0.py OUTPUT_OF_TB_IDEAL_ESN0")
    compared = 0
    failures = 0
    worst = 0.0
    for line in open(sys.argv[1]):
        fields = line.split()
        if not fields or fields[0] != "ideal":
            continue
        rolloff, esn0_db, delay = float(fields[1]), float(fields[2]), float(fields[3])
        degrees, amplitude, value = int(fields[4]), float(fields[5]), float(fields[6])
        compared += 1
        if amplitude == 0.0:
            # Without an echo the programmed value comes back unchanged
            ok = value == esn0_db
            difference = abs(value - esn0_db)
        else:
            gain = amplitude * np.exp(1j * np.radians(degrees))
            want = ideal_esn0_db(esn0_db, rolloff, delay, gain)
            difference = abs(value - want)
            ok = difference <= TOLERANCE_DB
            print(f"roll-off {rolloff:.2f}, {esn0_db:4.1f} dB, echo {amplitude:.3f} at "
                  f"{delay:.1f} T and {degrees:3d} degrees: harness {value - esn0_db:+.4f} dB, "
                  f"SciPy {want - esn0_db:+.4f} dB{'' if ok else ' FAIL'}")
        worst = max(worst, difference)
        failures += not ok
    if compared == 0:
        print("FAIL: the bench output holds no value")
        return 1
    print("FAIL" if failures else "PASS",
          f"{compared} values compared, {failures} differ, largest difference {worst:.1e} dB "
          f"(tolerance {TOLERANCE_DB:g} dB)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
