#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import detector_model as model
import detector_theory as theory

TAU_TABLE = [(20.5, 4), (19.2, 12), (17.9, 24), (16.8, 40), (15.4, 68)]
PD_LINEAR_TAU = 17.9
PD_LINEAR_RANGE = 36.0
DD_LINEAR_RANGE = 3.5
SCURVE_STEP = 0.5  # degrees
NOISE_SNR_DB = 30.0
NOISE_SYMBOLS = 200000
SIGMAS = 5.0  # a statistical check fails beyond this many standard errors


class Result:
    def __init__(self):
        self.bad = 0

    def check(self, ok, text):
        print(("ok    " if ok else "WRONG ") + text)
        if not ok:
            self.bad += 1


# TAU POINT COUNTS
def check_tau_counts(result):
    points = theory.constellation("qam256")
    print("256-QAM radii (r^2, points):", theory.radii_squared(points))
    for tau, expected in TAU_TABLE:
        count = theory.tau_count(points, tau)
        result.check(count == expected, f"tau {tau:5.1f} selects {count:3d} points, expected {expected}")

    # every gate set is reached by a tau between two adjacent radii
    counts = [theory.tau_count(points, tau) for tau in theory.gate_taus(points)]
    result.check(60 not in counts, f"no tau selects 60 points, largest counts reachable {counts[::-1][:10]}")


# EQUATIONS 8 AND 9 AGAINST THE DETECTOR DEFINITION
def check_equations(result):
    points = theory.constellation("qam256")
    worst_mean = worst_var = 0.0
    for tau, _ in TAU_TABLE:
        for degrees in np.arange(-45.0, 45.0 + SCURVE_STEP / 2, SCURVE_STEP):
            theta = np.radians(degrees)
            rotated = points * np.exp(1j * theta)
            out, active = theory.pd_output(rotated, tau)
            worst_mean = max(worst_mean, abs(out[active].mean() - theory.eq8_mean(points, tau, theta)))
            worst_var = max(worst_var, abs(out[active].var() - theory.eq9_variance(points, tau, theta)))
    result.check(worst_mean < 1e-9, f"equation (8) equals the mean of Im(q/p), worst difference {worst_mean:.2e}")
    result.check(worst_var < 1e-9, f"equation (9) equals the variance of Im(q/p), worst difference {worst_var:.2e}")


# LINEAR RANGES
def scurve_pd(points, tau, limit):
    theta = np.radians(np.arange(-limit, limit + SCURVE_STEP / 2, SCURVE_STEP))
    return theta, np.array([theory.eq8_mean(points, tau, t) for t in theta])


def scurve_dd(points, name, limit, step):
    theta = np.radians(np.arange(-limit, limit + step / 2, step))
    mean = np.array([theory.dd_output(points * np.exp(1j * t), name).mean() for t in theta])
    return theta, mean


def check_linear(result):
    points = theory.constellation("qam256")

    # PD at tau 17.9, the sine shape alone sets the allowed deviation here
    allowed = theory.sine_deviation(PD_LINEAR_RANGE, SCURVE_STEP) + 1e-9
    theta, mean = scurve_pd(points, PD_LINEAR_TAU, PD_LINEAR_RANGE)
    ok, monotonic, slope, deviation = theory.is_linear(theta, mean, allowed)
    result.check(ok, f"PD tau 17.9 over +-36 deg: monotonic {monotonic}, slope {slope:.4f}/rad, "
                 f"deviation {deviation:.4f} (allowed {allowed:.4f})")
    theta, mean = scurve_pd(points, PD_LINEAR_TAU, 40.0)
    bad, monotonic, _, deviation = theory.is_linear(theta, mean, theory.sine_deviation(40.0, SCURVE_STEP) + 1e-9)
    result.check(not bad, f"PD tau 17.9 over +-40 deg is rejected: monotonic {monotonic}, deviation {deviation:.4f}")

    # DD on 256-QAM
    step = 0.25
    allowed = theory.sine_deviation(DD_LINEAR_RANGE, step) + 1e-9
    theta, mean = scurve_dd(points, "qam256", DD_LINEAR_RANGE, step)
    ok, monotonic, slope, deviation = theory.is_linear(theta, mean, allowed)
    result.check(ok, f"DD 256-QAM over +-3.5 deg: monotonic {monotonic}, slope {slope:.4f}/rad, "
                 f"deviation {deviation:.5f} (allowed {allowed:.5f})")
    theta, mean = scurve_dd(points, "qam256", 5.0, step)
    bad, monotonic, _, deviation = theory.is_linear(theta, mean, theory.sine_deviation(5.0, step) + 1e-9)
    result.check(not bad, f"DD 256-QAM over +-5 deg is rejected: monotonic {monotonic}, deviation {deviation:.4f}")


