#!/usr/bin/env python3
"""Double-precision reference of the Batumi-DFE chain, judged on the records of a precision test.

The dump holds the modulator words that the local stages took, the 64-bit resampler position of every
stream at every tick, the gain, source and crossfade weight of the combiner for every pair tick, the
final filter and the records. The script runs sinc, droop and H1 to H(r+1) with upfirdn, the 16 x 512
polyphase interpolator with linear interpolation between phases at the dumped positions, H6, the
combiner and the final filter, all in double precision from the coefficient tables of the design, and
compares the records after every settling with it in 0 to 0.45 fs.
"""
import argparse
import os
import re
import sys

import numpy as np
from scipy.signal import upfirdn

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import btm_proto_gen  # noqa: E402

TARGET_DBFS = -135.0
MIN_SPAN = 32
FLAG_LOCKED = 1 << 3
FLAG_BAD = 0b11110011  # gap, settling, holdover, slewing, step, invalid
STATUS_INVALID = 1 << 3


class DumpError(Exception):
    pass


def coefficient_table(text, name):
    found = re.search(name + r"\[[^\]]*\]\s*=\s*'\{(.*?)\};", text, re.S)
    if not found:
        raise DumpError(f"no table {name} in the coefficient package")
    return [int(v.split("sd")[-1]) * (-1 if v.strip().startswith("-") else 1)
            for v in found.group(1).split(",")]


def halfband(side):
    taps = np.zeros(4 * len(side) - 1)
    centre = 2 * len(side) - 1
    taps[centre] = 0.5
    taps[centre + 1::2] = side
    taps[centre - 1::-2] = side
    return taps


def fixed_filters(path):
    text = open(path).read()
    sinc = np.ones(1)
    for _ in range(5):
        sinc = np.convolve(sinc, np.ones(16))
    droop = np.array(coefficient_table(text, "DroopCoef"), float) / 2.0**24
    droop = np.concatenate([droop, droop[::-1]])
    hb = halfband(np.array(coefficient_table(text, "HbCoef"), float) / 2.0**24)
    h6 = halfband(np.array(coefficient_table(text, "H6Coef"), float) / 2.0**24)
    return sinc / 2.0**20, droop, hb, h6


def prototype(path):
    lines = [line.strip() for line in open(path) if line.strip() and not line.startswith("//")]
    if len(lines) != btm_proto_gen.SIZE:
        raise DumpError(f"{path}: {len(lines)} entries")
    words = np.array([int(v, 16) for v in lines], np.int64)
    words -= (words >= 1 << 23) << 24
    return np.append(words / 2.0**btm_proto_gen.FRAC_BITS, 0.0)


def read_dump(path):
    dump = {"tone": [], "words": {}, "ticks": [], "pairs": {}, "records": [], "final": None}
    for number, line in enumerate(open(path), 1):
        field = line.split()
        try:
            if not field:
                continue
            elif field[0] == "param":
                dump.update({k: int(v) for k, v in zip(field[1::2], field[2::2])})
            elif field[0] == "epoch_gps":
                dump["epoch_gps"] = float(field[1])
            elif field[0] == "final":
                dump["final"] = np.array([int(v) for v in field[1:]], float) / 2.0**23
            elif field[0] == "tone":
                dump["tone"].append((int(field[1]),) + tuple(float(v) for v in field[2:5]))
            elif field[0] == "words":
                dump["words"].setdefault(int(field[1]), []).extend(int(v, 16) for v in field[2:])
            elif field[0] == "tick":
                dump["ticks"].append((int(field[1]), int(field[2]), int(field[3]),
                                      [int(v, 16) for v in field[4:]]))
            elif field[0] == "pair":
                dump["pairs"].setdefault(int(field[1]), []).append([int(v) for v in field[2:6]])
            elif field[0] == "record":
                dump["records"].append([int(v) for v in field[1:]])
            else:
                raise ValueError("unknown line")
        except (ValueError, IndexError) as error:
            raise DumpError(f"{path}:{number}: {error}: {line.strip()[:80]}")
    for key in ("channels", "modulators", "rate", "period_ms", "label0", "minimum", "restarts",
                "epoch_gps"):
        if key not in dump:
            raise DumpError(f"{path}: no {key}")
    streams = dump["channels"] * dump["modulators"]
    if dump["final"] is None or not dump["ticks"] or not dump["records"] or not dump["tone"]:
        raise DumpError(f"{path}: final filter, ticks, records or tones missing")
    if sorted(dump["words"]) != list(range(streams)):
        raise DumpError(f"{path}: words of streams {sorted(dump['words'])}, expected {streams}")
    if dump["modulators"] == 2 and sorted(dump["pairs"]) != list(range(dump["channels"])):
        raise DumpError(f"{path}: pair ticks missing")
    if dump["restarts"] or len({t[0] for t in dump["ticks"]}) != 1:
        raise DumpError(f"{path}: more than one generation")
    if any(len(t[3]) != streams for t in dump["ticks"]):
        raise DumpError(f"{path}: a tick without a position for every stream")
    if any(len(r) != 3 + 2 * dump["channels"] for r in dump["records"]):
        raise DumpError(f"{path}: a record without every channel")
    return dump


