import os
import subprocess
import sys
from dataclasses import dataclass, field

import numpy as np

from monitor_ref import QUALIFY_FLOOR, Config, HitDetect, MonitorRef

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, "build", "tests", "monitor")
UNIT_FLOOR = 1  # QUALIFY_FLOOR of the bench that dv/monitor/tb.f builds
# File list and build folder of the bench for each qualification floor
BENCHES = {UNIT_FLOOR: ("dv/monitor/tb.f", BUILD),
           QUALIFY_FLOOR: ("dv/monitor/tb_floor.f", BUILD + "_floor")}
OUT_OFFSET = 39  # A_OFFSET + 14
WRITE_OFFSET = 39  # level slice write, where an armed injection is taken
SPACING = 48


@dataclass
class Job:
    ch: int
    state: int
    cfg: Config
    hit: HitDetect
    dec_i: int = 1
    dec_q: int = 1
    err_i: int = 0
    err_q: int = 0
    phase: int = 0
    freq: int = 0
    reinit: int = 0
    runaway: int = 0
    inject: int = 0
    cycle: int = field(default=-1)


def schedule(streams, rng, idle=0.1, spacing=SPACING):
    """Interleaves per-channel streams into issue cycles, one job per two-cycle slot at most."""
    pending = {ch: list(jobs) for ch, jobs in streams.items() if jobs}
    position = {ch: 0 for ch in pending}
    last = {ch: -10 ** 9 for ch in pending}
    ordered = []
    cycle = 0
    while pending:
        ready = [ch for ch in pending if cycle - last[ch] >= spacing]
        if ready and rng.random() >= idle:
            ch = ready[rng.integers(len(ready))]
            job = pending[ch][position[ch]]
            job.cycle = cycle
            ordered.append(job)
            last[ch] = cycle
            position[ch] += 1
            if position[ch] == len(pending[ch]):
                del pending[ch]
        cycle += 2

    # PARITY_INJECT holds one request, so an arm waits until the previous one was taken.
    busy_until = -1
    for job in ordered:
        if job.inject:
            if job.cycle <= busy_until:
                job.inject = 0
            else:
                busy_until = job.cycle + WRITE_OFFSET
    return ordered


def write_jobs(path, jobs):
    with open(path, "w") as out:
        for job in jobs:
            hit = job.hit.ratio | job.hit.outer_thresh << 8 | job.hit.outer_needed << 16
            words = [job.cycle, job.ch, job.reinit, job.runaway, job.state, job.cfg.modulation,
                     job.cfg.mer_lock, job.cfg.mer_loss, job.cfg.dwell, job.cfg.occ_radius,
                     job.cfg.occ_thresh, hit, job.dec_i & 0x3F, job.dec_q & 0x3F,
                     job.err_i & 0xFFFF, job.err_q & 0xFFFF, job.phase & 0xFFFFFFFF,
                     job.freq & 0xFFFFFFFF, job.inject]
            out.write(" ".join(f"{word:x}" for word in words) + "\n")


def simulate(name, jobs, seed=1, floor=UNIT_FLOOR):
    """Runs the testbench and returns the result lines and the injection cycles."""
    file_list, build = BENCHES[floor]
    os.makedirs(build, exist_ok=True)
    jobs_path = os.path.join(build, name + ".jobs")
    log_path = os.path.join(build, name + ".log")
    write_jobs(jobs_path, jobs)
    last = jobs[-1].cycle if jobs else 0
    env = dict(os.environ, SEED=str(seed))
    result = subprocess.run(
        [os.path.join(ROOT, "dv", "vsim"), "tb_monitor", file_list, build,
         f"+jobs={jobs_path}", f"+log={log_path}", f"+max_cycles={last + 1000}"],
        cwd=ROOT, env=env, capture_output=True, text=True)
    if result.returncode != 0 or "FAIL" in result.stdout or "Assertion failed" in result.stdout:
        print(result.stdout[-3000:], result.stderr[-3000:])
        print("FAIL: simulation")
        sys.exit(1)
    if f"QUALIFY_FLOOR {floor}\n" not in result.stdout:
        print(result.stdout[-3000:])
        print(f"FAIL: the bench was not built with QUALIFY_FLOOR {floor}")
        sys.exit(1)
    print(result.stdout.strip().splitlines()[-1])
    results = []
    injections = []
    with open(log_path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "R":
                results.append([int(value) for value in fields[1:]])
            elif fields[0] == "I":
                injections.append(int(fields[1]))
    return np.array(results, dtype=np.int64).reshape(-1, len(FIELDS)), injections


def run_model(jobs, channels=32, floor=UNIT_FLOOR):
    model = MonitorRef(channels, floor)
    expected = []
    for job in jobs:
        out = model.job(job.ch, job.reinit, job.runaway, job.state, job.cfg, job.hit,
                        job.dec_i, job.dec_q, job.err_i, job.err_q, job.phase, job.freq,
                        inject=bool(job.inject))
        expected.append([job.cycle + OUT_OFFSET, job.ch, out.mer, out.qualified, out.occupancy,
                         out.occ_update, out.events, out.slips, out.jumps, out.mer_ok,
                         out.mer_low, out.lock_pass, out.lock_fail])
    return np.array(expected, dtype=np.int64).reshape(-1, len(FIELDS))


FIELDS = ["cycle", "ch", "mer", "qualified", "occupancy", "occ_update", "events", "slips",
          "jumps", "mer_ok", "mer_low", "lock_pass", "lock_fail"]


def compare(jobs, got, injections, floor=UNIT_FLOOR):
    """Counts the mismatches between the RTL log and the model, printing the first few."""
    want = run_model(jobs, floor=floor)
    failures = 0
    if len(got) != len(want):
        print(f"{len(got)} results, expected {len(want)}")
        failures += 1
    count = min(len(got), len(want))
    bad = np.flatnonzero(np.any(got[:count] != want[:count], axis=1))
    for index in bad[:8]:
        columns = [FIELDS[k] for k in np.flatnonzero(got[index] != want[index])]
        print(f"job {index} ch {want[index, 1]} issue {jobs[index].cycle}: {columns} "
              f"got {got[index].tolist()} expected {want[index].tolist()}")
    failures += len(bad)
    want_inject = [job.cycle + WRITE_OFFSET for job in jobs if job.inject]
    if injections != want_inject:
        print(f"injections taken at {injections[:8]}, expected {want_inject[:8]}")
        failures += 1
    print(f"{count} results compared with the model, {len(bad)} mismatches")
    return failures, want


def by_channel(results, ch):
    return results[results[:, 1] == ch]
