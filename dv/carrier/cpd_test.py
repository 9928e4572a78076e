#!/usr/bin/env python3
import argparse
import os
import sys
import time

import numpy as np

import cpd_model
import detector_model
import detector_test as bench

CPD_BUILD = os.path.join(bench.ROOT, "build", "tests", "cpd")
SCURVE_MODS = [1, 3, 5]  # 16, 64 and 256-QAM
NAMES = ["QPSK", "16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM", "512-QAM", "1024-QAM"]
MAX_TOLERANCE = 0.15  # noiseless S-curve against the paper, any phase
MEAN_TOLERANCE = 0.05  # the same, averaged over the period
SNR_DB = 30.0


def default_register(mod):
    return sum(weight << (4 * k) for k, weight in enumerate(cpd_model.DEFAULT_WEIGHTS[mod]))


def simulate(q_i, q_q, mod, weights, tag):
    bench.BUILD = CPD_BUILD
    bench.FILELIST = "dv/carrier/cpd_tb.f"
    bench.TOP = "tb_carrier_cpd"
    binary = bench.build()
    folder = os.path.join(CPD_BUILD, tag)
    os.makedirs(folder, exist_ok=True)
    count = len(q_i)
    table = np.stack([np.asarray(q_i, dtype=np.int64), np.asarray(q_q, dtype=np.int64),
                      np.broadcast_to(np.asarray(mod, dtype=np.int64), (count,)),
                      np.broadcast_to(np.asarray(weights, dtype=np.int64), (count,))], axis=1)
    stim = os.path.join(folder, "stim.txt")
    out = os.path.join(folder, "cpd.txt")
    np.savetxt(stim, table, fmt="%d")
    start = time.time()
    seed = int(os.environ.get("SEED", "1"))
    run = bench.subprocess.run([binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                                *bench.coverage.run_options(bench.TOP),
                                f"+STIM={stim}", f"+OUT={out}", f"+JOBS={count}"],
                               cwd=folder, capture_output=True, text=True, timeout=240)
    print(run.stdout.strip())
    if run.returncode != 0 or "FAIL" in run.stdout:
        print(run.stderr.strip()[-2000:])
        print("FAIL: simulation did not complete")
        sys.exit(1)
    result = np.loadtxt(out, dtype=np.int64, ndmin=2)
    print(f"simulated {count} jobs in {time.time() - start:.1f} s")
    return table, result[:, 0].astype(bool), result[:, 1]


def check_exact(result, table, active, err, label):
    detector = cpd_model.Detector()
    want = np.array([detector.run(int(row[0]), int(row[1]), int(row[2]),
                                  [(int(row[3]) >> (4 * k)) & 15 for k in range(8)])
                     for row in table], dtype=np.int64).reshape(-1, 2)
    wrong = np.flatnonzero((want[:, 0] != active) | (want[:, 1] != err))
    result.check(wrong.size == 0, f"{label}: o_active and o_err equal the reference "
                 f"({wrong.size} of {table.shape[0]} differ)")
    for index in wrong[:5]:
        row = table[index]
        print(f"      job {index}: q ({row[0]}, {row[1]}) mod {row[2]} weights {row[3]:08x}: "
              f"expected {want[index, 0]}/{want[index, 1]}, seen {int(active[index])}/{err[index]}")


def sweep(mods, degrees, noise=None, rng=None, repeat=1):
    """Every point of each constellation at each phase, on the grid."""
    q_i, q_q, mod_column, phase_column = [], [], [], []
    for mod in mods:
        points = np.tile(cpd_model.constellation(mod), repeat)
        for phase in degrees:
            rotated = points * np.exp(1j * np.radians(phase)) * cpd_model.GRID
            if noise is not None:
                power = np.mean(np.abs(points * cpd_model.GRID) ** 2)
                sigma = np.sqrt(power / 10 ** (noise / 10) / 2)
                rotated = rotated + sigma * (rng.standard_normal(points.size)
                                             + 1j * rng.standard_normal(points.size))
            q_i.append(np.clip(np.floor(rotated.real + 0.5), -32768, 32767))
            q_q.append(np.clip(np.floor(rotated.imag + 0.5), -32768, 32767))
            mod_column.append(np.full(points.size, mod))
            phase_column.append(np.full(points.size, phase))
    return (np.concatenate(q_i).astype(np.int64), np.concatenate(q_q).astype(np.int64),
            np.concatenate(mod_column), np.concatenate(phase_column))


