#!/usr/bin/env python3
import argparse
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from model import eq as eq_model  # noqa: E402
from model import gen_case  # noqa: E402
from model.carrier_loop import rotate, rotate_back, sincos  # noqa: E402
from model.channel import GLOBAL_RESET, mer_thresholds  # noqa: E402
from model.monitor import ST_NARROW, ST_TRACK, Monitor  # noqa: E402
from model.recovery import GATED_DEFAULT, PHASE_OFF, phase_lengths  # noqa: E402
from model.recovery import ST_NARROW as ST_NARROW_RECOVERY  # noqa: E402
from model.samplepath import SamplePath  # noqa: E402
from model.sched import CMD_TRACK_ON  # noqa: E402
from model.slicer import slice_point  # noqa: E402
from model.constellation import points  # noqa: E402
from model.fixed import rnd, sat, trunc  # noqa: E402
from echo_start_study import case_samples, register_overrides  # noqa: E402

WINDOW = 1000  # jobs per reported window
FIT = 256  # jobs per phase fit in CMA
PLL_SHIFT = 8  # first-order loop gain 2^-8 per radian of error in TRACK
LAGS = range(-12, 12)
DESCRIPTION = ("The equalizer's phases behind an echo, with the carrier held on its offset, "
               "or the model channel with its own carrier and controller.")

# Echo channels of the 512- and 1024-QAM runs (offset kHz, gain, delay symbols, degrees)
CASES = {"t2p90": (0, 0.316, 0.5, 90), "t2m90": (0, 0.316, 0.5, -90),
         "t2p90o": (30, 0.316, 0.5, 90), "t2m90o": (-30, 0.316, 0.5, -90),
         "t2_0": (30, 0.316, 0.5, 0), "t2_180": (30, 0.316, 0.5, 180),
         "2t0": (30, 0.316, 2, 0), "2t90": (-30, 0.316, 2, 90),
         "2t180": (30, 0.316, 2, 180), "2t270": (-30, 0.316, 2, 270), "none": (0, 0, 0, 0),
         "noneo": (30, 0, 0, 0)}


def case_of(name):
    """A named case, or echo:DELAY:GAIN:DEGREES:KHZ for any echo and offset."""
    if name in CASES:
        return CASES[name]
    _, delay, gain, degrees, offset_khz = name.split(":")
    return float(offset_khz), float(gain), float(delay), float(degrees)


def random_cases(count, seed):
    """Echoes drawn as the bench's echo_start_random draws them, T/2 or 2T late, any phase,
    up to 0.316 strong, offset within +-300 kHz."""
    rng = np.random.default_rng(seed)
    cases = []
    for _ in range(count):
        delay = 0.5 if rng.integers(2) == 0 else 2
        degrees, gain, offset = rng.uniform(0, 360), 0.316 * rng.uniform(), rng.uniform(-300, 300)
        cases.append(f"echo:{delay:g}:{gain:.3f}:{degrees:.1f}:{offset:.1f}")
    return cases


class GearedEqualizer(eq_model.Equalizer):
    """Trial: CMA jobs take a step shift lower by delta until the stage's last CMA job.

    gear holds (delta, last job) stages in order.
    """

    gear = ()

    def reset_taps(self, eq_anchor):
        super().reset_taps(eq_anchor)
        self.cma_jobs = 0

    def finish(self, decision, err, err_ffe, mod, eq_diverge):
        diverged = super().finish(decision, err, err_ffe, mod, eq_diverge)
        if self.mode == eq_model.EQ_CMA:
            delta = next((delta for delta, last in self.gear if self.cma_jobs < last), 0)
            self.mu_s = max(self.mu_s - delta, 0)
            self.cma_jobs += 1
        return diverged


