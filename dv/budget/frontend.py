#!/usr/bin/env python3
import argparse
import math
import os
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import gen_case  # noqa: E402
from model.constellation import points  # noqa: E402
from model.twin import farrow_stream, halfband_taps, lagrange  # noqa: E402

# Stream sample n of each rate plan sits at input sample STREAM_TIME[plan] = (a, b): a * n + b
STREAM_TIME = {0: (0.5, -4.5), 1: (1.0, -9.0), 2: (2.0, -26.0)}
MF_SPAN = 16  # symbols each side of the ideal matched filter
SINC_HALF = 16  # stream samples each side of the exact interpolator
FIT_FROM = 1000  # first symbol used by the fits
LAGS = range(-12, 13)


def matched_filter(received, when, rolloff, rate, count, offset=0.0):
    """Ideal RRC matched filter sampled at symbol times k + offset."""
    sps_eff = gen_case.FS / rate
    out = np.zeros(count, dtype=complex)
    span = int(math.ceil(MF_SPAN * sps_eff)) + 2
    for k in range(count):
        centre = int(round((k + offset - when[0]) * sps_eff))
        first, last = max(centre - span, 0), min(centre + span, len(received))
        if first >= last:
            continue
        pulse = gen_case.rrc(when[first:last] - (k + offset), rolloff)
        out[k] = np.dot(received[first:last], pulse) / sps_eff
    return out


def resample(stream, plan, times, exact):
    """Stream interpolated at input-sample times, cubic as the Farrow or windowed sinc."""
    a, b = STREAM_TIME[plan]
    index = (times - b) / a
    base = np.floor(index).astype(int)
    mu = index - base
    if not exact:
        pick = [stream[np.clip(base + k, 0, len(stream) - 1)] for k in (-1, 0, 1, 2)]
        return lagrange(*pick, mu)
    out = np.zeros(len(times), dtype=complex)
    for k in range(-SINC_HALF + 1, SINC_HALF + 1):
        distance = mu - k
        weight = np.sinc(distance) * (0.5 + 0.5 * np.cos(np.pi * distance / (SINC_HALF + 1)))
        out += weight * stream[np.clip(base + k, 0, len(stream) - 1)]
    return out


def rrc_taps(rolloff, per_symbol, span):
    t = np.arange(-span * per_symbol, span * per_symbol + 1) / per_symbol
    taps = gen_case.rrc(t, rolloff)
    return taps / np.sum(taps)


def quarter_stream(received, plan, rate, count, exact, phase):
    """T/4 samples of the design's front end (rate filter, Farrow) at the exact symbol clock."""
    stream, _ = farrow_stream(received, plan)
    quarter = np.arange(4 * count) / 4.0 + phase
    times = (quarter - gen_case.SPAN) * gen_case.FS / rate
    return resample(stream, plan, times, exact)


def half_stream(quarter, shaping, rolloff):
    """The decimating lowpass (or a fixed RRC at T/4), every second output."""
    if shaping == "halfband" or shaping.startswith("t2:"):
        taps = halfband_taps()
    else:
        taps = rrc_taps(rolloff, 4, int(shaping))
    filtered = np.convolve(quarter, taps)[:len(quarter)]
    delay = (len(taps) - 1) // 2
    half = filtered[delay::2]
    if shaping.startswith("t2:"):
        taps = rrc_taps(rolloff, 2, int(shaping[3:]))
        delay = (len(taps) - 1) // 2
        half = np.convolve(half, taps)[delay:delay + len(half)]
    return half


