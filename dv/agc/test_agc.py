#!/usr/bin/env python3
import argparse
import math
import os
import random
import sys

import numpy as np

import agc_model
from agc_model import TARGET
from agc_stream import Stream, compare

SPACING = 20
LIMITS = ["u_q", "y", "e_agc", "e_gain", "e_phase", "p", "p_step", "c", "c_step", "g",
          "g_step", "gear", "track", "track_limit", "p_n", "step_arm", "step_detect", "step_run",
          "step_los"]

# Every eighth channel owes no interpolants, as with NCO_INC at 0, so its block sums saturate
STALLED_NCO = ~(3 << 3)

# LEVEL_STEP values of the random streams: the reset value, tight ratios that trip on the
# random levels, one block to trip, a count that saturates the run, and the detector off
LEVEL_CHOICES = [agc_model.LEVEL_STEP_RESET, 0x1C048, 0x3E044, 0xFFFFF, 0x2F010, 0x00000]

# Convergence limits over the last fifth of the run
POWER_TOLERANCE_DB = 0.1
IMAGE_MIN_DB = 38.0
DC_MAX_DB = -30.0
RESUME_TOLERANCE_DB = 0.5  # first 1000 samples after the LOS dropout


def random_stream(rng, cycles, loop_choices, load=0.85, track_choices=None):
    stream = Stream()
    channels = range(32)
    last = {ch: -1000 for ch in channels}
    started = set()
    modulation = {ch: rng.randrange(8) for ch in channels}
    level = {ch: rng.choice([5, 40, 300, 900, 2000]) for ch in channels}
    dc = {ch: (rng.randint(-200, 200), rng.randint(-200, 200)) for ch in channels}
    los = {ch: False for ch in channels}
    seq = {ch: 0 for ch in channels}
    agc_loop = rng.choice(loop_choices)
    tracking = {ch: False for ch in channels}
    agc_track = rng.choice(track_choices) if track_choices else 0
    level_step = rng.choice(LEVEL_CHOICES)
    next_arm = 300
    counts = {"jobs": 0, "repeat": 0, "los": 0, "reinit": 0, "arm": 0, "spacing20": 0,
              "spacing_short": 0}
    for cycle in range(cycles):
        if rng.random() < 0.001:
            agc_loop = rng.choice(loop_choices)
        if track_choices and rng.random() < 0.001:
            agc_track = rng.choice(track_choices)
        if rng.random() < 0.001:
            level_step = rng.choice(LEVEL_CHOICES)
        arm, arm_ch = False, 0
        if cycle >= next_arm:
            arm, arm_ch = True, rng.randrange(32)
            next_arm = cycle + rng.randint(400, 900)
            counts["arm"] += 1

        job = None
        if rng.random() < load:
            exact = [ch for ch in channels if cycle - last[ch] == SPACING]
            short = [ch for ch in channels
                     if agc_model.WRITE_DELAY <= cycle - last[ch] < SPACING]
            ready = [ch for ch in channels if cycle - last[ch] >= SPACING]
            roll = rng.random()
            if exact and roll < 0.3:
                ch = rng.choice(exact)
            elif short and roll < 0.33:
                ch = rng.choice(short)
            elif ready:
                ch = rng.choice(ready)
            else:
                ch = None
            if ch is not None:
                spacing = cycle - last[ch]
                counts["spacing20"] += spacing == SPACING
                counts["spacing_short"] += spacing < SPACING
                last[ch] = cycle
                if rng.random() < 0.01:
                    modulation[ch] = rng.randrange(8)
                if rng.random() < (0.05 if los[ch] else 0.005):
                    los[ch] = not los[ch]
                if rng.random() < 0.002:
                    level[ch] = rng.choice([5, 40, 300, 900, 2000])
                reinit = ch not in started or rng.random() < 0.01
                started.add(ch)
                repeat = rng.random() < 0.06
                if repeat:
                    x_i = x_q = 0
                elif rng.random() < 0.01:
                    x_i, x_q = rng.choice([-2048, 2047]), rng.choice([-2048, 2047])
                else:
                    x_i = max(-2048, min(2047, round(rng.gauss(dc[ch][0], level[ch]))))
                    x_q = max(-2048, min(2047, round(rng.gauss(dc[ch][1], level[ch]))))
                job = {"ch": ch, "seq": seq[ch], "reinit": int(reinit), "repeat_job": int(repeat),
                       "restart": int(rng.random() < 0.02), "first_ontime": rng.randrange(2),
                       "nco": rng.getrandbits(41) & (STALLED_NCO if ch % 8 == 7 else -1),
                       "i": x_i, "q": x_q,
                       "gap": int(rng.random() < 0.02), "los": int(los[ch] and not repeat)}
                if track_choices:
                    if rng.random() < 0.01:
                        tracking[ch] = not tracking[ch]
                    job["track"] = int(tracking[ch])
                    counts["track"] = counts.get("track", 0) + tracking[ch]
                seq[ch] = (seq[ch] + 1) & 3
                counts["jobs"] += 1
                counts["repeat"] += repeat
                counts["los"] += job["los"]
                counts["reinit"] += reinit
        stream.add(job, modulation[ch] if job else 0, agc_loop, arm, arm_ch, agc_track,
                   level_step)
    return stream, counts


