#!/usr/bin/env python3
import argparse
import fcntl
import os
import subprocess
import sys
import time

import numpy as np

import detector_model as model
import detector_theory as theory

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, "build", "tests", "detectors")
FILELIST = "dv/carrier/carrier_tb.f"
TOP = "tb_carrier_detectors"

sys.path.insert(0, os.path.join(ROOT, "dv", "coverage"))
import cover_switch as coverage  # noqa: E402

SOURCES = ["rtl/common", "rtl/carrier", "dv/carrier"]

TAU_TABLE = [(20.5, 4), (19.2, 12), (17.9, 24), (16.8, 40), (15.4, 68)]
SNR_DB = 30.0
SIGMAS = 5.0  # statistical checks allow this many standard errors
REFERENCE_FACTOR = 25  # noise reference draws this many more symbols than the RTL sees
QAM256 = model.OUTER_LEVEL.index(15)


class Result:
    def __init__(self):
        self.bad = 0

    def check(self, ok, text):
        print(("ok    " if ok else "WRONG ") + text, flush=True)
        if not ok:
            self.bad += 1


# BUILD AND RUN
def build():
    os.makedirs(BUILD, exist_ok=True)
    obj = coverage.build_folder(os.path.join(BUILD, "obj"))
    os.makedirs(obj, exist_ok=True)
    binary = os.path.join(obj, "V" + TOP)
    with open(os.path.join(BUILD, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        newest = 0.0
        for folder in SOURCES:
            for base, _, files in os.walk(os.path.join(ROOT, folder)):
                for name in files:
                    if name.endswith((".sv", ".svh", ".f")):
                        newest = max(newest, os.path.getmtime(os.path.join(base, name)))
        if os.path.exists(binary) and os.path.getmtime(binary) > newest:
            return binary
        command = ["verilator", "--binary", "--timing", "--assert", "-j", "2",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-DECLFILENAME",
                   "--x-assign", "unique", "--x-initial", "unique", "-O2", "-CFLAGS", "-O1",
                   "-Mdir", obj, "--top-module", TOP, "-f", FILELIST]
        command += coverage.build_options()
        log = os.path.join(BUILD, "build.log")
        with open(log, "w") as out:
            code = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT).returncode
        if code != 0:
            with open(log) as handle:
                print("\n".join(handle.read().splitlines()[-30:]))
            print(f"FAIL: {TOP} did not build")
            sys.exit(1)
    return binary


class Jobs:
    """Detector jobs, one per stimulus line."""

    def __init__(self):
        self.parts = []

    def add(self, q, tau=0, mod=QAM256, decision=None):
        q_i = np.rint(np.real(q) * model.GRID).astype(np.int64)
        q_q = np.rint(np.imag(q) * model.GRID).astype(np.int64)
        if decision is None:
            decision = np.ones(q_i.size) * (1 + 1j)
        count = q_i.size
        self.parts.append(np.stack([
            q_i, q_q, np.broadcast_to(np.asarray(tau, dtype=np.int64), (count,)),
            np.broadcast_to(np.asarray(mod, dtype=np.int64), (count,)),
            np.real(decision).astype(np.int64), np.imag(decision).astype(np.int64)], axis=1))
        return slice(sum(part.shape[0] for part in self.parts[:-1]),
                     sum(part.shape[0] for part in self.parts))

    def add_raw(self, q_i, q_q, tau, mod, dec_i, dec_q):
        columns = [np.asarray(column, dtype=np.int64) for column in (q_i, q_q, tau, mod, dec_i, dec_q)]
        self.parts.append(np.stack(columns, axis=1))

    def table(self):
        return np.concatenate(self.parts)


def simulate(jobs, tag):
    binary = build()
    folder = os.path.join(BUILD, tag)
    os.makedirs(folder, exist_ok=True)
    table = jobs.table()
    stim = os.path.join(folder, "stim.txt")
    pd_out = os.path.join(folder, "pd.txt")
    dd_out = os.path.join(folder, "dd.txt")
    np.savetxt(stim, table, fmt="%d")
    start = time.time()
    seed = int(os.environ.get("SEED", "1"))
    run = subprocess.run([binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                          *coverage.run_options(TOP),
                          f"+STIM={stim}", f"+PD_OUT={pd_out}", f"+DD_OUT={dd_out}",
                          f"+JOBS={table.shape[0]}"], cwd=folder, capture_output=True, text=True,
                         timeout=240)
    print(run.stdout.strip())
    if run.returncode != 0 or "FAIL" in run.stdout:
        print(run.stderr.strip()[-2000:])
        print("FAIL: simulation did not complete")
        sys.exit(1)
    pd = np.loadtxt(pd_out, dtype=np.int64, ndmin=2)
    dd = np.loadtxt(dd_out, dtype=np.int64, ndmin=1)
    print(f"simulated {table.shape[0]} jobs in {time.time() - start:.1f} s")
    return table, pd[:, 0].astype(bool), pd[:, 1], dd


def check_exact(result, table, pd_active, pd_err, dd_err, label):
    """Every output against the arithmetic of the specification."""
    active, err = model.pd_model(table[:, 0], table[:, 1], table[:, 2], table[:, 3])
    wrong_active = np.flatnonzero(active != pd_active)
    wrong_pd = np.flatnonzero(err != pd_err)
    result.check(wrong_active.size == 0 and wrong_pd.size == 0,
                 f"{label}: PD o_active and o_err equal the specified arithmetic "
                 f"({wrong_active.size} and {wrong_pd.size} of {table.shape[0]} differ)")
    for index in np.union1d(wrong_active, wrong_pd)[:5]:
        print(f"      job {index}: q ({table[index, 0]}, {table[index, 1]}) tau {table[index, 2]} "
              f"mod {table[index, 3]}: expected {int(active[index])}/{err[index]}, "
              f"seen {int(pd_active[index])}/{pd_err[index]}")
    nonzero = (table[:, 4] != 0) & (table[:, 5] != 0)
    expected = model.dd_model(table[nonzero, 0], table[nonzero, 1], table[nonzero, 4], table[nonzero, 5],
                              table[nonzero, 3])
    wrong_dd = np.flatnonzero(expected != dd_err[nonzero])
    result.check(wrong_dd.size == 0, f"{label}: DD o_err equals the specified arithmetic "
                 f"({wrong_dd.size} of {int(nonzero.sum())} differ)")
    rows = np.flatnonzero(nonzero)
    for index in wrong_dd[:5]:
        row = table[rows[index]]
        print(f"      job {rows[index]}: q ({row[0]}, {row[1]}) a ({row[4]}, {row[5]}): "
              f"expected {expected[index]}, seen {dd_err[rows[index]]}")


# QUANTIZATION BOUNDS, IN Q3.13 LSBS
def pd_bound(points, mod):
    """Largest distance between the PD output for the rounded point and the
    ideal Im(q/p) of the exact point: input rounding moves d by at most one
    LSB, K is rounded, and the output is rounded."""
    level = model.OUTER_LEVEL[mod]
    gain = model.pd_gain(mod)
    ideal = np.abs(points.real) + np.abs(points.imag)  # bounds |d| in levels
    return gain / 4096 + 0.5 + ideal * model.GRID * abs(gain / 4096 - 8 / level)


def dd_bound(decision):
    """Same for the DD output: the rounded input moves t by at most
    (|a_I| + |a_Q|) / 2, the mantissa is rounded, and so is the output."""
    magnitude = np.abs(decision.real) + np.abs(decision.imag)
    norm = np.abs(decision) ** 2
    return 8 * magnitude / norm + 0.5 + 4 * model.ERR_ONE * 2**-16


def linear_allowance(theta, deviation_ideal, bound, largest):
    """Deviation allowed from the least-squares line through zero. The ideal
    characteristic has deviation_ideal. An error of at most bound on each
    mean moves the points by bound and the fitted line at the ends by
    factor x bound."""
    factor = np.max(np.abs(theta)) * np.sum(np.abs(theta)) / np.sum(theta**2)
    return deviation_ideal + (deviation_ideal + 1 + factor) * bound / largest


def rotate(points, degrees):
    return points * np.exp(1j * np.radians(degrees))


# TEST 1, TAU POINT COUNTS
def test_tau(result):
    points = theory.constellation("qam256")
    jobs = Jobs()
    spans = []
    for tau, _ in TAU_TABLE:
        spans.append(jobs.add(points, model.tau_register(tau)))

    # every gate set of every modulation
    sets = []
    for name in theory.MODULATIONS:
        constellation = theory.constellation(name)
        for tau in theory.gate_taus(constellation):
            sets.append((name, tau, jobs.add(constellation, model.tau_register(tau), theory.mod_code(name))))

    table, active, pd_err, dd_err = simulate(jobs, "tau")
    print(f"{'tau':>6} {'register':>8} {'theory':>6} {'RTL':>4} {'expected':>8}")
    for (tau, expected), span in zip(TAU_TABLE, spans):
        theory_count = theory.tau_count(points, tau)
        rtl_count = int(active[span].sum())
        print(f"{tau:6.1f} {model.tau_register(tau):8d} {theory_count:6d} {rtl_count:4d} {expected:8d}")
        per_point = np.abs(points) ** 2 > tau**2
        result.check(theory_count == expected and rtl_count == expected
                     and np.array_equal(per_point, active[span]),
                     f"tau {tau}: {rtl_count} points active, exactly the points with |a| > tau")
    wrong = [(name, round(tau, 3)) for name, tau, span in sets
             if not np.array_equal(active[span], np.abs(theory.constellation(name)) ** 2 > tau**2)]
    result.check(not wrong, f"all {len(sets)} gate sets of the eight modulations select the points "
                 f"outside tau (wrong: {wrong[:4]})")
    check_exact(result, table, active, pd_err, dd_err, "tau jobs")


# TEST 2, S-CURVE MEAN AND VARIANCE
def test_scurve(result):
    points = theory.constellation("qam256")
    level = 15
    jobs = Jobs()
    phases = np.arange(-45.0, 45.5, 1.0)
    noiseless = []
    for tau, _ in TAU_TABLE:
        for degrees in phases:
            noiseless.append((tau, degrees, jobs.add(rotate(points, degrees), model.tau_register(tau))))

    rng = np.random.default_rng(2)
    sigma = theory.noise_sigma("qam256", SNR_DB)
    noisy_phases = np.arange(-45.0, 45.5, 5.0)
    noisy = []
    symbols_per_phase = 16384
    for tau in (17.9, 15.4):
        for degrees in noisy_phases:
            symbols = points[rng.integers(0, points.size, symbols_per_phase)]
            noise = sigma * (rng.standard_normal(symbols.size) + 1j * rng.standard_normal(symbols.size))
            noisy.append((tau, degrees, jobs.add(rotate(symbols, degrees) + noise, model.tau_register(tau))))

    table, active, pd_err, dd_err = simulate(jobs, "scurve")
    check_exact(result, table, active, pd_err, dd_err, "S-curve jobs")

    # noiseless, against equations (8) and (9) with A_k = L = 15
    print("noiseless 256-QAM, outputs in units of 1.0 (8192 LSB)")
    print(f"{'tau':>5} {'deg':>5} {'N':>4} {'eq8':>9} {'RTL mean':>9} {'tol':>8} "
          f"{'eq9':>9} {'RTL var':>9} {'tol':>8}")
    worst_mean = worst_var = 0.0
    failures = 0
    for tau, degrees, span in noiseless:
        on = active[span]
        values = pd_err[span][on] / model.ERR_ONE
        sign_i = np.where(table[span, 0] >= 0, 1.0, -1.0)
        sign_q = np.where(table[span, 1] >= 0, 1.0, -1.0)
        theta = np.radians(degrees)
        mean = theory.eq8_mean(points, tau, theta, level, sign_i, sign_q)
        variance = theory.eq9_variance(points, tau, theta, level, sign_i, sign_q)
        bound = pd_bound(rotate(points, degrees)[on], QAM256) / model.ERR_ONE
        mean_tol = bound.mean()
        rms = np.sqrt(np.mean(bound**2))
        var_tol = 2 * np.sqrt(max(variance, 0.0)) * rms + rms**2
        ok = abs(values.mean() - mean) <= mean_tol and abs(values.var() - variance) <= var_tol
        ok = ok and on.sum() == theory.tau_count(points, tau)
        failures += not ok
        worst_mean = max(worst_mean, abs(values.mean() - mean) / mean_tol)
        worst_var = max(worst_var, abs(values.var() - variance) / var_tol)
        if degrees % 5 == 0 or not ok:
            print(f"{tau:5.1f} {degrees:5.0f} {on.sum():4d} {mean:+9.5f} {values.mean():+9.5f} {mean_tol:8.1e} "
                  f"{variance:9.5f} {values.var():9.5f} {var_tol:8.1e}{'' if ok else '  <-'}")
    result.check(failures == 0, f"noiseless S-curve at 5 tau x {phases.size} phases within the quantization "
                 f"bound of equations (8) and (9): worst mean {worst_mean:.2f} and worst variance "
                 f"{worst_var:.2f} of the allowance, {failures} outside")

    # 30 dB, against the same detector averaged over the noise
    print(f"256-QAM at {SNR_DB:.0f} dB Es/N0, {symbols_per_phase} symbols per phase, "
          f"reference from {REFERENCE_FACTOR}x as many float draws")
    print(f"{'tau':>5} {'deg':>5} {'active':>6} {'eq8':>9} {'ref mean':>9} {'RTL mean':>9} {'tol':>8} "
          f"{'ref var':>9} {'RTL var':>9} {'tol':>8}")
    failures = 0
    for tau, degrees, span in noisy:
        on = active[span]
        values = pd_err[span][on] / model.ERR_ONE
        draws = symbols_per_phase * REFERENCE_FACTOR
        symbols = points[rng.integers(0, points.size, draws)]
        q = rotate(symbols, degrees) + sigma * (rng.standard_normal(draws) + 1j * rng.standard_normal(draws))
        reference, gate = theory.pd_output(q, tau)
        reference = reference[gate] / level
        ref_mean = reference.mean()
        ref_var = reference.var()
        fourth = np.mean((reference - ref_mean) ** 4)
        bound = pd_bound(q[gate], QAM256).max() / model.ERR_ONE
        mean_tol = SIGMAS * np.sqrt(ref_var / on.sum() + ref_var / reference.size) + bound
        spread = fourth - ref_var**2
        var_tol = (SIGMAS * np.sqrt(spread / on.sum() + spread / reference.size)
                   + 2 * np.sqrt(ref_var) * bound + bound**2)
        ok = abs(values.mean() - ref_mean) <= mean_tol and abs(values.var() - ref_var) <= var_tol
        failures += not ok
        eq8 = theory.eq8_mean(points, tau, np.radians(degrees), level)
        print(f"{tau:5.1f} {degrees:5.0f} {on.sum():6d} {eq8:+9.5f} {ref_mean:+9.5f} {values.mean():+9.5f} "
              f"{mean_tol:8.1e} {ref_var:9.5f} {values.var():9.5f} {var_tol:8.1e}{'' if ok else '  <-'}")
    result.check(failures == 0, f"S-curve at {SNR_DB:.0f} dB within {SIGMAS:.0f} standard errors plus the "
                 f"quantization bound of the noise-averaged detector, {failures} of {len(noisy)} outside")


# TESTS 3 AND 4, LINEAR RANGES
def linear_check(result, label, theta, mean, bound, limit, step, expect_linear):
    allowed = linear_allowance(theta, theory.sine_deviation(limit, step), bound, np.max(np.abs(mean)))
    linear, monotonic, slope, deviation = theory.is_linear(theta, mean, allowed)
    verdict = "linear" if linear else "not linear"
    result.check(linear == expect_linear, f"{label} over +-{limit} deg is {verdict}: monotonic {monotonic}, "
                 f"slope {slope:.4f} per rad, deviation {deviation:.4f} of the largest mean "
                 f"(allowed {allowed:.4f})")


def test_pd_linear(result):
    points = theory.constellation("qam256")
    tau = 17.9
    step = 0.5
    jobs = Jobs()
    spans = {}
    for limit in (36.0, 40.0):
        phases = np.arange(-limit, limit + step / 2, step)
        spans[limit] = [(degrees, jobs.add(rotate(points, degrees), model.tau_register(tau))) for degrees in phases]
    table, active, pd_err, dd_err = simulate(jobs, "pd_linear")
    check_exact(result, table, active, pd_err, dd_err, "PD linear jobs")
    for limit, expect in ((36.0, True), (40.0, False)):
        theta = np.radians([degrees for degrees, _ in spans[limit]])
        mean = np.array([pd_err[span][active[span]].mean() for _, span in spans[limit]])
        bound = max(pd_bound(rotate(points, degrees), QAM256)[active[span]].mean() for degrees, span in spans[limit])
        if limit == 36.0:
            print(f"{'deg':>6} {'RTL mean':>9} {'eq8':>9}  (LSB)")
            for degrees, value in zip(np.degrees(theta)[::8], mean[::8]):
                print(f"{degrees:6.1f} {value:9.1f} "
                      f"{theory.eq8_mean(points, tau, np.radians(degrees), 15) * model.ERR_ONE:9.1f}")
        linear_check(result, "PD 256-QAM tau 17.9", theta, mean, bound, limit, step, expect)


def test_dd_linear(result):
    points = theory.constellation("qam256")
    step = 0.25
    jobs = Jobs()
    spans = {}
    for limit in (3.5, 5.0):
        phases = np.arange(-limit, limit + step / 2, step)
        spans[limit] = []
        for degrees in phases:
            q = rotate(points, degrees)
            spans[limit].append((degrees, jobs.add(q, decision=theory.slice_points(q, "qam256"))))
    table, active, pd_err, dd_err = simulate(jobs, "dd_linear")
    check_exact(result, table, active, pd_err, dd_err, "DD linear jobs")
    for limit, expect in ((3.5, True), (5.0, False)):
        theta = np.radians([degrees for degrees, _ in spans[limit]])
        mean = np.array([dd_err[span].mean() for _, span in spans[limit]])
        bound = max(dd_bound(theory.slice_points(rotate(points, degrees), "qam256")).mean() for degrees, _ in spans[limit])
        if limit == 3.5:
            ideal = np.array([theory.dd_output(rotate(points, d), "qam256").mean() for d in np.degrees(theta)])
            gap = np.max(np.abs(mean - ideal * model.ERR_ONE))
            result.check(gap <= bound, f"DD mean within {bound:.2f} LSB of the equation (3) mean over +-3.5 deg "
                         f"(largest gap {gap:.2f} LSB)")
            print(f"{'deg':>6} {'RTL mean':>9} {'eq3':>9}  (LSB)")
            for degrees, value, expected in zip(np.degrees(theta)[::4], mean[::4], ideal[::4]):
                print(f"{degrees:6.2f} {value:9.1f} {expected * model.ERR_ONE:9.1f}")
        linear_check(result, "DD 256-QAM", theta, mean, bound, limit, step, expect)


# TEST 5, ZERO MEAN AT ZERO PHASE
def zero_jobs():
    rng = np.random.default_rng(5)
    jobs = Jobs()
    clean = []
    noisy = []
    for name in theory.MODULATIONS:
        code = theory.mod_code(name)
        points = theory.constellation(name)
        for tau in theory.gate_taus(points):
            clean.append((name, tau, jobs.add(points, model.tau_register(tau), code, points)))
        symbols = points[rng.integers(0, points.size, 8192)]
        sigma = theory.noise_sigma(name, SNR_DB)
        q = symbols + sigma * (rng.standard_normal(symbols.size) + 1j * rng.standard_normal(symbols.size))
        taus = theory.gate_taus(points)
        tau = taus[len(taus) // 2]
        noisy.append((name, tau, jobs.add(q, model.tau_register(tau), code, theory.slice_points(q, name))))
    return jobs, clean, noisy


def test_zero(result, strict=False):
    jobs, clean, noisy = zero_jobs()
    table, active, pd_err, dd_err = simulate(jobs, "zero_strict" if strict else "zero")
    if not strict:
        check_exact(result, table, active, pd_err, dd_err, "zero-phase jobs")
    print(f"{'modulation':10s} {'gate sets':>9} {'PD sums (LSB)':>24} {'DD sum':>7}")
    for name in theory.MODULATIONS:
        spans = [(tau, span) for entry, tau, span in clean if entry == name]
        sums = [int(pd_err[span].sum()) for _, span in spans]
        means = [abs(pd_err[span][active[span]].mean()) if active[span].any() else 0.0 for _, span in spans]
        dd_sum = int(dd_err[spans[0][1]].sum())
        print(f"{name:10s} {len(spans):9d} {min(sums):+11d} to {max(sums):+8d} {dd_sum:+7d}")
        if strict:
            result.check(max(map(abs, sums)) == 0 and dd_sum == 0,
                         f"{name}: PD and DD outputs sum to exactly zero over the noiseless constellation")
        else:
            # round half up in the PD gives ties a bias of +0.5 LSB, so the
            # exact sum is the one of the specified arithmetic
            expected = [int(model.pd_model(table[span, 0], table[span, 1], table[span, 2], table[span, 3])[1].sum())
                        for _, span in spans]
            result.check(sums == expected and max(means) <= 0.5 and dd_sum == 0,
                         f"{name}: noiseless PD mean within 0.5 LSB of zero (largest {max(means):.3f}) "
                         f"at every gate set, DD sum exactly zero")
    if strict:
        return
    print(f"noisy, {SNR_DB:.0f} dB Es/N0, 8192 symbols, means in LSB")
    for name, tau, span in noisy:
        on = active[span]
        pd_values = pd_err[span][on].astype(float)
        dd_values = dd_err[span].astype(float)
        pd_tol = SIGMAS * pd_values.std() / np.sqrt(max(on.sum(), 1)) + 0.5
        dd_tol = SIGMAS * dd_values.std() / np.sqrt(dd_values.size) + 0.5
        result.check(abs(pd_values.mean()) <= pd_tol and abs(dd_values.mean()) <= dd_tol,
                     f"{name:8s} tau {tau:6.3f}: PD mean {pd_values.mean():+8.2f} over {on.sum()} active "
                     f"(tol {pd_tol:.2f}), DD mean {dd_values.mean():+8.2f} (tol {dd_tol:.2f})")


# TEST 6, STARVATION
def test_starve(result):
    jobs = Jobs()
    starved = []
    controls = []
    for name in theory.MODULATIONS:
        code = theory.mod_code(name)
        points = theory.constellation(name)
        # two register steps above the outer radius cover the rounding of the rotated points
        above = int(np.ceil(theory.outer_radius(name) * 1024)) + 2
        below = int(np.floor(theory.outer_radius(name) * 1024)) - 2
        for degrees in np.arange(-45.0, 45.5, 5.0):
            q = rotate(points, degrees)
            starved.append((name, above, jobs.add(q, above, code)))
            controls.append((name, degrees, jobs.add(q, below, code)))
        starved.append((name, 65535, jobs.add(points, 65535, code)))
    table, active, pd_err, dd_err = simulate(jobs, "starve")
    for name in theory.MODULATIONS:
        spans = [span for entry, _, span in starved if entry == name]
        count = sum(int(active[span].sum()) for span in spans)
        nonzero = sum(int(np.count_nonzero(pd_err[span])) for span in spans)
        jobs_seen = sum(span.stop - span.start for span in spans)
        above = [tau for entry, tau, _ in starved if entry == name][0]
        result.check(count == 0 and nonzero == 0,
                     f"{name:8s} tau {above / 1024:7.4f} and 63.999: {count} active and {nonzero} nonzero "
                     f"outputs in {jobs_seen} jobs")
        corners = sum(int(active[span].sum()) for entry, _, span in controls if entry == name)
        points = theory.constellation(name)
        expected = int(np.sum(np.isclose(np.abs(points), theory.outer_radius(name)))) * 19
        result.check(corners == expected, f"{name:8s} control just below the outer radius: {corners} active, "
                     f"expected {expected}")
    check_exact(result, table, active, pd_err, dd_err, "starvation jobs")


# BIT-ACCURATE SWEEP
def test_exact(result):
    rng = np.random.default_rng(9)
    jobs = Jobs()
    count = 40000
    q_i = rng.integers(-32768, 32768, count)
    q_q = rng.integers(-32768, 32768, count)
    small = rng.random(count) < 0.5
    q_i[small] >>= 3
    q_q[small] >>= 3
    tau = rng.integers(0, 65536, count)
    tau[rng.random(count) < 0.5] >>= 4
    mod = rng.integers(0, 8, count)
    dec_i = (2 * rng.integers(0, 16, count) + 1) * rng.choice([-1, 1], count)
    dec_q = (2 * rng.integers(0, 16, count) + 1) * rng.choice([-1, 1], count)
    even = rng.random(count) < 0.1
    dec_i[even] = (2 * rng.integers(1, 16, int(even.sum()))) * rng.choice([-1, 1], int(even.sum()))
    edges = np.array([-32768, -32767, -1, 0, 1, 32767])
    q_i[:36] = np.repeat(edges, 6)
    q_q[:36] = np.tile(edges, 6)
    jobs.add_raw(q_i, q_q, tau, mod, dec_i, dec_q)

    # power exactly at the gate and one LSB either side
    tau = rng.integers(2, 65536, 4000)
    half = tau // 2
    offset = np.tile([-1, 0, 1, 2], 1000)
    q_i = half + offset
    swap = rng.random(tau.size) < 0.5
    negate = rng.choice([-1, 1], tau.size)
    q_q = np.zeros(tau.size, dtype=np.int64)
    q_i, q_q = np.where(swap, q_q, q_i * negate), np.where(swap, q_i * negate, q_q)
    keep = (np.abs(q_i) < 32768) & (np.abs(q_q) < 32768)
    ones = np.ones(tau.size, dtype=np.int64)
    jobs.add_raw(q_i[keep], q_q[keep], tau[keep], rng.integers(0, 8, tau.size)[keep], ones[keep], ones[keep])
    table, active, pd_err, dd_err = simulate(jobs, "exact")
    check_exact(result, table, active, pd_err, dd_err, "random jobs")
    saturated = int(np.sum(np.abs(pd_err) == 32767) + np.sum(pd_err == -32768))
    print(f"{saturated} PD outputs at a saturation limit")


TESTS = {
    "tau": test_tau,
    "scurve": test_scurve,
    "pd_linear": test_pd_linear,
    "dd_linear": test_dd_linear,
    "zero": test_zero,
    "zero_strict": lambda result: test_zero(result, strict=True),
    "starve": test_starve,
    "exact": test_exact,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=sorted(TESTS))
    args = parser.parse_args()
    missing = [path for path in ("rtl/carrier/sdm_pd_detector.sv", "rtl/carrier/sdm_dd_detector.sv")
               if not os.path.exists(os.path.join(ROOT, path))]
    if missing:
        print(f"FAIL: detector RTL missing ({', '.join(missing)})")
        sys.exit(1)
    result = Result()
    TESTS[args.test](result)
    print("PASS" if result.bad == 0 else f"FAIL: {result.bad} checks wrong")
    sys.exit(1 if result.bad else 0)


if __name__ == "__main__":
    main()
