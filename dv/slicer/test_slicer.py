#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, "build", "tests", "slicer")
LATENCY = 3

# MOD code: (levels per axis, largest level kept on both axes of a cross constellation)
MODULATIONS = {0: (2, None), 1: (4, None), 2: (6, 3), 3: (8, None),
               4: (12, 7), 5: (16, None), 6: (24, 15), 7: (32, None)}


def constellation(code):
    levels, corner = MODULATIONS[code]
    axis = np.arange(-(levels - 1), levels, 2)
    grid = np.array([(i, q) for i in axis for q in axis], dtype=np.int64)
    if corner is not None:
        grid = grid[~((np.abs(grid[:, 0]) > corner) & (np.abs(grid[:, 1]) > corner))]
    return grid


def nearest(code, q_i, q_q, chunk=4096):
    """Nearest point by distance to every point; ties go to the largest I, then Q."""
    grid = constellation(code)
    rank = (grid[:, 0] + 32) * 64 + (grid[:, 1] + 32)
    dec = np.zeros((len(q_i), 2), dtype=np.int64)
    for start in range(0, len(q_i), chunk):
        part_i = q_i[start:start + chunk, None]
        part_q = q_q[start:start + chunk, None]
        distance = (part_i - 512 * grid[None, :, 0]) ** 2 + (part_q - 512 * grid[None, :, 1]) ** 2
        key = distance * 4096 + (4095 - rank[None, :])
        dec[start:start + chunk] = grid[np.argmin(key, axis=1)]
    return dec


def sat16(x):
    return np.clip(x, -32768, 32767)


def sweep_points(code, rng, stride):
    """Dense grid, every value on one axis, both diagonals, the edges and random points."""
    full = np.arange(-32768, 32768, dtype=np.int64)
    grid = np.arange(-32768, 32768, stride, dtype=np.int64)
    grid = np.union1d(grid, [32767])
    mesh_i, mesh_q = np.meshgrid(grid, grid)
    points = [(mesh_i.ravel(), mesh_q.ravel())]
    other = rng.integers(-32768, 32768, len(full))
    points += [(full, other), (other, full)]
    points += [(full, full), (full, np.clip(-full, -32768, 32767))]
    edges = np.array([-32768, -32767, 32766, 32767], dtype=np.int64)
    for edge in edges:
        points += [(np.full(len(grid), edge), grid), (grid, np.full(len(grid), edge))]
    # every boundary and level of the outer region, with offsets of -1, 0 and +1
    marks = np.arange(-24 * 1024, 24 * 1024 + 1, 512, dtype=np.int64)
    marks = np.clip(np.concatenate([marks - 1, marks, marks + 1]), -32768, 32767)
    mark_i, mark_q = np.meshgrid(marks, marks)
    points.append((mark_i.ravel(), mark_q.ravel()))
    points.append((rng.integers(-32768, 32768, 50000), rng.integers(-32768, 32768, 50000)))
    q_i = np.concatenate([p[0] for p in points])
    q_q = np.concatenate([p[1] for p in points])
    return q_i, q_q


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--stride", type=int, default=256)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(BUILD, exist_ok=True)

    jobs_mod, jobs_i, jobs_q = [], [], []
    for code in MODULATIONS:
        q_i, q_q = sweep_points(code, rng, args.stride)
        jobs_mod.append(np.full(len(q_i), code))
        jobs_i.append(q_i)
        jobs_q.append(q_q)
    mods = np.concatenate(jobs_mod)
    q_i = np.concatenate(jobs_i)
    q_q = np.concatenate(jobs_q)
    order = rng.permutation(len(mods))  # modulation changes from one job to the next
    mods, q_i, q_q = mods[order], q_i[order], q_q[order]
    # idle cycles between some jobs
    valid = np.ones(len(mods) + len(mods) // 20, dtype=bool)
    valid[rng.choice(len(valid), len(valid) - len(mods), replace=False)] = False
    job_cycle = np.flatnonzero(valid)

    stim = os.path.join(BUILD, "sweep.stim")
    log = os.path.join(BUILD, "sweep.log")
    lines = np.zeros((len(valid), 4), dtype=np.int64)
    lines[job_cycle, 0] = 1
    lines[job_cycle, 1] = mods
    lines[job_cycle, 2] = q_i & 0xFFFF
    lines[job_cycle, 3] = q_q & 0xFFFF
    np.savetxt(stim, lines, fmt=["%x", "%x", "%04x", "%04x"])
    print(f"{len(mods)} jobs over {len(valid)} cycles")

    env = dict(os.environ, OMP_NUM_THREADS="2", SEED=str(args.seed))
    result = subprocess.run(
        [os.path.join(ROOT, "dv", "vsim"), "tb_slicer", "dv/slicer/tb.f", BUILD,
         f"+stim={stim}", f"+log={log}", f"+max_cycles={len(valid) + 100}"],
        cwd=ROOT, env=env, capture_output=True, text=True)
    print(result.stdout.strip().splitlines()[0] if result.stdout.strip() else "")
    if result.returncode != 0 or "FAIL" in result.stdout:
        print(result.stdout[-2000:], result.stderr[-2000:])
        print("FAIL: simulation")
        sys.exit(1)
    got = np.loadtxt(log, dtype=np.int64, ndmin=2)

    failures = 0
    if len(got) != len(mods):
        print(f"{len(got)} outputs, expected {len(mods)}")
        failures += 1
    count = min(len(got), len(mods))
    got = got[:count]
    if np.any(got[:, 1] != job_cycle[:count]):
        print("outputs out of order or tags changed")
        failures += 1
    if np.any(got[:, 0] - got[:, 1] != LATENCY):
        print(f"latency {sorted(set((got[:, 0] - got[:, 1]).tolist()))}, expected {LATENCY}")
        failures += 1

    for code in MODULATIONS:
        select = np.flatnonzero(mods[:count] == code)
        want = nearest(code, q_i[select], q_q[select])
        want_err_i = sat16(q_i[select] - 512 * want[:, 0])
        want_err_q = sat16(q_q[select] - 512 * want[:, 1])
        bad = ((got[select, 2] != want[:, 0]) | (got[select, 3] != want[:, 1])
               | (got[select, 4] != want_err_i) | (got[select, 5] != want_err_q))
        print(f"mod {code}: {len(select)} points, {int(bad.sum())} mismatches")
        for index in np.flatnonzero(bad)[:5]:
            job = select[index]
            print(f"    q ({q_i[job]}, {q_q[job]}): got {tuple(got[job, 2:6])}, expected "
                  f"({want[index, 0]}, {want[index, 1]}, {want_err_i[index]}, {want_err_q[index]})")
        failures += int(bad.sum())

    edge = (np.abs(q_i[:count]) >= 32767) | (np.abs(q_q[:count]) >= 32767)
    print(f"{int(edge.sum())} points on the grid edge, largest |error| "
          f"{int(np.abs(got[:, 4:6]).max())}")
    print("PASS" if failures == 0 else f"FAIL: {failures} errors")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
