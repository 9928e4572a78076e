#!/usr/bin/env python3
import argparse
import contextlib
import copy
import importlib.util
import math
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import gen_case  # noqa: E402
from model.carrier import (cpd_detector, cpd_table, dd_detector, pd_detector, pd_gain,  # noqa: E402
                           ring_weights_default)
from model import agc, carrier_loop, eq, monitor, recovery, samplepath, sched  # noqa: E402
from model.channel import (HOLD_DEPTH, Channel, channel_settings, hold_back,  # noqa: E402
                           pack_record, unpack_record)
from model.channel import FREQ_LIMIT_RESET  # noqa: E402
from model.constellation import outer_level, points  # noqa: E402
from model.fixed import rnd, rnds, sat, trunc, wrap  # noqa: E402
from model.nco import TimingNco  # noqa: E402
from model.slicer import slice_point  # noqa: E402

failures = []


def check(condition, text):
    if not condition:
        failures.append(text)
        if len(failures) <= 10:
            print("mismatch:", text)


@contextlib.contextmanager
def qualify_floor(jobs):
    """The monitor and the controller with the given qualification floor."""
    saved = monitor.QUALIFY_FLOOR, recovery.QUALIFY_FLOOR
    monitor.QUALIFY_FLOOR = recovery.QUALIFY_FLOOR = jobs
    try:
        yield
    finally:
        monitor.QUALIFY_FLOOR, recovery.QUALIFY_FLOOR = saved


def dwell_alone(test):
    """Runs a test whose stimuli qualify lock after a DWELL of a few jobs without the floor."""
    def run():
        with qualify_floor(1):
            test()
    return run


# FIXED-POINT HELPERS

def test_fixed():
    cases = [
        (trunc(-1, 4), -1), (trunc(15, 4), 0), (trunc(-16, 4), -1), (trunc(-17, 4), -2),
        (rnd(-3, 1), -1), (rnd(3, 1), 2), (rnd(-5, 1), -2), (rnd(5, 1), 3),
        (rnd(-24, 4), -1), (rnd(-25, 4), -2), (rnd(8, 4), 1), (rnd(7, 4), 0),
        (rnd(123, 0), 123), (rnd(-123, 0), -123),
        (rnds(3, 1), 2), (rnds(-3, 1), -2), (rnds(-5, 1), -3), (rnds(-4, 1), -2),
        (rnds(-24, 4), -2), (rnds(-23, 4), -1), (rnds(24, 4), 2), (rnds(-7, 0), -7),
        (sat(32768, 16), 32767), (sat(-32769, 16), -32768), (sat(-32768, 16), -32768),
        (sat(5, 3), 3), (sat(-5, 3), -4), (sat(3, 3), 3),
        (wrap(2**31, 32), -2**31), (wrap(-2**31 - 1, 32), 2**31 - 1), (wrap(7, 3), -1),
    ]
    for number, (seen, expected) in enumerate(cases):
        check(seen == expected, f"helper case {number}: expected {expected}, seen {seen}")

    # Arrays follow the scalar definition
    rng = np.random.default_rng(3)
    values = rng.integers(-2**40, 2**40, size=2000)
    for shift in (0, 1, 7, 15):
        check(list(rnd(values, shift)) == [rnd(int(v), shift) for v in values], f"rnd array s={shift}")
        check(list(rnds(values, shift)) == [rnds(int(v), shift) for v in values], f"rnds array s={shift}")
        check(list(rnds(values, shift)) == [-rnd(-int(v), shift) if v < 0 else rnd(int(v), shift)
                                            for v in values], f"rnds symmetry s={shift}")
        check(list(trunc(values, shift)) == [math.floor(int(v) / 2**shift) for v in values],
              f"trunc array s={shift}")
    for width in (16, 24, 33):
        check(list(sat(values, width)) == [sat(int(v), width) for v in values], f"sat array w={width}")


# TIMING NCO AGAINST A FLOATING COMPUTATION

def run_nco(plan_new, inc_of_job, num_jobs):
    nco = TimingNco()
    newest = -1
    taken = []
    job = 0
    owes = False
    while job < num_jobs:
        farrow_new = 0 if owes else plan_new(job)
        newest += farrow_new
        steps, owes = nco.step(farrow_new, inc_of_job(job))
        taken.extend((job, newest, mu, base + 2, len(steps)) for mu, base in steps)
        job += 1
    return taken


def test_nco():
    rng = np.random.default_rng(7)
    plans = {
        "x2": lambda job: 2,
        "bypass": lambda job: 1,
        "down2": lambda job: 1 if job % 2 else 0,
    }
    for name, plan in plans.items():
        for nominal in (1.0, 1.4142, 1.99, 2.0, 3.97):
            if name == "x2" and nominal > 2.0:
                continue
            inc0 = round(nominal * 2**28)
            wobble = rng.integers(-2**20, 2**20, size=4000)
            incs = [inc0 + int(w) for w in wobble]
            taken = run_nco(plan, lambda job: incs[job], 4000)

            # Interpolant k lies at -2 + sum of the increments in force before it
            position = -2.0
            previous_job = -1
            for k, (job, newest, mu, base, count) in enumerate(taken):
                frac = position - math.floor(position)
                ideal_mu = frac * 2**16
                near_edge = min(frac, 1 - frac) < 1e-6
                if not near_edge:
                    check(newest - base == math.floor(position),
                          f"{name} {nominal}: interpolant {k} left neighbour {newest - base}, "
                          f"expected {math.floor(position)}")
                    check(abs(mu - math.floor(ideal_mu)) <= 1,
                          f"{name} {nominal}: interpolant {k} mu {mu}, expected {ideal_mu:.2f}")
                check(2 <= base <= 3, f"{name}: base {base}")
                check(math.floor(position) + 2 <= newest,
                      f"{name}: interpolant {k} taken before x[{math.floor(position) + 2}] arrived")
                check(job >= previous_job, f"{name}: order")
                previous_job = job
                position += incs[job] / 2**28

            # Every job with data owed takes what it can
            per_job = {}
            for job, *_ in taken:
                per_job[job] = per_job.get(job, 0) + 1
            check(max(per_job.values()) <= 2, f"{name}: more than two interpolants in one job")
            inputs = taken[-1][1] + 1
            expected = inputs / (sum(incs[:taken[-1][0] + 1]) / (taken[-1][0] + 1) / 2**28)
            check(abs(len(taken) - expected) < 4,
                  f"{name} {nominal}: {len(taken)} interpolants, expected about {expected:.1f}")


# CASE GENERATOR, MATCHED FILTER MER

def test_gen_case():
    for rs, drift, esn0 in ((5e6, 0.0, 30.0), (1.3e6, 120.0, 25.0), (6.952e6, -80.0, 35.0)):
        signal, symbols, when = gen_case.synthesize(rs, 5, 1200, rolloff=0.15, drift_ppm=drift,
                                                    esn0=esn0, level_dbfs=-12.0, seed=11)
        # Matched filter at each symbol instant
        first = int(math.ceil(when[0])) + 20
        last = int(math.floor(when[-1])) - 20
        kept = np.arange(first, last)
        outputs = np.array([np.sum(signal * gen_case.rrc(when - k, 0.15)) for k in kept])
        sent = symbols[kept, 0] + 1j * symbols[kept, 1]
        gain = np.vdot(sent, outputs) / np.vdot(sent, sent)
        error = outputs / gain - sent
        mer = 10 * np.log10(np.mean(np.abs(sent) ** 2) / np.mean(np.abs(error) ** 2))
        print(f"gen_case rs {rs / 1e6} drift {drift} Es/N0 {esn0}: matched filter MER {mer:.2f} dB")
        check(abs(mer - esn0) < 0.5, f"gen_case MER {mer:.2f} dB at Es/N0 {esn0}")
        check(abs(np.angle(gain)) < 0.01, f"gen_case phase {np.angle(gain)}")


# PHASE DETECTORS AGAINST COMPLEX DIVISION

def test_detectors():
    rng = np.random.default_rng(5)

    # Gate point counts of 256-QAM
    grid = points(5) * 512
    for tau, expected in ((20.5, 4), (19.2, 12), (17.9, 24), (16.8, 40), (15.4, 68)):
        tau_word = round(tau * 1024)
        count = sum(pd_detector(int(i), int(q), tau_word, 5)[0] for i, q in grid)
        check(count == expected, f"tau {tau}: {count} points active, expected {expected}")

    for mod in range(8):
        level = outer_level(mod)
        gain = pd_gain(mod)
        values = rng.integers(-32768, 32768, size=(3000, 2))
        for q_i, q_q in values:
            q_i, q_q = int(q_i), int(q_q)
            reference = 512 * level * complex(1 if q_i >= 0 else -1, 1 if q_q >= 0 else -1)
            ideal = (complex(q_i, q_q) / reference).imag * 8192
            ideal = min(max(ideal, -32768), 32767)
            active, err = pd_detector(q_i, q_q, 0, mod)
            check(active == (q_i != 0 or q_q != 0), f"pd active at ({q_i}, {q_q})")
            check(abs(err - ideal) <= 1 + abs(ideal) * 0.6 / gain,
                  f"pd mod {mod} ({q_i}, {q_q}): {err}, ideal {ideal:.1f}")

            # Decision near the sample, as the slicer would give it
            dec_i = max(-level, min(level, 2 * (q_i >> 10) + 1))
            dec_q = max(-level, min(level, 2 * (q_q >> 10) + 1))
            ideal = (complex(q_i, q_q) / complex(dec_i * 512, dec_q * 512)).imag * 8192
            ideal = min(max(ideal, -32768), 32767)
            err = dd_detector(q_i, q_q, dec_i, dec_q)
            check(abs(err - ideal) <= 1 + abs(ideal) * 2**-14,
                  f"dd ({q_i}, {q_q}) on ({dec_i}, {dec_q}): {err}, ideal {ideal:.1f}")

        # Noiseless outer corner gives sin(theta)
        for degrees in (-30, -5, 0, 2, 17, 44):
            theta = np.radians(degrees)
            point = 512 * level * (1 + 1j) * np.exp(1j * theta)
            active, err = pd_detector(int(round(point.real)), int(round(point.imag)), 1024, mod)
            check(active and abs(err - 8192 * np.sin(theta)) < 2 + 16 / level + 8192 * 0.6 / gain,
                  f"pd mod {mod} corner at {degrees} degrees: {err}")

    # Gated off below tau
    active, err = pd_detector(1000, -1000, 4096, 5)
    check(not active and err == 0, "pd not gated off inside tau")


# CONDITIONAL POLAR DETECTOR AGAINST THE RULE IN FLOATING POINT

def hoffmann_output(point, rings, weights):
    """w(R) sgn(theta) of a point in level units, None on a tie, by angles in floating point."""
    radius = abs(point)
    ring = 0
    while ring + 1 < len(rings) and radius >= (rings[ring][0] + rings[ring + 1][0]) / 2:
        ring += 1
    _, nominal, per_quadrant = rings[ring]
    offsets = np.angle(point * np.exp(-1j * nominal))
    order = np.argsort(np.abs(offsets))
    theta = offsets[order[0]]
    if abs(theta) < 1e-9 or abs(abs(offsets[order[1]]) - abs(theta)) < 1e-9:
        return None
    return weights[min(per_quadrant, 8) - 1] * np.sign(theta)


def float_rings(mod):
    grid = points(mod)
    squares = grid[:, 0] ** 2 + grid[:, 1] ** 2
    rings = []
    for square in np.unique(squares):
        ring = grid[squares == square]
        nominal = np.angle(ring[:, 0] + 1j * ring[:, 1])
        rings.append((np.sqrt(square), nominal, int(np.sum((ring[:, 0] > 0) & (ring[:, 1] > 0)))))
    return rings


def weight_list(word):
    return [((word >> (4 * k)) & 0xF) / 8 for k in range(8)]


def rom_entries(path):
    entries = {}
    with open(path) as handle:
        for line in handle:
            parts = line.replace(":", " ").replace(";", " ").split()
            if len(parts) == 4 and parts[0].startswith("15'h") and parts[1] == "o_entry":
                entries[int(parts[0][4:], 16)] = int(parts[3][3:], 16)
    return entries


def cpd_characteristic(mod, degrees, table_detector=True):
    """Mean output in units of 1.0 over the noiseless constellation rotated by each phase."""
    grid = points(mod)
    rings = float_rings(mod)
    weights_word = ring_weights_default(mod)
    weights = weight_list(weights_word)
    means = []
    for psi in degrees:
        rotated = (grid[:, 0] + 1j * grid[:, 1]) * np.exp(1j * np.radians(psi))
        if table_detector:
            total = sum(cpd_detector(int(np.floor(512 * p.real + 0.5)), int(np.floor(512 * p.imag + 0.5)),
                                     mod, weights_word)[1] for p in rotated) / 8192
        else:
            total = sum(hoffmann_output(p, rings, weights) or 0 for p in rotated)
        means.append(total / len(grid))
    return np.array(means)


def test_cpd():
    rng = np.random.default_rng(41)

    # Random inputs, evaluated at the unfolded cell centre
    for mod in range(8):
        top = 2 * outer_level(mod) + 1
        rings = float_rings(mod)
        span = 512 * (outer_level(mod) + 3)
        for trial in range(1500):
            ring_w = int(rng.integers(0, 2**32)) if trial % 3 else ring_weights_default(mod)
            q_i, q_q = (int(v) for v in rng.integers(-span, span, size=2))
            centre = complex(np.sign(q_i + 0.5) * (2 * min(abs(q_i) >> 8, top) + 1) / 4,
                             np.sign(q_q + 0.5) * (2 * min(abs(q_q) >> 8, top) + 1) / 4)
            want = None
            if abs(abs(centre.real) - abs(centre.imag)) > 1e-9:
                want = hoffmann_output(centre, rings, weight_list(ring_w))
            active, err = cpd_detector(q_i, q_q, mod, ring_w)
            want_err = 0 if not want else int(round(want * 8192))
            check(active == bool(want) and err == want_err,
                  f"cpd mod {mod} ({q_i}, {q_q}) weights {ring_w:08x}: {active}, {err}, rule {want}")

    # A zero weight removes its class
    for mod in (1, 5, 7):
        table = cpd_table(mod)
        classes = {entry[2] for entry in table.values() if entry[0]}
        for ring_class in classes:
            mask = ring_weights_default(mod) & ~(0xF << (4 * ring_class))
            for (u, v), (active, _, cell_class) in table.items():
                q = (256 * u + 128, 256 * v + 128)
                seen = cpd_detector(*q, mod, mask)[0]
                check(seen == (bool(active) and cell_class != ring_class),
                      f"cpd mod {mod} class {ring_class} removed, cell ({u}, {v}) active {seen}")

    # The committed ROM holds the same entries
    rom = rom_entries(os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(
        os.path.abspath(__file__)))), "rtl", "carrier", "sdm_cpd_rom.sv"))
    check(len(rom) > 4000, f"{len(rom)} entries read from the ROM")
    cells = 0
    for mod in range(8):
        for (u, v), (active, negative, ring_class) in cpd_table(mod).items():
            cells += 1
            word = (16 | (negative << 3) | ring_class) if active else 0
            seen = rom.get((mod << 12) | (u << 6) | v, 0)
            check(seen == word, f"ROM mod {mod} cell ({u}, {v}): {seen:02x}, model {word:02x}")
    check(cells == 4136, f"{cells} cells below the diagonal, expected 4136")

    # One rising zero per period, at zero, and an exact zero sum there
    steps = np.arange(-45, 45, 0.25)
    for mod in range(8):
        curve = cpd_characteristic(mod, steps)
        signs = np.sign(curve)
        rising = [steps[k] for k in range(len(steps))
                  if signs[k - 1] < 0 and (signs[k] > 0 or (signs[k] == 0 and signs[(k + 1) % len(steps)] > 0))]
        check(rising == [0.0], f"cpd mod {mod}: rising zeros at {rising} degrees")
        check(curve[180] == 0, f"cpd mod {mod}: mean {curve[180]} at zero phase")

    # Within the stated tolerance of the exact rule
    degrees = np.arange(-45, 45, 1.0)
    for mod in (1, 3, 5):
        difference = cpd_characteristic(mod, degrees) - cpd_characteristic(mod, degrees, False)
        print(f"cpd mod {mod}: largest difference {np.max(np.abs(difference)):.3f}, "
              f"mean {np.mean(np.abs(difference)):.3f}")
        check(np.max(np.abs(difference)) <= 0.15 and np.mean(np.abs(difference)) <= 0.05,
              f"cpd mod {mod}: characteristic off the rule by up to {np.max(np.abs(difference)):.3f}")


# SLICER AGAINST A SEARCH OVER EVERY POINT

def nearest(q_i, q_q, grid):
    """Nearest point, ties to the largest I and then the largest Q."""
    distance = (grid[:, 0] * 512 - q_i) ** 2 + (grid[:, 1] * 512 - q_q) ** 2
    best = grid[distance == distance.min()]
    best = best[best[:, 0] == best[:, 0].max()]
    return tuple(int(v) for v in best[best[:, 1].argmax()])


def test_slicer():
    rng = np.random.default_rng(9)
    for mod in range(8):
        grid = points(mod)
        level = outer_level(mod)
        edges = np.arange(-level - 1, level + 2, 2) * 512
        near = np.concatenate([edges - 1, edges, edges + 1])
        values = [tuple(v) for v in rng.integers(-32768, 32768, size=(3000, 2))]
        values += [tuple(v) for v in rng.integers(-(level + 2) * 512, (level + 2) * 512, size=(6000, 2))]
        values += [(int(a), int(b)) for a in near for b in rng.choice(near, size=4)]
        values += [(int(s * m), int(t * m)) for m in rng.integers(0, 32768, size=400)
                   for s in (-1, 1) for t in (-1, 1)]
        values += [(-32768, -32768), (32767, 32767), (-32768, 32767), (0, 0), (0, -1), (-1, 0)]
        for q_i, q_q in values:
            q_i, q_q = int(max(-32768, min(32767, q_i))), int(max(-32768, min(32767, q_q)))
            decision, error = slice_point(q_i, q_q, mod)
            expected = nearest(q_i, q_q, grid)
            check(decision == expected, f"slicer mod {mod} q ({q_i}, {q_q}): {decision}, expected {expected}")
            check(error == (q_i - 512 * expected[0], q_q - 512 * expected[1]),
                  f"slicer mod {mod} q ({q_i}, {q_q}) error {error}")


# EQUALIZER AGAINST COMPLEX ARITHMETIC

