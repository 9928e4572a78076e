#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)

from timing_model import TimingModel  # noqa: E402

FS = 14e6
ONE = 1 << 28
BUILD = os.path.join(ROOT, "build", "tests", "timing")
SPAN = 10  # RRC half-length in symbols
LEVELS_PER_AXIS = [2, 4, 6, 8, 12, 16, 24, 32]


# STIMULUS
def rate_words(rs):
    if rs > 3.5e6:
        return 0, round(ONE * 2 * FS / (4 * rs))
    if rs >= 1.75e6:
        return 1, round(ONE * FS / (4 * rs))
    return 2, round(ONE * FS / (8 * rs))


def rrc(t, beta):
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    centre = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * beta * t) - 1) < 1e-9
    rest = ~(centre | edge)
    out[centre] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    x = t[rest]
    out[rest] = ((np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta)))
                 / (np.pi * x * (1 - (4 * beta * x) ** 2)))
    return out / (1 - beta + 4 * beta / np.pi)


def rrc_signal(rng, rs, drift, beta, modulation, count, offset, snr_db):
    """Samples at 14 Msample/s on the common grid, symbol clock off by drift."""
    levels = np.arange(-LEVELS_PER_AXIS[modulation] + 1, LEVELS_PER_AXIS[modulation], 2) * 512.0
    symbol_time = 1 / (rs * (1 + drift))
    times = np.arange(count) / FS / symbol_time + offset
    symbols = int(times[-1]) + 2 * SPAN + 2
    data = rng.choice(levels, symbols) + 1j * rng.choice(levels, symbols)
    out = np.zeros(count, dtype=complex)
    nearest = np.floor(times).astype(int)
    for shift in range(-SPAN, SPAN + 1):
        index = nearest + shift
        valid = (index >= 0) & (index < symbols)
        out[valid] += data[index[valid]] * rrc(times[valid] - index[valid], beta)
    power = np.mean(np.abs(out) ** 2)
    out += np.sqrt(power / 10 ** (snr_db / 10) / 2) * (rng.standard_normal(count)
                                                        + 1j * rng.standard_normal(count))
    i = np.clip(np.round(out.real), -32768, 32767).astype(int)
    q = np.clip(np.round(out.imag), -32768, 32767).astype(int)
    return i, q


def write_stimulus(path, settings, channels, samples):
    sample_file = os.path.join(os.path.dirname(path), "samples.hex")
    with open(sample_file, "w") as handle:
        for i, q in samples:
            for a, b in zip(i, q):
                handle.write(f"{(b & 0xFFFF) << 16 | (a & 0xFFFF):08x}\n")
    with open(path, "w") as handle:
        fields = [len(channels)] + [settings[name] for name in (
            "kp", "ki", "runaway", "max_cycles", "idle", "flags", "restarts", "injects")]
        handle.write(" ".join(map(str, fields)) + f" {sample_file}\n")
        offset = 0
        for channel, (i, _) in zip(channels, samples):
            handle.write(f"{channel['ch']} {channel['plan_field']} {channel['mod']} "
                         f"{channel['inc']} {len(i)} {offset}\n")
            offset += len(i)


# RUN AND COMPARE
def run_bench(name, settings, channels, samples, seed, track_permille=0):
    out_dir = os.path.join(BUILD, name)
    os.makedirs(out_dir, exist_ok=True)
    stim = os.path.join(out_dir, "stim.txt")
    write_stimulus(stim, settings, channels, samples)
    env = dict(os.environ, SEED=str(seed), OMP_NUM_THREADS="2")
    result = subprocess.run([os.path.join(ROOT, "dv", "vsim"), "tb_timing", "dv/timing/tb.f",
                             os.path.join(BUILD, "tb"), f"+stim={stim}", f"+out={out_dir}",
                             f"+track_permille={track_permille}"],
                            cwd=ROOT, env=env, capture_output=True, text=True)
    print(result.stdout[-3000:], end="")
    if result.returncode != 0 or "FAIL" in result.stdout:
        print(result.stderr[-2000:])
        print("FAIL: testbench did not pass")
        sys.exit(1)
    return read_logs(out_dir)


