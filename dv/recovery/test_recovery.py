#!/usr/bin/env python3
"""Runs one recovery controller scenario on the RTL and on recovery_ref and checks both."""
import argparse
from itertools import groupby
import os
import random
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import recovery_ref as ref  # noqa: E402
from recovery_ref import (INIT, SETTLE, ACQ, NARROW, TRACK, HOLD, RESTART,  # noqa: E402
                          EQ_FREEZE, EQ_CMA, EQ_DD, EQ_GATED, EQ_FINE, MASK32, PHASE_OFF,
                          RESTART_TIMEOUT, TRACK_ON, TRACK_OFF)

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, "build", "tests", "recovery")
UNIT_FLOOR = 1  # QUALIFY_FLOOR of the bench that dv/recovery/tb.f builds
# File list and build folder of the bench for each qualification floor
BENCHES = {UNIT_FLOOR: ("dv/recovery/tb.f", BUILD),
           ref.QUALIFY_FLOOR: ("dv/recovery/tb_floor.f", BUILD + "_floor")}
SPACING_SLOTS = 24  # 48 cycles between jobs of a channel
INJECT_SLOTS = 24  # one parity injection in flight at a time

JOB_FIELDS = ("ch", "reinit", "restart", "sparity", "los", "gap", "icount", "inject")
LATE_FIELDS = ("step",)  # after the event fields, in the same slot line
EDGE_FIELDS = ("beyond", "pinned")  # the carrier's limit and window edge, after the phase fields
RESOLVED_FIELDS = ("resolved_freq", "r3_freq")
MMA_FIELDS = ("eq_mma",)  # EQ_PHASE.MMA, after the resolved frequencies
SELECT_FIELDS = ("eq_select",)  # the equalizer's selection flag, last
PHASE_FIELDS = ("modulation", "eq_gated", "eq_dwell")  # from the configuration, last
CFG_FIELDS = ("settle", "dwell", "timeout", "max_doublings", "max_failures", "freq_step")
EVENT_FIELDS = ("eq_parity", "diverge", "car_parity", "alias", "starvation", "loop_freq",
                "coarse_freq", "mon_parity", "mer_ok", "mer_loss", "false_lock", "phase_hit",
                "cycle_slip", "quad_jump", "runaway", "lock_pass", "lock_fail")
CTL_FIELDS = ("state", "qualified", "gear", "eq_mode", "freeze", "centre_load", "centre",
              "tau_default")
OUT_FIELDS = ("ch", "rec_valid", "gap", "carrier_lock", "invalidate", "events", "state",
              "attempts", "relocks", "restarts", "los", "restart_valid", "restart_count",
              "restart_full", "inject_done", "track_cmd")
EVENT_MASK = {name: 1 << bit for bit, name in enumerate(
    ("LOCK", "LOSS_OF_LOCK", "FALSE_LOCK", "PHASE_HIT", "LOS", "OVERFLOW", "ALIAS",
     "STARVATION", "DIVERGENCE", "RUNAWAY", "SAMPLE_PARITY", "SYMBOL_PARITY", "RESTART",
     "CYCLE_SLIP", "QUAD_JUMP", "LEVEL_STEP"))}
# events after which no record may be valid until the next LOCK
BLOCKING = sum(mask for name, mask in EVENT_MASK.items()
               if name not in ("LOCK", "STARVATION", "CYCLE_SLIP", "QUAD_JUMP"))
# order of the equalizer phases in TRACK
DD_RANK = {ref.EQ_MMA: 0, EQ_GATED: 1, ref.EQ_GATED_DFE: 1, EQ_DD: 2, EQ_FINE: 3}
HANDOVER_RANK = -1  # the hand-over of 128- and 512-QAM comes first

CFG = dict(settle=4, dwell=3, timeout=12, max_doublings=2, max_failures=5, freq_step=1000000,
           modulation=5, eq_gated=0, eq_dwell=0, eq_mma=0)
NARROW_JOBS = 5  # the normal scenario's lock pass comes on the fifth NARROW job
WOBBLE = 1 << 29  # square wave that moves the ACQ average about 2^22 a job, so no job is steady
MISSED_WINDOWS = 6  # windows of each missed-window run of the search scenario

failures = []
bench = {"floor": UNIT_FLOOR}


def check(condition, message):
    if not condition:
        failures.append(message)
    return condition


# CHANNEL DRIVER

class Driver:
    """Builds one channel's jobs closed-loop on the reference, so directed steps land where meant."""

    def __init__(self, ch, cfg, rng):
        self.ch = ch
        self.cfg = dict(cfg)
        self.rng = rng
        self.model = ref.Channel(bench["floor"])
        self.jobs = []
        self.expected = []
        self.state = INIT
        self.icount = rng.randrange(0, 256, 2)
        self.coarse = rng.randrange(1 << 32)
        self.resolved = rng.randrange(1 << 32)
        # R3_FREQ draws from its own generator, so the other fields of a random stream do not
        # depend on it
        self.r3_rng = random.Random(self.coarse)
        self.r3 = self.r3_rng.randrange(1 << 32)
        # The loop frequency agrees with the coarse estimate, so a kept frequency stays kept
        half = cfg["freq_step"] // 2
        self.freq = (self.coarse + rng.randint(-half, half)) & MASK32

    def push(self, **fields):
        job = dict(reinit=0, restart=0, sparity=0, los=0, gap=0, step=0, icount=self.icount,
                   inject=0,
                   cfg=dict(self.cfg), eq_parity=0, diverge=0, car_parity=0, alias=0,
                   beyond=0, pinned=0, starvation=0, loop_freq=self.freq, coarse_freq=self.coarse,
                   resolved_freq=self.resolved, r3_freq=self.r3, mon_parity=0,
                   mer_ok=1, mer_loss=0, false_lock=0, phase_hit=0, cycle_slip=0, quad_jump=0,
                   runaway=0, lock_pass=0, lock_fail=0, eq_select=0)
        job.update(fields)
        self.icount = (self.icount + 2) & 0xFF
        control, out = self.model.job(job)
        self.jobs.append(job)
        self.expected.append((control, out))
        self.state = out["state"]
        return out

    def push_moving(self, name, **fields):
        """Push one job with the named frequency input moved, so a load that took a stale value
        shows in the centre."""
        setattr(self, name, (getattr(self, name) + 4321) & MASK32)
        return self.push(**fields)

    def qualified(self):
        return self.state == TRACK and self.model.history["qualified"]

    def to_lock(self, limit=400, **fields):
        fields.setdefault("lock_pass", 1)
        # 128- and 512-QAM qualify only after their hand-over
        if self.cfg["modulation"] in ref.TRACK_CENTRE:
            limit += ref.HANDOVER_JOBS
        for _ in range(limit):
            if self.qualified():
                return
            self.push(**fields)
        check(False, f"ch {self.ch}: no lock within {limit} jobs")

    def until(self, state, limit=400, **fields):
        fields.setdefault("lock_pass", 1)
        for _ in range(limit):
            if self.state == state:
                return
            self.push(**fields)
        check(False, f"ch {self.ch}: never reached {ref.STATE_NAMES[state]}")


# SLOTS AND SIMULATION

def schedule(drivers, rng, idle):
    channels = [d.ch for d in drivers]
    if len(set(channels)) != len(channels):
        sys.exit(f"FAIL: two drivers share a channel in {sorted(channels)}")
    pending = {d.ch: list(range(len(d.jobs))) for d in drivers}
    by_ch = {d.ch: d for d in drivers}
    last = {ch: -SPACING_SLOTS for ch in pending}
    last_inject = -INJECT_SLOTS
    order = sorted(pending)
    turn = 0
    slots = []
    while any(pending.values()):
        slot = len(slots)
        chosen = None
        # Slot 0 always carries a job, in the first cycle after reset
        if slot == 0 or rng.random() >= idle:
            for offset in range(len(order)):
                ch = order[(turn + offset) % len(order)]
                if not pending[ch] or slot - last[ch] < SPACING_SLOTS:
                    continue
                if by_ch[ch].jobs[pending[ch][0]]["inject"] and slot - last_inject < INJECT_SLOTS:
                    continue
                chosen = ch
                turn = (turn + offset + 1) % len(order)
                break
        if chosen is None:
            slots.append(None)
            continue
        index = pending[chosen].pop(0)
        slots.append((chosen, index))
        last[chosen] = slot
        if by_ch[chosen].jobs[index]["inject"]:
            last_inject = slot
    return slots


def write_slots(path, drivers, slots):
    by_ch = {d.ch: d for d in drivers}
    with open(path, "w") as out:
        for slot in slots:
            if slot is None:
                out.write("I\n")
                continue
            ch, index = slot
            job = dict(by_ch[ch].jobs[index], ch=ch)
            values = [job[name] for name in JOB_FIELDS]
            values += [job["cfg"][name] for name in CFG_FIELDS]
            values += [job[name] & MASK32 if name.endswith("freq") else int(job[name])
                       for name in EVENT_FIELDS]
            values += [job[name] for name in LATE_FIELDS]
            values += [job["cfg"][name] for name in PHASE_FIELDS]
            values += [int(job[name]) for name in EDGE_FIELDS]
            values += [job[name] & MASK32 for name in RESOLVED_FIELDS]
            values += [job["cfg"].get(name, 0) for name in MMA_FIELDS]
            values += [int(job[name]) for name in SELECT_FIELDS]
            out.write("J " + " ".join(str(int(v)) for v in values) + "\n")


def simulate(name, drivers, slots, seed):
    file_list, build = BENCHES[bench["floor"]]
    os.makedirs(build, exist_ok=True)
    slot_path = os.path.join(build, f"{name}_slots.txt")
    out_path = os.path.join(build, f"{name}_out.txt")
    write_slots(slot_path, drivers, slots)
    if os.path.exists(out_path):
        os.remove(out_path)
    result = subprocess.run(
        ["dv/vsim", "tb_recovery", file_list, build, f"+in={slot_path}",
         f"+out={out_path}"], cwd=ROOT, env=dict(os.environ, SEED=str(seed)),
        capture_output=True, text=True)
    print(result.stdout.strip())
    if result.returncode != 0 or "FAIL" in result.stdout or "DONE" not in result.stdout:
        print(result.stderr.strip())
        check(False, "simulation failed")
        return None
    if not check(f"QUALIFY_FLOOR {bench['floor']}\n" in result.stdout,
                 f"the bench was not built with QUALIFY_FLOOR {bench['floor']}"):
        return None
    controls, outs = [], []
    with open(out_path) as handle:
        for line in handle:
            kind, *values = line.split()
            values = [int(v) for v in values]
            if kind == "C":
                controls.append(dict(zip(CTL_FIELDS, values)))
            else:
                outs.append(dict(zip(OUT_FIELDS, values)))
    issued = [slot for slot in slots if slot is not None]
    rtl = {d.ch: [] for d in drivers}
    for (ch, _), control, out in zip(issued, controls, outs):
        rtl[ch].append((control, out))
    return rtl


def compare(drivers, rtl):
    mismatches = 0
    for d in drivers:
        check(len(rtl[d.ch]) == len(d.jobs), f"ch {d.ch}: {len(rtl[d.ch])} results for "
              f"{len(d.jobs)} jobs")
        for index, ((control, out), (want_control, want_out)) in enumerate(
                zip(rtl[d.ch], d.expected)):
            want_out = dict(want_out, ch=d.ch)
            for name in CTL_FIELDS:
                if control[name] != want_control[name]:
                    mismatches += 1
                    if mismatches <= 10:
                        print(f"ch {d.ch} job {index}: control {name} {control[name]}, "
                              f"reference {want_control[name]}")
            for name in OUT_FIELDS:
                if out[name] != want_out[name]:
                    mismatches += 1
                    if mismatches <= 10:
                        print(f"ch {d.ch} job {index}: {name} {out[name]}, "
                              f"reference {want_out[name]}")
    check(mismatches == 0, f"{mismatches} fields differ from the reference")


def invariants(drivers, rtl):
    """Rules of the specification, checked on the RTL alone."""
    for d in drivers:
        blocked = True
        previous_state = None
        kept = False  # lock has been qualified since the equalizer was last reset
        previous_mode = None
        previous_rank = HANDOVER_RANK
        attempts = 0
        for index, (control, out) in enumerate(rtl[d.ch]):
            where = f"ch {d.ch} job {index}"
            if d.jobs[index]["reinit"]:
                kept = False
            kept_at_issue = kept
            if control["state"] in (SETTLE, ACQ, NARROW):
                check(control["eq_mode"] == (EQ_FREEZE if kept else EQ_CMA),
                      f"{where}: equalizer mode {control['eq_mode']} in "
                      f"{ref.STATE_NAMES[control['state']]} with the equalizer "
                      f"{'kept' if kept else 'reset'}")
            # A failed attempt before qualification drops the taps it ran with
            failed = (out["attempts"] > attempts or out["events"] & EVENT_MASK["RESTART"]) and \
                control["state"] in (ACQ, NARROW, TRACK) and not control["qualified"]
            attempts = out["attempts"]
            # A kept attempt that misses diagonal lock starts again with CMA, and only a kept one
            retried = control["state"] == ACQ and out["state"] == SETTLE and not failed and \
                out["events"] == 0
            check(not retried or kept, f"{where}: ACQ left for SETTLE without a cause")
            kept = (kept or out["events"] & EVENT_MASK["LOCK"]) and out["state"] != INIT and not (
                out["events"] & (EVENT_MASK["DIVERGENCE"] | EVENT_MASK["SYMBOL_PARITY"])) and \
                not failed and not retried
            added = d.jobs[index]["reinit"] and not d.jobs[index]["restart"]
            if out["events"] & EVENT_MASK["LOCK"]:
                blocked = False
            if out["events"] & BLOCKING or added:
                blocked = True
            if out["rec_valid"]:
                check(not blocked, f"{where}: valid before lock is qualified again")
                check(out["state"] == TRACK, f"{where}: valid outside TRACK")
                check(out["events"] & ~EVENT_MASK["LOCK"] == 0 and not out["invalidate"],
                      f"{where}: valid with an event flagged")
                check(not out["gap"], f"{where}: valid with GAP set")
            check(out["invalidate"] == int(out["events"] & ~EVENT_MASK["LOCK"] != 0 or added),
                  f"{where}: invalidate does not follow the events and adds")
            handover = control["state"] == TRACK and control["gear"] == ref.GEAR_HANDOVER
            check((control["eq_mode"] in DD_RANK) == (control["state"] == TRACK and not handover),
                  f"{where}: DD outside TRACK, or in the hand-over")
            if handover:
                check(d.cfg["modulation"] in ref.TRACK_CENTRE and
                      control["eq_mode"] == (EQ_FREEZE if kept_at_issue else EQ_CMA),
                      f"{where}: hand-over with equalizer mode {control['eq_mode']}")
            rank = HANDOVER_RANK if handover else DD_RANK.get(control["eq_mode"])
            if control["state"] == TRACK and previous_state == TRACK:
                check(rank >= previous_rank,
                      f"{where}: equalizer phase {previous_mode} -> {control['eq_mode']}")
            elif control["state"] == TRACK and kept_at_issue:
                check(control["eq_mode"] not in (EQ_GATED, ref.EQ_MMA), f"{where}: gated or "
                      f"multimodulus phase with the equalizer kept")
            previous_mode = control["eq_mode"]
            previous_rank = rank
            if control["state"] in (HOLD, RESTART):
                check(control["eq_mode"] == EQ_FREEZE and control["freeze"],
                      f"{where}: loops not frozen in {ref.STATE_NAMES[control['state']]}")
            if control["state"] == ACQ and previous_state not in (None, ACQ):
                check(previous_state == SETTLE, f"{where}: ACQ entered from "
                      f"{ref.STATE_NAMES[previous_state]}")
            check(not out["restart_valid"] or out["state"] == RESTART,
                  f"{where}: restart command outside RESTART")
            check(not (out["restart_valid"] and out["track_cmd"]),
                  f"{where}: two commands on one job")
            if out["track_cmd"] == TRACK_ON:
                check(out["state"] == TRACK, f"{where}: track on sent outside TRACK")
            if out["track_cmd"] == TRACK_OFF:
                check(out["state"] not in (TRACK, RESTART),
                      f"{where}: track off sent in {ref.STATE_NAMES[out['state']]}")
            previous_state = control["state"]
        spacing(d, rtl[d.ch])
        tracking_bit(d, rtl[d.ch])


def sent_kind(out):
    if out["restart_valid"]:
        return "full" if out["restart_full"] else "restart"
    return {TRACK_ON: "on", TRACK_OFF: "off"}.get(out["track_cmd"])


def spacing(d, results):
    """No command is sent before the pair named by the previous one has been processed."""
    landing = None
    for index, (_, out) in enumerate(results):
        job = d.jobs[index]
        if job["reinit"] and not job["restart"]:
            landing = None
        if landing is not None and job["icount"] == landing:
            landing = None
        if sent_kind(out) is not None:
            check(landing is None, f"ch {d.ch} job {index}: command sent before count {landing} "
                  f"was processed")
            check(out["restart_count"] == (job["icount"] + 16) & 0xFF,
                  f"ch {d.ch} job {index}: command count")
            landing = out["restart_count"]


