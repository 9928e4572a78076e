from model.carrier_loop import CarrierLoop
from model.eq import DD_MODES, Equalizer
from model.monitor import Monitor
from model.recovery import Recovery, event_word, recovery_cfg
from model.samplepath import SamplePath
from model.sched import CMD_RESTART, GAP, LOS, RESTART, SPARITY, STEP
from model.slicer import slice_point

HOLD_DEPTH = 64
RUNAWAY_BIT = 1 << 11  # of the on-time tsnap

# Global register reset values
GLOBAL_RESET = {"stats_window": 4096, "timing_loop": 0x02585026, "eq_step": 0x7000C008,
                "eq_diverge": 0x01004000, "agc_loop": 0x4CEEE, "hit_detect": 0x00022034,
                "agc_track": 0x00000000, "eq_anchor": 0x00000000, "level_step": 0x00026680,
                "eq_phase": 0x00000000,
                "profiles": (0x16430861, 0x16440C81, 0x16430861, 0x16430861)}

FREQ_LIMIT_RESET = 0x199A  # 350 kHz in input-rate units

# MER_THR of each modulation's defaults, QPSK to 1024-QAM
MER_THR_DEFAULT = (0x04000700, 0x0A000D00, 0x0D001000, 0x10001300, 0x13001600, 0x16001900,
                   0x19001C00, 0x1C001F00)

# Per-channel configuration words by offset
WORDS = ("cfg", "nco_inc", "tau", "ring_w", "mer_thr", "dwell", "timeout", "freq_step",
         "freq_window", "freq_limit", "scurve_phase", "los", "occ")


def mer_thresholds(mer_thr, mod):
    """MER_LOCK and MER_LOSS as resolved at apply, a field of 0 taking the modulation's default."""
    lock, loss = mer_thr & 0xFFFF, mer_thr >> 16
    default = MER_THR_DEFAULT[mod]
    return lock or default & 0xFFFF, loss or default >> 16


def freq_limit_carrier(freq_limit, nco_inc, rate_plan):
    """FREQ_LIMIT converted at apply from input-rate units to carrier units."""
    plan = 1 if rate_plan == 3 else rate_plan
    base = nco_inc >> 14 if nco_inc < 1 << 30 else 0xFFFF
    return min(((freq_limit & 0xFFFF) * base) << (plan + 1), 2**32 - 1)


def channel_settings(words):
    """Fields of a channel's configuration words, as the units take them."""
    cfg = words["cfg"]
    mod = (cfg >> 1) & 7
    mer_lock, mer_loss = mer_thresholds(words["mer_thr"], mod)
    freq_limit = freq_limit_carrier(words["freq_limit"], words["nco_inc"], (cfg >> 4) & 3)
    settings = {
        "enable": cfg & 1, "mod": mod, "rate_plan": (cfg >> 4) & 3, "profile": (cfg >> 6) & 3,
        "nco_inc": words["nco_inc"],
        "carrier": {"mod": mod, "acq_det": 0 if (cfg >> 8) & 3 == 3 else (cfg >> 8) & 3,
                    "tau_acq": words["tau"] & 0xFFFF, "tau_narrow": words["tau"] >> 16,
                    "freq_window": words["freq_window"], "freq_limit": freq_limit,
                    "scurve": bool((cfg >> 10) & 1), "scurve_det": (cfg >> 11) & 3,
                    "scurve_phase": words["scurve_phase"] & 0xFFFF, "ring_w": words["ring_w"]},
        "monitor": {"mod": mod, "mer_lock": mer_lock, "mer_loss": mer_loss,
                    "dwell": words["dwell"] & 0xFFFF,
                    "occ_radius": words["occ"] & 0xFF, "occ_thresh": (words["occ"] >> 8) & 0xFF},
        "recovery": recovery_cfg(words["dwell"] >> 16, words["dwell"], words["timeout"],
                                 words["freq_step"]),
        "los_power": words["los"] & 0xFFFF,
    }
    if settings["carrier"]["scurve_det"] == 3:
        settings["carrier"]["scurve_det"] = 0
    return settings


def pack_record(record):
    """The 96-bit TDATA word of a record."""
    word = record["eq_i"] & 0xFFFF
    word |= (record["eq_q"] & 0xFFFF) << 16
    word |= (record["dec_i"] & 0x3F) << 32
    word |= (record["dec_q"] & 0x3F) << 38
    word |= (record["err_i"] & 0xFFFF) << 44
    word |= (record["err_q"] & 0xFFFF) << 60
    word |= (record["ch"] & 0x1F) << 76
    for bit, name in enumerate(("valid", "carrier_lock", "timing_lock", "eq_dd", "gap",
                                "cycle_slip", "quad_jump")):
        word |= int(bool(record[name])) << (81 + bit)
    return word