# ZERO MEAN AT ZERO PHASE
def check_zero_mean(result):
    rng = np.random.default_rng(7)
    for name in theory.MODULATIONS:
        points = theory.constellation(name)
        taus = theory.gate_taus(points)
        worst = max(abs(theory.pd_output(points, tau)[0].sum()) for tau in taus)
        dd_sum = abs(theory.dd_output(points, name).sum())
        result.check(worst == 0.0 and dd_sum == 0.0,
                     f"{name:8s} noiseless: PD sum {worst:.1e} over {len(taus)} gate sets, DD sum {dd_sum:.1e}")

        sigma = theory.noise_sigma(name, NOISE_SNR_DB)
        symbols = points[rng.integers(0, points.size, NOISE_SYMBOLS)]
        q = symbols + sigma * (rng.standard_normal(NOISE_SYMBOLS) + 1j * rng.standard_normal(NOISE_SYMBOLS))
        tau = taus[len(taus) // 2]
        pd_out, active = theory.pd_output(q, tau)
        pd_mean = pd_out[active].mean()
        pd_bound = SIGMAS * pd_out[active].std() / np.sqrt(active.sum())
        dd_out = theory.dd_output(q, name)
        dd_mean = dd_out.mean()
        dd_bound = SIGMAS * dd_out.std() / np.sqrt(dd_out.size)
        result.check(abs(pd_mean) <= pd_bound and abs(dd_mean) <= dd_bound,
                     f"{name:8s} {NOISE_SNR_DB:.0f} dB: PD mean {pd_mean:+.2e} (bound {pd_bound:.1e}), "
                     f"DD mean {dd_mean:+.2e} (bound {dd_bound:.1e})")


# MODEL AGAINST THE WORKED EXAMPLES OF THE SPECIFICATION
def check_model(result):
    gains = [model.pd_gain(code) for code in range(8)]
    result.check(gains == [32768, 10923, 6554, 4681, 2979, 2185, 1425, 1057], f"PD gains K {gains}")
    register = model.tau_register(17.9)
    gate = register * register >> 2
    result.check(register == 18330 and gate == 83997225, f"tau 17.9 is {register}, gate {gate}")
    powers = [(level_i**2 + level_q**2) * model.GRID**2 for level_i, level_q in ((15, 11), (13, 13), (15, 9))]
    active, _ = model.pd_model([15 * model.GRID, 13 * model.GRID, 15 * model.GRID],
                               [11 * model.GRID, 13 * model.GRID, 9 * model.GRID], [register] * 3, [5] * 3)
    result.check(powers == [90701824, 88604672, 80216064] and list(active) == [True, True, False],
                 f"points (15, 11), (13, 13), (15, 9) have powers {powers}, active {[bool(flag) for flag in active]}")
    entries = [model.dd_entry(1, 1), model.dd_entry(31, 31)]
    result.check(entries == [(2, 1, 32768), (1922, 11, 34916)], f"DD entries (n, x, m) {entries}")
    floored = [model.dd_entry(1, 3, model.DD_FLOOR[7]), model.dd_entry(7, 7, model.DD_FLOOR[7])]
    result.check(floored == [(85, 7, 49345), (98, 7, 42799)], f"1024-QAM DD entries (n, x, m) {floored}")
    mantissas = [model.dd_entry(i, q)[2] for i in range(1, 32, 2) for q in range(1, 32, 2)]
    result.check(min(mantissas) >= 2**15 and max(mantissas) < 2**16,
                 f"DD mantissas from {min(mantissas)} to {max(mantissas)}")


# STARVATION
def check_starvation(result):
    for name in theory.MODULATIONS:
        points = theory.constellation(name)
        tau = theory.outer_radius(name) + 0.01
        worst = 0
        for degrees in np.arange(-45.0, 45.5, 1.0):
            worst = max(worst, int(theory.pd_output(points * np.exp(1j * np.radians(degrees)), tau)[1].sum()))
        result.check(worst == 0, f"{name:8s} tau {tau:.2f} above the outer radius: {worst} active")


CHECKS = {
    "tau": check_tau_counts,
    "equations": check_equations,
    "linear": check_linear,
    "zero": check_zero_mean,
    "starve": check_starvation,
    "model": check_model,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("checks", nargs="*", default=list(CHECKS))
    args = parser.parse_args()
    result = Result()
    for name in args.checks:
        print(f"== {name}")
        CHECKS[name](result)
    print("PASS" if result.bad == 0 else f"FAIL: {result.bad} checks wrong")
    sys.exit(1 if result.bad else 0)


if __name__ == "__main__":
    main()
