#!/usr/bin/env python3
# =============================================================================
# loop_gains.py
# Discrete-time model of the timing loop gains
# =============================================================================
#
# Usage: loop_gains.py [--sweep]
#
# One step of the model is one beat. The proportional path acts 14 beats
# after the error and the integrator 15, as in the register pipeline of the
# unit. The detector gain is the slope of the Mueller-Muller error for the
# partial-response target with the equalized pulse interpolated by sinc
# between the baud instants, and the error of a beat is summed over its n =
# 8 / T instants.

import argparse
import cmath
import math

LAT_P = 14          # beats from an error to the phase it moves
LAT_I = 15          # beats from an error to the period it moves
MAIN_TAP = 384.0    # target main tap of the zone, combined LSBs
GEAR_BITS = 256
TERM_MAX = 65535

# Targets of the readback solver with three taps (Lorentzian transitions,
# PW50 of 1 bit, band limit at half the baud rate), main tap 1, by rate.
TARGETS = [
    (0.396, (1.0, -0.2959, -0.6119)),
    (0.45, (1.0, -0.3099, -0.5985)),
    (0.55, (1.0, -0.2937, -0.6100)),
    (0.62, (1.0, -0.2675, -0.6224)),
    (0.70, (1.0, -0.2463, -0.6363)),
    (0.78, (1.0, -0.0676, -0.8077)),
    (0.85, (1.0, 0.0116, -0.8735)),
    (0.90, (1.0, 0.0199, -0.8870)),
    (0.9797, (1.0, 0.0038, -0.8558)),
]

# Rate bands by nominal rate and the shifts chosen for them, section 5.9.
# Each band is analysed at its ends with the 1% offset.
BANDS = [
    (0.40, 0.56, 3, 4),
    (0.56, 0.79, 4, 5),
    (0.79, 0.97, 5, 6),
]


# =============================================================================
# Detector
# =============================================================================

def sinc(x):
    return 1.0 if abs(x) < 1e-12 else math.sin(math.pi * x) / (math.pi * x)


def pulse(g, t):
    """Equalized pulse at t bits, the target interpolated by sinc."""
    return sum(tap * sinc(t - n) for n, tap in enumerate(g))


def s_curve(g, x):
    """Mean Mueller-Muller output per lane at a timing error of x bits (late
    is positive), random bits, correct decisions, main tap 1."""
    total = 0.0
    for n, tap in enumerate(g):
        total += tap * (pulse(g, n - 1 + x) - pulse(g, n + 1 + x))
    return total


def detector_gain(g):
    """Slope of the S-curve at zero, per bit of timing error."""
    h = 1e-4
    return (s_curve(g, h) - s_curve(g, -h)) / (2.0 * h)


def target_at(rate):
    best = min(TARGETS, key=lambda item: abs(item[0] - rate))
    return best[1]


S_GRID = 1000
S_TABLES = {}


def s_table(g):
    """S-curve on a grid over [-0.5, 0.5] bit, for the pull-in runs."""
    if g not in S_TABLES:
        S_TABLES[g] = [s_curve(g, -0.5 + i / S_GRID) for i in range(S_GRID + 1)]
    return S_TABLES[g]


def s_lookup(table, x):
    pos = (x + 0.5) * S_GRID
    i = min(max(int(pos), 0), S_GRID - 1)
    frac = pos - i
    return table[i] + frac * (table[i + 1] - table[i])


# =============================================================================
# Linear loop
# =============================================================================

def gains(rate, sp, si):
    """Proportional and integral gain per beat, in samples per sample."""
    period = 1.0 / rate
    lanes = 8.0 / period
    kd = detector_gain(target_at(rate)) * MAIN_TAP ** 2
    kp = lanes * kd / period * 2.0 ** -(sp + 22)
    ki = lanes * lanes * kd / period * 2.0 ** -(si + 30)
    return kp, ki


def open_loop(kp, ki, w):
    z1 = cmath.exp(-1j * w)
    return kp * z1 ** LAT_P / (1 - z1) + ki * z1 ** LAT_I / (1 - z1) ** 2


def margins(kp, ki):
    """Phase margin in degrees and the crossover in radians per beat."""
    steps = 20000
    prev = None
    for i in range(1, steps):
        w = math.pi * i / steps
        mag = abs(open_loop(kp, ki, w))
        if prev is not None and prev >= 1.0 > mag:
            phase = math.degrees(cmath.phase(open_loop(kp, ki, w)))
            pm = 180.0 + phase
            while pm > 180.0:
                pm -= 360.0
            while pm < -180.0:
                pm += 360.0
            return pm, w
        prev = mag
    return float("nan"), float("nan")


