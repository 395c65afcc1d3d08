#!/usr/bin/env python3
# =============================================================================
# farrow_design.py
# Band-optimized Farrow coefficients and their constant package
# =============================================================================
"""Designs the cubic Farrow sub-filters of the interpolator.

The sub-filters have eight taps and the polynomial runs in the centred fraction
m = mu - 1/2, so sub-filters 0 and 2 are symmetric and 1 and 3 antisymmetric
about the centre of the base interval. The coefficients minimize the squared
error over the fraction and over the band, weighted by the spectrum of a random
NRZ sequence through a Lorentzian pulse at the highest baud rate, shaped by
(1 + D) so that the error counts as it does after an equalizer to a target with
a null at half the baud rate. The response at DC is held at one.

Usage: farrow_design.py [--out rtl/urn_farrow_coef_pkg.sv]
"""

import argparse
import pathlib

import numpy as np

# =============================================================================
# Design parameters
# =============================================================================

ORDER = 3                    # cubic in the fraction
PAIRS = 4                    # eight taps, x[i-q] and x[i+1+q] for q = 0..3
COEF_FRAC = 10               # coefficient fraction bits
COEF_W = 12                  # coefficient word length, signed
BAUD_PER_SAMPLE = 0.97 * 1.01
BAND_EDGE = 0.5 * BAUD_PER_SAMPLE   # cycles per sample
PW50_BITS = (0.8, 1.0)
WEIGHT_FLOOR = 1e-3
DC_WEIGHT = 100.0

TAP_CENTRES = np.arange(PAIRS) + 0.5


# =============================================================================
# Signal model
# =============================================================================

def nrz_psd(freq, pw50_bits, band_edge=BAND_EDGE):
    """Readback spectrum of random NRZ, Lorentzian transition, ideal low-pass."""
    bit = 1.0 / BAUD_PER_SAMPLE
    pw50 = pw50_bits * bit
    dibit = 4.0 * np.sin(np.pi * freq * bit) ** 2
    pulse = np.exp(-2.0 * np.pi * pw50 * np.abs(freq))
    return np.where(np.abs(freq) <= band_edge, dibit * pulse, 0.0)


def response(coef, freq, m):
    """Farrow response at frequencies freq for centred fraction m."""
    resp = np.zeros(np.shape(freq), dtype=complex)
    for k in range(ORDER + 1):
        arg = 2.0 * np.pi * np.multiply.outer(freq, TAP_CENTRES)
        if k % 2 == 0:
            resp += m ** k * (2.0 * coef[k] * np.cos(arg)).sum(-1)
        else:
            resp += 1j * m ** k * (2.0 * coef[k] * np.sin(arg)).sum(-1)
    return resp


# =============================================================================
# Least-squares design
# =============================================================================

def nyquist_null(freq):
    """Power response of (1 + D) at the highest baud rate, one at DC."""
    return np.cos(np.pi * freq / BAUD_PER_SAMPLE) ** 2


def design(num_frac=32, num_freq=200):
    fracs = (np.arange(num_frac) + 0.5) / num_frac - 0.5
    freqs = np.concatenate(([0.0], (np.arange(num_freq) + 0.5) / num_freq * BAND_EDGE))
    weight = sum(nrz_psd(freqs, p) for p in PW50_BITS) * nyquist_null(freqs)
    weight = weight / weight.max() + WEIGHT_FLOOR
    weight[0] = DC_WEIGHT
    rows = []
    rhs = []
    for m in fracs:
        for f, w in zip(freqs, weight):
            root = np.sqrt(w)
            re_row = np.zeros((ORDER + 1) * PAIRS)
            im_row = np.zeros((ORDER + 1) * PAIRS)
            for k in range(ORDER + 1):
                cols = slice(k * PAIRS, (k + 1) * PAIRS)
                if k % 2 == 0:
                    re_row[cols] = 2.0 * np.cos(2 * np.pi * f * TAP_CENTRES) * m ** k
                else:
                    im_row[cols] = 2.0 * np.sin(2 * np.pi * f * TAP_CENTRES) * m ** k
            rows += [re_row * root, im_row * root]
            rhs += [np.cos(2 * np.pi * f * m) * root, np.sin(2 * np.pi * f * m) * root]
    sol, *_ = np.linalg.lstsq(np.array(rows), np.array(rhs), rcond=None)
    return sol.reshape(ORDER + 1, PAIRS)


def error_db(coef, pw50_bits, shaping=None, num_frac=128, num_freq=2000):
    """Interpolation error power below signal power, uniform fraction."""
    freqs = (np.arange(num_freq) + 0.5) / num_freq * BAND_EDGE
    psd = nrz_psd(freqs, pw50_bits)
    if shaping is not None:
        psd = psd * shaping(freqs)
    err = 0.0
    for m in (np.arange(num_frac) + 0.5) / num_frac - 0.5:
        err += np.sum(psd * np.abs(response(coef, freqs, m) - np.exp(2j * np.pi * freqs * m)) ** 2)
    return 10.0 * np.log10(err / num_frac / psd.sum())


