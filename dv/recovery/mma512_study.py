#!/usr/bin/env python3
"""The multimodulus blind phase of dv/eq/cma_echo_study.py on 512-QAM behind a 2T echo.

Runs that study's open (carrier held) and closed (model channel) modes with the
512-QAM echo of the random run's channel 4 added to its cases. With --marginal
R1 is taken over the cross constellation's own distribution of one part,
E a_r^4 / E a_r^2 over its 512 points, in place of the mean over its distinct
axis levels. --moments gives the pull and gradient noise of both errors on the
cross constellation itself. --source PREFIX:CH replays channel CH of a top-level
log (+log=PREFIX) in the closed mode as the case "source", and --search TRIALS
runs the closed mode under the controller trials of cross_echo_study.py.
"""
import math
import os
import sys

import numpy as np

DV = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(DV, "eq"))
sys.path.insert(0, DV)

import cma_echo_study as study  # noqa: E402
import echo_start_study  # noqa: E402
from model import eq as eq_model  # noqa: E402
from model.constellation import points  # noqa: E402
from model.fixed import rnd, sat  # noqa: E402

# Echoes of the 512-QAM runs not among the study's cases (offset kHz, gain, delay, degrees)
study.CASES.update({"2t150": (30, 0.294, 2, 150), "2t150m": (-30, 0.294, 2, 150),
                    "2t90b": (-30, 0.246, 2, 90)})


def marginal_modulus(mod):
    part = points(mod)[:, 0].astype(float)
    return round(2**18 * (part ** 4).mean() / (part ** 2).mean())


def mma_error_marginal(value, mod):
    """Multimodulus error per component with R1 from the distribution of one part."""
    modulus = marginal_modulus(mod)
    _, shift = eq_model.cma_constants(mod)
    return tuple(sat(rnd(v * sat(rnd(v * v - modulus, shift), 16), 15), 16) for v in value)


def moments(mod, count=2_000_000, seed=1):
    """Pull on an echo term and gradient noise of the CMA and both MMA errors, level units."""
    rng = np.random.default_rng(seed)
    grid = points(mod).astype(float)
    a, b = (grid[rng.integers(len(grid), size=count)] @ np.array([1, 1j]) for _ in range(2))
    power = np.mean(np.abs(a) ** 2)
    modulus = np.mean(np.abs(a) ** 4) / power
    levels = np.unique(grid[:, 0])
    axes = {"MMA, axis levels": (levels ** 4).mean() / (levels ** 2).mean(),
            "MMA, marginal": (grid[:, 0] ** 4).mean() / (grid[:, 0] ** 2).mean()}

    def cma(y):
        return y * (np.abs(y) ** 2 - modulus)

    errors = [("CMA", cma)] + [
        (name, lambda y, r=r: y.real * (y.real ** 2 - r) + 1j * y.imag * (y.imag ** 2 - r))
        for name, r in axes.items()]
    echo = 0.01
    for name, error in errors:
        pull = (np.mean(error(a + echo * b) * np.conj(b)) / echo).real
        noise = np.mean(np.abs(error(a)) ** 2) * power
        bias = np.mean(error(a) * np.conj(a)).real / power
        print(f"{name}: pull {pull:.4g}, noise {noise:.4g}, noise / pull^2 "
              f"{10 * math.log10(noise / pull ** 2):.2f} dB, mean error along a {bias:.4g}")


def use_search(text):
    """The closed mode's channels take the study controller with these trials."""
    import model.channel
    from recovery.cross_echo_study import TRIALS, TrialRecovery
    trials = set(filter(None, text.split(",")))
    unknown = trials - set(TRIALS)
    if unknown:
        sys.exit(f"unknown trials {', '.join(sorted(unknown))}")
    model.channel.Recovery = lambda: TrialRecovery(trials)


def use_source(text):
    """Takes the case "source" from a top-level log, from the sample that gives its first records."""
    from recovery.cross_echo_study import load_source
    prefix, ch = text.rsplit(":", 1)
    samples, sent, _, words, offset = load_source(prefix, int(ch))
    study.CASES["source"] = (offset / 1e3, 0, 0, 0)
    study.synthesize = lambda *args: (samples, sent)
    echo_start_study.channel_words = lambda mod, rs: words


if __name__ == "__main__":
    if "--source" in sys.argv:
        where = sys.argv.index("--source")
        use_source(sys.argv[where + 1])
        del sys.argv[where:where + 2]
    if "--search" in sys.argv:
        where = sys.argv.index("--search")
        use_search(sys.argv[where + 1])
        del sys.argv[where:where + 2]
    if "--marginal" in sys.argv:
        sys.argv.remove("--marginal")
        study.mma_error = mma_error_marginal
    if "--moments" in sys.argv:
        moments(6)
        sys.exit(0)
    study.main()