def test_eq():
    rng = np.random.default_rng(21)

    # Tap 8 alone passes the on-time sample of four symbols back, and the centre pair is the input
    for eq_anchor in (eq.SPIKE, 0):
        unit = eq.Equalizer(eq_anchor)
        pairs = [tuple(map(int, rng.integers(-20000, 20000, size=2))) for _ in range(40)]
        for n in range(0, 40, 2):
            y, centre = unit.filter(pairs[n], pairs[n + 1], eq.EQ_FREEZE, 0, eq_anchor=eq_anchor)
            if n >= 8:
                expected = (pairs[n - 8], pairs[n - 7])
                check(centre == expected, f"eq centre pair {centre}, expected {expected}")
            if n >= 8 and eq_anchor:
                check(y == pairs[n - 7], f"eq flat channel y {y}, expected {pairs[n - 7]}")

    for trial in range(200):
        unit = eq.Equalizer()
        mod = int(rng.integers(8))
        unit.ffe = [tuple(int(v) for v in rng.integers(-2**21, 2**21, size=2)) for _ in range(16)]
        unit.dfe = [tuple(int(v) for v in rng.integers(-2**18, 2**18, size=2)) for _ in range(16)]
        unit.line = [tuple(int(v) for v in rng.integers(-8000, 8000, size=2)) for _ in range(16)]
        unit.decisions = [tuple(int(v) for v in 2 * rng.integers(-8, 8, size=2) + 1) for _ in range(16)]
        unit.newest = (1, -3)
        unit.s = tuple(int(v) for v in rng.integers(-3000, 3000, size=2))
        unit.e_d = tuple(int(v) for v in rng.integers(-3000, 3000, size=2))
        unit.mu_s, unit.mu_d = int(rng.integers(4, 12)), int(rng.integers(4, 12))
        w0 = np.array([complex(*t) for t in unit.ffe]) / 2**22
        b0 = np.array([complex(*t) for t in unit.dfe]) / 2**22
        x0 = np.array([complex(*t) for t in unit.line])
        a0 = np.array([complex(*t) for t in unit.decisions])
        s0, e0 = complex(*unit.s), complex(*unit.e_d)
        mu_s, mu_d = unit.mu_s, unit.mu_d
        mid = tuple(int(v) for v in rng.integers(-8000, 8000, size=2))
        ontime = tuple(int(v) for v in rng.integers(-8000, 8000, size=2))
        anchor = (0, 31, int(rng.integers(1, 31)))[trial % 3]
        shift = None if anchor == 31 else anchor or 14
        theta = np.angle(w0[eq.REFERENCE])
        direction = 0 if shift is None else -np.sign(np.sin(4 * theta))
        y, centre = unit.filter(mid, ontime, eq.EQ_DD, 0, eq_anchor=anchor, mod=mod)

        # LMS steps and the anchor turn in floating point, stored taps in units of 2^-22
        w1 = w0 - np.conj(x0) * s0 / 2**(4 + mu_s) / 2**22
        if shift is not None:
            w1[7:10] += direction * 1j * w0[7:10] / 2**shift
        b1 = b0 + 16 * np.conj(a0) * e0 / 2**mu_d / 2**22
        w_seen = np.array([complex(*t) for t in unit.ffe]) / 2**22
        b_seen = np.array([complex(*t) for t in unit.dfe]) / 2**22
        check(np.max(np.abs(w_seen - w1)) <= 2 / 2**22, f"eq FFE update off by {np.max(np.abs(w_seen - w1)) * 2**22:.1f} LSB")
        check(np.max(np.abs(b_seen - b1)) <= 2 / 2**22, f"eq DFE update off by {np.max(np.abs(b_seen - b1)) * 2**22:.1f} LSB")

        # Filters with the taps at the multipliers
        d = np.concatenate([[complex(*ontime), complex(*mid)], x0])
        w16 = np.array([complex(*eq.at_multiplier(t)) for t in unit.ffe]) / 2**14
        ideal = np.sum(w16 * d[:16])
        check(abs(complex(*y) - ideal) <= 1 + 16 * 2 * 2**-8 * 16, f"eq y {y}, ideal {ideal:.1f}")
        check(centre == (unit.line[9], unit.line[8]) and complex(*centre[1]) == x0[6]
              and complex(*centre[0]) == x0[7], f"eq centre pair {centre}, line {x0[6:8]}")
        dfe_line = np.concatenate([[complex(1, -3)], a0[:15]])
        b16 = np.array([complex(*eq.at_multiplier(t)) for t in unit.dfe]) / 2**14
        dfe_ideal = np.sum(b16 * dfe_line) * 512
        dfe = complex(*unit.dfe_output())
        check(abs(dfe - dfe_ideal) <= 1, f"eq DFE output {dfe}, ideal {dfe_ideal:.1f}")

        # CMA error
        unit.mode = eq.EQ_CMA
        unit.eq_step = 0
        unit.finish((1, 1), (0, 0), (0, 0), mod, 0)
        modulus, shift = eq.cma_constants(mod)
        power = abs(complex(*y)) ** 2
        u = min(max((power - modulus) / 2**shift, -32768), 32767)
        ideal = complex(*y) * u / 2**15
        if abs(ideal.real) < 32000 and abs(ideal.imag) < 32000:
            check(abs(complex(*unit.s) - ideal) <= 1 + abs(complex(*y)) / 2**15,
                  f"eq CMA error {unit.s}, ideal {ideal:.1f}")


def anchor_job(unit, mode, eq_anchor, mod=5):
    """One job whose only tap change is the anchor turn: no error stored, no leakage."""
    unit.s = unit.e_d = (0, 0)
    unit.line = [(0, 0)] * eq.TAPS
    unit.filter((0, 0), (0, 0), mode, 0, eq_anchor=eq_anchor, mod=mod)


def tap_at(degrees, magnitude=0.9):
    value = magnitude * eq.ONE * np.exp(1j * np.radians(degrees))
    return int(round(value.real)), int(round(value.imag))


def test_anchor():
    rng = np.random.default_rng(5)
    ffe_angles = rng.uniform(0, 360, size=eq.TAPS)

    # Taps 7 to 9 turn by 2^-s rad in the direction that moves tap 8 to its nearest axis
    for degrees, want in ((10, -1), (80, 1), (100, -1), (170, 1), (190, -1), (260, 1), (280, -1),
                          (350, 1), (0, 0), (90, 0), (180, 0), (45, 0), (135, 0), (225, 0),
                          (315, 0)):
        for mode in (eq.EQ_CMA, eq.EQ_DD):
            for anchor, shift in ((0, 14), (9, 9), (1, 1), (30, 30), (31, None)):
                unit = eq.Equalizer()
                unit.ffe = [tap_at(angle, 0.3) for angle in ffe_angles]
                unit.ffe[eq.REFERENCE] = tap_at(degrees)
                unit.dfe = [tap_at(angle, 0.1) for angle in ffe_angles]
                before, dfe_before = list(unit.ffe), list(unit.dfe)
                anchor_job(unit, mode, anchor)
                turn = 0 if shift is None else want
                for k in range(eq.TAPS):
                    tap_turn = turn if k in (7, 8, 9) else 0
                    w0, w1 = complex(*before[k]), complex(*unit.ffe[k])
                    ideal = w0 * (1 + tap_turn * 1j * 2.0**-(shift or 0)) if tap_turn else w0
                    check(abs(w1.real - ideal.real) <= 0.5 and abs(w1.imag - ideal.imag) <= 0.5,
                          f"anchor at {degrees} deg, mode {mode}, EQ_ANCHOR {anchor}, tap {k}: "
                          f"{unit.ffe[k]}, ideal {ideal:.1f}")
                if turn and 4 <= shift <= 16:
                    moved = np.degrees(np.angle(complex(*unit.ffe[eq.REFERENCE]) / complex(*before[eq.REFERENCE])))
                    nearest = 90 * round(degrees / 90)
                    closer = abs(degrees + moved - nearest) < abs(degrees - nearest)
                    check(closer, f"anchor at {degrees} deg, shift {shift}: moved {moved:.5f} deg")
                if mode == eq.EQ_DD:
                    check(unit.dfe == dfe_before, f"anchor turned the DFE at {degrees} deg")

    # The same turn for every modulation at the default, and none in FREEZE
    for mod in range(8):
        unit = eq.Equalizer()
        unit.ffe[eq.REFERENCE] = tap_at(10)
        anchor_job(unit, eq.EQ_CMA, 0, mod)
        w_r, w_i = tap_at(10)
        check(unit.ffe[eq.REFERENCE] == (w_r + rnd(w_i, 14), w_i - rnd(w_r, 14)),
              f"default shift of modulation {mod}: {unit.ffe[eq.REFERENCE]}")
        unit = eq.Equalizer()
        unit.ffe = [tap_at(angle, 0.3) for angle in ffe_angles]
        unit.ffe[eq.REFERENCE] = tap_at(10)
        before = list(unit.ffe)
        anchor_job(unit, eq.EQ_FREEZE, 1, mod)
        check(unit.ffe == before, f"a FREEZE job turned the taps of modulation {mod}")

    # Small negative parts are rounded, not floored, so they do not drift
    unit = eq.Equalizer()
    unit.ffe = [(-3, -5)] * eq.TAPS
    unit.ffe[eq.REFERENCE] = tap_at(80)
    anchor_job(unit, eq.EQ_CMA, 0)
    check(unit.ffe[0] == (-3, -5), f"small taps turned to {unit.ffe[0]}")

    # Saturation with the turn in the same add
    unit = eq.Equalizer()
    unit.ffe[eq.REFERENCE] = (2**23 - 1, 2**23 - 2**19)
    anchor_job(unit, eq.EQ_CMA, 2)
    want = (2**23 - 1, 2**23 - 2**19 - rnd(2**23 - 1, 2))
    check(unit.ffe[eq.REFERENCE] == want, f"saturated turn {unit.ffe[eq.REFERENCE]}, expected {want}")

    # The direction comes from tap 8 after a reset value replaced it
    unit = eq.Equalizer()
    unit.ffe = [tap_at(angle, 0.3) for angle in ffe_angles]
    unit.ffe[eq.REFERENCE] = tap_at(10)
    unit.pending_reset = True
    anchor_job(unit, eq.EQ_CMA, 0)
    check(unit.ffe == list(eq.START_TAPS), "a reset job turned the start taps")
    unit.ffe[eq.REFERENCE] = tap_at(10)
    unit.pending_reset = True
    anchor_job(unit, eq.EQ_CMA, eq.SPIKE)
    check(unit.ffe[eq.REFERENCE] == (eq.ONE, 0) and all(tap == (0, 0) for k, tap in
                                                       enumerate(unit.ffe) if k != eq.REFERENCE),
          "a reset job turned tap 8 alone")

    # With no error the reference tap settles on the axis within one turn step
    unit = eq.Equalizer()
    unit.ffe[eq.REFERENCE] = tap_at(10)
    angles = []
    for _ in range(80):
        anchor_job(unit, eq.EQ_DD, 8)
        angles.append(np.degrees(np.angle(complex(*unit.ffe[eq.REFERENCE]))))
    check(angles[0] < 10 and abs(angles[-1]) <= np.degrees(2.0**-8) * 1.01
          and abs(angles[-1] - angles[-2]) <= np.degrees(2.0**-8) * 1.01,
          f"reference tap did not settle on the axis: {angles[0]:.3f} to {angles[-1]:.4f} deg")


# EQUALIZER START TAPS

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def rrc_from_spectrum(t, rolloff):
    """Unit-energy RRC pulse as the inverse transform of the root of the raised-cosine spectrum."""
    flat = (1 - rolloff) / 2
    edge = (1 + rolloff) / 2
    if t == 0:
        inner = flat
    else:
        inner = math.sin(2 * math.pi * flat * t) / (2 * math.pi * t)

    # Simpson's rule over the roll-off band
    f = np.linspace(flat, edge, 4001)
    weights = np.ones(f.size)
    weights[1:-1:2], weights[2:-1:2] = 4, 2
    root = np.sqrt(0.5 * (1 + np.cos(np.pi / rolloff * (f - flat))))
    outer = (f[1] - f[0]) / 3 * np.sum(weights * root * np.cos(2 * np.pi * f * t))
    return 2 * (inner + outer)


def expected_start_taps():
    pulse = [rrc_from_spectrum((k - 8) / 2, 0.15) for k in range(16)]
    energy = sum(value * value for value in pulse)
    scaled = [2**22 * value / energy for value in pulse]
    return pulse, scaled


def spike_taps():
    return [(2**22, 0) if k == 8 else (0, 0) for k in range(16)]


def fresh_values(unit):
    return (unit.dfe == [(0, 0)] * eq.TAPS and unit.s == (0, 0) and unit.e_d == (0, 0)
            and unit.mu_s == 0 and unit.mu_d == 0 and unit.count == 0 and not unit.pending_reset)


def leaked(taps, leakage):
    """Real taps after one leakage step w - rnd(w, 6 + L)."""
    return [(w_r - rnd(w_r, 6 + leakage) if leakage else w_r, 0) for w_r, _ in taps]


def moved_unit(rng):
    """An equalizer whose every context field is away from its reset value."""
    unit = eq.Equalizer()
    unit.ffe = [tuple(int(v) for v in rng.integers(-2**20, 2**20, size=2)) for _ in range(16)]
    unit.dfe = [tuple(int(v) for v in rng.integers(-2**18, 2**18, size=2)) for _ in range(16)]
    unit.line = [tuple(int(v) for v in rng.integers(-8000, 8000, size=2)) for _ in range(16)]
    unit.decisions = [tuple(int(v) for v in 2 * rng.integers(-8, 8, size=2) + 1) for _ in range(16)]
    unit.newest = (3, -5)
    unit.s, unit.e_d = (1200, -700), (-300, 450)
    unit.mu_s, unit.mu_d = 9, 10
    unit.count = 7
    return unit


def test_eq_start():
    rng = np.random.default_rng(17)
    start = list(eq.START_TAPS)

    # The closed-form pulse against its spectrum, and the rounded taps
    pulse, scaled = expected_start_taps()
    for k in range(16):
        closed = eq.rrc((k - 8) / 2, 0.15)
        check(abs(closed - pulse[k]) < 1e-12, f"RRC at tap {k}: {closed}, from the spectrum {pulse[k]}")
        check(abs(abs(scaled[k] - math.floor(scaled[k])) - 0.5) > 0.01, f"start tap {k} near a half: {scaled[k]}")
        check(start[k] == (int(math.floor(scaled[k] + 0.5)), 0), f"start tap {k}: {start[k]}, expected {scaled[k]:.3f}")
    gain = sum(start[k][0] * pulse[k] for k in range(16)) / 2**22
    check(abs(gain - 1) < 16 * 0.5 * 2**-22 * max(pulse), f"start taps gain {gain} on the sampled pulse")
    check(all(start[8 - k] == start[8 + k] for k in range(1, 8)), "start taps not symmetric about tap 8")
    check(max(range(16), key=lambda k: abs(start[k][0])) == eq.REFERENCE and start[8][0] > 0,
          "tap 8 is not the largest positive start tap")
    check(eq.anchor_direction(start[eq.REFERENCE]) == 0, "the anchor turns the start taps")
    largest = max(abs(part) for tap in start for part in eq.at_multiplier(tap))
    check(largest == 8551 and largest < 0x7000C988 >> 16, f"largest start tap part {largest} at the multipliers")

    # SPIKE alone selects the reset taps, the other bits of EQ_ANCHOR do not
    for eq_anchor in (0, 0x0E0, 0x01F, 0x100, 0x10C, 0x1FF, 0xFFFFFEFF, 0xFFFFFFFF):
        want = spike_taps() if eq_anchor >> 8 & 1 else start
        check(eq.reset_taps(eq_anchor) == want and eq.Equalizer(eq_anchor).ffe == want,
              f"reset taps of EQ_ANCHOR 0x{eq_anchor:08X}")

    # A fresh channel filters with the start taps, and its centre pair is the input
    unit = eq.Equalizer()
    check(unit.ffe == start and fresh_values(unit) and unit.line == [(0, 0)] * 16,
          "a new equalizer does not hold the reset values")
    for j in range(8):
        pair = ((0, 0), (8192, -4096)) if j == 0 else ((0, 0), (0, 0))
        y, centre = unit.filter(*pair, eq.EQ_FREEZE, 0)
        w = complex(*eq.at_multiplier(start[2 * j])) / 2**14
        ideal = w * complex(8192, -4096)
        check(abs(complex(*y) - ideal) <= 1, f"start tap impulse response at symbol {j}: {y}, ideal {ideal:.1f}")
        want = ((0, 0), (8192, -4096) if j == 4 else (0, 0))
        check(centre == want, f"centre pair at symbol {j}: {centre}, expected {want}")
    unit = eq.Equalizer()
    for j in range(8):
        pair = ((8192, 2048), (0, 0)) if j == 0 else ((0, 0), (0, 0))
        y, centre = unit.filter(*pair, eq.EQ_FREEZE, 0)
        w = complex(*eq.at_multiplier(start[2 * j + 1])) / 2**14
        ideal = w * complex(8192, 2048)
        check(abs(complex(*y) - ideal) <= 1, f"start tap mid response at symbol {j}: {y}, ideal {ideal:.1f}")
        want = ((8192, 2048) if j == 4 else (0, 0), (0, 0))
        check(centre == want, f"centre pair at symbol {j}: {centre}, expected {want}")

    # Reinit takes every reset value with the job's SPIKE and ignores parity
    for eq_anchor in (0, 0x100):
        reset = spike_taps() if eq_anchor else start
        for mode in (eq.EQ_FREEZE, eq.EQ_CMA, eq.EQ_DD):
            unit = moved_unit(rng)
            unit.pending_reset = True
            mid, ontime = (100, -200), (300, 400)
            unit.filter(mid, ontime, mode, 0x7000C988, reinit=True, eq_anchor=eq_anchor, mod=5,
                        bad_parity=(4, 5, 6))
            want = reset if mode == eq.EQ_FREEZE else leaked(reset, 12)
            check(unit.ffe == want and fresh_values(unit) and not unit.parity_err,
                  f"reinit with EQ_ANCHOR 0x{eq_anchor:X} in mode {mode} left {unit.ffe[:2]}, "
                  f"parity {unit.parity_err}")
            check(unit.line == [ontime, mid] + [(0, 0)] * 14, f"reinit in mode {mode} kept the line")
            check(unit.decisions == [(0, 0)] * 16, f"reinit in mode {mode} kept the decisions")

    # SPIKE is read only where the taps take reset values
    unit = eq.Equalizer(0x100)
    unit.filter((0, 0), (0, 0), eq.EQ_FREEZE, 0, reinit=True, eq_anchor=0x100)
    unit.filter((0, 0), (0, 0), eq.EQ_FREEZE, 0, eq_anchor=0)
    check(unit.ffe == spike_taps(), "a job without a reset took the start taps")

    # Divergence on the tap bound reloads the reset taps on the next job
    for eq_anchor in (0, 0x100):
        reset = spike_taps() if eq_anchor else start
        for leakage in (0, 8):
            unit = moved_unit(rng)
            unit.mode, unit.eq_step = eq.EQ_DD, 0x70000988
            unit.dfe[3] = (0x7001 << 8, 0)
            diverged = unit.finish((1, 1), (0, 0), (5, 5), 5, 0)
            check(diverged and unit.pending_reset, "a DFE tap above TAP_BOUND did not diverge")
            line, decisions = list(unit.line), list(unit.decisions)
            mid, ontime = (11, -12), (13, 14)
            unit.filter(mid, ontime, eq.EQ_DD, 0x70000988 | leakage << 12, eq_anchor=eq_anchor, mod=5)
            want = leaked(reset, leakage)
            check(unit.ffe == want, f"divergence reload with EQ_ANCHOR 0x{eq_anchor:X}, leakage {leakage}: "
                  f"{unit.ffe[:3]}, expected {want[:3]}")
            check(unit.dfe == [(0, 0)] * 16 and unit.count == 0 and not unit.pending_reset,
                  f"divergence reload with leakage {leakage} kept DFE taps, count or the pending reset")
            check(unit.line == [ontime, mid] + line[:14], "divergence reload did not keep the FFE line")
            check(unit.decisions == [(1, 1)] + decisions[:15], "divergence reload did not keep the decision line")

    # Divergence on the error power after N jobs above the limit
    unit = eq.Equalizer()
    unit.ffe = [tuple(int(v) for v in rng.integers(-2**18, 2**18, size=2)) for _ in range(16)]
    seen = []
    for _ in range(3):
        unit.filter((0, 0), (0, 0), eq.EQ_DD, 0x7000C988)
        seen.append(unit.finish((1, 1), (0, 0), (600, 0), 5, 0x00030001))
    check(seen == [False, False, True], f"power divergence after {seen}")
    unit.filter((0, 0), (0, 0), eq.EQ_CMA, 0x70000988)
    check(unit.ffe == start and unit.count == 0, "power divergence did not reload the start taps")

    # Parity on one RAM replaces that RAM alone
    for eq_anchor in (0, 0x100):
        reset = spike_taps() if eq_anchor else start
        unit = moved_unit(rng)
        line = list(unit.line)
        unit.filter((1, 2), (3, 4), eq.EQ_FREEZE, 0x7000C988, eq_anchor=eq_anchor, bad_parity=(4,))
        check(unit.parity_err and unit.ffe == reset, f"bad RAM 4 parity with EQ_ANCHOR 0x{eq_anchor:X} "
              "did not load the reset taps")
        check(unit.line == [(3, 4), (1, 2)] + line[:14] and unit.s == (1200, -700) and unit.count == 7,
              "bad RAM 4 parity changed another word")
    unit = moved_unit(rng)
    ffe = list(unit.ffe)
    unit.filter((1, 2), (3, 4), eq.EQ_FREEZE, 0x7000C988, bad_parity=(5,))
    check(unit.parity_err and unit.ffe == ffe and unit.dfe == [(0, 0)] * 16
          and unit.line == [(3, 4), (1, 2)] + [(0, 0)] * 14 and unit.decisions == [(3, -5)] + [(0, 0)] * 15,
          "bad RAM 5 parity did not clear the lines and DFE taps alone")
    unit = moved_unit(rng)
    unit.pending_reset = True
    ffe, dfe = list(unit.ffe), list(unit.dfe)
    unit.filter((1, 2), (3, 4), eq.EQ_FREEZE, 0x7000C988, bad_parity=(6,))
    errors = (unit.s, unit.e_d, unit.mu_s, unit.mu_d, unit.count, unit.pending_reset, unit.decisions[0])
    check(unit.parity_err and unit.ffe == ffe and unit.dfe == dfe
          and errors == ((0, 0), (0, 0), 0, 0, 0, False, (0, 0)),
          f"bad RAM 6 parity acted on a pending reset or kept its fields: {errors}")
    unit = moved_unit(rng)
    unit.pending_reset = True
    unit.filter((1, 2), (3, 4), eq.EQ_FREEZE, 0x7000C988, bad_parity=(4,))
    check(unit.ffe == start and unit.dfe == [(0, 0)] * 16 and unit.count == 0,
          "a pending reset beside bad RAM 4 parity did not reset")
    unit = moved_unit(rng)
    ffe = list(unit.ffe)
    unit.filter((1, 2), (3, 4), eq.EQ_FREEZE, 0x7000C988)
    check(not unit.parity_err and unit.ffe == ffe, "a clean FREEZE job changed the FFE taps")