def local_chain(words, rate, sinc, droop, hb):
    """H(r+1) outputs of one stream from the generation's first word, zero state in every FIR."""
    bits = ((np.array(words, np.int64)[:, None] >> np.arange(16)) & 1).ravel()
    # the sinc history starts as the alternating sequence with bit -1 set
    before = np.where(np.arange(80, 0, -1) % 2 == 1, 1.0, -1.0)
    x = np.concatenate([[0.0], before, 2.0 * bits - 1.0])
    y = upfirdn(sinc, x, down=16)[6:]
    for stage in [droop] + [hb] * (rate + 1):
        y = upfirdn(stage, np.concatenate([[0.0], y]), down=2)[1:]
    return y[:len(bits) // (64 << rate)]


def resample(inputs, u, rate, kernel):
    """Output of the interpolator at positions u (input index in bits 63:38+r, two's complement)."""
    shift = 38 + rate
    u = np.array([v - (1 << 64) if v >> 63 else v for v in u], np.int64)
    n = u >> shift
    phi = (u & ((1 << shift) - 1)).astype(float) / 2.0**shift * btm_proto_gen.PHASES
    p = np.floor(phi).astype(np.int64)
    f = (phi - p)[:, None]
    index = btm_proto_gen.PHASES * np.arange(btm_proto_gen.TAPS) + p[:, None]
    coefficient = kernel[index] + f * (kernel[index + 1] - kernel[index])
    taken = n[:, None] + 8 - np.arange(btm_proto_gen.TAPS)
    if taken.max() >= len(inputs):
        raise DumpError(f"a tick reads input {taken.max()}, the words give {len(inputs)}")
    window = np.where(taken >= 0, inputs[np.maximum(taken, 0)], 0.0)
    return (coefficient * window).sum(axis=1)


def decimate(taps, x):
    """Output k of a FIR /2 whose newest input is 2k + 1, from zero state."""
    return upfirdn(taps, np.concatenate([[0.0], x]), down=2)[1:1 + len(x) // 2]


def reference(dump, inputs, kernel, h6, final):
    modulators = dump["modulators"]
    u = [t[3] for t in dump["ticks"]]
    grid = [decimate(h6, resample(inputs[s], [v[s] for v in u], dump["rate"], kernel))
            for s in range(len(inputs))]
    outputs = []
    for channel in range(dump["channels"]):
        a = grid[channel * modulators]
        if modulators == 1:
            combined = a
        else:
            pairs = np.array(dump["pairs"][channel], float)
            a, b = a[:len(pairs)], grid[channel * modulators + 1][:len(pairs)]
            if len(b) < len(pairs):
                raise DumpError(f"channel {channel}: {len(pairs)} pair ticks, {len(b)} H6 outputs")
            gb = pairs[:, 0] / 2.0**22 * b
            average = (a + gb) / 2.0
            origin = np.where(pairs[:, 3] > 0, gb, a)
            weight = np.floor(pairs[:, 2] / 2.0**16) / 2.0**16
            combined = np.select([pairs[:, 1] == 0, pairs[:, 1] == 1, pairs[:, 1] == 2],
                                 [a, gb, average], origin + (average - origin) * weight)
        outputs.append(decimate(final, combined))
    return np.array(outputs)


def passband_dbfs(deviation, fraction=0.45):
    window = np.hanning(len(deviation))
    power = np.abs(np.fft.rfft(deviation * window))**2 / np.sum(window**2)
    power[1:] *= 2.0
    band = np.fft.rfftfreq(len(deviation)) <= fraction
    return 10.0 * np.log10(np.sum(power[band]) / len(deviation) + 1e-60)


def fit_tone(times, samples, frequency):
    basis = np.stack([np.sin(2 * np.pi * frequency * times), np.cos(2 * np.pi * frequency * times),
                      np.ones_like(times)])
    s, c, _ = np.linalg.solve(basis @ basis.T, basis @ samples)
    return np.hypot(s, c), np.arctan2(c, s)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", help="dump written by a precision test (+dump=FILE)")
    parser.add_argument("--coef", default="rtl/btm_coef_pkg.sv")
    parser.add_argument("--prototype", default="dv/tests/cases/btm_prototype.hex")
    args = parser.parse_args()

    dump = read_dump(args.dump)
    sinc, droop, hb, h6 = fixed_filters(args.coef)
    rate, channels, modulators = dump["rate"], dump["channels"], dump["modulators"]
    final = dump["final"]
    if not dump["minimum"]:
        if len(final) % 2:
            raise DumpError("linear bank of odd length")
        final = np.concatenate([final[:len(final) // 2], final[len(final) // 2 - 1::-1]])
    inputs = [local_chain(dump["words"][s], rate, sinc, droop, hb)
              for s in range(channels * modulators)]
    rounded = reference(dump, inputs, prototype(args.prototype), h6, final)
    exact = reference(dump, inputs, np.append(btm_proto_gen.design(), 0.0), h6, final)

    # record m of the generation is the final output whose newest tick is 4m + 3
    output_of = {(t[1], t[2]): m for m, t in enumerate(dump["ticks"][3::4])}
    records = np.array(dump["records"], np.int64)
    missing = [tuple(r[:2]) for r in records if tuple(r[:2]) not in output_of]
    if missing:
        raise DumpError(f"{len(missing)} records without a reference output, first {missing[0]}")
    m = np.array([output_of[tuple(r[:2])] for r in records])
    if m.max() >= rounded.shape[1]:
        raise DumpError(f"record {m.max()} lies beyond the reference ({rounded.shape[1]} outputs)")
    samples = records[:, 3::2] / 2.0**23
    status = records[:, 4::2]
    if modulators == 2:
        source = np.array([np.array(dump["pairs"][c])[2 * m + 1, 1] for c in range(channels)]).T
        wrong = np.flatnonzero(np.any((status >> 4) & 3 != source, axis=1))
        if len(wrong):
            raise DumpError(f"{len(wrong)} records whose status source differs from the combiner's, "
                            f"first {records[wrong[0], 0]}/{records[wrong[0], 1]}")

    # compared span: from the first record after which every record is locked, settled and valid
    good = ((records[:, 2] & FLAG_LOCKED) > 0) & ((records[:, 2] & FLAG_BAD) == 0)
    good &= np.all((status & STATUS_INVALID) == 0, axis=1)
    bad = np.flatnonzero(~good)
    start = bad[-1] + 1 if len(bad) else 0
    span = len(records) - start
    print(f"records {len(records)}, compared {span} from record {start} "
          f"(label {records[start - 1 if span == 0 else start, 0]} index "
          f"{records[start - 1 if span == 0 else start, 1]}), rate {rate}, "
          f"{'minimum' if dump['minimum'] else 'linear'}-phase bank of {len(final)} taps")
    if span < MIN_SPAN:
        raise DumpError(f"only {span} records after settling, at least {MIN_SPAN} needed")

    worst = -400.0
    for channel in range(channels):
        got = samples[start:, channel]
        sources = (status[start:, channel] >> 4) & 3
        counts = ", ".join(f"{name} {np.sum(sources == k)}" for k, name in
                           enumerate(("A alone", "B alone", "average", "crossfade")))
        level = passband_dbfs(got - rounded[channel, m[start:]])
        other = passband_dbfs(got - exact[channel, m[start:]])
        worst = max(worst, level)
        print(f"channel {channel}: sources {counts}; passband deviation {level:.1f} dBFS rms "
              f"against the rounded prototype, {other:.1f} dBFS against the unrounded kernel")

        # the averaged tail on its own, when it is long enough to measure
        tail = len(sources) - (np.flatnonzero(sources != 2)[-1] + 1 if np.any(sources != 2) else 0)
        if tail >= MIN_SPAN:
            print(f"channel {channel}: last {tail} records averaged, passband deviation "
                  f"{passband_dbfs(got[-tail:] - rounded[channel, m[-tail:]]):.1f} dBFS rms")

    interval = 0.25e-3 * 2**rate
    times = (dump["epoch_gps"] + (records[:, 0] - dump["label0"]) * dump["period_ms"] * 1e-3
             + records[:, 1] * interval)[start:]
    for channel, amplitude, frequency, phase in dump["tone"]:
        fitted, fitted_phase = fit_tone(times, samples[start:, channel], frequency)
        lag = (np.mod(phase - fitted_phase + np.pi, 2 * np.pi) - np.pi) / (2 * np.pi * frequency)

        # phase delay of the bank at the tone, as a linear bank's (L - 1) / 2 samples or none
        omega = np.pi * frequency * interval
        response = np.sum(final * np.exp(-1j * omega * np.arange(len(final))))
        nominal = 0 if dump["minimum"] else (len(final) - 1) / 2
        bank = -(np.angle(response * np.exp(1j * omega * nominal))) / omega * interval / 2
        print(f"channel {channel}: tone {frequency:.4f} Hz amplitude {fitted:.7f} of {amplitude:.7f}, "
              f"records lag their tags by {lag * 1e9:.3f} ns, bank phase delay beyond its nominal "
              f"{bank * 1e9:.3f} ns")
    print(f"worst deviation {worst:.1f} dBFS against {TARGET_DBFS:.0f}: "
          f"{'pass' if worst < TARGET_DBFS else 'FAIL'}")
    return 0 if worst < TARGET_DBFS else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (DumpError, OSError) as error:
        sys.exit(f"error: {error}")