def read_logs(out_dir):
    names = ["serial", "cycle", "ch", "seq", "reinit", "restart", "repeat_job", "first_ontime",
             "gap", "los", "sparity", "farrow_new", "owed", "t4_phase", "base0", "mu0", "base1",
             "mu1", "i", "q", "plan", "modulation", "track", "step"]
    jobs = []
    with open(os.path.join(out_dir, "jobs.txt")) as handle:
        for line in handle:
            fields = line.split()
            jobs.append(dict(zip(names, map(int, fields[1:]))))
    t2 = {}
    loop = {}
    injects = {}
    with open(os.path.join(out_dir, "outputs.txt")) as handle:
        for line in handle:
            fields = line.split()
            values = list(map(int, fields[1:]))
            if fields[0] == "T":
                t2[values[0]] = dict(zip(["i", "q", "ontime", "gap", "los", "sparity", "restart",
                                          "timing_lock", "tsnap", "ch", "step"], values[1:]))
            elif fields[0] == "L":
                loop[values[0]] = values[1]
            else:
                injects[values[0]] = values[1]
    return jobs, t2, loop, injects


def compare(settings, jobs, t2, loop, injects):
    model = TimingModel(settings["kp"], settings["ki"], settings["runaway"])
    mismatches = 0
    history = {}
    for job in jobs:
        job["flip_ram"] = injects.get(job["serial"], 0)
        expected_t2, expected_loop = model.job(job)
        serial = job["serial"]
        got_t2 = t2.get(serial)
        if (expected_t2 is None) != (got_t2 is None):
            mismatches += 1
            print(f"job {serial}: T/2 presence differs, model {expected_t2}, RTL {got_t2}")
        elif expected_t2 is not None:
            for field, value in expected_t2.items():
                if got_t2[field] != value:
                    mismatches += 1
                    if mismatches < 20:
                        print(f"job {serial} ch {job['ch']}: T/2 {field} RTL {got_t2[field]} "
                              f"model {value}")
        if expected_loop != loop.get(serial):
            mismatches += 1
            if mismatches < 20:
                print(f"job {serial} ch {job['ch']}: loop RTL {loop.get(serial)} "
                      f"model {expected_loop}")
        if expected_t2 is not None:
            integ = model.channels[job["ch"]].integ
            history.setdefault(job["ch"], []).append((expected_t2, expected_loop, integ))
    return mismatches, history


def coverage(jobs, injects):
    counts = {
        "plan 0": sum(job["plan"] == 0 for job in jobs),
        "plan 1": sum(job["plan"] == 1 for job in jobs),
        "plan 2": sum(job["plan"] == 2 for job in jobs),
        "plan 3": sum(job["plan"] == 3 for job in jobs),
        "repeat": sum(job["repeat_job"] for job in jobs),
        "owed 2": sum(job["owed"] == 2 for job in jobs),
        "owed 0": sum(job["owed"] == 0 for job in jobs),
        "base 3": sum(job["owed"] >= 1 and job["base0"] == 1 for job in jobs),
        "restart": sum(job["restart"] for job in jobs),
        "step": sum(job["step"] for job in jobs),
        "track": sum(job.get("track", 0) for job in jobs),
        "inject 1": sum(ram == 1 for ram in injects.values()),
        "inject 2": sum(ram == 2 for ram in injects.values()),
        "inject 3": sum(ram == 3 for ram in injects.values()),
    }
    return counts