# =============================================================================
# Quantization and canonical signed digits
# =============================================================================

def csd(value):
    """Canonical signed digits of an integer as (shift, sign) pairs."""
    digits = []
    shift = 0
    while value != 0:
        if value & 1:
            sign = 2 - (value & 3)
            digits.append((shift, sign))
            value -= sign
        value >>= 1
        shift += 1
    return digits


def package_text(coef_int, digits, max_digits):
    def table(rows, width):
        inner = []
        for row in rows:
            inner.append("'{" + ", ".join(f"{v:{width}d}" for v in row) + "}")
        return "'{\n    " + ",\n    ".join(inner) + "\n  }"

    shifts = []
    signs = []
    for k in range(ORDER + 1):
        shift_row = []
        sign_row = []
        for q in range(PAIRS):
            d = digits[k][q] + [(0, 0)] * (max_digits - len(digits[k][q]))
            shift_row.append([s for s, _ in d])
            sign_row.append([g for _, g in d])
        shifts.append(shift_row)
        signs.append(sign_row)

    def table3(cube, width):
        outer = []
        for plane in cube:
            inner = ["'{" + ", ".join(f"{v:{width}d}" for v in row) + "}" for row in plane]
            outer.append("'{\n      " + ",\n      ".join(inner) + "\n    }")
        return "'{\n    " + ",\n    ".join(outer) + "\n  }"

    return f"""// =============================================================================
// urn_farrow_coef_pkg.sv
// Farrow sub-filter coefficients of the interpolator
// =============================================================================
// Generated by scripts/farrow_design.py. Do not edit.

package urn_farrow_coef_pkg;

  localparam int unsigned FARROW_ORDER     = {ORDER};
  localparam int unsigned FARROW_PAIRS     = {PAIRS};
  localparam int unsigned FARROW_COEF_W    = {COEF_W};
  localparam int unsigned FARROW_COEF_FRAC = {COEF_FRAC};
  localparam int unsigned FARROW_DIGITS    = {max_digits};

  // coefficient of sub-filter k on pair q, in units of 2^-{COEF_FRAC}
  localparam int FARROW_COEF [FARROW_ORDER+1][FARROW_PAIRS] = {table(coef_int, 5)};

  // canonical signed digits of each coefficient, sign 0 marks an unused digit
  localparam int FARROW_SHIFT [FARROW_ORDER+1][FARROW_PAIRS][FARROW_DIGITS] = {table3(shifts, 2)};

  localparam int FARROW_SIGN [FARROW_ORDER+1][FARROW_PAIRS][FARROW_DIGITS] = {table3(signs, 2)};

endpackage
"""


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=str(pathlib.Path(__file__).resolve().parents[1]
                                             / "rtl" / "urn_farrow_coef_pkg.sv"))
    args = parser.parse_args()

    coef = design()
    coef_int = np.round(coef * 2 ** COEF_FRAC).astype(int)
    limit = 2 ** (COEF_W - 1)
    assert np.all(np.abs(coef_int) < limit), "coefficient out of range"
    coef_q = coef_int / 2.0 ** COEF_FRAC

    digits = [[csd(int(c)) for c in row] for row in coef_int]
    max_digits = max(len(d) for row in digits for d in row)

    pathlib.Path(args.out).write_text(package_text(coef_int.tolist(), digits, max_digits))

    print(f"coefficients (2^-{COEF_FRAC}), rows k = 0..{ORDER}, columns q = 0..{PAIRS - 1}")
    for k in range(ORDER + 1):
        print(f"  v{k}: " + " ".join(f"{c:6d}" for c in coef_int[k])
              + f"   sum |c| over 8 taps {2 * np.abs(coef_q[k]).sum():.3f}")
    print(f"CSD digits: max {max_digits}, total {sum(len(d) for row in digits for d in row)}")
    for pw in PW50_BITS:
        print(f"PW50 {pw:.1f} bit: error {error_db(coef, pw):6.2f} dB (double), "
              f"{error_db(coef_q, pw):6.2f} dB (quantized), "
              f"{error_db(coef_q, pw, nyquist_null):6.2f} dB after (1 + D)")
    print("largest error on one tone over the fraction, dB below the tone")
    for freq in (0.0, 0.1, 0.2, 0.245, 0.3, 0.35, 0.4, 0.45):
        worst = max(abs(response(coef_q, np.array([freq]), m)[0] - np.exp(2j * np.pi * freq * m))
                    for m in np.linspace(-0.5, 0.5, 257))
        print(f"  {freq:5.3f} cycle per sample: {20 * np.log10(max(worst, 1e-12)):6.1f} dB")


if __name__ == "__main__":
    main()
