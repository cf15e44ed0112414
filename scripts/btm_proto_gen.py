#!/usr/bin/env python3
"""Resampler prototype: 16 taps x 512 phases, 24-bit coefficients with 22 fraction bits."""

import argparse
import math
import sys
import zlib

import numpy as np
from scipy import signal

TAPS = 16
PHASES = 512
SIZE = TAPS * PHASES
FRAC_BITS = 22
COEF_W = 24
PASS_EDGE = 0.1125
IMAGE_EDGE = 1 - PASS_EDGE
CUTOFF = 0.46
BETA = 17.0
LAMBDA_BITS = 18
MARGIN = 1e-6
SEARCH = 14
TONES = 63
UNIT = 2.0**40
GAIN_WEIGHT = 0.5
TIME_LIMIT = 5e-7


def bessel_i0(x):
    term = total = 1.0
    k = 1
    while term > 1e-18 * total:
        term *= (x / (2 * k)) ** 2
        total += term
        k += 1
    return total


def design():
    # kaiser-windowed sinc on the 512x grid, built from scalar libm calls only so that no
    # vector kernel or linear solve of the host library can move a coefficient
    half = SIZE // 2
    side = []
    for n in range(1, half):
        x = n / PHASES
        window = (bessel_i0(BETA * math.sqrt(1 - (n / half) ** 2)) - 1) / (bessel_i0(BETA) - 1)
        side.append(math.sin(2 * math.pi * CUTOFF * x) / (math.pi * x) * window)
    h = np.array([0.0] + side[::-1] + [2 * CUTOFF] + side)

    # unit gain at DC for every phase before rounding
    sums = np.array([math.fsum(h[p::PHASES]) for p in range(PHASES)])
    return h / sums[np.arange(SIZE) % PHASES]


def fail(message):
    sys.exit(f"error: {message}")