class TrialEqualizer(GearedEqualizer):
    """Trials of the DFE in late CMA and of the gated phase, set by --trial (TRIAL).

    blind=JOB (or narrow with --closed) lets the DFE adapt on CMA jobs from
    job JOB on, on blind_error cma (the CMA error of q), mma (the
    multimodulus error of q) or block, at blind_shift. gated_ffe and
    gated_dfe choose the errors of the gated phase, dfe_shift and ffe_shift
    their steps. mma_jobs=N runs the first N gated jobs on the multimodulus
    error of q, the DFE at blind_shift and the FFE at the CMA step, or with
    --closed and mma_right=M until the monitor's qualification count reaches M, and
    stages=SIZE:JOBS:FFE:DFE/... runs the gated phase on the error to the
    centre of the decision's block in stages of their own shifts.

    With --closed, mma_flag=S runs the multimodulus phase only on a TRACK
    entry whose flag is set, lengthens the gated phase by mma_jobs on that
    entry alone, and leaves an entry without the flag to the gated phase as
    built. The flag is judged on the FFE taps at the multipliers, each taken
    less its start tap turned into the quadrant of tap 8 (flag_start=1) or
    as it is (flag_start=0), in |re| + |im|. It is set when the sum over
    flag_taps exceeds tap 8's |re| + |im| shifted right by S and also the
    sum over flag_below (none for no such bound) shifted left by flag_ratio.
    FLAG_DEFAULT gives the settings that no key names.
    """

    rot = None  # (sine, cosine) of the job, set by run()
    flagged = True  # the gated phase of this TRACK entry takes the trial's errors
    jobs = 0
    gated_jobs = 0  # gated jobs since the last job of another mode

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.handovers = []  # last job of each blind phase
        self.mma_over = False  # the multimodulus phase of this gated phase has ended
        self.shapes = []  # (job, flag, FFE taps) at each TRACK entry
        self.globals = None  # the channel's registers, set with --closed
        self.eq_phase = None  # EQ_PHASE as programmed
        self.mod = None  # modulation code, set with --closed

    def rotation(self):
        carrier = getattr(self, "carrier", None)
        return (carrier.sine, carrier.cosine) if carrier is not None else self.rot

    def blind(self, mode):
        """The DFE adapts on this CMA job."""
        if mode != eq_model.EQ_CMA or "blind" not in TRIAL:
            return False
        if TRIAL["blind"] == "narrow":
            return self.recovery.state == ST_NARROW_RECOVERY
        return self.jobs >= TRIAL["blind"]

    def stage(self):
        """Block size and FFE and DFE shifts of the reduced-constellation stage of this job."""
        first = 0
        for size, jobs, ffe, dfe in STAGES:
            first += jobs
            if self.gated_jobs <= first:
                return size, ffe, dfe
        return STAGES[-1][0], STAGES[-1][2], STAGES[-1][3]

    def mma(self):
        """This gated job belongs to the multimodulus phase."""
        return 0 < self.gated_jobs <= TRIAL.get("mma_jobs", 0) and not self.mma_over

    def filter(self, mid, ontime, mode, *args, **kwargs):
        self.jobs += 1
        if mode != eq_model.EQ_GATED and self.mma():
            # The controller ended the gated phase within the multimodulus phase
            self.handovers.append(self.jobs - 2)
        self.gated_jobs = self.gated_jobs + 1 if mode == eq_model.EQ_GATED else 0
        if self.gated_jobs <= 1:
            self.mma_over = False
        if self.gated_jobs == 1:
            self.enter_track()
        dfe_on = self.blind(mode) or (mode == eq_model.EQ_GATED and self.flagged
                                      and (TRIAL.get("gated_dfe", "off") != "off" or STAGES
                                           or self.mma()))
        if dfe_on:
            # The update of a DD job, so the DFE adapts on the error stored for it
            result = super().filter(mid, ontime, eq_model.EQ_DD, *args, **kwargs)
            self.mode = mode
            return result
        return super().filter(mid, ontime, mode, *args, **kwargs)

    def enter_track(self):
        """Tap shape of the taps that CMA left, and the multimodulus flag of this TRACK entry."""
        taps = [eq_model.at_multiplier(tap) for tap in self.ffe]
        flag = tap_flag(taps)
        self.shapes.append((self.jobs - 1, flag, taps))
        if "mma_flag" not in TRIAL or self.globals is None:
            return
        if self.eq_phase is None:
            self.eq_phase = self.globals["eq_phase"]
        flagged = flag[0]
        self.mma_over = not flagged
        self.flagged = flagged
        gated = self.eq_phase & 0xFFF or GATED_DEFAULT[self.mod]
        if flagged:
            gated += TRIAL["mma_jobs"] // 16
        self.globals["eq_phase"] = (self.eq_phase & ~0xFFF) | gated

    def finish(self, decision, err, err_ffe, mod, eq_diverge):
        mode = self.mode
        y = self.y
        diverged = super().finish(decision, err, err_ffe, mod, eq_diverge)
        mu_ffe, mu_dfe = eq_model.dd_steps(self.eq_step, mod)
        mu_cma = max(min((self.eq_step & 0xF) + eq_model.CMA_STEP_ADD[mod], 15), 0)
        q = (err[0] + 512 * decision[0], err[1] + 512 * decision[1])
        e_q = mma_error(q, mod) if TRIAL.get("blind_error") == "mma" else cma_error(q, mod)
        sine, cosine = self.rotation()
        block = TRIAL.get("block", 4)
        if self.blind(mode):
            self.e_d = e_q if TRIAL.get("blind_error", "cma") in ("cma", "mma") else \
                block_error(decision, err, block)
            self.mu_d = TRIAL.get("blind_shift", 10)
            if "blind_switch" in TRIAL and self.jobs >= TRIAL["blind_switch"]:
                self.mu_d = TRIAL["blind_late"]
            if TRIAL.get("ffe_q"):
                # The FFE on the CMA error of q, rotated back as the carrier rotates e
                self.s = rotate_back(e_q, sine, cosine)
            return diverged
        if mode != eq_model.EQ_GATED or not self.flagged:
            return diverged

        if self.mma():
            # Blind phase ahead of the gated phase: FFE and DFE on the multimodulus error of q
            right = "mma_right" in TRIAL and self.monitor.dwell >= TRIAL["mma_right"]
            if self.gated_jobs == TRIAL["mma_jobs"] or right:
                self.handovers.append(self.jobs - 1)
                self.mma_over = True
            e_mma = mma_error(q, mod)
            self.s, self.mu_s = rotate_back(e_mma, sine, cosine), mu_cma
            self.e_d, self.mu_d = e_mma, TRIAL.get("blind_shift", 10)
            return diverged

        if STAGES:
            # Reduced constellation: FFE and DFE on the error to the centre of the decision's block
            size, ffe_shift, dfe_shift = self.stage()
            self.e_d = block_error(decision, err, size)
            self.s = rotate_back(self.e_d, sine, cosine)
            self.mu_s, self.mu_d = ffe_shift, dfe_shift
            return diverged

        # FFE error of the gated phase
        ffe = TRIAL.get("gated_ffe", "built")
        gate = tuple(err)
        if ffe == "concurrent":
            # CMA of y and the gated DD error in one error at the CMA step
            gain = 1 << max(mu_cma - mu_ffe, 0)
            self.s = tuple(sat(c + gain * d, 16) for c, d in zip(cma_error(y, mod), self.s))
            self.mu_s = mu_cma
        elif ffe == "cma":
            self.s, self.mu_s = cma_error(y, mod), mu_cma
        elif ffe == "held":
            self.s, self.mu_s = (0, 0), 0
        elif ffe == "block":
            self.s = rotate_back(block_error(decision, err, block), sine, cosine)
        elif ffe == "sag_q_job":
            # Stop-and-go on the CMA error of q, the whole error kept or dropped
            keep = tuple(eq_model.same_sign(d, b) for d, b in zip(err, e_q)) == tuple(err)
            gate = tuple(err) if keep else (0, 0)
            self.s = tuple(err_ffe) if keep else (0, 0)
        elif ffe == "sag_q":
            # The same per component in the slicer frame, rotated back
            gate = tuple(eq_model.same_sign(d, b) for d, b in zip(err, e_q))
            self.s = rotate_back(gate, sine, cosine)
        elif ffe == "sato":
            # Stop-and-go per component in the slicer frame, the blind error that of Sato
            gate = tuple(eq_model.same_sign(d, b) for d, b in zip(err, sato_error(q, mod)))
            self.s = rotate_back(gate, sine, cosine)
        elif ffe == "box":
            # DD only where the slicer input lies within BOX of its decision
            box = TRIAL.get("box", 256)
            keep = abs(err[0]) < box and abs(err[1]) < box
            gate = tuple(err) if keep else (0, 0)
            self.s = tuple(err_ffe) if keep else (0, 0)
        elif ffe != "built":
            raise ValueError(ffe)
        if ffe in ("block", "sag_q_job", "sag_q", "box", "sato"):
            self.mu_s = TRIAL.get("ffe_shift", mu_ffe)

        # DFE error of the gated phase
        dfe = TRIAL.get("gated_dfe", "off")
        if dfe == "off":
            return diverged
        if dfe == "dd":
            self.e_d = tuple(err)
        elif dfe == "dd_job":
            # The slicer error on jobs whose FFE error kept both components
            self.e_d = tuple(err) if self.s == tuple(err_ffe) else (0, 0)
        elif dfe == "block":
            self.e_d = block_error(decision, err, block)
        elif dfe == "blind":
            self.e_d = e_q
        elif dfe == "gate":
            self.e_d = gate
        else:
            raise ValueError(dfe)
        self.mu_d = TRIAL.get("dfe_shift", TRIAL.get("blind_shift", 10) if dfe == "blind"
                              else mu_dfe)
        return diverged


