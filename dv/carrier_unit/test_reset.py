#!/usr/bin/env python3
"""Reset in mid-traffic: jobs in flight vanish, and every channel restarts from its reinit job."""
import os
import re
import sys

import numpy as np

import signals
import unit_run

SEED = int(os.environ.get("SEED", "1"))
CHANNELS = 8
SYMBOLS = 800
RESET_ROUND = 400


def main():
    rng = np.random.default_rng(SEED)
    profiles = [unit_run.profile_word((0, 1), (2, 6), (3, 9))] * 4
    streams = [signals.rotated_stream(rng, 5, SYMBOLS, freq=rng.uniform(-0.01, 0.01),
                                      phase0=rng.uniform(0, 6.28), snr_db=30)
               for _ in range(CHANNELS)]
    jobs = []
    for n in range(SYMBOLS):
        gear = 0 if n < 300 else 1 if n < 500 else 2
        for ch, (y, ym) in enumerate(streams):
            jobs.append(unit_run.make_job(ch=ch, reinit=int(n in (0, RESET_ROUND)), mod=5,
                                          gear=gear, y=y[n], ym=ym[n], window=1 << 28))
    reset_job = RESET_ROUND * CHANNELS
    results, log = unit_run.run_jobs("reset", profiles, 200, jobs, seed=SEED,
                                      plusargs=[f"+reset_job={reset_job}"])
    match = re.search(r"reset in cycle \d+ with (\d+) jobs in flight", log)
    killed = int(match.group(1)) if match else -1
    missing = [index for index, result in enumerate(results) if result is None]
    expect = list(range(reset_job - killed, reset_job))
    errors, _ = unit_run.compare(jobs, results, profiles, 200, allow_missing=set(expect))
    print(f"{len(jobs)} jobs, {errors} differ from the reference, {len(missing)} lost at the reset")
    if killed <= 0 or missing != expect:
        errors += 1
        print(f"lost jobs {missing[:5]}... do not match the {killed} jobs in flight")
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