def unpack_record(word):
    def signed(value, width):
        return value - (1 << width) if value >> (width - 1) else value

    record = {"eq_i": signed(word & 0xFFFF, 16), "eq_q": signed((word >> 16) & 0xFFFF, 16),
              "dec_i": signed((word >> 32) & 0x3F, 6), "dec_q": signed((word >> 38) & 0x3F, 6),
              "err_i": signed((word >> 44) & 0xFFFF, 16), "err_q": signed((word >> 60) & 0xFFFF, 16),
              "ch": (word >> 76) & 0x1F, "reserved": word >> 88}
    for bit, name in enumerate(("valid", "carrier_lock", "timing_lock", "eq_dd", "gap",
                                "cycle_slip", "quad_jump")):
        record[name] = (word >> (81 + bit)) & 1
    return record


def hold_back(records, removed=True):
    """VALID as the records leave the hold-back.

    A record leaves invalid when it or any of the next HOLD_DEPTH records of
    its channel raised an invalidate, and the records still held at removal
    leave invalid.
    """
    out = []
    count = len(records)
    blocked = 0  # records still to leave invalid
    leaving = [False] * count
    for n in range(count - 1, -1, -1):
        if records[n]["invalidate"]:
            blocked = HOLD_DEPTH + 1
        leaving[n] = blocked > 0
        blocked = max(blocked - 1, 0)
    for n, record in enumerate(records):
        held_at_removal = removed and n >= count - HOLD_DEPTH
        out.append(dict(record, valid=int(record["valid"] and not leaving[n] and not held_at_removal)))
    return out


