#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eq_ref  # noqa: E402
import eq_spec  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, "build", "tests", "eq")
NUM_CH = 32
SPACING_SLOTS = 24  # 48 cycles
QPSK, QAM16, QAM64, QAM256, QAM512, QAM1024 = 0, 1, 3, 5, 6, 7


def eq_step(cma=0, ffe_dd=0, dfe_dd=0, leak=0, bound=0xFFFF):
    return cma | ffe_dd << 4 | dfe_dd << 8 | leak << 12 | bound << 16


def eq_diverge(limit=0xFFFF, symbols=0):
    return limit | symbols << 16


SPIKE = 1 << eq_ref.SPIKE_BIT  # EQ_ANCHOR with tap 8 alone as reset taps


# CHANNEL

def raised_cosine(rolloff=0.25, span=4):
    """Raised-cosine pulse sampled at T/2."""
    time = np.arange(-2 * span, 2 * span + 1) / 2.0
    denominator = 1.0 - (2.0 * rolloff * time) ** 2
    singular = np.abs(denominator) < 1e-9
    pulse = np.sinc(time) * np.cos(np.pi * rolloff * time) / np.where(singular, 1.0, denominator)
    pulse[singular] = np.pi / 4 * np.sinc(1 / (2 * rolloff))
    return pulse


