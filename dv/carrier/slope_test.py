#!/usr/bin/env python3
import os
import sys

import numpy as np

import cpd_model
import cpd_test
import detector_model as model
import detector_test as bench
import detector_theory as theory

SNR_DB = 30.0
PHASE = 1.0  # degrees either side of zero
SYMBOLS = 32768
REFERENCE_SYMBOLS = 65536
SIGMAS = 5.0
NAMES = list(theory.MODULATIONS)
DEFAULT_TAU_ACQ = [1024, 3791, 5596, 8304, 12024, 17194, 25040, 34604]  # raw, by mod code

# Slopes at zero phase error in doc/datapath/carrier.rst, 1.0 per rad: PD, CPD, DD
SPEC_SLOPES = {
    "qpsk": (1.00, 24.0, 1.00),
    "qam16": (0.250, 14.4, 1.00),
    "qam32": (0.200, 9.68, 1.00),
    "qam64": (0.170, 8.48, 0.962),
    "qam128": (0.0983, 6.03, 0.975),
    "qam256": (0.133, 5.10, 0.941),
    "qam512": (0.0701, 1.33, 0.720),
    "qam1024": (0.127, 1.38, 0.290),
}


def draws(rng, name, count):
    """Symbols and noise shared by the two phases."""
    points = theory.constellation(name)
    symbols = points[rng.integers(0, points.size, count)]
    sigma = theory.noise_sigma(name, SNR_DB)
    noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return [bench.rotate(symbols, sign * PHASE) + noise for sign in (1, -1)]


def on_grid(q):
    return (np.rint(q.real * model.GRID).astype(np.int64),
            np.rint(q.imag * model.GRID).astype(np.int64))


def decisions(q_i, q_q, name):
    return theory.slice_points((q_i + 1j * q_q) / model.GRID, name)


def slope(plus, minus):
    """Mean and standard error of the paired difference, 1.0 per rad."""
    difference = (plus - minus) / model.ERR_ONE / (2 * np.radians(PHASE))
    return float(difference.mean()), float(difference.std() / np.sqrt(difference.size))


def reference(rng):
    """The same slopes from the bit-accurate models on an independent draw."""
    detector = cpd_model.Detector()
    found = {}
    for name in NAMES:
        mod = theory.mod_code(name)
        weights = cpd_model.DEFAULT_WEIGHTS[mod]
        outputs = []
        for q in draws(rng, name, REFERENCE_SYMBOLS):
            q_i, q_q = on_grid(q)
            _, pd = model.pd_model(q_i, q_q, np.full(q_i.size, DEFAULT_TAU_ACQ[mod]), np.full(q_i.size, mod))
            decision = decisions(q_i, q_q, name)
            dd = model.dd_model(q_i, q_q, decision.real.astype(np.int64), decision.imag.astype(np.int64),
                                mod)
            cpd = np.array([detector.run(int(a), int(b), mod, weights)[1] for a, b in zip(q_i, q_q)])
            outputs.append((pd, cpd, dd))
        found[name] = [slope(outputs[0][k], outputs[1][k]) for k in range(3)]
    return found


def main():
    result = bench.Result()
    rng = np.random.default_rng(int(os.environ.get("SEED", "1")) + 40)
    jobs = bench.Jobs()
    cpd_rows = []
    spans = {}
    for name in NAMES:
        mod = theory.mod_code(name)
        spans[name] = []
        for q in draws(rng, name, SYMBOLS):
            q_i, q_q = on_grid(q)
            decision = decisions(q_i, q_q, name)
            start = sum(part.shape[0] for part in jobs.parts)
            jobs.add_raw(q_i, q_q, np.full(q_i.size, DEFAULT_TAU_ACQ[mod]), np.full(q_i.size, mod),
                         decision.real, decision.imag)
            spans[name].append(slice(start, start + q_i.size))
            cpd_rows.append((q_i, q_q, np.full(q_i.size, mod),
                             np.full(q_i.size, cpd_test.default_register(mod))))

    table, pd_active, pd_err, dd_err = bench.simulate(jobs, "slopes")
    bench.check_exact(result, table, pd_active, pd_err, dd_err, "slope jobs")
    columns = [np.concatenate([row[k] for row in cpd_rows]) for k in range(4)]
    cpd_table, cpd_active, cpd_err = cpd_test.simulate(*columns, "slopes")
    cpd_test.check_exact(result, cpd_table, cpd_active, cpd_err, "CPD slope jobs")

    expected = reference(np.random.default_rng(int(os.environ.get("SEED", "1")) + 41))
    print(f"slopes at zero phase error, {SNR_DB:.0f} dB Es/N0, +-{PHASE:.0f} degree, default tau "
          f"and weights, 1.0 per rad (RTL, reference, specification)")
    print(f"{'':9s} {'PD':>22s} {'CPD':>22s} {'DD':>22s} {'CPD/PD':>7s} {'DD/PD':>7s}")
    for name in NAMES:
        measured = []
        for k, outputs in enumerate((pd_err, cpd_err, dd_err)):
            plus, minus = (outputs[span] for span in spans[name])
            measured.append(slope(plus, minus))
        text = []
        for k, label in enumerate(("PD", "CPD", "DD")):
            value, error = measured[k]
            ref_value, ref_error = expected[name][k]
            spec = SPEC_SLOPES[name][k]
            allowed = SIGMAS * np.hypot(error, ref_error)
            rounding = 0.005 * abs(spec)
            result.check(abs(value - ref_value) <= allowed and abs(value - spec) <= allowed + rounding,
                         f"{name} {label} slope {value:.4f} within {allowed:.4f} of the reference "
                         f"{ref_value:.4f} and of the specified {spec}")
            text.append(f"{value:7.4f} {ref_value:7.4f} {spec:6}")
        ratios = [20 * np.log10(measured[k][0] / measured[0][0]) for k in (1, 2)]
        print(f"{name:9s} " + " ".join(f"{t:>22s}" for t in text)
              + f" {ratios[0]:6.1f}  {ratios[1]:6.1f} dB")
    print("PASS" if result.bad == 0 else f"FAIL: {result.bad} checks wrong")
    sys.exit(1 if result.bad else 0)


if __name__ == "__main__":
    main()
