from model.carrier_loop import GEAR_ACQ, GEAR_HANDOVER, GEAR_NARROW, GEAR_TRACK
from model.eq import EQ_CMA, EQ_DD, EQ_FREEZE, EQ_GATED_DFE, EQ_MMA
from model.fixed import wrap
from model.sched import CMD_RESTART, CMD_TRACK_OFF, CMD_TRACK_ON

ST_INIT, ST_SETTLE, ST_ACQ, ST_NARROW, ST_TRACK, ST_HOLD, ST_RESTART = range(7)
STATE_NAMES = ("INIT", "SETTLE", "ACQ", "NARROW", "TRACK", "HOLD", "RESTART")

EVENTS = ("LOCK", "LOSS_OF_LOCK", "FALSE_LOCK", "PHASE_HIT", "LOS", "OVERFLOW", "ALIAS",
          "STARVATION", "DIVERGENCE", "RUNAWAY", "SAMPLE_PARITY", "SYMBOL_PARITY", "RESTART",
          "CYCLE_SLIP", "QUAD_JUMP", "LEVEL_STEP")
EVENT_BIT = {name: bit for bit, name in enumerate(EVENTS)}

# Gear, equalizer mode and freeze by state, for an equalizer whose taps are not kept
CONTROL = {
    ST_INIT: (GEAR_ACQ, EQ_CMA, True),
    ST_SETTLE: (GEAR_ACQ, EQ_CMA, True),
    ST_ACQ: (GEAR_ACQ, EQ_CMA, False),
    ST_NARROW: (GEAR_NARROW, EQ_CMA, False),
    ST_TRACK: (GEAR_TRACK, EQ_DD, False),
    ST_HOLD: (GEAR_ACQ, EQ_FREEZE, True),
    ST_RESTART: (GEAR_ACQ, EQ_FREEZE, True),
}

LOAD_KEEP, LOAD_STEP, LOAD_COARSE, LOAD_RESOLVED, LOAD_R3, LOAD_HOLD = 0, 1, 2, 3, 4, 5
LOAD_LOOP = 6  # a missed first R3 window, taken on its own job and never stored
CROSS = (2, 4, 6)  # 32-, 128- and 512-QAM
LOOP_SECOND = (2, 4)  # cross constellations whose second R3 window starts on the loop
COUNT_MAX = 65535
ATTEMPT_MAX = 255
TIMER_MAX = (1 << 32) - 1
STEADY = 1 << 21  # Rs/2048, on the average of LOOP_FREQ
AVERAGE_SHIFT = 6  # the average moves 1/64 of the way to LOOP_FREQ a job
NARROW_SHIFT = 10  # and 1/1024 in NARROW
TRACK_CENTRE = (4, 6)  # 128- and 512-QAM enter TRACK on the NARROW average, through a hand-over
HANDOVER_JOBS = 1024  # first TRACK jobs of 128- and 512-QAM, NARROW detector at TRACK gains
QUALIFY_FLOOR = 1024  # least TRACK dwell of a lock, whatever DWELL
OFFSET_BEHIND = (6,)  # 512-QAM, whose offsets are one FREQ_STEP short of their magnitude
R3_AVERAGE = (6,)  # 512-QAM, whose R3 windows are centred on the average of R3_FREQ
R3_AVERAGE_SHIFT = 12  # that average moves 1/4096 of the way to R3_FREQ a job
SQUARE_STEADY = 1 << 22  # Rs/1024, square constellations, whose average is the raw LOOP_FREQ
RESTART_LEAD = 16
MERGE_WINDOW = 64  # records before a level step whose loss of lock joins it
KEPT_ACQ_SHIFT = 2  # kept taps get 4 x DWELL ACQ jobs to reach diagonal lock
CLOSING_STEADY = 64  # steady jobs of a first window whose loop is closing on a frequency
CLOSING_EXTEND_SHIFT = 1  # and such a window of 32- or 128-QAM runs on for 2 x DWELL jobs
NARROW_JOBS = 4096  # four lock windows of a square constellation without a pass end the attempt
RECENTRE_FLOOR = 4096  # least ACQ jobs before a square constellation's first window re-centres
PIN_RUN = 512  # the carrier's pinned flag is acted on from its 512th job in a row
KEPT_FREEZE = (ST_SETTLE, ST_ACQ, ST_NARROW)  # states that hold the kept taps
RESTART_WAIT = 63  # count that sends the command again
ICOUNT_MOD = 256