def root_raised_cosine(rolloff=0.15, span=16):
    """Unit-energy root-raised-cosine pulse sampled at T/2, the shape the start taps match."""
    time = np.arange(-2 * span, 2 * span + 1) / 2.0
    pulse = np.empty_like(time)
    for index, t in enumerate(time):
        if t == 0:
            pulse[index] = 1 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(4 * rolloff * t) - 1) < 1e-9:
            pulse[index] = rolloff / np.sqrt(2) * (
                (1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            pulse[index] = ((np.sin(np.pi * t * (1 - rolloff))
                             + 4 * rolloff * t * np.cos(np.pi * t * (1 + rolloff)))
                            / (np.pi * t * (1 - (4 * rolloff * t) ** 2)))
    return pulse


ECHO = {0: np.exp(0.35j), 3: 0.22 * np.exp(2.0j), 6: -0.1j}


def channel_samples(rng, modulation, count, snr_db, echo=ECHO, gain=1.0, symbols_out=None,
                    matched=False):
    """T/2 pairs (mid, on-time) of a QAM stream through an echo channel with AWGN.

    The pulse is a raised cosine, or the RRC pulse the start taps match when matched is set.
    """
    levels = eq_ref.LEVELS[modulation]
    symbols = (2 * rng.integers(0, levels, count) - levels + 1
               + 1j * (2 * rng.integers(0, levels, count) - levels + 1))
    upsampled = np.zeros(2 * count, dtype=complex)
    upsampled[0::2] = symbols
    response = root_raised_cosine() if matched else raised_cosine()
    echo_taps = np.zeros(max(echo) + 1, dtype=complex)
    for delay, value in echo.items():
        echo_taps[delay] = value
    # the pulse centre lags its symbol by four symbols, as the raised cosine of span 4 does
    lead = len(response) // 2 - 8
    signal = np.convolve(upsampled, np.convolve(response, echo_taps))[lead:lead + 2 * count]
    signal = signal * 512 * gain
    power = np.mean(np.abs(signal[200:]) ** 2)
    noise = np.sqrt(power / 10 ** (snr_db / 10) / 2) * (rng.standard_normal(2 * count)
                                                        + 1j * rng.standard_normal(2 * count))
    samples = signal + noise
    quantized = np.stack([np.clip(np.round(samples.real), -32768, 32767),
                          np.clip(np.round(samples.imag), -32768, 32767)], axis=-1)
    quantized = quantized.astype(np.int64)
    mid = np.vstack([np.zeros((1, 2), dtype=np.int64), quantized[1:-1:2]])
    ontime = quantized[0::2]
    if symbols_out is not None:
        symbols_out.extend(symbols)
    return mid, ontime


def white_samples(rng, modulation, count, snr_db):
    """Independent symbols at both T/2 phases, so every tap sees its own regressor."""
    levels = eq_ref.LEVELS[modulation]
    points = 2 * rng.integers(0, levels, (2 * count, 2)) - levels + 1
    power = 2 * (levels * levels - 1) / 3
    noise = rng.standard_normal((2 * count, 2)) * np.sqrt(power / 10 ** (snr_db / 10) / 2)
    samples = np.round(512 * (points + noise)).astype(np.int64)
    return samples[1::2], samples[0::2]


# SCENARIO

class Scenario:
    """Per-channel job lists, scheduled onto slots and run through both models."""

    def __init__(self):
        self.loops = {}
        self.jobs = {}

    def channel(self, ch, modulation, phase=-0.35):
        cos_value = int(round(np.cos(phase) * 16384))
        sin_value = int(round(np.sin(phase) * 16384))
        self.loops[ch] = (cos_value, sin_value, modulation)
        self.jobs[ch] = []

    def add(self, ch, mid, ontime, mode, step, diverge, reinit=0, inject=0, anchor=SPIKE, fine=0):
        modulation = self.loops[ch][2]
        self.jobs[ch].append((reinit, mode, modulation, step, diverge, anchor, fine, inject,
                              int(mid[0]), int(mid[1]), int(ontime[0]), int(ontime[1])))

    def schedule(self, rng, idle=0.0):
        """Round robin over the channels, one job per slot, 24 slots between jobs of a channel."""
        pending = {ch: list(jobs) for ch, jobs in self.jobs.items()}
        last = {ch: -SPACING_SLOTS for ch in pending}
        slots = []
        order = sorted(pending)
        turn = 0
        while any(pending.values()):
            slot = len(slots)
            chosen = None
            if rng.random() >= idle:
                for offset in range(len(order)):
                    ch = order[(turn + offset) % len(order)]
                    if pending[ch] and slot - last[ch] >= SPACING_SLOTS:
                        chosen = ch
                        turn = (turn + offset + 1) % len(order)
                        break
            if chosen is None:
                slots.append(None)
            else:
                slots.append((chosen, pending[chosen].pop(0)))
                last[chosen] = slot
        return slots

    def write_stimulus(self, path, slots):
        with open(path, "w") as out:
            for ch in range(NUM_CH):
                cos_value, sin_value, modulation = self.loops.get(ch, (16384, 0, 0))
                out.write(f"C {ch} {cos_value} {sin_value} {eq_ref.LEVELS[modulation]}\n")
            for slot in slots:
                if slot is None:
                    out.write("I\n")
                    continue
                ch, (reinit, mode, modulation, step, diverge, anchor, fine, inject, *pair) = slot
                out.write(f"J {ch} {reinit} {mode} {modulation} {step:x} {diverge:x} {anchor} {fine} {inject} "
                          + " ".join(str(value) for value in pair) + "\n")

    def reference(self):
        """Each channel alone through eq_ref."""
        model = eq_ref.Equalizer(NUM_CH)
        records = {}
        for ch, jobs in self.jobs.items():
            loop = eq_ref.Loop(*self.loops[ch])
            records[ch] = []
            for reinit, mode, modulation, step, diverge, anchor, fine, inject, *pair in jobs:
                mid = np.array(pair[:2], dtype=np.int64)
                ontime = np.array(pair[2:], dtype=np.int64)
                records[ch].append(model.job(ch, mid, ontime, reinit, mode, modulation, step,
                                             diverge, loop, inject if inject else None, anchor,
                                             fine))
        return model, records


def run_rtl(scenario, slots, name, seed):
    os.makedirs(BUILD, exist_ok=True)
    # The process id keeps two runs of one scenario from sharing their files
    stim = os.path.join(BUILD, f"{name}_{os.getpid()}.stim")
    out = os.path.join(BUILD, f"{name}_{os.getpid()}.out")
    scenario.write_stimulus(stim, slots)
    env = dict(os.environ, SEED=str(seed), OMP_NUM_THREADS="2")
    # A mutant run points these at a modified copy of the RTL.
    filelist = os.environ.get("EQ_FILELIST", "dv/eq/tb.f")
    build = os.environ.get("EQ_BUILD", os.path.join(BUILD, "tb"))
    command = [os.path.join(ROOT, "dv", "vsim"), "tb_eq", filelist, build,
               f"+stim={stim}", f"+out={out}", f"+max_cycles={2 * len(slots) + 1000}"]
    result = subprocess.run(command, cwd=ROOT, env=env, capture_output=True, text=True)
    sys.stdout.write(result.stdout[-3000:])
    if result.returncode != 0 or "FAIL" in result.stdout or "%Error" in result.stdout:
        print(result.stderr[-3000:])
        return None, None
    records = {}
    words = {}
    with open(out) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "R":
                values = [int(value) for value in fields[1:]]
                records.setdefault(values[0], []).append(values[1:])
            elif fields[0] == "W":
                words[int(fields[1])] = tuple(int(value, 16) for value in fields[2:5])
    return records, words


def compare(reference, model, records, words):
    """Record by record, then the context words each channel wrote last."""
    errors = 0
    for ch, expected in reference.items():
        got = records.get(ch, [])
        if len(got) != len(expected):
            print(f"FAIL: channel {ch} has {len(got)} records, expected {len(expected)}")
            errors += 1
            continue
        for index, (row, want) in enumerate(zip(got, expected)):
            want_row = [*want["y"], *want["x"], *want["x_mid"], *want["q"], *want["dec"],
                        *want["err"],
                        want["eq_dd"], want["parity"], want["diverge"]]
            if len(row) > len(want_row):
                want_row.append(want["select"])
            if [int(value) for value in want_row] != row:
                print(f"FAIL: channel {ch} record {index}: rtl {row} model {want_row}")
                errors += 1
                break
        if ch not in words:
            print(f"FAIL: channel {ch} wrote no context")
            errors += 1
        elif words[ch] != model.words(ch):
            names = ("RAM 4", "RAM 5", "RAM 6")
            bad = [names[i] for i in range(3) if words[ch][i] != model.words(ch)[i]]
            print(f"FAIL: channel {ch} final context differs in {', '.join(bad)}")
            errors += 1
    return errors


def mer_db(records, last):
    dec = np.array([[r["dec"][0], r["dec"][1]] for r in records[-last:]], dtype=float) * 512
    err = np.array([[r["err"][0], r["err"][1]] for r in records[-last:]], dtype=float)
    return 10 * np.log10(np.sum(dec ** 2) / np.sum(err ** 2))


# SCENARIOS

def as_records(rows):
    """RTL rows in the reference's record layout."""
    keys = (("y", 0), ("x", 2), ("x_mid", 4), ("q", 6), ("dec", 8), ("err", 10))
    records = []
    for row in rows:
        record = {key: np.array(row[index:index + 2], dtype=np.int64) for key, index in keys}
        record.update(eq_dd=row[12], parity=row[13], diverge=row[14])
        if len(row) > 15:
            record["select"] = row[15]
        records.append(record)
    return records


def symbol_errors(rows, sent, first):
    """Fewest decision errors over the delay and the four quadrant rotations."""
    decided = np.array([complex(row["dec"][0], row["dec"][1]) for row in rows])
    best = (len(rows), 0)
    for delay in range(0, 16):
        start = first - delay
        if start < 0:
            continue
        reference = sent[start:start + len(rows)]
        for turn in (1, 1j, -1, -1j):
            best = min(best, (int(np.sum(decided != reference * turn)), delay))
    return best


def replay(scenario, ch, count):
    """The reference context of a channel after its first count jobs."""
    model = eq_ref.Equalizer(NUM_CH)
    loop = eq_ref.Loop(*scenario.loops[ch])
    for reinit, mode, modulation, step, diverge, anchor, fine, inject, *pair in \
            scenario.jobs[ch][:count]:
        model.job(ch, np.array(pair[:2]), np.array(pair[2:]), reinit, mode, modulation, step,
                  diverge, loop, inject if inject else None, anchor, fine)
    return model.ctx[ch]


def unpack_taps(word):
    taps = []
    for index in range(2 * eq_ref.NUM_TAPS):
        value = (word >> (24 * index)) & 0xFFFFFF
        taps.append(value - (1 << 24) if value >> 23 else value)
    return np.array(taps, dtype=np.int64).reshape(eq_ref.NUM_TAPS, 2)


def mode_plan(phases):
    """A list of modes from (mode, symbols) phases."""
    return [mode for mode, count in phases for _ in range(count)]


def fast_count(modes):
    """The fast count that the last job of the plan reads, from the spec's rule."""
    count = 0
    for mode in modes[:-1]:
        if mode in (eq_ref.CMA, eq_ref.GATED):
            count = eq_spec.FAST_JOBS
        elif mode in (eq_ref.DD, eq_ref.FINE):
            count = max(count - 1, 0)
    return count


def dd_dfe_step(dfe, modulation, modes):
    """The DFE step that a DD job stores at the end of the plan, g or the fast step."""
    if fast_count(modes):
        return max(dfe - eq_spec.DFE_FAST[modulation], 0)
    return dfe


def add_stream(scenario, ch, mid, ontime, modes, step, diverge=None, start_reinit=True,
               anchor=SPIKE, fine=0):
    diverge = eq_diverge() if diverge is None else diverge
    anchors = anchor if isinstance(anchor, list) else [anchor] * len(modes)
    steps = step if isinstance(step, list) else [step] * len(modes)
    for n, mode in enumerate(modes):
        scenario.add(ch, mid[n], ontime[n], mode, steps[n], diverge,
                     reinit=int(start_reinit and n == 0), anchor=anchors[n], fine=fine)


def converge(rng, modulation, snr_db, cma_symbols, dd_symbols, step, target_db, channels=4,
             start=False, matched=False):
    scenario = Scenario()
    modes = mode_plan([(eq_ref.CMA, cma_symbols), (eq_ref.DD, dd_symbols)])
    sent = {}
    for ch in range(channels):
        scenario.channel(ch, modulation)
        sent[ch] = []
        mid, ontime = channel_samples(rng, modulation, len(modes), snr_db, symbols_out=sent[ch],
                                      matched=matched)
        add_stream(scenario, ch, mid, ontime, modes, step, anchor=0 if start else SPIKE)

    def check(records):
        errors = 0
        for ch in range(channels):
            rows = as_records(records[ch])
            mer = mer_db(rows, 1000)
            wrong, delay = symbol_errors(rows[-1000:], np.array(sent[ch]), len(rows) - 1000)
            print(f"channel {ch}: MER {mer:.1f} dB over the last 1000 symbols, target {target_db},"
                  f" {wrong} wrong decisions at a delay of {delay}")
            if mer < target_db:
                print(f"FAIL: channel {ch} MER {mer:.1f} dB below {target_db} dB")
                errors += 1
            if wrong > 1:
                print(f"FAIL: channel {ch} decisions do not follow the transmitted symbols")
                errors += 1
        return errors

    return scenario, check


def leakage(rng):
    """Zero input after convergence leaves leakage as the only force on the taps.

    The anchor turn is off, so the taps follow the leakage law alone, with the shift grown by
    the modulation's m_l from the spec's table.
    """
    scenario = Scenario()
    train, quiet, settle, leak = 2000, 300, 12, 8
    cases = {0: (QAM16, leak), 1: (QAM16, 0), 2: (QPSK, leak), 3: (QAM256, leak)}
    modes = mode_plan([(eq_ref.CMA, 1000), (eq_ref.DD, train - 1000), (eq_ref.CMA, quiet)])
    for ch, (modulation, leak_field) in cases.items():
        mid, ontime = channel_samples(rng, modulation, train, 30.0)
        mid = np.vstack([mid, np.zeros((quiet, 2), dtype=np.int64)])
        ontime = np.vstack([ontime, np.zeros((quiet, 2), dtype=np.int64)])
        scenario.channel(ch, modulation)
        add_stream(scenario, ch, mid, ontime, modes, eq_step(2, 5, 5, leak_field),
                   anchor=eq_ref.ANCHOR_OFF | SPIKE)

    def check(records):
        errors = 0
        for ch, (modulation, leak_field) in cases.items():
            start = replay(scenario, ch, train + settle).ffe.copy()
            expected = start.copy()
            shift = 6 + leak_field + eq_spec.LEAK_GROWTH[modulation]
            for _ in range(quiet - settle):
                if leak_field:
                    expected = expected - np.right_shift(expected + (1 << (shift - 1)), shift)
            final = unpack_taps(records["words"][ch][0])
            print(f"channel {ch}: modulation {modulation}, leakage {leak_field}, shift "
                  f"{shift if leak_field else 'off'}, centre tap {start[8, 0]} -> {final[8, 0]}")
            if not np.array_equal(final, expected):
                print(f"FAIL: channel {ch} taps after the quiet window differ from the leakage law")
                errors += 1
            if leak_field and not np.all(np.abs(final) <= np.abs(start)):
                print(f"FAIL: channel {ch} leakage grew a tap")
                errors += 1
            if leak_field and np.array_equal(final, start):
                print(f"FAIL: channel {ch} taps did not leak")
                errors += 1
        return errors

    return scenario, check


def spec_turn(taps, shift):
    """One anchor turn of taps 7 to 9, from the rule d = -sign(sin 4 theta) of tap 8."""
    wr, wi = int(taps[8, 0]), int(taps[8, 1])
    sin4 = wr * wi * (wr * wr - wi * wi)
    d = -1 if sin4 > 0 else (1 if sin4 < 0 else 0)
    turned = taps.copy()
    half = 1 << (shift - 1)
    for k in (7, 8, 9):
        turned[k, 0] = taps[k, 0] - d * ((int(taps[k, 1]) + half) >> shift)
        turned[k, 1] = taps[k, 1] + d * ((int(taps[k, 0]) + half) >> shift)
    return np.clip(turned, -(1 << 23), (1 << 23) - 1)


def anchor(rng):
    """Tap 8 walked to 10, 80 and 100 degrees, then turned towards the nearest axis on zero input.

    A slow phase ramp of the input, tracked by DD with the anchor off, walks the taps to the
    wanted angle. Zero input then leaves the turn as the only force on the FFE taps, in CMA and
    in DD. A FREEZE window and a window with the anchor off must leave the taps as they are.
    """
    scenario = Scenario()
    walk, hold, quiet, settle, shift = 1500, 500, 300, 20, 9
    cases = {  # ch: (angle, quiet mode, anchor in the quiet window)
        0: (10, eq_ref.CMA, shift),
        1: (80, eq_ref.CMA, shift),
        2: (100, eq_ref.DD, shift),
        3: (10, eq_ref.FREEZE, shift),
        4: (100, eq_ref.FREEZE, 0),
        5: (80, eq_ref.CMA, eq_ref.ANCHOR_OFF),
    }
    train = 500 + walk + hold
    for ch, (angle, quiet_mode, quiet_anchor) in cases.items():
        scenario.channel(ch, QAM16, phase=0.0)
        mid, ontime = white_samples(rng, QAM16, train, 30.0)
        ramp = np.concatenate([np.zeros(500), np.linspace(0.0, 1.0, walk), np.ones(hold)])
        turn = np.exp(-1j * np.deg2rad(angle) * ramp)
        for line in (mid, ontime):
            rotated = (line[:, 0] + 1j * line[:, 1]) * turn
            line[:, 0] = np.round(rotated.real)
            line[:, 1] = np.round(rotated.imag)
        mid = np.vstack([mid, np.zeros((quiet, 2), dtype=np.int64)])
        ontime = np.vstack([ontime, np.zeros((quiet, 2), dtype=np.int64)])
        modes = mode_plan([(eq_ref.CMA, 300), (eq_ref.DD, train - 300), (quiet_mode, quiet)])
        anchors = [eq_ref.ANCHOR_OFF] * (train + settle) + [quiet_anchor] * (quiet - settle)
        add_stream(scenario, ch, mid, ontime, modes, eq_step(2, 2, 5),
                   anchor=[value | SPIKE for value in anchors])

    def check(records):
        errors = 0
        for ch, (angle, quiet_mode, quiet_anchor) in cases.items():
            start = replay(scenario, ch, train + settle).ffe.copy()
            expected = start.copy()
            turning = quiet_mode != eq_ref.FREEZE and quiet_anchor != eq_ref.ANCHOR_OFF
            used = eq_ref.ANCHOR_DEFAULT[QAM16] if quiet_anchor == 0 else quiet_anchor
            for _ in range(quiet - settle):
                if turning:
                    expected = spec_turn(expected, used)
            final = unpack_taps(records["words"][ch][0])
            before = np.degrees(np.arctan2(start[8, 1], start[8, 0]))
            after = np.degrees(np.arctan2(final[8, 1], final[8, 0]))
            print(f"channel {ch}: tap 8 at {before:.2f} degrees, after {quiet - settle} "
                  f"{('FREEZE', 'CMA', 'DD')[quiet_mode]} jobs with SHIFT {quiet_anchor} "
                  f"at {after:.2f} degrees")
            if abs(before - angle) > 3.0:
                print(f"FAIL: channel {ch} walk left tap 8 at {before:.2f}, wanted {angle}")
                errors += 1
            if not np.array_equal(final, expected):
                print(f"FAIL: channel {ch} taps after the quiet window differ from the turn rule")
                errors += 1
            if turning:
                axis = 90.0 * np.round(before / 90.0)
                toward = np.sign(axis - before)
                moved = after - before
                if np.sign(moved) != toward or abs(after - axis) >= abs(before - axis):
                    print(f"FAIL: channel {ch} turned by {moved:.3f} degrees, not towards {axis}")
                    errors += 1
            elif not np.array_equal(final, start):
                print(f"FAIL: channel {ch} taps moved with the turn stopped")
                errors += 1
        return errors

    return scenario, check


def start_filter(scenario, ch, index, first, start):
    """y of job index filtered with the reset taps over the inputs since job first."""
    line = []
    for back in range(eq_ref.NUM_TAPS // 2 + 1):
        job = index - back
        if job < first:
            line += [[0, 0], [0, 0]]
        else:
            line += [scenario.jobs[ch][job][10:12], scenario.jobs[ch][job][8:10]]
    taps = [int(value) >> 8 for value in eq_ref.reset_taps(int(not start))[:, 0]]  # Q2.14
    y = []
    for part in (0, 1):
        total = sum((taps[k] * line[k][part]) >> 6 for k in range(eq_ref.NUM_TAPS))
        y.append(int(np.clip((total + 128) >> 8, -32768, 32767)))
    return y


def check_start_filter(records, scenario, ch, index, first, what, start):
    """Job index filters with the reset taps alone and has no DFE output."""
    row = as_records(records[ch])[index]
    want_y = start_filter(scenario, ch, index, first, start)
    taps = "the start taps" if start else "tap 8 alone"
    loop = eq_ref.Loop(*scenario.loops[ch])
    if list(row["y"]) != want_y or list(row["q"]) != list(loop.rotate(row["y"])):
        print(f"FAIL: channel {ch} job {index} after {what} does not filter with {taps}:"
              f" y {list(row['y'])}, expected {want_y}")
        return 1
    print(f"channel {ch}: job {index} after {what} filters with {taps}")
    return 0


def check_start_word(words, ch, what):
    """The channel's last RAM 4 word holds exactly the spec's start taps."""
    taps = unpack_taps(words[ch][0])
    if list(taps[:, 0]) != eq_spec.START_TAPS or np.any(taps[:, 1]):
        print(f"FAIL: channel {ch} taps written after {what} are not the start taps")
        return 1
    print(f"channel {ch}: taps written after {what} are the start taps")
    return 0


def check_reset_after(records, scenario, ch, index, start):
    """The job after a divergence filters with the reset taps and no DFE."""
    if index + 1 >= len(records[ch]):
        return 0
    if scenario.jobs[ch][index + 1][1] == eq_ref.FREEZE:
        return 0
    return check_start_filter(records, scenario, ch, index + 1, 0, "divergence", start)


def divergence(rng):
    """Tap bound hits on both signs and an error power burst on a converged channel."""
    scenario = Scenario()
    count = 3000
    modes = mode_plan([(eq_ref.CMA, 1500), (eq_ref.DD, count - 1500)])
    # channel 0, tap bound: the signal is weak, so CMA raises the centre tap past the bound
    scenario.channel(0, QAM16)
    mid, ontime = channel_samples(rng, QAM16, count, 30.0, gain=0.6)
    add_stream(scenario, 0, mid, ontime, modes, eq_step(2, 5, 5, 0, bound=0x5000))
    # channel 1, error power: a noise burst in DD
    burst = 2200
    scenario.channel(1, QAM16)
    mid, ontime = channel_samples(rng, QAM16, count, 30.0)
    # a DC step beyond the outer levels keeps every error large, unlike noise, whose errors
    # stay within half a level spacing wherever it lands inside the grid
    mid[burst:burst + 100] += 5000
    ontime[burst:burst + 100] += 5000
    # a short FREEZE inside the burst holds the count
    held = modes[:burst + 5] + [eq_ref.FREEZE] * 3 + modes[burst + 8:]
    add_stream(scenario, 1, mid, ontime, held, eq_step(2, 5, 5), eq_diverge(limit=1, symbols=5))

    # channel 2, negative tap bound: a strong QPSK stream first lowers the centre tap to 0.4,
    # then a stream carried mostly by the mid interpolant, at -0.5 of the strong level, pulls
    # tap 9 below -TAP_BOUND while the centre tap stays inside it. Lone mid impulses did this
    # before the output bias, which now holds a stream of zeros on one decision.
    scenario.channel(2, 0, phase=0.0)
    strong = 2000
    symbols = 2 * rng.integers(0, 2, (strong, 2)) - 1
    for n in range(strong):
        scenario.add(2, np.zeros(2), np.round(1280 * symbols[n]), eq_ref.DD,
                     eq_step(1, 1, 15, 0, bound=0x7000), eq_diverge(), reinit=int(n == 0))
    weak = 2 * rng.integers(0, 2, (1000, 2)) - 1
    for n in range(1000):
        scenario.add(2, np.round(-640 * weak[n]), np.round(100 * weak[n]), eq_ref.DD,
                     eq_step(1, 1, 15, 0, bound=0x2A00), eq_diverge())

    # channel 3: channel 0 with the start taps on the RRC stream they match, whose centre tap
    # reaches a lower bound from the start taps
    scenario.channel(3, QAM16)
    mid, ontime = channel_samples(rng, QAM16, count, 30.0, gain=0.6, matched=True)
    add_stream(scenario, 3, mid, ontime, modes, eq_step(2, 5, 5, 0, bound=0x3000), anchor=0)

    # channel 4: channel 3 again, ending with the job that takes the start taps after its first
    # divergence, so its last tap write is the start taps
    scenario.channel(4, QAM16)
    single = Scenario()
    single.loops[3] = scenario.loops[3]
    single.jobs[3] = scenario.jobs[3]
    _, first_records = single.reference()
    first_event = next(i for i, row in enumerate(first_records[3]) if row["diverge"])
    scenario.jobs[4] = scenario.jobs[3][:first_event + 2]

    def check(records):
        errors = check_start_word(records["words"], 4, "a divergence reset")
        for ch, start in ((0, 0), (1, 0), (2, 0), (3, 1)):
            events = [i for i, row in enumerate(as_records(records[ch])) if row["diverge"]]
            print(f"channel {ch}: divergence at jobs {events[:8]}{' ...' if len(events) > 8 else ''}")
            if not events:
                print(f"FAIL: channel {ch} never diverged")
                errors += 1
            for index in events:
                errors += check_reset_after(records, scenario, ch, index, start)
        events = [i for i, row in enumerate(as_records(records[2])) if row["diverge"]]
        if events:
            taps = replay(scenario, 2, events[0] + 1).ffe >> 8
            print(f"channel 2: taps at the first divergence between {taps.min()} and {taps.max()}")
            if not (taps.min() < -0x2A00 and taps.max() <= 0x2A00):
                print("FAIL: channel 2 did not diverge on the negative side alone")
                errors += 1
        events = [i for i, row in enumerate(as_records(records[1])) if row["diverge"]]
        if events and not burst + 5 <= events[0] <= burst + 48:
            print(f"FAIL: channel 1 first divergence at {events[0]}, burst starts at {burst}")
            errors += 1
        return errors

    return scenario, check


def dfe_clear(rng):
    """DD builds DFE taps, a short CMA phase must clear them for good."""
    scenario = Scenario()
    phases = [(eq_ref.CMA, 1500), (eq_ref.DD, 1500), (eq_ref.CMA, 20), (eq_ref.DD, 300),
              (eq_ref.FREEZE, 50), (eq_ref.DD, 100)]
    modes = mode_plan(phases)
    scenario.channel(0, QAM16)
    mid, ontime = channel_samples(rng, QAM16, len(modes), 30.0)
    add_stream(scenario, 0, mid, ontime, modes, eq_step(2, 5, 5))

    def check(records):
        errors = 0
        rows = as_records(records[0])
        loop = eq_ref.Loop(*scenario.loops[0])
        dfe_active = sum(1 for n in range(1500, 3000)
                         if list(rows[n]["q"]) != list(loop.rotate(rows[n]["y"])))
        print(f"DD phase: DFE output nonzero on {dfe_active} of 1500 symbols")
        if dfe_active < 100:
            print("FAIL: the DFE never became active")
            errors += 1
        checked = [n for n, mode in enumerate(modes) if mode == eq_ref.CMA] + [3020]
        for n in checked:
            if list(rows[n]["q"]) != list(loop.rotate(rows[n]["y"])):
                print(f"FAIL: job {n} has a DFE output with the DFE off or just cleared")
                errors += 1
                break
        if list(rows[3000]["eq_dd"] for _ in range(1))[0] != 0 or rows[2999]["eq_dd"] != 1:
            print("FAIL: EQ_DD flag does not follow the mode")
            errors += 1
        return errors

    return scenario, check


def reinit_parity(rng):
    """Parity injected into each context RAM of one channel, and a reinit on another."""
    scenario = Scenario()
    modes = mode_plan([(eq_ref.CMA, 400), (eq_ref.DD, 400)])
    # one injection is armed at a time, so the channels take turns
    at = {0: 500, 1: 520, 2: 540, 3: 560, 5: 580}
    for ch, ram in ((0, 4), (1, 5), (2, 6), (3, 4)):
        scenario.channel(ch, QAM16)
        mid, ontime = channel_samples(rng, QAM16, len(modes), 30.0)
        for n, mode in enumerate(modes):
            inject = ram if n == at[ch] else 0
            reinit = int(n == 0 or (ch == 3 and n == at[ch] + 1))
            scenario.add(ch, mid[n], ontime[n], mode, eq_step(2, 5, 5), eq_diverge(),
                         reinit=reinit, inject=inject)
    # channels 4 and 5 take the start taps as reset taps. Channel 4 ends with a reinit job, whose
    # zero errors leave the start taps as they are, and channel 5 has parity injected on RAM 4.
    scenario.channel(4, QAM16)
    mid, ontime = channel_samples(rng, QAM16, 301, 30.0, matched=True)
    for n in range(301):
        scenario.add(4, mid[n], ontime[n], eq_ref.CMA if n < 150 else eq_ref.DD,
                     eq_step(2, 5, 5), eq_diverge(), reinit=int(n in (0, 300)), anchor=0)
    scenario.channel(5, QAM16)
    mid, ontime = channel_samples(rng, QAM16, len(modes), 30.0, matched=True)
    for n, mode in enumerate(modes):
        scenario.add(5, mid[n], ontime[n], mode, eq_step(2, 5, 5), eq_diverge(),
                     reinit=int(n == 0), inject=4 if n == at[5] else 0, anchor=0)

    def check(records):
        errors = 0
        for ch in (0, 1, 2, 3, 5):
            flagged = [i for i, row in enumerate(as_records(records[ch])) if row["parity"]]
            want = [] if ch == 3 else [at[ch] + 1]
            print(f"channel {ch}: parity flags on jobs {flagged}")
            if flagged != want:
                print(f"FAIL: channel {ch} parity flags {flagged}, expected {want}")
                errors += 1
        errors += check_start_filter(records, scenario, 3, at[3] + 1, at[3] + 1, "a reinit", 0)
        errors += check_start_filter(records, scenario, 4, 300, 300, "a reinit", 1)
        errors += check_start_word(records["words"], 4, "a reinit")
        return errors

    return scenario, check


def step_growth(rng):
    """The CMA step moved by the modulation, held within 0 to 15, checked in the stored RAM 6 steps.

    Each case ends in CMA or in DD, so the last stored steps are the CMA step or both DD steps,
    which do not grow. The DFE step of a DD job within the fast count of CMA is the fast one, and
    channels 10 to 12 run long enough in DD to return to g.
    """
    scenario = Scenario()
    cases = {  # ch: (modulation, CMA, FFE DD, DFE DD, SNR, last mode)
        0: (QAM1024, 8, 8, 9, 40.0, eq_ref.CMA),
        1: (QAM1024, 8, 8, 9, 40.0, eq_ref.DD),
        2: (QAM1024, 13, 14, 12, 40.0, eq_ref.CMA),
        3: (QAM1024, 13, 14, 12, 40.0, eq_ref.DD),
        4: (QAM512, 8, 8, 9, 38.0, eq_ref.CMA),
        5: (QAM512, 14, 15, 13, 38.0, eq_ref.DD),
        6: (QAM256, 8, 8, 9, 36.0, eq_ref.CMA),
        7: (QAM256, 15, 15, 15, 36.0, eq_ref.DD),
        8: (QPSK, 3, 8, 9, 25.0, eq_ref.CMA),
        9: (QAM16, 8, 8, 9, 30.0, eq_ref.CMA),
        10: (QAM256, 8, 8, 9, 36.0, eq_ref.DD),
        11: (QPSK, 3, 2, 3, 25.0, eq_ref.DD),
        12: (QAM1024, 8, 7, 8, 40.0, eq_ref.DD),
    }
    plans = {}
    for ch, (modulation, cma, ffe_dd, dfe_dd, snr, last) in cases.items():
        dd_symbols = eq_spec.FAST_JOBS + 50 if ch >= 10 else 600
        phases = [(eq_ref.CMA, 600), (eq_ref.DD, dd_symbols)]
        if last == eq_ref.CMA:
            phases.append((eq_ref.CMA, 50))
        modes = mode_plan(phases)
        plans[ch] = modes
        scenario.channel(ch, modulation)
        mid, ontime = channel_samples(rng, modulation, len(modes), snr)
        add_stream(scenario, ch, mid, ontime, modes, eq_step(cma, ffe_dd, dfe_dd, 12, 0x7000),
                   eq_diverge(limit=0x4000, symbols=0x100))

    def check(records):
        errors = 0
        for ch, (modulation, cma, ffe_dd, dfe_dd, snr, last) in cases.items():
            word = records["words"][ch][2]
            ffe_step, dfe_step = (word >> 32) & 0xF, (word >> 68) & 0xF
            if last == eq_ref.CMA:
                want = (max(min(cma + eq_spec.CMA_GROWTH[modulation], 15), 0), 0)
            else:
                want = (ffe_dd, dd_dfe_step(dfe_dd, modulation, plans[ch]))
            print(f"channel {ch}: modulation {modulation}, base {cma} {ffe_dd} {dfe_dd}, "
                  f"stored steps {ffe_step} {dfe_step}, expected {want[0]} {want[1]}")
            if (ffe_step, dfe_step) != want:
                print(f"FAIL: channel {ch} stored steps differ from the spec's growth rule")
                errors += 1
        return errors

    return scenario, check


def phases(rng):
    """CMA, the gated phase, DD and the fine phase, with default and programmed steps and shifts."""
    scenario = Scenario()
    cases = {  # ch: (modulation, SNR, EQ_STEP, FINE, phases)
        0: (QAM256, 36.0, eq_step(6, 0, 0, 12, 0x7000), 0,
            [(eq_ref.CMA, 3000), (eq_ref.GATED, 800), (eq_ref.DD, 2500), (eq_ref.FINE, 800)]),
        1: (QAM1024, 40.0, eq_step(8, 0, 0, 12, 0x7000), 3,
            [(eq_ref.CMA, 1500), (eq_ref.GATED, 800), (eq_ref.DD, 600), (eq_ref.FINE, 600)]),
        2: (QAM16, 28.0, eq_step(2, 5, 5, 0, 0x7000), 15,
            [(eq_ref.CMA, 800), (eq_ref.GATED, 400), (eq_ref.FINE, 600)]),
        3: (QAM64, 32.0, eq_step(4, 13, 12, 12, 0x7000), 14,
            [(eq_ref.CMA, 800), (eq_ref.GATED, 300), (eq_ref.CMA, 50), (eq_ref.DD, 300),
             (eq_ref.FREEZE, 20), (eq_ref.FINE, 200)]),
        4: (QPSK, 22.0, eq_step(8, 0, 0, 12, 0x7000), 0,
            [(eq_ref.CMA, 600), (eq_ref.GATED, 300), (eq_ref.DD, 300)]),
    }
    plans = {}
    for ch, (modulation, snr, step, fine, plan) in cases.items():
        plans[ch] = mode_plan(plan)
        scenario.channel(ch, modulation)
        mid, ontime = channel_samples(rng, modulation, len(plans[ch]), snr)
        add_stream(scenario, ch, mid, ontime, plans[ch], step, start_reinit=True, fine=fine)

    def stored_steps(ch):
        modulation, _, step, fine, _ = cases[ch]
        ffe_default, dfe_default, fine_default = eq_spec.DD_DEFAULTS[modulation]
        ffe, dfe = (step >> 4) & 0xF or ffe_default, (step >> 8) & 0xF or dfe_default
        shift = 0 if fine == 15 else fine or fine_default
        last = plans[ch][-1]
        if last == eq_ref.FINE:
            return min(ffe + shift, 15), min(dfe + shift, 15)
        if last == eq_ref.GATED:
            return ffe, 0
        return ffe, dd_dfe_step(dfe, modulation, plans[ch])

    def check(records):
        errors = 0
        for ch, (modulation, snr, step, fine, plan) in cases.items():
            rows = as_records(records[ch])
            modes = plans[ch]
            loop = eq_ref.Loop(*scenario.loops[ch])

            flags = [row["eq_dd"] for row in rows]
            want = [int(mode in (eq_ref.GATED, eq_ref.DD, eq_ref.FINE)) for mode in modes]
            if flags != want:
                first = next(n for n in range(len(rows)) if flags[n] != want[n])
                print(f"FAIL: channel {ch} EQ_DD flag {flags[first]} on job {first}, mode {modes[first]}")
                errors += 1

            gated = [n for n, mode in enumerate(modes) if mode == eq_ref.GATED]
            with_dfe = [n for n in gated if list(rows[n]["q"]) != list(loop.rotate(rows[n]["y"]))]
            if with_dfe:
                print(f"FAIL: channel {ch} has a DFE output on gated job {with_dfe[0]}")
                errors += 1

            # Components the gate keeps, from the records' y and slicer error
            kept = total = 0
            modulus, shift = eq_ref.CMA_MODULUS[modulation], eq_ref.CMA_SHIFT[modulation]
            for n in gated:
                y = rows[n]["y"]
                scale = int(eq_ref.sat(eq_ref.rnd(int(y[0]) ** 2 + int(y[1]) ** 2 - modulus,
                                                  shift), 16))
                blind = eq_ref.sat(eq_ref.rnd(y * scale, 15), 16)
                dd = loop.rotate_back(rows[n]["err"])
                kept += int(np.sum((dd < 0) == (blind < 0)))
                total += 2
            share = kept / total
            print(f"channel {ch}: gate keeps {share:.1%} of the error components, "
                  f"MER over the last 300 symbols {mer_db(rows, 300):.2f} dB at {snr} dB SNR")
            if not 0.1 < share < 0.9:
                print(f"FAIL: channel {ch} gated phase does not exercise both sides of the gate")
                errors += 1

            word = records["words"][ch][2]
            seen = ((word >> 32) & 0xF, (word >> 68) & 0xF)
            if seen != stored_steps(ch):
                print(f"FAIL: channel {ch} stored steps {seen}, expected {stored_steps(ch)}")
                errors += 1
        mer = mer_db(as_records(records[0]), 300)
        if mer < 33.0:
            print(f"FAIL: 256-QAM channel at {mer:.2f} dB after the fine phase")
            errors += 1
        return errors

    return scenario, check


def interleave(rng):
    """32 channels at the full job rate, each compared with its reference run alone."""
    scenario = Scenario()
    for ch in range(NUM_CH):
        modulation = (0, QAM16, 3, QAM256)[ch % 4]
        snr = (25.0, 30.0, 33.0, 36.0)[ch % 4]
        step = (eq_step(2, 4, 4, ch % 3), eq_step(2, 5, 5, ch % 3), eq_step(4, 6, 6),
                eq_step(6, 8, 8, 1))[ch % 4]
        modes = mode_plan([(eq_ref.CMA, 200 + 7 * ch), (eq_ref.DD, 300), (eq_ref.FREEZE, 20),
                           (eq_ref.DD, 80 - 2 * ch)])
        scenario.channel(ch, modulation, phase=-0.35 + 0.001 * ch)
        mid, ontime = channel_samples(rng, modulation, len(modes), snr)
        add_stream(scenario, ch, mid, ontime, modes, step,
                   eq_diverge(limit=0x40, symbols=30 + ch))

    def check(records):
        return 0

    return scenario, check


# MULTIMODULUS PHASE

def flag_logged(records, channels):
    """The bench logs the selection flag on every record of the channels."""
    missing = [ch for ch in channels if any(len(row) < 16 for row in records[ch])]
    if missing:
        print(f"FAIL: the bench does not log the selection flag (channels {missing})")
        return 1
    return 0


def mma_error(rng):
    """The multimodulus error at the ends of its range and around the sign change of u.

    Full-scale random input drives q to both ends of the 16-bit range. Short CMA bursts clear
    the DFE, so the first EQ_MMA job after each burst has q = z, and a lone on-time sample
    four jobs earlier, scaled by the reference's own tap 8 and rotator phase at that point,
    puts q at 0 or next to sqrt(R1), where u changes sign. The check needs every corner in an
    EQ_MMA job of the reference, and the bit-for-bit comparison of the records and the final
    words then covers the error there. The FFE steps are small enough on channels 1 and 3 that
    one LSB of e_mma reaches the stored taps.
    """
    scenario = Scenario()
    cases = {  # ch: (modulation, rotator phase, CMA field of EQ_STEP)
        0: (QAM1024, 0.0, 11), 1: (QAM1024, 0.0, 4), 2: (QAM1024, 0.7, 11),
        3: (QAM1024, -2.1, 2), 4: (QAM256, 0.3, 8)}
    plan = [(eq_ref.CMA, 6), (eq_ref.MMA_MODE, 40)] * 30 + [(eq_ref.MMA_MODE, 300),
                                                          (eq_ref.DD, 20), (eq_ref.MMA_MODE, 20)]
    modes = mode_plan(plan)
    count = len(modes)
    starts = [n for n in range(1, count) if modes[n] == eq_ref.MMA_MODE
              and modes[n - 1] == eq_ref.CMA]
    corners = [0, 12676, -12677, 12670, -12683, 12683, -12670]
    for ch, (modulation, phase, cma) in cases.items():
        scenario.channel(ch, modulation, phase=phase)
        ontime = rng.integers(-32768, 32768, (count, 2))
        mid = rng.integers(-4000, 4000, (count, 2))
        for n in starts:
            ontime[n - 8:n + 1] = 0
            mid[n - 8:n + 1] = 0
        step = eq_step(cma, 0, 0, 12, 0xFFFF)
        add_stream(scenario, ch, mid, ontime, modes, step)

        # Aim the lone samples with the taps the reference holds when they enter
        model = eq_ref.Equalizer(NUM_CH)
        loop = eq_ref.Loop(*scenario.loops[ch])
        cos_value, sin_value, _ = scenario.loops[ch]
        aims = {n - 4: index for index, n in enumerate(starts)}
        for n in range(count):
            if n in aims:
                tap = model.ctx[ch].ffe[eq_ref.REF_TAP] >> 8
                gain = complex(*tap) / 2**14 * complex(cos_value, sin_value) / 2**14
                index = aims[n]
                want = 0 if index % 4 == 0 else complex(corners[index % len(corners)],
                                                         corners[(index + 3) % len(corners)])
                value = want / gain
                ontime[n] = np.clip([round(value.real), round(value.imag)], -32768, 32767)
                scenario.jobs[ch][n] = scenario.jobs[ch][n][:10] + (int(ontime[n][0]),
                                                                     int(ontime[n][1]))
            job = scenario.jobs[ch][n]
            model.job(ch, np.array(job[8:10]), np.array(job[10:12]), job[0], job[1], job[2],
                      job[3], job[4], loop, None, job[5], job[6])

    def check(records):
        errors = 0
        _, reference = scenario.reference()
        bins = {"-32768": 0, "32767": 0, "0": 0, "u <= 0 near sqrt(R1)": 0,
                "u > 0 near sqrt(R1)": 0, "32000 to 32766": 0, "-32767 to -32000": 0}
        for ch in cases:
            for mode, row in zip(modes, reference[ch]):
                if mode != eq_ref.MMA_MODE:
                    continue
                for v in (int(row["q"][0]), int(row["q"][1])):
                    bins["-32768"] += v == -32768
                    bins["32767"] += v == 32767
                    bins["0"] += v == 0
                    bins["u <= 0 near sqrt(R1)"] += 12670 <= abs(v) <= 12676
                    bins["u > 0 near sqrt(R1)"] += 12677 <= abs(v) <= 12683
                    bins["32000 to 32766"] += 32000 <= v <= 32766
                    bins["-32767 to -32000"] += -32767 <= v <= -32000
        print("parts of q in EQ_MMA jobs: " + ", ".join(f"{name} {n}" for name, n in bins.items()))
        empty = [name for name, n in bins.items() if n < 5]
        if empty:
            print(f"FAIL: fewer than 5 EQ_MMA jobs with q at {', '.join(empty)}")
            errors += 1
        for ch, (modulation, _, cma) in cases.items():
            word = records["words"][ch][2]
            steps = ((word >> 32) & 0xF, (word >> 68) & 0xF, (word >> 101) & 0xFFF)
            want = (max(min(cma + eq_spec.CMA_GROWTH[modulation], 15), 0),
                    eq_spec.MMA["dfe_step"], eq_spec.FAST_JOBS)
            print(f"channel {ch}: steps and fast count after EQ_MMA {steps}, expected {want}")
            if steps != want:
                print(f"FAIL: channel {ch} stores {steps} after EQ_MMA")
                errors += 1
        return errors

    return scenario, check


def select_margins(taps):
    """Margins d12 - trunc(m8, 4) and d12 - 2 d10 of the selection flag, from the spec's rule."""
    parts = taps >> 8
    wr, wi = parts[..., 8, 0], parts[..., 8, 1]
    real_axis = np.abs(wr) >= np.abs(wi)
    turn_r = np.where(real_axis, np.where(wr >= 0, 1, -1), 0)
    turn_i = np.where(real_axis, 0, np.where(wi > 0, 1, -1))
    deviation = {}
    for k, start in eq_spec.MMA["start"].items():
        deviation[k] = (np.abs(parts[..., k, 0] - start * turn_r)
                        + np.abs(parts[..., k, 1] - start * turn_i))
    magnitude = np.abs(wr) + np.abs(wi)
    return (deviation[12] - (magnitude >> eq_spec.MMA["shift"]),
            deviation[12] - 2 * deviation[10])


def rotated(mid, ontime, angles):
    """Both interpolants of each job turned by that job's angle."""
    out = []
    for line in (mid, ontime):
        turned = (line[:, 0] + 1j * line[:, 1]) * np.exp(1j * angles)
        out.append(np.stack([np.round(turned.real), np.round(turned.imag)], axis=-1)
                   .astype(np.int64))
    return out


def mma_select(rng):
    """The selection flag across both of its thresholds, with tap 8 in each quadrant.

    Each channel starts from the start taps on the RRC stream they match. DD follows a slow turn
    of the input, which walks every tap to the wanted angle of tap 8, and CMA then builds the
    inverse of an echo on the turned stream with the anchor off. Behind a 2T echo a fast CMA
    step runs until the smaller of the flag's two margins comes within 300 of zero in the
    reference, and slower ones from 30 and 8 below zero take it across by about one LSB per job,
    so
    the flag is compared exactly at its threshold, where either d12 against trunc(m8, 4) or d12
    against 2 d10 decides it. Channel 2 alternates FREEZE and CMA windows after its first
    switch, channel 7 builds the inverse from tap 8 alone, and an echo one symbol late beside
    the 2T echo holds d12 near 2 d10 on channel 8. Channels 4, 5 and 6 (T/2 and 2T echoes
    together, a T/2 echo alone, no echo) must keep the flag clear.
    """
    scenario = Scenario()
    walk, hold, count = 1500, 500, 6000
    stages = ((-300, 6), (-30, 8), (-8, 10), (None, 11))  # (margin that ends the stage, CMA field)
    cases = {  # ch: (angle of tap 8 in degrees, echo at T/2 delays, flag crosses, SPIKE)
        0: (10, {0: 1.0, 4: 0.3j}, True, 0),
        1: (100, {0: 1.0, 4: -0.25}, True, 0),
        2: (190, {0: 1.0, 4: 0.3 * np.exp(1j)}, True, 0),
        3: (280, {0: 1.0, 4: 0.25}, True, 0),
        4: (-20, {0: 1.0, 1: 0.2, 4: 0.3}, False, 0),
        5: (100, {0: 1.0, 1: 0.316j}, False, 0),
        6: (280, {0: 1.0}, False, 0),
        7: (0, {0: 1.0, 4: 0.3j}, True, SPIKE),
        8: (-20, {0: 1.0, 2: 0.1, 4: 0.35}, True, 0),
    }
    plans = {}
    for ch, (angle, echo, tested, spike) in cases.items():
        scenario.channel(ch, QAM16, phase=0.0)
        turn = -np.deg2rad(angle)
        ramp = turn * np.concatenate([np.zeros(100), np.linspace(0.0, 1.0, walk), np.ones(hold)])
        mid, ontime = channel_samples(rng, QAM16, len(ramp), 30.0, echo={0: 1.0}, matched=True)
        mid, ontime = rotated(mid, ontime, ramp)
        echo_mid, echo_ontime = channel_samples(rng, QAM16, count, 30.0, echo=echo, matched=True)
        echo_mid, echo_ontime = rotated(echo_mid, echo_ontime, np.full(count, turn))
        mid, ontime = np.vstack([mid, echo_mid]), np.vstack([ontime, echo_ontime])
        model = eq_ref.Equalizer(NUM_CH)
        loop = eq_ref.Loop(*scenario.loops[ch])
        stage = 0 if tested else 1
        plans[ch] = []
        for n in range(len(mid)):
            anchor = eq_ref.ANCHOR_OFF | spike
            if n < len(ramp) and not spike:
                mode, step = eq_ref.DD, eq_step(2, 2, 5)
            else:
                mode = eq_ref.CMA
                if ch == 2 and stage and (n // 40) % 5 == 0:
                    mode = eq_ref.FREEZE
                step = eq_step(stages[stage][1], 0, 0, 12)
            scenario.add(ch, mid[n], ontime[n], mode, step, eq_diverge(), reinit=int(n == 0),
                         anchor=anchor)
            plans[ch].append(mode)
            model.job(ch, mid[n], ontime[n], int(n == 0), mode, QAM16, step, eq_diverge(), loop,
                      None, anchor, 0)
            end = stages[stage][0]
            if mode != eq_ref.DD and tested and end is not None and \
                    min(select_margins(model.ctx[ch].ffe)) >= end:
                stage += 1

    def check(records):
        errors = flag_logged(records, cases)
        _, reference = scenario.reference()
        margins = {}
        exact = [0, 0]  # jobs with d12 - trunc(m8, 4), and with d12 - 2 d10, at 0 or 1 and deciding
        for ch, (angle, echo, tested, spike) in cases.items():
            taps = replay_taps(scenario, ch)
            first, second = select_margins(taps)
            margins[ch] = (first, second)
            flags = np.array([row["select"] for row in reference[ch]])
            if not np.array_equal(flags, (first > 0) & (second > 0)):
                print(f"FAIL: channel {ch} reference flag does not follow the margins")
                errors += 1
            least = np.minimum(first, second)
            at = [int(np.sum(least == value)) for value in (-1, 0, 1)]
            exact[0] += int(np.sum(((first == 0) | (first == 1)) & (second > 0)))
            exact[1] += int(np.sum(((second == 0) | (second == 1)) & (first > 0)))
            final = taps[-1, 8] >> 8
            print(f"channel {ch}: tap 8 at {np.degrees(np.angle(complex(*final))):.1f} degrees at "
                  f"the end, {int(flags.sum())} jobs flagged, {int(np.sum(np.diff(flags) != 0))} "
                  f"changes, smaller margin at -1, 0, 1 on {at} jobs")
            if tested and min(at) == 0:
                print(f"FAIL: channel {ch} does not reach the threshold exactly")
                errors += 1
            elif not tested and flags.any():
                print(f"FAIL: channel {ch} raises the flag")
                errors += 1
            quadrant = int((angle % 360 + 45) // 90) % 4
            real_axis = abs(final[0]) >= abs(final[1])
            seen = (0 if final[0] >= 0 else 2) if real_axis else (1 if final[1] > 0 else 3)
            if seen != quadrant:
                print(f"FAIL: channel {ch} tap 8 ends in quadrant {seen}, wanted {quadrant}")
                errors += 1
        print(f"jobs deciding the flag at 0 or 1: d12 - trunc(m8, 4) {exact[0]}, "
              f"d12 - 2 d10 {exact[1]}")
        if min(exact) < 10:
            print("FAIL: a threshold of the flag is not reached exactly")
            errors += 1
        frozen = [n for n, mode in enumerate(plans[2]) if mode == eq_ref.FREEZE]
        moved = [n for n in frozen if margins[2][0][n] != margins[2][0][n - 1]]
        if moved or not frozen:
            print(f"FAIL: channel 2 margin moves on FREEZE job {moved[:1]} of {len(frozen)}")
            errors += 1
        return errors

    return scenario, check


def replay_taps(scenario, ch):
    """The FFE taps that each job of a channel writes, from the reference."""
    model = eq_ref.Equalizer(NUM_CH)
    loop = eq_ref.Loop(*scenario.loops[ch])
    taps = []
    for reinit, mode, modulation, step, diverge, anchor, fine, inject, *pair in scenario.jobs[ch]:
        model.job(ch, np.array(pair[:2]), np.array(pair[2:]), reinit, mode, modulation, step,
                  diverge, loop, inject if inject else None, anchor, fine)
        taps.append(model.ctx[ch].ffe.copy())
    return np.array(taps)


def mma_modes(rng):
    """Mode changes into and out of EQ_MMA and EQ_GATED_DFE, directed and at random."""
    scenario = Scenario()
    M, GD = eq_ref.MMA_MODE, eq_ref.GATED_DFE
    C, D, G, F, Z = eq_ref.CMA, eq_ref.DD, eq_ref.GATED, eq_ref.FINE, eq_ref.FREEZE
    cases = {  # ch: (modulation, SNR, EQ_STEP, FINE, phases)
        0: (QAM1024, 40.0, eq_step(8, 0, 0, 12, 0x7000), 0,
            [(C, 1500), (M, 1500), (GD, 400), (D, 300), (F, 300)]),
        1: (QAM1024, 40.0, eq_step(8, 0, 0, 12, 0x7000), 0,
            [(C, 1200), (M, 300), (C, 50), (M, 200), (Z, 30), (M, 100), (D, 200)]),
        2: (QAM1024, 40.0, eq_step(8, 8, 9, 12, 0x7000), 3,
            [(C, 1200), (D, 300), (M, 200), (G, 100), (GD, 100), (G, 50), (F, 100), (M, 50)]),
        3: (QAM256, 36.0, eq_step(6, 0, 0, 12, 0x7000), 0,
            [(C, 1500), (M, 300), (GD, 200), (D, 200), (GD, 60)]),
        4: (QAM256, 36.0, eq_step(6, 0, 0, 12, 0x7000), 0, [(C, 1500), (D, 10), (GD, 100)]),
        5: (QAM1024, 40.0, eq_step(8, 0, 0, 12, 0x7000), 0, [(C, 1500), (GD, 200), (M, 100)]),
    }
    plans = {ch: mode_plan(plan) for ch, (_, _, _, _, plan) in cases.items()}
    # Channels 6 and 7 change mode at random among all seven, in runs of 1 to 60 jobs
    for ch, modulation, snr in ((6, QAM1024, 40.0), (7, QPSK, 22.0)):
        plan = [(C, 800)]
        while sum(length for _, length in plan) < 3000:
            plan.append((int(rng.integers(0, 7)), int(rng.integers(1, 61))))
        cases[ch] = (modulation, snr, eq_step(8 if modulation else 3, 0, 0, 12, 0x7000), 0, plan)
        plans[ch] = mode_plan(plan)
    for ch, (modulation, snr, step, fine, _) in cases.items():
        scenario.channel(ch, modulation, phase=-0.35 + 0.2 * ch)
        echo = {0: 1.0, 4: 0.2 * np.exp(0.5j * ch)} if ch in (0, 1, 6) else ECHO
        mid, ontime = channel_samples(rng, modulation, len(plans[ch]), snr, echo=echo)
        add_stream(scenario, ch, mid, ontime, plans[ch], step, fine=fine)

    def stored_steps(ch):
        modulation, _, step, _, _ = cases[ch]
        last = plans[ch][-1]
        if last in (M, GD):
            return max(min((step & 0xF) + eq_spec.CMA_GROWTH[modulation], 15), 0), \
                eq_spec.MMA["dfe_step"]
        return None

    def check(records):
        errors = 0
        for ch in cases:
            rows = as_records(records[ch])
            modes = plans[ch]
            loop = eq_ref.Loop(*scenario.loops[ch])
            flags = [row["eq_dd"] for row in rows]
            want = [int(mode in eq_ref.TRACK_MODES) for mode in modes]
            if flags != want:
                first = next(n for n in range(len(rows)) if flags[n] != want[n])
                print(f"FAIL: channel {ch} EQ_DD flag {flags[first]} on job {first}, mode {modes[first]}")
                errors += 1
            with_dfe = [n for n, row in enumerate(rows)
                        if list(row["q"]) != list(loop.rotate(row["y"]))]
            cleared = [n for n in with_dfe if n and modes[n - 1] in eq_ref.BLANK_DFE]
            if cleared:
                print(f"FAIL: channel {ch} job {cleared[0]} has a DFE output after mode "
                      f"{modes[cleared[0] - 1]}")
                errors += 1
            adapting = [n for n in with_dfe if modes[n] in (M, GD)]
            print(f"channel {ch}: {len(adapting)} EQ_MMA and EQ_GATED_DFE jobs with a DFE output "
                  f"of {sum(mode in (M, GD) for mode in modes)}, MER over the last 300 jobs "
                  f"{mer_db(rows, 300):.2f} dB")
            if ch < 6 and not adapting:
                print(f"FAIL: channel {ch} DFE never acts in the new modes")
                errors += 1
            word = records["words"][ch][2]
            seen = ((word >> 32) & 0xF, (word >> 68) & 0xF)
            want_steps = stored_steps(ch)
            fast = (word >> 101) & 0xFFF
            if want_steps is not None and (seen != want_steps or fast != eq_spec.FAST_JOBS):
                print(f"FAIL: channel {ch} stores steps {seen} and fast count {fast}, "
                      f"expected {want_steps} and {eq_spec.FAST_JOBS}")
                errors += 1
            if (word >> 113) & 1 != int(plans[ch][-1] in (D, F)):
                print(f"FAIL: channel {ch} bias_err bit after mode {plans[ch][-1]}")
                errors += 1
        return errors

    return scenario, check


SCENARIOS = {
    "converge16": lambda rng, **options: converge(rng, QAM16, 30.0, 3000, 3000, eq_step(2, 5, 5),
                                                  28.0, **options),
    "converge256": lambda rng, **options: converge(rng, QAM256, 36.0, 3000, 4000,
                                                   eq_step(6, 8, 8), 34.0, **options),
    "leakage": leakage,
    "anchor": anchor,
    "divergence": divergence,
    "dfe_clear": dfe_clear,
    "reinit_parity": reinit_parity,
    "step_growth": step_growth,
    "interleave": interleave,
    "phases": phases,
    "mma_error": mma_error,
    "mma_select": mma_select,
    "mma_modes": mma_modes,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--idle", type=float, default=0.0, help="share of idle slots")
    parser.add_argument("--alone", type=int, nargs="*", default=[],
                        help="channels to run again on their own and compare with the shared run")
    parser.add_argument("--start", action="store_true",
                        help="converge with EQ_ANCHOR.SPIKE clear, the start taps as reset taps")
    parser.add_argument("--matched", action="store_true",
                        help="converge on the RRC stream the start taps match")
    args = parser.parse_args()

    options = {}
    if args.start or args.matched:
        if not args.scenario.startswith("converge"):
            parser.error("--start and --matched apply to the converge scenarios only")
        options = {"start": args.start, "matched": args.matched}
    rng = np.random.default_rng(args.seed)
    scenario, check = SCENARIOS[args.scenario](rng, **options)
    slots = scenario.schedule(rng, args.idle)
    model, reference = scenario.reference()
    records, words = run_rtl(scenario, slots, f"{args.scenario}_{args.seed}", args.seed)
    if records is None:
        print("FAIL: simulation did not finish cleanly")
        sys.exit(1)
    errors = compare(reference, model, records, words)
    print(f"{sum(len(r) for r in reference.values())} records compared bit for bit")
    records["words"] = words
    errors += check(records)

    for ch in args.alone:
        single = Scenario()
        single.loops[ch] = scenario.loops[ch]
        single.jobs[ch] = scenario.jobs[ch]
        alone, _ = run_rtl(single, single.schedule(rng, 0.3), f"{args.scenario}_{args.seed}_{ch}",
                           args.seed)
        same = alone is not None and alone.get(ch) == records.get(ch)
        print(f"channel {ch}: alone {'equal to' if same else 'DIFFERENT from'} the shared run")
        if not same:
            print(f"FAIL: channel {ch} alone differs from its result among the others")
            errors += 1

    if errors:
        print(f"FAIL: {args.scenario}, {errors} errors")
        sys.exit(1)
    print(f"PASS: {args.scenario}")


if __name__ == "__main__":
    main()