def fit(stream, per_symbol, sent, taps, feedback, lag):
    """Least-squares FFE (and ideal DFE of past sent symbols), MER on the second half."""
    count = len(sent)
    first, last = FIT_FROM + 64, count - 64
    symbols = np.arange(first, last)
    centre = per_symbol * symbols + per_symbol * lag
    columns = [stream[centre + taps // 2 - k] for k in range(taps)]
    if feedback:
        columns += [sent[symbols - 1 - k] for k in range(feedback)]
    matrix = np.stack(columns, axis=1)
    target = sent[symbols]
    half = len(symbols) // 2
    weights = np.linalg.lstsq(matrix[:half], target[:half], rcond=None)[0]
    error = target[half:] - matrix[half:] @ weights
    return 10 * math.log10(np.mean(np.abs(target[half:]) ** 2) / np.mean(np.abs(error) ** 2))


def best_fit(stream, per_symbol, sent, taps, feedback):
    lag = max(LAGS, key=lambda lag: fit(stream[: per_symbol * 4000], per_symbol, sent[:4000], 8,
                                        0, lag))
    return max(fit(stream, per_symbol, sent, taps, feedback, lag + shift) for shift in (-1, 0, 1))


def run(job):
    mod, esn0, rate_ms, drift, rolloff, count, seed = job
    rs = rate_ms * 1e6
    rate = rs * (1 + drift * 1e-6)
    plan, _ = gen_case.rate_words(rs)
    signal, sent_points, when = gen_case.synthesize(rs, mod, count + 2 * gen_case.SPAN + 40,
                                                    rolloff=rolloff, drift_ppm=drift,
                                                    esn0=esn0, seed=seed)
    samples, _ = gen_case.quantize(signal)
    scale = 2 ** (gen_case.ADC_W - 1) * 10 ** (-12.0 / 20)
    received = (samples[:, 0] + 1j * samples[:, 1]) / scale
    energy = np.mean(np.sum(points(mod).astype(float) ** 2, axis=1))
    sent = (sent_points[:, 0] + 1j * sent_points[:, 1]) / np.sqrt(energy)
    sent = sent[:count]
    row = {}

    # Ideal matched filter at the symbol instants, no equalizer, with and without the noise
    ideal = matched_filter(received, when, rolloff, rate, count)
    error = np.mean(np.abs(ideal[FIT_FROM:] - sent[FIT_FROM:]) ** 2)
    row["mf"] = 10 * math.log10(1 / error)
    clean, _, _ = gen_case.synthesize(rs, mod, count + 2 * gen_case.SPAN + 40, rolloff=rolloff,
                                      drift_ppm=drift, seed=seed)
    clean = matched_filter(clean / scale, when, rolloff, rate, count)
    floor = np.mean(np.abs(clean[FIT_FROM:] - sent[FIT_FROM:]) ** 2)
    row["mf_floor"] = 10 * math.log10(floor)
    row["mf_noise"] = 10 * math.log10(1 / (error - floor))
    mf_half = np.stack([ideal, matched_filter(received, when, rolloff, rate, count, 0.5)],
                       axis=1).reshape(-1)
    row["mf_ls16"] = best_fit(mf_half, 2, sent, 16, 0)

    # Design front end, cubic and exact interpolator, before and after the decimator
    for exact in (False, True):
        quarter = quarter_stream(received, plan, rate, count, exact, 0.0)
        key = "exact" if exact else "cubic"
        row[f"{key}_t4_ls32"] = best_fit(quarter, 4, sent, 32, 0)
        half = half_stream(quarter, "halfband", rolloff)
        for taps in (16, 24, 32, 48):
            row[f"{key}_ls{taps}"] = best_fit(half, 2, sent, taps, 0)
        row[f"{key}_ls16_dfe"] = best_fit(half, 2, sent, 16, 16)
        if not exact:
            for span in (4, 6, 8):
                shaped = half_stream(quarter, str(span), rolloff)
                row[f"rrc{span}_ls16"] = best_fit(shaped, 2, sent, 16, 0)
                row[f"rrc{span}_ls16_dfe"] = best_fit(shaped, 2, sent, 16, 16)
    return job, row


def main():
    parser = argparse.ArgumentParser(description="Front-end and equalizer-length bounds, float.")
    parser.add_argument("--cases", default="qam256:30:5,qam256:35:5,qam1024:38:5",
                        help="modulation:Es/N0 dB:Msym/s, comma separated")
    parser.add_argument("--drift", default="0,50", help="ppm values, comma separated")
    parser.add_argument("--rolloff", type=float, default=0.15)
    parser.add_argument("--symbols", type=int, default=12000)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--max-mf-error", type=float, default=0.1,
                        help="fail when the noise after the ideal matched filter misses the "
                             "programmed Es/N0 by more, dB")
    args = parser.parse_args()

    jobs = []
    for text in args.cases.split(","):
        mod_name, esn0, rate = text.split(":")
        for drift in args.drift.split(","):
            jobs.append((gen_case.mod_code(mod_name), float(esn0), float(rate), float(drift),
                         args.rolloff, args.symbols, args.seed))
    with Pool(args.jobs) as pool:
        results = pool.map(run, jobs)
    failed = []
    for (mod, esn0, rate, drift, _, _, _), row in results:
        print(f"mod {mod} Es/N0 {esn0:g} dB {rate:g} Msym/s drift {drift:g} ppm: "
              + ", ".join(f"{key} {value:.2f}" for key, value in row.items()))
        if abs(row["mf_noise"] - esn0) > args.max_mf_error:
            failed.append(f"matched filter SNR {row['mf_noise']:.2f} dB at Es/N0 {esn0:g} dB")
    print("FAIL: " + ", ".join(failed) if failed else
          f"PASS: noise after the ideal matched filter within {args.max_mf_error} dB of the "
          "programmed Es/N0 in every case")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
