from model.fixed import trunc

FRAC_W = 28  # p and inc fraction bits
MU_W = 16
ONE = 1 << FRAC_W
P_RESET = -ONE


class NcoError(Exception):
    pass


class TimingNco:
    def __init__(self):
        self.p = P_RESET

    def restart(self):
        self.p = P_RESET

    def step(self, farrow_new, inc):
        """Returns ([(mu, base - 2), ...], owes_repeat) for one job."""
        self.phases = []  # full-precision positions of the interpolants taken, for the twin
        if inc <= 0:
            raise NcoError(f"increment {inc} is not positive")
        self.p -= farrow_new * ONE
        taken = []
        while self.p < -ONE and len(taken) < 2:
            base = -trunc(self.p, FRAC_W)
            if base not in (2, 3):
                raise NcoError(f"base {base} out of range at p = {self.p}")
            mu = trunc(self.p & (ONE - 1), FRAC_W - MU_W)
            taken.append((mu, base - 2))
            self.phases.append(self.p)
            self.p += inc
        return taken, self.p < -ONE
