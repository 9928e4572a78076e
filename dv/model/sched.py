from collections import deque

from model.nco import TimingNco

LOOP_LAG = 3  # loop output of job j is in force from job j + 3
INC_MAX = (1 << 32) - 1

GAP, LOS, RESTART, SPARITY, STEP = 1, 2, 4, 8, 16

# Sample-side command kinds
CMD_RESTART, CMD_TRACK_ON, CMD_TRACK_OFF = 0, 1, 2


class SampleScheduler:
    """One channel's job sequence and timing NCO, as worked out at issue."""

    def __init__(self, rate_plan, nco_inc):
        self.rate_plan = 1 if rate_plan == 3 else rate_plan
        self.nco_inc = nco_inc
        self.nco = TimingNco()
        self.t4_phase = 0
        self.t2_count = 0  # from add, not wrapped
        self.job_index = 0
        self.reinit_next = True
        self.slot = None  # pending command, (kind, count)
        self.track = False
        self.pops = 0
        self.start_over()

    def start_over(self):
        self.nco.restart()
        self.loop_pending = deque()
        self.loop_in_force = 0
        self.owes = False

    def request(self, kind, count):
        """Sample-side command naming a T/2 count since add, not wrapped.

        The hardware compares ICOUNT_W bits. The two agree while the command
        arrives less than 2^ICOUNT_W samples ahead, which the caller keeps.
        Returns False when the command is ignored.
        """
        if self.slot is not None and self.slot[0] == CMD_RESTART:
            return False
        self.slot = (kind, count)
        return True

    def request_restart(self, count):
        return self.request(CMD_RESTART, count)

    @property
    def restart_at(self):
        return self.slot[1] if self.slot is not None and self.slot[0] == CMD_RESTART else None

    def farrow_new(self, repeat):
        if repeat:
            return 0
        if self.rate_plan == 0:
            return 2
        if self.rate_plan == 1:
            return 1
        return 1 if self.pops % 2 == 0 else 0

    def issue(self, word=None):
        """Next job, popping word unless it is a repeat job."""
        repeat = word is None
        if repeat != self.owes:
            raise ValueError("repeat job out of turn")
        while self.loop_pending and self.loop_pending[0][0] + LOOP_LAG <= self.job_index:
            self.loop_in_force = self.loop_pending.popleft()[1]
        if not repeat:
            self.pops += 1
        farrow_new = self.farrow_new(repeat)
        inc = max(0, min(INC_MAX, self.nco_inc + self.loop_in_force))
        steps, self.owes = self.nco.step(farrow_new, inc)
        completes = len(steps) == 2 or (len(steps) == 1 and self.t4_phase == 1)
        landed = None
        if completes and self.slot is not None and self.slot[1] == self.t2_count:
            landed, self.slot = self.slot[0], None
        restart = landed == CMD_RESTART
        if landed is not None:
            self.track = landed == CMD_TRACK_ON

        flags = RESTART if restart else 0
        if word is not None:
            flags |= (GAP if word.get("gap") else 0) | (LOS if word.get("los") else 0)
        job = {"index": self.job_index, "repeat": repeat, "word": word, "farrow_new": farrow_new,
               "steps": steps, "t4_phase": self.t4_phase, "first_ontime": self.t2_count & 1,
               "reinit": self.reinit_next or restart, "restart": restart, "flags": flags,
               "t2_count": self.t2_count if completes else None, "phases": self.nco.phases,
               "repeat_owed": self.owes, "track": self.track, "landed": landed}
        self.reinit_next = False

        # Counts after the job
        self.t4_phase ^= len(steps) & 1
        if completes:
            self.t2_count += 1
        self.job_index += 1
        if restart:
            self.start_over()
            self.pops = 0 if repeat else 1
        return job

    def loop_output(self, job, value):
        self.loop_pending.append((job["index"], value))