def quantize(h):
    one = 1 << FRAC_BITS
    scaled = h * one

    # refuse values that another host's last-bit difference could round the other way
    distance = np.abs(scaled - np.floor(scaled) - 0.5)
    if distance.min() < MARGIN:
        fail(f"entry {distance.argmin()} lies {distance.min():.1e} LSB from a rounding boundary")
    q = np.round(scaled).astype(np.int64)
    residual = scaled - q

    # phases 0 and 256 are their own mirrors and have no time error, so they only need their sum
    for p in (0, PHASES // 2):
        index = PHASES * np.arange(TAPS) + p
        short = one - q[index].sum()
        if short == 0:
            continue
        if p == 0:
            q[PHASES * (TAPS // 2)] += short
            continue
        index = index[: TAPS // 2]
        short //= 2
        step = int(np.sign(short))
        count = abs(short)
        key = step * residual[index]
        order = np.argsort(-key, kind="stable")
        if count > len(index):
            fail(f"phase {p} is {short} LSB short")
        if count < len(index) and key[order[count - 1]] - key[order[count]] < MARGIN:
            fail(f"phase {p} has a near tie in its correction order")
        for t in order[:count]:
            q[index[t]] += step
            q[SIZE - index[t]] += step

    # phase 512 - p is phase p reversed, so it takes the mirror of each choice
    for p in range(1, PHASES // 2):
        index = PHASES * np.arange(TAPS) + p
        for t, step in choose(p, q[index], residual[index]):
            q[index[t]] += step
            q[SIZE - index[t]] += step

    for p in range(PHASES):
        assert q[PHASES * np.arange(TAPS) + p].sum() == one, p
    assert np.all(q[1:] == q[1:][::-1]) and q[0] == 0
    assert q.max() < (1 << (COEF_W - 1)) and q.min() >= -(1 << (COEF_W - 1))
    return q


def choose(p, coef, residual):
    one = 1 << FRAC_BITS
    coef = [int(c) for c in coef]
    residual = [float(r) for r in residual]
    short = one - sum(coef)

    # only the taps rounded nearest one half may go the other way
    order = sorted(range(TAPS), key=lambda t: -abs(residual[t]))
    if abs(residual[order[SEARCH - 1]]) - abs(residual[order[SEARCH]]) < MARGIN:
        fail(f"phase {p} has a near tie in its choice of taps")
    taps = order[:SEARCH]
    steps = [1 if residual[t] > 0 else -1 for t in taps]

    # time error of the phase and gain error of its rounding at each tone, and their change per
    # step, in units of 2^-40 input period so that the search below is exact integer arithmetic.
    # The gain term keeps the images down, because they sum the phases' rounding errors in band.
    time = []
    gain = []
    time_step = []
    gain_step = []
    for i in range(1, TONES + 1):
        w = 2 * math.pi * PASS_EDGE * i / TONES
        theta = [w * (t - TAPS // 2 + p / PHASES) for t in range(TAPS)]
        cos = [math.cos(x) for x in theta]
        sin = [math.sin(x) for x in theta]
        re = math.fsum(c * x for c, x in zip(coef, cos)) / one
        im = -math.fsum(c * x for c, x in zip(coef, sin)) / one
        power = re * re + im * im
        time.append(round(math.atan2(im, re) / w * UNIT))
        error = -math.fsum(r * x for r, x in zip(residual, cos)) / one
        gain.append(round(GAIN_WEIGHT * error / w * UNIT))
        time_step.append([round(-s * (sin[t] * re + cos[t] * im) / power / one / w * UNIT)
                          for s, t in zip(steps, taps)])
        gain_step.append([round(GAIN_WEIGHT * s * cos[t] / one / w * UNIT) for s, t in zip(steps, taps)])

    # every pattern of steps, bit j of pattern m stepping taps[j]
    time = np.array([time], np.int64)
    gain = np.array([gain], np.int64)
    time_step = np.array(time_step, np.int64).T
    gain_step = np.array(gain_step, np.int64).T
    total = np.zeros(1, np.int64)
    for j in range(SEARCH):
        time = np.concatenate((time, time + time_step[j]))
        gain = np.concatenate((gain, gain + gain_step[j]))
        total = np.concatenate((total, total + steps[j]))
    cost = np.maximum(np.abs(time).max(axis=1), np.abs(gain).max(axis=1))
    cost[total != short] = np.iinfo(np.int64).max

    # equal costs go to the lower pattern; a last-bit difference of sin, cos or atan2 can move
    # each rounded term by one unit, so the two best patterns must lie further apart than that
    best, second = np.argsort(cost, kind="stable")[:2]
    if cost[best] == np.iinfo(np.int64).max:
        fail(f"phase {p} is {short} LSB short")
    if cost[second] - cost[best] <= 2 * (SEARCH + 1):
        fail(f"phase {p} has a near tie in its rounding choice")
    return [(taps[j], steps[j]) for j in range(SEARCH) if best >> j & 1]


def magnitude(h, n=1 << 21):
    spectrum = np.abs(np.fft.rfft(h, n))
    return np.arange(len(spectrum)) * PHASES / n, spectrum / spectrum[0]


def tone_gain(c, frac, f):
    offset = np.arange(TAPS) - 8 + frac
    return np.abs(np.exp(-2j * np.pi * np.outer(f, offset)) @ c)


def figures(h, q):
    hq = q / float(1 << FRAC_BITS)
    f, mag = magnitude(hq)
    passband = mag[f <= PASS_EDGE]
    images = np.zeros(len(f), bool)
    for k in range(1, PHASES // 2):
        images |= np.abs(f - k) <= PASS_EDGE
    db = lambda x: 20 * np.log10(x)
    print(f"passband ripple (prototype)    {db(passband.min()) * 1e3:+.4f} to "
          f"{db(passband.max()) * 1e3:+.4f} mdB")
    print(f"stopband from {IMAGE_EDGE}          {db(mag[f >= IMAGE_EDGE].max()):.1f} dB")
    print(f"images of the signal band      {db(mag[images].max()):.1f} dB")

    # every phase against an ideal delay
    tones = np.linspace(0, PASS_EDGE, 64)
    padded = np.append(hq, 0.0)
    worst_gain = 0.0
    worst_phase = 0.0
    worst_time = 0.0
    for p in range(PHASES):
        c = padded[PHASES * np.arange(TAPS) + p]
        offset = np.arange(TAPS) - 8 + p / PHASES
        response = np.exp(-2j * np.pi * np.outer(tones, offset)) @ c
        worst_gain = max(worst_gain, np.abs(db(np.abs(response))).max())
        worst_phase = max(worst_phase, np.abs(np.angle(response)).max())
        worst_time = max(worst_time, (np.abs(np.angle(response[1:])) / (2 * np.pi * tones[1:])).max())
    print(f"phase gain error in band       {worst_gain * 1e3:.4f} mdB")
    print(f"phase error in band            {worst_phase:.2e} rad")
    print(f"time error in band             {worst_time:.2e} of an input period")

    # interpolation at mid phase against the band-limited design, before and after rounding
    fine = signal.resample(np.concatenate((h, np.zeros(SIZE))), 2 * SIZE * 8)[: SIZE * 8 + 1]
    exact_pad = np.append(h, 0.0)
    coef = np.append(q, 0)
    lam = 1 << (LAMBDA_BITS - 1)
    linear_error = []
    fixed_error = []
    for p in range(PHASES):
        index = PHASES * np.arange(TAPS) + p
        exact = fine[8 * index + 4]
        linear = (exact_pad[index] + exact_pad[index + 1]) / 2
        fixed = 16 * coef[index] + np.floor((coef[index + 1] - coef[index]) * lam / 2**14)
        fixed = fixed / float(1 << (FRAC_BITS + 4))
        frac = (p + 0.5) / PHASES
        linear_error.append(tone_gain(linear - exact, frac, tones))
        fixed_error.append(tone_gain(fixed - exact, frac, tones))
    linear_error = np.array(linear_error)
    fixed_error = np.array(fixed_error)
    print(f"interpolation error, mid phase peak {db(linear_error.max()):.1f} dBFS, "
          f"{db(linear_error[:, tones <= 0.05].max()):.1f} dBFS up to 0.05")
    print(f"with rounded coefficients      peak {db(fixed_error.max()):.1f} dBFS, "
          f"rms {db(np.sqrt(np.mean(fixed_error**2))):.1f} dBFS")
    return worst_time


def crc(q):
    words = (q & ((1 << COEF_W) - 1)).astype("<u4")
    return zlib.crc32(words.tobytes()) & 0xFFFFFFFF


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases/btm_prototype.hex")
    args = parser.parse_args()
    h = design()
    q = quantize(h)
    print(f"{SIZE} coefficients, peak {q.max()} ({q.max() / 2**FRAC_BITS:.6f})")
    print(f"crc-32 of the load (bits 31:24 zero) 0x{crc(q):08x}")
    worst_time = figures(h, q)
    if worst_time > TIME_LIMIT:
        fail(f"time error {worst_time:.2e} of an input period exceeds {TIME_LIMIT:.0e}")
    with open(args.out, "w") as out:
        out.write("// generated by scripts/btm_proto_gen.py\n")
        for value in q:
            out.write(f"{int(value) & 0xFFFFFF:06x}\n")
    print(f"wrote {args.out}")


if __name__ == "__main__":
    main()
