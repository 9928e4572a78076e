#!/usr/bin/env python3
import argparse
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import gen_case  # noqa: E402
from model.channel import FREQ_LIMIT_RESET, Channel  # noqa: E402
from model.constellation import points  # noqa: E402
from model.eq import ONE, REFERENCE  # noqa: E402
from model.recovery import ST_TRACK  # noqa: E402

# Per-channel reset values, as software leaves them
RECOMMENDED = {"tau": 0, "ring_w": 0, "mer_thr": 0, "dwell": 0x10000400, "timeout": 0x92009C40,
               "freq_step": 0x04000000, "freq_window": 0x08000000, "freq_limit": FREQ_LIMIT_RESET,
               "scurve_phase": 0, "los": 0x00100000, "occ": 0x00000010}


class LoggedChannel(Channel):
    """Keeps the state, the reference tap, the loop frequency and the error of every job."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.log = []

    def job(self, mid, ontime):
        super().job(mid, ontime)
        record = self.records[-1]
        tap = self.equalizer.ffe[REFERENCE]
        freq = self.status["loop_freq"]
        self.log.append((self.trace[-1][1], math.degrees(math.atan2(tap[1], tap[0])),
                         math.hypot(*tap) / ONE, freq - (1 << 32) if freq >> 31 else freq,
                         record["err_i"] ** 2 + record["err_q"] ** 2))


def axis_distance(angle):
    """Degrees from the nearest multiple of 90."""
    return (angle + 45.0) % 90.0 - 45.0


def run_case(job):
    name, mod, esn0, rs, echo, seed, symbols, skip, globals_ = job
    signal, _, _ = gen_case.synthesize(rs, mod, symbols + 2 * gen_case.SPAN + 4, drift_ppm=50.0,
                                       esn0=esn0, seed=seed, echo=echo)
    samples, clipped = gen_case.quantize(signal)
    plan, inc = gen_case.rate_words(rs)
    words = dict(RECOMMENDED, cfg=1 | (mod << 1) | (plan << 4), nco_inc=inc)
    channel = LoggedChannel(0, words, globals_)
    channel.run(samples)

    states = np.array([entry[0] for entry in channel.log])
    tracking = np.flatnonzero(states == ST_TRACK)
    result = {"name": name, "echo": echo, "clipped": clipped, "jobs": len(states)}
    if not len(tracking):
        return result
    entry = int(tracking[0])
    leaving = np.flatnonzero(states[entry:] != ST_TRACK)
    end = entry + int(leaving[0]) if len(leaving) else len(states)
    result.update(entry=entry, end=end, events=channel.trace[end][2] if end < len(states) else [])
    if end - entry <= skip:
        return result
    window = np.arange(entry + skip, end)
    log = [channel.log[n] for n in window]
    angle = np.unwrap(np.radians([entry[1] for entry in log]))
    freq = np.array([entry[3] for entry in log], dtype=float) * rs / 2**32
    error = np.mean([entry[4] for entry in log])
    power = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1)) * 512**2
    offset = np.array([axis_distance(entry[1]) for entry in log])
    result.update(measured=len(window),
                  angle_mean=float(np.mean(offset)), angle_rms=float(np.std(np.degrees(angle))),
                  angle_span=float(np.ptp(np.degrees(angle))), angle_worst=float(np.max(np.abs(offset))),
                  tap_gain=float(np.mean([entry[2] for entry in log])),
                  freq_mean=float(np.mean(freq)), freq_rms=float(np.std(freq)),
                  freq_worst=float(np.max(np.abs(freq))), mer=10 * math.log10(power / error))
    return result


def echo_text(echo):
    return "none" if echo is None else f"{abs(echo[0]):g} at {echo[1]:g} T"


def main():
    parser = argparse.ArgumentParser(
        description="Common phase of the FFE taps and the carrier loop frequency in TRACK, model channel.")
    parser.add_argument("--cases", default="qam256:inf:5,qam256:35:5,qam1024:inf:5,qam1024:38:5",
                        help="modulation:Es/N0 dB (inf for no noise):Msym/s, comma separated")
    parser.add_argument("--echoes", default="none,0.3:0.5,0.3:2",
                        help="none or gain:delay in symbols, comma separated")
    parser.add_argument("--symbols", type=int, default=20000)
    parser.add_argument("--skip", type=int, default=500, help="TRACK jobs left out after the entry")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--max-angle", type=float, default=None,
                        help="fail when the reference tap leaves its axis by more than this, degrees")
    parser.add_argument("--eq-phase", type=lambda text: int(text, 0), default=None,
                        help="EQ_PHASE, the reset value by default")
    parser.add_argument("--eq-anchor", type=lambda text: int(text, 0), default=None,
                        help="EQ_ANCHOR, the reset value by default")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    globals_ = {name: value for name, value in (("eq_phase", args.eq_phase), ("eq_anchor", args.eq_anchor))
                if value is not None}
    jobs = []
    for text in args.cases.split(","):
        mod_name, esn0, rate = text.split(":")
        for echo_item in args.echoes.split(","):
            echo = None if echo_item == "none" else tuple(float(part) for part in echo_item.split(":"))
            jobs.append((text, gen_case.mod_code(mod_name), None if esn0 == "inf" else float(esn0),
                         float(rate) * 1e6, echo, args.seed, args.symbols, args.skip, globals_))
    with Pool(args.jobs) as pool:
        results = pool.map(run_case, jobs)

    failed = []
    print("case | echo | TRACK entry | jobs | MER dB | tap 8 off axis, mean and worst deg | "
          "common phase rms and span deg | loop freq mean and rms Hz | worst Hz")
    for result in results:
        label = f"{result['name']} | {echo_text(result['echo'])}"
        if "entry" not in result:
            print(f"{label} | no TRACK in {result['jobs']} jobs")
            failed.append(f"{label} does not reach TRACK")
            continue
        left = result["end"] < result["jobs"]
        exit_text = f" | leaves TRACK on job {result['end']} ({' '.join(result['events'])})" if left else ""
        if "measured" not in result:
            print(f"{label} | {result['entry']}{exit_text}")
            failed.append(f"{label} leaves TRACK")
            continue
        print(f"{label} | {result['entry']} | {result['measured']} | {result['mer']:.2f} | "
              f"{result['angle_mean']:+.3f} {result['angle_worst']:.3f} | "
              f"{result['angle_rms']:.3f} {result['angle_span']:.3f} | "
              f"{result['freq_mean']:+.1f} {result['freq_rms']:.1f} | {result['freq_worst']:.1f}"
              + exit_text + (f" | {result['clipped']} clipped" if result["clipped"] else ""))
        if left:
            failed.append(f"{label} leaves TRACK")
        if args.max_angle is not None and result["angle_worst"] > args.max_angle:
            failed.append(f"{label} tap 8 {result['angle_worst']:.3f} degrees off its axis")
    print("FAIL: " + ", ".join(failed) if failed else "PASS: every case tracks"
          + ("" if args.max_angle is None else f" with tap 8 within {args.max_angle} degrees of its axis"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