# Stored CMA step growth m_c by modulation, from the equalizer's section
CMA_GROWTH = (-6, -4, -3, -2, -1, 0, 2, 4)


# Leakage shift added above 256-QAM, where the slow roll-off band taps must not be pulled to zero
LEAK_WEAKER = {7: 4}


def test_eq_growth():
    rng = np.random.default_rng(29)

    # m_l is round(log2(170 / E)) below the energy of 256-QAM, and m_c its negative there
    for mod in range(8):
        energy = (points(mod).astype(float) ** 2).sum(axis=1).mean()
        want = round(math.log2(170 / energy)) if energy < 170 else LEAK_WEAKER.get(mod, 0)
        check(eq.LEAK_ADD[mod] == want, f"leakage growth of modulation {mod}: {eq.LEAK_ADD[mod]}, "
              f"energy {energy:.1f} gives {want}")
        if energy < 170:
            check(CMA_GROWTH[mod] == -want, f"CMA step growth of modulation {mod} is not -m_l")
        check(6 + 15 + eq.LEAK_ADD[mod] <= 27, f"leakage shift of modulation {mod} above 27")

    # Stored steps of CMA, DD and FREEZE jobs
    def stored(eq_step, mode, mod, eq_fine=0):
        unit = eq.Equalizer()
        unit.filter((500, -200), (700, 300), mode, eq_step, mod=mod, eq_fine=eq_fine)
        unit.finish((1, 1), (40, -30), (20, 10), mod, 0)
        return unit.mu_s, unit.mu_d

    for _ in range(400):
        eq_step, mod = int(rng.integers(0, 2**32)), int(rng.integers(8))
        c = eq_step & 15
        check(stored(eq_step, eq.EQ_CMA, mod) == (max(min(c + CMA_GROWTH[mod], 15), 0), 0),
              f"CMA step of EQ_STEP 0x{eq_step:08X} on modulation {mod}")
        check(stored(eq_step, eq.EQ_DD, mod) == eq.dd_steps(eq_step, mod),
              f"DD steps of EQ_STEP 0x{eq_step:08X} on modulation {mod}")
        check(stored(eq_step, eq.EQ_GATED, mod) == (eq.dd_steps(eq_step, mod)[0], 0),
              f"GATED steps of EQ_STEP 0x{eq_step:08X} on modulation {mod}")
        eq_fine = int(rng.integers(16))
        shift = eq.fine_shift(eq_fine, mod)
        check(stored(eq_step, eq.EQ_FINE, mod, eq_fine)
              == tuple(min(step + shift, 15) for step in eq.dd_steps(eq_step, mod)),
              f"FINE steps of EQ_STEP 0x{eq_step:08X}, FINE {eq_fine} on modulation {mod}")
        check(stored(eq_step, eq.EQ_FREEZE, mod) == (0, 0), f"FREEZE steps on modulation {mod}")
    for eq_step, mod, want in ((0x0000000E, 7, 15), (0x0000000B, 7, 15), (0x0000000A, 7, 14),
                               (0x0000000D, 6, 15), (0x0000000F, 5, 15), (0x00000008, 7, 12),
                               (0x00000008, 6, 10), (0x00000008, 0, 2), (0x00000005, 0, 0),
                               (0x00000003, 1, 0), (0x00000000, 4, 0), (0x00000008, 4, 7)):
        check(stored(eq_step, eq.EQ_CMA, mod)[0] == want, f"CMA step of EQ_STEP 0x{eq_step:08X} on modulation {mod}")

    # One job with no error leaks every FFE tap, and every DFE tap in DD, by rnd(w, 6 + L + m_l)
    for _ in range(300):
        mod, leakage = int(rng.integers(8)), int(rng.integers(0, 16))
        mode = (eq.EQ_CMA, eq.EQ_DD)[int(rng.integers(2))]
        unit = eq.Equalizer()
        unit.ffe = [tuple(int(v) for v in rng.integers(-2**23, 2**23, size=2)) for _ in range(16)]
        unit.dfe = [tuple(int(v) for v in rng.integers(-2**23, 2**23, size=2)) for _ in range(16)]
        ffe, dfe = list(unit.ffe), list(unit.dfe)
        unit.filter((0, 0), (0, 0), mode, leakage << 12, eq_anchor=31, mod=mod)
        shift = 6 + leakage + eq.LEAK_ADD[mod]

        def after(taps):
            if leakage == 0:
                return taps
            return [tuple(part - math.floor(part / 2**shift + 0.5) for part in tap) for tap in taps]
        check(unit.ffe == after(ffe), f"FFE leakage L {leakage} on modulation {mod} in mode {mode}")
        want_dfe = after(dfe) if mode == eq.EQ_DD else [(0, 0)] * 16
        check(unit.dfe == want_dfe, f"DFE leakage L {leakage} on modulation {mod} in mode {mode}")


def spec_start_taps(path):
    """Rows (k, stored, at the multipliers) of the start tap table of the equalizer's section."""
    with open(path) as handle:
        text = handle.read()
    part = text.split("\nStart taps\n", 1)[-1].split("\nDivergence\n", 1)[0]
    # The table comes before the section's first subsection
    part = re.split(r"\n[^\n]+\n\^{3,}\n", part, 1)[0]
    cells = [line.strip().lstrip("*").strip()[1:].strip() for line in part.splitlines()
             if line.strip().startswith(("* -", "- "))]
    rows = [cells[n:n + 3] for n in range(0, len(cells), 3)]
    return [tuple(int(value) for value in row) for row in rows
            if len(row) == 3 and all(value.lstrip("-").isdigit() for value in row)]


def package_start_taps(path):
    """Signed 24-bit constants of the committed start tap package, in order."""
    with open(path) as handle:
        text = handle.read()
    return [int(sign + digits) for sign, digits in re.findall(r"(-?)\s*24'sd(\d+)", text)]


def test_eq_start_table():
    start = [w_r for w_r, _ in eq.START_TAPS]
    rows = spec_start_taps(os.path.join(ROOT, "doc", "datapath", "eq.rst"))
    check([row[0] for row in rows] == list(range(16)), f"start tap table of eq.rst has taps {[row[0] for row in rows]}")
    for k, stored, multiplied in rows:
        check(stored == start[k] and multiplied == trunc(start[k], 8),
              f"start tap {k}: specified {stored} and {multiplied}, model {start[k]} and {trunc(start[k], 8)}")

    # The generator and its committed package
    generator = os.path.join(ROOT, "scripts", "gen_eq_start_taps.py")
    check(os.path.exists(generator), "scripts/gen_eq_start_taps.py is missing")
    if os.path.exists(generator):
        loader = importlib.util.spec_from_file_location("gen_eq_start_taps", generator)
        module = importlib.util.module_from_spec(loader)
        loader.loader.exec_module(module)
        generated = [int(value) for value in module.start_taps()]
        check(generated == start, f"generator gives {generated}, model {start}")
    package = os.path.join(ROOT, "rtl", "eq", "sdm_eq_start_pkg.sv")
    committed = package_start_taps(package) if os.path.exists(package) else []
    check(committed == start, f"rtl/eq/sdm_eq_start_pkg.sv holds {committed}, model {start}")


# LOOP GEARS

def test_gears():
    from model.agc import geared_shift
    for field in (0, 3, 10, 14, 15):
        for gear in (0, 1, 4, 7):
            for age in [0, 1, 2, 3] + [2**n + d for n in range(2, 21) for d in (-1, 0, 1)]:
                age = min(age, 2**20 - 1)
                length = 0 if age == 0 else math.floor(math.log2(age)) + 1
                want = field if length <= field else min(length, field + gear)
                check(geared_shift(field, age, gear) == want,
                      f"AGC shift of field {field}, gear {gear}, age {age}")


# CARRIER ROTATOR, CORDIC AND LOOP

