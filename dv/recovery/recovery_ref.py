"""Job-level reference of the recovery controller, one object per channel."""

INIT, SETTLE, ACQ, NARROW, TRACK, HOLD, RESTART = range(7)
STATE_NAMES = ["INIT", "SETTLE", "ACQ", "NARROW", "TRACK", "HOLD", "RESTART"]
GEAR_ACQ, GEAR_NARROW, GEAR_TRACK, GEAR_HANDOVER = range(4)
EQ_FREEZE, EQ_CMA, EQ_DD, EQ_GATED, EQ_FINE, EQ_MMA, EQ_GATED_DFE = range(7)
DD_GATED, DD_FULL, DD_FINE, DD_HANDOVER, DD_MMA, DD_GATED_DFE, DD_SHORT = range(7)  # TRACK phase
PHASE_OFF = 0xFFF
MMA_OFF = 15
MMA_DEFAULT = 8  # EQ_PHASE.MMA of 1024-QAM, the only modulation that runs the phase
MMA_UNIT = 2000  # TRACK jobs per unit of EQ_PHASE.MMA
SHORT_DD_JOBS = 2000  # most jobs of full DD after the gated phase with the DFE
LOAD_KEEP, LOAD_STEP, LOAD_COARSE, LOAD_RESOLVED, LOAD_R3, LOAD_HOLD = range(6)
CROSS = (2, 4, 6)  # 32-, 128- and 512-QAM
TRACK_ON, TRACK_OFF = 1, 2  # kinds of the sample-side tracking command
REQ_RESTART, REQ_FULL, REQ_TRACK_ON, REQ_TRACK_OFF = range(4)  # kinds of a held command

(EVT_LOCK, EVT_LOSS_OF_LOCK, EVT_FALSE_LOCK, EVT_PHASE_HIT, EVT_LOS, EVT_OVERFLOW, EVT_ALIAS,
 EVT_STARVATION, EVT_DIVERGENCE, EVT_RUNAWAY, EVT_SAMPLE_PARITY, EVT_SYMBOL_PARITY,
 EVT_RESTART, EVT_CYCLE_SLIP, EVT_QUAD_JUMP, EVT_LEVEL_STEP) = range(16)
NUM_EVT = 16

MASK32 = (1 << 32) - 1
STEADY_BAND = 1 << 21  # on the average of LOOP_FREQ
AVERAGE_SHIFT = 6
NARROW_SHIFT = 10  # the average of LOOP_FREQ in NARROW
TRACK_CENTRE = (4, 6)  # 128- and 512-QAM enter TRACK on that average, through the hand-over
HANDOVER_JOBS = 1024
QUALIFY_FLOOR = 1024  # least TRACK dwell of a lock
OFFSET_BEHIND = (6,)  # 512-QAM offsets are one FREQ_STEP short of the magnitude
R3_AVERAGE = (6,)  # 512-QAM centres its R3 windows on the average of R3_FREQ
R3_AVERAGE_SHIFT = 12
SQUARE_STEADY_BAND = 1 << 22  # square constellations, whose average is the raw LOOP_FREQ
RESTART_LEAD = 16
RESTART_TIMEOUT = 64
MERGE_WINDOW = 64
KEPT_ACQ_SHIFT = 2  # kept taps get 4 x DWELL ACQ jobs
RECENTRE_FLOOR = 4096  # least ACQ jobs before a first square window is re-centred
CLOSING_STEADY = 64  # steady jobs of a first window of 32- or 128-QAM whose loop is closing
CLOSING_EXTEND_SHIFT = 1  # and it runs on past the bound for 2 x DWELL jobs
NARROW_JOBS = 4096  # a square constellation's fourth failed lock window ends the attempt
PIN_RUN = 512  # the pinned flag is acted on from its 512th job in a row
GATED_LIMIT_SHIFT = 3  # the gated phase lasts at most 8 times its length

# EQ_PHASE defaults by modulation, units of 16 symbols
GATED_DEFAULT = [PHASE_OFF] * 7 + [125]
DWELL_DEFAULT = [PHASE_OFF] * 7 + [375]

