#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eq_ref  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, "build", "tests", "eq")
WIDE_W = 34
LOW, HIGH = -(1 << 15), (1 << 15) - 1
VECTORS = 40000
MIN_HITS = 50  # least count of each directed class


def parts(rng, count):
    """16-bit parts: the ends of the range, zero, both sides of sqrt(R1) and uniform draws."""
    root = int(np.sqrt(eq_ref.MMA["modulus"]))
    directed = np.array([LOW, LOW + 1, HIGH - 1, HIGH, -1, 0, 1]
                        + list(range(root - 8, root + 9)) + list(range(-root - 8, -root + 9)))
    values = rng.integers(LOW, HIGH + 1, count)
    pick = rng.random(count) < 0.3
    values[pick] = rng.choice(directed, int(pick.sum()))
    return values


def wide_values(rng, count):
    """34-bit arguments, crowded at both limits of the saturation and at the ends of the word."""
    edges = [-(1 << (WIDE_W - 1)), (1 << (WIDE_W - 1)) - 1]
    for limit in (LOW, HIGH):
        edges += [limit - 2, limit - 1, limit, limit + 1, limit + 2]
    values = rng.integers(-(1 << (WIDE_W - 1)), 1 << (WIDE_W - 1), count, dtype=np.int64)
    bits = rng.integers(1, WIDE_W + 1, count)
    values = np.where(rng.random(count) < 0.4, values >> (WIDE_W - bits), values)
    pick = rng.random(count) < 0.2
    values[pick] = rng.choice(edges, int(pick.sum()))
    return values


def run(vectors, seed):
    os.makedirs(BUILD, exist_ok=True)
    stim = os.path.join(BUILD, f"mma_products_{os.getpid()}.stim")
    out = os.path.join(BUILD, f"mma_products_{os.getpid()}.out")
    np.savetxt(stim, vectors, fmt="%d")
    build = os.environ.get("EQ_MMA_PRODUCTS_BUILD", os.path.join(BUILD, "tb_mma_products"))
    command = [os.path.join(ROOT, "dv", "vsim"), "tb_eq_mma_products",
               "dv/eq/tb_mma_products.f", build, f"+in={stim}", f"+out={out}"]
    env = dict(os.environ, SEED=str(seed))
    result = subprocess.run(command, cwd=ROOT, env=env, capture_output=True, text=True)
    sys.stdout.write(result.stdout[-2000:])
    if result.returncode != 0 or "FAIL" in result.stdout or "%Error" in result.stdout:
        print(result.stderr[-2000:])
        return None
    rows = {"M": {}, "P": {}, "S": {}}
    with open(out) as handle:
        for line in handle:
            kind, index, *fields = line.split()
            rows[kind][int(index)] = [int(field) for field in fields]
    return rows


def compare(name, got, want):
    missing = [index for index in range(len(want)) if index not in got]
    if missing:
        print(f"FAIL: {name}: no result for {len(missing)} vectors, first {missing[0]}")
        return 1
    rtl = np.array([got[index] for index in range(len(want))])
    bad = np.nonzero(np.any(rtl != want, axis=1))[0]
    print(f"{name}: {len(want)} vectors, {len(bad)} differ")
    if len(bad):
        first = bad[0]
        print(f"FAIL: {name}: vector {first}: rtl {list(rtl[first])} reference {list(want[first])}")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    q = np.stack([parts(rng, VECTORS), parts(rng, VECTORS)], axis=1)
    value = np.stack([parts(rng, VECTORS), parts(rng, VECTORS)], axis=1)
    scale = rng.integers(LOW, HIGH + 1, (VECTORS, 2))
    extreme = rng.random((VECTORS, 2)) < 0.2
    scale[extreme] = rng.choice([LOW, LOW + 1, -1, 0, 1, HIGH - 1, HIGH], int(extreme.sum()))
    corners = rng.random((VECTORS, 2)) < 0.02
    value[corners] = rng.choice([LOW, HIGH], int(corners.sum()))
    scale[corners] = rng.choice([LOW, HIGH], int(corners.sum()))
    # No caller in the equalizer takes the saturation below -32768, because a product of two
    # 16-bit parts rounded by 15 bits stays above it, so the package function is called alone.
    wide = wide_values(rng, VECTORS)
    vectors = np.column_stack([q, value, scale, wide])

    want_mma = eq_ref.mma_error(q)
    want_product = eq_ref.sat(eq_ref.rnd(value * scale, 15), 16)
    want_sat = eq_ref.sat(wide, 16)[:, None]

    errors = 0
    classes = {
        "parts of q at -32768": int(np.sum(q == LOW)),
        "parts of q at 32767": int(np.sum(q == HIGH)),
        "products of -32768 and 32767": int(np.sum(value * scale == LOW * HIGH)),
        "products of two -32768": int(np.sum(value * scale == LOW * LOW)),
        "arguments below -32768": int(np.sum(wide < LOW)),
        "arguments above 32767": int(np.sum(wide > HIGH)),
        "arguments at -32769 and -32768": int(np.sum((wide == LOW - 1) | (wide == LOW))),
        "arguments at 32767 and 32768": int(np.sum((wide == HIGH) | (wide == HIGH + 1))),
    }
    print(", ".join(f"{name} {count}" for name, count in classes.items()))
    thin = [name for name, count in classes.items() if count < MIN_HITS]
    if thin:
        print(f"FAIL: fewer than {MIN_HITS} vectors with {', '.join(thin)}")
        errors += 1

    rows = run(vectors, args.seed)
    if rows is None:
        print("FAIL: simulation did not finish cleanly")
        sys.exit(1)
    errors += compare("MMA error", rows["M"], want_mma)
    errors += compare("error product", rows["P"], want_product)
    errors += compare("saturation", rows["S"], want_sat)

    if errors:
        print(f"FAIL: mma_products, {errors} errors")
        sys.exit(1)
    print("PASS: mma_products")


if __name__ == "__main__":
    main()