def start_deviation(taps):
    """|re| + |im| of each tap less its start tap turned into the quadrant of tap 8, and of
    tap 8 itself."""
    w_r, w_i = taps[eq_model.REFERENCE]
    quadrant = (0 if abs(w_r) >= abs(w_i) and w_r >= 0 else 2 if abs(w_r) >= abs(w_i)
                else 1 if w_i > 0 else 3)
    shape = []
    for k, ((t_r, t_i), (s_r, _)) in enumerate(zip(taps, eq_model.START_TAPS)):
        s_r = trunc(s_r, 8)
        turned = ((s_r, 0), (0, s_r), (-s_r, 0), (0, -s_r))[quadrant]
        if k == eq_model.REFERENCE:
            turned = (0, 0)
        shape.append(abs(t_r - turned[0]) + abs(t_i - turned[1]))
    return shape


def flag_setting(key):
    return TRIAL.get(key, FLAG_DEFAULT[key])


def tap_sum(shape, key):
    """Sum of shape over the taps that the setting key lists, 0 for none."""
    taps = str(flag_setting(key))
    return 0 if taps == "none" else sum(shape[int(k)] for k in taps.split(":"))


def tap_flag(taps):
    """Multimodulus flag of the FFE taps at the multipliers, with the sum it judges and the two
    bounds that the sum must exceed."""
    shape = [abs(w_r) + abs(w_i) for w_r, w_i in taps]
    if flag_setting("flag_start"):
        shape = start_deviation(taps)
    value = tap_sum(shape, "flag_taps")
    floor = shape[eq_model.REFERENCE] >> flag_setting("mma_flag")
    below = tap_sum(shape, "flag_below") << flag_setting("flag_ratio")
    return value > floor and value > below, value, floor, below