# Equalizer phases in TRACK, and the modes they send
EQ_GATED, EQ_FINE = 3, 4
DD_GATED, DD_FULL, DD_FINE, DD_HANDOVER, DD_MMA, DD_GATED_DFE, DD_SHORT = range(7)
PHASE_MODE = {DD_GATED: EQ_GATED, DD_FULL: EQ_DD, DD_FINE: EQ_FINE, DD_MMA: EQ_MMA,
              DD_GATED_DFE: EQ_GATED_DFE, DD_SHORT: EQ_DD}
DD_PHASES = (DD_FULL, DD_SHORT)  # full DD, of D jobs or of S after the gated phase with the DFE
GATED_PHASES = (DD_GATED, DD_GATED_DFE)  # phases that end on G and the MER or on 8 G
PHASE_OFF = 0xFFF  # an EQ_PHASE field that turns its phase off
GATED_DEFAULT = [PHASE_OFF] * 7 + [125]  # units of 16 TRACK jobs, by modulation
DWELL_DEFAULT = [PHASE_OFF] * 7 + [375]
GATED_LIMIT_SHIFT = 3  # the gated phase lasts at most 2^3 times its length
MMA_DEFAULT = 8  # multimodulus phase in units of MMA_UNIT TRACK jobs
MMA_UNIT = 2000
MMA_OFF = 15
MMA_MOD = 7  # 1024-QAM, the one modulation with a multimodulus phase
SHORT_DD_JOBS = 2000  # the short DD phase lasts min(D, SHORT_DD_JOBS) jobs

# Held command kinds of the history word
HELD_RESTART, HELD_FULL, HELD_TRACK_ON, HELD_TRACK_OFF = range(4)


def recovery_cfg(settle=0, dwell=0, timeout=0, freq_step=0):
    """The controller's fields of the DWELL, TIMEOUT and FREQ_STEP words."""
    return {"settle": settle & 0xFFFF, "dwell": dwell & 0xFFFF,
            "first_timeout": timeout & 0xFFFFF, "max_doublings": (timeout >> 24) & 0xF,
            "max_failures": (timeout >> 28) & 0xF, "freq_step": freq_step & 0xFFFFFFFF}


def mma_jobs(eq_phase, mod):
    """Length M of the multimodulus phase in TRACK jobs, None where it never runs."""
    field = (eq_phase >> 28) & 0xF
    if mod != MMA_MOD or field == MMA_OFF:
        return None
    return MMA_UNIT * (field or MMA_DEFAULT)


def phase_lengths(eq_phase, mod):
    """GATED and DWELL of the EQ_PHASE word, with a field of 0 taking the modulation's default."""
    gated = eq_phase & 0xFFF or GATED_DEFAULT[mod]
    dwell = (eq_phase >> 12) & 0xFFF or DWELL_DEFAULT[mod]
    return gated, dwell


