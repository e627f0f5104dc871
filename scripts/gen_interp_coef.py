#!/usr/bin/env python3
"""Writes the cubic Lagrange coefficient table of the lane interpolator and reports its response."""

import cmath
import itertools
import math
import sys
from fractions import Fraction
from pathlib import Path

PHASES = 16
TAPS = 4
COEF_W = 12
COEF_FRAC = 10
ONE = 1 << COEF_FRAC
# Taps q-1 and q+2 are never positive and taps q and q+1 never negative. The RTL
# holds every coefficient as radix-4 digits from -2 to 2, one per position of
# SIGNS. Where a position's digit has the same sign in every phase, the table
# sets its negative flag for a zero digit too, so the flag is a constant, which
# ubf_interpolator holds in its own parameters, and the complement of that row
# costs no gate. The constant row OFFSET of the
# interpolator takes out the complements. The interpolator adds the taps in
# offset binary u = x + 2048, scaled by each digit, and keeps SUM_W bits of the
# sum with OUT_SHIFT bits below the output.
TAP_SIGNS = (-1, 1, 1, -1)
SIGNS = (
    ("+-", "+-", "+-", "-"),
    ("+-", "-", "+-", "+-", "+-", "+"),
    ("+-", "-", "+-", "+-", "+-", "+"),
    ("+-", "+-", "+-", "-"),
)
DIGITS = tuple(len(signs) for signs in SIGNS)
ROW_W = 13
SUM_W = 23
OUT_SHIFT = 6
# Band of the stated response, in cycles per sample (7.5 MHz at 37.5 MSPS)
BAND = 0.2
BAND_POINTS = 400


def lagrange(mu):
    """Exact cubic Lagrange weights for the taps at -1, 0, 1, 2."""
    nodes = (-1, 0, 1, 2)
    weights = []
    for k, node in enumerate(nodes):
        weight = Fraction(1)
        for m, other in enumerate(nodes):
            if m != k:
                weight *= Fraction(mu - other, node - other)
        weights.append(weight)
    return weights


def round_half_away(value):
    if value >= 0:
        return int(value + Fraction(1, 2))
    return -int(-value + Fraction(1, 2))


def booth(value, digits):
    """Radix-4 Booth digits (-2 to 2) of a signed value, least significant first."""
    bits = value % (1 << (2 * digits))
    result = []
    previous = 0
    for i in range(digits):
        low = (bits >> (2 * i)) & 1
        high = (bits >> (2 * i + 1)) & 1
        result.append(-2 * high + low + previous)
        previous = high
    return result


def signed_digits(value, signs):
    """Radix-4 digits of value, least significant first, within the signs of each position.

    A position marked + takes 0 to 2, one marked - takes 0 to -2, and one marked
    +- any digit from -2 to 2. Of the digit strings that fit, the one closest to
    the Booth digits of value is taken.
    """
    allowed = {"+": (0, 1, 2), "-": (0, -1, -2), "+-": (-2, -1, 0, 1, 2)}
    reference = booth(value, len(signs))
    fits = [d for d in itertools.product(*(allowed[sign] for sign in signs))
            if sum(digit * 4**i for i, digit in enumerate(d)) == value]
    assert fits, f"{value} has no digits with signs {signs}"
    return list(min(fits, key=lambda d: sum(a != b for a, b in zip(d, reference))))


def quantize(weights):
    coefs = [round_half_away(w * ONE) for w in weights]
    # The rounding residue goes to the largest tap, so the DC gain stays exactly 1.0
    residue = ONE - sum(coefs)
    largest = max(range(TAPS), key=lambda k: abs(weights[k]))
    coefs[largest] += residue
    return coefs


def table():
    rows = [quantize(lagrange(Fraction(p, PHASES))) for p in range(PHASES)]
    limit = 1 << (COEF_W - 1)
    for row in rows:
        assert sum(row) == ONE
        assert all(-limit <= c < limit for c in row)
        for c, sign, signs in zip(row, TAP_SIGNS, SIGNS):
            assert c * sign >= 0
            assert sum(d * 4**i for i, d in enumerate(signed_digits(c, signs))) == c
    assert rows[0] == [0, ONE, 0, 0]
    return rows


