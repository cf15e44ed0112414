#!/usr/bin/env python3
"""Fixed coefficients of the sinc to H6 chain."""

import argparse
import sys

import numpy as np
from scipy import signal

MOD_RATE = 1.024e6
SINC_RATE = 64e3
DROOP_TAPS = 32
HB_TAPS = 19
H6_TAPS = 31
FRAC_BITS = {"droop": 24, "hb": 24, "h6": 24}
GUARD_BITS = 6
SUM_W = 26 + GUARD_BITS
PASS_EDGE = 0.45
RIPPLE_DB = 0.01
REJECT_DB = 130.0
RATES = range(5)
ROUND_MARGIN = 1e-3
METRIC_MARGIN = 1e-9


def sinc5(f):
    x = np.pi * np.asarray(f, float) / MOD_RATE
    den = 16 * np.sin(x)
    out = np.ones_like(x)
    ok = np.abs(den) > 1e-12
    out[ok] = np.sin(16 * x[ok]) / den[ok]
    return out**5


def response(h, f, rate):
    out = np.zeros(len(f), complex)
    for i, tap in enumerate(h):
        if tap != 0:
            out += tap * np.exp(-2j * np.pi * f * i / rate)
    return np.abs(out)


def design_halfband(taps, pass_edge):
    # one-band design of the odd taps, then interleave with zeros
    g = signal.remez((taps + 1) // 2, [0, 2 * pass_edge], [1], fs=1)
    h = np.zeros(taps)
    h[0::2] = g / 2
    h[(taps - 1) // 2] = 0.5
    return h


def design_droop(taps, pass_hz, stop_hz):
    # minimax by reweighted least squares: inverse sinc5 in the passband
    half = taps // 2
    fp = np.linspace(0, pass_hz, 300)
    fst = np.linspace(stop_hz, SINC_RATE / 2, 600)
    grid = np.concatenate([fp, fst])
    want = np.concatenate([1 / sinc5(fp), np.zeros(len(fst))])
    weight = np.concatenate([np.ones(len(fp)), 30 * np.ones(len(fst))])
    basis = 2 * np.cos(2 * np.pi * np.outer(grid / SINC_RATE, half - 0.5 - np.arange(half)))
    for _ in range(100):
        c = np.linalg.lstsq(basis * weight[:, None], want * weight, rcond=None)[0]
        err = np.abs(basis @ c - want)
        weight *= 1 + err / err.max()
    return np.concatenate([c, c[::-1]])


def quantize(h, frac, metric):
    # the droop solve moves coefficients by about 1e-5 LSB between hosts, so a value nearer a
    # rounding boundary than ROUND_MARGIN, or a search step that nearly ties, stops the run
    scaled = h * 2**frac
    distance = np.abs(scaled - np.floor(scaled) - 0.5)
    if distance.min() < ROUND_MARGIN:
        sys.exit(f"error: tap {distance.argmin()} lies {distance.min():.1e} LSB from a rounding boundary")

    # round, then nudge single taps by one LSB while the metric improves
    q = np.round(scaled).astype(np.int64)
    n = len(q)
    best = metric(q)
    for _ in range(4):
        improved = False
        for i in range(n // 2 + 1):
            j = n - 1 - i
            if q[i] == 0 or i == j and h[i] == 0.5:
                continue
            for step in (-1, 1):
                trial = q.copy()
                trial[i] += step
                trial[j] = trial[i]
                value = metric(trial)
                if abs(value - best) < METRIC_MARGIN * best:
                    sys.exit(f"error: tap {i} step {step:+d} nearly ties the search metric")
                if value < best:
                    best, q, improved = value, trial, True
        if not improved:
            break
    return q


def csd(value, width):
    pos = neg = 0
    bit = 0
    while value != 0:
        if value & 1:
            digit = 2 - (value & 3)
            if digit > 0:
                pos |= 1 << bit
            else:
                neg |= 1 << bit
            value -= digit
        value >>= 1
        bit += 1
    if bit > width:
        raise ValueError("csd does not fit")
    return pos, neg


def chain(hd, hh, h6, rate, f):
    fs = 4000 / 2**rate
    total = sinc5(f) * response(hd, f, SINC_RATE)
    for stage in range(rate + 1):
        total *= response(hh, f, SINC_RATE / 2 / 2**stage)
    return total * response(h6, f, 4 * fs)


def check(hd, hh, h6):
    rows = []
    for rate in RATES:
        fs = 4000 / 2**rate
        step = PASS_EDGE * fs / 200
        f = np.arange(0, MOD_RATE / 2 + step, step)
        k = np.round(f / (2 * fs))
        alias = (k > 0) & (np.abs(f - k * 2 * fs) <= PASS_EDGE * fs)
        fp = np.linspace(0, PASS_EDGE * fs, 2001)
        gain = 20 * np.log10(chain(hd, hh, h6, rate, fp))
        reject = -20 * np.log10(chain(hd, hh, h6, rate, f[alias]).max())
        rows.append((rate, fs, gain.min(), gain.max(), reject))
    return rows


def droop_constant(coef, width):
    # sign-extension, negation, truncation and rounding constants of the droop tree
    frac = FRAC_BITS["droop"]
    low = frac - GUARD_BITS
    total = 2 ** (frac - 1)
    for value in coef:
        pos, neg = csd(int(value), width)
        for j in range(width):
            for mask, negated in ((pos, False), (neg, True)):
                if mask >> j & 1:
                    total -= 2 ** (24 + j)
                    if negated:
                        total += 2**j
                    if j < low:
                        total += (2 ** min(25, low - j) - 1) * 2**j / 2
    return int(np.floor(total / 2**low + 0.5)) % 2**SUM_W


def sv_list(values, width, signed):
    fmt = "{}'sd{}" if signed else "{}'h{:x}"
    items = []
    for v in values:
        v = int(v)
        if signed:
            items.append(("-" if v < 0 else "") + fmt.format(width, abs(v)))
        else:
            items.append(fmt.format(width, v))
    return "'{\n" + ",\n".join("      " + item for item in items) + "\n  }"


def write_pkg(path, hd, hh, h6):
    lines = [
        "// generated by scripts/btm_coef_gen.py, do not edit",
        "package btm_coef_pkg;",
        "",
    ]

    def block(prefix, taps, frac, width, side, centre=None):
        n = len(side)
        pos, neg = zip(*(csd(int(v), width) for v in side))
        lines.append(f"  localparam int unsigned {prefix}Taps = {taps};")
        lines.append(f"  localparam int unsigned {prefix}FracBits = {frac};")
        lines.append(f"  localparam int unsigned {prefix}CoefW = {width};")
        size = f"{prefix}Taps/2" if centre is None else f"({prefix}Taps+1)/4"
        lines.append(
            f"  localparam logic signed [{prefix}CoefW-1:0] {prefix}Coef[{size}] = {sv_list(side, width, True)};"
        )
        if centre is not None:
            lines.append(
                f"  localparam logic signed [{prefix}CoefW-1:0] {prefix}Centre = {width}'sd{int(centre)};"
            )
        for name, masks in (("CsdPos", pos), ("CsdNeg", neg)):
            lines.append(
                f"  localparam logic [{prefix}CoefW-1:0] {prefix}{name}[{size}] = {sv_list(masks, width, False)};"
            )
        lines.append("")
        assert n == (taps // 2 if centre is None else (taps + 1) // 4)

    wd = FRAC_BITS["droop"] + 1
    block("Droop", DROOP_TAPS, FRAC_BITS["droop"], wd, hd[: DROOP_TAPS // 2])
    lines.append(f"  localparam int unsigned DroopGuardBits = {GUARD_BITS};")
    lines.append(f"  localparam int unsigned DroopSumW = {SUM_W};")
    lines.append(
        f"  localparam logic [DroopSumW-1:0] DroopSumConst = {SUM_W}'h{droop_constant(hd[: DROOP_TAPS // 2], wd):x};"
    )
    lines.append("")
    for prefix, h, taps, frac in (("Hb", hh, HB_TAPS, FRAC_BITS["hb"]), ("H6", h6, H6_TAPS, FRAC_BITS["h6"])):
        c = (taps - 1) // 2
        side = [h[c - (2 * k + 1)] for k in range((taps + 1) // 4)]
        block(prefix, taps, frac, frac + 1, side, h[c])
    lines.append("endpackage")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="rtl/btm_coef_pkg.sv")
    args = parser.parse_args()

    top_pass = PASS_EDGE * 4000
    hb_edge = PASS_EDGE / 8
    h6_edge = PASS_EDGE / 4
    hd = design_droop(DROOP_TAPS, top_pass, SINC_RATE / 4)
    hh = design_halfband(HB_TAPS, hb_edge)
    h6 = design_halfband(H6_TAPS, h6_edge)

    def hb_metric(frac, edge):
        f = np.linspace(0.5 - edge, 0.5, 400)
        return lambda q: response(q / 2**frac, f, 1.0).max()

    def droop_metric(q):
        f = np.linspace(SINC_RATE / 2 - top_pass, SINC_RATE / 2, 400)
        return (sinc5(f) * response(q / 2 ** FRAC_BITS["droop"], f, SINC_RATE)).max()

    qd = quantize(hd, FRAC_BITS["droop"], droop_metric)
    qh = quantize(hh, FRAC_BITS["hb"], hb_metric(FRAC_BITS["hb"], hb_edge))
    q6 = quantize(h6, FRAC_BITS["h6"], hb_metric(FRAC_BITS["h6"], h6_edge))

    ok = True
    print("rate  fs (Hz)  passband min (dB)  passband max (dB)  alias rejection (dB)")
    for rate, fs, low, high, reject in check(
        qd / 2 ** FRAC_BITS["droop"], qh / 2 ** FRAC_BITS["hb"], q6 / 2 ** FRAC_BITS["h6"]
    ):
        print(f"{rate:4d}  {fs:7.1f}  {low:17.6f}  {high:17.6f}  {reject:20.1f}")
        ok &= -RIPPLE_DB <= low and high <= RIPPLE_DB and reject >= REJECT_DB
    for name, q, frac in (("droop", qd, "droop"), ("halfband H1-H5", qh, "hb"), ("halfband H6", q6, "h6")):
        digits = sum(bin(p | n).count("1") for p, n in (csd(int(v), 64) for v in q))
        scale = 2.0 ** FRAC_BITS[frac]
        print(
            f"{name}: {len(q)} taps, {digits} nonzero CSD digits, DC gain {q.sum() / scale:.9f},"
            f" sum of magnitudes {np.abs(q).sum() / scale:.4f}"
        )
    write_pkg(args.out, qd, qh, q6)
    print("targets met" if ok else "TARGETS NOT MET")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