CONTROL_RESET = dict(state=INIT, qualified=0, centre_load=0, centre=0, tau_default=0, eq_kept=0,
                     eq_phase=DD_GATED)
HISTORY_FIELDS = ("state", "qualified", "gap", "full", "tau_default", "load", "count",
                  "remaining", "limit", "doublings", "attempts", "relocks", "restarts",
                  "magnitude", "negative", "average", "anchor", "coarse", "sent", "landing",
                  "held", "held_kind", "eq_kept", "merge", "doubled", "eq_phase", "phase_count",
                  "pin_run", "r3_average", "r3_running")


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def signed_offset(word, cfg):
    """Search offset of a word's magnitude and sign. On 512-QAM it falls one FREQ_STEP short of
    the magnitude, so the windows at +-df come after the two R3 windows."""
    magnitude = word["magnitude"]
    if cfg["modulation"] in OFFSET_BEHIND:
        magnitude = max(magnitude - cfg["freq_step"], 0)
    return -magnitude if word["negative"] else magnitude


def control_of(word):
    """Gear, equalizer mode and freeze follow from the state, and the equalizer of SETTLE, ACQ
    and NARROW from the kept bit too."""
    state = word["state"] if word["state"] <= RESTART else INIT
    blind = EQ_FREEZE if word["eq_kept"] else EQ_CMA
    gear, eq_mode, freeze = {
        SETTLE: (GEAR_ACQ, blind, 1),
        ACQ: (GEAR_ACQ, blind, 0),
        NARROW: (GEAR_NARROW, blind, 0),
        TRACK: (GEAR_TRACK, {DD_GATED: EQ_GATED, DD_FINE: EQ_FINE, DD_MMA: EQ_MMA,
                             DD_GATED_DFE: EQ_GATED_DFE}.get(word["eq_phase"], EQ_DD), 0),
        HOLD: (GEAR_ACQ, EQ_FREEZE, 1),
        RESTART: (GEAR_ACQ, EQ_FREEZE, 1),
    }.get(state, (GEAR_ACQ, EQ_CMA, 1))
    # The hand-over keeps the equalizer of NARROW
    if state == TRACK and word["eq_phase"] == DD_HANDOVER:
        gear, eq_mode = GEAR_HANDOVER, blind
    return dict(state=state, qualified=word["qualified"], gear=gear, eq_mode=eq_mode,
                freeze=freeze, centre_load=word["centre_load"], centre=word["centre"] & MASK32,
                tau_default=word["tau_default"])


def init_history(cfg, kept=None):
    history = {name: 0 for name in HISTORY_FIELDS}
    history["limit"] = cfg["timeout"]
    history["load"] = LOAD_STEP
    if kept is not None:
        for name in ("relocks", "restarts", "sent", "landing", "held", "held_kind"):
            history[name] = kept[name]
    return history