def cma_error(value, mod):
    """The equalizer's CMA error of a complex value on the common grid."""
    modulus, shift = eq_model.cma_constants(mod)
    v_r, v_i = value
    u = sat(rnd(v_r * v_r + v_i * v_i - modulus, shift), 16)
    return sat(rnd(v_r * u, 15), 16), sat(rnd(v_i * u, 15), 16)


def axis_levels(mod):
    """Levels of one axis of a square constellation in level units."""
    return np.unique(points(mod)[:, 0]).astype(float)


def mma_error(value, mod):
    """Multimodulus error per component, on the scale of the CMA error."""
    levels = axis_levels(mod)
    modulus = round(2**18 * (levels ** 4).mean() / (levels ** 2).mean())
    _, shift = eq_model.cma_constants(mod)
    return tuple(sat(rnd(v * sat(rnd(v * v - modulus, shift), 16), 15), 16) for v in value)


def sato_error(value, mod):
    """Sato error per component, the value less gamma times its sign, gamma = E a^2 / E |a|."""
    levels = axis_levels(mod)
    gamma = round(512 * (levels ** 2).mean() / np.abs(levels).mean())
    return tuple(v - gamma if v >= 0 else v + gamma for v in value)


def blind_moments(mod, count=2_000_000, seed=1):
    """Pull on an echo term and gradient noise of the CMA and MMA errors, in level units.

    The pull is the mean error times the echo's symbol per unit of a small
    echo, and the noise the error power times the symbol power without one.
    Their ratio noise / pull^2 sets the tap noise at a given speed.
    """
    rng = np.random.default_rng(seed)
    levels = axis_levels(mod)
    symbols = [rng.choice(levels, count) + 1j * rng.choice(levels, count) for _ in range(2)]
    a, b = symbols
    power = np.mean(np.abs(a) ** 2)
    modulus = np.mean(np.abs(a) ** 4) / power
    axis = (levels ** 4).mean() / (levels ** 2).mean()

    def cma(y):
        return y * (np.abs(y) ** 2 - modulus)

    def mma(y):
        return y.real * (y.real ** 2 - axis) + 1j * y.imag * (y.imag ** 2 - axis)

    echo = 0.01
    for name, error in (("CMA", cma), ("MMA", mma)):
        pull = (np.mean(error(a + echo * b) * np.conj(b)) / echo).real
        noise = np.mean(np.abs(error(a)) ** 2) * power
        print(f"{name}: pull {pull:.4g}, noise {noise:.4g}, "
              f"noise / pull^2 {10 * math.log10(noise / pull ** 2):.2f} dB")


