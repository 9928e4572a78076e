#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import gen_case  # noqa: E402
from model.constellation import points  # noqa: E402
from model.eq import EQ_CMA, EQ_DD  # noqa: E402
from model.carrier_loop import GEAR_ACQ, GEAR_NARROW, GEAR_TRACK  # noqa: E402
from model.samplepath import SamplePath  # noqa: E402
from model.symbolpath import SymbolPath, carrier_cfg  # noqa: E402


def schedule(n, cma, narrow, track):
    """Gear and equalizer mode by symbol, in place of the recovery controller."""
    if n < narrow:
        gear, mode = GEAR_ACQ, EQ_CMA
    elif n < track:
        gear, mode = GEAR_NARROW, EQ_CMA
    else:
        gear, mode = GEAR_TRACK, EQ_DD
    if n < cma:
        mode = EQ_CMA
    return {"gear": gear, "freeze": False, "centre_load": n == 0, "centre": 0, "eq_mode": mode}


def symbol_errors(decisions, sent):
    """Fewest symbol errors over the alignments and the four rotations."""
    best = None
    values = decisions[:, 0] + 1j * decisions[:, 1]
    sent = sent[:, 0] + 1j * sent[:, 1]
    for lag in range(0, len(sent) - len(values) + 1):
        window = sent[lag:lag + len(values)]
        for turn in (1, 1j, -1, -1j):
            errors = int(np.count_nonzero(values != window * turn))
            if best is None or errors < best:
                best = errors
    return best


def main():
    parser = argparse.ArgumentParser(description="Sample and symbol path of one channel on a case.")
    parser.add_argument("--rs", type=float, default=5.0, help="Msym/s")
    parser.add_argument("--mod", default="qam256")
    parser.add_argument("--esn0", type=float, default=30.0)
    parser.add_argument("--drift", type=float, default=50.0, help="ppm")
    parser.add_argument("--symbols", type=int, default=16000)
    parser.add_argument("--track", type=int, default=8000, help="first symbol in TRACK with DD")
    parser.add_argument("--agc-loop", type=lambda text: int(text, 0), default=0xCEEE)
    parser.add_argument("--timing-loop", type=lambda text: int(text, 0), default=0x01001006)
    parser.add_argument("--min-mer", type=float, default=None, help="fail below this, dB")
    parser.add_argument("--max-ser", type=float, default=None, help="fail above this symbol error rate")
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()

    rs = args.rs * 1e6
    mod = gen_case.mod_code(args.mod)
    signal, sent, _ = gen_case.synthesize(rs, mod, args.symbols, drift_ppm=args.drift,
                                          esn0=args.esn0, seed=args.seed)
    samples, _ = gen_case.quantize(signal)
    plan, inc = gen_case.rate_words(rs)
    t2 = SamplePath(plan, inc, mod, args.agc_loop, args.timing_loop).run(samples)
    if any(t2[k]["ontime"] != k % 2 for k in range(len(t2))):
        print("FAIL: T/2 samples out of mid, on-time order")
        sys.exit(1)

    path = SymbolPath(mod, carrier_cfg(mod, freq_window=2**28))
    power = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1)) * 512**2
    errors, decisions = [], []
    for n in range(len(t2) // 2):
        mid, ontime = t2[2 * n], t2[2 * n + 1]
        ctl = schedule(n, args.track - 2000, args.track - 2000, args.track)
        out = path.step((mid["i"], mid["q"]), (ontime["i"], ontime["q"]), ctl, reinit=n == 0)
        errors.append(out["err"][0] ** 2 + out["err"][1] ** 2)
        decisions.append(out["decision"])
        if n % 2000 == 1999:
            mer = 10 * np.log10(power / np.mean(errors[-2000:]))
            print(f"symbol {n + 1}: MER {mer:.1f} dB, loop frequency {out['loop_freq'] / 2**32 * rs:.0f} Hz, "
                  f"coarse {out['coarse_freq'] / 2**32 * rs:.0f} Hz")

    tail = min(2000, len(errors) - args.track)
    mer = 10 * np.log10(power / np.mean(errors[-tail:]))
    wrong = symbol_errors(np.array(decisions[-tail:]), sent)
    print(f"last {tail} symbols: MER {mer:.1f} dB, {wrong} symbol errors")
    problems = []
    if args.min_mer is not None and mer < args.min_mer:
        problems.append(f"MER {mer:.1f} dB below {args.min_mer} dB")
    if args.max_ser is not None and wrong > args.max_ser * tail:
        problems.append(f"{wrong} symbol errors in {tail}")
    if args.min_mer is not None or args.max_ser is not None:
        print("FAIL: " + ", ".join(problems) if problems else "PASS")
        sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