def run_sweep(mods, degrees, tag, **options):
    q_i, q_q, mods_used, phases = sweep(mods, degrees, **options)
    weights = np.array([default_register(mod) for mod in range(8)])[mods_used]
    table, active, err = simulate(q_i, q_q, mods_used, weights, tag)
    return table, active, err, mods_used, phases


def means(err, mods_used, phases, mod, degrees):
    pick = mods_used == mod
    return np.array([np.mean(err[pick & (phases == phase)]) for phase in degrees]) / 8192


def positive_zeros(curve):
    """Rising zero crossings of one period, taken as circular, exact zeros skipped."""
    signs = np.sign(curve)
    signs = signs[signs != 0]
    return int(np.sum((signs < 0) & (np.roll(signs, -1) > 0)))


# TESTS
def test_exact(result):
    rng = np.random.default_rng(11)
    count = 40000
    q_i = rng.integers(-32768, 32768, count)
    q_q = rng.integers(-32768, 32768, count)
    small = rng.random(count) < 0.6
    q_i[small] >>= 2
    q_q[small] >>= 2
    mod = rng.integers(0, 8, count)
    weights = rng.integers(0, 1 << 32, count)
    weights[rng.random(count) < 0.25] = 0
    sparse = rng.random(count) < 0.2
    weights[sparse] &= 0x0F0F0F0F
    edges = np.array([-32768, -32767, -257, -256, -255, -1, 0, 1, 255, 256, 32767])
    q_i[:121] = np.repeat(edges, 11)
    q_q[:121] = np.tile(edges, 11)
    # both cells saturated or equal
    q_q[121:1121] = q_i[121:1121] + rng.integers(-300, 300, 1000)
    q_q = np.clip(q_q, -32768, 32767)
    table, active, err = simulate(q_i, q_q, mod, weights, "exact")
    check_exact(result, table, active, err, "random jobs")
    print(f"{int(active.sum())} of {count} jobs active")


def test_scurve(result):
    degrees = np.arange(-45, 45)
    table, active, err, mods_used, phases = run_sweep(SCURVE_MODS, degrees, "scurve")
    check_exact(result, table, active, err, "noiseless sweep")
    for mod in SCURVE_MODS:
        measured = means(err, mods_used, phases, mod, degrees)
        paper = cpd_model.characteristic(mod, degrees, cpd_model.DEFAULT_WEIGHTS[mod])
        worst = np.max(np.abs(measured - paper))
        average = np.mean(np.abs(measured - paper))
        at = degrees[np.argmax(np.abs(measured - paper))]
        result.check(worst <= MAX_TOLERANCE and average <= MEAN_TOLERANCE,
                     f"{NAMES[mod]:8s} S-curve against Hoffmann (40), (41): largest difference "
                     f"{worst:.3f} at {at:+d} deg (allowed {MAX_TOLERANCE}), mean {average:.3f} "
                     f"(allowed {MEAN_TOLERANCE})")
        peak = degrees[np.argmax(measured)]
        print(f"      peak {measured.max():.3f} at {peak:+d} deg, paper {paper.max():.3f}")


