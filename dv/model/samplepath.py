from model.agc import AGC_TRACK_RESET, Agc
from model.ingest import Ingest
from model.sched import SPARITY, STEP, SampleScheduler
from model.timing import Timing

# Sample-path bench defaults
# The bench drives 16 bits of AGC_LOOP and 5-bit KP and KI, so these keep GEAR,
# KP_TRACK and KI_TRACK at 0, and it leaves the level-step detector off. The
# register reset values are in channel.py.
AGC_LOOP_RESET = 0xCEEE
TIMING_LOOP_RESET = 0x02581006
LEVEL_STEP_OFF = 0


def timing_fields(timing_loop):
    """KP with KP_TRACK, KI with KI_TRACK, and RUNAWAY of a TIMING_LOOP word."""
    return timing_loop & 0xFF, (timing_loop >> 8) & 0xFF, (timing_loop >> 16) & 0xFFFF


class SamplePath:
    """Bit-accurate sample path of one channel, from stored samples to T/2 samples."""

    def __init__(self, rate_plan, nco_inc, mod, agc_loop=AGC_LOOP_RESET,
                 timing_loop=TIMING_LOOP_RESET, los_power=0, agc_track=AGC_TRACK_RESET,
                 level_step=LEVEL_STEP_OFF):
        self.ingest = Ingest(los_power)
        self.sched = SampleScheduler(rate_plan, nco_inc)
        self.agc = Agc(mod)
        self.timing = Timing()
        self.rate_plan = rate_plan
        self.mod = mod
        self.agc_loop = agc_loop
        self.agc_track = agc_track
        self.level_step = level_step
        self.kp, self.ki, self.runaway = timing_fields(timing_loop)
        self.outputs = []
        self.restarts = []
        self.injections = {}  # sample index: RAM written with inverted parity by its job
        self.bad_ram = None  # RAM that the next job reads with bad parity
        self.pushed = 0
        self.trace = None  # list of (job, AGC output, T/2 sample, loop output) when set

    def run_job(self, word):
        if self.sched.slot is None and self.restarts:
            self.sched.request_restart(self.restarts.pop(0))
        job = self.sched.issue(word)
        bad_ram, self.bad_ram = self.bad_ram, None
        if word is not None and self.pushed in self.injections:
            self.bad_ram = self.injections[self.pushed]
        if bad_ram is not None and not job["reinit"]:
            job["flags"] |= SPARITY
            if bad_ram == 0:
                self.agc.reset()
            else:
                self.timing.reset_ram(bad_ram)
        if word is None:
            x_i = x_q = 0
            los = False
        else:
            x_i, x_q, los = word["i"], word["q"], word["los"]
        y = self.agc.step(x_i, x_q, self.mod, self.agc_loop, repeat=job["repeat"], los=los,
                          reinit=job["reinit"], track=job["track"], agc_track=self.agc_track,
                          owed=len(job["steps"]), level_step=self.level_step)
        if self.agc.step_out:
            job["flags"] |= STEP
        sample, loop = self.timing.step(job, y, self.rate_plan, self.mod, self.kp, self.ki,
                                        self.runaway)
        if loop is not None:
            self.sched.loop_output(job, loop)
        if sample is not None:
            sample["count"] = job["t2_count"]
            self.outputs.append(sample)
        if self.trace is not None:
            self.trace.append((job, y, sample, loop))

    def push(self, x_i, x_q, dropped=False):
        word = self.ingest.take(x_i, x_q, dropped)
        if word is not None:
            self.run_job(word)
            while self.sched.owes:
                self.run_job(None)
        self.pushed += 1

    def run(self, samples, restarts=(), injections=(), dropped=()):
        """T/2 samples of the channel.

        Restarts are T/2 counts, in order. An injection (k, ram) makes the job
        that pops sample k write RAM ram with inverted parity. Samples whose
        index is in dropped reach a full FIFO.
        """
        self.restarts = sorted(restarts)
        self.injections = dict(injections)
        dropped = set(dropped)
        for index, (x_i, x_q) in enumerate(samples):
            self.push(int(x_i), int(x_q), index in dropped)
        return self.outputs
