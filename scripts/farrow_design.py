#!/usr/bin/env python3
# =============================================================================
# farrow_design.py
# Band-optimized Farrow coefficients and their constant package
# =============================================================================
"""Designs the cubic Farrow sub-filters of the interpolator.

The polynomial runs in the centred fraction m = mu - 1/2, so sub-filters 0 and 2
are symmetric and 1 and 3 antisymmetric about the centre of the base interval.
The coefficients minimize the squared error over the fraction and over the
band, weighted as the error counts after the equalizer. The readback is random
NRZ through a Lorentzian transition response at the highest baud rate and the
eighth-order Butterworth low-pass ahead of the ADC, folded about the sample
rate. The equalizer is the infinite-length MMSE filter to the best monic
three-tap target, so the error at frequency f is weighted by |T(f)|^2 times
(SNR / (1 + SNR))^2. The response at DC is held at one.

Usage: farrow_design.py [--pairs N] [--out rtl/urn_farrow_coef_pkg.sv]
"""

import argparse
import pathlib

import numpy as np

# =============================================================================
# Design parameters
# =============================================================================

ORDER = 3                    # cubic in the fraction
PAIRS = 10                   # 20 taps, x[i-q] and x[i+1+q] for q = 0..9
COEF_FRAC = 10               # coefficient fraction bits
COEF_W = 12                  # coefficient word length, signed
BAUD_PER_SAMPLE = 0.97 * 1.01
PW50_BITS = (0.8, 1.0, 1.2)

# analog filter ahead of the ADC
FILTER_ORDER = 8
FILTER_CUTOFF = min(0.5 * BAUD_PER_SAMPLE, 0.37)   # cycles per sample

# channel of the accuracy tests, in ADC LSBs
AMPLITUDE = 18.0
NOISE_RMS = 0.8
READERS = 3
TARGET_TAPS = 3

WEIGHT_FLOOR = 1e-4
DC_WEIGHT = 100.0
ALIASES = 3


# =============================================================================
# Signal model
# =============================================================================

def filter_power(freq):
    return 1.0 / (1.0 + (np.abs(freq) / FILTER_CUTOFF) ** (2 * FILTER_ORDER))


def readback_psd(freq, pw50_bits):
    """Sampled readback of random NRZ, folded into [0, 1/2), ADC LSB^2."""
    bit = 1.0 / BAUD_PER_SAMPLE
    pw50 = pw50_bits * bit
    total = np.zeros(np.shape(freq))
    for alias in range(-ALIASES, ALIASES + 1):
        f = freq + alias
        transition = 0.5 * np.pi * pw50 * np.exp(-np.pi * pw50 * np.abs(f))
        total += (AMPLITUDE ** 2 * BAUD_PER_SAMPLE * np.sin(np.pi * f * bit) ** 2
                  * transition ** 2 * filter_power(f))
    return total


def noise_psd(freq):
    """Electronic noise through the filter, folded, plus ADC rounding."""
    total = np.full(np.shape(freq), 1.0 / 12.0)
    for alias in range(-ALIASES, ALIASES + 1):
        total += NOISE_RMS ** 2 * filter_power(freq + alias)
    return total


def equalized_weight(freq, pw50_bits):
    """Power of the interpolation error after the MMSE equalizer, per unit error.

    Returns the weight and the MMSE error density, both per unit bit power.
    """
    snr = READERS * readback_psd(freq, pw50_bits) / noise_psd(freq)
    loss = 1.0 / (1.0 + snr)
    lags = np.arange(TARGET_TAPS)
    corr = np.array([np.mean(loss * np.cos(2 * np.pi * freq * k / BAUD_PER_SAMPLE))
                     for k in lags])
    toeplitz = np.array([[corr[abs(i - j)] for j in range(1, TARGET_TAPS)]
                         for i in range(1, TARGET_TAPS)])
    taps = np.concatenate(([1.0], np.linalg.solve(toeplitz, -corr[1:])))
    target = np.abs(np.exp(-2j * np.pi * np.outer(freq, lags) / BAUD_PER_SAMPLE) @ taps) ** 2
    return target * (snr / (1.0 + snr)) ** 2, target * loss


# =============================================================================
# Farrow response
# =============================================================================

def tap_centres(pairs):
    return np.arange(pairs) + 0.5


def response(coef, freq, m):
    """Farrow response at frequencies freq for centred fraction m."""
    centres = tap_centres(coef.shape[1])
    resp = np.zeros(np.shape(freq), dtype=complex)
    arg = 2.0 * np.pi * np.multiply.outer(freq, centres)
    for k in range(ORDER + 1):
        if k % 2 == 0:
            resp += m ** k * (2.0 * coef[k] * np.cos(arg)).sum(-1)
        else:
            resp += 1j * m ** k * (2.0 * coef[k] * np.sin(arg)).sum(-1)
    return resp


# =============================================================================
# Least-squares design
# =============================================================================

def design_weight(freqs):
    weight = sum(equalized_weight(freqs, p)[0] for p in PW50_BITS)
    weight = weight / weight.max() + WEIGHT_FLOOR
    weight[0] = DC_WEIGHT
    return weight


