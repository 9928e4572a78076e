import functools

from model.constellation import points
from model.fixed import rnd, sat, trunc

# Reset gain g0 by modulation, UQ7.23, sqrt(T / T of 256-QAM), which takes 417 LSB rms to
# every target
GAIN_RESET = (909872, 2034536, 2877269, 4169559, 5826025, 8388608, 11687521, 16801870)
G_MIN = 1 << 14
G_MAX = (1 << 30) - 1
C_MAX = (1 << 28) - 1
AGE_MAX = (1 << 20) - 1
TRACK_SHIFT_MAX = 22
AGC_TRACK_RESET = 0x00000000
LEVEL_STEP_RESET = 0x00026680
ACC_W = 22  # level-step block sums
POWER_MAX = 4095  # p_n, UQ4.8 of 2^S
BLOCK_QUARTERS = 64  # T/4 interpolants in a block of 16 symbols
RUN_MASK = 0xF
NEAR_WEIGHT = 3  # arming band, a quarter of the way from the target to each threshold
ARM_BLOCKS = 4  # blocks in a row near the target that arm the detector
ARM_GEAR = 2  # any block inside the ratio arms it from an age of 2^(f + 2)


@functools.lru_cache(maxsize=None)
def target(mod):
    """Target power T in LSB^2 and its normalizing shift S."""
    grid = points(mod)
    energy = int((grid ** 2).sum()) // len(grid)
    power = energy << 18
    return power, power.bit_length() - 1


def geared_shift(field, age, gear):
    length = age.bit_length()
    return field if length <= field else min(length, field + gear)


def clamp(x, low, high):
    return low if x < low else high if x > high else x


class Agc:
    def __init__(self, mod=0):
        self.mod = mod
        self.reset()

    def reset(self, mod=None):
        """Reset values, the gain taken from mod or else from the last modulation given."""
        if mod is not None:
            self.mod = mod
        self.gain = GAIN_RESET[self.mod]
        self.iq_gain = 1 << 27
        self.iq_phase = 0
        self.dc_q = 0
        self.dc_i = 0
        self.age = 0  # loop updates since reinit

        # Level-step detector
        self.quarter = 0
        self.acc_up = 0
        self.acc_down = 0
        self.acc_mid = 0
        self.run = 0
        self.armed = False
        self.pending = False
        self.hold = False
        self.step_out = False  # the job's output carries step

    def step(self, x_i, x_q, mod, agc_loop, repeat=False, los=False, reinit=False, track=False,
             agc_track=AGC_TRACK_RESET, owed=0, level_step=LEVEL_STEP_RESET):
        if reinit:
            self.reset(mod)

        # Level step of the previous job, and the tracking bit held off after a step
        age = self.age
        self.step_out = self.pending and not los
        self.pending = False
        tracking = track and not self.hold
        if not track:
            self.hold = False
        if repeat:
            self.level_block(0, mod, owed, level_step, age, agc_loop, update=False)
            return 0, 0

        # Corrections
        d_i = 16 * x_i - trunc(self.dc_i, 8)
        d_q = 16 * x_q - trunc(self.dc_q, 8)
        p16 = trunc(self.iq_phase, 12)
        c16 = trunc(self.iq_gain, 12)
        u_q = sat(d_q - trunc(d_i * p16, 16), 17)
        v_q = trunc(u_q * c16, 15)
        g24 = trunc(self.gain, 6)
        y_i = sat(rnd(d_i * g24, 17), 16)
        y_q = sat(rnd(v_q * g24, 17), 16)
        if los:
            self.age = 0
            self.quarter = self.acc_up = self.acc_down = self.acc_mid = self.run = 0
            self.armed = False
            return y_i, y_q

        # Loop errors, Q4.12
        power, shift = target(mod)
        s_ii = y_i * y_i
        s_qq = y_q * y_q
        e_agc = sat(trunc((power - s_ii) - s_qq, shift - 12), 16)
        e_gain = sat(trunc(s_ii - s_qq, shift - 12), 16)
        e_phase = sat(trunc(y_i * y_q, shift - 12), 16)

        # Loop updates
        gear = (agc_loop >> 16) & 7
        k_dc, k_gain, k_phase, k_agc = (geared_shift((agc_loop >> (4 * n)) & 0xF, self.age, gear)
                                        for n in range(4))
        if tracking:
            # A TRACK field of zero leaves its loop on the geared shift
            fields = [(agc_track >> (8 * n)) & 0x1F for n in range(4)]
            k_dc, k_gain, k_phase, k_agc = (min(field, TRACK_SHIFT_MAX) if field else geared
                                            for field, geared in
                                            zip(fields, (k_dc, k_gain, k_phase, k_agc)))
        self.age = min(self.age + 1, AGE_MAX)
        self.dc_i = self.dc_i + rnd(256 * d_i, k_dc)
        self.dc_q = self.dc_q + rnd(256 * d_q, k_dc)
        self.iq_phase = sat(self.iq_phase + sat(trunc(65536 * e_phase, k_phase), 29), 28)
        self.iq_gain = clamp(self.iq_gain + sat(trunc(32768 * e_gain, k_gain), 29), 0, C_MAX)
        self.gain = clamp(self.gain + sat(trunc(g24 * e_agc, 6 + k_agc), 31), G_MIN, G_MAX)
        self.level_block(s_ii + s_qq, mod, owed, level_step, age, agc_loop, update=True)
        return y_i, y_q

    def level_block(self, power_sum, mod, owed, level_step, age, agc_loop, update):
        """Block sums, block verdict and step detection of a job not marked LOS.

        age is the age as the job read it.
        """
        up, down, count = level_step & 0xFF, (level_step >> 8) & 0xFF, (level_step >> 16) & 0xF
        power, shift = target(mod)
        target_n = power >> (shift - 8)
        if update:
            p_n = min(trunc(power_sum, shift - 8), POWER_MAX)
            self.acc_up = sat(self.acc_up + p_n - trunc(target_n * up, 6), ACC_W)
            self.acc_down = sat(self.acc_down + p_n - trunc(target_n * down, 8), ACC_W)
            self.acc_mid = sat(self.acc_mid + p_n - target_n, ACC_W)
        quarter = self.quarter + owed
        self.quarter = quarter % BLOCK_QUARTERS
        if quarter < BLOCK_QUARTERS:
            return

        # Verdict of the block this job ends
        outside = self.acc_up > 0 or self.acc_down < 0
        near = (NEAR_WEIGHT * self.acc_mid + self.acc_down >= 0
                and NEAR_WEIGHT * self.acc_mid + self.acc_up <= 0)
        self.acc_up = self.acc_down = self.acc_mid = 0
        if not self.armed:
            # Arming waits for about five time constants of the AGC at its geared shifts, or
            # for about two and blocks near the target in a row, which run counts until then
            field = (agc_loop >> 12) & 0xF
            if not outside and age >= 1 << (field + ARM_GEAR):
                self.armed = True
                self.run = 0
            elif not outside and near and age >= 1 << field:
                self.run += 1
                if self.run >= ARM_BLOCKS:
                    self.armed = True
                    self.run = 0
            else:
                self.run = 0
        elif not outside:
            self.run = 0
        else:
            self.run = (self.run + 1) & RUN_MASK
            if count and self.run >= count:
                self.age = 0
                self.pending = self.hold = True
                self.armed = False
                self.run = 0
