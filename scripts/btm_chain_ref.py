#!/usr/bin/env python3
"""Double-precision reference of the Batumi-DFE chain for a record dump of a top-level test.

The modulator bits of each channel's A stream (and B when the combiner averages) are run through
the cascade with the fixed coefficients of rtl/btm_coef_pkg.sv and the loaded final filter, in
floating point with upfirdn. The script aligns the reference to the records, reports the deviation
in the passband in dBFS rms against the -135 dBFS target, and fits the phase of every tone against
the time tags of the records.
"""
import argparse
import re
import sys

import numpy as np
from scipy.signal import correlate, fftconvolve

FULL_SCALE = 2.0**23
TARGET_DBFS = -135.0


def coefficient_table(text, name):
    body = re.search(name + r"\[[^\]]*\]\s*=\s*'\{(.*?)\};", text, re.S).group(1)
    return [int(v.split("sd")[-1]) * (-1 if v.strip().startswith("-") else 1)
            for v in body.split(",")]


def fixed_filters(path):
    text = open(path).read()
    droop = np.array(coefficient_table(text, "DroopCoef"), float) / 2.0**24
    droop = np.concatenate([droop, droop[::-1]])
    halfbands = []
    for name in ("HbCoef", "H6Coef"):
        side = np.array(coefficient_table(text, name), float) / 2.0**24
        taps = np.zeros(4 * len(side) - 1)
        centre = 2 * len(side) - 1
        taps[centre] = 0.5
        for k, value in enumerate(side):
            taps[centre + 2 * k + 1] = taps[centre - 2 * k - 1] = value
        halfbands.append(taps)
    return droop, halfbands[0], halfbands[1]


def read_dump(path):
    dump = {"tone": [], "bits": {}, "records": [], "final": None}
    for line in open(path):
        field = line.split()
        if not field or field[0].startswith("#"):
            continue
        if field[0] == "param":
            dump.update({k: int(v) for k, v in zip(field[1::2], field[2::2])})
        elif field[0] == "epoch_gps":
            dump["epoch_gps"] = float(field[1])
        elif field[0] == "final":
            dump["final"] = np.array([int(v) for v in field[1:]], float) / 2.0**23
        elif field[0] == "tone":
            dump["tone"].append((int(field[1]), float(field[2]), float(field[3]), float(field[4])))
        elif field[0] == "bits":
            stream = int(field[1])
            bits = np.array([int(c) for c in field[2]], np.int8)
            dump["bits"][stream] = np.concatenate([dump["bits"].get(stream, []), bits])
        elif field[0] == "record":
            dump["records"].append([int(v) for v in field[1:]])
    return dump


def cascade(rate, droop, halfband, h6, final):
    """One filter at the bit rate equal to the cascade, and its total decimation."""
    stages = [droop] + [halfband] * (rate + 1) + [h6] + ([] if final is None else [final])
    taps = np.ones(1)
    for _ in range(5):
        taps = np.convolve(taps, np.ones(16) / 16.0)
    factor = 16
    for stage in stages:
        spread = np.zeros((len(stage) - 1) * factor + 1)
        spread[::factor] = stage
        taps = np.convolve(taps, spread)
        factor *= 2
    return taps, factor


def align(full_rate, factor, samples, settle):
    """Decimation phase and lag of the records against the reference, by least squares."""
    tail = samples[settle:]
    best = None
    for phase in range(factor):
        reference_signal = full_rate[phase::factor]
        span = len(reference_signal) - len(samples) + 1
        if span <= 0:
            continue
        cross = correlate(reference_signal[settle:], tail, mode="valid", method="fft")[:span]
        energy = np.convolve(reference_signal[settle:]**2, np.ones(len(tail)), mode="valid")[:span]
        error = energy - 2.0 * cross
        lag = int(np.argmin(error))
        if best is None or error[lag] < best[2]:
            best = (phase, lag, error[lag])
    return best[0], best[1]


def passband_dbfs(deviation, fraction=0.45):
    spectrum = np.fft.rfft(deviation * np.hanning(len(deviation)))
    power = np.abs(spectrum)**2 / np.sum(np.hanning(len(deviation))**2)
    band = np.fft.rfftfreq(len(deviation)) <= fraction / 2.0
    rms = np.sqrt(2.0 * np.sum(power[band]) / len(deviation))
    return 20.0 * np.log10(rms + 1e-30)


def fit_tone(times, samples, frequency):
    basis = np.column_stack([np.sin(2 * np.pi * frequency * times),
                             np.cos(2 * np.pi * frequency * times), np.ones_like(times)])
    (s, c, _), *_ = np.linalg.lstsq(basis, samples, rcond=None)
    return np.hypot(s, c), np.arctan2(c, s)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", help="record dump written by a top-level test")
    parser.add_argument("--coef", default="rtl/btm_coef_pkg.sv")
    parser.add_argument("--settle", type=int, default=64, help="records skipped at the start")
    args = parser.parse_args()

    dump = read_dump(args.dump)
    droop, halfband, h6 = fixed_filters(args.coef)
    rate, channels, modulators = dump["rate"], dump["channels"], dump["modulators"]
    interval = 0.25e-3 * 2**rate
    records = np.array(dump["records"], float)
    labels, indices, samples = records[:, 0], records[:, 1], records[:, 3:] / FULL_SCALE
    per_pulse = dump["period_ms"] * 4 // 2**rate
    times = (dump.get("epoch_gps", 0.0) + (labels - dump["label0"]) * dump["period_ms"] * 1e-3
             + indices * interval)
    worst = -400.0
    taps, factor = cascade(rate, droop, halfband, h6, dump["final"])
    for channel in range(channels):
        streams = [channel * modulators + m for m in range(dump.get("averaged", 1))]
        full_rate = np.mean([fftconvolve(2.0 * dump["bits"][s] - 1.0, taps) for s in streams], axis=0)
        phase, lag = align(full_rate, factor, samples[:, channel], args.settle)
        ref = full_rate[phase::factor][lag:lag + len(samples)]
        deviation = samples[args.settle:, channel] - ref[args.settle:]
        level = passband_dbfs(deviation)
        worst = max(worst, level)
        print(f"channel {channel}: phase {phase} of {factor}, lag {lag}, passband deviation "
              f"{level:.1f} dBFS rms")
    for channel, amplitude, frequency, phase in dump["tone"]:
        fitted, fitted_phase = fit_tone(times[args.settle:], samples[args.settle:, channel],
                                        frequency)
        lag = np.mod(phase - fitted_phase, 2 * np.pi) / (2 * np.pi * frequency)
        print(f"channel {channel}: tone {frequency:.3f} Hz amplitude {fitted:.6f} of "
              f"{amplitude:.6f}, records lag their tags by {lag * 1e6:.3f} us "
              f"modulo {1e6 / frequency:.1f} us")
    print(f"records {len(records)}, {per_pulse} per pulse, worst deviation {worst:.1f} dBFS "
          f"against {TARGET_DBFS:.0f}")
    return 0 if worst < TARGET_DBFS else 1


if __name__ == "__main__":
    sys.exit(main())