def test_zero(result):
    rng = np.random.default_rng(12)
    mods = list(range(8))
    table, active, err, mods_used, phases = run_sweep(mods, [0.0], "zero")
    check_exact(result, table, active, err, "noiseless zero phase")
    for mod in mods:
        total = int(err[mods_used == mod].sum())
        result.check(total == 0, f"{NAMES[mod]:8s} noiseless sum at zero phase error is {total}")
    repeat = {mod: max(1, 16384 // len(cpd_model.constellation(mod))) for mod in mods}
    for mod in mods:
        table, active, err, _, _ = run_sweep([mod], [0.0], f"zero_noise_{mod}", noise=SNR_DB,
                                             rng=rng, repeat=repeat[mod])
        mean = err.mean() / 8192
        error = err.std() / 8192 / np.sqrt(err.size)
        result.check(abs(mean) <= bench.SIGMAS * error,
                     f"{NAMES[mod]:8s} mean at zero phase error, {SNR_DB:.0f} dB, {err.size} symbols: "
                     f"{mean:+.5f} (allowed {bench.SIGMAS * error:.5f})")


def test_criterion(result):
    degrees = np.arange(-45, 45, 0.25)
    mods = list(range(8))
    table, active, err, mods_used, phases = run_sweep(mods, degrees, "criterion")
    sample = np.random.default_rng(13).choice(table.shape[0], 20000, replace=False)
    check_exact(result, table[sample], active[sample], err[sample], "criterion sweep, sampled")
    for mod in mods:
        curve = means(err, mods_used, phases, mod, degrees)
        rising = positive_zeros(curve)
        result.check(rising == 1 and curve[degrees == 0][0] == 0,
                     f"{NAMES[mod]:8s} weights {default_register(mod):08x}: {rising} rising zero "
                     f"crossings in one period (0.25 deg steps), output {curve[degrees == 0][0]:+.3f} at 0")


def test_area(result):
    degrees = np.arange(-45, 45)
    table, active, err, mods_used, phases = run_sweep(SCURVE_MODS, degrees, "area")
    check_exact(result, table, active, err, "area sweep")
    for mod in SCURVE_MODS:
        measured = means(err, mods_used, phases, mod, degrees)
        paper = cpd_model.characteristic(mod, degrees, cpd_model.DEFAULT_WEIGHTS[mod])
        pick = mods_used == mod
        pd_areas = []
        for narrow in (0, 1):
            tau = DEFAULT_TAU[mod][narrow]
            _, pd_err = detector_model.pd_model(table[pick, 0], table[pick, 1], tau, mod)
            curve = np.array([np.mean(pd_err[phases[pick] == phase]) for phase in degrees])
            pd_areas.append(normalized_area(curve))
        area = np.mean(np.abs(measured))
        want = np.mean(np.abs(paper))
        result.check(abs(area - want) <= MEAN_TOLERANCE,
                     f"{NAMES[mod]:8s} area {area:.3f}, paper {want:.3f} (allowed difference "
                     f"{MEAN_TOLERANCE})")
        print(f"      for a peak of 1: CPD {normalized_area(measured):.3f}, paper "
              f"{normalized_area(paper):.3f}, PD at the ACQ and NARROW tau {pd_areas[0]:.3f} "
              f"and {pd_areas[1]:.3f}")


DEFAULT_TAU = {0: (1024, 1024), 1: (3791, 3791), 2: (5596, 5596), 3: (8304, 9473),
               4: (12024, 12024), 5: (17194, 18369), 6: (25040, 25040), 7: (34604, 36492)}


def normalized_area(curve):
    """Area between the characteristic and the axis over one period, for a peak of 1."""
    return float(np.mean(np.abs(curve)) / np.max(np.abs(curve)))


TESTS = {
    "exact": test_exact,
    "scurve": test_scurve,
    "zero": test_zero,
    "criterion": test_criterion,
    "area": test_area,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=sorted(TESTS))
    args = parser.parse_args()
    if not os.path.exists(os.path.join(bench.ROOT, "rtl/carrier/sdm_cpd_detector.sv")):
        print("FAIL: detector RTL missing")
        sys.exit(1)
    result = bench.Result()
    TESTS[args.test](result)
    print("PASS" if result.bad == 0 else f"FAIL: {result.bad} checks wrong")
    sys.exit(1 if result.bad else 0)


if __name__ == "__main__":
    main()