# TESTS
def bitexact(seed):
    rng = np.random.default_rng(seed)
    # 7.2 Msym/s is above the range on purpose, so its NCO owes many repeat jobs
    rates = [(6.952e6, 5), (5.0e6, 7), (2.5e6, 3), (3.0e6, 1), (1.2e6, 0), (1.6e6, 4), (7.2e6, 2)]
    channels = []
    samples = []
    for n, (rs, modulation) in enumerate(rates):
        plan, inc = rate_words(rs)
        drift = rng.uniform(-3e-4, 3e-4)
        channels.append({"ch": 3 * n + 1, "plan_field": 3 if n == 3 else plan, "mod": modulation,
                         "inc": inc})
        samples.append(rrc_signal(rng, rs, drift, rng.uniform(0.12, 0.25), modulation, 6000,
                                  rng.uniform(0, 1), 30.0))
    # KP 4 and KI 11, narrowed by 2 and 4 in lock
    settings = {"kp": 4 | 2 << 5, "ki": 11 | 4 << 5, "runaway": 600, "max_cycles": 400000,
                "idle": 150,
                "flags": 3, "restarts": 5, "injects": 3}
    # The tracking bit toggles about every 100 jobs of a channel and holds the lock gear
    jobs, t2, loop, injects = run_bench("bitexact", settings, channels, samples, seed,
                                        track_permille=10)
    mismatches, history = compare(settings, jobs, t2, loop, injects)
    counts = coverage(jobs, injects)
    counts["timing lock"] = sum(record[0]["timing_lock"] for records in history.values()
                                for record in records)
    print("jobs", len(jobs), "T/2", len(t2), "loop", len(loop), counts)
    missing = [name for name, count in counts.items() if count == 0]
    if missing:
        print(f"FAIL: stimulus never hit {missing}")
        sys.exit(1)
    if mismatches:
        print(f"FAIL: {mismatches} mismatches against the model")
        sys.exit(1)
    print("PASS: RTL matches the model bit for bit")


def pull_in(seed):
    rng = np.random.default_rng(seed)
    # The TIMING_LOOP reset value
    settings = {"kp": 6 | 1 << 5, "ki": 16 | 2 << 5, "runaway": 600, "max_cycles": 1400000,
                "idle": 0, "flags": 0, "restarts": 0, "injects": 0}
    cases = [
        {"ch": 2, "rs": 5.0e6, "drift": 100e-6, "mod": 1, "runaway": False},
        {"ch": 9, "rs": 2.5e6, "drift": -100e-6, "mod": 3, "runaway": False},
        {"ch": 17, "rs": 1.3e6, "drift": 100e-6, "mod": 5, "runaway": False},
        {"ch": 30, "rs": 6.0e6, "drift": 2000e-6, "mod": 1, "runaway": True},
    ]
    channels = []
    samples = []
    for case in cases:
        plan, inc = rate_words(case["rs"])
        case["inc"] = inc
        count = 60000 if case["rs"] < 2e6 else 30000
        channels.append({"ch": case["ch"], "plan_field": plan, "mod": case["mod"], "inc": inc})
        samples.append(rrc_signal(rng, case["rs"], case["drift"], 0.2, case["mod"], count,
                                  rng.uniform(0, 1), 35.0))
    jobs, t2, loop, injects = run_bench("pull_in", settings, channels, samples, seed)
    mismatches, history = compare(settings, jobs, t2, loop, injects)
    if mismatches:
        print(f"FAIL: {mismatches} mismatches against the model")
        sys.exit(1)

    failed = False
    limit = settings["runaway"] << 8
    for case in cases:
        records = history[case["ch"]]
        ontime = [record for record in records if record[0]["ontime"]]
        tail = ontime[-1000:]
        integ = np.mean([record[2] for record in tail])
        expected = case["inc"] * (1 / (1 + case["drift"]) - 1)
        locked = np.mean([record[0]["timing_lock"] for record in tail])
        runaway = any(record[0]["tsnap"] >> 11 for record in ontime)
        first_lock = next((n for n, record in enumerate(ontime) if record[0]["timing_lock"]), None)
        print(f"ch {case['ch']} Rs {case['rs'] / 1e6} drift {case['drift'] * 1e6:.0f} ppm: "
              f"mean integrator {integ:.0f}, expected {expected:.0f}, limit {limit}, "
              f"lock {locked:.2f} of the last 1000 symbols, first lock at symbol {first_lock}, "
              f"runaway {runaway}")
        if case["runaway"]:
            if not runaway:
                print("FAIL: runaway not flagged beyond the limit")
                failed = True
            if locked > 0.01:
                print("FAIL: timing lock shown on more than 1% of the symbols of a slipping channel")
                failed = True
        else:
            if runaway or abs(integ - expected) > 0.2 * abs(expected) or locked < 0.9:
                print("FAIL: loop did not pull in")
                failed = True
    if failed:
        sys.exit(1)
    print("PASS: loops pulled in, the runaway limit tripped and the slipping channel showed no lock")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=["bitexact", "pull_in"])
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    {"bitexact": bitexact, "pull_in": pull_in}[args.test](args.seed)


if __name__ == "__main__":
    main()