def response_error(rows, band=BAND):
    """Largest |H_p(f) - exp(j 2 pi f p/16)| over every phase and 0 <= f <= band."""
    worst = 0.0
    for phase, row in enumerate(rows):
        mu = phase / PHASES
        for n in range(BAND_POINTS + 1):
            f = band * n / BAND_POINTS
            response = sum(c / ONE * cmath.exp(2j * math.pi * f * (k - 1)) for k, c in enumerate(row))
            worst = max(worst, abs(response - cmath.exp(2j * math.pi * f * mu)))
    return worst


def negative_flags(c, signs):
    """Negative flag of every digit, set for a zero digit at a position marked -."""
    return [d < 0 or (d == 0 and sign == "-") for d, sign in zip(signed_digits(c, signs), signs)]


def offset_row(row):
    """Constant row of one phase, modulo 2^SUM_W.

    A row with its negative flag set enters as the ROW_W-bit complement of its
    multiple of u, which is short of the true value by 2^ROW_W - 1. The offset
    binary of the taps adds 2048 times the coefficients, which sum to one. Half
    an output LSB gives the rounding.
    """
    value = (1 << (OUT_SHIFT - 1)) - 2048 * ONE
    for c, signs in zip(row, SIGNS):
        for i, negative in enumerate(negative_flags(c, signs)):
            if negative:
                value += (1 - (1 << ROW_W)) * 4**i
    return value % (1 << SUM_W)


def digit_code(d, negative):
    """Digit as {negative, times two, times one}."""
    return (4 if negative else 0) | (2 if abs(d) == 2 else 0) | (1 if abs(d) == 1 else 0)


def write_rtl(rows, path):
    names = ("digits_m1_o", "digits_0_o", "digits_p1_o", "digits_p2_o")
    lines = [
        "// Generated by scripts/gen_interp_coef.py, do not edit.",
        "// Cubic Lagrange coefficients of taps q-1 .. q+2, signed Q2.10, as radix-4",
        "// digits {negative, times two, times one}, least significant first, and the",
        "// constant row of ubf_interpolator for each phase.",
        "module ubf_interp_coef",
        "  import ubf_pkg::*;",
        "(",
        "    input  logic [PHASE_W-1:0] phase_i,",
    ]
    for name, digits in zip(names, DIGITS):
        lines.append(f"    output logic [{digits - 1}:0][2:0] {name},")
    lines += [
        f"    output logic [{SUM_W - 1}:0] offset_o",
        ");",
        "",
        "  always_comb begin",
        "    case (phase_i)",
    ]
    for phase, row in enumerate(rows):
        values = []
        for c, signs, digits in zip(row, SIGNS, DIGITS):
            code = 0
            flags = negative_flags(c, signs)
            for i, d in enumerate(signed_digits(c, signs)):
                code |= digit_code(d, flags[i]) << (3 * i)
            values.append(f"{3 * digits}'o{code:0{digits}o}")
        values.append(f"{SUM_W}'d{offset_row(row)}")
        label = f"4'd{phase}:"
        lines.append(f"      {label:<7}{{{', '.join(names)}, offset_o}} =")
        lines.append(f"          {{{', '.join(values)}}};")
    lines += [
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    path.write_text("\n".join(lines))


def write_text(rows, path):
    lines = [f"# Generated by scripts/gen_interp_coef.py: phase 0..15, taps q-1 .. q+2, signed Q2.{COEF_FRAC}"]
    lines += [" ".join(str(c) for c in row) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def main():
    root = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).resolve().parent.parent
    rows = table()
    write_rtl(rows, root / "rtl" / "lane" / "ubf_interp_coef.sv")
    write_text(rows, root / "dv" / "common" / "interp_coef.txt")
    exact = [[float(w) * ONE for w in lagrange(Fraction(p, PHASES))] for p in range(PHASES)]
    for band in (0.1, 0.15, BAND):
        print(f"largest error against an ideal delay over 0 to {band} fs: "
              f"{20 * math.log10(response_error(rows, band)):.2f} dB "
              f"(unquantized Lagrange {20 * math.log10(response_error(exact, band)):.2f} dB)")


if __name__ == "__main__":
    main()