class Channel:
    """One channel from its stored samples to its records and status, bit for bit."""

    def __init__(self, ch, words, globals_=None):
        self.ch = ch
        self.globals = dict(GLOBAL_RESET, **(globals_ or {}))
        self.settings = channel_settings(words)
        s = self.settings
        self.samplepath = SamplePath(s["rate_plan"], s["nco_inc"], s["mod"], self.globals["agc_loop"],
                                     self.globals["timing_loop"], s["los_power"],
                                     self.globals["agc_track"], self.globals["level_step"])
        self.equalizer = Equalizer(self.globals["eq_anchor"])
        self.carrier = CarrierLoop()
        self.monitor = Monitor()
        self.recovery = Recovery()
        self.used = 0
        self.full_pending = False
        self.records = []  # as they enter the hold-back
        self.status = None  # mirror entry of the last job
        self.stats = None
        self.sticky = 0
        self.commands = []
        self.requests = []  # (record, kind) of every command the controller asked for
        self.collision = None  # record of the first command that found the slot occupied
        self.trace = []

    def push(self, x_i, x_q):
        self.samplepath.push(int(x_i), int(x_q))
        outputs = self.samplepath.outputs
        while len(outputs) - self.used >= 2:
            self.job(outputs[self.used], outputs[self.used + 1])
            self.used += 2

    def run(self, samples):
        for x_i, x_q in samples:
            self.push(x_i, x_q)
        return self.records

    def job(self, mid, ontime):
        g, s = self.globals, self.settings
        first = not self.records
        flags = mid["flags"] | ontime["flags"]
        restart_flag = bool(mid["flags"] & RESTART)
        reinit = first or (restart_flag and self.full_pending)
        if restart_flag:
            self.full_pending = False
        pair = {"icount": mid["count"] % 256, "gap": bool(flags & GAP), "los": bool(flags & LOS),
                "sparity": bool(flags & SPARITY), "restart": restart_flag,
                "step": bool(flags & STEP)}

        # Control
        ctl = self.recovery.control(reinit, restart_flag and not first)
        carrier_cfg = dict(s["carrier"])
        if ctl["tau_default"]:
            carrier_cfg["tau_acq"] = carrier_cfg["tau_narrow"] = carrier_cfg["ring_w"] = 0
        if reinit:
            self.stats = None

        # Equalizer, rotator, slicer and carrier loop
        y, centre = self.equalizer.filter((mid["i"], mid["q"]), (ontime["i"], ontime["q"]),
                                          ctl["eq_mode"], g["eq_step"], reinit,
                                          g["eq_anchor"], s["mod"],
                                          eq_fine=(g["eq_phase"] >> 24) & 0xF)
        z = self.carrier.derotate(y, centre, carrier_cfg, reinit)
        q = self.equalizer.slicer_input(z)
        decision, err = slice_point(q[0], q[1], s["mod"])
        loop = self.carrier.update(q, decision, err, ctl, carrier_cfg,
                                   g["profiles"][s["profile"]], g["stats_window"])
        back = self.equalizer.back_error(q, err)
        if back is not err:
            loop["err_ffe"] = self.carrier.back(back)
        diverge = self.equalizer.finish(decision, err, loop["err_ffe"], s["mod"], g["eq_diverge"])
        if loop["stats"] is not None:
            self.stats = loop["stats"]

        # Monitor
        monitor = self.monitor.step(decision, err, ctl["state"], s["monitor"], g["hit_detect"],
                                    runaway=bool(ontime["tsnap"] & RUNAWAY_BIT), reinit=reinit)
        self.monitor.carrier(loop["phase"], loop["loop_freq"], ctl["state"])
        found = monitor["events"]

        # Recovery
        inputs = {"symbol_parity": False, "runaway": "RUNAWAY" in found,
                  "starvation": bool(loop["stats"] and loop["stats"]["starvation"]),
                  "diverge": diverge, "mma_select": self.equalizer.select,
                  "mer_ok": monitor["mer_ok"], "mer_loss": monitor["mer_low"],
                  "lock_pass": monitor["lock_pass"], "lock_fail": monitor["lock_fail"],
                  "false_lock": "FALSE_LOCK" in found, "phase_hit": "PHASE_HIT" in found,
                  "cycle_slip": "CYCLE_SLIP" in found, "quad_jump": "QUAD_JUMP" in found,
                  "alias": loop["alias"], "pinned": loop["pinned"], "beyond": loop["beyond"],
                  "loop_freq": loop["loop_freq"],
                  "coarse_freq": loop["coarse_freq"], "resolved_freq": loop["resolved_freq"],
                  "r3_freq": loop.get("r3_freq")}
        decision_out = self.recovery.decide(pair, inputs, s["recovery"], g["eq_phase"], s["mod"])
        command = decision_out["command"]
        if decision_out["request"] is not None:
            self.requests.append((len(self.records), decision_out["request"]))
        if command is not None:
            # The spacing of the controller's commands leaves the slot empty here
            if self.samplepath.sched.slot is not None and self.collision is None:
                self.collision = len(self.records)
            self.samplepath.sched.request(command["kind"], mid["count"] + 16)
            if command["kind"] == CMD_RESTART:
                self.full_pending = self.full_pending or command["full"]
            self.commands.append((len(self.records), command))
        self.sticky |= event_word(decision_out["events"])

        # Record and mirror entry
        record = {"eq_i": q[0], "eq_q": q[1], "dec_i": decision[0], "dec_q": decision[1],
                  "err_i": err[0], "err_q": err[1], "ch": self.ch, "valid": decision_out["valid"],
                  "carrier_lock": decision_out["carrier_lock"],
                  "timing_lock": ontime["timing_lock"], "eq_dd": ctl["eq_mode"] in DD_MODES,
                  "gap": decision_out["gap"], "cycle_slip": "CYCLE_SLIP" in found,
                  "quad_jump": "QUAD_JUMP" in found, "invalidate": decision_out["invalidate"]}
        self.records.append(record)
        stats = self.stats or {"symbols": 0, "active": 0, "sum": 0, "sumsq": 0}
        self.status = {
            "state": decision_out["state"] | (record["carrier_lock"] << 3)
            | (int(record["timing_lock"]) << 4) | (int(record["eq_dd"]) << 5)
            | (int(record["valid"]) << 6) | (int(decision_out["los"]) << 7)
            | (decision_out["attempts"] << 8),
            "mer": monitor["mer"], "coarse_freq": loop["coarse_freq"] & 0xFFFFFFFF,
            "loop_freq": loop["loop_freq"] & 0xFFFFFFFF, "det_symbols": stats["symbols"],
            "det_active": stats["active"], "det_sum": stats["sum"] & 0xFFFFFFFF,
            "det_sumsq_lo": stats["sumsq"] & 0xFFFFFFFF, "det_sumsq_hi": stats["sumsq"] >> 32,
            "slips": monitor["slips"] | (monitor["quad_jumps"] << 16),
            "relocks": decision_out["relocks"] | (decision_out["restarts"] << 16),
            "occupancy": monitor["occupancy"]}
        self.trace.append((ctl["state"], decision_out["state"], sorted(decision_out["events"])))