def tracking_bit(d, results):
    """The sample side's bit, landed at each command's count, follows a steady TRACK state."""
    bit, pending, steady, was_track = 0, None, 0, None
    for index, (_, out) in enumerate(results):
        job = d.jobs[index]
        if job["reinit"] and not job["restart"]:
            bit, pending = 0, None
        if pending is not None and job["icount"] == pending[1]:
            bit = int(pending[0] == "on")
            pending = None
        if job["restart"]:
            bit, pending = 0, None
        kind = sent_kind(out)
        if kind is not None:
            pending = (kind, out["restart_count"])
        is_track = out["state"] == TRACK
        # A flagged pair clears the bit in any state, so the track on that restores it counts
        # from there
        steady = steady + 1 if is_track == was_track and not job["restart"] else 1
        was_track = is_track
        # A held track off dropped by a bad history word leaves the bit to the full restart,
        # which lands up to 23 jobs after the channel left TRACK
        if steady > 24:
            check(bit == int(is_track), f"ch {d.ch} job {index}: tracking bit {bit} in "
                  f"{ref.STATE_NAMES[out['state']]} for {steady} jobs")


# SCENARIOS

def random_events(drivers, rng, count, parity, runs=0.0, resets=1.0):
    """runs starts a run of the pinned flag, and resets scales the events that reset a channel.
    Escalation is off when resets is below 1."""
    for d in drivers:
        d.cfg = dict(settle=rng.randrange(0, 7), dwell=rng.randrange(0, 6),
                     timeout=rng.choice([0, 5, 9, 20, 40]), max_doublings=rng.randrange(0, 4),
                     max_failures=rng.randrange(0, 7) if resets >= 1 else 0,
                     freq_step=rng.choice([rng.randrange(1 << 24), rng.randrange(1 << 32)]),
                     modulation=rng.randrange(8), eq_gated=rng.choice([0, 1, 2, PHASE_OFF]),
                     eq_dwell=rng.choice([0, 1, 3, PHASE_OFF]))
        los_left = pinned_left = 0
        d.push(reinit=1)
        while len(d.jobs) < count:
            if rng.random() < 0.002:
                d.cfg["dwell"] = rng.randrange(0, 6)
            if rng.random() < 0.002:
                d.cfg["eq_gated"] = rng.choice([0, 1, 2, PHASE_OFF])
                d.cfg["eq_dwell"] = rng.choice([0, 1, 3, PHASE_OFF])
            if los_left == 0 and rng.random() < 0.004:
                los_left = rng.randrange(1, 20)
            los_left = max(los_left - 1, 0)
            # Runs of the pinned flag around the length that the controller acts on
            if runs and pinned_left == 0 and rng.random() < runs:
                pinned_left = rng.randrange(ref.PIN_RUN // 2, 3 * ref.PIN_RUN)
            pinned_left = max(pinned_left - 1, 0)
            if rng.random() < 0.05:
                d.coarse = rng.randrange(1 << 32)
            if rng.random() < 0.05:
                d.resolved = rng.randrange(1 << 32)
            if d.r3_rng.random() < 0.05:
                d.r3 = d.r3_rng.randrange(1 << 32)
            if rng.random() < 0.08:
                d.freq = rng.randrange(1 << 32)
            jitter = rng.randrange(-(1 << 21), 1 << 21)
            restart_chance = 0.15 if d.state == RESTART else 0.003 * resets
            flagged = int(rng.random() < restart_chance)
            d.push(reinit=int(rng.random() < (0.3 if flagged else 0.002 * resets)),
                   restart=flagged, sparity=int(rng.random() < 0.002 * resets),
                   los=int(los_left > 0),
                   gap=int(rng.random() < 0.003), inject=int(rng.random() < parity),
                   eq_parity=int(rng.random() < parity / 2),
                   car_parity=int(rng.random() < parity / 2),
                   mon_parity=int(rng.random() < parity / 2),
                   diverge=int(rng.random() < 0.003), alias=int(rng.random() < 0.2),
                   beyond=int(rng.random() < 0.002),
                   pinned=int(pinned_left > 0 or rng.random() < 0.002),
                   starvation=int(rng.random() < 0.01),
                   loop_freq=(d.freq + jitter) & MASK32,
                   mer_ok=int(rng.random() < 0.93), mer_loss=int(rng.random() < 0.008),
                   false_lock=int(rng.random() < 0.004), phase_hit=int(rng.random() < 0.004),
                   cycle_slip=int(rng.random() < 0.01), quad_jump=int(rng.random() < 0.01),
                   runaway=int(rng.random() < 0.002 * resets),
                   lock_pass=int(rng.random() < 0.05),
                   lock_fail=int(rng.random() < 0.004), step=int(rng.random() < 0.004))


def scenario_random(rng, args):
    drivers = [Driver(ch, CFG, rng) for ch in rng.sample(range(32), args.channels)]
    random_events(drivers, rng, args.jobs, args.parity)

    def checks(rtl):
        seen = {name: 0 for name in EVENT_MASK}
        states = [0] * 7
        valid = commands = 0
        modes = set()
        for d in drivers:
            for control, out in rtl[d.ch]:
                modes.add(control["eq_mode"])
                for name, mask in EVENT_MASK.items():
                    seen[name] += bool(out["events"] & mask)
                states[control["state"]] += 1
                valid += out["rec_valid"]
                commands += out["restart_valid"]
        print("events seen: " + ", ".join(f"{name} {count}" for name, count in seen.items()))
        print("jobs per state: " + ", ".join(f"{ref.STATE_NAMES[k]} {count}"
                                             for k, count in enumerate(states)))
        print(f"valid records {valid}, restart commands {commands}")
        check(all(seen.values()) and all(states) and valid and commands,
              "the random stream left an event, a state or a valid record unexercised")
        check(modes == {EQ_FREEZE, EQ_CMA, EQ_GATED, EQ_DD, EQ_FINE},
              f"the random stream sent only the equalizer modes {sorted(modes)}")
    return drivers, checks


def scenario_pinned(rng, args):
    """Random streams with long runs of the pinned flag, escalation off and few resets, so that
    the run often reaches PIN_RUN in ACQ, NARROW and TRACK."""
    drivers = [Driver(ch, CFG, rng) for ch in rng.sample(range(32), args.channels)]
    random_events(drivers, rng, args.jobs, args.parity, runs=0.004, resets=0.1)

    def checks(rtl):
        held = sum(d.model.pinned_failures for d in drivers)
        acted = {ref.STATE_NAMES[d.expected[i][0]["state"]] for d in drivers
                 for i in range(len(d.jobs)) if d.expected[i][1]["events"] & EVENT_MASK["ALIAS"]
                 and d.jobs[i]["pinned"]}
        print(f"pinned failures {held}, ALIAS with the pinned flag in {sorted(acted)}")
        # Counted on the reference, which the RTL matches job for job
        check(held >= 3, f"only {held} failures on the pinned verdict")
    return drivers, checks


def scenario_normal(rng, args):
    cases = [(3, dict(CFG)), (17, dict(CFG, settle=0, dwell=0)),
             (30, dict(CFG, settle=9, dwell=6, timeout=40))]
    drivers = []
    for ch, cfg in cases:
        d = Driver(ch, cfg, rng)
        d.push(reinit=1)
        narrow = 0
        for _ in range(60):
            d.coarse = (d.coarse + 777) & MASK32
            narrow += d.state == NARROW
            d.push(lock_pass=int(narrow >= NARROW_JOBS))
        drivers.append(d)

    def checks(rtl):
        for d in drivers:
            settle, dwell = max(d.cfg["settle"], 1), max(d.cfg["dwell"], 1)
            want = [INIT] + [SETTLE] * settle + [ACQ] * dwell + [NARROW] * NARROW_JOBS + \
                [TRACK] * dwell
            states = [control["state"] for control, _ in rtl[d.ch]]
            check(states[:len(want)] == want, f"ch {d.ch}: states {states[:len(want)]}")
            lock = len(want) - 1
            valid = [out["rec_valid"] for _, out in rtl[d.ch]]
            check(valid == [0] * lock + [1] * (len(valid) - lock),
                  f"ch {d.ch}: first valid record at {valid.index(1) if 1 in valid else None}, "
                  f"expected {lock}")
            check(rtl[d.ch][lock][1]["events"] == EVENT_MASK["LOCK"], f"ch {d.ch}: LOCK missing")
            entry = 1 + settle
            control = rtl[d.ch][entry][0]
            check(control["centre_load"] == 1 and
                  control["centre"] == d.jobs[entry - 1]["coarse_freq"],
                  f"ch {d.ch}: ACQ entry centre {control}")
            check(all(c["centre_load"] == 0 for i, (c, _) in enumerate(rtl[d.ch]) if i != entry),
                  f"ch {d.ch}: centre loaded outside ACQ entry")
    return drivers, checks


def scenario_track_centre(rng, args):
    # ACQ holds LOOP_FREQ still, so the average enters NARROW at exactly that value. NARROW then
    # moves LOOP_FREQ about it, across the wrap on channel 7, and the first TRACK job
    # of 128- and 512-QAM must load the average of 1/1024 a job. 256-QAM must load nothing
    # there. 128- and 512-QAM then run their hand-over, in which MER_LOSS must not end TRACK,
    # and the first MER_LOSS after it must.
    cases = [(7, 6, 0x7FFF0000), (12, 6, -0x23456789), (20, 4, 0x01000000), (25, 5, 0x01000000)]
    spread = 1 << 24
    drivers = []
    for ch, modulation, start in cases:
        d = Driver(ch, dict(CFG, modulation=modulation, settle=2, dwell=3, timeout=4000), rng)
        d.coarse = start & MASK32
        d.freq = start & MASK32
        d.push(reinit=1)
        d.until(NARROW, lock_pass=0)
        d.entry = len(d.jobs)
        for _ in range(40):
            d.freq = (start + rng.randint(-spread, spread)) & MASK32
            d.push(lock_pass=0, mer_ok=rng.random() < 0.7)
        d.freq = (start + spread) & MASK32
        d.push(lock_pass=1)
        if modulation in ref.TRACK_CENTRE:
            for n in range(ref.HANDOVER_JOBS):
                d.push(mer_ok=0, mer_loss=int(n % 7 == 3 or n == ref.HANDOVER_JOBS - 1))
            d.push(mer_ok=0)
            d.push(mer_ok=0, mer_loss=1)
        for _ in range(4):
            d.push()
        drivers.append(d)

    def checks(rtl):
        for (ch, modulation, start), d in zip(cases, drivers):
            results = rtl[d.ch]
            states = [control["state"] for control, _ in results]
            entry = next((i for i in range(d.entry, len(states))
                          if states[i] == TRACK and states[i - 1] == NARROW), None)
            if not check(entry is not None and states[d.entry] == NARROW and
                         states[d.entry - 1] == ACQ, f"ch {ch}: no NARROW from job {d.entry}"):
                continue
            average = start
            for job in d.jobs[d.entry:entry]:
                move = ref.signed32(job["loop_freq"] - average) >> 10
                average = ref.signed32(average + move)
            control = results[entry][0]
            if modulation in ref.TRACK_CENTRE:
                check(control["centre_load"] == 1 and control["centre"] == average & MASK32,
                      f"ch {ch}: TRACK entry centre {control['centre']:#x} load "
                      f"{control['centre_load']}, expected {average & MASK32:#x}")
            else:
                check(control["centre_load"] == 0, f"ch {ch}: centre loaded at TRACK entry")
            track_end = next((i for i in range(entry, len(states)) if states[i] != TRACK),
                             len(states))
            check(all(c["centre_load"] == 0 for c, _ in results[d.entry:entry]) and
                  all(c["centre_load"] == 0 for c, _ in results[entry + 1:track_end]),
                  f"ch {ch}: centre loaded in NARROW or later in TRACK")
            if modulation not in ref.TRACK_CENTRE:
                check(results[entry][0]["gear"] == ref.GEAR_TRACK, f"ch {ch}: hand-over")
                continue
            after = entry + ref.HANDOVER_JOBS
            gears = [c["gear"] for c, _ in results[entry:after + 2]]
            check(gears == [ref.GEAR_HANDOVER] * ref.HANDOVER_JOBS + [ref.GEAR_TRACK] * 2 and
                  all(c["eq_mode"] == EQ_CMA for c, _ in results[entry:after]) and
                  results[after][0]["eq_mode"] == EQ_DD,
                  f"ch {ch}: hand-over of {gears.count(ref.GEAR_HANDOVER)} jobs")
            check(all(not out["events"] & EVENT_MASK["LOSS_OF_LOCK"] and out["state"] == TRACK
                      for _, out in results[entry:after + 1]),
                  f"ch {ch}: MER_LOSS ended the hand-over")
            check(results[after + 1][1]["events"] & EVENT_MASK["LOSS_OF_LOCK"] and
                  results[after + 1][1]["state"] == SETTLE,
                  f"ch {ch}: MER_LOSS after the hand-over kept TRACK")
    return drivers, checks


def scenario_steady(rng, args):
    # Each LOOP_FREQ moves the average by an exact step, so the jobs that judge it find it
    # 2^21, -2^21, -2^21 - 1 and 2^21 - 1 from the reference. -2^21 and 2^21 - 1 keep the
    # steady count, the other two start it again.
    band = 1 << 21
    offsets = [0, 64 * band, band, band - 64 * band, -64, -1, 64 * (band - 1) - 1, band - 2,
               band - 2]
    d = Driver(11, dict(CFG, modulation=2, dwell=4), rng)
    d.push(reinit=1)
    d.until(ACQ)
    entry = len(d.jobs)
    base = d.freq
    for offset in offsets:
        d.push(loop_freq=(base + offset) & MASK32)
    d.push()

    def checks(rtl):
        states = [control["state"] for control, _ in rtl[d.ch]][entry:entry + len(offsets) + 1]
        want = [ACQ] * len(offsets) + [NARROW]
        check(states == want, f"states from ACQ entry {[ref.STATE_NAMES[s] for s in states]}")
    return [d], checks


def scenario_steps(rng, args):
    cfg = dict(CFG, settle=2, dwell=3, timeout=5, max_doublings=2, max_failures=6,
               freq_step=123456789)
    d = Driver(9, cfg, rng)
    d.push(reinit=1)
    command = None
    while len(d.jobs) < 400 and command is None:
        d.coarse = (d.coarse + 1000) & MASK32
        out = d.push(mer_ok=0)
        if out["restart_valid"]:
            command = len(d.jobs) - 1
    for _ in range(8):
        d.push(mer_ok=0)
    d.push(reinit=1, restart=1, mer_ok=0)
    for _ in range(6):
        d.push(mer_ok=0)

    def checks(rtl):
        results = rtl[d.ch]
        states = [control["state"] for control, _ in results]
        entries = [i for i in range(1, command) if states[i] == ACQ and states[i - 1] != ACQ]
        offsets = [0, 1, -1, 2, -2]
        check(len(entries) == 6, f"{len(entries)} ACQ entries before the restart, expected 6")
        for attempt, entry in enumerate(entries[:5]):
            control = results[entry][0]
            want = (d.jobs[entry - 1]["coarse_freq"] + offsets[attempt] * cfg["freq_step"]) & MASK32
            check(control["centre_load"] and control["centre"] == want,
                  f"attempt {attempt}: centre {control['centre']:#x}, expected {want:#x}")
            length = 0
            while states[entry + length] in (ACQ, NARROW, TRACK):
                length += 1
            want_length = cfg["timeout"] << min(attempt, cfg["max_doublings"])
            check(length == want_length, f"attempt {attempt}: {length} jobs, "
                  f"expected {want_length}")
            check(results[entry + length - 1][1]["attempts"] == attempt + 1,
                  f"attempt {attempt}: failed attempt count")
        out = results[command][1]
        check(out["restart_valid"] and out["restart_full"] and
              out["restart_count"] == (d.jobs[command]["icount"] + 16) & 0xFF and
              out["events"] & EVENT_MASK["RESTART"] and out["restarts"] == 1,
              f"escalation output {out}")
        check(out["attempts"] == cfg["max_failures"], "escalation not on the K-th failure")
        check(states[command + 1:command + 9] == [RESTART] * 8, "RESTART not held")
        after = results[command + 9]
        check(after[0]["state"] == INIT and after[1]["restarts"] == 1 and
              after[1]["attempts"] == 0 and after[1]["state"] == SETTLE,
              f"restart did not land as a full restart: {after}")
    return [d], checks


def offset_of(position, step, linear=False, behind=False):
    """Search offset of an attempt position, written out from the specification. The magnitude
    doubles every second position, or grows by the step when linear, and with behind the offset
    is one step short of it."""
    if position == 0:
        return 0
    if linear:
        magnitude = min(step * ((position + 1) // 2), MASK32)
    else:
        magnitude = min(step * 2 ** ((position - 1) // 2), MASK32)
    if behind:
        magnitude = max(magnitude - step, 0)
    return magnitude if position % 2 else -magnitude


def r3_average(d, upto):
    """The average of R3_FREQ that job upto of a driver reads, written out from the
    specification. It is R3_FREQ itself on every job from INIT up to the first ACQ job, and from
    there it moves 1/4096 of the way to R3_FREQ a job, rounded down."""
    average, running = 0, False
    for job, (control, _) in zip(d.jobs[:upto], d.expected[:upto]):
        if control["state"] == INIT:
            running = False
        if running:
            average = (average + (ref.signed32(job["r3_freq"] - average) >> 12)) & MASK32
        else:
            average = job["r3_freq"] & MASK32
            running = control["state"] == ACQ
    return average


def acq_entries(results):
    return [i for i in range(1, len(results))
            if results[i][0]["state"] == ACQ and results[i - 1][0]["state"] != ACQ]


def scenario_search(rng, args):
    """Doubling search offsets, and linear ones on a cross constellation, the missed window after
    4 x DWELL ACQ jobs, a failed lock window in NARROW, and the resolved frequency after an alias
    at qualification and after a failure in TRACK before qualification on a cross
    constellation."""
    drivers = []
    runs = {}

    def wobble(d):
        return (d.freq + (len(d.jobs) % 2 * WOBBLE)) & MASK32

    # Attempts that time out in NARROW, from offset 0 to +32 df, and with a step whose doublings
    # saturate, on 256-QAM, and on 128-QAM, where R3_FREQ takes the place of +df and -df and the
    # magnitude grows by df up to +6df, or saturates at 6 x 0x30000000. Escalation is off,
    # and R3_FREQ moves on every job.
    plain = dict(CFG, settle=2, dwell=3, timeout=5, max_doublings=0, max_failures=0)
    for ch, step, attempts, modulation in ((0, 123456789, 12, 5), (1, 0x30000000, 10, 5),
                                           (7, 123456789, 12, 4), (24, 0x30000000, 14, 4)):
        d = Driver(ch, dict(plain, freq_step=step, modulation=modulation), rng)
        d.push(reinit=1)
        while d.model.history["attempts"] < attempts:
            d.coarse = (d.coarse + 1000) & MASK32
            d.r3 = (d.r3 + 999) & MASK32
            d.push(mer_ok=0)
        drivers.append(d)
        runs[ch] = ("offsets", d, attempts)

    # ACQ without diagonal lock for DWELL 3, 5 and 7, the timeout far off, on the cross
    # constellations, the only ones whose windows end on the bound. The coarse estimate and
    # R3_FREQ move in ACQ, so the windows at -df, +2df and so on must keep the estimate of the
    # last SETTLE job, the window at +df takes R3_FREQ live and the one after it LOOP_FREQ of
    # the job that ends the +df window on 32- and 128-QAM. On 512-QAM both take the average of
    # R3_FREQ, whose steps there are large enough to move it. Six windows reach +3df, or +2df
    # on 512-QAM, whose offsets fall one step short. On channel 22 a step of 0x60000000
    # saturates the magnitude in the sixth window.
    for ch, dwell, modulation in ((2, 3, 2), (3, 5, 4), (4, 7, 6), (21, 3, 2), (22, 5, 6)):
        step = 0x60000000 if ch == 22 else CFG["freq_step"]
        d = Driver(ch, dict(CFG, dwell=dwell, timeout=400, max_failures=0,
                            modulation=modulation, freq_step=step), rng)
        d.push(reinit=1)
        while d.model.history["attempts"] < MISSED_WINDOWS - 1:
            if d.state == ACQ:
                d.coarse = (d.coarse + 777) & MASK32
                d.r3 = (d.r3 + (0x2468ACE if modulation == 6 else 555)) & MASK32
            d.push(mer_ok=0, loop_freq=wobble(d))
        d.until(ACQ)
        d.to_lock()
        d.push()
        drivers.append(d)
        runs[ch] = ("missed", d, dwell)

    # Diagonal lock on the job that completes 4 x DWELL on 32-QAM, and no bound with the
    # timeout off
    d = Driver(5, dict(CFG, dwell=3, timeout=400, modulation=2), rng)
    d.push(reinit=1)
    d.until(ACQ, lock_pass=0)
    entry = len(d.jobs)
    # LOOP_FREQ 2^28 either side of the average moves it by 2^22, so no job from the third on
    # is steady until LOOP_FREQ rests on the average, and the 11th and 12th jobs are
    for n in range(9):
        d.push(mer_ok=0, loop_freq=(d.model.history["average"] + (n % 2 * 2 - 1 << 28)) & MASK32)
    for _ in range(3):
        d.push(mer_ok=0, loop_freq=d.model.history["average"])
    d.to_lock()
    d.push()
    drivers.append(d)
    runs[5] = ("late_lock", d, entry)

    d = Driver(6, dict(CFG, dwell=3, timeout=0), rng)
    d.push(reinit=1)
    d.until(ACQ, lock_pass=0)
    entry = len(d.jobs)
    for _ in range(60):
        d.push(mer_ok=0, loop_freq=wobble(d))
    d.to_lock()
    d.push()
    drivers.append(d)
    runs[6] = ("untimed", d, entry)

    # A pinned integrator at diagonal lock in ACQ, twice, after a SETTLE long enough for the run
    d = Driver(20, dict(CFG, settle=ref.PIN_RUN, timeout=4 * ref.PIN_RUN, max_failures=0), rng)
    d.push(reinit=1)
    d.until(ACQ, limit=2 * ref.PIN_RUN, pinned=1)
    while d.model.history["attempts"] < 2:
        d.coarse = (d.coarse + 777) & MASK32
        d.push(pinned=1)
    d.to_lock()
    d.push()
    drivers.append(d)
    runs[20] = ("pinned_acq", d, 3)

    # An alias at qualification on every modulation, in the second attempt, followed by a
    # third attempt that times out. The resolved frequency moves on every job. The equalizer
    # goes straight to full DD with no fine phase, so a lock from CMA taps qualifies after
    # DWELL on 1024-QAM too. 512-QAM qualifies after its hand-over, so its timeout outlasts it.
    def alias_run(ch, modulation):
        timeout = 40 if modulation not in ref.TRACK_CENTRE else ref.HANDOVER_JOBS + 40
        d = Driver(ch, dict(CFG, modulation=modulation, timeout=timeout, max_failures=0,
                            eq_gated=PHASE_OFF, eq_dwell=PHASE_OFF), rng)
        d.push(reinit=1)
        d.until(ACQ)
        while d.model.history["attempts"] == 0:
            d.r3 = (d.r3 + 1234) & MASK32
            d.push(mer_ok=0, lock_pass=0)
        while d.state != ACQ:
            d.r3 = (d.r3 + 1234) & MASK32
            d.push()
        d.until(TRACK)
        while d.model.history["eq_phase"] == ref.DD_HANDOVER:
            d.push_moving("resolved")
        for _ in range(CFG["dwell"] - 1):
            d.push_moving("resolved")
        alias = len(d.jobs)
        d.push(alias=1)
        for _ in range(CFG["settle"]):
            d.push_moving("resolved")
        while d.model.history["attempts"] == 2:
            d.push(mer_ok=0, lock_pass=0)
        d.to_lock()
        d.push()
        drivers.append(d)
        return d, alias

    for modulation in range(8):
        d, alias = alias_run(8 + modulation, modulation)
        runs[d.ch] = ("alias", d, alias)

    # On a cross constellation beyond in qualified TRACK still takes the coarse estimate, and a
    # pinned integrator and a loss of lock after lock take R3_FREQ for their first offset
    for ch, modulation, name in ((16, 4, "beyond"), (17, 2, "pinned"), (18, 6, "loss")):
        d = Driver(ch, dict(CFG, modulation=modulation, timeout=4 * ref.PIN_RUN), rng)
        d.push(reinit=1)
        d.to_lock()
        for _ in range(8):
            d.push()
        if name == "pinned":
            while d.model.history["attempts"] == 0:
                d.push(pinned=1)
        else:
            d.push(beyond=int(name == "beyond"), mer_loss=int(name == "loss"))
        struck = len(d.jobs) - 1
        d.coarse = (d.coarse + (1 << 20)) & MASK32
        d.freq = d.coarse
        while d.state != ACQ:
            d.push_moving("r3")
        d.to_lock()
        d.push()
        drivers.append(d)
        runs[ch] = (name, d, struck)

    # A loss of lock before qualification at -2df. On 256-QAM it moves the search to +4df and a
    # level step takes it back, so the next failure returns to the same offset. On 128-QAM it
    # takes the resolved frequency and keeps the search at -2df, so the step has nothing to
    # take back and the next failure moves on to +3df. The loss of lock of 128-QAM comes after
    # its hand-over, which MER_LOSS does not end.
    for ch, modulation in ((19, 5), (25, 4)):
        timeout = 40 if modulation not in ref.TRACK_CENTRE else ref.HANDOVER_JOBS + 40
        d = Driver(ch, dict(CFG, modulation=modulation, timeout=timeout, max_failures=0), rng)
        d.push(reinit=1)
        d.until(ACQ)
        while d.model.history["attempts"] < 4:
            d.push(mer_ok=0, lock_pass=0)
        d.until(TRACK, mer_ok=0)
        while d.model.history["eq_phase"] == ref.DD_HANDOVER:
            d.push(mer_ok=0)
        lost = len(d.jobs)
        d.push(mer_ok=0, mer_loss=1)
        for _ in range(3):
            d.push(mer_ok=0)
        d.push(step=1)
        while d.state != ACQ:
            d.push_moving("resolved", mer_ok=0)
        while d.model.history["attempts"] == (4 if modulation == 5 else 5):
            d.push(mer_ok=0, lock_pass=0)
        d.to_lock()
        d.push()
        drivers.append(d)
        runs[ch] = ("undo" if modulation == 5 else "resolved_step", d, lost)

    # A timeout and a false lock in TRACK before qualification on 512- and 32-QAM take the
    # resolved frequency with the search kept at offset 0, so the next failure loads R3_FREQ
    for ch, modulation, name in ((30, 6, "track_timeout"), (31, 2, "track_false_lock")):
        timeout = 40 if modulation not in ref.TRACK_CENTRE else ref.HANDOVER_JOBS + 40
        d = Driver(ch, dict(CFG, modulation=modulation, timeout=timeout, max_failures=0), rng)
        d.push(reinit=1)
        d.until(TRACK, mer_ok=0)
        if name == "track_false_lock":
            d.push(mer_ok=0, false_lock=1)
        while d.model.history["attempts"] == 0:
            d.push(mer_ok=0)
        struck = len(d.jobs) - 1
        while d.state != ACQ:
            d.push_moving("resolved")
        while d.model.history["attempts"] == 1:
            d.push(mer_ok=0, lock_pass=0)
        while d.state != ACQ:
            d.push_moving("r3")
        d.to_lock()
        d.push()
        drivers.append(d)
        runs[ch] = (name, d, struck)

    # A lock window that fails in NARROW ends the attempt through SETTLE with no event on a
    # cross constellation, on 32-QAM and 128-QAM in the first attempt, and on 32-QAM in a kept
    # attempt after a phase hit, which then runs CMA
    for ch, modulation, kept in ((26, 2, False), (27, 4, False), (28, 2, True)):
        timeout = 400 if modulation not in ref.TRACK_CENTRE else ref.HANDOVER_JOBS + 400
        d = Driver(ch, dict(CFG, modulation=modulation, timeout=timeout, max_failures=0), rng)
        d.push(reinit=1)
        if kept:
            d.to_lock()
            for _ in range(4):
                d.push()
            d.push(phase_hit=1)
        d.until(NARROW, lock_pass=0)
        for _ in range(3):
            d.push(lock_pass=0)
        failed = len(d.jobs)
        d.push(lock_fail=1)
        while d.state != ACQ:
            d.push_moving("r3")
        d.to_lock()
        d.push()
        drivers.append(d)
        runs[ch] = ("narrow_kept" if kept else "narrow_fail", d, failed)

    # On 256-QAM the first three failed lock windows leave the channel in NARROW with no failed
    # attempt, and the fourth ends the attempt, with the timeout off
    d = Driver(29, dict(CFG, modulation=5, timeout=0, max_failures=0), rng)
    d.push(reinit=1)
    d.until(NARROW, lock_pass=0)
    entry = len(d.jobs)
    for n in range(ref.NARROW_JOBS):
        d.push(lock_fail=int(n % 1024 == 1023))
    d.to_lock()
    d.push()
    drivers.append(d)
    runs[29] = ("narrow_stay", d, entry)

    # On 128-QAM a loss of lock after lock taken back by a level step, which returns the search
    # to offset 0, so the next failure loads R3_FREQ again. Its timeout outlasts the hand-over.
    d = Driver(23, dict(CFG, modulation=4, timeout=ref.HANDOVER_JOBS + 40, max_failures=0), rng)
    d.push(reinit=1)
    d.to_lock()
    for _ in range(4):
        d.push()
    lost = len(d.jobs)
    d.push(mer_loss=1)
    for _ in range(3):
        d.push(mer_ok=0)
    d.push(step=1)
    while d.model.history["attempts"] == 0:
        d.push_moving("r3", mer_ok=0, lock_pass=0)
    while d.state != ACQ:
        d.push_moving("r3")
    d.to_lock()
    d.push()
    drivers.append(d)
    runs[23] = ("r3_undo", d, lost)

    def centre_of(results, entry):
        return results[entry][0]["centre"] if results[entry][0]["centre_load"] else None

    def search_centre(d, position, base, loading, missed=False):
        """Centre of a search position, with R3_FREQ of the loading job for +df and -df, or on
        512-QAM the average of R3_FREQ that it reads, and linear offsets when cross. A missed
        window at +df on 32- and 128-QAM gives -df LOOP_FREQ of the loading job instead."""
        cross = d.cfg["modulation"] in (2, 4, 6)
        if position == 2 and d.cfg["modulation"] in (2, 4) and missed:
            return d.jobs[loading]["loop_freq"]
        if position in (1, 2) and d.cfg["modulation"] == 6:
            return r3_average(d, loading)
        if position in (1, 2) and cross:
            return d.jobs[loading]["r3_freq"]
        behind = d.cfg["modulation"] == 6
        return (base + offset_of(position, d.cfg["freq_step"], cross, behind)) & MASK32

    def r3_live(d, loading, earlier):
        """On a cross constellation R3_FREQ of the loading job differs from an earlier job's and
        from the coarse estimate plus df, so the centre tells them apart. On 512-QAM the average
        that the loading job reads differs from both that job's R3_FREQ and the coarse estimate
        plus df."""
        job = d.jobs[loading]
        if d.cfg["modulation"] == 6:
            average = r3_average(d, loading)
            return average != job["r3_freq"] and \
                average != (job["coarse_freq"] + d.cfg["freq_step"]) & MASK32
        return d.cfg["modulation"] not in (2, 4, 6) or (
            job["r3_freq"] != d.jobs[earlier]["r3_freq"] and
            job["r3_freq"] != (job["coarse_freq"] + d.cfg["freq_step"]) & MASK32)

    def checks(rtl):
        for ch, (kind, d, value) in runs.items():
            results = rtl[ch]
            entries = acq_entries(results)
            where = f"{kind} (ch {ch})"
            if kind == "offsets":
                want = [search_centre(d, k, d.jobs[i - 1]["coarse_freq"], i - 1)
                        for k, i in enumerate(entries)]
                seen = [centre_of(results, i) for i in entries]
                check(len(entries) == value and seen == want and r3_live(d, entries[1] - 1,
                                                                         entries[1] - 2),
                      f"{where}: centres {[hex(c) for c in seen if c is not None]}, expected "
                      f"{[hex(c) for c in want]}")

                # A failure in NARROW goes through SETTLE
                check(all(results[i - 1][0]["state"] == SETTLE for i in entries),
                      f"{where}: an attempt after a NARROW failure started without SETTLE")
            if kind in ("missed", "pinned_acq"):
                # Each window is 4 x DWELL ACQ jobs, or DWELL when pinned, and the next one
                # loads its centre on the job after the failure, with no SETTLE or relock
                length = value if kind == "pinned_acq" else 4 * value
                windows = 3 if kind == "pinned_acq" else MISSED_WINDOWS
                first = entries[0]
                starts = [first + k * length for k in range(windows)]
                loads = [i for i in range(first, starts[-1] + 1) if results[i][0]["centre_load"]]
                check(loads == starts, f"{where}: centres loaded on jobs {loads}, expected {starts}")
                event = EVENT_MASK["ALIAS"] if kind == "pinned_acq" else 0
                relocks = results[first][1]["relocks"]
                for attempt, start in enumerate(starts[:-1]):
                    end = start + length - 1
                    out = results[end][1]
                    check(all(results[i][0]["state"] == ACQ for i in range(start, end + 2)) and
                          out["state"] == ACQ and out["attempts"] == attempt + 1 and
                          out["events"] == event and out["relocks"] == relocks and
                          all(results[i][1]["attempts"] == attempt and
                              results[i][1]["events"] == 0 for i in range(start, end)),
                          f"{where}: attempt {attempt} from job {start} ended with {out}, "
                          f"expected on job {end}")
                base = d.jobs[first - 1]["coarse_freq"]
                want = [search_centre(d, k, base, start - 1, kind == "missed")
                        for k, start in enumerate(starts)]
                seen = [centre_of(results, i) for i in starts]
                check(seen == want and d.jobs[starts[1] - 1]["coarse_freq"] != base and
                      r3_live(d, starts[1] - 1, first - 1),
                      f"{where}: centres {seen}, expected {want} from the last SETTLE job and "
                      f"R3_FREQ of the job before the second window on a cross constellation")
            if kind == "late_lock":
                states = [results[i][1]["state"] for i in range(value, value + 12)]
                check(states == [ACQ] * 11 + [NARROW] and
                      all(results[i][1]["attempts"] == 0 for i in range(value, value + 12)),
                      f"{where}: diagonal lock on the 12th ACQ job not taken: {states}")
            if kind == "untimed":
                check(all(results[i][1]["state"] == ACQ and results[i][1]["attempts"] == 0
                          for i in range(value, value + 60)),
                      f"{where}: an attempt without a timeout left ACQ")
            if kind == "alias":
                out = results[value][1]
                check(out["events"] == EVENT_MASK["ALIAS"] and out["state"] == SETTLE and
                      out["attempts"] == 2, f"{where}: alias at qualification gave {out}")
                second = [i for i in entries if i < value][1]
                want = search_centre(d, 1, d.jobs[second - 1]["coarse_freq"], second - 1)
                check(centre_of(results, second) == want and r3_live(d, second - 1, second - 2),
                      f"{where}: modulation {d.cfg['modulation']}, second attempt centred on "
                      f"{centre_of(results, second)}, expected {want}")
                after = [i for i in entries if i > value]
                cross = d.cfg["modulation"] in (2, 4, 6)
                base = "resolved_freq" if cross else "coarse_freq"
                step = d.cfg["freq_step"]
                want = [d.jobs[after[0] - 1][base],
                        search_centre(d, 2, d.jobs[after[1] - 1]["coarse_freq"], after[1] - 1)]
                seen = [centre_of(results, i) for i in after[:2]]
                check(seen == want and d.jobs[after[0] - 1]["resolved_freq"] !=
                      d.jobs[after[0] - 2]["resolved_freq"] and
                      d.jobs[after[0] - 1]["resolved_freq"] != d.jobs[after[0] - 1]["coarse_freq"],
                      f"{where}: modulation {d.cfg['modulation']}, centres {seen} after the "
                      f"alias, expected the {base} and then position 2")
            if kind == "undo":
                step = value + 4
                later = [i for i in entries if i > step]
                check(results[value][1]["attempts"] == 5 and results[step][1]["attempts"] == 4,
                      f"{where}: attempts {results[value][1]['attempts']} after the loss of lock "
                      f"and {results[step][1]['attempts']} after the step")
                loading = later[1] - 1
                want = [None, search_centre(d, 5, d.jobs[loading]["coarse_freq"], loading)]
                seen = [centre_of(results, i) for i in later[:2]]
                check(seen == want, f"{where}: centres {seen} after the step, expected {want}")
            if kind == "narrow_stay":
                last = value + ref.NARROW_JOBS - 1
                check(all(results[i][0]["state"] == NARROW and results[i][1]["state"] == NARROW and
                          results[i][1]["attempts"] == 0 for i in range(value, last)),
                      f"{where}: failed lock window on a square constellation left NARROW before "
                      f"the fourth")
                out = results[last][1]
                check(results[last][0]["state"] == NARROW and out["state"] == SETTLE and
                      out["attempts"] == 1 and out["events"] == 0 and
                      out["relocks"] == results[last - 1][1]["relocks"] + 1,
                      f"{where}: fourth failed lock window on a square constellation gave {out}")
            if kind in ("narrow_fail", "narrow_kept"):
                out = results[value][1]
                before = results[value - 1][1]
                frozen = EQ_FREEZE if kind == "narrow_kept" else EQ_CMA
                check(results[value][0]["state"] == NARROW and out["state"] == SETTLE and
                      results[value][0]["eq_mode"] == frozen and
                      out["attempts"] == 1 and out["events"] == 0 and
                      out["relocks"] == before["relocks"] + 1 and
                      all(results[i][1]["state"] == NARROW for i in range(value - 3, value)),
                      f"{where}: failed lock window in NARROW gave {out}")
                entry = next(i for i in entries if i > value)
                settle = results[value + 1][0]
                check(settle["state"] == SETTLE and settle["eq_mode"] == EQ_CMA and
                      results[entry][0]["eq_mode"] == EQ_CMA,
                      f"{where}: taps kept after the failure, {settle}")
                want = search_centre(d, 1, d.jobs[entry - 1]["coarse_freq"], entry - 1)
                check(centre_of(results, entry) == want and r3_live(d, entry - 1, entry - 2),
                      f"{where}: centre {centre_of(results, entry)} after the failure, "
                      f"expected {want}")
            if kind in ("beyond", "pinned", "loss"):
                out = results[value][1]
                check(out["state"] == SETTLE and out["attempts"] == 1, f"{where}: {out}")
                entry = next(i for i in entries if i > value)
                want = search_centre(d, int(kind != "beyond"), d.jobs[entry - 1]["coarse_freq"],
                                     entry - 1)
                check(centre_of(results, entry) == want and r3_live(d, entry - 1, entry - 2),
                      f"{where}: centre {centre_of(results, entry)} on a cross constellation, "
                      f"expected {want}")
            if kind == "resolved_step":
                step = value + 4
                later = [i for i in entries if i > step]
                out = results[value][1]
                check(out["attempts"] == 5 and out["state"] == SETTLE and
                      out["events"] == EVENT_MASK["LOSS_OF_LOCK"] and
                      results[step][1]["attempts"] == 5,
                      f"{where}: attempts {out['attempts']} after the loss of lock "
                      f"and {results[step][1]['attempts']} after the step")
                loading = [i - 1 for i in later[:2]]
                want = [d.jobs[loading[0]]["resolved_freq"],
                        search_centre(d, 5, d.jobs[loading[1]]["coarse_freq"], loading[1])]
                seen = [centre_of(results, i) for i in later[:2]]
                check(seen == want and d.jobs[loading[0]]["resolved_freq"] !=
                      d.jobs[loading[0] - 1]["resolved_freq"],
                      f"{where}: centres {seen} after the step, expected {want}")
            if kind in ("track_timeout", "track_false_lock"):
                out = results[value][1]
                event = EVENT_MASK["FALSE_LOCK"] if kind == "track_false_lock" else 0
                check(results[value][0]["state"] == TRACK and out["state"] == SETTLE and
                      out["attempts"] == 1 and out["events"] == event,
                      f"{where}: failure in TRACK before qualification gave {out}")
                later = [i for i in entries if i > value]
                loading = [i - 1 for i in later[:2]]
                want = [d.jobs[loading[0]]["resolved_freq"],
                        search_centre(d, 1, d.jobs[loading[1]]["coarse_freq"], loading[1])]
                seen = [centre_of(results, i) for i in later[:2]]
                check(seen == want and d.jobs[loading[0]]["resolved_freq"] !=
                      d.jobs[loading[0] - 1]["resolved_freq"] and
                      r3_live(d, loading[1], loading[1] - 1),
                      f"{where}: centres {seen}, expected the resolved frequency and R3_FREQ")
            if kind == "r3_undo":
                step = value + 4
                later = [i for i in entries if i > step]
                check(results[value][1]["attempts"] == 1 and results[step][1]["attempts"] == 0,
                      f"{where}: attempts {results[value][1]['attempts']} after the loss of lock "
                      f"and {results[step][1]['attempts']} after the step")
                want = [None, d.jobs[later[1] - 1]["r3_freq"]]
                seen = [centre_of(results, i) for i in later[:2]]
                check(seen == want and r3_live(d, later[1] - 1, later[1] - 2),
                      f"{where}: centres {seen} after the step, expected {want}")
    return drivers, checks


def scenario_events(rng, args):
    drivers = []
    marks = {}

    # The strike comes after the pair named by the track on, so its command is sent at once
    def new(ch, name, cfg=CFG):
        d = Driver(ch, cfg, rng)
        d.push(reinit=1)
        d.to_lock()
        for _ in range(8):
            d.push()
        marks[name] = (d, len(d.jobs))
        drivers.append(d)
        return d

    for ch, (name, fields) in enumerate([
            ("loss_of_lock", dict(mer_loss=1)), ("false_lock", dict(false_lock=1)),
            ("lock_fail", dict(lock_fail=1)),
            ("phase_hit", dict(phase_hit=1)), ("divergence", dict(diverge=1)),
            ("overflow", dict(gap=1)), ("runaway", dict(runaway=1)),
            ("sample_parity", dict(sparity=1)), ("symbol_parity", dict(eq_parity=1)),
            ("cycle_slip", dict(cycle_slip=1)), ("quad_jump", dict(quad_jump=1))]):
        # The CMA attempts after a lost lock miss their windows, which end on the bound on a
        # cross constellation only
        lost = name in ("loss_of_lock", "false_lock", "lock_fail")
        d = new(ch, name, dict(CFG, modulation=2) if lost else CFG)
        d.push(**fields)
        if name in ("loss_of_lock", "false_lock", "lock_fail"):
            # A kept retry, then the restarted first attempt and the second one
            d.until(ACQ, mer_ok=0)
            while d.state == ACQ:
                d.push(mer_ok=0, loop_freq=(d.freq + (len(d.jobs) % 2 * WOBBLE)) & MASK32)
            d.until(ACQ, mer_ok=0)
            while d.model.history["attempts"] < 3:
                d.push(mer_ok=0, loop_freq=(d.freq + (len(d.jobs) % 2 * WOBBLE)) & MASK32)
        if name in ("runaway", "sample_parity", "symbol_parity"):
            for _ in range(8):
                d.push()
            d.push(restart=1, reinit=int(name == "symbol_parity"))
        d.freq = (d.freq + (1 << 26)) & MASK32
        d.coarse = (d.coarse + (1 << 26)) & MASK32
        d.to_lock()
        for _ in range(4):
            d.push()

    # A phase hit whose coarse estimate then lies FREQ_STEP from the kept frequency, and one
    # step further
    for ch, name, apart in ((16, "hit_step", CFG["freq_step"]),
                            (17, "hit_stale", -CFG["freq_step"] - 1)):
        d = new(ch, name)
        d.push(phase_hit=1)
        d.coarse = (d.freq + apart) & MASK32
        d.to_lock()
        d.push()

    d = new(12, "los")
    for _ in range(10):
        d.push(los=1)
    d.to_lock()
    d.push()

    d = Driver(13, CFG, rng)
    d.push(reinit=1)
    d.until(TRACK)
    for _ in range(CFG["dwell"] - 1):
        d.push()
    marks["alias"] = (d, len(d.jobs))
    d.push(alias=1)
    d.to_lock()
    d.push()
    drivers.append(d)

    # The applied frequency beyond the limit in qualified TRACK
    d = new(19, "beyond_lock")
    d.push(beyond=1)
    d.coarse = (d.coarse + (1 << 26)) & MASK32
    d.freq = d.coarse
    d.to_lock()
    d.push()

    # The pinned flag acted on from its PIN_RUN-th job in a row: in qualified TRACK after a run
    # of PIN_RUN - 1 broken by one clear job, and in TRACK before qualification. The timeout
    # leaves room for the run.
    pin_cfg = dict(CFG, timeout=4 * ref.PIN_RUN)
    d = new(18, "pinned_lock")
    for _ in range(ref.PIN_RUN - 1):
        d.push(pinned=1)
    d.push()
    for _ in range(ref.PIN_RUN):
        d.push(pinned=1)
    marks["pinned_lock"] = (d, len(d.jobs) - 1)
    d.to_lock()
    d.push()

    d = Driver(20, pin_cfg, rng)
    d.push(reinit=1)
    d.until(ACQ)
    while d.model.history["attempts"] == 0:
        d.push(pinned=1, mer_ok=0, lock_pass=1)
    marks["pinned_track"] = (d, len(d.jobs) - 1)
    d.to_lock()
    d.push()
    drivers.append(d)

    # At diagonal lock, with DWELL longer than the run, and after 4 x DWELL ACQ jobs
    d = Driver(21, dict(CFG, dwell=ref.PIN_RUN + 88, timeout=0), rng)
    d.push(reinit=1)
    d.until(ACQ)
    while d.model.history["attempts"] == 0:
        d.push(pinned=1)
    marks["pinned_acq"] = (d, len(d.jobs) - 1)
    d.to_lock(limit=4 * d.cfg["dwell"])
    d.push()
    drivers.append(d)

    # Without diagonal lock the flag is not judged in ACQ, and the window of a cross
    # constellation is missed after 4 x DWELL jobs
    d = Driver(23, dict(pin_cfg, modulation=2), rng)
    d.push(reinit=1)
    d.until(ACQ)
    while d.model.history["attempts"] == 0:
        d.push(pinned=1, loop_freq=(d.freq + (len(d.jobs) % 2 * WOBBLE)) & MASK32)
    marks["pinned_missed"] = (d, len(d.jobs) - 1)
    d.to_lock()
    d.push()
    drivers.append(d)

    # Two pinned failures in NARROW in a row take two steps of the search
    d = Driver(24, pin_cfg, rng)
    d.push(reinit=1)
    for attempt in range(2):
        d.until(ACQ)
        while d.model.history["attempts"] == attempt:
            d.push(pinned=1, lock_pass=0)
    marks["pinned_twice"] = (d, len(d.jobs) - 1)
    d.to_lock()
    d.push()
    drivers.append(d)

    # A pull-in that touches the edge and reaches diagonal lock within the flag's hold after
    # the last clamp, with DWELL 100, is no failure
    d = Driver(25, dict(pin_cfg, dwell=100), rng)
    d.push(reinit=1)
    d.until(ACQ)
    for _ in range(200):
        d.push(pinned=1, loop_freq=(d.freq + (len(d.jobs) % 2 * WOBBLE)) & MASK32)
    # LOOP_FREQ then rests on the average, which is steady at once
    while d.state == ACQ:
        d.push(pinned=1, loop_freq=d.model.history["average"])
    pullin = (d, len(d.jobs) - 1)
    for _ in range(40):
        d.push(pinned=1)
    d.to_lock()
    d.push()
    drivers.append(d)

    # Beyond the limit before qualification is left to the alias check
    d = Driver(22, CFG, rng)
    d.push(reinit=1)
    d.until(TRACK)
    beyond_early = (d, len(d.jobs))
    for _ in range(CFG["dwell"]):
        d.push(beyond=1)
    d.push()
    drivers.append(d)

    d = Driver(14, CFG, rng)
    d.push(reinit=1)
    d.until(ACQ)
    d.push(mer_ok=0)
    marks["starvation"] = (d, len(d.jobs))
    d.push(starvation=1)
    d.to_lock()
    d.push()
    drivers.append(d)

    d = new(15, "inject")
    d.push(inject=1)
    for _ in range(16):
        d.push()
    d.push(restart=1, reinit=1)
    d.to_lock()
    d.push()

    # A restart by software reaches this controller as an add of the running channel
    d = new(11, "add")
    d.push(reinit=1)
    d.to_lock()
    d.push()

    def after_lock_acq_entry(results, start):
        for i in range(start + 1, len(results)):
            if results[i][0]["state"] == ACQ and results[i - 1][0]["state"] != ACQ:
                return i
        return None

    def checks(rtl):
        for name, (d, at) in marks.items():
            results = rtl[d.ch]
            control, out = results[at]
            following = results[at + 1][0] if at + 1 < len(results) else None
            where = f"{name} (ch {d.ch} job {at})"
            struck = results[at + 1][1] if name == "inject" else out
            # A missed window raises no event, so nothing is invalidated
            check(not struck["rec_valid"] and struck["invalidate"] != (name == "pinned_missed"),
                  f"{where}: record not invalid, or invalidated without an event")
            entry = after_lock_acq_entry(results, at)
            if name in ("loss_of_lock", "false_lock", "lock_fail"):
                check(out["state"] == SETTLE and out["attempts"] == 1, f"{where}: {out}")
                raised = "FALSE_LOCK" if name == "false_lock" else "LOSS_OF_LOCK"
                check(out["events"] & EVENT_MASK[raised], f"{where}: {raised} not raised")

                # The taps kept from the lock get 4 x DWELL ACQ jobs, then CMA restarts the attempt.
                # On 32-QAM the first offset is R3_FREQ.
                want = d.jobs[entry - 1]["r3_freq"]
                check(results[entry][0]["centre"] == want,
                      f"{where}: attempt 1 not at its frequency step")
                length = 0
                while results[entry + length][0]["state"] == ACQ:
                    length += 1
                retry = results[entry + length - 1][1]
                check(length == 4 * CFG["dwell"] and retry["state"] == SETTLE and
                      retry["attempts"] == 1 and retry["events"] == 0,
                      f"{where}: kept ACQ lasted {length} jobs and ended with {retry}")
                entry = after_lock_acq_entry(results, entry + length)
                check(results[entry][0]["centre_load"] == 0 and
                      results[entry][0]["eq_mode"] == EQ_CMA,
                      f"{where}: restarted attempt 1 moved the window or kept the taps")
                # Both CMA attempts miss diagonal lock and end after 4 x DWELL ACQ jobs, before
                # their timeouts of 24 and 48 jobs. The second follows the first at once, and
                # LOOP_FREQ of the job that ends the first centres it.
                window = 4 * CFG["dwell"]
                for attempt in (1, 2):
                    start = entry + (attempt - 1) * window
                    end = start + window - 1
                    check(all(results[i][0]["state"] == ACQ for i in range(start, end + 2)) and
                          results[end][1]["attempts"] == attempt + 1 and
                          all(results[i][1]["attempts"] == attempt for i in range(start, end)),
                          f"{where}: attempt {attempt} from job {start} did not end on job {end}"
                          f" with {results[end][1]}")
                loading = d.jobs[entry + window - 1]
                want = loading["loop_freq"]
                check(want != (d.jobs[entry - 1]["coarse_freq"] - CFG["freq_step"]) & MASK32 and
                      want != loading["r3_freq"] and
                      results[entry + window][0]["centre_load"] and
                      results[entry + window][0]["centre"] == want,
                      f"{where}: attempt 2 not at its frequency step")
            if name in ("hit_step", "hit_stale"):
                check(out["state"] == SETTLE and out["attempts"] == 0, f"{where}: {out}")
                stale = name == "hit_stale"
                check(results[entry][0]["centre_load"] == stale and
                      results[entry][0]["centre"] == (d.jobs[entry - 1]["coarse_freq"] if stale
                                                      else 0),
                      f"{where}: centre load {results[entry][0]['centre_load']} at "
                      f"{results[entry][0]['centre']:#x}")
            if name in ("phase_hit", "divergence", "overflow"):
                check(out["state"] == SETTLE and out["attempts"] == 0, f"{where}: {out}")
                check(results[entry][0]["centre_load"] == 0, f"{where}: frequency not kept")
            if name == "overflow":
                lock = next(i for i in range(at, len(results))
                            if results[i][1]["events"] & EVENT_MASK["LOCK"])
                check(all(results[i][1]["gap"] for i in range(at, lock)) and
                      not results[lock][1]["gap"], f"{where}: GAP not held until lock")
            if name in ("runaway", "sample_parity"):
                check(out["state"] == RESTART and out["restart_valid"] and
                      not out["restart_full"] and
                      out["restart_count"] == (d.jobs[at]["icount"] + 16) & 0xFF,
                      f"{where}: {out}")
                check(results[at + 9][1]["state"] == SETTLE and
                      results[at + 8][1]["state"] == RESTART, f"{where}: restart landing")
                check(results[entry][0]["centre_load"] == 0, f"{where}: frequency not kept")
            if name in ("symbol_parity", "inject"):
                hit = at + 1 if name == "inject" else at
                hit_out = results[hit][1]
                check(hit_out["state"] == RESTART and
                      hit_out["events"] & EVENT_MASK["SYMBOL_PARITY"], f"{where}: {hit_out}")
                # A bad history word holds its full restart until the pair it reads as named
                sent = hit + 8 if name == "inject" else hit
                check(commands_of(results[hit:sent + 1]) == [sent - hit] and
                      results[sent][1]["restart_full"], f"{where}: full restart not sent on "
                      f"job {sent}")
                if name == "inject":
                    check(out["inject_done"] == 1, f"{where}: injection not taken")
                    check(results[hit][0]["state"] == INIT, f"{where}: bad control word used")
            if name in ("cycle_slip", "quad_jump"):
                check(out["state"] == TRACK and results[at + 1][1]["rec_valid"],
                      f"{where}: slip changed the state")
            if name == "los":
                check(out["state"] == HOLD and out["events"] & EVENT_MASK["LOS"], f"{where}")
                check(following["state"] == HOLD and following["eq_mode"] == EQ_FREEZE and
                      following["freeze"], f"{where}: loops not frozen")
                check(results[at + 10][1]["state"] == SETTLE, f"{where}: no SETTLE after LOS")
                check(results[entry][0]["centre_load"] == 0, f"{where}: frequency not kept")
                check(all(results[i][1]["gap"] for i in range(at, entry)), f"{where}: GAP")
            if name == "alias":
                check(out["events"] & EVENT_MASK["ALIAS"] and out["state"] == SETTLE,
                      f"{where}: {out}")
                check(results[entry][0]["centre_load"] and
                      results[entry][0]["centre"] == d.jobs[entry - 1]["coarse_freq"],
                      f"{where}: not back at the coarse estimate")
            if name == "add":
                check(out["state"] == SETTLE and out["events"] == 0 and out["attempts"] == 0 and
                      not out["restart_valid"] and not out["track_cmd"], f"{where}: {out}")
                check(following["state"] == SETTLE and following["eq_mode"] == EQ_CMA,
                      f"{where}: equalizer kept through the add")
            if name == "starvation":
                check(out["state"] == SETTLE and out["attempts"] == 1 and
                      following["tau_default"] == 1, f"{where}: {out} {following}")
            if name in ("pinned_lock", "pinned_track", "pinned_twice"):
                run = 0
                while at - run >= 0 and d.jobs[at - run]["pinned"]:
                    run += 1
                check(run == ref.PIN_RUN and all(results[i][1]["events"] == 0
                                                 for i in range(at - run + 1, at)),
                      f"{where}: acted on after {run} pinned jobs in a row")
            if name == "pinned_lock":
                broken = at - ref.PIN_RUN
                check(not d.jobs[broken]["pinned"] and
                      all(results[i][1]["rec_valid"] for i in range(broken - 200, at)),
                      f"{where}: records not valid through the shorter runs")
            if name == "pinned_track":
                check(control["state"] == TRACK and not control["qualified"],
                      f"{where}: acted on in {ref.STATE_NAMES[control['state']]}")
            if name in ("pinned_lock", "beyond_lock", "pinned_track", "pinned_acq",
                        "pinned_missed"):
                alias = 0 if name == "pinned_missed" else EVENT_MASK["ALIAS"]
                # A window missed in ACQ goes straight to the next one, the others through SETTLE
                direct = name in ("pinned_acq", "pinned_missed")
                check(out["events"] == alias and out["state"] == (ACQ if direct else SETTLE) and
                      out["attempts"] == 1, f"{where}: {out}")
                # A pinned window moves to the first search offset, a lock beyond the limit
                # goes back to the coarse estimate
                offset = 0 if name == "beyond_lock" else CFG["freq_step"]
                if direct:
                    entry = at + 1
                if not check(entry is not None, f"{where}: no ACQ entry after the failure"):
                    continue
                settled = max(i for i in range(entry) if results[i][0]["state"] == SETTLE)
                expected = (d.jobs[settled]["coarse_freq"] + offset) & MASK32
                if name == "pinned_missed":
                    # On 32-QAM the first offset is R3_FREQ of the loading job
                    expected = d.jobs[entry - 1]["r3_freq"]
                check(results[entry][0]["state"] == ACQ and results[entry][0]["centre_load"] and
                      results[entry][0]["centre"] == expected,
                      f"{where}: centre {results[entry][0]['centre']:#x} after the failure, "
                      f"{offset} from the coarse estimate expected")
            if name == "pinned_twice":
                first = after_lock_acq_entry(results, after_lock_acq_entry(results, 0))
                if not check(first is not None and entry is not None,
                             f"{where}: fewer than three ACQ entries"):
                    continue
                centres = [results[i][0]["centre"] for i in (first, entry)]
                want = [(d.jobs[i - 1]["coarse_freq"] + sign * CFG["freq_step"]) & MASK32
                        for i, sign in ((first, 1), (entry, -1))]
                failed = max(i for i in range(first) if results[i][0]["state"] in (ACQ, NARROW))
                check(results[failed][1]["events"] == EVENT_MASK["ALIAS"] and
                      results[failed][1]["attempts"] == 1, f"{where}: first pinned failure "
                      f"{results[failed][1]}")
                check(out["events"] == EVENT_MASK["ALIAS"] and out["attempts"] == 2,
                      f"{where}: second pinned failure {out}")
                check(results[first][0]["centre_load"] and results[entry][0]["centre_load"] and
                      centres == want and centres[0] != centres[1],
                      f"{where}: centres {[hex(c) for c in centres]} after two pinned failures, "
                      f"expected {[hex(c) for c in want]}")
            if name in ("pinned_acq", "pinned_missed"):
                first = next(i for i in range(at, 0, -1) if results[i - 1][0]["state"] != ACQ)
                want = d.cfg["dwell"] if name == "pinned_acq" else 4 * d.cfg["dwell"]
                check(at - first + 1 == want and
                      all(results[i][1]["events"] == 0 for i in range(first, at)),
                      f"{where}: acted on before diagonal lock ({at - first + 1} ACQ jobs)")
        d, at = pullin
        results = rtl[d.ch]
        where = f"pull-in at the edge (ch {d.ch} job {at})"
        check(results[at][0]["state"] == ACQ and results[at][1]["state"] == NARROW and
              d.jobs[at]["pinned"] and results[at][1]["events"] == 0,
              f"{where}: diagonal lock with the pinned flag set not taken: {results[at][1]}")
        lock = next((i for i in range(at, len(results))
                     if results[i][1]["events"] & EVENT_MASK["LOCK"]), None)
        check(lock is not None and results[lock][1]["attempts"] == 0 and
              not any(out["events"] & EVENT_MASK["ALIAS"] for _, out in results),
              f"{where}: lock not qualified in the first attempt")

        d, at = beyond_early
        results = rtl[d.ch]
        lock = at + CFG["dwell"] - 1
        check(all(results[i][1]["events"] == 0 for i in range(at, lock)) and
              results[lock][1]["events"] == EVENT_MASK["LOCK"] and results[lock + 1][1]["rec_valid"],
              f"beyond before qualification (ch {d.ch}): lock not qualified on job {lock}")
    return drivers, checks


def scenario_level_step(rng, args):
    """Level steps in each state, merged with a loss of lock or not, and the equalizer kept."""
    drivers = []
    marks = {}
    # The missed window of the kept attempt and of the one after it comes after the merge window
    long_cfg = dict(CFG, timeout=400, dwell=10)

    def wobble(d):
        return (d.freq + (len(d.jobs) % 2 * WOBBLE)) & MASK32

    def locked(ch, cfg=CFG):
        d = Driver(ch, cfg, rng)
        d.push(reinit=1)
        d.to_lock()
        for _ in range(8):
            d.push()
        drivers.append(d)
        return d

    # In TRACK, and on the same job as a loss of lock
    for ch, name, fields in ((0, "track", {}), (1, "with_loss", dict(mer_loss=1))):
        d = locked(ch)
        marks[name] = (d, len(d.jobs))
        d.push(step=1, **fields)
        d.to_lock()
        d.push()

    # In SETTLE after a phase hit
    d = locked(2)
    d.push(phase_hit=1)
    d.push()
    marks["settle"] = (d, len(d.jobs))
    d.push(step=1)
    d.to_lock()
    d.push()

    # In ACQ of a second attempt, and in NARROW. A DWELL of 10 keeps the missed window (40 ACQ
    # jobs) beyond the timeouts of 12 and 24 jobs.
    d = Driver(3, dict(CFG, dwell=10), rng)
    drivers.append(d)
    d.push(reinit=1)
    d.until(ACQ)
    while d.model.history["attempts"] == 0:
        d.push(mer_ok=0, lock_pass=0, loop_freq=wobble(d))
    d.until(ACQ, lock_pass=0)
    for _ in range(5):
        d.push(mer_ok=0, lock_pass=0, loop_freq=wobble(d))
    marks["acq"] = (d, len(d.jobs))
    d.push(step=1)
    while d.model.history["attempts"] == 1:
        d.push(mer_ok=0, lock_pass=0, loop_freq=wobble(d))
    d.to_lock()
    d.push()

    d = Driver(4, CFG, rng)
    drivers.append(d)
    d.push(reinit=1)
    d.until(NARROW, lock_pass=0)
    d.push()
    marks["narrow"] = (d, len(d.jobs))
    d.push(step=1)
    d.to_lock()
    d.push()

    # After a loss of lock, within the merge window and just past it
    for ch, gap in ((5, 10), (6, 64), (7, 65)):
        d = locked(ch, long_cfg)
        marks[f"loss_{gap}"] = (d, len(d.jobs))
        d.push(mer_loss=1)
        for _ in range(gap - 1):
            d.push(mer_ok=0, lock_pass=0, loop_freq=wobble(d))
        d.push(step=1)
        d.to_lock()
        d.push()

    # Divergence resets the equalizer, a phase hit keeps it, a full restart resets it
    d = locked(8)
    marks["diverge"] = (d, len(d.jobs))
    d.push(diverge=1)
    d.to_lock()
    d.push()
    marks["hit_kept"] = (d, len(d.jobs))
    d.push(phase_hit=1)
    d.to_lock()
    d.push()
    marks["parity"] = (d, len(d.jobs))
    d.push(eq_parity=1)
    for _ in range(8):
        d.push()
    d.push(restart=1, reinit=1)
    d.to_lock()
    d.push()

    # A kept attempt that times out, after which the next attempt runs CMA
    d = locked(9)
    d.push(phase_hit=1)
    d.until(ACQ, lock_pass=0)
    marks["kept_failed"] = (d, len(d.jobs))
    while d.model.history["attempts"] == 0:
        d.push(mer_ok=0, lock_pass=0, loop_freq=wobble(d))
    d.to_lock()
    d.push()

    # A kept attempt that misses diagonal lock within 4 x DWELL ACQ jobs, with the timeout far off
    d = locked(10, dict(CFG, timeout=400))
    d.push(phase_hit=1)
    d.until(ACQ, lock_pass=0)
    marks["kept_retry"] = (d, len(d.jobs))
    while d.model.history["state"] == ACQ:
        d.push(mer_ok=0, lock_pass=0, loop_freq=wobble(d))
    d.to_lock()
    d.push()

    def entry_after(results, start):
        for i in range(start + 1, len(results)):
            if results[i][0]["state"] == ACQ and results[i - 1][0]["state"] != ACQ:
                return i
        return None

    def acq_length(results, entry):
        length = 0
        while entry + length < len(results) and results[entry + length][0]["state"] == ACQ:
            length += 1
        return length

    def modes(results, start, stop):
        return {results[i][0]["eq_mode"] for i in range(start, stop)
                if results[i][0]["state"] in (SETTLE, ACQ, NARROW)}

    def checks(rtl):
        for name, (d, at) in marks.items():
            results = rtl[d.ch]
            before = results[at - 1][1]
            control, out = results[at]
            where = f"{name} (ch {d.ch} job {at})"
            lock = next((i for i in range(at + 1, len(results))
                         if results[i][1]["events"] & EVENT_MASK["LOCK"]), len(results))
            entry = entry_after(results, at)
            if name in ("track", "with_loss", "settle", "acq", "narrow"):
                check(out["events"] & EVENT_MASK["LEVEL_STEP"] and out["invalidate"] and
                      not out["rec_valid"], f"{where}: step not raised: {out}")
                check(out["state"] == SETTLE and out["attempts"] == before["attempts"],
                      f"{where}: not a restart of the attempt: {before} -> {out}")
                counted = control["state"] in (ACQ, NARROW, TRACK)
                check(out["relocks"] == before["relocks"] + counted,
                      f"{where}: relocks {before['relocks']} -> {out['relocks']}")
                settle = next(i for i in range(at + 1, len(results))
                              if results[i][0]["state"] != SETTLE) - at - 1
                check(settle == CFG["settle"], f"{where}: SETTLE of {settle} jobs after the step")
                if name != "settle":
                    check(results[entry][0]["centre_load"] == 0, f"{where}: window moved")
                check(modes(results, at + 1, lock) == {EQ_FREEZE if name in
                      ("track", "with_loss", "settle") else EQ_CMA},
                      f"{where}: equalizer modes {modes(results, at + 1, lock)}")
            if name == "with_loss":
                check(out["events"] & EVENT_MASK["LOSS_OF_LOCK"], f"{where}: loss not raised")
            if name == "acq":
                limit = CFG["timeout"] << 1
                check(acq_length(results, entry) == limit,
                      f"{where}: restarted attempt lasted {acq_length(results, entry)} jobs, "
                      f"its timeout is {limit}")
                failed = entry + limit
                check(results[failed][1]["attempts"] == 2, f"{where}: second failure not "
                      f"counted as one: {results[failed][1]}")
            if name.startswith("loss_"):
                gap = int(name[5:])
                lost = results[at][1]
                step_out = results[at + gap][1]
                check(lost["attempts"] == 1 and lost["state"] == SETTLE, f"{where}: {lost}")
                check(step_out["events"] & EVENT_MASK["LEVEL_STEP"], f"{where}: no step")
                merged = gap <= 64
                check(step_out["attempts"] == (0 if merged else 1),
                      f"{where}: attempts {step_out['attempts']} after the step")
                # The kept attempt after the loss may restart with CMA before the step
                prior = results[at + gap - 1][1]
                check(step_out["relocks"] == prior["relocks"] + (not merged),
                      f"{where}: relocks {prior['relocks']} -> {step_out['relocks']}")
                entry = entry_after(results, at + gap)
                check(results[entry][0]["centre_load"] == 0, f"{where}: frequency not kept")
                length = acq_length(results, entry)
                check(length > 0, f"{where}: no ACQ after the step")
            if name == "diverge":
                check(modes(results, at + 1, lock) == {EQ_CMA},
                      f"{where}: equalizer modes {modes(results, at + 1, lock)}")
            if name == "hit_kept":
                check(modes(results, at + 1, lock) == {EQ_FREEZE},
                      f"{where}: equalizer modes {modes(results, at + 1, lock)}")
                check(results[lock][0]["eq_mode"] == EQ_DD, f"{where}: no DD at lock")
            if name == "kept_retry":
                retry = next(i for i in range(at, len(results)) if results[i][1]["state"] == SETTLE)
                check(retry - at == 4 * CFG["dwell"] - 1,
                      f"{where}: kept attempt left ACQ after {retry - at + 1} jobs")
                check(results[retry][1]["attempts"] == 0 and results[retry][1]["events"] == 0,
                      f"{where}: kept attempt counted as failed or flagged on job {retry}")
                check(modes(results, at, retry + 1) == {EQ_FREEZE} and
                      modes(results, retry + 1, lock) == {EQ_CMA},
                      f"{where}: equalizer modes {modes(results, at, retry + 1)} up to the "
                      f"retry on job {retry}, {modes(results, retry + 1, lock)} after it")
            if name == "kept_failed":
                failed = next(i for i in range(at, len(results)) if results[i][1]["attempts"])
                check(modes(results, at, failed + 1) == {EQ_FREEZE} and
                      modes(results, failed + 1, lock) == {EQ_CMA},
                      f"{where}: equalizer modes {modes(results, at, failed + 1)} before the "
                      f"failure on job {failed}, {modes(results, failed + 1, lock)} after it")
            if name == "parity":
                check(modes(results, at + 1, lock) == {EQ_CMA},
                      f"{where}: equalizer modes {modes(results, at + 1, lock)}")
    return drivers, checks


def commands_of(results):
    return [i for i, (_, out) in enumerate(results) if out["restart_valid"]]


def scenario_parity(rng, args):
    marks = {}
    drivers = []

    def tracking(ch):
        d = Driver(ch, CFG, rng)
        d.push(reinit=1)
        d.to_lock()
        d.push(phase_hit=1)
        d.to_lock()
        for _ in range(8):
            d.push()
        drivers.append(d)
        return d

    # Both words bad in TRACK, then a bad word beside other units' parity errors
    # The full restart of a bad history word is held for 8 jobs and lands 8 jobs later
    d = tracking(1)
    d.push(inject=1)
    marks["history"] = (d, len(d.jobs))
    for _ in range(16):
        d.push()
    d.push(reinit=1, restart=1)
    d.to_lock()
    d.push()

    d = tracking(2)
    marks["other_unit"] = (d, len(d.jobs))
    d.push(car_parity=1)
    for _ in range(8):
        d.push()
    d.push(reinit=1, restart=1)
    d.to_lock()
    d.push()

    # Bad words while a sample-side and a full restart wait. The restart sent first lands as
    # a full one, since the symbol scheduler arms on the parity event, and the held full
    # restart is dropped.
    d = tracking(3)
    d.push(runaway=1)
    d.push()
    d.push(inject=1)
    marks["in_sample_restart"] = (d, len(d.jobs))
    for _ in range(4):
        d.push()
    d.push(reinit=1, restart=1)
    d.to_lock()
    d.push()

    d = tracking(4)
    d.push(eq_parity=1)
    d.push()
    d.push(inject=1)
    marks["in_full_restart"] = (d, len(d.jobs))
    for _ in range(4):
        d.push()
    d.push(reinit=1, restart=1)
    d.to_lock()
    d.push()

    d = tracking(5)
    d.push(eq_parity=1)
    d.push()
    marks["other_in_full_restart"] = (d, len(d.jobs))
    d.push(mon_parity=1)
    for _ in range(7):
        d.push()
    d.push(reinit=1, restart=1)
    d.to_lock()
    d.push()

    def checks(rtl):
        for name, (d, at) in marks.items():
            results = rtl[d.ch]
            control, out = results[at]
            before = results[at - 1][1]
            where = f"{name} (ch {d.ch} job {at})"
            check(before["relocks"] >= 1, f"{where}: counters not set up")
            if name == "other_in_full_restart":
                check(out["events"] & EVENT_MASK["SYMBOL_PARITY"] and not out["restart_valid"] and
                      out["state"] == RESTART and out["relocks"] == before["relocks"],
                      f"{where}: a full RESTART was disturbed: {out}")
                continue
            check(out["events"] & EVENT_MASK["SYMBOL_PARITY"] and out["invalidate"] and
                  not out["rec_valid"], f"{where}: parity not raised: {out}")
            check(out["state"] == RESTART, f"{where}: not in RESTART: {out}")
            # Only a good history word sends at once. A bad one holds the full restart for 8
            # jobs, and the one that lands first makes it unnecessary.
            sent = {"other_unit": at, "history": at + 8}.get(name)
            window = commands_of(results[at:at + 17])
            check(window == ([] if sent is None else [sent - at]),
                  f"{where}: commands at {window} jobs after the error")
            if sent is not None:
                check(results[sent][1]["restart_full"] and
                      results[sent][1]["restart_count"] == (d.jobs[sent]["icount"] + 16) & 0xFF,
                      f"{where}: no full restart command: {results[sent][1]}")
            if name == "other_unit":
                check(out["relocks"] == before["relocks"], f"{where}: counters not kept")
            else:
                check(control["state"] == INIT and control["centre_load"] == 0,
                      f"{where}: control word not replaced: {control}")
                check(out["relocks"] == 0 and out["restarts"] == 0 and out["attempts"] == 0,
                      f"{where}: counters not cleared: {out}")
            # The flagged pair carries reinit, so the landing job itself runs as INIT
            landing = next((i for i in range(at + 1, len(results)) if d.jobs[i]["restart"]), None)
            check(landing is not None and results[landing - 1][1]["state"] == RESTART and
                  results[landing][0]["state"] == INIT and results[landing][1]["state"] == SETTLE,
                  f"{where}: no landing through INIT")
            entry = next((i for i in range(at + 1, len(results))
                          if results[i][0]["state"] == ACQ), None)
            check(entry is not None and results[entry][0]["centre_load"] and
                  results[entry][0]["centre"] == d.jobs[entry - 1]["coarse_freq"],
                  f"{where}: acquisition not restarted at offset 0")
    return drivers, checks


def scenario_restart_timeout(rng, args):
    drivers = []
    marks = {}
    for ch, name, fields in ((6, "sample", dict(runaway=1)), (7, "full", dict(eq_parity=1))):
        d = Driver(ch, CFG, rng)
        d.push(reinit=1)
        d.to_lock()
        for _ in range(8):
            d.push()
        marks[name] = (d, len(d.jobs))
        d.push(**fields)
        for _ in range(2 * RESTART_TIMEOUT + 20):
            d.push()
        d.push(restart=1, reinit=int(name == "full"))
        d.to_lock()
        d.push()
        drivers.append(d)

    def checks(rtl):
        for name, (d, at) in marks.items():
            results = rtl[d.ch]
            commands = [i for i in commands_of(results) if i >= at]
            where = f"{name} restart (ch {d.ch})"
            check(commands == [at, at + RESTART_TIMEOUT, at + 2 * RESTART_TIMEOUT],
                  f"{where}: commands at {[i - at for i in commands]} jobs after the first")
            for i in commands:
                out = results[i][1]
                check(out["restart_full"] == (name == "full") and
                      out["restart_count"] == (d.jobs[i]["icount"] + 16) & 0xFF and
                      out["state"] == RESTART and not out["invalidate"] or i == at,
                      f"{where}: command at job {i}: {out}")
            last = at + 2 * RESTART_TIMEOUT + 21
            check(all(results[i][1]["state"] == RESTART for i in range(at, last)),
                  f"{where}: left RESTART without a landing")
            # A full landing carries reinit and runs as INIT, a sample-side one as RESTART
            want = INIT if name == "full" else RESTART
            check(results[last][0]["state"] == want and results[last][1]["state"] == SETTLE,
                  f"{where}: late landing ran as {ref.STATE_NAMES[results[last][0]['state']]} "
                  f"and went to {ref.STATE_NAMES[results[last][1]['state']]}")
    return drivers, checks


def track_stints(results):
    """Equalizer modes of each run of TRACK jobs, with the job that starts it."""
    stints = []
    for index, (control, _) in enumerate(results):
        if control["state"] != TRACK:
            continue
        if index == 0 or results[index - 1][0]["state"] != TRACK:
            stints.append((index, []))
        stints[-1][1].append(control["eq_mode"])
    return stints


def check_modes(ch, start, modes, plan):
    """A TRACK run's equalizer modes against a plan of (mode, jobs), None for the rest."""
    want = []
    for mode, length in plan:
        want += [mode] * (length if length is not None else len(modes) - len(want))
    check(modes == want[:len(modes)] and len(want) == len(modes),
          f"ch {ch} TRACK from job {start}: modes "
          f"{[(m, sum(1 for _ in g)) for m, g in groupby(modes)]}")


def scenario_eq_phase(rng, args):
    """Gated, full DD and fine phases in units of 16 TRACK jobs, set by EQ_PHASE.

    Lock from CMA taps waits for the last phase, so the attempt timer is off here.
    """
    drivers, plans, locks = [], {}, {}
    quiet = dict(CFG, timeout=0)

    # Fresh lock, kept re-acquisition after a phase hit, and a reset after divergence
    d = Driver(5, dict(quiet, eq_gated=2, eq_dwell=3), rng)
    d.push(reinit=1)
    d.to_lock()
    for _ in range(100):
        d.push()
    d.push(phase_hit=1)
    d.to_lock()
    for _ in range(70):
        d.push()
    d.push(diverge=1)
    d.to_lock()
    for _ in range(40):
        d.push()
    drivers.append(d)
    plans[d.ch] = [[(EQ_GATED, 32), (EQ_DD, 48), (EQ_FINE, None)],
                   [(EQ_DD, 48), (EQ_FINE, None)],
                   [(EQ_GATED, 32), (EQ_DD, 48), (EQ_FINE, None)]]
    locks[d.ch] = [80, 2, 80]

    # Gated phase skipped, fine phase after 16 jobs
    d = Driver(9, dict(quiet, eq_gated=PHASE_OFF, eq_dwell=1), rng)
    d.push(reinit=1)
    d.to_lock()
    for _ in range(30):
        d.push()
    drivers.append(d)
    plans[d.ch] = [[(EQ_DD, 16), (EQ_FINE, None)]]
    locks[d.ch] = [16]

    # No fine phase
    d = Driver(21, dict(quiet, eq_gated=1, eq_dwell=PHASE_OFF), rng)
    d.push(reinit=1)
    d.to_lock()
    for _ in range(90):
        d.push()
    drivers.append(d)
    plans[d.ch] = [[(EQ_GATED, 16), (EQ_DD, None)]]
    locks[d.ch] = [16]

    # A gated phase past its length, ended by DWELL jobs at MER_LOCK and by its limit of 8 x 16
    # jobs. MER_LOSS on every job of the first 40 ends neither the phase nor the attempt.
    d = Driver(10, dict(quiet, modulation=7, eq_gated=1, eq_dwell=1), rng)
    d.push(reinit=1)
    d.until(TRACK)
    for _ in range(40):
        d.push(mer_ok=0, mer_loss=1)
    d.to_lock()
    for _ in range(10):
        d.push()
    drivers.append(d)
    plans[d.ch] = [[(EQ_GATED, 43), (EQ_DD, 16), (EQ_FINE, None)]]
    locks[d.ch] = [59]
    d = Driver(11, dict(quiet, modulation=7, eq_gated=1, eq_dwell=1), rng)
    d.push(reinit=1)
    d.until(TRACK)
    for _ in range(170):
        d.push(mer_ok=0)
    drivers.append(d)
    plans[d.ch] = [[(EQ_GATED, 128), (EQ_DD, 16), (EQ_FINE, None)]]
    locks[d.ch] = [None]

    # The limit compares the phase count before its increment, so GATED 512 still ends on it
    # after 65,536 jobs, while GATED 513 (65,664) leaves the end to the MER alone
    for ch, gated, jobs, plan in ((12, 512, 65536 + 16 + 10, [(EQ_GATED, 65536), (EQ_DD, 16),
                                                               (EQ_FINE, None)]),
                                  (13, 513, 65664 + 20, [(EQ_GATED, None)])):
        d = Driver(ch, dict(quiet, modulation=7, eq_gated=gated, eq_dwell=1), rng)
        d.push(reinit=1)
        d.until(TRACK)
        for _ in range(jobs):
            d.push(mer_ok=0)
        drivers.append(d)
        plans[d.ch] = [plan]
        locks[d.ch] = [None]

    # DWELL shortened below the count already reached, which moves on at the next job
    d = Driver(26, dict(quiet, eq_gated=1, eq_dwell=4), rng)
    d.push(reinit=1)
    d.until(TRACK)
    d.push()
    while len(track_stints([(c, o) for c, o in d.expected])[-1][1]) < 16 + 20:
        d.push()
    d.cfg["eq_dwell"] = 1
    for _ in range(10):
        d.push()
    drivers.append(d)
    plans[d.ch] = [[(EQ_GATED, 16), (EQ_DD, 21), (EQ_FINE, None)]]
    locks[d.ch] = [37]

    # The modulation's defaults, 2,000 and 6,000 symbols on 1024-QAM and off below
    d = Driver(30, dict(quiet, modulation=7), rng)
    d.push(reinit=1)
    d.to_lock(limit=2000 + 6000 + 400)
    for _ in range(20):
        d.push()
    drivers.append(d)
    plans[d.ch] = [[(EQ_GATED, 2000), (EQ_DD, 6000), (EQ_FINE, None)]]
    locks[d.ch] = [8000]
    # 512-QAM starts with its hand-over, the equalizer as in NARROW
    d = Driver(31, dict(quiet, modulation=6), rng)
    d.push(reinit=1)
    d.to_lock()
    for _ in range(60):
        d.push()
    drivers.append(d)
    plans[d.ch] = [[(EQ_CMA, ref.HANDOVER_JOBS), (EQ_DD, None)]]
    locks[d.ch] = [ref.HANDOVER_JOBS + 2]

    # A failure in TRACK before qualification after a gated start keeps the carrier. On 1024-QAM
    # with a gated phase of 16 jobs the first attempt times out in NARROW (+df), the second loses
    # lock on a failed lock window in the gated phase, after a job with MER_LOSS that it rides
    # out, and the third times out in full DD after the gated phase's limit of 128 jobs, both
    # held with the coarse estimate stale. The fourth moves on to -df from the place kept, and
    # the fifth escalates. The full restart starts the search again at offset 0.
    holds, held_runs = [], {}
    step = CFG["freq_step"]
    d = Driver(0, dict(CFG, modulation=7, eq_gated=1, eq_dwell=PHASE_OFF, timeout=40,
                       max_doublings=2, max_failures=5), rng)
    d.push(reinit=1)
    d.until(NARROW, lock_pass=0, mer_ok=0)
    while d.model.history["attempts"] == 0:
        d.push(mer_ok=0, lock_pass=0)
    d.coarse = (d.freq + 5 * step) & MASK32
    marks = []
    d.until(TRACK, mer_ok=0)
    for _ in range(3):
        d.push(mer_ok=0)
    d.push(mer_ok=0, mer_loss=1)
    marks.append(len(d.jobs))
    d.push(mer_ok=0, lock_fail=1)
    d.until(TRACK, mer_ok=0)
    while d.model.history["attempts"] == 2:
        d.push(mer_ok=0)
    marks.append(len(d.jobs) - 1)
    for attempts in (3, 4):
        d.until(NARROW, lock_pass=0, mer_ok=0)
        while d.model.history["attempts"] == attempts and d.state != RESTART:
            d.push(mer_ok=0, lock_pass=0)
        marks.append(len(d.jobs) - 1)
    for _ in range(4):
        d.push(mer_ok=0)
    d.push(reinit=1, restart=1, mer_ok=0)
    d.until(ACQ, mer_ok=0)
    d.push(mer_ok=0)
    holds.append(d)
    held_runs[d.ch] = ("held", d, marks)

    # The same loss of lock moves the search on 256-QAM, on 1024-QAM with the gated phase off,
    # and on 1024-QAM in a kept attempt after a phase hit, whose TRACK starts in full DD
    for ch, modulation, gated, kept in ((1, 5, 0, False), (2, 7, PHASE_OFF, False),
                                        (3, 7, 1, True)):
        d = Driver(ch, dict(CFG, modulation=modulation, eq_gated=gated, eq_dwell=PHASE_OFF,
                            timeout=400, max_failures=0), rng)
        d.push(reinit=1)
        if kept:
            d.to_lock(limit=16 + 400)
            d.push()
            d.push(phase_hit=1)
        d.until(TRACK, mer_ok=0)
        d.push(mer_ok=0)
        lost = len(d.jobs)
        d.push(mer_ok=0, mer_loss=1)
        d.until(ACQ, mer_ok=0)
        d.push(mer_ok=0)
        holds.append(d)
        held_runs[d.ch] = ("moved", d, lost)

    # The LOCK job of each TRACK run, counted from its first TRACK job, on the reference
    for d in drivers:
        found = []
        for start, modes in track_stints(d.expected):
            run = d.expected[start:start + len(modes)]
            found.append(next((n for n, (_, out) in enumerate(run)
                               if out["events"] & EVENT_MASK["LOCK"]), None))
        check(found == locks[d.ch], f"ch {d.ch}: LOCK on TRACK jobs {found}, expected {locks[d.ch]}")

    def checks(rtl):
        for d in drivers:
            stints = track_stints(rtl[d.ch])
            check(len(stints) == len(plans[d.ch]), f"ch {d.ch}: {len(stints)} TRACK runs")
            for (start, modes), plan in zip(stints, plans[d.ch]):
                check_modes(d.ch, start, modes, plan)

        for ch, (kind, d, value) in held_runs.items():
            results = rtl[ch]
            entries = acq_entries(results)
            where = f"{kind} (ch {ch})"
            step = d.cfg["freq_step"]

            def centre(entry):
                return results[entry][0]["centre"] if results[entry][0]["centre_load"] else None

            def stale(entry):
                job = d.jobs[entry - 1]
                return abs(ref.signed32(job["coarse_freq"] - job["loop_freq"])) > step

            if kind == "held":
                gated_loss, track_timeout, narrow, escalation = value
                after = [next(i for i in entries if i > mark) for mark in value[:3]]
                fails = [results[mark] for mark in (gated_loss, track_timeout)]
                check([control["eq_mode"] for control, _ in fails] == [EQ_GATED, EQ_DD] and
                      [out["state"] for _, out in fails] == [SETTLE, SETTLE] and
                      [out["attempts"] for _, out in fails] == [2, 3] and
                      [out["events"] for _, out in fails] == [EVENT_MASK["LOSS_OF_LOCK"], 0] and
                      not any(control["qualified"] for control, _ in fails),
                      f"{where}: failures in TRACK gave {[out for _, out in fails]}")
                ridden_control, ridden = results[gated_loss - 1]
                check(ridden_control["eq_mode"] == EQ_GATED and ridden["state"] == TRACK and
                      ridden["events"] == 0 and ridden["attempts"] == 1,
                      f"{where}: MER_LOSS in the gated phase gave {ridden}")
                timed_out = next(modes for start, modes in track_stints(results)
                                 if start <= track_timeout < start + len(modes))
                check(timed_out.count(EQ_GATED) == 128 and timed_out[:128] == [EQ_GATED] * 128,
                      f"{where}: {timed_out.count(EQ_GATED)} gated jobs before the timeout in "
                      f"full DD, expected the limit of 128")
                check(centre(after[0]) is None and centre(after[1]) is None and
                      stale(after[0]) and stale(after[1]),
                      f"{where}: centres {centre(after[0])} and {centre(after[1])} loaded after "
                      f"the failed gated TRACK, expected none with the estimate stale")
                want = (d.jobs[after[2] - 1]["coarse_freq"] + offset_of(2, step)) & MASK32
                check(results[narrow][1]["attempts"] == 4 and centre(after[2]) == want,
                      f"{where}: centre {centre(after[2])} after the next failure, expected "
                      f"-df at {want}")
                out = results[escalation][1]
                check(out["state"] == RESTART and out["events"] & EVENT_MASK["RESTART"] and
                      out["restarts"] == 1, f"{where}: fifth failure gave {out}")
                last = entries[-1]
                check(last > escalation and centre(last) == d.jobs[last - 1]["coarse_freq"],
                      f"{where}: centre {centre(last)} after the full restart, expected the "
                      f"coarse estimate")
            if kind == "moved":
                out = results[value][1]
                entry = next(i for i in entries if i > value)
                want = (d.jobs[entry - 1]["coarse_freq"] + step) & MASK32
                check(results[value][0]["state"] == TRACK and out["state"] == SETTLE and
                      out["attempts"] == 1 and centre(entry) == want,
                      f"{where}: loss of lock gave {out} and centre {centre(entry)}, expected "
                      f"+df at {want}")
    return drivers + holds, checks


def scenario_commands(rng, args):
    drivers = []
    marks = {}
    quick = dict(CFG, settle=0, dwell=0)

    def entered(ch, cfg=CFG):
        """A channel just past the job that entered TRACK and sent track on."""
        d = Driver(ch, cfg, rng)
        d.push(reinit=1)
        d.until(TRACK)
        drivers.append(d)
        return d, len(d.jobs) - 1

    def run(d, until, at):
        """Pushes jobs up to index until, with the given fields on named jobs."""
        while len(d.jobs) <= until:
            d.push(**at.get(len(d.jobs), {}))

    # A sample-side restart held behind the track on
    d, e = entered(20)
    run(d, e + 24, {e + 3: dict(runaway=1), e + 16: dict(restart=1)})
    marks["held_restart"] = (d, e, {0: "on", 8: "restart"}, {16: SETTLE})

    # A track off replaced by a track on
    d, e = entered(21, quick)
    run(d, e + 24, {e + 1: dict(phase_hit=1), e + 4: dict(lock_pass=1)})
    marks["track_replaced"] = (d, e, {0: "on", 8: "on"}, {1: SETTLE, 4: TRACK})

    # A track off replaced by a restart
    d, e = entered(22)
    run(d, e + 24, {e + 1: dict(phase_hit=1), e + 2: dict(runaway=1), e + 16: dict(restart=1)})
    marks["restart_over_track"] = (d, e, {0: "on", 8: "restart"}, {1: SETTLE, 2: RESTART,
                                                                  16: SETTLE})

    # A held sample-side restart made full by a symbol parity error
    d, e = entered(23)
    run(d, e + 24, {e + 1: dict(runaway=1), e + 3: dict(eq_parity=1),
                      e + 16: dict(restart=1, reinit=1)})
    marks["made_full"] = (d, e, {0: "on", 8: "full"}, {1: RESTART, 16: SETTLE})

    # A full restart held behind a sample-side restart, dropped when that one lands as full
    d, e = entered(24)
    run(d, e + 32, {e + 10: dict(runaway=1), e + 12: dict(eq_parity=1),
                      e + 18: dict(restart=1, reinit=1)})
    marks["full_dropped"] = (d, e, {0: "on", 10: "restart"}, {10: RESTART, 18: SETTLE})

    # Requests on the clearing job itself and on the job before it
    d, e = entered(25)
    run(d, e + 12, {e + 8: dict(phase_hit=1)})
    marks["on_clearing_job"] = (d, e, {0: "on", 8: "off"}, {8: SETTLE})
    d, e = entered(26)
    run(d, e + 12, {e + 7: dict(phase_hit=1)})
    marks["before_clearing_job"] = (d, e, {0: "on", 8: "off"}, {7: SETTLE})

    # A late full landing drops a track on held since a lock pass in NARROW
    d, e = entered(28, quick)
    run(d, e + 24, {e + 1: dict(phase_hit=1), e + 4: dict(lock_pass=1),
                      e + 5: dict(restart=1, reinit=1)})
    marks["track_on_landed"] = (d, e, {0: "on"}, {4: TRACK, 5: SETTLE})

    # A bad history word drops a held track off and holds its full restart for 8 jobs
    d, e = entered(27)
    run(d, e + 28, {e + 1: dict(phase_hit=1), e + 2: dict(inject=1),
                      e + 19: dict(restart=1, reinit=1)})
    marks["parity_reinit"] = (d, e, {0: "on", 11: "full"}, {3: RESTART, 19: SETTLE})

    # A late sample-side landing in TRACK clears the tracking bit, so track on goes again,
    # at once or behind the track on still in flight
    d, e = entered(29)
    run(d, e + 40, {e + 12: dict(restart=1)})
    marks["landing_in_track"] = (d, e, {0: "on", 12: "on"}, {12: TRACK, 40: TRACK})
    d, e = entered(30)
    run(d, e + 40, {e + 4: dict(restart=1)})
    marks["landing_behind_track_on"] = (d, e, {0: "on", 8: "on"}, {4: TRACK, 40: TRACK})

    def checks(rtl):
        for name, (d, e, want, states) in marks.items():
            results = rtl[d.ch]
            where = f"{name} (ch {d.ch})"
            seen = {i - e: sent_kind(out) for i, (_, out) in enumerate(results)
                    if i >= e and sent_kind(out) is not None}
            check(seen == want, f"{where}: commands {seen}, expected {want}")
            for offset in want:
                job, out = d.jobs[e + offset], results[e + offset][1]
                check(out["restart_count"] == (job["icount"] + 16) & 0xFF,
                      f"{where}: count of the command at {offset}")
            for offset, state in states.items():
                got = results[e + offset][1]["state"]
                check(got == state, f"{where}: state {ref.STATE_NAMES[got]} after job {offset}, "
                      f"expected {ref.STATE_NAMES[state]}")
    return drivers, checks


def scenario_floor(rng, args):
    """TRACK qualification at max(DWELL, QUALIFY_FLOOR) on the bench that keeps the floor, while
    the ACQ dwell, the gated phase's DWELL check and the kept ACQ bound stay with DWELL."""
    floor = ref.QUALIFY_FLOOR
    quiet = dict(CFG, timeout=0, max_failures=0)
    limit = 2 * floor + ref.HANDOVER_JOBS + 400
    drivers, plans, locks, acq = [], {}, {}, {}

    def locked(ch, cfg, plan, lock, before=()):
        d = Driver(ch, cfg, rng)
        d.push(reinit=1)
        d.until(TRACK, limit=limit)
        for fields in before:
            d.push(**fields)
        d.to_lock(limit=limit)
        for _ in range(20):
            d.push()
        drivers.append(d)
        plans[ch], locks[ch] = [plan], [lock]
        return d

    # DWELL below, at and above the floor on 256-QAM, and DWELL 0, which acts as 1
    for ch, dwell in ((1, 3), (2, 0), (3, floor - 1), (4, floor), (8, floor + 1), (12, 1500)):
        locked(ch, dict(quiet, dwell=dwell), [(EQ_DD, None)], max(dwell, floor) - 1)
        acq[ch] = max(dwell, 1)

    # A job below MER_LOCK at TRACK job 700 starts the count again
    locked(13, dict(quiet, dwell=256), [(EQ_DD, None)], 700 + floor,
           before=[{}] * 700 + [dict(mer_ok=0)])

    # The gated phase of 1024-QAM ends on DWELL jobs at MER_LOCK, after 16 jobs at DWELL 3 and
    # after 70 at DWELL 40 with the first 30 below MER_LOCK, and the lock waits for the floor
    locked(14, dict(quiet, modulation=7, eq_gated=1, eq_dwell=1),
           [(EQ_GATED, 16), (EQ_DD, 16), (EQ_FINE, None)], floor - 1)
    locked(15, dict(quiet, modulation=7, dwell=40, eq_gated=1, eq_dwell=1),
           [(EQ_GATED, 70), (EQ_DD, 16), (EQ_FINE, None)], 30 + floor - 1,
           before=[dict(mer_ok=0)] * 30)

    # 512-QAM counts from the end of its hand-over
    locked(16, dict(quiet, modulation=6), [(EQ_CMA, ref.HANDOVER_JOBS), (EQ_DD, None)],
           ref.HANDOVER_JOBS + floor - 1)

    # A phase hit after the lock, then the kept taps get 4 x DWELL ACQ jobs without diagonal
    # lock and CMA starts again. The bound runs on the attempt timer, so the timeout is on and
    # longer than the floor. The lock after that waits for the floor too.
    d = locked(17, dict(quiet, dwell=3, timeout=4 * floor), [(EQ_DD, None)], floor - 1)
    d.push(phase_hit=1)
    d.until(ACQ)
    kept = len(d.jobs)
    for _ in range(40):
        if d.state != ACQ:
            break
        d.push(loop_freq=(d.freq + (len(d.jobs) % 2 * WOBBLE)) & MASK32)
    d.to_lock(limit=limit)
    for _ in range(20):
        d.push()
    plans[17].append([(EQ_DD, None)])
    locks[17].append(floor - 1)

    def checks(rtl):
        for d in drivers:
            results = rtl[d.ch]
            stints = track_stints(results)
            check(len(stints) == len(plans[d.ch]), f"ch {d.ch}: {len(stints)} TRACK runs")
            for (start, modes), plan, lock in zip(stints, plans[d.ch], locks[d.ch]):
                check_modes(d.ch, start, modes, plan)
                run = results[start:start + len(modes)]
                found = [n for n, (_, out) in enumerate(run) if out["events"] & EVENT_MASK["LOCK"]]
                check(found == [lock], f"ch {d.ch}: LOCK on TRACK jobs {found}, expected {lock}")
                valid = [n for n, (_, out) in enumerate(run) if out["rec_valid"]]
                quiet_after = [n for n in range(lock, len(run))
                               if run[n][1]["events"] & ~EVENT_MASK["LOCK"] == 0]
                check(valid == quiet_after,
                      f"ch {d.ch}: valid from TRACK job {valid[:1]}, expected {lock}")
        for ch, dwell in acq.items():
            states = [control["state"] for control, _ in rtl[ch]]
            entry = states.index(ACQ)
            length = states[entry:].index(NARROW)
            check(length == dwell, f"ch {ch}: {length} ACQ jobs at DWELL {dwell}")
        states = [control["state"] for control, _ in rtl[17]]
        length = states[kept:].index(SETTLE)
        retry = rtl[17][kept + length - 1][1]
        check(states[kept - 1] != ACQ and length == 4 * 3 and retry["events"] == 0,
              f"ch 17: kept ACQ lasted {length} jobs and ended with {retry}")
    return drivers, checks


def scenario_closing(rng, args):
    """A first window of 32- or 128-QAM whose loop holds steady more than FREQ_STEP from the
    coarse estimate of the last SETTLE job, clear of the window edge, runs on for 2 x DWELL
    jobs past its bound. Every other window ends on the bound."""
    dwell = 80
    bound = 4 * dwell
    step = CFG["freq_step"]
    cfg = dict(CFG, settle=4, dwell=dwell, timeout=4000, max_doublings=0, max_failures=0)
    runs = {}

    def window(d, found, apart, pinned=0, settle_in=False, limit=8 * dwell):
        """One ACQ window from its first job. LOOP_FREQ rests on the average, with a break every
        40 jobs so that no DWELL of steady jobs passes, and a last break that leaves the job
        completing the bound to find the steady count found. That job's LOOP_FREQ lies apart
        from the coarse estimate of the last SETTLE job. Past the bound the breaks go on, or
        stop for diagonal lock when settle_in. COARSE_FREQ moves on every ACQ job, so a rule
        that took the live estimate would judge otherwise."""
        coarse = d.model.history["coarse"]
        start = len(d.jobs)
        last = bound - found - 2
        breaks = set(range(last % 40, last + 1, 40))
        if not settle_in:
            breaks |= set(range(bound, limit, 40))
        sign = 1
        for k in range(limit):
            d.coarse = (d.coarse + 7777) & MASK32
            average = d.model.history["average"]
            if k == bound - 1:
                check(d.model.history["count"] == found,
                      f"ch {d.ch}: the bound found count {d.model.history['count']}, not {found}")
                out = d.push(mer_ok=0, pinned=pinned, loop_freq=(coarse + apart) & MASK32)
            elif k in breaks:
                out = d.push(mer_ok=0, loop_freq=(average + sign * (1 << 28)) & MASK32)
                sign = -sign
            else:
                out = d.push(mer_ok=0, loop_freq=average)
            # The window ends on leaving ACQ or as a missed one, which loads the next centre
            if out["state"] != ACQ or d.model.control["centre_load"]:
                break
        return start

    cases = ((0, 4, 64, step + 1, 0, False, bound + 2 * dwell),
             (1, 4, 63, 3 * step, 0, False, bound),
             (2, 2, 70, -step - 1, 0, True, None),
             (3, 4, 70, step, 0, False, bound),
             (4, 4, 70, 3 * step, 1, False, bound),
             (5, 6, 70, 3 * step, 0, False, bound),
             (8, 2, 70, -step, 0, False, bound))
    drivers = []
    for ch, modulation, found, apart, pinned, settle_in, length in cases:
        d = Driver(ch, dict(cfg, modulation=modulation), rng)
        d.push(reinit=1)
        d.until(ACQ, lock_pass=0)
        start = window(d, found, apart, pinned, settle_in)
        d.push(mer_ok=0)
        drivers.append(d)
        runs[ch] = (d, start, length, None)

    # The R3 window that follows a first window ending on its bound ends on its own bound, with
    # the same loop
    d = Driver(6, dict(cfg, modulation=4), rng)
    d.push(reinit=1)
    d.until(ACQ, lock_pass=0)
    first = window(d, 10, 3 * step)
    second = window(d, 70, 3 * step)
    d.push(mer_ok=0)
    drivers.append(d)
    runs[6] = (d, second, bound, first)

    def checks(rtl):
        for ch, (d, start, length, first) in runs.items():
            results = rtl[ch]
            ended = next(i for i in range(start, len(results))
                         if results[i][1]["state"] != ACQ or results[i + 1][0]["centre_load"])
            where = f"ch {ch} ({ref.STATE_NAMES[ACQ]} from job {start})"
            if length is None:
                # Diagonal lock in the extension, with no failure
                check(results[ended][1]["state"] == NARROW and bound <= ended - start + 1 <
                      bound + 2 * dwell and results[ended][1]["attempts"] == 0,
                      f"{where}: left ACQ after {ended - start + 1} jobs with {results[ended][1]}")
                continue
            out = results[ended][1]
            # A window that ends as a missed one loads R3_FREQ of its last job at position 1,
            # or LOOP_FREQ after an R3 window
            want = d.jobs[ended]["loop_freq"] if first is not None else d.jobs[ended]["r3_freq"]
            if d.cfg["modulation"] == 6:
                want = results[ended + 1][0]["centre"]
            check(ended - start + 1 == length and out["state"] == ACQ and out["events"] == 0 and
                  out["attempts"] == (2 if first is not None else 1) and
                  out["relocks"] == results[start][1]["relocks"] and
                  results[ended + 1][0]["centre"] == want,
                  f"{where}: window of {ended - start + 1} jobs, expected {length}, ended with "
                  f"{out}")
    return drivers, checks


def scenario_recentre(rng, args):
    """A first window of a square constellation whose coarse estimate has moved by more than
    2 x FREQ_STEP from that of the last SETTLE job starts again on the estimate, on the job that
    completes max(4 x DWELL, RECENTRE_FLOOR) jobs since ACQ entry and on no other. Nothing
    counts, and the timer runs on."""
    step = CFG["freq_step"]
    cfg = dict(CFG, settle=4, dwell=20, timeout=9000, max_doublings=0, max_failures=0)
    runs = {}

    def due(dwell):
        return max(4 * max(dwell, 1), ref.RECENTRE_FLOOR)

    def wobble(d, count, **fields):
        """ACQ jobs whose LOOP_FREQ swings so far that none is steady."""
        for k in range(count):
            d.push(mer_ok=0, loop_freq=(d.freq + (WOBBLE if k % 2 else -WOBBLE)) & MASK32,
                   **fields)
            if d.state != ACQ:
                return

    def first_window(d, moved, starve=False):
        """From INIT to the first ACQ job, with COARSE_FREQ then moved from the stored estimate."""
        d.push(reinit=1)
        d.until(ACQ, lock_pass=0)
        if starve:
            # A failed attempt, so the next window lies at +df
            d.push(mer_ok=0, starvation=1)
            d.until(ACQ, lock_pass=0)
        d.coarse = (d.model.history["coarse"] + moved) & MASK32
        return len(d.jobs)

    # ch: modulation, DWELL, TIMEOUT, move of the estimate, window kind, whether it re-centres
    cases = ((0, 5, 20, 9000, 2 * step + 1, "first", True),
             (1, 0, 1100, 9000, -2 * step - 1, "first", True),
             (2, 7, 20, 9000, 2 * step, "first", False),
             (3, 1, 20, 9000, -2 * step, "first", False),
             (4, 3, 20, 9000, 8 * step, "second", False),
             (5, 6, 20, 9000, 8 * step, "cross", False),
             (6, 5, 20, due(20), 8 * step, "timeout", False),
             (7, 5, 1024, 9000, -3 * step, "first", True),
             (10, 3, 20, 9000, step + 1, "first", False))
    drivers = []
    for ch, modulation, dwell, timeout, moved, kind, acts in cases:
        d = Driver(ch, dict(cfg, modulation=modulation, dwell=dwell, timeout=timeout), rng)
        start = first_window(d, moved, starve=kind == "second")
        wobble(d, due(dwell))
        if acts:
            # Moved again after the re-centring, which acts once per ACQ entry
            d.coarse = (d.coarse + 5 * step) & MASK32
        wobble(d, 200)
        d.push(mer_ok=0)
        drivers.append(d)
        runs[ch] = (d, start, kind, acts)

    # A first window of 128-QAM that runs on past 4 x DWELL as a closing one is not re-centred.
    # Its loop holds steady 3 df from the stored estimate for the last 600 jobs before the bound.
    d = Driver(11, dict(cfg, modulation=4, dwell=1024), rng)
    start = first_window(d, 3 * step)
    stored = d.model.history["coarse"]
    wobble(d, due(1024) - 600)
    for _ in range(750):
        d.push(mer_ok=0, loop_freq=(stored + 3 * step) & MASK32)
    d.push(mer_ok=0)
    drivers.append(d)
    runs[11] = (d, start, "closing", False)

    # A pinned integrator at diagonal lock after the re-centring moves to +df about the estimate
    # that re-centred the window
    d = Driver(9, dict(cfg, modulation=3), rng)
    start = first_window(d, 2 * step + 1)
    wobble(d, due(cfg["dwell"]))
    wobble(d, 520, pinned=1)
    for _ in range(cfg["dwell"] + 5):
        d.push(mer_ok=0, pinned=1)
        if d.model.control["centre_load"]:
            break
    d.push(mer_ok=0)
    drivers.append(d)
    pinned_run = (d, start)

    # Kept taps take the kept-attempt bound of 4 x DWELL instead
    d = Driver(8, dict(cfg, modulation=5), rng)
    d.push(reinit=1)
    d.to_lock()
    d.push(phase_hit=1)
    d.until(ACQ, lock_pass=0)
    start = len(d.jobs)
    d.coarse = (d.model.history["coarse"] + 4 * step) & MASK32
    wobble(d, 200)
    d.push(mer_ok=0)
    drivers.append(d)
    runs[8] = (d, start, "kept", False)

    def checks(rtl):
        d, start = pinned_run
        results = rtl[d.ch]
        at = start + due(d.cfg["dwell"]) - 1
        loads = [i for i in range(start + 1, len(results)) if results[i][0]["centre_load"]]
        check(len(loads) == 2 and loads[0] == at + 1 and
              results[loads[1] - 1][1]["events"] == EVENT_MASK["ALIAS"] and
              results[loads[1]][0]["centre"] == (d.jobs[at]["coarse_freq"] + step) & MASK32,
              f"ch {d.ch}: loads on jobs {loads}, the second expected at +df about the "
              f"estimate of job {at}")
        for ch, (d, start, kind, acts) in runs.items():
            results = rtl[ch]
            where = f"ch {ch} ({kind}, ACQ from job {start})"
            bound = 4 * max(d.cfg["dwell"], 1)
            at = start + (bound if kind in ("cross", "kept") else due(d.cfg["dwell"])) - 1
            end = min(at + (50 if kind == "cross" else 150), len(results) - 1)
            loads = [i for i in range(start + 1, end) if results[i][0]["centre_load"]]
            control, out = results[at + 1][0], results[at][1]
            if acts:
                check(loads == [at + 1] and out["state"] == ACQ and out["events"] == 0 and
                      out["attempts"] == 0 and out["relocks"] == results[start][1]["relocks"] and
                      control["centre"] == d.jobs[at]["coarse_freq"] and
                      all(results[i][1]["state"] == ACQ for i in range(start, end)),
                      f"{where}: centre loads on jobs {loads}, expected {at + 1} only, with "
                      f"{out} and centre {control['centre']}")
            elif kind == "kept":
                check(out["state"] == SETTLE and not loads,
                      f"{where}: kept bound went to {ref.STATE_NAMES[out['state']]}, loads {loads}")
            elif kind == "timeout":
                check(out["state"] == SETTLE and out["attempts"] == 1 and not loads,
                      f"{where}: the timeout on the re-centring job gave {out}, loads {loads}")
            elif kind == "cross":
                check(out["state"] == ACQ and out["attempts"] == 1 and loads == [at + 1],
                      f"{where}: a missed window was expected at the bound, got {out}, "
                      f"loads {loads}")
            else:
                check(not loads and all(results[i][1]["state"] == ACQ for i in range(start, end)),
                      f"{where}: centre loads on jobs {loads} with no re-centring due")
    return drivers, checks


def scenario_mma_phase(rng, args):
    """The multimodulus phase, chosen by the equalizer's flag on the job that enters TRACK.

    The attempt timer is off except on the channels of the timer, and the lengths are short
    multiples of 2,000 and 16 jobs except on the channel at the defaults.
    """
    drivers, plans, locks = [], {}, {}
    quiet = dict(CFG, timeout=0, modulation=7)
    mma, gated_dfe = ref.EQ_MMA, ref.EQ_GATED_DFE

    # Flag set throughout, MER_LOSS on the first 50 multimodulus jobs, then a phase hit, whose
    # kept re-acquisition starts in full DD, and a divergence, after which the phase runs again
    d = Driver(4, dict(quiet, eq_gated=1, eq_dwell=1, eq_mma=1), rng)
    d.push(reinit=1, eq_select=1)
    d.until(TRACK, eq_select=1)
    for _ in range(50):
        d.push(eq_select=1, mer_ok=0, mer_loss=1)
    d.to_lock(limit=2100, eq_select=1)
    for _ in range(30):
        d.push(eq_select=1)
    d.push(phase_hit=1, eq_select=1)
    d.to_lock(eq_select=1)
    for _ in range(30):
        d.push(eq_select=1)
    d.push(diverge=1, eq_select=1)
    d.to_lock(limit=2100, eq_select=1)
    for _ in range(10):
        d.push(eq_select=1)
    drivers.append(d)
    plans[d.ch] = [[(mma, 2000), (gated_dfe, 16), (EQ_DD, 16), (EQ_FINE, None)],
                   [(EQ_DD, 16), (EQ_FINE, None)],
                   [(mma, 2000), (gated_dfe, 16), (EQ_DD, 16), (EQ_FINE, None)]]
    locks[d.ch] = [2032, 2, 2032]

    # The flag of the entry job decides: clear there and set after, or set there and clear after
    for ch, entry, later in ((6, 0, 1), (7, 1, 0)):
        d = Driver(ch, dict(quiet, eq_gated=1, eq_dwell=1, eq_mma=1), rng)
        d.push(reinit=1)
        d.until(TRACK, eq_select=entry)
        d.to_lock(limit=2100, eq_select=later)
        for _ in range(10):
            d.push(eq_select=later)
        drivers.append(d)
        first = [(EQ_GATED, 16)] if not entry else [(mma, 2000), (gated_dfe, 16)]
        plans[d.ch] = [first + [(EQ_DD, 16), (EQ_FINE, None)]]
        locks[d.ch] = [32 if not entry else 2032]

    # MMA 15, 256-QAM and a skipped gated phase never start it
    for ch, cfg, plan, lock in (
            (8, dict(quiet, eq_gated=1, eq_dwell=1, eq_mma=15), [(EQ_GATED, 16), (EQ_DD, 16),
                                                                 (EQ_FINE, None)], 32),
            (12, dict(quiet, modulation=5, eq_mma=1), [(EQ_DD, None)], 2),
            (13, dict(quiet, eq_gated=PHASE_OFF, eq_dwell=1, eq_mma=1), [(EQ_DD, 16),
                                                                          (EQ_FINE, None)], 16)):
        d = Driver(ch, cfg, rng)
        d.push(reinit=1, eq_select=1)
        d.to_lock(eq_select=1)
        for _ in range(20):
            d.push(eq_select=1)
        drivers.append(d)
        plans[d.ch] = [plan]
        locks[d.ch] = [lock]

    # The gated phase with the DFE runs past its length without MER_LOCK, to its limit of 8 x 16
    d = Driver(14, dict(quiet, eq_gated=1, eq_dwell=1, eq_mma=1), rng)
    d.push(reinit=1)
    d.until(TRACK, eq_select=1)
    for _ in range(2000 + 128 + 16 + 10):
        d.push(mer_ok=0)
    drivers.append(d)
    plans[d.ch] = [[(mma, 2000), (gated_dfe, 128), (EQ_DD, 16), (EQ_FINE, None)]]
    locks[d.ch] = [None]

    # Attempt timer on. A timeout of 60 jobs qualifies after the 2,000 multimodulus jobs, and
    # one of 100 with the MER low ends the attempt in the gated phase with the DFE.
    timers = {}
    for ch, timeout, mer_ok in ((22, 60, 1), (23, 100, 0)):
        d = Driver(ch, dict(quiet, eq_gated=1, eq_dwell=1, eq_mma=1, timeout=timeout,
                            max_failures=0), rng)
        d.push(reinit=1)
        d.until(TRACK, eq_select=1)
        if mer_ok:
            d.to_lock(limit=2100)
        else:
            for _ in range(2000 + timeout):
                d.push(mer_ok=0)
        for _ in range(10):
            d.push()
        drivers.append(d)
        timers[d.ch] = timeout, mer_ok
    plans[22] = [[(mma, 2000), (gated_dfe, 16), (EQ_DD, 16), (EQ_FINE, None)]]
    locks[22] = [2032]
    plans[23] = [[(mma, 2000), (gated_dfe, None)]]
    locks[23] = [None]

    # A timeout that loses to TRACK entry still ends the attempt on the first multimodulus job
    d = Driver(24, dict(quiet, eq_gated=1, eq_dwell=1, eq_mma=1, timeout=6, max_failures=0), rng)
    d.push(reinit=1)
    d.until(NARROW, lock_pass=0)
    while d.model.history["remaining"] > 1:
        d.push(lock_pass=0)
    d.push(lock_pass=1, eq_select=1)
    for _ in range(10):
        d.push(lock_pass=0)
    drivers.append(d)
    plans[24] = [[(mma, 1)]]
    locks[24] = [None]

    # The defaults of 1024-QAM: 16,000 multimodulus, 2,000 gated and 2,000 short DD jobs
    d = Driver(20, quiet, rng)
    d.push(reinit=1)
    d.until(TRACK, eq_select=1)
    d.to_lock(limit=16000 + 2000 + 2000 + 400)
    for _ in range(10):
        d.push()
    drivers.append(d)
    plans[d.ch] = [[(mma, 16000), (gated_dfe, 2000), (EQ_DD, 2000), (EQ_FINE, None)]]
    locks[d.ch] = [20000]

    # Short DD phase with DWELL 200 (3,200 jobs): 2,000 jobs after the gated phase with the DFE,
    # D after the gated phase and in the kept re-acquisition after a phase hit
    for ch, select in ((16, 1), (17, 0)):
        d = Driver(ch, dict(quiet, eq_gated=1, eq_dwell=200, eq_mma=1), rng)
        d.push(reinit=1)
        d.until(TRACK, eq_select=select)
        d.to_lock(limit=5300)
        for _ in range(30):
            d.push()
        d.push(phase_hit=1)
        d.to_lock()
        for _ in range(3210):
            d.push()
        drivers.append(d)
        first = [(mma, 2000), (gated_dfe, 16), (EQ_DD, 2000)] if select else \
            [(EQ_GATED, 16), (EQ_DD, 3200)]
        plans[d.ch] = [first + [(EQ_FINE, None)], [(EQ_DD, 3200), (EQ_FINE, None)]]
        locks[d.ch] = [4016 if select else 3216, 2]

    # DWELL 100 gives the short DD phase D = 1,600 jobs, and DWELL 0xFFF keeps it to the end
    # with the lock qualified in it
    for ch, dwell, plan, lock in ((18, 100, [(EQ_DD, 1600), (EQ_FINE, None)], 3616),
                                  (19, PHASE_OFF, [(EQ_DD, None)], 2016)):
        d = Driver(ch, dict(quiet, eq_gated=1, eq_dwell=dwell, eq_mma=1), rng)
        d.push(reinit=1)
        d.until(TRACK, eq_select=1)
        d.to_lock(limit=4000)
        for _ in range(2010):
            d.push()
        drivers.append(d)
        plans[d.ch] = [[(mma, 2000), (gated_dfe, 16)] + plan]
        locks[d.ch] = [lock]

    # MER_LOSS in the short DD phase is a loss of lock, as in full DD
    d = Driver(21, dict(quiet, eq_gated=1, eq_dwell=200, eq_mma=1), rng)
    d.push(reinit=1)
    d.until(TRACK, eq_select=1)
    for _ in range(2000 + 16 + 5):
        d.push()
    d.push(mer_ok=0, mer_loss=1)
    for _ in range(20):
        d.push()
    drivers.append(d)
    plans[d.ch] = [[(mma, 2000), (gated_dfe, 16), (EQ_DD, 6)]]
    locks[d.ch] = [None]

    for d in drivers:
        found = []
        for start, modes in track_stints(d.expected):
            run = d.expected[start:start + len(modes)]
            found.append(next((n for n, (_, out) in enumerate(run)
                               if out["events"] & EVENT_MASK["LOCK"]), None))
        check(found == locks[d.ch], f"ch {d.ch}: LOCK on TRACK jobs {found}, expected {locks[d.ch]}")

    def checks(rtl):
        for d in drivers:
            stints = track_stints(rtl[d.ch])
            check(len(stints) == len(plans[d.ch]), f"ch {d.ch}: {len(stints)} TRACK runs")
            for (start, modes), plan in zip(stints, plans[d.ch]):
                check_modes(d.ch, start, modes, plan)
        # The timeout falls on the job that completes it, the multimodulus jobs not counted
        for ch, (timeout, mer_ok) in timers.items():
            counted, ended = 0, None
            for index, (control, out) in enumerate(rtl[ch]):
                if control["state"] in (ACQ, NARROW, TRACK) and not control["qualified"] and not (
                        control["state"] == TRACK and control["eq_mode"] == mma):
                    counted += 1
                if out["attempts"]:
                    ended = index
                    break
            if mer_ok:
                check(ended is None and any(out["events"] & EVENT_MASK["LOCK"] for _, out in
                                            rtl[ch]),
                      f"ch {ch}: attempt failed on job {ended} with a timeout of {timeout}")
                continue
            control, out = rtl[ch][ended] if ended is not None else (None, None)
            check(ended is not None and counted == timeout and out["state"] == SETTLE and
                  control["eq_mode"] == gated_dfe and not out["events"],
                  f"ch {ch}: attempt ended on job {ended} after {counted} timed jobs, "
                  f"expected {timeout}, with {control} {out}")
        entry = rtl[24]
        first = next(index for index, (control, _) in enumerate(entry) if control["state"] == TRACK)
        check(entry[first][0]["eq_mode"] == mma and entry[first][1]["state"] == SETTLE and
              entry[first][1]["attempts"] == 1 and entry[first - 1][1]["attempts"] == 0,
              f"ch 24: first multimodulus job gave {entry[first]}")

        lost = [control["eq_mode"] for control, out in rtl[21]
                if out["events"] & EVENT_MASK["LOSS_OF_LOCK"]]
        check(lost == [EQ_DD], f"ch 21: loss of lock in the modes {lost}")

        blind = [out for control, out in rtl[4] if control["eq_mode"] == mma]
        check(len(blind) == 4000 and all(out["state"] == TRACK and not out["events"] & EVENT_MASK[
            "LOSS_OF_LOCK"] for out in blind), "ch 4: MER_LOSS in the multimodulus phase ended TRACK")
    return drivers, checks


SCENARIOS = dict(random=scenario_random, pinned=scenario_pinned, commands=scenario_commands, normal=scenario_normal, steps=scenario_steps,
                 search=scenario_search, closing=scenario_closing, recentre=scenario_recentre,
                 steady=scenario_steady, track_centre=scenario_track_centre,
                 events=scenario_events, parity=scenario_parity,
                 restart_timeout=scenario_restart_timeout, level_step=scenario_level_step,
                 eq_phase=scenario_eq_phase, mma_phase=scenario_mma_phase,
                 floor=scenario_floor)
PRODUCT_FLOOR = ("floor",)  # scenarios run on the bench that keeps the floor


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channels", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=1500)
    parser.add_argument("--parity", type=float, default=0.002)
    parser.add_argument("--idle", type=float, default=0.2)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    if args.scenario in PRODUCT_FLOOR:
        bench["floor"] = ref.QUALIFY_FLOOR

    drivers, checks = SCENARIOS[args.scenario](rng, args)
    slots = schedule(drivers, rng, args.idle)
    rtl = simulate(f"{args.scenario}_{args.seed}", drivers, slots, args.seed)
    if rtl is not None:
        compare(drivers, rtl)
        invariants(drivers, rtl)
        if checks is not None:
            checks(rtl)
    jobs = sum(len(d.jobs) for d in drivers)
    for message in failures[:20]:
        print("  " + message)
    if failures:
        print(f"FAIL: recovery {args.scenario}, {len(failures)} checks failed over {jobs} jobs")
        sys.exit(1)
    print(f"PASS: recovery {args.scenario}, {jobs} jobs on {len(drivers)} channels")


if __name__ == "__main__":
    main()