def noise_bandwidth(kp, ki):
    """One-sided noise bandwidth of the closed loop, cycles per beat."""
    steps = 20000
    total = 0.0
    for i in range(1, steps):
        w = math.pi * i / steps
        ol = open_loop(kp, ki, w)
        total += abs(ol / (1 + ol)) ** 2
    return total / steps / 2.0


# =============================================================================
# Pull-in: beat-level run of the loop with the S-curve, wrapped by the
# decisions, from a period error f and a phase error lead x f
# =============================================================================

def pull_in_ok(rate, sp, si, f, lead, gear, beats=3000):
    period = 1.0 / rate
    lanes = 8.0 / period
    g = target_at(rate)
    table = s_table(g)
    scale = MAIN_TAP ** 2
    theta = lead * f
    dperiod = f * period
    props = [0.0] * (LAT_P + 1)
    ints = [0.0] * (LAT_I + 1)
    bits = 0.0
    for beat in range(beats):
        x = theta / period
        if abs(x) >= 0.5:
            return False
        shift_p = sp
        shift_i = si
        if gear and bits < GEAR_BITS:
            shift_p = max(sp - 1, 0)
            shift_i = max(si - 1, 0)
        z = -scale * s_lookup(table, x - round(x))
        term_p = max(-TERM_MAX - 1, min(TERM_MAX, math.floor(z / 2 ** shift_p)))
        term_i = max(-TERM_MAX - 1, min(TERM_MAX, math.floor(z / 2 ** shift_i)))
        props.append(lanes * term_p * 2.0 ** -22)
        ints.append(lanes * term_i * 2.0 ** -30)
        dperiod += ints[-LAT_I]
        theta += lanes * dperiod + props[-LAT_P]
        bits += lanes
        if beat > 600 and abs(theta) < 0.01 * period and abs(dperiod) < 1e-5 * period:
            return True
    return abs(theta / period) < 0.05


def lead_samples(nominal, rate):
    """Distance from the centre of the estimator's last sub-window (nominal
    bit 67.5) to the first position of the apply beat, in samples, over which
    a period error turns into a phase error (sections 6.3 and 6.6)."""
    last = math.ceil(81.0 / nominal) - 1
    apply_sample = 8 * ((last >> 3) + 9) - 13
    return apply_sample - 67.5 / rate


def pull_in(rate, sp, si, lead, gear):
    """Largest period error, in steps of 0.01%, from which both signs lock."""
    f = 0.0
    while f < 0.02:
        trial = f + 0.0001
        if not (pull_in_ok(rate, sp, si, trial, lead, gear)
                and pull_in_ok(rate, sp, si, -trial, lead, gear)):
            return f
        f = trial
    return f


# =============================================================================
# Reports
# =============================================================================

def report_band(low, high, sp, si):
    rows = []
    for nominal, rate in ((low, low * 0.99), (high, high * 1.01)):
        kp, ki = gains(rate, sp, si)
        pm, _ = margins(kp, ki)
        bn = noise_bandwidth(kp, ki)
        lead = lead_samples(nominal, rate)
        rows.append((rate, kp, ki, pm, bn, 8.0 * rate, lead,
                     pull_in(rate, sp, si, lead, False), pull_in(rate, sp, si, lead, True)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sweep", action="store_true", help="nearby shift pairs per band")
    args = parser.parse_args()

    print("detector gain per lane, main tap 1, per bit of timing error")
    for rate, g in TARGETS:
        print("  rate %.3f  target %-26s  K = %.3f" % (rate, str(g), detector_gain(g)))

    for low, high, sp, si in BANDS:
        pairs = [(sp, si)]
        if args.sweep:
            pairs = [(p, i) for p in (sp - 1, sp, sp + 1) for i in range(p + 1, p + 4)]
        for p, i in pairs:
            print("band %.2f to %.2f, shifts %d / %d" % (low, high, p, i))
            for rate, kp, ki, pm, bn, lanes, lead, pull, pull_gear in report_band(low, high, p, i):
                print("  rate %.4f  Kp %.4f  Ki %.6f  PM %5.1f deg  Bn %.4f /beat %.5f /bit  "
                      "lead %5.1f  pull-in %.2f%% / %.2f%% with gear" %
                      (rate, kp, ki, pm, bn, bn / lanes, lead, 100 * pull, 100 * pull_gear))


if __name__ == "__main__":
    main()
