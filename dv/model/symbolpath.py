from model.carrier_loop import CarrierLoop
from model.eq import Equalizer
from model.slicer import slice_point

# Register reset values
EQ_STEP_RESET = 0x4000C988
EQ_DIVERGE_RESET = 0x01004000
PROFILE_RESET = 0x1E872186
STATS_WINDOW_RESET = 4096
EQ_ANCHOR_RESET = 0
EQ_PHASE_RESET = 0


def carrier_cfg(mod, acq_det=0, tau_acq=0, tau_narrow=0, freq_window=2**30,
                freq_limit=2**31, scurve=False, scurve_det=0, scurve_phase=0, ring_w=0):
    return {"mod": mod, "acq_det": acq_det, "tau_acq": tau_acq, "tau_narrow": tau_narrow,
            "freq_window": freq_window, "freq_limit": freq_limit, "scurve": scurve,
            "scurve_det": scurve_det, "scurve_phase": scurve_phase, "ring_w": ring_w}


class SymbolPath:
    """Equalizer, rotator, slicer and carrier loop of one channel, one T/2 pair per job.

    The caller gives every job's gear, freeze, centre load and equalizer
    mode. channel.py takes them from the recovery controller instead.
    """

    def __init__(self, mod, cfg=None, eq_step=EQ_STEP_RESET, eq_diverge=EQ_DIVERGE_RESET,
                 profile=PROFILE_RESET, stats_window=STATS_WINDOW_RESET,
                 eq_anchor=EQ_ANCHOR_RESET, eq_phase=EQ_PHASE_RESET):
        self.mod = mod
        self.cfg = cfg or carrier_cfg(mod)
        self.eq_step = eq_step
        self.eq_diverge = eq_diverge
        self.profile = profile
        self.stats_window = stats_window
        self.eq_anchor = eq_anchor
        self.eq_phase = eq_phase
        self.eq = Equalizer(eq_anchor)
        self.carrier = CarrierLoop()

    def step(self, mid, ontime, ctl, reinit=False):
        """ctl holds gear, freeze, centre_load, centre and eq_mode."""
        y, centre = self.eq.filter(mid, ontime, ctl["eq_mode"], self.eq_step, reinit,
                                   self.eq_anchor, self.mod,
                                   eq_fine=(self.eq_phase >> 24) & 0xF)
        z = self.carrier.derotate(y, centre, self.cfg, reinit)
        q = self.eq.slicer_input(z)
        decision, err = slice_point(q[0], q[1], self.mod)
        out = self.carrier.update(q, decision, err, ctl, self.cfg, self.profile,
                                  self.stats_window)
        back = self.eq.back_error(q, err)
        if back is not err:
            out["err_ffe"] = self.carrier.back(back)
        out["diverge"] = self.eq.finish(decision, err, out["err_ffe"], self.mod, self.eq_diverge)
        out.update({"y": y, "centre": centre, "z": z, "q": q, "decision": decision, "err": err})
        return out