class Channel:
    """Both context words of one channel, with the parity state of each."""

    def __init__(self, floor=QUALIFY_FLOOR):
        self.floor = floor
        self.control = None  # never written, random in the RAM
        self.history = None
        self.control_bad = True
        self.history_bad = True
        self.pinned_failures = 0  # coverage of the pinned verdict

    def job(self, job):
        """Runs one job. Returns the job's control and its outputs at the decision."""
        cfg = job["cfg"]
        reinit = job["reinit"]
        flagged = job["restart"]

        # Control word at issue
        if reinit or self.control_bad:
            control = control_of(CONTROL_RESET)
        else:
            control = control_of(self.control)
        control_err = self.control_bad and not reinit

        # History word and its reset values
        history_err = self.history_bad and not reinit
        add = reinit and not flagged
        raw = self.history
        raw_state = raw["state"] if raw is not None else INIT
        if not reinit and not self.history_bad and INIT < raw_state <= RESTART:
            h = dict(raw)
        else:
            kept = raw if (not self.history_bad and not add) else None
            h = init_history(cfg, kept)
            if self.history_bad and not add:
                # Read as a command sent by this job, no earlier one can land later
                h.update(sent=1, landing=(job["icount"] + RESTART_LEAD) & 0xFF)
        symbol_parity = control_err or history_err or job["eq_parity"] or job["car_parity"] \
            or job["mon_parity"]

        state = h["state"]
        in_loop = state in (ACQ, NARROW, TRACK)
        timed = in_loop and not h["qualified"]
        dwell = max(cfg["dwell"], 1)
        settle = max(cfg["settle"], 1)
        count_inc = min(h["count"] + 1, 0xFFFF)
        drift = signed32(h["average"] - h["anchor"])
        on_cross = cfg["modulation"] in CROSS
        band = STEADY_BAND if on_cross else SQUARE_STEADY_BAND
        steady = h["count"] != 0 and -band <= drift < band
        start = h["count"] == 0 and state != NARROW  # the first ACQ job
        base = job["loop_freq"] & MASK32 if start else h["average"]
        shift = NARROW_SHIFT if state == NARROW else AVERAGE_SHIFT if on_cross else 0
        move = 0 if start else signed32(job["loop_freq"] - h["average"]) >> shift
        apart = signed32(job["coarse_freq"] - job["loop_freq"])
        # The R3 average follows R3_FREQ up to the first ACQ job and then moves 1/4096 of the way
        r3_centre = job["r3_freq"] & MASK32
        if h["r3_running"]:
            r3_move = signed32(job["r3_freq"] - h["r3_average"]) >> R3_AVERAGE_SHIFT
            r3_average = (h["r3_average"] + r3_move) & MASK32
            if cfg["modulation"] in R3_AVERAGE:
                r3_centre = h["r3_average"]
        else:
            r3_average = job["r3_freq"] & MASK32
        stale = not -cfg["freq_step"] <= apart <= cfg["freq_step"]
        acq_done = (h["count"] + 1 >= dwell) if steady else dwell == 1
        mer_done = job["mer_ok"] and h["count"] + 1 >= dwell
        qualify_due = job["mer_ok"] and h["count"] + 1 >= max(dwell, self.floor)
        # Lock from CMA taps is qualified in the last equalizer phase only
        phase_dwell = cfg["eq_dwell"] or DWELL_DEFAULT[cfg["modulation"]]
        converged = h["eq_phase"] != DD_HANDOVER and (
            h["eq_kept"] or h["eq_phase"] == DD_FINE or
            (h["eq_phase"] in (DD_FULL, DD_SHORT) and phase_dwell == PHASE_OFF))
        settle_done = h["count"] + 1 >= settle
        narrow_over = h["count"] + 1 >= NARROW_JOBS
        restart_due = h["count"] >= RESTART_TIMEOUT - 1
        # The gated and multimodulus phases and the hand-over leave the loss of lock to the lock
        # detector
        gated_job = state == TRACK and h["eq_phase"] in (DD_GATED, DD_GATED_DFE, DD_MMA,
                                                         DD_HANDOVER)
        lock_lost = (job["mer_loss"] and not gated_job) or job["lock_fail"]
        expired = h["remaining"] == 1
        elapsed = (h["limit"] - h["remaining"]) & MASK32
        kept_overdue = elapsed >= (dwell << KEPT_ACQ_SHIFT) - 1
        # A first window of 32- or 128-QAM whose loop holds steady more than FREQ_STEP from the
        # coarse estimate, clear of the window edge, runs on past the bound
        closing_apart = signed32(h["coarse"] - job["loop_freq"])
        closing_far = not -cfg["freq_step"] <= closing_apart <= cfg["freq_step"]
        if elapsed >= dwell << KEPT_ACQ_SHIFT:
            closing_on = elapsed < (dwell << KEPT_ACQ_SHIFT) + (dwell << CLOSING_EXTEND_SHIFT) - 1
        else:
            closing_on = closing_far and h["count"] >= CLOSING_STEADY and not job["pinned"]
        closing = cfg["modulation"] in (2, 4) and h["magnitude"] == 0 and closing_on
        # A first window of a square constellation whose coarse estimate has moved by more than
        # 2 x FREQ_STEP since SETTLE starts again on it, once, on the job that completes
        # max(4 x DWELL, RECENTRE_FLOOR) jobs
        moved = signed32(job["coarse_freq"] - h["coarse"])
        recentre_due = cfg["modulation"] not in CROSS and h["magnitude"] == 0 and \
            elapsed == max(dwell << KEPT_ACQ_SHIFT, RECENTRE_FLOOR) - 1 and \
            not -2 * cfg["freq_step"] <= moved <= 2 * cfg["freq_step"]
        cross = cfg["modulation"] in CROSS
        # A cross constellation's failure in unqualified TRACK keeps the search in its place
        resolved = cross and state == TRACK and not h["qualified"]
        # A square constellation's failure in a TRACK that began in the gated phase keeps the
        # loop's frequency and the search's place
        gated_on = (cfg["eq_gated"] or GATED_DEFAULT[cfg["modulation"]]) != PHASE_OFF
        held = not cross and state == TRACK and not h["qualified"] and not h["eq_kept"] \
            and gated_on
        # R3_FREQ centres both windows of magnitude df
        r3_next = cross and (h["magnitude"] == 0 or
                             (h["magnitude"] == cfg["freq_step"] and not h["negative"]))
        escalate = cfg["max_failures"] != 0 and h["attempts"] + 1 >= cfg["max_failures"]

        events = [0] * NUM_EVT
        events[EVT_OVERFLOW] = job["gap"]
        events[EVT_LEVEL_STEP] = job["step"]
        events[EVT_SAMPLE_PARITY] = job["sparity"]
        events[EVT_SYMBOL_PARITY] = int(bool(symbol_parity))
        events[EVT_STARVATION] = job["starvation"]
        events[EVT_DIVERGENCE] = job["diverge"]
        events[EVT_RUNAWAY] = int(job["runaway"] and state != RESTART)
        events[EVT_LOSS_OF_LOCK] = int(state == TRACK and lock_lost)
        events[EVT_FALSE_LOCK] = int(state in (NARROW, TRACK) and job["false_lock"])
        events[EVT_PHASE_HIT] = int(state == TRACK and job["phase_hit"])
        events[EVT_CYCLE_SLIP] = int(state == TRACK and job["cycle_slip"])
        events[EVT_QUAD_JUMP] = int(state == TRACK and job["quad_jump"])

        failure_event = (state in (ACQ, NARROW) and job["starvation"]) \
            or (state in (NARROW, TRACK) and job["false_lock"]) \
            or (state == TRACK and lock_lost)
        pinned = job["pinned"] and h["pin_run"] == PIN_RUN - 1
        edge_pinned = pinned and (state in (NARROW, TRACK) or (state == ACQ and acq_done))
        edge_fault = edge_pinned or (state == TRACK and h["qualified"] and job["beyond"])

        nxt = state
        qualify = load_now = fail = fail_coarse = fail_resolved = fail_held = False
        relock = reenter = level_step = False
        kept_retry = direct = recentre = False
        command = command_full = False

        # Event table, first row that applies
        if symbol_parity:
            if not (state == RESTART and h["full"]):
                nxt, command, command_full, reenter = RESTART, True, True, True
        elif state == RESTART:
            if flagged:
                nxt = INIT if h["full"] else SETTLE
                relock = not h["full"]
            elif restart_due:
                reenter, command, command_full = True, True, bool(h["full"])
        elif job["sparity"] or job["runaway"]:
            nxt, command = RESTART, True
        elif state == HOLD:
            if not job["los"]:
                nxt, relock = SETTLE, True
        elif job["los"]:
            nxt = HOLD
            events[EVT_LOS] = 1
        elif job["gap"]:
            nxt, reenter, relock = SETTLE, True, in_loop
        elif state == INIT:
            nxt = SETTLE
        elif job["diverge"]:
            nxt, reenter, relock = SETTLE, True, in_loop
        elif job["step"]:
            nxt, reenter, level_step = SETTLE, True, True
            relock = in_loop and h["merge"] == 0
        elif state == SETTLE:
            if settle_done:
                nxt, load_now = ACQ, True
        elif state == TRACK and job["phase_hit"]:
            nxt, relock = SETTLE, True
        elif failure_event:
            fail = True
            fail_coarse = resolved or held
            fail_resolved, fail_held = resolved, held
        elif edge_fault:
            # A pinned window takes the next search offset, beyond the limit the coarse estimate
            events[EVT_ALIAS] = 1
            fail, fail_coarse = True, not edge_pinned
            direct = state == ACQ
            self.pinned_failures += edge_pinned
        elif state == NARROW and job["lock_fail"] and (cross or narrow_over):
            fail = True
        elif state == ACQ and acq_done:
            nxt = NARROW
        elif state == NARROW and job["lock_pass"]:
            nxt = TRACK
        elif state == TRACK and not h["qualified"] and qualify_due and converged:
            if job["alias"]:
                # A cross constellation goes back to the resolved frequency
                events[EVT_ALIAS] = 1
                fail = fail_coarse = True
                fail_resolved = cross
            else:
                qualify = True
                events[EVT_LOCK] = 1
        elif timed and expired:
            fail = True
            fail_coarse = resolved or held
            fail_resolved, fail_held = resolved, held
        elif state == ACQ and h["eq_kept"] and kept_overdue:
            nxt, relock, kept_retry = SETTLE, True, True
        elif state == ACQ and kept_overdue and cross and not closing:
            # A window that missed the carrier
            fail = direct = True
        elif state == ACQ and not h["eq_kept"] and recentre_due:
            recentre = reenter = True

        # A missed window goes straight to ACQ at the next offset, with no SETTLE and no relock
        next_window = fail and direct and not escalate
        if fail:
            relock = not escalate and not direct
            if escalate:
                nxt, command, command_full = RESTART, True, True
                events[EVT_RESTART] = 1
            elif direct:
                nxt, reenter = ACQ, True
            else:
                nxt = SETTLE

        # Next history word
        n = dict(h)
        n["state"] = nxt
        n["eq_kept"] = int((h["eq_kept"] or qualify) and not job["diverge"] and nxt != INIT and
                           not (fail and timed) and not kept_retry)
        n["merge"] = max(h["merge"] - 1, 0)
        n["pin_run"] = min(h["pin_run"] + 1, PIN_RUN - 1) if job["pinned"] else 0
        if level_step and h["merge"]:
            # Undo the loss of lock that the step joins
            n["merge"] = 0
            n["attempts"] = max(h["attempts"] - 1, 0)
            if h["negative"]:
                n["negative"] = 0
            elif cross:
                n["negative"] = 1
                n["magnitude"] = max(h["magnitude"] - cfg["freq_step"], 0)
            else:
                n["negative"] = 1
                n["magnitude"] = 0 if h["magnitude"] == cfg["freq_step"] else h["magnitude"] >> 1
            if h["doubled"]:
                n["doublings"] = max(h["doublings"] - 1, 0)
                n["limit"] = h["limit"] >> 1
            n["load"] = LOAD_KEEP
        if nxt != state or reenter:
            n["count"] = 0
        elif state in (SETTLE, RESTART):
            n["count"] = count_inc
        elif state == ACQ:
            n["count"] = count_inc if steady else 1
        elif state == NARROW:
            n["count"] = count_inc
        elif timed:
            n["count"] = count_inc if job["mer_ok"] else 0
        if state in (ACQ, NARROW):
            n["average"] = (base + move) & MASK32
        if state == ACQ and not steady:
            n["anchor"] = base
        if state == SETTLE or recentre:
            n["coarse"] = job["coarse_freq"] & MASK32
        n["r3_average"] = r3_average
        n["r3_running"] = int(h["r3_running"] or state == ACQ)
        # The multimodulus phase does not count
        if timed and h["remaining"] > 1 and not (state == TRACK and h["eq_phase"] == DD_MMA):
            n["remaining"] = h["remaining"] - 1
        if load_now:
            n["remaining"] = h["limit"]
            n["load"] = LOAD_KEEP
        # Sample-side tracking bit follows TRACK, a restart clears it itself
        request = None
        if command:
            request = REQ_FULL if command_full else REQ_RESTART
        elif nxt == TRACK and (state != TRACK or flagged):
            request = REQ_TRACK_ON
        elif state == TRACK and nxt != TRACK:
            request = REQ_TRACK_OFF

        # Command spacing, steps 1 to 4
        landed = h["sent"] and h["landing"] == job["icount"]
        held = h["held_kind"] if h["held"] else None
        # The flagged pair cleared the sample side's tracking bit too
        if flagged and (held in (REQ_RESTART, REQ_FULL) or
                        (held == REQ_TRACK_ON and nxt != TRACK)):
            held = None
        if request is None:
            pending = held
        elif held is None:
            pending = request
        elif request in (REQ_RESTART, REQ_FULL):
            pending = REQ_FULL if REQ_FULL in (request, held) else REQ_RESTART
        elif held in (REQ_RESTART, REQ_FULL):
            pending = held
        else:
            pending = request
        send = pending is not None and (not h["sent"] or landed)
        if command:
            n["full"] = int(pending == REQ_FULL)
        n["sent"] = int(send or (h["sent"] and not landed))
        n["held"] = int(pending is not None and not send)
        if pending is not None:
            n["held_kind"] = pending
        if send:
            n["landing"] = (job["icount"] + RESTART_LEAD) & 0xFF
        if nxt == HOLD or job["gap"]:
            n["gap"] = 1
        if relock:
            n["relocks"] = min(h["relocks"] + 1, 0xFFFF)
        if fail:
            moved = not escalate and not fail_coarse
            n["merge"] = MERGE_WINDOW if events[EVT_LOSS_OF_LOCK] and moved else 0
            n["doubled"] = int(h["doublings"] < cfg["max_doublings"])
            n["attempts"] = min(h["attempts"] + 1, 0xFF)
            if state != TRACK and job["starvation"]:
                n["tau_default"] = 1
            if escalate:
                n["restarts"] = min(h["restarts"] + 1, 0xFFFF)
            else:
                if h["doublings"] < cfg["max_doublings"]:
                    n["limit"] = min(h["limit"] * 2, MASK32)
                    n["doublings"] = h["doublings"] + 1
                if fail_held:
                    n["load"] = LOAD_HOLD
                elif fail_coarse:
                    n["load"] = LOAD_RESOLVED if fail_resolved else LOAD_COARSE
                else:
                    # 0, +df, -df, +2df, -2df, +4df and so on, and on a cross constellation
                    # 0, R3_FREQ, R3_FREQ, +2df, -2df, +3df
                    n["load"] = LOAD_R3 if r3_next else LOAD_STEP
                    if h["magnitude"] == 0:
                        n["magnitude"], n["negative"] = cfg["freq_step"], 0
                    elif h["negative"] and cross:
                        n["magnitude"] = min(h["magnitude"] + cfg["freq_step"], MASK32)
                        n["negative"] = 0
                    elif h["negative"]:
                        n["magnitude"], n["negative"] = min(2 * h["magnitude"], MASK32), 0
                    else:
                        n["negative"] = 1
                if next_window:
                    n["remaining"] = n["limit"]
                    n["load"] = LOAD_KEEP
        n["qualified"] = int(nxt == TRACK and (h["qualified"] or qualify))
        if qualify:
            n.update(attempts=0, limit=cfg["timeout"], doublings=0, magnitude=0, negative=0,
                     gap=0, load=LOAD_KEEP, merge=0)

        # Equalizer phase, lengths in TRACK jobs
        gated = cfg["eq_gated"] or GATED_DEFAULT[cfg["modulation"]]
        dwell = cfg["eq_dwell"] or DWELL_DEFAULT[cfg["modulation"]]
        mma = MMA_OFF if cfg["modulation"] != 7 else cfg.get("eq_mma", 0) or MMA_DEFAULT
        if h["eq_kept"] or gated == PHASE_OFF:
            first_phase = DD_FULL
        elif mma != MMA_OFF and job.get("eq_select", 0):
            first_phase = DD_MMA
        else:
            first_phase = DD_GATED
        if nxt == TRACK and state != TRACK:
            n["eq_phase"] = DD_HANDOVER if cfg["modulation"] in TRACK_CENTRE else first_phase
            n["phase_count"] = 0
        elif nxt == TRACK:
            n["phase_count"] = min(h["phase_count"] + 1, 0xFFFF)
            if h["eq_phase"] == DD_HANDOVER:
                if n["phase_count"] >= HANDOVER_JOBS:
                    n["eq_phase"], n["phase_count"], n["count"] = first_phase, 0, 0
            elif h["eq_phase"] == DD_MMA:
                if n["phase_count"] >= MMA_UNIT * mma:
                    n["eq_phase"], n["phase_count"] = DD_GATED_DFE, 0
            elif h["eq_phase"] in (DD_GATED, DD_GATED_DFE):
                # Past its length the gated phase waits for MER_LOCK over DWELL jobs
                over = h["phase_count"] + 1 >= (16 * gated) << GATED_LIMIT_SHIFT
                if n["phase_count"] >= 16 * gated and (mer_done or over):
                    n["eq_phase"] = DD_SHORT if h["eq_phase"] == DD_GATED_DFE else DD_FULL
                    n["phase_count"] = 0
            elif h["eq_phase"] == DD_SHORT:
                if dwell != PHASE_OFF and n["phase_count"] >= min(16 * dwell, SHORT_DD_JOBS):
                    n["eq_phase"] = DD_FINE
            elif h["eq_phase"] != DD_FINE and dwell != PHASE_OFF \
                    and n["phase_count"] >= 16 * dwell:
                n["eq_phase"] = DD_FINE

        # Next control word
        # A kept frequency that the coarse estimate has left behind is dropped, unless it is held
        centre_load = int(load_now and h["load"] != LOAD_HOLD and (h["load"] != LOAD_KEEP or stale)
                          or next_window or recentre)
        centre = 0
        if recentre:
            centre = job["coarse_freq"] & MASK32
        elif next_window and r3_next and h["magnitude"] != 0 and cfg["modulation"] in (2, 4):
            # A missed first R3 window on 32- or 128-QAM starts the second on the loop, which is
            # still pulling in
            centre = job["loop_freq"] & MASK32
        elif next_window and r3_next:
            centre = r3_centre
        elif next_window:
            offset = signed_offset(n, cfg)
            centre = (h["coarse"] + offset) & MASK32
        elif centre_load:
            offset = 0
            if h["load"] == LOAD_STEP:
                offset = signed_offset(h, cfg)
            base = {LOAD_RESOLVED: job["resolved_freq"], LOAD_R3: r3_centre}.get(
                h["load"], job["coarse_freq"])
            centre = (base + offset) & MASK32
        if state == NARROW and nxt == TRACK and cfg["modulation"] in TRACK_CENTRE:
            centre_load, centre = 1, n["average"]
        control_next = dict(state=nxt, qualified=n["qualified"], centre_load=centre_load,
                            centre=centre, tau_default=n["tau_default"], eq_kept=n["eq_kept"],
                            eq_phase=n["eq_phase"])

        track_cmd = 0
        if send and pending == REQ_TRACK_ON:
            track_cmd = TRACK_ON
        elif send and pending == REQ_TRACK_OFF:
            track_cmd = TRACK_OFF

        any_event = any(events[1:])
        out = dict(
            rec_valid=int(n["qualified"] and not any_event),
            gap=n["gap"],
            carrier_lock=int(state in (NARROW, TRACK)),
            invalidate=int(any_event or add),
            events=sum(bit << k for k, bit in enumerate(events)),
            state=nxt,
            attempts=n["attempts"],
            relocks=n["relocks"],
            restarts=n["restarts"],
            los=job["los"],
            restart_valid=int(send and pending in (REQ_RESTART, REQ_FULL)),
            restart_count=(job["icount"] + RESTART_LEAD) & 0xFF,
            restart_full=int(send and pending == REQ_FULL),
            inject_done=job["inject"],
            track_cmd=track_cmd,
        )

        # Write-back, with inverted parity when injected
        self.control = control_next
        self.history = n
        self.control_bad = bool(job["inject"])
        self.history_bad = bool(job["inject"])
        return control, out