def test_random(seed, cycles):
    rng = random.Random(seed)
    failures = 0
    # Moderate loop shifts, then small shifts that drive every saturation.
    cases = [("random_moderate", [0x8AA9, 0x6886, 0xA99A, 0x4444]),
             ("random_small", [0x3000, 0x3111, 0x4321, 0x5202, 0x3FFF, 0x0000]),
             ("random_gear", [0x48AA9, 0x73444, 0x1A99A, 0x76886])]
    # TRACK shifts on jobs of tracking channels, some fields above the limit of 22
    tracks = [0x94A52, 0x8C631, 0xFFFFF, 0x18C63, 0xB5AD6, 0x00000, 0x94800, 0x0031F]
    for name, loops in cases + [("random_track", [0x48AA9, 0x3111, 0x76886])]:
        stream, counts = random_stream(rng, cycles, loops,
                                       track_choices=tracks if name == "random_track" else None)
        errors, got, model = compare(stream, name, seed, "agc-random")
        flagged = sum(flow["sparity"] for _, flow in got)
        print(f"{name}: {counts}, outputs {len(got)}, sparity {flagged}, errors {errors}")
        if flagged == 0 or counts["spacing20"] == 0:
            print(f"{name}: stream did not reach parity errors or 20-cycle spacing")
            errors += 1
        failures += errors
    print(f"limits reached: {dict(sorted(agc_model.HITS.items()))}")
    missing = set(LIMITS) - set(agc_model.HITS)
    if missing:
        print(f"limits never reached: {sorted(missing)}")
        failures += 1
    return failures


def rrc_taps(beta, sps, span):
    t = np.arange(-span * sps, span * sps + 1) / sps
    taps = np.zeros_like(t)
    for index, time in enumerate(t):
        if abs(time) < 1e-12:
            taps[index] = 1 - beta + 4 * beta / math.pi
        elif abs(abs(time) - 1 / (4 * beta)) < 1e-9:
            edge = math.pi / (4 * beta)
            taps[index] = beta / math.sqrt(2) * ((1 + 2 / math.pi) * math.sin(edge)
                                                 + (1 - 2 / math.pi) * math.cos(edge))
        else:
            taps[index] = (math.sin(math.pi * time * (1 - beta))
                           + 4 * beta * time * math.cos(math.pi * time * (1 + beta))) \
                / (math.pi * time * (1 - (4 * beta * time) ** 2))
    return taps / math.sqrt(np.sum(taps ** 2))


