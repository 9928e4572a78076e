"""Runs job lists through the carrier testbench and compares them with the reference."""
import os

import carrier_ref as ref
import sim

FIELDS = ["ch", "reinit", "gear", "freeze", "centre_load", "centre", "mod", "acq_det", "tau_acq",
          "tau_narrow", "scurve", "scurve_det", "scurve_phase", "window", "limit", "profile"]
DEFAULT_JOB = {"ch": 0, "reinit": 0, "gear": 0, "freeze": 0, "centre_load": 0, "centre": 0,
               "mod": 5, "acq_det": 0, "tau_acq": 0, "tau_narrow": 0, "scurve": 0,
               "scurve_det": 0, "scurve_phase": 0, "window": 1 << 28, "limit": 1 << 30,
               "profile": 0, "y": (0, 0), "ym": (0, 0), "inject": 0, "ring_weight": 0, "x": None}


def profile_word(acq, narrow, track):
    fields = list(acq) + list(narrow) + list(track)
    return sum(value << (5 * index) for index, value in enumerate(fields))


def make_job(**changes):
    """A job; the FFE's centre pair is x and ym, with x equal to y unless given."""
    job = dict(DEFAULT_JOB)
    job.update(changes)
    if job["x"] is None:
        job["x"] = job["y"]
    return job


def run_jobs(name, profiles, stats_window, jobs, seed=1, parameters=None, plusargs=None):
    work = os.path.join(sim.BUILD, name)
    os.makedirs(work, exist_ok=True)
    in_name = os.path.join(work, "jobs.txt")
    out_name = os.path.join(work, "results.txt")
    with open(in_name, "w") as handle:
        handle.write("G " + " ".join(str(word) for word in profiles) + f" {stats_window}\n")
        for job in jobs:
            values = ([job[field] for field in FIELDS] + list(job["y"]) + list(job["ym"])
                      + [job["inject"], job["ring_weight"]] + list(job["x"]))
            handle.write(" ".join(str(int(value)) for value in values) + "\n")
    binary = sim.build("tb_carrier_unit", ["dv/carrier_unit/tb_carrier_unit.sv"], parameters)
    log = sim.run(binary, [f"+in={in_name}", f"+out={out_name}"] + (plusargs or []), seed=seed)
    results = [None] * len(jobs)
    with open(out_name) as handle:
        for line in handle:
            v = [int(x) for x in line.split()[1:]]
            results[v[0]] = {"z": (v[1], v[2]), "err_ffe": (v[3], v[4]), "parity": v[5],
                             "phase": v[6], "loop_freq": v[7], "coarse": v[8], "alias": v[9],
                             "det_active": v[10], "det_err": v[11], "stats_valid": v[12],
                             "stats": tuple(v[13:17]) if v[12] else None, "starvation": v[17],
                             "beyond": v[18], "pinned": v[19], "resolved": v[20],
                             "r3": v[21]}
    if plusargs is not None:
        return results, log
    return results


def compare(jobs, results, profiles, stats_window, expect_parity=None, limit=10,
            allow_missing=()):
    """Counts jobs whose outputs differ from the reference. Returns (mismatches, expected)."""
    model = ref.CarrierModel(profiles, stats_window)
    mismatches = 0
    expected = []
    for index, (job, got) in enumerate(zip(jobs, results)):
        want = model.job(job)
        if expect_parity is not None and index in expect_parity:
            want["parity"] = 1
        expected.append(want)
        if got is None and index in allow_missing:
            continue
        if got is None:
            mismatches += 1
            if mismatches <= limit:
                print(f"job {index}: no result")
            continue
        keys = [key for key in want if want[key] != got[key]]
        if keys:
            mismatches += 1
            if mismatches <= limit:
                print(f"job {index} ch {job['ch']}: " +
                      ", ".join(f"{key} {got[key]} want {want[key]}" for key in keys))
    return mismatches, expected