def test_carrier():
    rng = np.random.default_rng(33)

    for _ in range(3000):
        phase = int(rng.integers(0, 2**32))
        y = tuple(int(v) for v in rng.integers(-23000, 23000, size=2))
        sine, cosine = carrier_loop.sincos(phase)
        angle = phase / 2**32 * 2 * np.pi
        z = complex(*carrier_loop.rotate(y, sine, cosine))
        ideal = complex(*y) * np.exp(-1j * angle)
        check(abs(z - ideal) <= abs(complex(*y)) * np.pi / 4096 + 1.5,
              f"rotator phase {phase} y {y}: {z}, ideal {ideal:.1f}")
        back = complex(*carrier_loop.rotate_back(y, sine, cosine))
        ideal = complex(*y) * np.exp(1j * angle)
        check(abs(back - ideal) <= abs(complex(*y)) * np.pi / 4096 + 1.5,
              f"rotation back phase {phase} e {y}: {back}, ideal {ideal:.1f}")

    for _ in range(3000):
        magnitude = 2 ** rng.uniform(16, 30)
        angle = rng.uniform(-np.pi, np.pi)
        r_i, r_q = int(magnitude * np.cos(angle)), int(magnitude * np.sin(angle))
        folded = np.arctan2(r_q, r_i)
        if r_i < 0:
            folded = folded - np.pi if folded > 0 else folded + np.pi
        ideal = folded / np.pi * 2**32
        seen = carrier_loop.cordic_angle(r_i, r_q)
        check(abs(seen - ideal) <= 41722 + 2**32 / np.pi * 24 / magnitude,
              f"CORDIC ({r_i}, {r_q}): {seen}, ideal {ideal:.0f}")

    # Coarse estimate of a rotating RRC-shaped QPSK centre pair, whatever the FFE
    # output, through the fourth-power line (MOD 5) and the lag-T/2 angle (MOD 4)
    pulse = gen_case.rrc(np.arange(-16, 17) / 2, 0.15)
    for mod in (5, 4):
        for offset in (-0.45, -0.2, 0.0, 0.1, 0.37):
            unit = carrier_loop.CarrierLoop()
            cfg = {"scurve": False, "scurve_phase": 0, "mod": mod}
            upsampled = np.zeros(12000, dtype=complex)
            upsampled[::2] = (rng.integers(0, 2, 6000) * 2 - 1) + 1j * (rng.integers(0, 2, 6000) * 2 - 1)
            samples = np.convolve(upsampled, pulse, mode="same") * 4700
            samples *= np.exp(1j * np.pi * offset * np.arange(12000))
            for n in range(1, 5999):
                mid, ontime = samples[2 * n - 1], samples[2 * n]
                y = tuple(int(v) for v in rng.integers(-20000, 20000, size=2))
                centre = ((int(mid.real), int(mid.imag)), (int(ontime.real), int(ontime.imag)))
                unit.derotate(y, centre, cfg)
            check(abs(wrap(unit.coarse, 32) / 2**32 - offset) < 1 / 64,
                  f"coarse estimate {unit.coarse / 2**32:.4f} Rs for {offset} Rs, MOD {mod}")

    # The correlations of one job against the products written out
    unit = carrier_loop.CarrierLoop()
    cfg = {"scurve": False, "scurve_phase": 0, "mod": 5}
    for _ in range(200):
        state = unit.estimator
        before, before2, before_mid = state.previous, state.previous2, state.previous_mid
        r1, r3 = state.r1, state.r3
        mid, ontime = (tuple(int(v) for v in rng.integers(-32768, 32768, size=2)) for _ in range(2))
        unit.derotate((0, 0), (mid, ontime), cfg)
        for name, old, new, products in (
                ("lag-T/2", r1, state.r1,
                 (complex(*mid) * np.conj(complex(*before)), complex(*ontime) * np.conj(complex(*mid)))),
                ("lag-3T/2", r3, state.r3,
                 (complex(*mid) * np.conj(complex(*before2)),
                  complex(*ontime) * np.conj(complex(*before_mid))))):
            seen = complex(new[0] - old[0], new[1] - old[1]) * 1024
            ideal = sum(products) / 8 - complex(*old)
            below = ideal - seen
            check(0 <= below.real < 1024 + 4 and 0 <= below.imag < 1024 + 4,
                  f"coarse {name} average step {seen:.0f}, ideal {ideal:.0f}")
        check(state.previous == ontime and state.previous2 == before and state.previous_mid == mid,
              f"coarse stored x(n-1) {state.previous}, expected {ontime}")

    # Constant detector output ramps the integrator up to the window edge
    unit = carrier_loop.CarrierLoop()
    cfg = {"scurve": False, "scurve_phase": 0, "acq_det": 2, "tau_acq": 0, "tau_narrow": 0,
           "mod": 5, "freq_window": 2**24, "freq_limit": 2**31, "scurve_det": 0}
    ctl = {"gear": carrier_loop.GEAR_TRACK, "freeze": False, "centre_load": False, "centre": 0}
    profile = (4 << 20) | (1 << 25)
    phase = 0
    dev = 0
    for n in range(400):
        q = (512 * 15 + 300, 512 * 15)
        unit.derotate((1000, 0), ((1000, 0), (1000, 0)), cfg)
        out = unit.update(q, (15, 15), (300, 0), ctl, cfg, profile, 4096)
        det = carrier_loop.dd_detector(q[0], q[1], 15, 15)
        dev = max(min(dev + det * 2**28 // 2, 2**24 * 2**16 + 65535), -2**24 * 2**16)
        freq = dev >> 16
        phase = (phase + ((det * 2**16) >> 4) + freq) % 2**32
        check(out["loop_freq"] == freq, f"loop frequency {out['loop_freq']}, expected {freq}")
        check(out["phase"] % 2**32 == phase, f"loop phase {out['phase']}, expected {phase}")
    check(unit.freq == -2**24, f"integrator stopped at {unit.freq}, window 2^24")


# MONITOR AGAINST EXACT LOGARITHMS AND KNOWN PHASE TRACKS

def monitor_cfg(mod=5):
    return {"mod": mod, "mer_lock": 25 * 256, "mer_loss": 20 * 256, "dwell": 100,
            "occ_radius": 10, "occ_thresh": 128}


def run_phase_track(offsets):
    """Slips and jumps counted on a TRACK phase track of the given offsets, in degrees."""
    unit = monitor.Monitor()
    cfg = monitor_cfg()
    frequency = 12345678
    events = []
    for n, degrees in enumerate(offsets):
        out = unit.step((1, 1), (0, 0), monitor.ST_TRACK, cfg, 0)
        events.append(out["events"])
        phase = (n * frequency + round(degrees / 360 * 2**32)) % 2**32
        unit.carrier(phase, frequency, monitor.ST_TRACK)
    return unit.slips, unit.jumps


@dwell_alone
def test_monitor():
    rng = np.random.default_rng(41)
    expected = [19266, 21055, 21826, 22651, 23395, 24205, 24943, 25750]
    check([monitor.mer_reference(m) for m in range(8)] == expected, "MER references")
    for power in list(range(2, 3000)) + [int(v) for v in 2 ** rng.uniform(2, 31, size=3000)]:
        error = abs(monitor.decibels(power) / 256 - 10 * np.log10(power))
        check(error <= 0.021, f"conversion of {power} off by {error:.3f} dB")

    # MER of Gaussian errors of a known power
    for mod, target_db in ((5, 30.0), (7, 36.0), (1, 20.0)):
        unit = monitor.Monitor()
        energy = (points(mod).astype(float) ** 2).sum(axis=1).mean() * 512**2
        sigma = np.sqrt(energy / 10 ** (target_db / 10) / 2)
        readings = []
        for n in range(20000):
            err = tuple(int(v) for v in np.round(rng.normal(0, sigma, size=2)))
            readings.append(unit.step((1, 1), err, 2, monitor_cfg(mod), 0)["mer"] / 256)
        seen = 10 * np.log10(np.mean(10 ** (np.array(readings[500:]) / 10)))
        check(abs(seen - target_db) < 0.2, f"MER {seen:.2f} dB for {target_db} dB")

    # Qualification after the dwell, one loss of lock
    unit = monitor.Monitor()
    cfg = monitor_cfg()
    qualified_at = lost = None
    for n in range(1000):
        err = (20, 20) if n < 600 else (900, 900)
        out = unit.step((1, 1), err, monitor.ST_TRACK, cfg, 0)
        if out["qualified"] and qualified_at is None:
            qualified_at = n
        if "LOSS_OF_LOCK" in out["events"]:
            check(lost is None, "loss of lock raised twice")
            lost = n
    check(qualified_at is not None and lost is not None and 600 <= lost < 700,
          f"qualified at {qualified_at}, lock lost at {lost}")

    # Lock detector thresholds from the constellations
    for mod in range(8):
        grid = points(mod).astype(float)
        mean = np.mean(np.real((grid[:, 0] + 1j * grid[:, 1]) ** 4))
        shift = monitor.LOCK_SHIFT[mod]
        check(monitor.LOCK_THRESHOLD[mod] == round(abs(mean) * 512**4 / 2 ** (2 * shift + 1)),
              f"lock threshold of mod {mod}")

    # Lock windows from reset and from the NARROW entry after one ACQ job: pass at lock and
    # false at 45 degrees
    for mod in (0, 2, 5, 7):
        length = 1 << monitor.LOCK_WINDOW[mod]
        ends = [length - 1, 2 * length + 5]
        angles = ((0, "pass"), (3, "pass"), (45, "false"), (20, None))
        for degrees, verdict in angles if length == 1024 else angles[::2]:
            unit = monitor.Monitor()
            verdicts = []
            grid = points(mod)
            rotation = np.exp(1j * np.radians(degrees))
            for n in range(3 * length):
                point = grid[rng.integers(len(grid))]
                q = (point[0] + 1j * point[1]) * 512 * rotation
                q = (int(np.floor(q.real + 0.5)), int(np.floor(q.imag + 0.5)))
                decision, err = slice_point(q[0], q[1], mod)
                state = recovery.ST_ACQ if n == length + 5 else monitor.ST_NARROW
                out = unit.step(decision, err, state, monitor_cfg(mod), 0)
                if out["lock_pass"] or out["lock_fail"]:
                    name = "pass" if out["lock_pass"] else \
                        "false" if "FALSE_LOCK" in out["events"] else "fail"
                    verdicts.append((n, name))
            if verdict is None:
                check([n for n, _ in verdicts] == ends and
                      all(name != "pass" for _, name in verdicts),
                      f"lock windows of mod {mod} at {degrees} degrees: {verdicts}")
            else:
                check(verdicts == [(n, verdict) for n in ends],
                      f"lock windows of mod {mod} at {degrees} degrees: {verdicts}")

    # A failed lock window in TRACK ends a qualified lock
    unit = monitor.Monitor()
    cfg = dict(monitor_cfg(), dwell=10, mer_lock=0, mer_loss=0)
    lost = []
    for n in range(2048):
        rotation = 1 if n < 1100 else np.exp(1j * np.radians(30))
        q = complex(15, 13) * 512 * rotation
        decision, err = slice_point(int(q.real), int(q.imag), 5)
        out = unit.step(decision, err, monitor.ST_TRACK, cfg, 0)
        if "LOSS_OF_LOCK" in out["events"]:
            lost.append(n)
    check(lost == [2047] and not out["qualified"], f"loss of lock on a failed window {lost}")

    # Occupancy of outer decisions, close and far
    unit = monitor.Monitor()
    values = []
    for n in range(64):
        err = (10, 10) if n < 32 else (400, 400)
        out = unit.step((15, 3), err, monitor.ST_TRACK, cfg, 0)
        if out["occ_update"]:
            values.append((out["occupancy"], "FALSE_LOCK" in out["events"]))
    check(values == [(255, False), (0, True)], f"occupancy windows {values}")

    # Slip tracker
    ramp = lambda peak, length: list(np.linspace(0, peak, length)) + [peak] * 200
    check(run_phase_track([0] * 500) == (0, 0), "steady track slipped")
    check(run_phase_track([0] * 100 + ramp(180, 100)) == (2, 1), "half turn is not two slips and a jump")
    back = [0] * 100 + list(np.linspace(0, 65, 60)) + list(np.linspace(65, 0, 60)) + [0] * 200
    check(run_phase_track(back) == (2, 0), f"excursion to 65 degrees: {run_phase_track(back)}")
    small = [0] * 100 + list(np.linspace(0, 35, 60)) + list(np.linspace(35, 0, 60)) + [0] * 200
    check(run_phase_track(small) == (0, 0), "excursion to 35 degrees slipped")


# DRIFT DETECTOR ON HAND-MADE WINDOWS

DRIFT_QUIET = ((13, 1), (13, -1))  # w = 170, E = 5440
DRIFT_RADIAL = 35  # x0 = 35^2 170, A near 4096 x0


def drift_error(decision, radial, tangent):
    """Error k a + t j a, so b = t w and x = (k^2 + t^2) w."""
    return (radial * decision[0] - tangent * decision[1], radial * decision[1] + tangent * decision[0])


def drift_run(window, state=monitor.ST_TRACK, turn=0, dwell=1):
    """Flags and phase hits over 512 NARROW and 256 TRACK jobs turned by t, then the window.

    The window runs in TRACK up to its last job, which runs in the given state.
    """
    unit = monitor.Monitor()
    cfg = dict(monitor_cfg(5), mer_lock=0, mer_loss=0, dwell=dwell)
    quiet = [(DRIFT_QUIET[n % 2], DRIFT_RADIAL, turn) for n in range(768)]
    flagged, hits = [], []
    for n, (decision, radial, tangent) in enumerate(quiet + list(window)):
        job_state = monitor.ST_NARROW if n < 512 else monitor.ST_TRACK if n < 799 else state
        out = unit.step(decision, drift_error(decision, radial, tangent), job_state, cfg, 0)
        if out["drift"]:
            flagged.append(n)
        if "PHASE_HIT" in out["events"]:
            hits.append(n)
    return flagged, hits


@dwell_alone
def test_drift():
    check([monitor.drift_bias(m) for m in range(8)] == [255, 154, 92, 66, 42, 31, 20, 15],
          "drift phase bounds")
    end = 799
    quiet = [(DRIFT_QUIET[n % 2], DRIFT_RADIAL, 0) for n in range(32)]
    cases = (
        # Phase bound: C = t E against BIAS E = 31 E
        ("quiet window", quiet, False),
        ("turned by t = 31, on the bound", [(d, DRIFT_RADIAL, 31) for d, _, _ in quiet], False),
        ("turned by t = 32", [(d, DRIFT_RADIAL, 32) for d, _, _ in quiet], True),
        ("turned by t = -32", [(d, DRIFT_RADIAL, -32) for d, _, _ in quiet], True),

        # Energy bounds 2040 and 9456 of 256-QAM
        ("E = 2040", [((7, 3), DRIFT_RADIAL, 0)] * 31 + [((11, 11), DRIFT_RADIAL, 0)], False),
        ("E = 2016", [((7, 3), DRIFT_RADIAL, 0)] * 31 + [((13, 7), DRIFT_RADIAL, 0)], True),
        ("E = 9456", [((13, 13), DRIFT_RADIAL, 0)] * 26 + [((11, 3), DRIFT_RADIAL, 0)] * 4
         + [((7, 5), DRIFT_RADIAL, 0)] * 2, False),
        ("E = 9464", [((13, 13), DRIFT_RADIAL, 0)] * 26 + [((11, 3), DRIFT_RADIAL, 0)] * 4
         + [((7, 5), DRIFT_RADIAL, 0), ((9, 1), DRIFT_RADIAL, 0)], True),

        # Power against A >> 3, about 16 x0 per job
        ("power 12 x0", [(d, 121, 0) for d, _, _ in quiet], False),
        ("power 24 x0", [(d, 171, 0) for d, _, _ in quiet], True),

        # Quarter bound 7.75 E with power above A >> 5, about 4 x0 per job
        ("power 8 x0, t = 7", [(d, 98, 7) for d, _, _ in quiet], False),
        ("power 8 x0, t = 8", [(d, 98, 8) for d, _, _ in quiet], True),
        ("power 8 x0, t = -8", [(d, 98, -8) for d, _, _ in quiet], True),
        ("power 3 x0, t = 8", [(d, 62, 8) for d, _, _ in quiet], False),
    )
    start = end - len(quiet) + 1
    for name, window, flag in cases:
        flagged, hits = drift_run(window)
        expected = [end] if flag else []
        # A power rise also trips the lag detector's surge, which raises phase
        # hits of its own on every job from some point of the window on
        surge = name.startswith("power") and "t =" not in name
        if surge:
            hits_ok = bool(hits) and hits[0] >= start and hits == list(range(hits[0], end + 1))
        else:
            hits_ok = hits == expected
        check(flagged == expected and hits_ok,
              f"drift on {name}: flagged {flagged}, phase hits {hits}, expected {expected}")

    # Windows restart, so a turn within the bound never adds up to a flag
    flagged, hits = drift_run([(d, DRIFT_RADIAL, 20) for d, _, _ in quiet], turn=20)
    check(flagged == [] and hits == [], f"drift on windows turned by t = 20: flagged {flagged}")

    # A flag on the first job out of TRACK or before the lock raises no phase hit
    turned = [(d, DRIFT_RADIAL, 32) for d, _, _ in quiet]
    flagged, hits = drift_run(turned, state=monitor.ST_NARROW)
    check(flagged == [end] and hits == [], f"drift in NARROW: flagged {flagged}, phase hits {hits}")
    flagged, hits = drift_run(turned, dwell=1000)
    check(flagged == [end] and hits == [], f"drift before the lock: flagged {flagged}, phase hits {hits}")


# RECOVERY CONTROLLER

QUIET = {"symbol_parity": False, "runaway": False, "starvation": False, "diverge": False,
         "mer_ok": True, "mer_loss": False, "lock_pass": False, "lock_fail": False,
         "false_lock": False, "phase_hit": False,
         "cycle_slip": False, "quad_jump": False, "alias": False, "loop_freq": 0,
         "coarse_freq": 0}


def restart_command(count, full):
    return {"kind": sched.CMD_RESTART, "count": count % 256, "full": full}


def recovery_job(unit, cfg, icount=None, pair=None, reinit=False, mod=0, **inputs):
    """One job. The pair count goes up by 2 per job unless the caller names it."""
    if icount is None:
        icount = getattr(unit, "next_icount", 0)
    unit.next_icount = (icount + 2) % 256
    flags = {"icount": icount, "gap": False, "los": False, "sparity": False, "restart": False}
    flags.update(pair or {})
    ctl = unit.control(reinit, flags["restart"])
    out = unit.decide(flags, dict(QUIET, **inputs), cfg, mod=mod)
    return ctl, out


@dwell_alone
def test_recovery():
    R = recovery

    # Normal sequence, SETTLE 5 and DWELL 3, the centre from the last SETTLE job
    cfg = R.recovery_cfg(settle=5, dwell=3, timeout=0)
    unit = R.Recovery()
    states, controls, valid = [], [], []
    for n in range(16):
        ctl, out = recovery_job(unit, cfg, reinit=n == 0, coarse_freq=1000 + n, loop_freq=5,
                                lock_pass=n in (8, 11))
        states.append(out["state"])
        controls.append(ctl)
        valid.append(out["valid"])
    S, A, N, T = R.ST_SETTLE, R.ST_ACQ, R.ST_NARROW, R.ST_TRACK
    check(states == [S] * 5 + [A] * 3 + [N] * 3 + [T] * 5, f"normal sequence {states}")
    check(controls[0]["state"] == R.ST_INIT and controls[0]["freeze"], "first job is not a frozen INIT")
    loads = [n for n, ctl in enumerate(controls) if ctl["centre_load"]]
    check(loads == [6] and controls[6]["centre"] == 1005, f"centre loads {loads}")
    check(valid == [False] * 14 + [True] * 2, f"valid records {valid}")
    check(controls[12]["eq_mode"] == eq.EQ_DD and controls[10]["eq_mode"] == eq.EQ_CMA,
          "equalizer mode by state")

    # Five attempts, the timeout doubling twice, escalation on the sixth failure
    cfg = R.recovery_cfg(settle=1, dwell=1000, timeout=(6 << 28) | (2 << 24) | 5, freq_step=1000)
    unit = R.Recovery()
    lengths, centres, command, run = [], [], None, 0
    for n in range(200):
        ctl, out = recovery_job(unit, cfg, icount=2 * n % 256, reinit=n == 0, coarse_freq=777,
                                loop_freq=(n * 2**23) % 2**31)
        if ctl["centre_load"]:
            centres.append(ctl["centre"])
        if ctl["state"] == R.ST_ACQ:
            run += 1
        elif run:
            lengths.append(run)
            run = 0
        if out["command"]:
            command = (n, out["command"], out["events"])
            break
    check(lengths == [5, 10, 20, 20, 20], f"attempt lengths {lengths}")
    check(centres == [777, 1777, -223, 2777, -1223, 4777], f"window centres {centres}")
    check(command is not None and command[1] == restart_command(2 * command[0] + 16, True)
          and "RESTART" in command[2], f"escalation {command}")
    check(unit.relocks == 5 and unit.restarts == 1, f"relocks {unit.relocks}, restarts {unit.restarts}")

    # RESTART holds until the flagged pair, which the scheduler marks reinit
    for n in range(3):
        ctl, out = recovery_job(unit, cfg)
        check(ctl["state"] == R.ST_RESTART and ctl["eq_mode"] == eq.EQ_FREEZE and not out["valid"],
              "RESTART does not wait frozen")
    ctl, out = recovery_job(unit, cfg, pair={"restart": True}, reinit=True)
    check(ctl["state"] == R.ST_INIT and out["state"] == R.ST_SETTLE, "full restart does not land in INIT")
    check(out["relocks"] == 5 and out["restarts"] == 1 and out["attempts"] == 0,
          f"counters through the restart {out['relocks']} {out['restarts']} {out['attempts']}")

    # Alias at qualification, then loss of signal after lock
    cfg = R.recovery_cfg(settle=2, dwell=2, timeout=0, freq_step=64)
    unit = R.Recovery()
    trace = []
    narrow = 0
    for n in range(40):
        narrow = narrow + 1 if unit.state == R.ST_NARROW else 0
        inputs = {"coarse_freq": 300, "loop_freq": 309, "alias": n < 12, "lock_pass": narrow == 2}
        pair = {"los": 25 <= n < 28}
        ctl, out = recovery_job(unit, cfg, pair=pair, reinit=n == 0, **inputs)
        trace.append((ctl, out))
    events = [sorted(out["events"]) for _, out in trace]
    alias_jobs = [n for n, names in enumerate(events) if "ALIAS" in names]
    check(alias_jobs == [8], f"alias refused qualification on jobs {alias_jobs}")
    centres = [(n, ctl["centre"]) for n, (ctl, _) in enumerate(trace) if ctl["centre_load"]]
    check(centres == [(3, 300), (11, 300)], f"centres around the alias {centres}")
    check(events[16] == ["LOCK"] and trace[16][1]["valid"], f"no lock on job 16: {events[16]}")
    check(events[25] == ["LOS"] and trace[25][1]["state"] == R.ST_HOLD and trace[25][1]["gap"]
          and trace[25][1]["invalidate"], f"LOS start {events[25]}")
    check(trace[27][1]["state"] == R.ST_HOLD and trace[28][1]["state"] == R.ST_SETTLE,
          "HOLD does not end with the signal")
    check(not any(ctl["centre_load"] for ctl, _ in trace[29:]), "LOS end loaded a centre")
    gaps = [out["gap"] for _, out in trace]
    check(all(gaps[25:36]) and not any(gaps[:25]), f"GAP until requalification {gaps}")
    check(trace[36][1]["valid"] and "LOCK" in trace[36][1]["events"] and not gaps[36],
          "no requalification after LOS")
    check(trace[36][1]["relocks"] == 2, f"relocks after alias and LOS {trace[36][1]['relocks']}")

    # The pinned flag for 300 jobs through diagonal lock and qualification, then for PIN_RUN
    # jobs in qualified TRACK, and the applied frequency beyond the limit in qualified TRACK
    # and before qualification
    cfg = R.recovery_cfg(settle=2, dwell=2, timeout=0, freq_step=64)
    unit = R.Recovery()
    trace = []
    narrow = 0
    held = range(400, 400 + R.PIN_RUN)
    for n in range(940):
        narrow = narrow + 1 if unit.state == R.ST_NARROW else 0
        inputs = {"coarse_freq": 300, "loop_freq": 309, "lock_pass": narrow == 2,
                  "pinned": 1 <= n <= 300 or n in held, "beyond": n in (925, 932)}
        ctl, out = recovery_job(unit, cfg, reinit=n == 0, **inputs)
        trace.append((ctl, out))
    events = [sorted(out["events"]) for _, out in trace]
    marked = [(n, names) for n, names in enumerate(events) if names]
    last = held[-1]
    check(marked == [(8, ["LOCK"]), (last, ["ALIAS"]), (last + 8, ["LOCK"]), (925, ["ALIAS"]),
                     (933, ["LOCK"])], f"edge and limit events {marked}")
    check([trace[n][1]["state"] for n in (last, 925)] == [R.ST_SETTLE] * 2, "no SETTLE after ALIAS")
    centres = [(n, ctl["centre"]) for n, (ctl, _) in enumerate(trace) if ctl["centre_load"]]
    check(centres == [(3, 300), (last + 3, 364), (928, 300)], f"centres after ALIAS {centres}")
    check(trace[last][1]["attempts"] == 1 and trace[925][1]["attempts"] == 1,
          "ALIAS in qualified TRACK not a failed attempt")

    # A coarse estimate that stays beyond the window from the carrier, so that the flag never
    # drops, moves the window through the search once the run reaches PIN_RUN
    cfg = R.recovery_cfg(settle=2, dwell=2, timeout=0, freq_step=64)
    unit = R.Recovery()
    centres, alias = [], []
    for n in range(540):
        ctl, out = recovery_job(unit, cfg, reinit=n == 0, coarse_freq=300, loop_freq=309,
                                pinned=True)
        centres += [ctl["centre"]] if ctl["centre_load"] else []
        alias += [n] if "ALIAS" in out["events"] else []
    check(centres[:6] == [300, 364, 236, 428, 172, 556], f"centres of pinned attempts {centres}")

    # The first failure is in NARROW and goes through SETTLE, the ACQ ones move straight on
    check(alias[:3] == [R.PIN_RUN - 1, R.PIN_RUN + 3, R.PIN_RUN + 5],
          f"pinned attempts failed on jobs {alias[:3]}")

    # A window of a cross constellation that misses diagonal lock for 4 x DWELL ACQ jobs loads
    # the next offset on the next job, about the estimate of the last SETTLE job, with no SETTLE
    # and no relock. With no R3_FREQ given the first offset is +df.
    cfg = R.recovery_cfg(settle=2, dwell=3, timeout=1000, freq_step=64)
    unit = R.Recovery()
    trace = []
    for n in range(32):
        coarse = 300 if unit.state == R.ST_SETTLE else 900 + n
        trace.append(recovery_job(unit, cfg, reinit=n == 0, mod=2, coarse_freq=coarse,
                                  loop_freq=(n % 2) << 29))
    loads = [(n, ctl["centre"]) for n, (ctl, _) in enumerate(trace) if ctl["centre_load"]]
    check(loads == [(3, 300), (15, 364), (27, 236)], f"centres of missed windows {loads}")
    check(all(ctl["state"] == R.ST_ACQ for ctl, _ in trace[3:]), "a missed window went to SETTLE")
    check([out["attempts"] for _, out in trace[13:16]] == [0, 1, 1] and trace[-1][1]["attempts"] == 2
          and trace[-1][1]["relocks"] == 0, "missed windows counted wrongly")

    # With R3_FREQ the first two windows after the estimate take R3_FREQ of the job that ends the
    # window before, except that on 32- and 128-QAM the second takes LOOP_FREQ of that job
    for mod in (2, 4):
        unit = R.Recovery()
        trace = []
        for n in range(32):
            coarse = 300 if unit.state == R.ST_SETTLE else 900 + n
            trace.append(recovery_job(unit, cfg, reinit=n == 0, mod=mod, coarse_freq=coarse,
                                      r3_freq=5000 + n, loop_freq=7000 + 2 * n + ((n % 2) << 29)))
        loads = [(n, ctl["centre"]) for n, (ctl, _) in enumerate(trace) if ctl["centre_load"]]
        check(loads == [(3, 300), (15, 5014), (27, 7000 + 2 * 26)],
              f"centres of missed windows with R3_FREQ on modulation {mod}: {loads}")

    # On 512-QAM both take the average of R3_FREQ as that job reads it. The average is R3_FREQ
    # up to the first ACQ job (job 3) and then moves 1/4096 of the way a job, rounded down.
    unit = R.Recovery()
    trace = []
    average = {}
    for n in range(32):
        r3 = 5000 + (n << 20)
        average[n] = r3 if n <= 3 else average[n - 1] + ((r3 - average[n - 1]) >> 12)
        coarse = 300 if unit.state == R.ST_SETTLE else 900 + n
        trace.append(recovery_job(unit, cfg, reinit=n == 0, mod=6, coarse_freq=coarse,
                                  r3_freq=r3, loop_freq=7000 + 2 * n + ((n % 2) << 29)))
    loads = [(n, ctl["centre"]) for n, (ctl, _) in enumerate(trace) if ctl["centre_load"]]
    check(loads == [(3, 300), (15, average[13]), (27, average[25])] and
          average[13] != 5000 + (13 << 20) and average[25] != average[13],
          f"centres of missed windows on 512-QAM: {loads}")

    # A pending centre load survives a loss of signal during SETTLE
    cfg = R.recovery_cfg(settle=4, dwell=100, timeout=0)
    unit = R.Recovery()
    loads = []
    for n in range(20):
        ctl, out = recovery_job(unit, cfg, pair={"los": 2 <= n < 5}, reinit=n == 0, coarse_freq=n)
        loads += [(n, ctl["centre"])] if ctl["centre_load"] else []
    check(loads == [(10, 9)], f"centre loads after LOS in SETTLE {loads}")

    # A phase hit keeps the frequency unless the coarse estimate has moved beyond FREQ_STEP
    for apart, want in ((64, []), (-65, [(12, 5000 - 65)])):
        cfg = R.recovery_cfg(settle=2, dwell=2, timeout=0, freq_step=64)
        unit = R.Recovery()
        loads = []
        for n in range(20):
            coarse = 5000 + (apart if n >= 10 else 0)
            ctl, out = recovery_job(unit, cfg, reinit=n == 0, coarse_freq=coarse, loop_freq=5000,
                                    lock_pass=True, phase_hit=n == 9)
            loads += [(n, ctl["centre"])] if ctl["centre_load"] and n > 3 else []
        check(loads == want, f"centre loads after a phase hit, estimate {apart} away: {loads}")

    # The kept taps run a phase hit's attempt, and CMA follows when that attempt times out
    cfg = R.recovery_cfg(settle=1, dwell=2, timeout=6, freq_step=64)
    unit = R.Recovery()
    modes = []
    for n in range(30):
        ctl, out = recovery_job(unit, cfg, reinit=n == 0, lock_pass=n < 10, phase_hit=n == 9,
                                loop_freq=(n % 2) << 24 if n > 9 else 0)
        modes.append((R.STATE_NAMES[ctl["state"]], ctl["eq_mode"]))
    failed = next(n for n, (state, mode) in enumerate(modes) if n > 10 and state == "SETTLE" and
                  mode == eq.EQ_CMA)
    check(modes[10:12] == [("SETTLE", eq.EQ_FREEZE), ("ACQ", eq.EQ_FREEZE)] and
          all(mode == eq.EQ_FREEZE for state, mode in modes[10:failed]) and
          modes[failed + 1] == ("ACQ", eq.EQ_CMA),
          f"equalizer modes around a failed kept attempt {modes[8:]}")

    # Starvation in ACQ is a failed attempt and selects the default tau until INIT
    cfg = R.recovery_cfg(settle=1, dwell=100, timeout=0, freq_step=8)
    unit = R.Recovery()
    for n in range(4):
        ctl, out = recovery_job(unit, cfg, reinit=n == 0, starvation=n == 3)
    check(out["state"] == R.ST_SETTLE and out["attempts"] == 1 and "STARVATION" in out["events"],
          "starvation is not a failed attempt")
    ctl, out = recovery_job(unit, cfg)
    check(ctl["tau_default"], "default tau not selected after starvation")

    # A sample parity flag restarts the sample side, which lands on the flagged pair
    ctl, out = recovery_job(unit, cfg, icount=250, pair={"sparity": True})
    check(out["state"] == R.ST_RESTART and out["command"] == restart_command(10, False),
          f"sample-side restart {out['command']}")
    ctl, out = recovery_job(unit, cfg, pair={"restart": True})
    check(out["state"] == R.ST_SETTLE and ctl["tau_default"], "sample-side restart did not land")

    # A lock window that fails in TRACK is a loss of lock, whatever the MER says
    cfg = R.recovery_cfg(settle=1, dwell=2, timeout=0, freq_step=8)
    unit = R.Recovery()
    states = []
    for n in range(12):
        ctl, out = recovery_job(unit, cfg, reinit=n == 0, lock_pass=n == 5, lock_fail=n == 9)
        states.append(out["state"])
    check(states[:10] == [S, A, A, N, N, T, T, T, T, S], f"lock pass and fail {states}")
    check(unit.attempts == 1, f"a failed lock window is not a failed attempt: {unit.attempts}")

    # An expired timer waits for a job that can act on it
    cfg = R.recovery_cfg(settle=1, dwell=1, timeout=4, freq_step=8)
    unit = R.Recovery()
    trace = []
    for n in range(9):
        ctl, out = recovery_job(unit, cfg, reinit=n == 0, mer_ok=False, lock_pass=n == 5)
        trace.append(out)
    states = [out["state"] for out in trace]
    check(states == [S, A, N, N, N, T, S, A, N], f"timeout held over a move to TRACK {states}")
    check(trace[6]["attempts"] == 1, f"held timeout not acted on: {trace[6]['attempts']} attempts")

    # Parity in the controller's own words, in TRACK and in a full RESTART
    cfg = R.recovery_cfg(settle=1, dwell=1, timeout=(5 << 28) | 50, freq_step=8)
    for word in ("control_parity", "history_parity"):
        unit = R.Recovery()
        for n in range(30):
            ctl, out = recovery_job(unit, cfg, reinit=n == 0, lock_pass=True, mer_loss=n in (8, 12))
        counters = (out["attempts"], out["relocks"])
        icount = unit.next_icount
        ctl = unit.control(parity=word == "control_parity")
        out = unit.decide({"icount": icount, "gap": False, "los": False, "sparity": False,
                           "restart": False}, dict(QUIET, **{word: True}), cfg)
        unit.next_icount = icount + 2
        kept = (out["attempts"], out["relocks"]) == counters
        check("SYMBOL_PARITY" in out["events"] and out["invalidate"] and not out["valid"]
              and out["state"] == R.ST_RESTART, f"{word} in TRACK: {out['events']}")
        check(counters[1] > 0 and kept == (word == "control_parity"),
              f"{word}: counters {counters} before, {out['attempts']}, {out['relocks']} after")
        if word == "control_parity":
            check(ctl["state"] == R.ST_INIT and ctl["freeze"] and not ctl["centre_load"],
                  f"control of the job after a bad control word {ctl}")
            check(out["command"] == restart_command(icount + 16, True),
                  f"{word} in TRACK sent {out['command']}")
        else:
            # A bad history word reads as a command just sent, so the full restart waits 8 jobs
            sent = [out["command"]] + [recovery_job(unit, cfg)[1]["command"] for _ in range(8)]
            check(sent == [None] * 8 + [restart_command(icount + 32, True)],
                  f"{word} in TRACK sent {sent}")
        icount = unit.next_icount
        sent = [recovery_job(unit, cfg, **{word: True})[1]]
        sent += [recovery_job(unit, cfg)[1] for _ in range(8)]
        want = [None] * 9 if word == "control_parity" else [None] * 8 + [restart_command(icount + 32, True)]
        check([out["command"] for out in sent] == want and sent[0]["state"] == R.ST_RESTART,
              f"{word} in a full RESTART: {[out['command'] for out in sent]}")

    # A restart that never lands is sent again on the 64th job in RESTART
    for full in (False, True):
        cfg = R.recovery_cfg(settle=1, dwell=1, timeout=(1 << 28) | 3 if full else 0)
        unit = R.Recovery()
        commands = []
        for n in range(200):
            runaway = not full and n == 3
            ctl, out = recovery_job(unit, cfg, icount=2 * n % 256, reinit=n == 0, mer_ok=False,
                                    runaway=runaway, pair={"restart": n == 190})
            if out["command"] and n < 190:
                commands.append((n, out["command"]))
            if n == 189:
                waiting = out["state"]
            if n == 190:
                landed = out["state"]
        first = commands[0][0] if commands else 0
        expected = [(first + 64 * k, restart_command(2 * (first + 64 * k) + 16, full))
                    for k in range(3)]
        check(commands == expected, f"restart sent again (full {full}): {commands}")
        check(waiting == R.ST_RESTART and landed == (R.ST_INIT if full else R.ST_SETTLE),
              f"late landing (full {full}) leaves {landed}")


# LEVEL STEP

def tone_job(unit, n, amplitude, owed=2, los=False, repeat=False, track=False, agc_track=0,
             level_step=agc.LEVEL_STEP_RESET, reinit=False):
    angle = 2 * math.pi * n / 7
    x_i, x_q = round(amplitude * math.cos(angle)), round(amplitude * math.sin(angle))
    unit.step(x_i, x_q, 5, TONE_LOOP, repeat=repeat, los=los, reinit=reinit, track=track,
              agc_track=agc_track, owed=owed, level_step=level_step)
    return unit.step_out


TONE_LOOP = 0xAFFF  # AGC shift 10, so the detector arms at an age of 2^12, the others 15, no gear
ARMED = 1 << 12


def test_level_step():
    # A 256-QAM tone at the target (p_n 339, bounds 135 and 680), two interpolants a
    # job, so jobs 32m + 31 end the blocks. The block ending on job B + 31 is the
    # first whose age has reached 2^12. A step on job B + 100 leaves blocks B + 96 to
    # B + 127 and B + 128 to B + 159 outside the ratio, the second detects on job
    # B + 159, and job B + 160 carries the flag.
    level, base = 417, ARMED
    for factor in (0.5, 2.0):
        unit = agc.Agc()
        flags, ages = [], {}
        for n in range(base + 800):
            amplitude = level * (factor if n >= base + 100 else 1)
            if tone_job(unit, n, amplitude, reinit=n == 0):
                flags.append(n - base)
            ages[n - base] = unit.age
        check(flags == [160], f"level step x{factor}: flags on jobs B + {flags}, expected [160]")
        check(ages[158] == base + 159 and ages[159] == 0 and ages[160] == 1,
              f"level step x{factor}: ages {ages[158]}, {ages[159]}, {ages[160]}")

    # Not armed before the age: the same step 1,000 jobs after the reinit
    unit = agc.Agc()
    flags = [n for n in range(2000) if tone_job(unit, n, level * (0.5 if n >= 1000 else 1),
                                                  reinit=n == 0)]
    check(flags == [] and not unit.armed, f"step before the detector armed: flags {flags}")

    # Block ends from the running sum of owed interpolants, with repeat jobs that
    # leave the age as it is
    owed = [2, 2, 1, 0, 2, 1]
    total = base * 2
    cumulative = np.cumsum([owed[n % 6] for n in range(total)])
    ends = [n for n in range(1, total) if cumulative[n] // 64 > cumulative[n - 1] // 64]
    ages = np.concatenate(([0], np.cumsum([owed[n % 6] != 0 or n == 0 for n in range(total)])))
    arming = next(k for k, end in enumerate(ends) if ages[end] >= ARMED)
    first = ends[arming + 1] + 1  # a step on the first job of the block after the arming one
    unit = agc.Agc()
    flags = []
    for n in range(ends[arming + 6]):
        amplitude = level * (2 if n >= first else 1)
        if tone_job(unit, n, amplitude, owed=owed[n % 6], repeat=owed[n % 6] == 0 and n > 0,
                    reinit=n == 0):
            flags.append(n)
    check(flags == [ends[arming + 3] + 1],
          f"level step with owed {owed}: flags {flags}, expected [{ends[arming + 3] + 1}]")

    # The detector stays off with COUNT 0, and a LOS job drops the pending flag and the block
    for level_step, los_job, want in ((0x00006680, None, []), (agc.LEVEL_STEP_RESET, 160, []),
                                      (agc.LEVEL_STEP_RESET, 120, [])):
        unit = agc.Agc()
        flags = []
        for n in range(base + 400):
            amplitude = level * (0.5 if n >= base + 100 else 1)
            if tone_job(unit, n, amplitude, los=n == base + (los_job or -base - 1),
                        level_step=level_step, reinit=n == 0):
                flags.append(n - base)
        check(flags == want, f"LEVEL_STEP 0x{level_step:08x}, LOS on job B + {los_job}: flags {flags}")
        if los_job == 120:
            check(not unit.armed, "a LOS job left the detector armed")

    # A channel starting 6 dB low converges into the ratio unflagged
    unit = agc.Agc()
    flags = [n for n in range(base + 400) if tone_job(unit, n, level / 2, reinit=n == 0)]
    check(flags == [] and unit.armed, f"channel outside the ratio from the start: flags {flags}")

    # After a step the tracking bit is ignored until a job arrives without it
    agc_track = 0x0C0C0C0C
    held, plain = agc.Agc(), None
    for n in range(base + 400):
        amplitude = level * (0.5 if n >= base + 100 else 1)
        if n == base + 161:
            plain = copy.deepcopy(held)
        tone_job(held, n, amplitude, track=n != base + 200, agc_track=agc_track, reinit=n == 0)
        if plain is not None and n >= base + 161:
            tone_job(plain, n, amplitude)
        if n == base + 199:
            check((held.gain, held.iq_gain, held.dc_i) == (plain.gain, plain.iq_gain, plain.dc_i),
                  "jobs with the tracking bit after a step did not run at the programmed shifts")
    check(held.gain != plain.gain, "the tracking bit was still ignored after a job without it")


def step_inputs(n, events):
    return {name: n in jobs for name, jobs in events.items()}


@dwell_alone
def test_step_recovery():
    R = recovery
    S, A, N, T = R.ST_SETTLE, R.ST_ACQ, R.ST_NARROW, R.ST_TRACK

    def to_track(unit, cfg, jobs=40):
        """INIT to qualified TRACK on a steady loop frequency, lock pass on the 2nd NARROW job."""
        narrow = 0
        for n in range(jobs):
            narrow = narrow + 1 if unit.state == N else 0
            ctl, out = recovery_job(unit, cfg, reinit=n == 0, coarse_freq=500, loop_freq=500,
                                    lock_pass=narrow == 2)
            if out["events"] == {"LOCK"}:
                return n
        return None

    # A step in TRACK: SETTLE with the frequency and the equalizer kept, one relock
    cfg = R.recovery_cfg(settle=5, dwell=3, timeout=(3 << 28) | (2 << 24) | 50, freq_step=100)
    unit = R.Recovery()
    check(to_track(unit, cfg) is not None, "no qualified lock before the step")
    ctl, out = recovery_job(unit, cfg, pair={"step": True})
    check(out["state"] == S and out["events"] == {"LEVEL_STEP"} and out["invalidate"]
          and not out["valid"] and out["relocks"] == 1 and out["attempts"] == 0,
          f"step in TRACK: {out['state']} {out['events']} relocks {out['relocks']}")
    trace = [recovery_job(unit, cfg, coarse_freq=560, loop_freq=500, lock_pass=n == 9)
             for n in range(14)]
    states = [out["state"] for _, out in trace]
    modes = [ctl["eq_mode"] for ctl, _ in trace]
    check(states[:9] == [S] * 4 + [A] * 3 + [N] * 2 and T in states[9:],
          f"after a step in TRACK: states {states}")
    check(modes[:9] == [eq.EQ_FREEZE] * 9 and modes[10] == eq.EQ_DD,
          f"equalizer kept after a step in TRACK: modes {modes}")
    check(not any(ctl["centre_load"] for ctl, _ in trace), "a step in TRACK loaded a centre")

    # Taps that reached TRACK without a qualified lock are not kept
    cfg_short = R.recovery_cfg(settle=2, dwell=3, timeout=0)
    fresh = R.Recovery()
    states = []
    for n in range(12):
        ctl, out = recovery_job(fresh, cfg_short, reinit=n == 0, mer_ok=False,
                                lock_pass=fresh.state == N, lock_fail=n == 10)
        states.append(out["state"])
    ctl, out = recovery_job(fresh, cfg_short)
    check(T in states and ctl["state"] == S and ctl["eq_mode"] == eq.EQ_CMA
          and out["attempts"] == 1,
          f"unqualified TRACK left the taps kept: states {states}, mode {ctl['eq_mode']}")

    # Kept taps that miss diagonal lock for 4 x DWELL ACQ jobs give way to CMA, not a failure
    retry = R.Recovery()
    to_track(retry, cfg)
    recovery_job(retry, cfg, coarse_freq=500, loop_freq=500, phase_hit=True)
    trace = [recovery_job(retry, cfg, coarse_freq=500, loop_freq=500 + (n % 2 << 29))
             for n in range(24)]
    states = [out["state"] for _, out in trace]
    modes = [ctl["eq_mode"] for ctl, _ in trace]
    check(states[:21] == [S] * 4 + [A] * 12 + [S] * 5 and
          all(out["attempts"] == 0 and not out["events"] for _, out in trace),
          f"kept ACQ past 4 x DWELL: states {states}")
    check(modes[:17] == [eq.EQ_FREEZE] * 17 and modes[17:] == [eq.EQ_CMA] * 7,
          f"kept ACQ past 4 x DWELL: modes {modes}")

    # Divergence resets the equalizer, so the next re-acquisition runs CMA
    ctl, out = recovery_job(unit, cfg, diverge=True)
    ctl, out = recovery_job(unit, cfg)
    check(ctl["state"] == S and ctl["eq_mode"] == eq.EQ_CMA, f"after divergence: {ctl}")

    # A step in ACQ starts the attempt again: no failed attempt, no new centre, the same timeout
    cfg = R.recovery_cfg(settle=4, dwell=1000, timeout=(2 << 24) | 10, freq_step=100)
    unit = R.Recovery()
    trace = []
    for n in range(60):
        # The loop is held near the estimate in SETTLE, so the kept centre is not stale
        loop_freq = 300 if unit.state == S else 7 * n * 2**23
        ctl, out = recovery_job(unit, cfg, reinit=n == 0, coarse_freq=300, loop_freq=loop_freq,
                                pair={"step": n == 8})
        trace.append((ctl, out))
    states = [out["state"] for _, out in trace]
    loads = [(n, ctl["centre"]) for n, (ctl, _) in enumerate(trace[:40]) if ctl["centre_load"]]
    check(states[:24] == [S] * 4 + [A] * 4 + [S] * 4 + [A] * 10 + [S] * 2,
          f"step in ACQ: states {states[:24]}")
    check(loads == [(5, 300), (27, 400)], f"step in ACQ: centre loads {loads}")
    check(trace[8][1]["relocks"] == 1 and trace[21][1]["attempts"] == 0
          and trace[22][1]["attempts"] == 1, "step in ACQ counted as a failed attempt")
    check(all(ctl["eq_mode"] == eq.EQ_CMA for ctl, _ in trace[1:]),
          "an equalizer that never ran DD is frozen")

    # A step in SETTLE starts the count over and keeps the pending centre load
    cfg = R.recovery_cfg(settle=4, dwell=1000, timeout=0, freq_step=100)
    unit = R.Recovery()
    trace = [recovery_job(unit, cfg, reinit=n == 0, coarse_freq=n, pair={"step": n == 2})
             for n in range(12)]
    states = [out["state"] for _, out in trace]
    loads = [(n, ctl["centre"]) for n, (ctl, _) in enumerate(trace) if ctl["centre_load"]]
    check(states == [S] * 6 + [A] * 6 and loads == [(7, 6)] and trace[2][1]["relocks"] == 0,
          f"step in SETTLE: states {states}, loads {loads}")

    # HOLD and RESTART raise the event and do not move
    for pair, state in (({"los": True}, R.ST_HOLD), ({"sparity": True}, R.ST_RESTART)):
        unit = R.Recovery()
        to_track(unit, R.recovery_cfg(settle=5, dwell=3, timeout=0))
        recovery_job(unit, cfg, pair=pair)
        ctl, out = recovery_job(unit, cfg, pair=dict(pair, step=True, sparity=False))
        check(out["state"] == state and "LEVEL_STEP" in out["events"],
              f"step in {R.STATE_NAMES[state]}: {R.STATE_NAMES[out['state']]} {out['events']}")

    # A loss of lock within 64 records before a step joins it
    # The missed-window rule would end the later attempts of the long gap, so it runs DWELL 20
    for settle, gap in [(100, k) for k in range(1, 71)] + [(3, 10), (3, 66)]:
        dwell = 20 if gap == 66 and settle == 3 else 3
        cfg = R.recovery_cfg(settle=settle, dwell=dwell, timeout=(3 << 28) | (2 << 24) | 1000,
                             freq_step=100)
        unit = R.Recovery()
        to_track(unit, dict(cfg, settle=5, dwell=3))
        ctl, out = recovery_job(unit, cfg, mer_loss=True)
        failed = (out["attempts"], unit.position, unit.doublings, unit.timeout, out["relocks"])
        check(failed == (1, 1, 1, 2000, 1) and unit.merge == 64,
              f"loss of lock before the step: {failed}, merge {unit.merge}")
        for n in range(gap - 1):
            ctl, out = recovery_job(unit, cfg, loop_freq=5 * n * 2**23, coarse_freq=40)
        # The kept attempt after the loss may already have restarted with CMA
        before, prior = out["state"], out["relocks"]
        ctl, out = recovery_job(unit, cfg, pair={"step": True}, coarse_freq=40)
        merged = gap <= 64
        want = (0, 0, 0, 1000) if merged else (1, 1, 1, 2000)
        seen = (out["attempts"], unit.position, unit.doublings, unit.timeout)
        relocks = prior + int(before != S and not merged)
        check(seen == want and out["relocks"] == relocks and out["state"] == S and unit.merge == 0,
              f"step {gap} jobs after a loss of lock, SETTLE {settle}: {seen}, relocks "
              f"{out['relocks']}, expected {want} and {relocks}")
        loads = []
        for n in range(settle + 2):
            ctl, out = recovery_job(unit, cfg, coarse_freq=40)
            loads += [ctl["centre"]] if ctl["centre_load"] else []
        # A short SETTLE has loaded the stepped centre before the step
        want = [140] if not merged and settle == 100 else []
        check(loads == want, f"step {gap} jobs after a loss of lock: loads {loads}")

    # An escalated loss of lock is not joined
    cfg = R.recovery_cfg(settle=5, dwell=3, timeout=(1 << 28) | 1000, freq_step=100)
    unit = R.Recovery()
    to_track(unit, cfg)
    ctl, out = recovery_job(unit, cfg, mer_loss=True)
    ctl, out = recovery_job(unit, cfg, pair={"step": True})
    check(out["state"] == R.ST_RESTART and unit.merge == 0 and out["restarts"] == 1,
          f"step after an escalated loss of lock: {R.STATE_NAMES[out['state']]}")


# TRACKING COMMANDS

def run_jobs(scheduler, count, commands=()):
    """Issues count jobs, popping on each that owes no repeat.

    A command (job, kind, lead) names the T/2 count lead samples ahead of the
    count at its job.
    """
    jobs, named = [], []
    pending = sorted(commands)
    while len(jobs) < count:
        while pending and pending[0][0] == len(jobs):
            _, kind, lead = pending.pop(0)
            named.append((scheduler.t2_count + lead, kind))
            scheduler.request(kind, scheduler.t2_count + lead)
        jobs.append(scheduler.issue(None if scheduler.owes else {}))
    return jobs, named


def landings(jobs):
    return [(job["t2_count"], job["landed"]) for job in jobs if job["landed"] is not None]


def test_tracking():
    R = recovery
    on, off, restart = sched.CMD_TRACK_ON, sched.CMD_TRACK_OFF, sched.CMD_RESTART

    # Landing at the named count, the bit carried from the landing job on
    unit = sched.SampleScheduler(0, round(2**28 * 2 * 14 / (4 * 5.0)))
    jobs, named = run_jobs(unit, 400, [(10, on, 16), (150, off, 17), (300, on, 16), (302, restart, 16)])
    check(landings(jobs) == [named[0], named[1], named[3]], f"landings {landings(jobs)} of {named}")
    first_on = next(n for n, job in enumerate(jobs) if job["track"])
    first_off = next(n for n, job in enumerate(jobs) if n > first_on and not job["track"])
    check(jobs[first_on]["t2_count"] == landings(jobs)[0][0] and not jobs[first_on]["restart"]
          and not jobs[first_on]["reinit"], "track on does not land alone at its count")
    check(jobs[first_off]["t2_count"] == landings(jobs)[1][0]
          and all(job["track"] for job in jobs[first_on:first_off]),
          "track off does not land at its count")
    late = [n for n, job in enumerate(jobs) if job["restart"]]
    check(len(late) == 1 and not any(job["track"] for job in jobs[first_off:]),
          "a restart did not replace the pending track on")

    # Slot rules: newer tracking change wins, restart wins over both, earlier restart wins
    unit = sched.SampleScheduler(1, round(2**28 * 14 / (4 * 3.6)))
    jobs, named = run_jobs(unit, 300, [(5, on, 14), (8, off, 16), (60, restart, 16), (62, on, 16),
                                       (64, restart, 16), (150, on, 16), (152, on, 16)])
    check(landings(jobs) == [named[1], named[2], named[6]], f"slot rules {landings(jobs)} of {named}")
    check(jobs[-1]["track"], "the newer track on did not land")

    # The job carries the bit; the AGC takes the TRACK shifts and the timing loop its lock gear,
    # so a channel tracking from its first T/2 sample matches one whose programmed shifts
    # and gains are the TRACK ones
    plan, inc = gen_case.rate_words(5e6)
    signal, _, _ = gen_case.synthesize(5e6, 5, 6000, offset=3e3, drift_ppm=60, esn0=32, seed=4)
    samples, _ = gen_case.quantize(signal[:20000])
    tracking = samplepath.SamplePath(plan, inc, 5, agc_loop=0x4CDEF, timing_loop=0x02589065,
                                     agc_track=0x0C0D0E0F)
    tracking.sched.request(on, 0)
    fixed = samplepath.SamplePath(plan, inc, 5, agc_loop=0xCDEF, timing_loop=0x02581408)
    tracking.run(samples)
    fixed.run(samples)
    same = [(a["i"], a["q"], a["tsnap"]) == (b["i"], b["q"], b["tsnap"])
            for a, b in zip(tracking.outputs, fixed.outputs)]
    check(len(tracking.outputs) > 7000 and all(same),
          f"TRACK shifts and lock gear: {same.count(False)} of {len(same)} T/2 samples differ")
    plain = samplepath.SamplePath(plan, inc, 5, agc_loop=0x4CDEF, timing_loop=0x02589065,
                                  agc_track=0x0C0D0E0F)
    plain.run(samples)
    check(any(a["i"] != b["i"] for a, b in zip(plain.outputs, fixed.outputs)),
          "the TRACK shifts are not seen in the run")

    # Shifts above 22 act as 22, and the age still counts in TRACK
    a, b = agc.Agc(), agc.Agc()
    rng = np.random.default_rng(9)
    for x_i, x_q in rng.integers(-800, 800, size=(3000, 2)):
        out_a = a.step(int(x_i), int(x_q), 5, 0x4CEEE, track=True, agc_track=0x1F1F1F1F)
        out_b = b.step(int(x_i), int(x_q), 5, 0x4CEEE, track=True, agc_track=0x16161616)
        check(out_a == out_b, "AGC_TRACK fields above 22 do not act as 22")
    check(a.age == 3000, f"age {a.age} after 3000 tracking samples")

    # Recovery: track on entering TRACK, track off leaving it, none on a restart or an add
    cfg = R.recovery_cfg(settle=1, dwell=2, timeout=0, freq_step=8)
    cases = {"lock_fail": ({"lock_fail": True}, {}, off), "los": ({}, {"los": True}, off),
             "sparity": ({}, {"sparity": True}, restart), "runaway": ({"runaway": True}, {}, restart)}
    # A command requested less than 8 jobs after track on waits for the job whose count
    # is the track on's count, job 13 here, across the wrap of the count
    for name, (inputs, flags, kind) in cases.items():
        for strike_job in (6, 8, 12, 13, 14):
            unit = R.Recovery()
            sent = []
            for n in range(20):
                strike = n == strike_job
                ctl, out = recovery_job(unit, cfg, icount=(2 * n + 250) % 256, reinit=n == 0,
                                        lock_pass=n == 5, pair=flags if strike else None,
                                        **(inputs if strike else {}))
                if out["command"]:
                    sent.append((n, out["command"]))
            job = max(strike_job, 13)
            want = [(5, {"kind": on, "count": (10 + 250 + 16) % 256, "full": False}),
                    (job, {"kind": kind, "count": (2 * job + 250 + 16) % 256, "full": False})]
            check(sent == want, f"commands around TRACK for {name} on job {strike_job}: {sent}")
    unit = R.Recovery()
    for n in range(8):
        recovery_job(unit, cfg, reinit=n == 0, lock_pass=n == 5)
    check(unit.state == R.ST_TRACK, "not in TRACK before the add")
    ctl, out = recovery_job(unit, cfg, reinit=True)
    check(out["command"] is None, f"an add in TRACK sent {out['command']}")


# COMMAND SPACING

def command_run(unit, cfg, jobs, strikes, start=0):
    """Runs jobs with the events of strikes (job: (inputs, pair, reinit)), returns the commands sent."""
    sent = []
    for n in range(start, start + jobs):
        inputs, pair, reinit = strikes.get(n, ({}, None, False))
        ctl, out = recovery_job(unit, cfg, icount=(2 * n + 240) % 256, pair=pair,
                                reinit=reinit or n == 0, **inputs)
        if out["command"]:
            command = out["command"]
            sent.append((n, command["kind"], command["full"], command["count"]))
    return sent


def test_spacing():
    R = recovery
    on, off, restart = sched.CMD_TRACK_ON, sched.CMD_TRACK_OFF, sched.CMD_RESTART
    HR, HF, HON, HOFF = R.HELD_RESTART, R.HELD_FULL, R.HELD_TRACK_ON, R.HELD_TRACK_OFF

    def count(n):
        return (2 * n + 240 + 16) % 256

    # Merge of a request with the held command, (held, request): held after
    table = {
        (None, None): None, (None, HR): HR, (None, HF): HF, (None, HON): HON, (None, HOFF): HOFF,
        (HR, None): HR, (HR, HR): HR, (HR, HF): HF, (HR, HON): HR, (HR, HOFF): HR,
        (HF, None): HF, (HF, HR): HF, (HF, HF): HF, (HF, HON): HF, (HF, HOFF): HF,
        (HON, None): HON, (HON, HR): HR, (HON, HF): HF, (HON, HON): HON, (HON, HOFF): HOFF,
        (HOFF, None): HOFF, (HOFF, HR): HR, (HOFF, HF): HF, (HOFF, HON): HON, (HOFF, HOFF): HOFF,
    }
    kinds = {HR: (restart, False), HF: (restart, True), HON: (on, False), HOFF: (off, False)}
    for (held, request), want in table.items():
        unit = R.Recovery()
        unit.sent, unit.landing, unit.held = True, 40, held
        command = unit.space({"icount": 38}, request, R.ST_TRACK)
        check(command is None and unit.held == want and unit.sent,
              f"held {held}, request {request}: held {unit.held}, sent {command}")
        command = unit.space({"icount": 40}, None, R.ST_TRACK)
        check(unit.held is None and unit.sent == (want is not None) and (
              command is None if want is None else unit.landing == 56 and
              (command["kind"], command["full"], command["count"]) == kinds[want] + (56,)),
              f"held {held}, request {request}: sent {command} on the clearing job")
        # The flagged pair keeps a held track off, and a held track on only into TRACK
        for nxt in (R.ST_TRACK, R.ST_SETTLE):
            unit = R.Recovery()
            unit.sent, unit.landing, unit.held = True, 40, held
            command = unit.space({"icount": 40, "restart": True}, request, nxt)
            kept = held if held == HOFF or (held == HON and nxt == R.ST_TRACK) else None
            want = table[kept, request]
            check(unit.held is None and (command is None if want is None else
                                         (command["kind"], command["full"]) == kinds[want]),
                  f"restart flag with {held} held, {request} requested and next state "
                  f"{R.STATE_NAMES[nxt]}: {command}")

    # Track off held and replaced by track on, sent when the track on's pair is processed
    cfg = R.recovery_cfg(settle=1, dwell=1, timeout=0, freq_step=8)
    unit = R.Recovery()
    strikes = {5: ({"lock_pass": True}, None, False), 7: ({"lock_fail": True}, None, False),
               10: ({"lock_pass": True}, None, False)}
    sent = command_run(unit, cfg, 9, strikes)
    check(sent == [(5, on, False, count(5))] and unit.held == HOFF, f"track off not held: {sent}")
    sent += command_run(unit, cfg, 11, strikes, 9)
    check(sent == [(5, on, False, count(5)), (13, on, False, count(13))],
          f"track off replaced by track on: {sent}")

    # A sample-side restart held behind track on, made full by a symbol parity error,
    # sent on job 13, sent again on the 64th job of the wait, and its landing through INIT
    unit = R.Recovery()
    strikes = {5: ({"lock_pass": True}, None, False), 7: ({"runaway": True}, None, False),
               9: ({"symbol_parity": True}, None, False)}
    sent = command_run(unit, cfg, 12, strikes)
    check(unit.state == R.ST_RESTART and unit.full and unit.held == HF, "restart not held full")
    strikes[90] = ({}, {"restart": True}, True)
    sent += command_run(unit, cfg, 79, strikes, 12)
    check(sent == [(5, on, False, count(5)), (13, restart, True, count(13)),
                   (73, restart, True, count(73))], f"held restart made full: {sent}")
    check(unit.state == R.ST_SETTLE and unit.restarts == 0, "full landing not taken through INIT")

    # A sample-side restart held behind track on is sent on job 13 as it is
    unit = R.Recovery()
    strikes = {5: ({"lock_pass": True}, None, False), 6: ({"runaway": True}, None, False)}
    sent = command_run(unit, cfg, 20, strikes)
    check(sent == [(5, on, False, count(5)), (13, restart, False, count(13))] and not unit.full,
          f"sample-side restart held behind track on: {sent}")

    # A full restart held behind a sample-side restart that was sent, dropped at the landing of
    # the earlier one, which the symbol scheduler marks reinit
    for marked in (True, False):
        unit = R.Recovery()
        strikes = {5: ({"lock_pass": True}, None, False), 14: ({"runaway": True}, None, False),
                   17: ({"symbol_parity": True}, None, False),
                   22: ({}, {"restart": True}, marked)}
        sent = command_run(unit, cfg, 30, strikes)
        check(sent == [(5, on, False, count(5)), (14, restart, False, count(14))]
              and unit.held is None, f"full restart behind a sent one (reinit {marked}): {sent}")
        check(unit.state in (R.ST_SETTLE, R.ST_ACQ, R.ST_NARROW) and not unit.sent,
              f"landing (reinit {marked}) leaves {R.STATE_NAMES[unit.state]}")

    # A bad history word with track off held reads as a command just sent, drops the
    # track off and sends its full restart on the eighth job
    unit = R.Recovery()
    strikes = {5: ({"lock_pass": True}, None, False), 7: ({"lock_fail": True}, None, False),
               9: ({"history_parity": True}, None, False)}
    sent = command_run(unit, cfg, 30, strikes)
    check(sent == [(5, on, False, count(5)), (17, restart, True, count(17))],
          f"bad history word with track off held: {sent}")

    # An add clears the fields, so the next command is sent at once
    unit = R.Recovery()
    strikes = {5: ({"lock_pass": True}, None, False), 7: ({}, None, True),
               10: ({"lock_pass": True}, None, False)}
    sent = command_run(unit, cfg, 12, strikes)
    check(sent == [(5, on, False, count(5)), (10, on, False, count(10))],
          f"commands around an add: {sent}")

    # No command is sent between a command's job and the job with its count
    rng = np.random.default_rng(11)
    for trial in range(40):
        unit = R.Recovery()
        strikes = {}
        for n in rng.choice(400, size=60, replace=False):
            name = rng.choice(["lock_pass", "lock_fail", "runaway", "symbol_parity", "mer_loss",
                               "history_parity", "restart", "los"])
            if name == "restart":
                strikes[int(n)] = ({}, {"restart": True}, bool(rng.integers(2)))
            elif name == "los":
                strikes[int(n)] = ({}, {"los": True}, False)
            else:
                strikes[int(n)] = ({name: True}, None, False)
        sent = command_run(unit, cfg, 400, strikes)
        jobs = [n for n, _, _, _ in sent]
        close = [(a, b) for a, b in zip(jobs, jobs[1:]) if b - a < 8]
        check(not close and len(sent) > 3, f"trial {trial}: commands {close} less than 8 jobs apart")


# MER THRESHOLDS

def test_mer_thr():
    # MER_LOCK = 25 - 3 (8 - log2 M) dB and MER_LOSS 3 dB lower, in UQ8.8
    words = {"cfg": 1, "nco_inc": 0, "tau": 0, "ring_w": 0, "mer_thr": 0, "dwell": 0,
             "timeout": 0, "freq_step": 0, "freq_window": 0, "freq_limit": 0, "scurve_phase": 0,
             "los": 0, "occ": 0}
    for mod in range(8):
        bits = 2 if mod == 0 else mod + 3
        lock, loss = 256 * (25 - 3 * (8 - bits)), 256 * (22 - 3 * (8 - bits))
        for mer_thr, want in ((0, (lock, loss)), (0x1234, (0x1234, loss)),
                              (0x56780000, (lock, 0x5678)), (0x56781234, (0x1234, 0x5678)),
                              (0x00010000, (lock, 1)), (0x00000001, (1, loss))):
            settings = channel_settings(dict(words, cfg=1 | mod << 1, mer_thr=mer_thr))
            seen = (settings["monitor"]["mer_lock"], settings["monitor"]["mer_loss"])
            check(seen == want, f"MER_THR 0x{mer_thr:08x}, modulation {mod}: {seen}, expected {want}")

    # A channel left at 0 runs exactly as one given its modulation's row of the table
    rows = (0x04000700, 0x0A000D00, 0x0D001000, 0x10001300, 0x13001600, 0x16001900, 0x19001C00,
            0x1C001F00)
    for mod, rs in ((0, 5e6), (4, 7e6)):
        plan, inc = gen_case.rate_words(rs)
        signal, _, _ = gen_case.synthesize(rs, mod, 2000, offset=2e3, esn0=30, seed=mod)
        samples, _ = gen_case.quantize(signal[:5000])
        base = dict(words, cfg=1 | mod << 1 | plan << 4, nco_inc=inc, dwell=(64 << 16) | 16,
                    freq_window=2**27, freq_limit=FREQ_LIMIT_RESET)
        runs = []
        for mer_thr in (0, rows[mod]):
            channel = Channel(0, dict(base, mer_thr=mer_thr))
            channel.run(samples)
            runs.append(([pack_record(r) for r in channel.records], channel.status, channel.sticky))
        check(runs[0] == runs[1] and len(runs[0][0]) > 1000,
              f"MER_THR 0 on modulation {mod} differs from the table row")


def test_freq_limit():
    words = {"cfg": 1, "nco_inc": 0, "tau": 0, "ring_w": 0, "mer_thr": 0, "dwell": 0,
             "timeout": 0, "freq_step": 0, "freq_window": 0, "freq_limit": 0, "scurve_phase": 0,
             "los": 0, "occ": 0}

    def converted(freq_limit, nco_inc, plan):
        settings = channel_settings(dict(words, cfg=1 | plan << 4, nco_inc=nco_inc,
                                         freq_limit=freq_limit))
        return settings["carrier"]["freq_limit"]

    # Worked by hand: 6554 x floor(0x16666666 / 2^14) x 2 at 5 Msym/s, and the edges
    check(gen_case.rate_words(5e6) == (0, 0x16666666), "increment at 5 Msym/s")
    check(converted(6554, 0x16666666, 0) == 6554 * 22937 * 2, "350 kHz at 5 Msym/s")
    check(converted(6554, 0, 0) == 0, "limit of a channel with NCO_INC 0")
    check(converted(1, 2**30, 2) == 65535 * 8 and converted(1, 2**32 - 1, 0) == 65535 * 2,
          "increment of 2^30 or more taken as 65535")
    check(converted(0xFFFF, 2**30 - 1, 2) == 2**32 - 1, "saturation at 2^32 - 1")
    check(converted(0x12345, 0x16666666, 0) == 0x2345 * 22937 * 2, "bits above 15 ignored")
    check(converted(100, 0x10000000, 3) == converted(100, 0x10000000, 1) == 100 * 2**14 * 4,
          "rate plan 3 taken as 1")

    # The reset value accepts +-300 kHz at every rate, and the conversion truncates
    # the increment only, so it stays within 2^-14 below 2^14 FREQ_LIMIT Fs / Rs
    for rs in np.linspace(1e6, 7e6, 601):
        plan, inc = gen_case.rate_words(rs)
        limit = converted(FREQ_LIMIT_RESET, inc, plan)
        exact = 2**14 * FREQ_LIMIT_RESET * inc * 2.0 ** (plan - 27)
        hertz = limit * rs / 2**32
        check(hertz >= 300e3 and hertz <= FREQ_LIMIT_RESET * gen_case.FS / 2**18,
              f"reset limit at {rs / 1e6:.3f} Msym/s is {hertz:.0f} Hz")
        check(exact * (1 - 2**-14) < limit <= exact, f"conversion at {rs / 1e6:.3f} Msym/s: "
              f"{limit}, exact {exact:.0f}")


# RECORDS AND HOLD-BACK

def test_output():
    rng = np.random.default_rng(7)

    # Field positions of the interface table
    record = {"eq_i": -1, "eq_q": 2, "dec_i": -31, "dec_q": 31, "err_i": -32768, "err_q": 32767,
              "ch": 21, "valid": 1, "carrier_lock": 0, "timing_lock": 1, "eq_dd": 0, "gap": 1,
              "cycle_slip": 0, "quad_jump": 1}
    word = pack_record(record)
    expected = (0xFFFF | 2 << 16 | 33 << 32 | 31 << 38 | 0x8000 << 44 | 0x7FFF << 60 | 21 << 76
                | 1 << 81 | 1 << 83 | 1 << 85 | 1 << 87)
    check(word == expected, f"packed record {word:024x}, expected {expected:024x}")
    for _ in range(200):
        fields = {name: int(rng.integers(-2**15, 2**15)) for name in ("eq_i", "eq_q", "err_i", "err_q")}
        fields.update({name: int(rng.integers(-32, 32)) for name in ("dec_i", "dec_q")})
        fields["ch"] = int(rng.integers(32))
        fields.update({name: int(rng.integers(2)) for name in
                       ("valid", "carrier_lock", "timing_lock", "eq_dd", "gap", "cycle_slip",
                        "quad_jump")})
        back = unpack_record(pack_record(fields))
        check(back["reserved"] == 0 and all(back[name] == fields[name] for name in fields),
              f"record round trip {fields}")

    # Hold-back against the rule itself: a record leaves valid only when no
    # record from it to HOLD_DEPTH later raised an invalidate, and the last
    # HOLD_DEPTH leave invalid at removal
    for trial in range(20):
        count = int(rng.integers(1, 400))
        records = [{"valid": bool(rng.random() < 0.8), "invalidate": bool(rng.random() < 0.01 * trial)}
                   for _ in range(count)]
        out = hold_back(records)
        for n in range(count):
            window = records[n:n + HOLD_DEPTH + 1]
            want = records[n]["valid"] and not any(r["invalidate"] for r in window) \
                and n < count - HOLD_DEPTH
            check(out[n]["valid"] == want, f"hold-back trial {trial}, record {n}")


# QUALIFICATION FLOOR

def test_floor():
    floor = monitor.QUALIFY_FLOOR
    check(floor == recovery.QUALIFY_FLOOR == 1024, "qualification floors of the units")

    # The monitor's lock bit on TRACK job max(DWELL, 1,024) - 1, kept up to the loss. 128-QAM
    # ends no lock window within the run.
    for dwell in (0, 100, floor - 1, floor, floor + 1, 1500):
        unit = monitor.Monitor()
        cfg = dict(monitor_cfg(4), dwell=dwell)
        qualified = []
        for n in range(2000):
            err = (20, 20) if n < 1600 else (900, 900)
            qualified.append(unit.step((1, 1), err, monitor.ST_TRACK, cfg, 0)["qualified"])
        first = qualified.index(True) if True in qualified else None
        check(first == max(dwell, floor) - 1 and all(qualified[first:1600]),
              f"monitor lock from job {first} at DWELL {dwell}")

    # The controller's normal sequence keeps DWELL ACQ jobs and waits for the floor in TRACK
    R = recovery
    S, A, N, T = R.ST_SETTLE, R.ST_ACQ, R.ST_NARROW, R.ST_TRACK
    for dwell in (3, 1500):
        cfg = R.recovery_cfg(settle=5, dwell=dwell, timeout=0)
        unit = R.Recovery()
        states, valid, lock = [], [], []
        narrow = 0
        for n in range(5 + dwell + 3 + 1600):
            narrow += unit.state == N
            ctl, out = recovery_job(unit, cfg, reinit=n == 0, coarse_freq=1000, loop_freq=5,
                                    lock_pass=narrow == 3)
            states.append(out["state"])
            valid.append(out["valid"])
            lock.append("LOCK" in out["events"])
        entry = 5 + dwell + 3 + 1  # first TRACK job
        want = [S] * 5 + [A] * dwell + [N] * 3
        check(states[:len(want)] == want and all(state == T for state in states[len(want):]),
              f"normal sequence at DWELL {dwell}: {states[:len(want) + 1]}")
        at = entry + max(dwell, floor) - 1
        check(lock.index(True) == at and sum(lock) == 1 and valid == [False] * at +
              [True] * (len(valid) - at), f"lock on job {lock.index(True)} at DWELL {dwell}, "
              f"expected {at}")

    # A job below MER_LOCK starts the count again, and 512-QAM counts from its hand-over
    for mod, miss in ((5, 700), (6, None)):
        cfg = R.recovery_cfg(settle=5, dwell=3, timeout=0)
        unit = R.Recovery()
        lock, track = [], None
        narrow = 0
        for n in range(3000):
            narrow += unit.state == N
            if track is None and unit.state == T:
                track = n
            inputs = dict(mer_ok=track is None or n - track != miss)
            ctl, out = recovery_job(unit, cfg, reinit=n == 0, coarse_freq=1000, loop_freq=5,
                                    mod=mod, lock_pass=narrow == 3, **inputs)
            lock.append("LOCK" in out["events"])
        wait = miss + floor if miss is not None else R.HANDOVER_JOBS + floor - 1
        found = lock.index(True) - track if True in lock else None
        check(found == wait, f"lock {found} TRACK jobs after entry on mod {mod}, expected {wait}")


# MULTIMODULUS PHASE

def mma_reference(v):
    """e_mma of one part, u and the product each rounded half up by 15 bits, as written."""
    u = (v * v - 160694272 + 2**14) >> 15
    u = max(min(u, 32767), -32768)
    e = (v * u + 2**14) >> 15
    return max(min(e, 32767), -32768)


def stored_part(rng, value):
    """A stored tap part whose value at the multipliers is value, with random low bits."""
    return 256 * value + int(rng.integers(0, 256))


def deviated(rng, target, size):
    """A tap at the multipliers whose |re| + |im| distance from target is size."""
    real = int(rng.integers(0, size + 1))
    signs = rng.choice([-1, 1], size=2)
    return target[0] + int(signs[0]) * real, target[1] + int(signs[1]) * (size - real)


def flag_case(rng, turn, size_12, size_10, reference):
    """Stored FFE taps with tap 8 at reference and taps 10 and 12 at the given deviations from
    the start taps turned by turn quarter turns."""
    taps = [(stored_part(rng, int(v)), stored_part(rng, int(v)))
            for v in rng.integers(-2000, 2000, size=eq.TAPS)]
    taps[8] = tuple(stored_part(rng, v) for v in reference)
    for k, size in ((10, size_10), (12, size_12)):
        start = {10: -330, 12: 308}[k]
        target = ((start, 0), (0, start), (-start, 0), (0, -start))[turn]
        taps[k] = tuple(stored_part(rng, v) for v in deviated(rng, target, size))
    return taps


def reference_in(rng, turn):
    """Tap 8 at the multipliers in quadrant turn, the real axis taking |re| = |im|."""
    big = int(rng.integers(1, 2**15 - 1))
    small = int(rng.integers(0, big + 1))
    if turn in (1, 3):
        small = min(small, big - 1)
    kind = rng.integers(4)
    if kind == 0 and turn in (0, 2):
        small = big  # on the diagonal, which belongs to the real axis
    elif kind == 1:
        small = 0
    small *= int(rng.choice([-1, 1]))
    return {0: (big, small), 1: (small, big), 2: (-big, small), 3: (small, -big)}[turn]


def test_mma():
    rng = np.random.default_rng(46)

    # R1 from one axis of 1024-QAM, and the CMA shift of 1024-QAM
    levels = np.arange(-31, 32, 2, dtype=float)
    check(eq.MMA_MODULUS == round(2**18 * (levels ** 4).mean() / (levels ** 2).mean())
          == 160694272, f"R1 {eq.MMA_MODULUS}")
    check(eq.MMA_SHIFT == eq.cma_constants(7)[1] == 15, f"MMA shift {eq.MMA_SHIFT}")

    # The error per part at its corners and at random, against the float product
    corners = [-32768, -32767, -32766, 32767, 32766, 0, 1, -1, 12676, -12676, 12677, 12675,
               16384, -16384, 15872, -15872, 16383, 511, 512, -512, 513, 2**15 - 512]
    values = corners + [int(v) for v in rng.integers(-32768, 32768, size=20000)]
    for v_r, v_i in zip(values, values[1:] + values[:1]):
        e = eq.mma_error((v_r, v_i))
        check(e == (mma_reference(v_r), mma_reference(v_i)), f"e_mma of ({v_r}, {v_i}) is {e}")
        for v, part in ((v_r, e[0]), (v_i, e[1])):
            ideal = v * (v * v - 160694272) / 2**30
            check(abs(part - ideal) <= 1 + abs(v) / 2**16,
                  f"e_mma {part} of {v}, ideal {ideal:.2f}")
    check(eq.mma_error((0, -32768)) == (0, -27864)
          and eq.mma_error((-32768, 32767)) == (-27864, 27861), "e_mma at the ends of the range")
    scales = [(v * v - 160694272 + 2**14) >> 15 for v in (0, -32768, 32767)]
    check(scales == [-4904, 27864, 27862], f"u at 0 and the ends {scales}")

    # Both modes update the taps as a DD job does and keep the DFE, whatever bias_err reads
    for trial in range(300):
        unit = eq.Equalizer()
        mod = 7
        unit.ffe = [tuple(int(v) for v in rng.integers(-2**21, 2**21, size=2)) for _ in range(16)]
        unit.dfe = [tuple(int(v) for v in rng.integers(-2**18, 2**18, size=2)) for _ in range(16)]
        unit.line = [tuple(int(v) for v in rng.integers(-8000, 8000, size=2)) for _ in range(16)]
        unit.decisions = [tuple(int(v) for v in 2 * rng.integers(-16, 16, size=2) + 1)
                          for _ in range(16)]
        unit.newest = (1, -3)
        unit.s = tuple(int(v) for v in rng.integers(-3000, 3000, size=2))
        unit.e_d = tuple(int(v) for v in rng.integers(-3000, 3000, size=2))
        unit.mu_s, unit.mu_d = int(rng.integers(4, 12)), int(rng.integers(4, 12))
        unit.bias = tuple(int(v) for v in rng.integers(-2000, 2000, size=2))
        unit.bias_err = bool(trial % 2)
        unit.fast = int(rng.integers(0, 4096))
        eq_step = int(rng.integers(0, 2**16)) | 0x7000 << 16
        anchor = (0, 31, 9)[trial % 3]
        mid = tuple(int(v) for v in rng.integers(-8000, 8000, size=2))
        ontime = tuple(int(v) for v in rng.integers(-8000, 8000, size=2))
        reference = copy.deepcopy(unit)
        y_dd, _ = reference.filter(mid, ontime, eq.EQ_DD, eq_step, eq_anchor=anchor, mod=mod)
        mode = (eq.EQ_MMA, eq.EQ_GATED_DFE)[trial % 2 == 0]
        y, _ = unit.filter(mid, ontime, mode, eq_step, eq_anchor=anchor, mod=mod)
        check(y == y_dd and unit.ffe == reference.ffe and unit.dfe == reference.dfe
              and unit.bias == reference.bias, f"mode {mode} updates unlike DD")
        check(unit.dfe_output() == reference.dfe_output(), f"mode {mode} DFE output unlike DD")

        # Stored errors and steps
        q = tuple(int(v) for v in rng.integers(-20000, 20000, size=2))
        decision, err = slice_point(q[0], q[1], mod)
        back = unit.back_error(q, err)
        want_back = (mma_reference(q[0]), mma_reference(q[1])) if mode == eq.EQ_MMA else err
        check(back == want_back, f"back error {back} of mode {mode}, expected {want_back}")
        err_ffe = tuple(int(v) for v in rng.integers(-4000, 4000, size=2))
        unit.finish(decision, err, err_ffe, mod, 0)
        c, f, g = eq_step & 15, (eq_step >> 4) & 15 or 7, (eq_step >> 8) & 15 or 8
        if mode == eq.EQ_MMA:
            want = (err_ffe, max(min(c + 4, 15), 0), want_back, 10)
        else:
            power = y[0] ** 2 + y[1] ** 2
            u = max(min((power - 250085376 + 2**14) >> 15, 32767), -32768)
            blind = [max(min((part * u + 2**14) >> 15, 32767), -32768) for part in y]
            gated = tuple(dd if (dd < 0) == (b < 0) else 0 for dd, b in zip(err_ffe, blind))
            want = (gated, max(min(c + 4, 15), 0), err, 10)
        seen = (unit.s, unit.mu_s, unit.e_d, unit.mu_d)
        check(seen == want, f"mode {mode} stores {seen}, expected {want}")
        check(unit.fast == 4095 and not unit.bias_err, f"mode {mode} fast count {unit.fast}, "
              f"bias_err {unit.bias_err}")
        check(unit.mode in eq.DD_MODES, f"mode {mode} without the EQ_DD flag")

    # EQ_GATED_DFE stores the CMA step for the FFE, c + m_c = 8 + 0 on 256-QAM, and shift 10
    # for the DFE while the fast count runs, where v is 2
    unit = eq.Equalizer()
    for job_mode in (eq.EQ_CMA, eq.EQ_DD, eq.EQ_GATED_DFE):
        unit.filter((300, 100), (-200, 50), job_mode, 0x70000068, mod=5)
        unit.back_error((9000, -4000), (-216, 96))
        unit.finish((17, -7), (-216, 96), (10, 20), 5, 0)
        if job_mode == eq.EQ_DD:
            check(unit.mu_d == 9 - eq.DFE_FAST[5] == 7, f"fast DFE step of DD {unit.mu_d}")
    check((unit.mu_s, unit.mu_d, unit.fast) == (8, 10, 4095),
          f"EQ_GATED_DFE after DD stores {(unit.mu_s, unit.mu_d, unit.fast)}")

    # The CMA step of EQ_GATED_DFE at both limits and whatever the DD shift f reads
    for mod, eq_step, want in ((0, 0x70000002, 0), (7, 0x700000FF, 15), (7, 0x70000013, 7),
                               (6, 0x700000F5, 7)):
        unit = eq.Equalizer()
        unit.filter((300, 100), (-200, 50), eq.EQ_GATED_DFE, eq_step, mod=mod)
        unit.back_error((9000, -4000), (-216, 96))
        unit.finish((17, -7), (-216, 96), (10, 20), mod, 0)
        check(unit.mu_s == want, f"EQ_GATED_DFE step {unit.mu_s} on mod {mod} with EQ_STEP "
              f"0x{eq_step:08x}, expected {want}")

    # A DD job after either mode takes the fast DFE step, v being 0 on 1024-QAM
    for mode in (eq.EQ_MMA, eq.EQ_GATED_DFE):
        unit = eq.Equalizer()
        for job_mode in (mode, eq.EQ_DD):
            unit.filter((300, 100), (-200, 50), job_mode, 0x70000068, mod=7)
            unit.back_error((9000, -4000), (-216, 96))
            unit.finish((17, -7), (-216, 96), (10, 20), 7, 0)
        check((unit.mu_d, unit.fast) == (8 - eq.DFE_FAST[7], 4094), f"DD after mode {mode}: "
              f"step {unit.mu_d}, fast count {unit.fast}")

    # Selection flag at each of its two thresholds in every quadrant of tap 8, from the taps
    # the job writes back
    check([eq.START_TAPS[k][0] >> 8 for k in (10, 12)] == [-330, 308], "start taps 10 and 12")
    for trial in range(4000):
        turn = trial % 4
        reference = reference_in(rng, turn)
        threshold = (abs(reference[0]) + abs(reference[1])) >> 4
        above = trial // 4 % 2
        if trial // 8 % 2:
            # d12 against trunc(m8, 4), with d10 well below half of d12
            size_12 = threshold + above
            size_10 = int(rng.integers(0, size_12 // 2)) if size_12 > 1 else 0
        else:
            # d12 against 2 d10, with d12 above trunc(m8, 4)
            size_10 = int(rng.integers(threshold // 2 + 1, threshold + 2000))
            size_12 = 2 * size_10 + above
        unit = eq.Equalizer()
        unit.ffe = flag_case(rng, turn, size_12, size_10, reference)
        unit.filter((1000, 0), (0, 1000), eq.EQ_FREEZE, 0x7000C008, mod=7)
        want = bool(above) and size_12 > 0
        check(unit.select == want, f"flag {unit.select} with tap 8 {reference}, d12 {size_12}, "
              f"d10 {size_10}, quadrant {turn}")
    for spike in (eq.SPIKE, 0):
        unit = eq.Equalizer(spike)
        unit.filter((0, 0), (0, 0), eq.EQ_FREEZE, 0x7000C008, mod=7)
        check(not unit.select, f"flag set on the reset taps of SPIKE {spike}")

    # A wrong quadrant moves both deviations by twice the start taps: tap 8 on the imaginary axis
    # with taps 10 and 12 turned with it is clear, the same taps read unturned are set
    unit = eq.Equalizer()
    unit.ffe = [(0, 0)] * eq.TAPS
    unit.ffe[8] = (0, stored_part(rng, 8000))
    unit.ffe[10] = (0, stored_part(rng, -330))
    unit.ffe[12] = (stored_part(rng, 800), stored_part(rng, 308))
    unit.filter((0, 0), (0, 0), eq.EQ_FREEZE, 0, mod=7)
    check(unit.select, "flag clear on tap 12 turned by 90 degrees with tap 8")
    unit.ffe[12] = (0, stored_part(rng, 308 + 400))
    unit.filter((0, 0), (0, 0), eq.EQ_FREEZE, 0, mod=7)
    check(not unit.select, "flag set on tap 12 at 400 from its turned start value")

    # Tap 8 at zero is in quadrant 0, so taps 10 and 12 are judged against the start taps as
    # they are
    unit.ffe[8] = (int(rng.integers(0, 256)), int(rng.integers(0, 256)))
    unit.ffe[10] = (stored_part(rng, -330), stored_part(rng, 0))
    unit.ffe[12] = (stored_part(rng, 313), stored_part(rng, 0))
    unit.filter((0, 0), (0, 0), eq.EQ_FREEZE, 0, mod=7)
    check(unit.select, "flag clear with tap 8 at zero and tap 12 five above its start value")

    # The leakage of a CMA job takes d12 across trunc(m8, 4), so the flag follows the written
    # taps and not the taps read
    unit = eq.Equalizer()
    unit.ffe = [(0, 0)] * eq.TAPS
    unit.ffe[8] = (1600 * 256 + 255, 0)
    unit.ffe[10] = (-330 * 256, 0)
    unit.ffe[12] = ((308 + 101) * 256, 0)
    before = eq.far_echo(unit.ffe)
    unit.filter((0, 0), (0, 0), eq.EQ_CMA, 1 << 12, eq_anchor=31, mod=7)
    check(before and not unit.select and eq.at_multiplier(unit.ffe[12])[0] == 308 + 100
          and eq.at_multiplier(unit.ffe[8])[0] == 1600, f"flag after leakage {unit.select}, "
          f"taps {unit.ffe[10]} {unit.ffe[12]} {unit.ffe[8]}")

    # The carrier rotates e_mma back with the job's phase, and the record keeps the slicer error
    path = symbolpath_module().SymbolPath(7)
    ctl = {"gear": carrier_loop.GEAR_TRACK, "freeze": False, "centre_load": False, "centre": 0}
    stream = rng.integers(-12000, 12000, size=(400, 2))
    for n in range(200):
        mode = eq.EQ_CMA if n < 100 else eq.EQ_MMA
        path.carrier.phase = int(rng.integers(0, 2**32)) - 2**31
        out = path.step(tuple(map(int, stream[2 * n])), tuple(map(int, stream[2 * n + 1])),
                        dict(ctl, eq_mode=mode), reinit=n == 0)
        sine, cosine = path.carrier.sine, path.carrier.cosine
        error = eq.mma_error(out["q"]) if mode == eq.EQ_MMA else out["err"]
        want = (sat(rnd(error[0] * cosine - error[1] * sine, 14), 16),
                sat(rnd(error[1] * cosine + error[0] * sine, 14), 16))
        check(out["err_ffe"] == want, f"e_ffe {out['err_ffe']} of mode {mode}, expected {want}")
        check(out["err"] == slice_point(*out["q"], 7)[1], f"record error of mode {mode}")
        if mode == eq.EQ_MMA:
            check(path.eq.s == want and path.eq.e_d == error, f"stored errors of job {n}")

    # The same in the channel model, on EQ_MMA jobs in TRACK
    stored = channel_mma_run(rng)
    check(len(stored) >= 300, f"{len(stored)} channel jobs")
    for sine, cosine, e_mma, s, e_d, err in stored:
        want = (sat(rnd(e_mma[0] * cosine - e_mma[1] * sine, 14), 16),
                sat(rnd(e_mma[1] * cosine + e_mma[0] * sine, 14), 16))
        check(s == want and e_d == e_mma, f"channel stores s {s} and e_d {e_d}, expected {want}")
    check(any(e_mma != err for *_, e_mma, _, _, err in stored), "e_mma never differs from e")


def channel_mma_run(rng):
    """A channel model whose controller holds TRACK in EQ_MMA, the stored s of every job."""
    words = {"cfg": 1 | (7 << 1), "nco_inc": gen_case.rate_words(7e6)[1], "tau": 0, "ring_w": 0,
             "mer_thr": 0, "dwell": 0x10000400, "timeout": 0, "freq_step": 0x04000000,
             "freq_window": 0x08000000, "freq_limit": FREQ_LIMIT_RESET, "scurve_phase": 0,
             "los": 0, "occ": 0x10}
    unit = Channel(0, words)
    control = unit.recovery.control

    def held(*args, **kwargs):
        ctl = control(*args, **kwargs)
        return dict(ctl, gear=carrier_loop.GEAR_TRACK, freeze=False, eq_mode=eq.EQ_MMA)

    unit.recovery.control = held
    finish = unit.equalizer.finish
    stored = []

    def kept(decision, err, err_ffe, mod, eq_diverge):
        out = finish(decision, err, err_ffe, mod, eq_diverge)
        stored.append((unit.carrier.sine, unit.carrier.cosine, unit.equalizer.e_mma,
                       unit.equalizer.s, unit.equalizer.e_d, err))
        return out

    unit.equalizer.finish = kept
    unit.run(rng.integers(-600, 600, size=(800, 2)))
    return stored


def symbolpath_module():
    from model import symbolpath
    return symbolpath


def phase_run(mod, eq_phase, select, jobs, kept_entry=False, mer_low=(), timeout=0):
    """Controller jobs through TRACK: modes, phases, valid bits and next states by TRACK job.

    select gives the selection flag of each job. The channel reaches NARROW and passes its
    lock window on the job given by its NARROW count, and mer_low names TRACK jobs whose
    MER lies below MER_LOSS.
    """
    R = recovery
    cfg = R.recovery_cfg(settle=2, dwell=2, timeout=timeout)
    unit = R.Recovery()
    if kept_entry:
        unit.kept = True
    narrow, track = 0, 0
    modes, phases, valid, states, entry = [], [], [], [], None
    for n in range(jobs):
        narrow = narrow + 1 if unit.state == R.ST_NARROW else 0
        ctl = unit.control(n == 0)
        if n == 0 and kept_entry:
            unit.kept = True
        in_track = ctl["state"] == R.ST_TRACK
        inputs = dict(QUIET, lock_pass=narrow == 2, mma_select=select(n),
                      mer_loss=in_track and track in mer_low,
                      mer_ok=not (in_track and track in mer_low))
        pair = {"icount": 2 * n % 256, "gap": False, "los": False, "sparity": False,
                "restart": False}
        out = unit.decide(pair, inputs, cfg, eq_phase, mod)
        if in_track:
            modes.append(ctl["eq_mode"])
            phases.append(unit.eq_phase)
            valid.append(out["valid"])
            states.append(out["state"])
            track += 1
        elif out["state"] == R.ST_TRACK and entry is None:
            entry = n
    return {"modes": modes, "valid": valid, "states": states, "entry": entry, "phases": phases}


def runs(modes):
    """(mode, length) of each run of one mode."""
    out = []
    for mode in modes:
        if out and out[-1][0] == mode:
            out[-1][1] += 1
        else:
            out.append([mode, 1])
    return [tuple(run) for run in out]


@dwell_alone
def test_mma_phases():
    R = recovery
    M, G, D = 2000, 16, 16
    short = (1 << 28) | (1 << 12) | 1  # MMA 1, DWELL 1, GATED 1

    # The flag of the entry job alone chooses the multimodulus phase, of exactly M jobs
    entry = phase_run(7, short, lambda n: False, 20)["entry"]
    flagged = phase_run(7, short, lambda n: n == entry, 2200)
    check(entry is not None and flagged["entry"] == entry, f"TRACK entry on job {entry}")
    check(runs(flagged["modes"])[:4] == [(eq.EQ_MMA, M), (eq.EQ_GATED_DFE, G), (eq.EQ_DD, D),
                                         (eq.EQ_FINE, len(flagged["modes"]) - M - G - D)],
          f"phases after a flagged entry {runs(flagged['modes'])}")
    first_valid = flagged["valid"].index(True) if True in flagged["valid"] else None
    check(first_valid is not None and first_valid >= M + G + D,
          f"first valid TRACK job {first_valid}")
    clear = phase_run(7, short, lambda n: n != entry, 600)
    check(runs(clear["modes"])[:3] == [(eq.EQ_GATED, G), (eq.EQ_DD, D),
                                       (eq.EQ_FINE, len(clear["modes"]) - G - D)],
          f"phases after an entry without the flag {runs(clear['modes'])[:3]}")

    # Length from the MMA field, off at 15, 1024-QAM only, never with GATED 0xFFF or kept taps
    for field, want in ((0, 16000), (3, 6000), (14, 28000)):
        run = phase_run(7, (field << 28) | (1 << 12) | 1, lambda n: True, want + 60)
        check(runs(run["modes"])[0] == (eq.EQ_MMA, want), f"MMA {field}: {runs(run['modes'])[:2]}")
        check(run["phases"][want - 1] == R.DD_GATED_DFE and run["phases"][want - 2] == R.DD_MMA,
              f"MMA {field}: phase code at the end of the phase")
    always = lambda n: True  # noqa: E731
    check(runs(phase_run(7, (15 << 28) | 0x1001, always, 200)["modes"])[0] == (eq.EQ_GATED, G),
          "MMA 15 does not turn the phase off")
    check(runs(phase_run(7, (1 << 28) | 0x1FFF, always, 200)["modes"])[0][0] == eq.EQ_DD,
          "GATED 0xFFF does not skip the multimodulus phase")
    for mod in range(7):
        # 128- and 512-QAM run their hand-over first
        skip = R.HANDOVER_JOBS if mod in R.TRACK_CENTRE else 0
        first = runs(phase_run(mod, short, always, 1300)["modes"][skip:])[0]
        check(first == (eq.EQ_GATED, G), f"modulation {mod} starts TRACK in {first}")
        first = runs(phase_run(mod, 0, always, 1300)["modes"][skip:])[0][0]
        check(first == eq.EQ_DD, f"modulation {mod} at the defaults starts TRACK in {first}")
    check(runs(phase_run(7, short, always, 200, kept_entry=True)["modes"])[0][0] == eq.EQ_DD,
          "kept taps start the multimodulus phase")

    # A MER below MER_LOSS loses lock in full DD but not in the multimodulus phase or either
    # gated phase, and lock never qualifies before full DD ends
    held = phase_run(7, short, always, 2200, mer_low=(5, 1000, 1999, M + 3))
    check(runs(held["modes"])[:3] == [(eq.EQ_MMA, M), (eq.EQ_GATED_DFE, G), (eq.EQ_DD, D)],
          f"MER_LOSS in the blind and gated phases {runs(held['modes'])[:3]}")
    lost = phase_run(7, short, always, 2200, mer_low=(M + G + 5,))
    check(lost["states"].index(R.ST_SETTLE) == M + G + 5,
          f"MER_LOSS in full DD after the multimodulus phase, {runs(lost['states'])[:3]}")
    check(not any(held["valid"][:M + G + D]), "a record valid before the fine phase")

    # The limit is checked on the phase count before its increment, plus one and without
    # saturation, so GATED 512 still ends and 513 never does
    limited = phase_run(7, (300 << 12) | 512, lambda n: False, 65700, mer_low=range(70000))
    check(runs(limited["modes"])[:2] == [(eq.EQ_GATED, 65536), (eq.EQ_DD, 1)],
          f"GATED 512: {runs(limited['modes'])[:2]}")
    unlimited = phase_run(7, (300 << 12) | 513, lambda n: False, 65800, mer_low=range(70000))
    check(len(unlimited["modes"]) > 65664 and set(unlimited["modes"]) == {eq.EQ_GATED},
          f"GATED 513: {runs(unlimited['modes'])[:2]}")


@dwell_alone
def test_short_dd():
    R = recovery
    M, G = 2000, 16
    always = lambda n: True  # noqa: E731

    # At the defaults a flagged entry runs M, G, then S = 2,000 of full DD as phase 6, and
    # an entry without the flag keeps D = 6,000
    check(R.DD_SHORT == 6 and R.PHASE_MODE[R.DD_SHORT] == eq.EQ_DD, "phase code of short DD")
    flagged = phase_run(7, 0, always, 20300)
    check(runs(flagged["modes"])[:3] == [(eq.EQ_MMA, 16000), (eq.EQ_GATED_DFE, 2000),
                                         (eq.EQ_DD, 2000)] and
          runs(flagged["modes"])[3][0] == eq.EQ_FINE,
          f"defaults, flagged entry {runs(flagged['modes'])[:4]}")
    check(runs(flagged["phases"])[:3] == [(R.DD_MMA, 15999), (R.DD_GATED_DFE, 2000),
                                          (R.DD_SHORT, 2000)],
          f"defaults, phase codes {runs(flagged['phases'])[:3]}")
    first_valid = flagged["valid"].index(True) if True in flagged["valid"] else None
    check(first_valid == 20000, f"defaults, first valid TRACK job {first_valid}")
    clear = phase_run(7, 0, lambda n: False, 8300)
    check(runs(clear["modes"])[:2] == [(eq.EQ_GATED, 2000), (eq.EQ_DD, 6000)] and
          runs(clear["modes"])[2][0] == eq.EQ_FINE,
          f"defaults, entry without the flag {runs(clear['modes'])[:3]}")
    check(R.DD_SHORT not in clear["phases"], "short DD after the gated phase")

    # S = min(D, 2,000) from the DWELL field
    for dwell, want in ((1, 16), (100, 1600), (125, 2000), (126, 2000), (3000, 2000)):
        word = (1 << 28) | (dwell << 12) | 1
        run = phase_run(7, word, always, M + G + want + 50)
        check(runs(run["modes"])[2] == (eq.EQ_DD, want) and runs(run["modes"])[3][0] == eq.EQ_FINE,
              f"DWELL {dwell}: {runs(run['modes'])[:4]}")
        plain = phase_run(7, word, lambda n: False, G + 16 * dwell + 50)
        check(runs(plain["modes"])[1] == (eq.EQ_DD, 16 * dwell),
              f"DWELL {dwell} without the flag: {runs(plain['modes'])[:3]}")

    # A gated phase with the DFE that ends on 8 G also hands over to short DD
    word = (1 << 28) | (300 << 12) | 1
    limit = phase_run(7, word, always, M + 8 * G + 2100, mer_low=range(M, M + 8 * G))
    check(runs(limit["modes"])[1:3] == [(eq.EQ_GATED_DFE, 8 * G), (eq.EQ_DD, 2000)] and
          runs(limit["modes"])[3][0] == eq.EQ_FINE,
          f"gated phase with the DFE to its limit {runs(limit['modes'])[:4]}")

    # DWELL 0xFFF keeps short DD to the end, and lock qualifies in it
    word = (1 << 28) | (0xFFF << 12) | 1
    held = phase_run(7, word, always, M + G + 3000)
    check(runs(held["modes"])[1] == (eq.EQ_GATED_DFE, G) and runs(held["modes"])[2:][0][0] == eq.EQ_DD
          and len(runs(held["modes"])) == 3,
          f"DWELL 0xFFF {runs(held['modes'])}")
    first_valid = held["valid"].index(True) if True in held["valid"] else None
    check(first_valid == M + G and held["phases"][first_valid - 1] == R.DD_SHORT,
          f"DWELL 0xFFF, first valid TRACK job {first_valid}")

    # A MER below MER_LOSS in short DD loses lock, before qualification
    word = (1 << 28) | (300 << 12) | 1
    lost = phase_run(7, word, always, M + G + 600, mer_low=(M + G + 500,))
    check(R.ST_SETTLE in lost["states"] and lost["states"].index(R.ST_SETTLE) == M + G + 500 and
          lost["phases"][M + G + 499] == R.DD_SHORT,
          f"MER_LOSS in short DD, {runs(lost['states'])[:3]}")
    check(not any(lost["valid"]), "a record valid in short DD before it ends")

    # The attempt timer runs in short DD, so a timeout falls exactly M jobs later than without
    # the flag
    plain = phase_run(7, word, lambda n: False, 1200, timeout=1000)["states"]
    timed = phase_run(7, word, always, M + 1200, timeout=1000)["states"]
    end = plain.index(R.ST_SETTLE) if R.ST_SETTLE in plain else None
    check(end is not None and G < end < G + 2000 and R.ST_SETTLE in timed and
          timed.index(R.ST_SETTLE) == end + M,
          f"timeout in full DD on TRACK job {end}, with the flag "
          f"{timed.index(R.ST_SETTLE) if R.ST_SETTLE in timed else None}")

    # Kept taps start full DD of D jobs, flag or not
    for select in (always, lambda n: False):
        kept = phase_run(7, word, select, 4900, kept_entry=True)
        check(runs(kept["modes"])[0] == (eq.EQ_DD, 4800) and runs(kept["modes"])[1][0] == eq.EQ_FINE,
              f"kept entry {runs(kept['modes'])[:2]}")


def acq_run(cfg, jobs, mod=5, coarse=lambda n: 777, loop=lambda n: (n * 2**23) % 2**31):
    """States, centre loads and events of a channel added on job 0, ACQ jobs counted from 1.

    ACQ jobs are counted over the whole run, through any SETTLE between attempts. coarse and
    loop give COARSE_FREQ and LOOP_FREQ by that count, 0 before ACQ. The default
    loop moves by more than the steady band on every job, so no diagonal lock is reached.
    """
    unit = recovery.Recovery()
    acq, states, loads, events, attempts = 0, [], [], [], []
    for n in range(jobs):
        acq = acq + 1 if unit.state == recovery.ST_ACQ else acq
        ctl, out = recovery_job(unit, cfg, reinit=n == 0, mod=mod, coarse_freq=coarse(acq),
                                loop_freq=loop(acq))
        if ctl["centre_load"]:
            loads.append((acq, ctl["centre"]))
        states.append((acq, out["state"]))
        events += [(acq, name) for name in sorted(out["events"])]
        attempts.append(out["attempts"])
    return {"states": states, "loads": loads, "events": events, "attempts": attempts,
            "relocks": unit.relocks}


def test_recentre():
    R = recovery
    step = 1000
    timeout = (9 << 28) | (2 << 24) | 40000
    moved = lambda n: 777 if n == 0 else 5000  # noqa: E731
    wrap_half = recovery.wrap(777 + 2**31, 32)

    # A square constellation's first window starts again on the estimate of the job that
    # completes 4,096 ACQ jobs, once, with nothing counted as failed
    cfg = R.recovery_cfg(settle=2, dwell=3, timeout=timeout, freq_step=step)
    run = acq_run(cfg, 2 + 3 * 4096, coarse=moved)
    check(run["loads"] == [(1, 777), (4097, 5000)], f"re-centred loads {run['loads']}")
    check(all(state == R.ST_ACQ for acq, state in run["states"] if acq),
          "the re-centred window left ACQ")
    check(not run["events"] and not any(run["attempts"]) and run["relocks"] == 0,
          f"events {run['events'][:4]}, attempts {max(run['attempts'])}, relocks {run['relocks']}")

    # Every square constellation, and a DWELL whose 4 x DWELL passes the floor
    for mod in (0, 1, 3, 7):
        run = acq_run(cfg, 2 + 4100, mod=mod, coarse=moved)
        check(run["loads"] == [(1, 777), (4097, 5000)], f"mod {mod} loads {run['loads']}")
    long_dwell = R.recovery_cfg(settle=2, dwell=2000, timeout=timeout, freq_step=step)
    run = acq_run(long_dwell, 2 + 8100, coarse=moved)
    check(run["loads"] == [(1, 777), (8001, 5000)], f"DWELL 2,000 loads {run['loads']}")

    # The band is 2 x FREQ_STEP either side, both ends inside
    for estimate, loads in ((777 + 2 * step, [(1, 777)]), (777 - 2 * step, [(1, 777)]),
                            (778 + 2 * step, [(1, 777), (4097, 778 + 2 * step)]),
                            (776 - 2 * step, [(1, 777), (4097, 776 - 2 * step)]),
                            (777 + 2**31, [(1, 777), (4097, recovery.wrap(777 + 2**31, 32))])):
        run = acq_run(cfg, 2 + 4100, coarse=lambda n: 777 if n == 0 else estimate)
        check(run["loads"] == loads, f"estimate {estimate}: loads {run['loads']}")

    # The band is formed without wrap, so a FREQ_STEP of 2^30 takes in half a turn and one
    # LSB less does not
    half = lambda n: 777 if n == 0 else 777 + 2**31  # noqa: E731
    for freq_step, loads in ((2**30, [(1, 777)]), (2**30 - 1, [(1, 777), (4097, wrap_half)])):
        wide = R.recovery_cfg(settle=2, dwell=3, timeout=timeout, freq_step=freq_step)
        run = acq_run(wide, 2 + 4100, coarse=half)
        check(run["loads"] == loads, f"FREQ_STEP 0x{freq_step:x}: loads {run['loads']}")

    # Cross constellations end the window as a missed one and take the next offset, which on
    # 512-QAM is one FREQ_STEP short
    for mod, centre in ((2, 777 + step), (4, 777 + step), (6, 777)):
        run = acq_run(long_dwell, 2 + 8100, mod=mod, coarse=moved)
        check(run["loads"][1:] == [(8001, centre)] and run["attempts"][-1] == 1,
              f"mod {mod} loads {run['loads']}, attempts {run['attempts'][-1]}")

    # No timeout, or one that expires on the job, leaves the rule out
    untimed = R.recovery_cfg(settle=2, dwell=3, timeout=0, freq_step=step)
    run = acq_run(untimed, 2 + 4100, coarse=moved)
    check(run["loads"] == [(1, 777)], f"loads with the timeout off {run['loads']}")
    short = R.recovery_cfg(settle=2, dwell=3, timeout=(2 << 24) | 4096, freq_step=step)
    run = acq_run(short, 2 + 4100, coarse=moved)
    check(run["attempts"][-1] == 1 and run["loads"] == [(1, 777), (4097, 5000 + step)],
          f"timeout on the job: loads {run['loads']}, attempts {run['attempts'][-1]}")

    # Only the window at search magnitude 0: after a timeout the next attempt at +df, its
    # centre worked out from the SETTLE estimate, is kept to its own timeout
    doubling = R.recovery_cfg(settle=2, dwell=3, timeout=(2 << 24) | 5000, freq_step=step)
    run = acq_run(doubling, 2 + 5000 + 3 + 4100,
                  coarse=lambda n: 777 if n == 0 else 5000 if n <= 5000 else 9000)
    check(run["loads"] == [(1, 777), (4097, 5000), (5001, 5000 + step)],
          f"loads around the timeout {run['loads']}")

    # Diagonal lock on the job comes first: a loop steady from ACQ job 4,093 locks on 4,096
    run = acq_run(cfg, 2 + 4100, coarse=moved,
                  loop=lambda n: 12345 if n >= 4093 else (n * 2**23) % 2**31)
    narrow = [acq for acq, state in run["states"] if state == R.ST_NARROW]
    check(narrow[:1] == [4096] and run["loads"] == [(1, 777)],
          f"diagonal lock on the job: NARROW from {narrow[:1]}, loads {run['loads']}")

    # The steady count starts over, so a loop steady from job 4,000 with DWELL 200 reaches
    # diagonal lock 200 jobs after the re-centring instead of on job 4,201
    dwell200 = R.recovery_cfg(settle=2, dwell=200, timeout=timeout, freq_step=step)
    run = acq_run(dwell200, 2 + 4400, coarse=moved,
                  loop=lambda n: 12345 if n >= 4000 else (n * 2**23) % 2**31)
    narrow = [acq for acq, state in run["states"] if state == R.ST_NARROW]
    check(narrow[:1] == [4296] and run["loads"] == [(1, 777), (4097, 5000)],
          f"steady count after the re-centring: NARROW from {narrow[:1]}, loads {run['loads']}")


TESTS = {"fixed": test_fixed, "nco": test_nco, "gen_case": test_gen_case,
         "detectors": test_detectors, "cpd": test_cpd, "slicer": test_slicer, "eq": test_eq,
         "anchor": test_anchor, "eq_start": test_eq_start, "eq_start_table": test_eq_start_table,
         "eq_growth": test_eq_growth,
         "gears": test_gears, "carrier": test_carrier, "monitor": test_monitor, "drift": test_drift,
         "tracking": test_tracking, "spacing": test_spacing,
         "mer_thr": test_mer_thr, "freq_limit": test_freq_limit,
         "level_step": test_level_step, "step_recovery": test_step_recovery,
         "recovery": test_recovery, "output": test_output, "floor": test_floor, "mma": test_mma,
         "mma_phases": test_mma_phases, "short_dd": test_short_dd, "recentre": test_recentre}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", default=sorted(TESTS))
    args = parser.parse_args()
    for name in args.names:
        before = len(failures)
        TESTS[name]()
        print(f"{name}: {len(failures) - before} mismatches")
    print("FAIL" if failures else "PASS")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
