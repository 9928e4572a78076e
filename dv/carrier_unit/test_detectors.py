#!/usr/bin/env python3
"""The three detectors against the reference, bit for bit, and the tau point counts."""
import os
import random
import sys

import carrier_ref as ref
import sim

SEED = int(os.environ.get("SEED", "1"))


def vectors(rng):
    rows = []
    # random q anywhere on the 16-bit range
    for _ in range(3000):
        rows.append((rng.randint(-32768, 32767), rng.randint(-32768, 32767), rng.randint(0, 65535),
                     rng.randint(0, 7), rng.randint(-32, 31), rng.randint(-32, 31)))
    # constellation points with noise and their own decisions
    for _ in range(6000):
        mod = rng.randint(0, 7)
        dec_i, dec_q = rng.choice(ref.points(mod))
        q_i = max(-32768, min(32767, dec_i * 512 + rng.randint(-700, 700)))
        q_q = max(-32768, min(32767, dec_q * 512 + rng.randint(-700, 700)))
        tau = rng.choice([0, rng.randint(0, 40000), ref.DEFAULT_TAU[mod][0]])
        rows.append((q_i, q_q, tau, mod, dec_i, dec_q))
    # corners of the input ranges
    for q_i in (-32768, -1, 0, 1, 32767):
        for q_q in (-32768, -1, 0, 1, 32767):
            for dec in ((-32, -32), (31, 31), (0, 0), (-1, 1), (2, -4)):
                rows.append((q_i, q_q, 65535, 0, dec[0], dec[1]))
                rows.append((q_i, q_q, 0, 7, dec[0], dec[1]))
    # tau point counts of 256-QAM, noiseless
    for tau in (20.5, 19.2, 17.9, 16.8, 15.4):
        for dec_i, dec_q in ref.points(5):
            rows.append((dec_i * 512, dec_q * 512, round(tau * 1024), 5, dec_i, dec_q))
    # every table cell of every modulation once, at random weights or the defaults
    for mod in range(8):
        limit = 2 * ref.MODULATIONS[mod][0] + 1
        for u in range(limit + 2):
            for v in range(limit + 2):
                q_i = (u * 256 + rng.randint(0, 255)) * rng.choice([-1, 1])
                q_q = (v * 256 + rng.randint(0, 255)) * rng.choice([-1, 1])
                rows.append((q_i, q_q, 0, mod, 1, 1))
    # tau point counts of 256-QAM, noiseless
    for tau in (20.5, 19.2, 17.9, 16.8, 15.4):
        for dec_i, dec_q in ref.points(5):
            rows.append((dec_i * 512, dec_q * 512, round(tau * 1024), 5, dec_i, dec_q))
    weights = [rng.choice([ref.DEFAULT_RING_W[row[3]], rng.getrandbits(32), 0x0F0F0F0F & rng.getrandbits(32)])
               for row in rows]
    return [row + (weight,) for row, weight in zip(rows, weights)]


def main():
    rng = random.Random(SEED)
    rows = vectors(rng)
    work = os.path.join(sim.BUILD, "detectors")
    os.makedirs(work, exist_ok=True)
    in_name = os.path.join(work, "in.txt")
    out_name = os.path.join(work, "out.txt")
    with open(in_name, "w") as handle:
        for row in rows:
            handle.write(" ".join(str(value) for value in row) + "\n")
    binary = sim.build("tb_carrier_unit_detectors", ["dv/carrier_unit/tb_carrier_unit_detectors.sv"])
    sim.run(binary, [f"+in={in_name}", f"+out={out_name}"], seed=SEED)

    pd_out, dd_out, cpd_out = [], [], []
    with open(out_name) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "pd":
                pd_out.append((bool(int(fields[1])), int(fields[2])))
            elif fields[0] == "cpd":
                cpd_out.append((bool(int(fields[1])), int(fields[2])))
            else:
                dd_out.append(int(fields[1]))
    errors = 0
    if not len(pd_out) == len(dd_out) == len(cpd_out) == len(rows):
        print(f"FAIL: {len(rows)} jobs, {len(pd_out)} PD, {len(dd_out)} DD and {len(cpd_out)} CPD results")
        sys.exit(1)
    for number, (row, pd, dd, cpd) in enumerate(zip(rows, pd_out, dd_out, cpd_out)):
        q_i, q_q, tau, mod, dec_i, dec_q, weights = row
        want_pd = ref.pd_detector(q_i, q_q, tau, mod)
        want_dd = ref.dd_detector(q_i, q_q, dec_i, dec_q, mod)
        want_cpd = ref.cpd_detector(q_i, q_q, mod, weights)
        if pd != want_pd or dd != want_dd or cpd != want_cpd:
            errors += 1
            if errors <= 10:
                print(f"job {number} {row}: PD {pd} want {want_pd}, DD {dd} want {want_dd}, "
                      f"CPD {cpd} want {want_cpd}")
    print(f"{len(rows)} jobs compared, {errors} mismatches")

    # point counts from the RTL gate
    counts = []
    base = len(rows) - 5 * 256
    for index in range(5):
        counts.append(sum(active for active, _ in pd_out[base + 256 * index: base + 256 * (index + 1)]))
    print(f"256-QAM points selected at tau 20.5, 19.2, 17.9, 16.8, 15.4: {counts}")
    if counts != [4, 12, 24, 40, 68]:
        errors += 1
        print("point counts differ from 4, 12, 24, 40, 68")
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
