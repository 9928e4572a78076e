#!/usr/bin/env python3
import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from drift_model_trace import recommended_words  # noqa: E402
from model.channel import Channel  # noqa: E402
from model.eq import REFERENCE, at_multiplier  # noqa: E402
from model.monitor import ST_TRACK  # noqa: E402
from quarter_trace import case_samples  # noqa: E402

# COLUMNS OF A JOB
FIELDS = ("err_i", "err_q", "dec_i", "dec_q", "state", "lock", "burst_ref", "gear",
          "agc_gain", "iq_gain", "iq_phase", "dc_i", "dc_q",
          "timing_integrator", "timing_loop", "timing_mu",
          "carrier_phase", "carrier_freq", "carrier_mean", "carrier_det",
          "main_r", "main_i", "ffe_energy", "ffe_centroid", "dfe_energy", "dfe_r", "dfe_i",
          "bias_r", "bias_i")
COLUMN = {name: n for n, name in enumerate(FIELDS)}

LOOPS = ("agc", "timing", "carrier", "ffe", "dfe")


class Probe:
    """Loop state of a model channel after every symbol job, beside the monitor's inputs.

    A loop can be frozen from the first locked TRACK job on, to test whether the error power
    still surges without it."""

    def __init__(self, channel, freeze=()):
        self.rows = []
        self.freeze = set(freeze)
        self.frozen = False
        self.timing = (0, 0)
        self.carrier = None
        samplepath, carrier, equalizer = channel.samplepath, channel.carrier, channel.equalizer
        timing_step, carrier_update, agc_step = (samplepath.timing.step, carrier.update,
                                                 samplepath.agc.step)
        equalizer_filter, monitor_step = equalizer.filter, channel.monitor.step

        def timing_traced(job, y, rate_plan, mod, kp, ki, runaway):
            timing = samplepath.timing
            held = timing.integrator
            sample, loop = timing_step(job, y, rate_plan, mod, kp, ki, runaway)
            if loop is not None:
                if self.frozen and "timing" in self.freeze:
                    timing.integrator = held
                    loop = held
                mu = job["steps"][-1][0] if job["steps"] else 0
                self.timing = (loop, mu)
            return sample, loop

        def agc_traced(*args, **kwargs):
            agc = samplepath.agc
            held = (agc.gain, agc.iq_gain, agc.iq_phase, agc.dc_i, agc.dc_q)
            out = agc_step(*args, **kwargs)
            if self.frozen and "agc" in self.freeze:
                agc.gain, agc.iq_gain, agc.iq_phase, agc.dc_i, agc.dc_q = held
            return out

        def carrier_traced(q, decision, err, ctl, cfg, profile_word, stats_window):
            held = (carrier.dev, carrier.freq)
            loop = carrier_update(q, decision, err, ctl, cfg, profile_word, stats_window)
            if self.frozen and "carrier" in self.freeze:
                # Only the integrator is held, the phase must keep up with the offset
                carrier.dev, carrier.freq = held
            self.carrier = loop
            return loop

        def filter_traced(mid, ontime, mode, *args, **kwargs):
            if self.frozen and {"ffe", "dfe"} & self.freeze:
                held = (list(equalizer.ffe), list(equalizer.dfe), equalizer.bias)
                y = equalizer_filter(mid, ontime, mode, *args, **kwargs)
                if "ffe" in self.freeze:
                    equalizer.ffe, equalizer.bias = held[0], held[2]
                if "dfe" in self.freeze:
                    equalizer.dfe = held[1]
                return y
            return equalizer_filter(mid, ontime, mode, *args, **kwargs)

        def monitor_traced(decision, err, state, cfg, hit_detect, **kwargs):
            monitor = channel.monitor
            before = (monitor.lock, monitor.burst_ref, monitor.gear)
            result = monitor_step(decision, err, state, cfg, hit_detect, **kwargs)
            if before[0] and state == ST_TRACK:
                self.frozen = bool(self.freeze)
            agc = samplepath.agc
            taps = [at_multiplier(tap) for tap in equalizer.ffe]
            power = [w_r * w_r + w_i * w_i for w_r, w_i in taps]
            energy = sum(power)
            centroid = sum(k * p for k, p in enumerate(power)) / max(energy, 1)
            dfe = [at_multiplier(tap) for tap in equalizer.dfe]
            dfe_out = equalizer.dfe_output()
            loop = self.carrier
            self.rows.append((err[0], err[1], decision[0], decision[1], state, int(before[0]),
                              before[1], before[2], agc.gain, agc.iq_gain, agc.iq_phase,
                              agc.dc_i, agc.dc_q, samplepath.timing.integrator, self.timing[0],
                              self.timing[1], loop["phase"], loop["loop_freq"],
                              carrier.mean, loop["det"], taps[REFERENCE][0], taps[REFERENCE][1],
                              energy, round(1000 * centroid),
                              sum(b_r * b_r + b_i * b_i for b_r, b_i in dfe), dfe_out[0],
                              dfe_out[1], equalizer.bias[0], equalizer.bias[1]))
            return result

        samplepath.timing.step = timing_traced
        samplepath.agc.step = agc_traced
        carrier.update = carrier_traced
        equalizer.filter = filter_traced
        channel.monitor.step = monitor_traced


def run_case(item):
    """The quiet channel of quarter_trace.py at the same seed, without the turned copies."""
    mod, esn0, ch, args = item
    samples, rs = case_samples(mod, esn0, ch, args)
    globals_ = {"timing_loop": int(args.timing_loop, 0)} if args.timing_loop else None
    channel = Channel(ch, recommended_words(mod, rs), globals_)
    probe = Probe(channel, [name for name in args.freeze.split(",") if name])
    channel.run(samples)
    return mod, esn0, ch, np.array(probe.rows, dtype=np.int64)


def main():
    parser = argparse.ArgumentParser(
        description="Loop states of the quiet channels of quarter_trace.py, job by job.")
    parser.add_argument("out", help="npz file")
    parser.add_argument("--cases", default="3:40,7:40", help="MOD:Es/N0 pairs")
    parser.add_argument("--channels", type=int, default=4)
    parser.add_argument("--hits", type=int, default=48, help="as quarter_trace.py, for length")
    parser.add_argument("--spacing", type=int, default=400)
    parser.add_argument("--settle", type=int, default=14000)
    parser.add_argument("--rs", type=float, default=5.0, help="Msym/s")
    parser.add_argument("--offset", type=float, default=50e3, help="largest carrier offset, Hz")
    parser.add_argument("--drift", type=float, default=20.0, help="ppm")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--freeze", default="",
                        help="loops held from the first locked TRACK job on: " + ",".join(LOOPS))
    parser.add_argument("--timing-loop", default="", help="TIMING_LOOP in place of its reset value")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    pairs = [(int(item.split(":")[0]), float(item.split(":")[1]))
             for item in args.cases.split(",")]
    items = [(mod, esn0, ch, args) for mod, esn0 in pairs for ch in range(args.channels)]
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    store = {"fields": np.array(FIELDS)}
    with Pool(args.jobs) as pool:
        for mod, esn0, ch, rows in pool.imap_unordered(run_case, items):
            store[f"m{mod}_e{esn0:g}_c{ch}"] = rows
            locked = int(np.sum((rows[:, COLUMN["state"]] == ST_TRACK)
                                & (rows[:, COLUMN["lock"]] == 1)))
            print(f"MOD {mod} {esn0:g} dB channel {ch}: {len(rows)} jobs, {locked} locked TRACK",
                  flush=True)
    np.savez_compressed(args.out, **store)


if __name__ == "__main__":
    main()
