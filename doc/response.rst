Response of the fixed chain
===========================

The fixed filters are the sinc5 /16, the droop FIR /2, the halfbands H1 to H(r+1) (one shared coefficient
set) and the halfband H6 after the resampler. Their coefficients are designed, quantized and checked by
``scripts/btm_coef_gen.py``, which writes ``rtl/btm_coef_pkg.sv``. The package must not be edited by hand.

Targets
-------

At every rate code r from 0 to 4, with fs = 4000 / 2^r Hz, the cascade of sinc, droop, H1 to H(r+1) and
H6 must be flat within +/-0.01 dB from 0 to 0.45 fs, and must attenuate by at least 130 dB every input
frequency that aliases into 0 to 0.45 fs at the H6 output rate 2 fs. The resampler and the final filter
are not part of this check.

Design
------

=============  =====  ==========  ===========  =========  ===================================================
Filter         Taps   Rate in     Fraction     CSD        Design
                                  bits         digits
=============  =====  ==========  ===========  =========  ===================================================
droop          32     64 kHz      24           202        minimax, 1/sinc5 to 1.8 kHz, stopband from 16 kHz
H1 to H5       19     32 to 2     24           65         halfband, passband edge 0.05625 of the input rate
                      kHz
H6             31     4 fs        24           99         halfband, passband edge 0.1125 of the input rate
=============  =====  ==========  ===========  =========  ===================================================

The droop passband is that of the fastest rate (0.45 x 4000 Hz). Its stopband starts at 16 kHz, which
keeps the gain below 1.027 at every frequency, and it attenuates the band that folds onto the passband at
its own decimation (30.2 to 32 kHz) by at least 134 dB. Each halfband is designed by the one-band method (a Parks-McClellan design of the
odd taps, interleaved with zeros around a centre tap of one half), with the passband edge at 0.45 fs
relative to the rate of the last stage that uses it. Coefficients are rounded to 24 fraction bits, and a
short search then moves single taps by one LSB while the stopband of the filter improves. Every
coefficient is stored with its CSD digits (``CsdPos`` minus ``CsdNeg``, no two adjacent digits nonzero).
The halfband DC gains are exactly 1. The droop DC gain is 1 + 2.4e-7.

The droop solve is a least-squares problem of 16 unknowns (condition number about 10^5), and its
result moves by about 10^-5 LSB from one numerical library to another. The generator therefore stops
with an error when a scaled coefficient lies within 10^-3 LSB of a rounding boundary, or when a step of
the search changes its measure by less than 10^-9 of it. The closest cases are 0.010 LSB and 2 x 10^-3.

The budgeted lengths meet the targets, so they are kept. Shorter halfbands leave too little margin for
quantization: 15 and 27 taps reach only about 131 and 135 dB before rounding.

Results
-------

Measured by ``make coef-check``, which runs ``scripts/btm_coef_gen.py`` on the quantized coefficients. The passband is
evaluated at 2001 points from 0 to 0.45 fs, and the alias bands on a grid of 0.00225 fs over 0 to
512 kHz.

====  =======  =================  =================  ====================
r     fs (Hz)  passband min (dB)  passband max (dB)  alias rejection (dB)
====  =======  =================  =================  ====================
0     4000     -0.000003          +0.000002          142.5
1     2000     -0.000000          +0.000003          140.9
2     1000     +0.000001          +0.000004          140.9
3     500      +0.000001          +0.000003          140.9
4     250      +0.000001          +0.000003          140.9
====  =======  =================  =================  ====================

The worst alias lies inside the H6 stopband (6.56 kHz at r = 0, 1.64 fs), so H6 sets the margin, about
11 dB above the target. The sums of the coefficient magnitudes, which bound the gain for any input,
are 1.373 (droop), 1.292 (H1 to H5) and 1.404 (H6).