def search_offset(position, step, linear=False):
    """Offset of attempt position p in the sequence 0, +df, -df, +2df, -2df, +4df, -4df, or
    with linear 0, +df, -df, +2df, -2df, +3df, -3df."""
    if position == 0:
        return 0
    if linear:
        magnitude = min(step * ((position + 1) // 2), TIMER_MAX)
    else:
        magnitude = min(step << ((position - 1) // 2), TIMER_MAX)
    return magnitude if position % 2 else -magnitude


class Recovery:
    """One channel's recovery controller, one decision per symbol job."""

    def __init__(self):
        self.relocks = 0
        self.restarts = 0
        self.added = False  # the present job is an add
        self.cross_mod = False  # the present job's modulation is a cross constellation
        self.loop_second = False  # and one whose second R3 window can start on the loop
        self.reset()

    def reset(self, keep_counters=False):
        relocks, restarts = self.relocks, self.restarts

        # Control word
        self.state = ST_INIT
        self.qualified = False
        self.load = False
        self.centre = 0
        self.tau_default = False
        self.kept = False  # lock qualified since the equalizer's last reset or failed attempt
        self.eq_phase = DD_GATED  # used in TRACK
        self.phase_count = 0  # TRACK jobs in the present equalizer phase

        # History word
        self.count = 0  # settle, steady or dwell count of the present state
        self.ref = 0
        self.average = 0  # leaky average of LOOP_FREQ in ACQ and NARROW
        self.coarse = 0  # COARSE_FREQ of the last SETTLE job
        self.r3_average = 0  # leaky average of R3_FREQ
        self.r3_running = False  # from the first ACQ job on, before it the average is R3_FREQ
        self.timer = 0
        self.timeout = 0
        self.doublings = 0
        self.attempts = 0
        self.position = 0
        self.negative = False  # sign and magnitude of the present search offset
        self.magnitude = 0
        self.pending = LOAD_KEEP
        self.gap = False
        self.full = False
        self.merge = 0  # jobs left in which a level step joins the last loss of lock
        self.doubled = False  # that loss of lock doubled the timeout
        self.pin_run = 0  # jobs in a row with the carrier's pinned flag
        self.relocks = relocks if keep_counters else 0
        self.restarts = restarts if keep_counters else 0

        # Command spacing, kept like the counters
        if not keep_counters:
            self.sent = False
            self.landing = 0
            self.held = None

    def control(self, reinit=False, restart_flag=False, parity=False):
        """The job's control, from the state its channel's previous job left.

        A control word with bad parity gives INIT control for this job.
        """
        self.added = reinit and not restart_flag
        if reinit:
            self.reset(keep_counters=restart_flag)
        if parity:
            gear, eq_mode, freeze = CONTROL[ST_INIT]
            return {"state": ST_INIT, "qualified": False, "gear": gear, "eq_mode": eq_mode,
                    "freeze": freeze, "centre_load": False, "centre": 0, "tau_default": False}
        gear, eq_mode, freeze = CONTROL[self.state]
        if self.kept and self.state in KEPT_FREEZE:
            eq_mode = EQ_FREEZE
        if self.state == ST_TRACK and self.eq_phase == DD_HANDOVER:
            # The equalizer goes on as in NARROW
            gear = GEAR_HANDOVER
            eq_mode = EQ_FREEZE if self.kept else EQ_CMA
        elif self.state == ST_TRACK:
            eq_mode = PHASE_MODE[self.eq_phase]
        return {"state": self.state, "qualified": self.qualified, "gear": gear,
                "eq_mode": eq_mode, "freeze": freeze, "centre_load": self.load,
                "centre": self.centre, "tau_default": self.tau_default}

    def converged(self, eq_phase, mod):
        """The equalizer of this TRACK job has kept taps or runs the last phase of its sequence."""
        if self.eq_phase == DD_HANDOVER:
            return False
        if self.kept:
            return True
        if self.eq_phase == DD_FINE:
            return True
        return self.eq_phase in DD_PHASES and phase_lengths(eq_phase, mod)[1] == PHASE_OFF

    # NEXT-STATE HELPERS

    def enter_settle(self, load=None, relock=True):
        """SETTLE with the frequency kept (load None) or a new centre load pending.

        A kept entry leaves a load that is still pending in place, so a SETTLE
        that passes through HOLD or a sample-side RESTART before ACQ still
        loads the centre its attempt was given.
        """
        if relock and (self.state in (ST_ACQ, ST_NARROW, ST_TRACK, ST_HOLD) or
                       (self.state == ST_RESTART and not self.full)):
            self.relocks = min(self.relocks + 1, COUNT_MAX)
        self.entered = True
        if load is not None:
            self.pending = load
        return ST_SETTLE

    def restart(self, full):
        """A restart request. A held full restart keeps the wait a full one."""
        self.full = full or self.held == HELD_FULL
        return HELD_FULL if full else HELD_RESTART

    def space(self, pair, request, nxt):
        """Holds a request until the previous command's pair is processed. Returns the command sent.

        A pair with the restart flag drops a held restart, since the sample side
        has just restarted and cleared its tracking bit, and a held track on
        unless the next state nxt is TRACK. It keeps a held track off.
        """
        if self.sent and pair["icount"] == self.landing:
            self.sent = False
        if pair.get("restart") and (self.held in (HELD_RESTART, HELD_FULL) or
                                    (self.held == HELD_TRACK_ON and nxt != ST_TRACK)):
            self.held = None

        # Merge with the held command
        if request is None:
            pass
        elif self.held is None:
            self.held = request
        elif request in (HELD_RESTART, HELD_FULL):
            self.held = HELD_FULL if HELD_FULL in (request, self.held) else HELD_RESTART
        elif self.held in (HELD_TRACK_ON, HELD_TRACK_OFF):
            self.held = request

        if self.sent or self.held is None:
            return None
        kind = {HELD_RESTART: CMD_RESTART, HELD_FULL: CMD_RESTART, HELD_TRACK_ON: CMD_TRACK_ON,
                HELD_TRACK_OFF: CMD_TRACK_OFF}[self.held]
        command = sample_command(kind, pair, self.held == HELD_FULL)
        self.sent = True
        self.landing = command["count"]
        self.held = None
        return command

    def failed(self, pair, cfg, events, alias=False, direct=False):
        """A failed attempt: the next offset and a doubled timeout, or escalation.

        alias is the centre load that replaces the next offset (LOAD_COARSE,
        LOAD_RESOLVED or LOAD_HOLD), with the search kept in its place. direct
        takes a window that missed the carrier straight to ACQ at the next offset. On a
        cross constellation both offsets of magnitude df are replaced by
        R3_FREQ, and the magnitude grows by df instead of doubling, except that a missed
        window at +df on 32- and 128-QAM centres the next one on LOOP_FREQ.
        """
        self.attempts = min(self.attempts + 1, ATTEMPT_MAX)
        doubled = self.doublings < cfg["max_doublings"]
        if doubled:
            self.timeout = min(2 * self.timeout, TIMER_MAX)
            self.doublings += 1
        escalate = bool(cfg["max_failures"]) and self.attempts >= cfg["max_failures"]
        self.failure = (escalate, doubled, bool(alias))
        if escalate:
            events.add("RESTART")
            self.restarts = min(self.restarts + 1, COUNT_MAX)
            return ST_RESTART, self.restart(True)
        if alias:
            return self.enter_settle(alias), None

        # The magnitude grows from one positive offset to the next
        self.position += 1
        first = not self.magnitude or (self.magnitude == cfg["freq_step"] and not self.negative)
        load = LOAD_R3 if self.cross_mod and first else LOAD_STEP
        # A missed first R3 window on 32- or 128-QAM leaves the loop pulling in, so the second
        # starts where it is
        if direct and load == LOAD_R3 and self.magnitude and self.loop_second:
            load = LOAD_LOOP
        if not self.magnitude:
            self.magnitude, self.negative = cfg["freq_step"], False
        elif self.negative:
            grown = self.magnitude + cfg["freq_step"] if self.cross_mod else 2 * self.magnitude
            self.magnitude, self.negative = min(grown, TIMER_MAX), False
        else:
            self.negative = True
        if direct:
            # The equalizer and the coarse estimate have had their SETTLE
            self.entered = True
            self.pending = load
            return ST_ACQ, None
        return self.enter_settle(load), None

    def undo_failure(self, cfg):
        """Takes back the failed attempt of a loss of lock that a level step joins.

        The magnitude goes back by df on a cross constellation and is halved on
        the others, exact unless it saturated.
        """
        self.attempts = max(self.attempts - 1, 0)
        self.position = max(self.position - 1, 0)
        if self.negative:
            self.negative = False
        elif self.cross_mod:
            self.negative = True
            self.magnitude = max(self.magnitude - cfg["freq_step"], 0)
        else:
            self.negative = True
            self.magnitude = 0 if self.magnitude == cfg["freq_step"] else self.magnitude >> 1
        if self.doubled:
            self.doublings = max(self.doublings - 1, 0)
            self.timeout >>= 1
        self.pending = LOAD_KEEP
        self.merge = 0

    # DECISION

    def decide(self, pair, inputs, cfg, eq_phase=0, mod=0):
        """Next state and the record bits of one job.

        pair holds icount and the OR of both interpolants' gap, los, sparity
        flags, and the mid interpolant's restart flag. inputs holds the
        events and frequencies of the other units for this job. eq_phase is
        the EQ_PHASE register and mod the channel's modulation.
        """
        # Own context parity, each word read as its reset values
        control_word = (self.qualified, self.load, self.centre, self.tau_default)
        if inputs.get("control_parity"):
            control_word = (False, False, 0, False)
            self.kept = False
        if inputs.get("history_parity"):
            # The command fields read as a command just sent, which outlasts any earlier one
            self.reset()
            self.sent = True
            self.landing = (pair["icount"] + RESTART_LEAD) % ICOUNT_MOD
        self.qualified, self.load, self.centre, self.tau_default = control_word
        own_parity = inputs.get("control_parity") or inputs.get("history_parity")
        if own_parity:
            inputs = dict(inputs, symbol_parity=True)

        state = self.state
        self.cross_mod = mod in CROSS
        self.loop_second = mod in LOOP_SECOND
        self.entered = False
        self.failure = None
        merge = self.merge
        self.merge = max(self.merge - 1, 0)
        step = bool(pair.get("step"))
        events = set()
        before = state
        dwell = max(cfg["dwell"], 1)
        qualify_dwell = max(dwell, QUALIFY_FLOOR)
        settle = max(cfg["settle"], 1)
        mer_ok, mer_loss = inputs["mer_ok"], inputs["mer_loss"]
        unqualified_search = state in (ST_ACQ, ST_NARROW) or (state == ST_TRACK and not self.qualified)
        # A cross constellation that fails in TRACK before qualification goes back to the
        # resolved frequency of its lock, and the search keeps its place
        track_load = mod in CROSS and state == ST_TRACK and not self.qualified and LOAD_RESOLVED
        # A square constellation whose TRACK began in the gated phase keeps the loop's own
        # frequency after such a failure, and the search keeps its place
        gated_start = not self.kept and phase_lengths(eq_phase, mod)[0] != PHASE_OFF
        if mod not in CROSS and state == ST_TRACK and not self.qualified and gated_start:
            track_load = LOAD_HOLD

        # Events raised on the job, whatever decides the next state
        if inputs["symbol_parity"]:
            events.add("SYMBOL_PARITY")
        if pair["sparity"]:
            events.add("SAMPLE_PARITY")
        if inputs["runaway"] and state != ST_RESTART:
            events.add("RUNAWAY")
        if pair["gap"]:
            events.add("OVERFLOW")
        if step:
            events.add("LEVEL_STEP")
        if inputs["starvation"]:
            events.add("STARVATION")
        if inputs["diverge"]:
            events.add("DIVERGENCE")
        # Random decisions on a dense constellation read a MER close to MER_LOSS, so the gated
        # phase leaves the loss of lock to the lock detector
        gated_job = state == ST_TRACK and self.eq_phase in (DD_GATED, DD_HANDOVER, DD_MMA,
                                                           DD_GATED_DFE)
        lost = (mer_loss and not gated_job) or inputs["lock_fail"]
        if state == ST_TRACK and lost:
            events.add("LOSS_OF_LOCK")
        if state in (ST_NARROW, ST_TRACK) and inputs["false_lock"]:
            events.add("FALSE_LOCK")
        if state == ST_TRACK:
            for name in ("PHASE_HIT", "CYCLE_SLIP", "QUAD_JUMP"):
                if inputs[name.lower()]:
                    events.add(name)

        # Counts of the present state
        waited = self.count
        if state == ST_SETTLE:
            self.count = min(self.count + 1, COUNT_MAX)
        elif state == ST_ACQ:
            # Judged on the average before this job, which the first ACQ job starts
            loop_freq = wrap(inputs["loop_freq"], 32)
            base = self.average if self.count else loop_freq
            shift, band = (AVERAGE_SHIFT, STEADY) if mod in CROSS else (0, SQUARE_STEADY)
            move = wrap(loop_freq - self.average, 32) >> shift if self.count else 0
            steady = -band <= wrap(self.average - self.ref, 32) < band
            self.average = wrap(base + move, 32)
            if self.count and steady:
                self.count = min(self.count + 1, COUNT_MAX)
            else:
                self.ref = base
                self.count = 1
        elif state == ST_NARROW:
            self.count = min(self.count + 1, COUNT_MAX)
        elif state == ST_TRACK:
            self.count = min(self.count + 1, COUNT_MAX) if mer_ok else 0
        if state == ST_NARROW:
            move = wrap(inputs["loop_freq"] - self.average, 32) >> NARROW_SHIFT
            self.average = wrap(self.average + move, 32)
        elif state == ST_RESTART:
            self.count = min(self.count + 1, COUNT_MAX)
        # A multimodulus job leaves the timer as it is, but a timer already run out still acts
        expired = False
        if unqualified_search and self.timeout:
            if not (state == ST_TRACK and self.eq_phase == DD_MMA):
                self.timer = min(self.timer + 1, TIMER_MAX)
            expired = self.timer >= self.timeout
        if state == ST_SETTLE:
            self.coarse = inputs["coarse_freq"]

        # R3 windows of 512-QAM take the average as this job read it
        r3_freq = inputs.get("r3_freq")
        r3_centre = r3_freq
        if r3_freq is not None:
            if mod in R3_AVERAGE and self.r3_running:
                r3_centre = self.r3_average
            if self.r3_running:
                move = wrap(r3_freq - self.r3_average, 32) >> R3_AVERAGE_SHIFT
                self.r3_average = wrap(self.r3_average + move, 32)
            else:
                self.r3_average = wrap(r3_freq, 32)
                self.r3_running = state == ST_ACQ

        # The carrier's integrator held at its window edge for PIN_RUN jobs, judged in ACQ at
        # diagonal lock, in NARROW and TRACK, and the applied frequency beyond the limit in
        # qualified TRACK. One clamp sets the flag for 255 jobs.
        flagged = bool(inputs.get("pinned", False))
        held = flagged and self.pin_run == PIN_RUN - 1
        self.pin_run = min(self.pin_run + 1, PIN_RUN - 1) if flagged else 0
        overdue = state == ST_ACQ and self.timer >= dwell << KEPT_ACQ_SHIFT
        # A first window of 32- or 128-QAM whose loop has left the coarse estimate by more than
        # FREQ_STEP and holds steady, clear of the window edge, can have reached the carrier on
        # its last jobs, so it runs on. Only such a window is still in ACQ past the bound.
        closing = False
        if overdue and mod in LOOP_SECOND and not self.magnitude:
            bound = dwell << KEPT_ACQ_SHIFT
            if self.timer > bound:
                closing = self.timer < bound + (dwell << CLOSING_EXTEND_SHIFT)
            else:
                apart = wrap(self.coarse - inputs["loop_freq"], 32)
                far = not -cfg["freq_step"] <= apart <= cfg["freq_step"]
                closing = far and waited >= CLOSING_STEADY and not flagged
        pinned = held and (
            state in (ST_NARROW, ST_TRACK) or (state == ST_ACQ and self.count >= dwell))
        edge = pinned or (state == ST_TRACK and self.qualified and inputs.get("beyond", False))

        # A first window of a square constellation whose estimate has moved since SETTLE
        moved = wrap(inputs["coarse_freq"] - self.coarse, 32)
        recentre_due = (state == ST_ACQ and mod not in CROSS and not self.kept and
                        not self.magnitude and self.timeout and
                        self.timer == max(dwell << KEPT_ACQ_SHIFT, RECENTRE_FLOOR) and
                        not -2 * cfg["freq_step"] <= moved <= 2 * cfg["freq_step"])

        # Next state, first applicable row
        request = None
        qualify = False
        kept_retry = False
        recentre = False
        nxt = state
        if inputs["symbol_parity"]:
            if not (state == ST_RESTART and self.full):
                nxt, request = ST_RESTART, self.restart(True)
                self.entered = True
        elif state == ST_RESTART and pair["restart"]:
            nxt = ST_INIT if self.full else self.enter_settle()
        elif state == ST_RESTART and waited >= RESTART_WAIT:
            request = self.restart(self.full)
            self.entered = True
        elif state != ST_RESTART and (pair["sparity"] or inputs["runaway"]):
            nxt, request = ST_RESTART, self.restart(False)
        elif state == ST_HOLD and not pair["los"]:
            nxt = self.enter_settle()
        elif state not in (ST_HOLD, ST_RESTART) and pair["los"]:
            events.add("LOS")
            self.gap = True
            nxt = ST_HOLD
        elif state not in (ST_HOLD, ST_RESTART) and pair["gap"]:
            self.gap = True
            nxt = self.enter_settle()
        elif state == ST_INIT:
            self.position = 0
            self.negative, self.magnitude = False, 0
            self.timeout = cfg["first_timeout"]
            self.doublings = 0
            self.tau_default = False
            nxt = self.enter_settle(LOAD_STEP)
        elif state in (ST_SETTLE, ST_ACQ, ST_NARROW, ST_TRACK) and inputs["diverge"]:
            nxt = self.enter_settle()
        elif state in (ST_SETTLE, ST_ACQ, ST_NARROW, ST_TRACK) and step:
            if merge:
                self.undo_failure(cfg)
            nxt = self.enter_settle(relock=not merge)
        elif state == ST_SETTLE and self.count >= settle:
            nxt = ST_ACQ
        elif state == ST_TRACK and inputs["phase_hit"]:
            nxt = self.enter_settle()
        elif state in (ST_ACQ, ST_NARROW) and inputs["starvation"]:
            self.tau_default = True
            nxt, request = self.failed(pair, cfg, events)
        elif state in (ST_NARROW, ST_TRACK) and inputs["false_lock"]:
            nxt, request = self.failed(pair, cfg, events, alias=track_load)
        elif state == ST_TRACK and lost:
            nxt, request = self.failed(pair, cfg, events, alias=track_load)
        elif edge:
            # A window that missed the carrier moves on, a lock beyond the limit goes back to the
            # coarse estimate
            events.add("ALIAS")
            nxt, request = self.failed(pair, cfg, events, alias=not pinned and LOAD_COARSE,
                                       direct=pinned and state == ST_ACQ)
        elif state == ST_NARROW and inputs["lock_fail"] and (mod in CROSS or
                                                             self.count >= NARROW_JOBS):
            # A diagonal lock off the carrier, which would otherwise wait for the timeout. A
            # square constellation gets four windows.
            nxt, request = self.failed(pair, cfg, events)
        elif state == ST_ACQ and self.count >= dwell:
            nxt = ST_NARROW
        elif state == ST_NARROW and inputs["lock_pass"]:
            nxt = ST_TRACK
        elif state == ST_TRACK and not self.qualified and self.count >= qualify_dwell and \
                self.converged(eq_phase, mod):
            if inputs["alias"]:
                events.add("ALIAS")
                nxt, request = self.failed(pair, cfg, events,
                                           alias=LOAD_RESOLVED if mod in CROSS else LOAD_COARSE)
            else:
                qualify = True
        elif expired:
            nxt, request = self.failed(pair, cfg, events, alias=track_load)
        elif overdue and self.kept:
            # Not a failed attempt, the same attempt starts again with CMA
            kept_retry = True
            nxt = self.enter_settle()
        elif overdue and mod in CROSS and not closing:
            # A window that missed the carrier, next search offset
            nxt, request = self.failed(pair, cfg, events, direct=True)
        elif recentre_due:
            # Not a failed attempt, the timer runs on
            recentre = True

        # A restart clears the sample side's tracking bit, so it stands for track off, and a
        # flagged pair that leaves the channel in TRACK has cleared it too
        if request is None and (before == ST_TRACK) != (nxt == ST_TRACK):
            request = HELD_TRACK_ON if nxt == ST_TRACK else HELD_TRACK_OFF
        elif request is None and nxt == ST_TRACK and pair.get("restart"):
            request = HELD_TRACK_ON
        command = self.space(pair, request, nxt)

        # Loss of lock that a level step may still join, unless the search kept its place
        if self.failure is not None:
            escalated, doubled, kept_place = self.failure
            moved = not (escalated or kept_place)
            self.merge = MERGE_WINDOW if moved and "LOSS_OF_LOCK" in events else 0
            self.doubled = doubled

        # The equalizer's DD taps are kept from a qualified lock until it resets itself, or
        # until an attempt that ran with them fails before qualification
        if qualify:
            self.kept = True
        if inputs["diverge"]:
            self.kept = False
        if self.failure is not None and unqualified_search:
            self.kept = False
        if kept_retry:
            self.kept = False

        if qualify:
            events.add("LOCK")
            self.merge = 0
            self.qualified = True
            self.gap = False
            self.attempts = 0
            self.timeout = cfg["first_timeout"]
            self.doublings = 0
            self.position = 0
            self.negative, self.magnitude = False, 0

        # Equalizer phase of the next job, which the TRACK entry takes from the kept bit. The
        # gated phase runs on past its length until the decisions are right.
        gated, phase_dwell = phase_lengths(eq_phase, mod)
        first_phase = DD_FULL if self.kept or gated == PHASE_OFF else DD_GATED
        multimodulus = mma_jobs(eq_phase, mod)
        if nxt == ST_TRACK and before != ST_TRACK:
            self.eq_phase = DD_HANDOVER if mod in TRACK_CENTRE else first_phase
            if self.eq_phase == DD_GATED and multimodulus and inputs.get("mma_select"):
                self.eq_phase = DD_MMA
            self.phase_count = 0
        elif nxt == ST_TRACK:
            counted = self.phase_count + 1
            self.phase_count = min(counted, COUNT_MAX)
            right = mer_ok and waited + 1 >= dwell
            if self.eq_phase == DD_HANDOVER and self.phase_count >= HANDOVER_JOBS:
                # DD qualifies on its own MER, not on that of the NARROW detector before it
                self.eq_phase, self.phase_count, self.count = first_phase, 0, 0
            elif self.eq_phase == DD_MMA and self.phase_count >= multimodulus:
                self.eq_phase, self.phase_count = DD_GATED_DFE, 0
            elif self.eq_phase in GATED_PHASES and self.phase_count >= 16 * gated and (
                    right or counted >= (16 * gated) << GATED_LIMIT_SHIFT):
                after = DD_SHORT if self.eq_phase == DD_GATED_DFE else DD_FULL
                self.eq_phase, self.phase_count = after, 0
            elif self.eq_phase in DD_PHASES and phase_dwell != PHASE_OFF:
                length = 16 * phase_dwell
                if self.eq_phase == DD_SHORT:
                    length = min(length, SHORT_DD_JOBS)
                if self.phase_count >= length:
                    self.eq_phase = DD_FINE

        # Control of the next job
        self.load = False
        if nxt == ST_ACQ and (before == ST_SETTLE or self.entered):
            self.timer = 0
            apart = wrap(self.coarse - inputs["loop_freq"], 32)
            stale = not -cfg["freq_step"] <= apart <= cfg["freq_step"]
            if self.pending in (LOAD_R3, LOAD_LOOP) and r3_freq is None:
                # A carrier without R3_FREQ leaves the first offsets in place
                self.pending = LOAD_STEP
            # A held frequency skips the stale check too
            if self.pending != LOAD_HOLD and (self.pending != LOAD_KEEP or stale):
                base = self.coarse
                if self.pending == LOAD_RESOLVED:
                    base = inputs["resolved_freq"]
                elif self.pending == LOAD_R3:
                    base = r3_centre
                elif self.pending == LOAD_LOOP:
                    base = inputs["loop_freq"]
                offset = 0
                if self.pending == LOAD_STEP:
                    magnitude = self.magnitude
                    if mod in OFFSET_BEHIND:
                        # The windows at +-df follow the R3 windows
                        magnitude = max(magnitude - cfg["freq_step"], 0)
                    offset = -magnitude if self.negative else magnitude
                self.load = True
                self.centre = wrap(base + offset, 32)
            self.pending = LOAD_KEEP
        if nxt == ST_TRACK and before == ST_NARROW and mod in TRACK_CENTRE:
            self.load = True
            self.centre = self.average
        if recentre:
            self.coarse = inputs["coarse_freq"]
            self.load = True
            self.centre = wrap(self.coarse, 32)
        if nxt != ST_TRACK:
            self.qualified = False
        if nxt == ST_INIT:
            self.reset(keep_counters=True)
        elif nxt != before or self.entered or recentre:
            self.count = 0
        self.state = nxt

        # Record bits, with the held records of a restarted channel's old life invalid
        blocking = events - {"LOCK"}
        return {"valid": nxt == ST_TRACK and self.qualified and not blocking,
                "gap": self.gap, "carrier_lock": before in (ST_NARROW, ST_TRACK),
                "invalidate": bool(blocking) or self.added, "events": events, "command": command,
                "request": request,
                "state": nxt, "attempts": self.attempts, "relocks": self.relocks,
                "restarts": self.restarts, "los": bool(pair["los"]), "recentre": recentre}


def sample_command(kind, pair, full=False):
    return {"kind": kind, "count": (pair["icount"] + RESTART_LEAD) % ICOUNT_MOD, "full": full}


def event_word(events):
    return sum(1 << EVENT_BIT[name] for name in events)