def design(pairs, num_frac=32, num_freq=400):
    centres = tap_centres(pairs)
    fracs = (np.arange(num_frac) + 0.5) / num_frac - 0.5
    freqs = np.concatenate(([0.0], (np.arange(num_freq) + 0.5) / num_freq * 0.5))
    root = np.sqrt(design_weight(freqs))
    cos_part = 2.0 * np.cos(2 * np.pi * np.outer(freqs, centres)) * root[:, None]
    sin_part = 2.0 * np.sin(2 * np.pi * np.outer(freqs, centres)) * root[:, None]
    rows = []
    rhs = []
    for m in fracs:
        re_row = np.zeros((len(freqs), (ORDER + 1) * pairs))
        im_row = np.zeros((len(freqs), (ORDER + 1) * pairs))
        for k in range(ORDER + 1):
            cols = slice(k * pairs, (k + 1) * pairs)
            if k % 2 == 0:
                re_row[:, cols] = cos_part * m ** k
            else:
                im_row[:, cols] = sin_part * m ** k
        rows += [re_row, im_row]
        rhs += [np.cos(2 * np.pi * freqs * m) * root, np.sin(2 * np.pi * freqs * m) * root]
    sol, *_ = np.linalg.lstsq(np.vstack(rows), np.concatenate(rhs), rcond=None)
    return sol.reshape(ORDER + 1, pairs)


def error_db(coef, pw50_bits, num_frac=64, num_freq=2000):
    """Interpolation error after the equalizer, below the MMSE error, and
    before it, below the signal. Uniform fraction."""
    freqs = (np.arange(num_freq) + 0.5) / num_freq * 0.5
    weight, mmse = equalized_weight(freqs, pw50_bits)
    psd = readback_psd(freqs, pw50_bits)
    err_eq = 0.0
    err_sig = 0.0
    for m in (np.arange(num_frac) + 0.5) / num_frac - 0.5:
        miss = np.abs(response(coef, freqs, m) - np.exp(2j * np.pi * freqs * m)) ** 2
        err_eq += np.sum(weight * miss)
        err_sig += np.sum(psd * miss)
    return (10.0 * np.log10(err_eq / num_frac / mmse.sum()),
            10.0 * np.log10(err_sig / num_frac / psd.sum()))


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
    pairs = len(coef_int[0])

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
        for q in range(pairs):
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
  localparam int unsigned FARROW_PAIRS     = {pairs};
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
    parser.add_argument("--pairs", type=int, default=PAIRS)
    parser.add_argument("--out", default=str(pathlib.Path(__file__).resolve().parents[1]
                                             / "rtl" / "urn_farrow_coef_pkg.sv"))
    parser.add_argument("--sweep", action="store_true",
                        help="print the error of every length from 4 to 12 pairs and stop")
    args = parser.parse_args()

    if args.sweep:
        for pairs in range(4, 13):
            coef = design(pairs)
            coef_q = np.round(coef * 2 ** COEF_FRAC) / 2 ** COEF_FRAC
            text = ", ".join(f"PW50 {pw:.1f}: {error_db(coef, pw)[0]:6.2f} "
                             f"({error_db(coef_q, pw)[0]:6.2f} quantized)" for pw in PW50_BITS)
            print(f"{2 * pairs:2d} taps, error below the MMSE in dB, {text}")
        return

    coef = design(args.pairs)
    coef_int = np.round(coef * 2 ** COEF_FRAC).astype(int)
    limit = 2 ** (COEF_W - 1)
    assert np.all(np.abs(coef_int) < limit), "coefficient out of range"
    coef_q = coef_int / 2.0 ** COEF_FRAC

    digits = [[csd(int(c)) for c in row] for row in coef_int]
    max_digits = max(len(d) for row in digits for d in row)

    pathlib.Path(args.out).write_text(package_text(coef_int.tolist(), digits, max_digits))

    print(f"coefficients (2^-{COEF_FRAC}), rows k = 0..{ORDER}, columns q = 0..{args.pairs - 1}")
    for k in range(ORDER + 1):
        print(f"  v{k}: " + " ".join(f"{c:6d}" for c in coef_int[k])
              + f"   sum |c| over {2 * args.pairs} taps {2 * np.abs(coef_q[k]).sum():.3f}")
    print(f"CSD digits: max {max_digits}, total {sum(len(d) for row in digits for d in row)}")
    for pw in PW50_BITS:
        eq_d, sig_d = error_db(coef, pw)
        eq_q, sig_q = error_db(coef_q, pw)
        print(f"PW50 {pw:.1f} bit: {eq_d:6.2f} dB below the MMSE error after the equalizer "
              f"(double), {eq_q:6.2f} dB (quantized), {sig_q:6.2f} dB below the signal")
    print("largest error on one tone over the fraction, dB below the tone")
    for freq in (0.0, 0.1, 0.2, 0.245, 0.3, 0.35, 0.4, 0.45):
        worst = max(abs(response(coef_q, np.array([freq]), m)[0] - np.exp(2j * np.pi * freq * m))
                    for m in np.linspace(-0.5, 0.5, 257))
        print(f"  {freq:5.3f} cycle per sample: {20 * np.log10(max(worst, 1e-12)):6.1f} dB")


if __name__ == "__main__":
    main()