def impaired_signal(rng_np, modulation, count, sps=4):
    levels = {0: 2, 1: 4, 2: 6, 3: 8, 4: 12, 5: 16, 6: 24, 7: 32}[modulation]
    axis = np.arange(-(levels - 1), levels, 2)
    grid = np.array([complex(i, q) for i in axis for q in axis])
    corner = {2: 3, 4: 7, 6: 15}.get(modulation)
    if corner is not None:
        grid = grid[~((np.abs(grid.real) > corner) & (np.abs(grid.imag) > corner))]
    symbols = rng_np.choice(grid, count // sps + 40)
    upsampled = np.zeros(len(symbols) * sps, dtype=complex)
    upsampled[::sps] = symbols * math.sqrt(sps)
    clean = np.convolve(upsampled, rrc_taps(0.15, sps, 10), mode="same")[:count]
    clean /= math.sqrt(np.mean(np.abs(grid) ** 2))

    # 20 dB below the level that the reset gain maps to the target
    rms = agc_model.RESET_RMS / 10
    signal = clean * rms
    gain_ratio = 10 ** (1 / 20)
    phase = math.radians(3)
    rx_i = math.sqrt(gain_ratio) * signal.real
    rx_q = (signal.imag * math.cos(phase) + signal.real * math.sin(phase)) / math.sqrt(gain_ratio)
    dc = (0.25 * rms, -0.2 * rms)
    x_i = np.clip(np.round(rx_i + dc[0]), -2048, 2047).astype(int)
    x_q = np.clip(np.round(rx_q + dc[1]), -2048, 2047).astype(int)
    return signal / rms, x_i, x_q


def image_suppression(reference, output):
    basis = np.column_stack([reference, np.conj(reference), np.ones_like(reference)])
    coeff, *_ = np.linalg.lstsq(basis, output, rcond=None)
    return 20 * math.log10(abs(coeff[0]) / abs(coeff[1])), coeff


def test_converge(seed, samples):
    rng_np = np.random.default_rng(seed)
    # Acquire with shifts of 10, then track with 14 for the I/Q and DC loops.
    acquire_loop, track_loop = 0xAAAA, 0xAEEE
    acquire = int(os.environ.get("ACQUIRE", samples * 3 // 10))
    modulations = [1, 3, 5, 7]
    signals = {}
    for slot, modulation in enumerate(modulations):
        signals[slot] = impaired_signal(rng_np, modulation, samples)
    # A dropout marked LOS, with the input down to quantization noise
    dropout = range(samples // 2, samples // 2 + 3000)
    after = range(dropout.stop, dropout.stop + 1000)
    quiet = rng_np.integers(-1, 2, (2, len(dropout)))
    stream = Stream()
    for index in range(samples):
        agc_loop = acquire_loop if index < acquire else track_loop
        los = index in dropout
        for slot, modulation in enumerate(modulations):
            _, x_i, x_q = signals[slot]
            sample = (quiet[0][index - dropout.start], quiet[1][index - dropout.start]) if los \
                else (x_i[index], x_q[index])
            job = {"ch": 3 + 8 * slot, "seq": index & 3, "reinit": int(index == 0),
                   "repeat_job": 0, "restart": 0, "first_ontime": 0, "nco": 0,
                   "i": int(sample[0]), "q": int(sample[1]), "gap": 0, "los": int(los)}
            stream.add(job, modulation, agc_loop)
        for _ in range(SPACING - len(modulations)):
            stream.add(None, 0, agc_loop)
    errors, got, model = compare(stream, "converge", seed, "agc-converge")

    window = samples // 5
    for slot, modulation in enumerate(modulations):
        ch = 3 + 8 * slot
        output = np.array([complex(flow["i"], flow["q"]) for _, flow in got if flow["ch"] == ch])
        reference, x_i, x_q = signals[slot]
        tail = slice(len(output) - window, len(output))
        power_db = 10 * math.log10(np.mean(np.abs(output[tail]) ** 2) / TARGET[modulation])
        resume_db = 10 * math.log10(np.mean(np.abs(output[after.start:after.stop]) ** 2)
                                    / TARGET[modulation])
        input_irr, _ = image_suppression(reference[tail], (x_i + 1j * x_q)[tail])
        irr, coeff = image_suppression(reference[tail], output[tail])
        dc_db = 20 * math.log10(abs(coeff[2]) / math.sqrt(TARGET[modulation]) + 1e-12)
        state = model.state(ch)
        ok = (abs(power_db) <= POWER_TOLERANCE_DB and irr >= IMAGE_MIN_DB and dc_db <= DC_MAX_DB
              and abs(resume_db) <= RESUME_TOLERANCE_DB)
        print(f"converge mod {modulation}: power {power_db:+.3f} dB, "
              f"{resume_db:+.3f} dB after LOS, "
              f"image {input_irr:.1f} dB in, "
              f"{irr:.1f} dB out, DC {dc_db:.1f} dB, g {state['g'] / 2 ** 23:.3f}, "
              f"c {state['c'] / 2 ** 27:.4f}, p {state['p'] / 2 ** 28:.4f} "
              f"{'ok' if ok else 'out of tolerance'}")
        errors += not ok
    return errors


# LEVEL-STEP TEST
STEP_RATES = {1.0: 14, 3.5: 4, 7.0: 2}  # Msym/s and input samples per symbol
STEP_MODULATIONS = [0, 5, 7]
STEP_AGC_TRACK = 0x94A52  # TRACK shifts 18, 18, 18 and 20, so a held tracking bit shows
STEP_EARLY = 12000  # samples before the first step, which falls early in acquisition
STEP_EARLY_DB = -6
STEP_SETTLE = 20000  # samples before the quiet span
STEP_QUIET = 20000  # symbols that must pass without a flag
STEP_GAP = 24000  # samples between steps
STEP_DB = [6, -6, -6, 6]
STEP_LATENCY = 48  # symbols from the step to the flagged job, plus one sample
STEP_ES_N0_DB = 30.0
STEP_LEVEL_RMS = 200.0  # input RMS before the steps, in 12-bit LSBs
TRACK_OFF_LAG = 8  # symbols from the flag to the track off landing


def step_channel(rng_np, modulation, sps, count):
    """A 30 dB RRC-shaped signal that steps by STEP_EARLY_DB to STEP_LEVEL_RMS about STEP_EARLY
    samples after its start and by STEP_DB after the quiet span. Returns the samples, the owed
    counts and the step samples, the early step first."""
    clean = impaired_signal(rng_np, modulation, count + 64 * sps, sps)[0][:count]
    clean /= math.sqrt(np.mean(np.abs(clean) ** 2))
    noise_power = sps * 10 ** (-STEP_ES_N0_DB / 10)
    noise = (rng_np.standard_normal(count) + 1j * rng_np.standard_normal(count)) \
        * math.sqrt(noise_power / 2)
    gain = np.full(count, STEP_LEVEL_RMS)
    early = STEP_EARLY + int(rng_np.integers(16 * sps))
    gain[:early] /= 10 ** (STEP_EARLY_DB / 20)
    steps = [early]
    level = STEP_LEVEL_RMS
    for index, step_db in enumerate(STEP_DB):
        # anywhere in a block of 16 symbols
        start = STEP_SETTLE + STEP_QUIET * sps + index * STEP_GAP + int(rng_np.integers(16 * sps))
        level *= 10 ** (step_db / 20)
        gain[start:] = level
        steps.append(start)
    signal = (clean + noise) * gain
    x_i = np.clip(np.round(signal.real), -2048, 2047).astype(int)
    x_q = np.clip(np.round(signal.imag), -2048, 2047).astype(int)
    quarters = (np.arange(1, count + 1) * 4) // sps - (np.arange(count) * 4) // sps
    return x_i, x_q, quarters, steps


def test_step(seed):
    rng_np = np.random.default_rng(seed)
    channels = []
    for rate, sps in STEP_RATES.items():
        for modulation in STEP_MODULATIONS:
            channels.append(dict(ch=len(channels), rate=rate, sps=sps, modulation=modulation))
    length = {c["ch"]: STEP_SETTLE + STEP_QUIET * c["sps"] + len(STEP_DB) * STEP_GAP
              for c in channels}
    for c in channels:
        c["x_i"], c["x_q"], c["owed"], c["steps"] = step_channel(rng_np, c["modulation"], c["sps"],
                                                                 length[c["ch"]])
    # Odd steps of odd channels after the quiet span arrive with the tracking bit set. It
    # stays set until the track off lands after the flag, and is set again half way to the
    # next step. The early step falls in acquisition.
    for c in channels:
        track = np.zeros(length[c["ch"]], dtype=int)
        for index, start in enumerate(c["steps"][1:]):
            if (index + c["ch"]) % 2:
                track[start - STEP_GAP // 2:start + (STEP_LATENCY + TRACK_OFF_LAG)
                      * c["sps"]] = 1
        c["track"] = track
    # A channel that owes no interpolants and sits at full scale, so its block sums saturate
    saturate = len(channels)
    frames = max(length.values())
    stream = Stream()
    for frame in range(frames):
        for c in channels:
            n = frame
            if n >= length[c["ch"]]:
                stream.add(None, 0, 0x4CEEE, agc_track=STEP_AGC_TRACK)
                continue
            job = {"ch": c["ch"], "seq": n & 3, "reinit": int(n == 0), "repeat_job": 0,
                   "restart": 0, "first_ontime": 0, "nco": int(c["owed"][n]) << 3,
                   "i": int(c["x_i"][n]), "q": int(c["x_q"][n]), "gap": 0, "los": 0,
                   "track": int(c["track"][n])}
            stream.add(job, c["modulation"], 0x4CEEE, agc_track=STEP_AGC_TRACK)
        if frame < 2000:
            job = {"ch": saturate, "seq": frame & 3, "reinit": int(frame == 0), "repeat_job": 0,
                   "restart": 0, "first_ontime": 0, "nco": 0, "i": 2047, "q": -2048, "gap": 0,
                   "los": 0}
            stream.add(job, 0, 0x4CEEE, agc_track=STEP_AGC_TRACK)
        else:
            stream.add(None, 0, 0x4CEEE, agc_track=STEP_AGC_TRACK)
        for _ in range(SPACING - len(channels) - 1):
            stream.add(None, 0, 0x4CEEE, agc_track=STEP_AGC_TRACK)
    trace = []
    errors, got, model = compare(stream, "step", seed, "agc-step", trace=trace)

    flags = {c["ch"]: [] for c in channels}
    index = {c["ch"]: 0 for c in channels}
    for _, flow in got:
        ch = flow["ch"]
        if ch in flags:
            if flow["step"]:
                flags[ch].append(index[ch])
            index[ch] += 1
    held = {}
    for ch, age, hold, tracked in trace:
        held.setdefault(ch, []).append((age, hold, tracked))
    summary = {}
    for c in channels:
        ch, sps = c["ch"], c["sps"]
        found = flags[ch]
        bad = []
        if len(found) != len(c["steps"]):
            bad.append(f"{len(found)} flags for {len(c['steps'])} steps at {found[:8]}")
        for number, start in enumerate(c["steps"]):
            stop = c["steps"][number + 1] if number + 1 < len(c["steps"]) else length[ch]
            mine = [f for f in found if start < f < stop]
            if len(mine) != 1:
                bad.append(f"step {number} at {start}: flags {mine[:4]}")
                continue
            latency = (mine[0] - start) / sps
            step_db = STEP_DB[number - 1] if number else STEP_EARLY_DB
            phase = "tracking" if c["track"][start] else "acquisition"
            key = (c["rate"], "up" if step_db > 0 else "down",
                   phase if number else "early " + phase)
            summary[key] = max(summary.get(key, 0.0), latency)
            if mine[0] > start + STEP_LATENCY * sps + 1:
                bad.append(f"step {number}: latency {latency:.1f} symbols")
            age, hold, _ = held[ch][mine[0]]
            if age != 0 or not hold:
                bad.append(f"step {number}: flagged job reads age {age}, hold {hold}")
            for later in range(mine[0], min(stop, mine[0] + STEP_LATENCY * sps)):
                age, hold, tracked = held[ch][later]
                if tracked and not hold:
                    bad.append(f"step {number}: job {later} takes the TRACK shifts")
                    break
                if not tracked:
                    break
        early = [f for f in found if f <= c["steps"][0]]
        if early:
            bad.append(f"flags before the first step at {early[:4]}")
        print(f"step ch {ch}: {c['rate']} Msym/s mod {c['modulation']}, flags at "
              f"{found}, steps at {c['steps']} {'ok' if not bad else bad}")
        errors += len(bad)
    for key in sorted(summary):
        print(f"latency {key[0]} Msym/s step {key[1]} in {key[2]}: "
              f"at most {summary[key]:.1f} symbols")
    if "acc" not in agc_model.HITS:
        print("step: the block sums never saturated")
        errors += 1
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["random", "converge", "step"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=40000)
    parser.add_argument("--samples", type=int, default=100000)
    args = parser.parse_args()
    if args.mode == "random":
        failures = test_random(args.seed, args.cycles)
    elif args.mode == "step":
        failures = test_step(args.seed)
    else:
        failures = test_converge(args.seed, args.samples)
    print("PASS" if failures == 0 else f"FAIL: {failures} errors")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
