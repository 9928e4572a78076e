#!/usr/bin/env python3
"""Loop filter bit for bit against the reference: step, ramp, window limits, gears, freeze, parity,
and the window-edge and limit flags of the applied frequency."""
import os
import sys

import numpy as np

import carrier_ref as ref
import signals
import unit_run

SEED = int(os.environ.get("SEED", "1"))
LENGTH = 1500
TURN = 2 ** 32


def carrier_units(cycles_per_symbol):
    return int(round(cycles_per_symbol * TURN))


def scenarios(rng):
    """Per channel, a list of jobs. Channels run interleaved."""
    streams = {}

    # 0: phase step of 20 degrees, PD then NARROW then TRACK
    y, ym = signals.rotated_stream(rng, 5, LENGTH, phase0=np.radians(20), snr_db=35)
    gears = [0] * 300 + [1] * 300 + [2] * (LENGTH - 600)
    streams[0] = [dict(mod=5, y=y[n], ym=ym[n], gear=gears[n]) for n in range(LENGTH)]

    # 1: ramp, offset 0.002 of Rs, window 0.01, centre 0
    y, ym = signals.rotated_stream(rng, 5, LENGTH, freq=0.002, snr_db=35)
    gears = [0] * 500 + [1] * 400 + [2] * (LENGTH - 900)
    streams[1] = [dict(mod=5, y=y[n], ym=ym[n], gear=gears[n], window=carrier_units(0.01),
                       tau_acq=round(17.9 * 1024)) for n in range(LENGTH)]

    # 2: offset 0.01 outside a window of 0.004, then the centre moves to 0.008
    y, ym = signals.rotated_stream(rng, 3, LENGTH, freq=0.01, snr_db=30)
    streams[2] = [dict(mod=3, y=y[n], ym=ym[n], gear=0, window=carrier_units(0.004),
                       centre_load=int(n == 700), centre=carrier_units(0.008),
                       profile=1) for n in range(LENGTH)]

    # 3: QPSK DD acquisition, freeze from 600 to 800, window above a quarter of Rs
    y, ym = signals.rotated_stream(rng, 0, LENGTH, freq=-0.003, phase0=1.0, snr_db=20)
    streams[3] = [dict(mod=0, y=y[n], ym=ym[n], gear=0, acq_det=2, window=(1 << 32) - 1,
                       freeze=int(600 <= n < 800), profile=2) for n in range(LENGTH)]

    # 4: 1024-QAM negative phase step, reinit at 1000, the hand-over gear first
    y, ym = signals.rotated_stream(rng, 7, LENGTH, phase0=-0.3, snr_db=40)
    streams[4] = [dict(mod=7, y=y[n], ym=ym[n], gear=3 if n < 200 else 1 if n < 500 else 2,
                       reinit=int(n == 1000), tau_narrow=round(40.5 * 1024), profile=3)
                  for n in range(LENGTH)]

    # 5: cross constellation 128-QAM with CPD selected, which runs as PD, limit check,
    # parity hit at 1000
    y, ym = signals.rotated_stream(rng, 4, LENGTH, freq=0.0005, snr_db=35)
    streams[5] = [dict(mod=4, y=y[n], ym=ym[n], gear=0 if n < 700 else 2, acq_det=1,
                       limit=carrier_units(0.0003), inject=int(n == 999)) for n in range(LENGTH)]

    # 6: cross constellation 32-QAM with a small offset through all three gears
    y, ym = signals.rotated_stream(rng, 2, LENGTH, freq=0.0004, phase0=0.2, snr_db=30)
    gears = [0] * 400 + [1] * 400 + [2] * (LENGTH - 800)
    streams[6] = [dict(mod=2, y=y[n], ym=ym[n], gear=gears[n]) for n in range(LENGTH)]

    # 7: offset 0.0045 just outside a window of 0.004, carried by the proportional path, with
    # a limit of 0.0042 that the integrator alone stays below
    y, ym = signals.rotated_stream(rng, 3, LENGTH, freq=0.0045, snr_db=30)
    streams[7] = [dict(mod=3, y=y[n], ym=ym[n], gear=0 if n < 600 else 1,
                       window=carrier_units(0.004), limit=carrier_units(0.0042), profile=1)
                  for n in range(LENGTH)]
    return streams