def block_error(decision, err, size):
    """The slicer input less the centre of the decision's block of size x size points."""
    span = 2 * size
    delta = [a - (span * (a // span) + span // 2) for a in decision]
    return sat(err[0] + 512 * delta[0], 16), sat(err[1] + 512 * delta[1], 16)


TRIAL = {}
# The flag that selects the multimodulus phase, as --trial keys
FLAG_DEFAULT = {"mma_flag": 4, "flag_start": 1, "flag_taps": "12", "flag_below": "10",
                "flag_ratio": 1}
STAGES = []  # (block size, jobs, FFE shift, DFE shift) of the reduced-constellation stages


def synthesize(mod, offset_khz, gain, delay, degrees, esn0, seed, symbols, rs):
    echo = None
    if gain:
        echo = (gain * complex(math.cos(math.radians(degrees)), math.sin(math.radians(degrees))),
                delay)
    samples, sent = case_samples(rs, mod, offset_khz * 1e3, echo, esn0, seed, symbols)
    return samples, sent[:, 0] + 1j * sent[:, 1]


def schedule(mod, handover, eq_phase):
    """Mode of job n: CMA before the hand-over, then the TRACK phases."""
    gated, dwell = phase_lengths(eq_phase, mod)
    gated_jobs = 0 if gated == PHASE_OFF else 16 * gated
    fine_from = None if dwell == PHASE_OFF else handover + gated_jobs + 16 * dwell

    def mode(n):
        if n < handover:
            return eq_model.EQ_CMA
        if n < handover + gated_jobs:
            return eq_model.EQ_GATED
        if fine_from is not None and n >= fine_from:
            return eq_model.EQ_FINE
        return eq_model.EQ_DD
    return mode


def best_lag(values, sent, first, last):
    def match(lag):
        return abs(np.vdot(sent[first - lag:last - lag], values[first:last]))
    return max((lag for lag in LAGS if first - lag >= 0 and last - lag <= len(sent)), key=match)


def least_squares(lines, sent, lag, first, last, cycles, dfe):
    """MER of the LS fit of the FFE (and DFE) to the sent symbols over jobs first to last."""
    n = np.arange(first, last)
    spin = np.exp(-2j * np.pi * cycles * n)
    rows = lines[first:last] * spin[:, None]
    target = sent[n - lag]
    if dfe:
        past = np.stack([sent[n - lag - k] for k in range(1, 17)], axis=1)
        rows = np.concatenate([rows, past], axis=1)
    weights = np.linalg.lstsq(rows, target, rcond=None)[0]
    residual = np.mean(np.abs(rows @ weights - target) ** 2)
    return 10 * math.log10(np.mean(np.abs(target) ** 2) / residual)


def run(job):
    """CMA up to the hand-over, then the TRACK phases of the EQ_PHASE defaults.

    The rotator takes the true offset. Its phase is fitted to the sent symbols
    in CMA and follows a first-order decision-directed loop from the hand-over.
    """
    name, mod, case, esn0, seed, symbols, handover, globals_, rs, gear, centre, pll = job
    if centre != eq_model.REFERENCE:
        # Trial: the reference tap, the turned taps and the start taps moved to tap centre
        eq_model.REFERENCE = centre
        eq_model.TURNED = (centre - 1, centre, centre + 1)
        eq_model.START_TAPS = eq_model.start_taps()
        eq_model.SPIKE_TAPS = tuple((eq_model.ONE, 0) if k == centre else (0, 0)
                                    for k in range(eq_model.TAPS))
    offset_khz, gain, delay, degrees = case
    g = dict(GLOBAL_RESET, **globals_)
    samples, sent = synthesize(mod, offset_khz, gain, delay, degrees, esn0, seed, symbols, rs)
    sent = sent * 512
    plan, inc = gen_case.rate_words(rs)
    path = SamplePath(plan, inc, mod, g["agc_loop"], g["timing_loop"], 0, g["agc_track"],
                      g["level_step"])
    GearedEqualizer.gear = gear
    equalizer = TrialEqualizer(g["eq_anchor"])
    monitor = Monitor()
    mer_lock, mer_loss = mer_thresholds(0, mod)
    monitor_cfg = {"mod": mod, "mer_lock": mer_lock, "mer_loss": mer_loss, "dwell": 1024,
                   "occ_radius": 0x10, "occ_thresh": 0}
    mode_of = schedule(mod, handover, g["eq_phase"])
    cycles = offset_khz * 1e3 / rs  # carrier turns per job

    lines, ys, qs, decisions, mers, lows, fails = [], [], [], [], [], [], []
    theta = 0.0
    used = 0
    outputs = path.outputs
    for x_i, x_q in samples:
        path.push(int(x_i), int(x_q))
        while len(outputs) - used >= 2:
            mid, ontime = outputs[used], outputs[used + 1]
            used += 2
            n = len(ys)
            mode = mode_of(n)
            if n == handover:
                path.sched.request(CMD_TRACK_ON, mid["count"] + 16)
            if mode == eq_model.EQ_CMA and n >= FIT and n % FIT == 0:
                # Ideal phase of the last fit window
                y = np.array(ys[n - FIT:n]) * np.exp(-2j * np.pi * cycles * np.arange(n - FIT, n))
                lag = max((k for k in LAGS if n - FIT - k >= 0),
                          key=lambda k: abs(np.vdot(sent[n - FIT - k:n - k], y)))
                theta = float(np.angle(np.vdot(sent[n - FIT - lag:n - lag], y)))
            y, _ = equalizer.filter((mid["i"], mid["q"]), (ontime["i"], ontime["q"]), mode,
                                    g["eq_step"], n == 0, g["eq_anchor"], mod,
                                    eq_fine=(g["eq_phase"] >> 24) & 0xF)
            phase = 2 * np.pi * cycles * n + theta
            word = int(round(phase / (2 * np.pi) * 2**32)) & 0xFFFFFFFF
            sine, cosine = sincos(word)
            z = rotate(y, sine, cosine)
            q = equalizer.slicer_input(z)
            decision, err = slice_point(q[0], q[1], mod)
            err_ffe = rotate_back(err, sine, cosine)
            equalizer.rot = (sine, cosine)
            equalizer.finish(decision, err, err_ffe, mod, g["eq_diverge"])
            if mode != eq_model.EQ_CMA and pll:
                a = complex(*decision)
                theta += math.atan2((complex(*q) * a.conjugate()).imag,
                                    (complex(*q) * a.conjugate()).real) / 2**pll
            state = ST_TRACK if n >= handover else ST_NARROW
            result = monitor.step(decision, err, state, monitor_cfg, g["hit_detect"])
            lines.append([complex(*value) for value in equalizer.line])
            ys.append(complex(*y))
            qs.append(complex(*q))
            decisions.append(complex(*decision) * 512)
            mers.append(result["mer"] / 256)
            lows.append(result["mer_low"])
            fails.append(result["lock_fail"])
    return name, mod, case, seed, handover, analyse(np.array(lines), np.array(ys), np.array(qs),
                                                     np.array(decisions), np.array(mers),
                                                     np.array(lows), np.array(fails), sent, cycles,
                                                     handover)


def analyse(lines, ys, qs, decisions, mers, lows, fails, sent, cycles, handover):
    count = len(ys)
    spin = np.exp(-2j * np.pi * cycles * np.arange(count))
    late = max(count - 4000, count // 2)
    lag = best_lag(qs, sent, late, count)
    windows = []
    for first in range(0, count - WINDOW + 1, WINDOW):
        last = first + WINDOW
        part = ys[first:last] * spin[first:last]
        if TRIAL.get("window_lag"):
            lag = best_lag(ys * spin, sent, max(first, max(LAGS)), last)
        ref = sent[first - lag:last - lag] if first - lag >= 0 else None
        if ref is None or len(ref) < WINDOW:
            continue
        gain = np.vdot(ref, part) / np.vdot(ref, ref).real
        ffe = 10 * math.log10(np.mean(np.abs(gain * ref) ** 2)
                              / np.mean(np.abs(part - gain * ref) ** 2))
        q = qs[first:last]
        rot = np.vdot(ref, q) / abs(np.vdot(ref, q))
        slicer = 10 * math.log10(np.mean(np.abs(ref) ** 2) / np.mean(np.abs(q - rot * ref) ** 2))
        quadrant = 1j ** round(np.angle(rot) / (np.pi / 2))
        wrong = int(np.sum(np.abs(decisions[first:last] - quadrant * ref) > 1))
        if TRIAL.get("block_wrong"):
            # Decisions in another block of block_wrong x block_wrong points than the sent symbol
            span = 1024 * TRIAL["block_wrong"]
            sent_turned = quadrant * ref
            wrong = (wrong, int(np.sum(
                (np.floor(decisions[first:last].real / span) != np.floor(sent_turned.real / span))
                | (np.floor(decisions[first:last].imag / span)
                   != np.floor(sent_turned.imag / span)))))
        if TRIAL.get("response") and first % TRIAL["response"] == 0 and first >= 2000:
            # Magnitude of the response of y and of q to the sent symbol k symbols back
            ks = range(-4, 9)
            for name, values in (("y", part), ("q", q)):
                rows = np.stack([sent[first - lag - k:last - lag - k] for k in ks], axis=1)
                coef = np.linalg.lstsq(rows, values, rcond=None)[0]
                coef = coef / coef[4]
                print(f"  response {name} at {first}: " + " ".join(
                    f"{k}:{abs(c):.3f}" for k, c in zip(ks, coef) if k != 0), flush=True)
        windows.append((first, ffe, slicer, float(np.mean(mers[first:last])),
                        float(np.min(mers[first:last])), wrong))
    end = min(handover, count) if handover > 6000 else count
    stable = (max(end - 4000, 2000), end)
    bound_lag = best_lag(ys * spin, sent, *stable)
    bounds = {"ffe": least_squares(lines, sent, bound_lag, *stable, cycles, False),
              "dfe": least_squares(lines, sent, bound_lag, *stable, cycles, True)}
    centred = {}
    for shift in (-2, -1, 1, 2):
        centred[shift] = least_squares(lines, sent, bound_lag + shift, *stable, cycles, False)
    lost = failed = None
    if handover < count:
        after = np.nonzero(lows[handover:])[0]
        lost = int(after[0]) if len(after) else None
        after = np.nonzero(fails[handover:])[0]
        failed = int(after[0]) if len(after) else None
    return {"windows": windows, "bounds": bounds, "centred": centred, "lost": lost,
            "failed": failed}


def closed(job):
    """The model channel from reset at the recommended settings."""
    import echo_start_study as study
    from model.channel import Channel, hold_back
    from model.recovery import STATE_NAMES

    (name, mod, case, esn0, seed, symbols, handover, globals_, rs, gear, centre, patient,
     every) = job
    offset_khz, gain, delay, degrees = case
    GearedEqualizer.gear = gear
    samples, sent = synthesize(mod, offset_khz, gain, delay, degrees, esn0, seed, symbols, rs)
    channel = Channel(0, study.channel_words(mod, rs), globals_)
    channel.equalizer = TrialEqualizer(channel.globals["eq_anchor"])
    channel.equalizer.carrier = channel.carrier
    channel.equalizer.recovery = channel.recovery
    channel.equalizer.monitor = channel.monitor
    channel.equalizer.globals = channel.globals
    channel.equalizer.mod = mod
    mers = []
    step = channel.monitor.step

    def traced(*args, **kwargs):
        result = step(*args, **kwargs)
        mers.append(result["mer"] / 256)
        if patient and not channel.recovery.qualified:
            # Trial: MER_LOSS does not act before the lock qualifies
            result = dict(result, mer_low=False)
        return result

    channel.monitor.step = traced
    outputs, modes = [], []
    filter_job = channel.equalizer.filter

    def kept(*args, **kwargs):
        y, centre = filter_job(*args, **kwargs)
        outputs.append(complex(*y))
        modes.append(args[2])
        return y, centre

    channel.equalizer.filter = kept
    channel.run(samples)
    spin = np.exp(-2j * np.pi * offset_khz * 1e3 / rs * np.arange(len(outputs)))
    outputs = np.array(outputs) * spin
    sent = sent * 512

    def ideal(n):
        """MER of the FFE output over the FIT jobs before job n, complex gain fitted."""
        part = outputs[n - FIT:n]
        lag = max((k for k in LAGS if n - FIT - k >= 0),
                  key=lambda k: abs(np.vdot(sent[n - FIT - k:n - k], part)))
        ref = sent[n - FIT - lag:n - lag]
        gain = np.vdot(ref, part) / np.vdot(ref, ref).real
        return 10 * math.log10(np.mean(np.abs(gain * ref) ** 2)
                               / np.mean(np.abs(part - gain * ref) ** 2))

    states = [entry[1] for entry in channel.trace]
    track = STATE_NAMES.index("TRACK")
    entries = [f"blind phase ends at job {n} (MER {mers[n]:.1f}, ideal {ideal(n):.1f})"
               for n in channel.equalizer.handovers]
    narrow = STATE_NAMES.index("NARROW")
    for n, state in enumerate(states):
        if state == narrow and (n == 0 or states[n - 1] != narrow):
            end = next((m for m in range(n, len(states)) if states[m] != narrow), len(states))
            entries.append(f"NARROW {n}+{end - n} (ideal {ideal(n):.1f})")
    for n, state in enumerate(states):
        if state == track and (n == 0 or states[n - 1] != track):
            end = next((m for m in range(n, len(states)) if states[m] != track), len(states))
            ending = "run end" if end == len(states) else f"{STATE_NAMES[states[end]]}"
            entries.append(f"{n}+{end - n} to {ending} (ideal {ideal(n):.1f}, "
                           f"MER min {min(mers[n:end]):.1f})")
    records = hold_back(channel.records)
    decisions = np.array([r["dec_i"] + 1j * r["dec_q"] for r in records])
    valid = np.nonzero([r["valid"] for r in records])[0]
    wrong = None
    if len(valid):
        tail = valid[-min(len(valid), 500):]
        _, lag, turn = max((np.mean(decisions[tail] * 1j ** turn * 512 == sent[tail - lag]), lag,
                            turn) for lag in range(-64, 64) for turn in range(4)
                           if tail[0] - lag >= 0 and tail[-1] - lag < len(sent))
        bad = valid[decisions[valid] * 1j ** turn * 512 != sent[valid - lag]]
        wrong = len(bad)
        q = np.array([r["eq_i"] + 1j * r["eq_q"] for r in records])
        sent_valid = sent[valid - lag]
        mer_valid = 10 * math.log10(np.mean(np.abs(sent_valid) ** 2)
                                    / np.mean(np.abs(q[valid] * 1j ** turn - sent_valid) ** 2))
        flags = np.array([r["valid"] for r in records], dtype=int)
        locks = int(np.sum(np.diff(np.concatenate([[0], flags])) == 1))
        entries.insert(0, f"{locks} valid spans, MER {mer_valid:.2f} dB over the valid records")
        for n in bad:
            entries.append(f"wrong at record {n} (MER {mers[n]:.1f}, ideal {ideal(n):.1f})")
    for n, flag, taps in channel.equalizer.shapes:
        entries.append(f"taps at job {n}: flag {'on' if flag[0] else 'off'}, sum {flag[1]} "
                       f"against {flag[2]} and {flag[3]}, taps "
                       + " ".join(f"{w_r}{w_i:+d}j" for w_r, w_i in taps))
    if every:
        q = np.array([r["eq_i"] + 1j * r["eq_q"] for r in channel.records])
        decided = np.array([r["dec_i"] + 1j * r["dec_q"] for r in channel.records]) * 512
        entries.extend(trace(outputs, q, decided, sent, states, modes, mers, every))
    return name, seed, entries, len(valid), (int(valid[0]) if len(valid) else None), wrong


def trace(outputs, q, decided, sent, states, modes, mers, every):
    """Per window of every jobs in TRACK: the FFE and the slicer against the sent symbols."""
    from model.recovery import STATE_NAMES

    lines = []
    track = STATE_NAMES.index("TRACK")
    mode_names = {eq_model.EQ_FREEZE: "freeze", eq_model.EQ_CMA: "cma", eq_model.EQ_DD: "dd",
                  eq_model.EQ_GATED: "gated", eq_model.EQ_FINE: "fine"}
    for first in range(every, len(outputs) - every + 1, every):
        last = first + every
        if not any(state == track for state in states[first:last]):
            continue
        part = outputs[first:last]
        lag = max((k for k in LAGS if first - k >= 0),
                  key=lambda k: abs(np.vdot(sent[first - k:last - k], part)))
        ref = sent[first - lag:last - lag]
        gain = np.vdot(ref, part) / np.vdot(ref, ref).real
        ffe = 10 * math.log10(np.mean(np.abs(gain * ref) ** 2)
                              / np.mean(np.abs(part - gain * ref) ** 2))
        slice_part = q[first:last]
        lag_q = max((k for k in range(-64, 64) if first - k >= 0 and last - k <= len(sent)),
                    key=lambda k: abs(np.vdot(sent[first - k:last - k], slice_part)))
        ref = sent[first - lag_q:last - lag_q]
        gain = np.vdot(ref, slice_part) / np.vdot(ref, ref).real
        slicer = 10 * math.log10(np.mean(np.abs(ref) ** 2)
                                 / np.mean(np.abs(slice_part / gain * abs(gain) - ref) ** 2))
        turn = 1j ** round(np.angle(gain) / (np.pi / 2))
        right = np.mean(decided[first:last] == turn * ref)
        names = sorted({mode_names[m] for m in modes[first:last]})
        lines.append(f"window {first}: {'/'.join(names)}, FFE {ffe:.1f}, slicer {slicer:.1f}, "
                     f"turn {math.degrees(np.angle(gain / turn)):+.2f} deg, gain {abs(gain):.3f}, "
                     f"right {right:.3f}, MER {np.mean(mers[first:last]):.1f}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=DESCRIPTION)
    parser.add_argument("cases", nargs="*", help=f"names of {', '.join(CASES)}")
    parser.add_argument("--mod", default="qam1024")
    parser.add_argument("--esn0", type=float, default=40.0)
    parser.add_argument("--rs", type=float, default=7.0, help="Msym/s")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--symbols", type=int, default=24000)
    parser.add_argument("--handover", type=int, default=14000, help="first TRACK job")
    parser.add_argument("--global", dest="globals_", action="append", default=[],
                        help="register=value in place of its reset value")
    parser.add_argument("--gear", default="",
                        help="DELTA:LAST,... a CMA step DELTA shifts larger up to CMA job LAST")
    parser.add_argument("--centre", type=int, default=eq_model.REFERENCE,
                        help="reference tap of the trial, tap 8 in the design")
    parser.add_argument("--pll", type=int, default=PLL_SHIFT,
                        help="loop gain shift of the phase loop in TRACK, 0 holds the phase")
    parser.add_argument("--closed", action="store_true",
                        help="the model channel with its own carrier and controller instead")
    parser.add_argument("--patient", action="store_true",
                        help="with --closed, MER_LOSS does not act before the lock qualifies")
    parser.add_argument("--random", default="",
                        help="COUNT:SEED echoes drawn as in the bench's random echo start, "
                        "in place of the cases")
    parser.add_argument("--trace", type=int, default=0,
                        help="with --closed, the FFE and slicer per window of N TRACK jobs")
    parser.add_argument("--trial", default="",
                        help="KEY=VALUE,... trials of TrialEqualizer (blind, blind_error, "
                        "blind_shift, blind_switch, blind_late, ffe_q, gated_ffe, gated_dfe, "
                        "ffe_shift, dfe_shift, block, box, mma_jobs, mma_right, stages, mma_flag, "
                        "flag_start, flag_taps, flag_below, flag_ratio), and "
                        "window_lag (the symbol lag fitted per window), response=N (the response "
                        "of y and q every N jobs) and block_wrong=N (decisions in the wrong "
                        "block of N x N points)")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--moments", action="store_true",
                        help="the pull and gradient noise of the CMA and MMA errors on --mod")
    args = parser.parse_args()
    if args.moments:
        blind_moments(gen_case.mod_code(args.mod))
        return
    for text in filter(None, args.trial.split(",")):
        key, value = text.split("=")
        TRIAL[key] = int(value, 0) if value.lstrip("-").isdigit() else value
    if "stages" in TRIAL:
        STAGES.extend(tuple(int(part) for part in stage.split(":"))
                      for stage in str(TRIAL["stages"]).split("/"))

    globals_ = register_overrides(args.globals_)
    mod = gen_case.mod_code(args.mod)
    names = args.cases or [name for name in CASES if name.startswith(("t2", "2t"))]
    if args.random:
        names = random_cases(*map(int, args.random.split(":")))
    jobs = [(name, mod, case_of(name), args.esn0, int(seed), args.symbols, args.handover, globals_,
             args.rs * 1e6, tuple(tuple(int(part) for part in stage.split(":"))
                                   for stage in filter(None, args.gear.split(","))), args.centre,
             args.pll)
            for name in names
            for seed in args.seeds.split(",")]
    if args.closed:
        jobs = [job[:-1] + (args.patient, args.trace) for job in jobs]
        with Pool(args.jobs) as pool:
            for name, seed, entries, count, first, wrong in pool.imap(closed, jobs):
                print(f"{name} seed {seed}: {count} valid from record {first}, {wrong} wrong, "
                      f"TRACK " + (", ".join(entries) or "never"), flush=True)
        return
    with Pool(args.jobs) as pool:
        for name, mod, case, seed, handover, result in pool.imap(run, jobs):
            bounds = result["bounds"]
            centred = " ".join(f"{shift:+d} {value:.1f}" for shift, value in
                               result["centred"].items())  # centre moved by whole symbols
            lost = "MER held" if result["lost"] is None else f"MER_LOSS {result['lost']} jobs in"
            lost += ", lock window held" if result["failed"] is None else \
                f", lock window failed {result['failed']} jobs in"
            print(f"{name} seed {seed}: LS FFE {bounds['ffe']:.2f} dB (centre moved {centred}), "
                  f"FFE and DFE {bounds['dfe']:.2f} dB, hand-over at {handover} {lost}")
            for first, ffe, slicer, mer, low, wrong in result["windows"]:
                print(f"  {first:6d} FFE {ffe:5.2f} slicer {slicer:5.2f} monitor {mer:5.2f} "
                      f"(min {low:5.2f}) wrong {wrong}")
            sys.stdout.flush()


if __name__ == "__main__":
    main()