def main():
    rng = np.random.default_rng(SEED)
    profiles = [unit_run.profile_word((1, 3), (3, 8), (4, 11)),
                unit_run.profile_word((1, 4), (3, 9), (4, 11)),
                unit_run.profile_word((1, 4), (3, 9), (4, 11)),
                unit_run.profile_word((1, 5), (3, 8), (4, 11))]
    streams = scenarios(rng)
    jobs = []
    for n in range(LENGTH):
        for ch, stream in streams.items():
            jobs.append(unit_run.make_job(ch=ch, reinit=int(n == 0) | stream[n].pop("reinit", 0),
                                          **stream[n]))
    # the job after an injected write reads bad parity
    parity_jobs = set()
    pending = {}
    for index, job in enumerate(jobs):
        if pending.pop(job["ch"], False):
            job["parity_hit"] = 1
            parity_jobs.add(index)
        if job["inject"]:
            pending[job["ch"]] = True

    # the second run places the FFE output late and the DFE short, as in the equalizer
    parameters = {}
    if len(sys.argv) > 1 and sys.argv[1] == "--offsets":
        parameters = {"Y_OFFSET": 17, "DFE_LATENCY": 1}
    name = "loop_offsets" if parameters else "loop"
    results = unit_run.run_jobs(name, profiles, 256, jobs, seed=SEED, parameters=parameters)
    errors, expected = unit_run.compare(jobs, results, profiles, 256)
    print(f"{len(jobs)} jobs, {errors} differ from the reference")

    # behaviour the reference must show, so that the comparison means something
    def series(ch, key):
        return [expected[i][key] for i, job in enumerate(jobs) if job["ch"] == ch]

    checks = []
    phase = np.array(series(0, "phase")) / TURN * 360
    settled = (phase[-200:] - 20 + 45) % 90 - 45
    checks.append(("phase step settles within 2 degrees", np.max(np.abs(settled)) < 2))
    freq = np.array(series(1, "loop_freq")) / TURN
    checks.append(("ramp tracked within 1e-4 of Rs", abs(np.mean(freq[-200:]) - 0.002) < 1e-4))
    freq = np.array(series(2, "loop_freq"))
    edge = carrier_units(0.004)
    checks.append(("integrator stops at the window edge",
                   np.max(freq[:700]) == edge and np.min(freq[:700]) >= -edge))
    pinned = np.array(series(2, "pinned"))
    beyond = np.array(series(2, "beyond"))
    checks.append(("integrator held at the edge flagged until the window moves",
                   np.all(pinned[400:700] == 1) and np.all(pinned[1000:] == 0)))
    checks.append(("no limit flag at the reset limit", np.all(beyond == 0)))
    held = np.array(series(7, "loop_freq"))
    beyond = np.array(series(7, "beyond"))
    checks.append(("limit judges the applied frequency, not the held integrator",
                   np.all(np.array(series(7, "pinned"))[300:] == 1) and
                   np.all(beyond[300:] == 1) and np.max(held) < carrier_units(0.0042)))
    checks.append(("no edge flag while the window holds the ramp",
                   np.all(np.array(series(1, "pinned")) == 0)))
    low, high = carrier_units(0.008) - edge, carrier_units(0.008) + edge
    checks.append(("window follows the new centre",
                   np.all((freq[700:] >= low) & (freq[700:] <= high))
                   and abs(np.mean(freq[-100:]) / TURN - 0.01) < 2e-4))
    freq = np.array(series(3, "loop_freq")) / TURN
    checks.append(("DD pulls in a QPSK offset", abs(np.mean(freq[-200:]) + 0.003) < 1e-4))
    freq = np.array(series(3, "loop_freq"))
    checks.append(("frozen frequency constant", np.all(freq[600:800] == freq[600])))
    alias = series(5, "alias")
    checks.append(("limit flags the loop frequency", alias[990] == 1))
    got_parity = sum(result["parity"] for result in results if result)
    checks.append(("one parity error reported", got_parity == 1))
    for name, ok in checks:
        print(f"{name}: {'yes' if ok else 'NO'}")
        errors += 0 if ok else 1
    print("PASS" if errors == 0 else "FAIL")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
