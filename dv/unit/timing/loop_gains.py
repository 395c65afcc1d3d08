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

# S-curves of the detector measured on the reference model with the loop
# held open (make test-gen-lock LOCK_ARGS='scurve=1 sectors=300 lone=0', seed
# 1, prints them), output per lane in units of the main tap squared, in 40 bins of timing error from -0.5
# to 0.5 bit, early negative. The fast decisions err once the timing error
# passes about 0.2 bit, so the output falls back towards zero there instead of
# growing to half a bit as the ideal S-curve does.
MEASURED_S = [
    (0.3960, (
        -0.102, -0.081, -0.070, -0.051, -0.053, -0.061, -0.046, -0.029,
         0.007,  0.074,  0.172,  0.271,  0.345,  0.371,  0.400,  0.357,
         0.290,  0.209,  0.116,  0.025, -0.039, -0.126, -0.219, -0.300,
        -0.380, -0.452, -0.518, -0.587, -0.614, -0.549, -0.441, -0.329,
        -0.223, -0.178, -0.132, -0.118, -0.119, -0.118, -0.110, -0.099,
    )),
    (0.4040, (
        -0.104, -0.082, -0.067, -0.059, -0.068, -0.053, -0.056, -0.037,
        -0.007,  0.085,  0.174,  0.266,  0.353,  0.392,  0.385,  0.353,
         0.292,  0.211,  0.125,  0.033, -0.041, -0.131, -0.218, -0.295,
        -0.381, -0.465, -0.527, -0.589, -0.637, -0.570, -0.474, -0.350,
        -0.237, -0.179, -0.158, -0.115, -0.118, -0.110, -0.119, -0.121,
    )),
    (0.7000, (
        -0.114, -0.114, -0.086, -0.082, -0.085, -0.059, -0.052, -0.035,
        -0.014,  0.069,  0.170,  0.278,  0.368,  0.401,  0.411,  0.380,
         0.298,  0.228,  0.140,  0.046, -0.038, -0.131, -0.219, -0.311,
        -0.402, -0.481, -0.558, -0.628, -0.672, -0.638, -0.520, -0.407,
        -0.299, -0.212, -0.145, -0.107, -0.140, -0.111, -0.119, -0.115,
    )),
    (0.9600, (
        -0.028,  0.000, -0.007,  0.031,  0.039,  0.052,  0.103,  0.191,
         0.299,  0.444,  0.619,  0.701,  0.684,  0.656,  0.569,  0.472,
         0.368,  0.264,  0.165,  0.058, -0.044, -0.151, -0.252, -0.351,
        -0.458, -0.563, -0.652, -0.701, -0.705, -0.623, -0.491, -0.367,
        -0.228, -0.162, -0.109, -0.087, -0.056, -0.091, -0.031, -0.029,
    )),
    (0.9603, (
        -0.028,  0.006,  0.009,  0.009,  0.026,  0.072,  0.124,  0.189,
         0.284,  0.395,  0.587,  0.670,  0.693,  0.651,  0.579,  0.483,
         0.393,  0.290,  0.190,  0.067, -0.037, -0.135, -0.232, -0.359,
        -0.456, -0.541, -0.623, -0.693, -0.665, -0.627, -0.521, -0.390,
        -0.281, -0.176, -0.117, -0.110, -0.070, -0.057, -0.071, -0.030,
    )),
    (0.9797, (
        -0.019, -0.009,  0.009,  0.009,  0.010,  0.071,  0.116,  0.209,
         0.292,  0.465,  0.585,  0.663,  0.681,  0.636,  0.553,  0.445,
         0.357,  0.260,  0.148,  0.024, -0.069, -0.171, -0.273, -0.379,
        -0.465, -0.566, -0.660, -0.707, -0.694, -0.607, -0.478, -0.324,
        -0.242, -0.163, -0.092, -0.065, -0.054, -0.070, -0.021, -0.031,
    )),
    (0.9800, (
        -0.002, -0.002, -0.011, -0.021,  0.022,  0.052,  0.121,  0.173,
         0.320,  0.453,  0.607,  0.671,  0.683,  0.666,  0.568,  0.469,
         0.350,  0.249,  0.142,  0.053, -0.056, -0.152, -0.255, -0.357,
        -0.458, -0.544, -0.630, -0.698, -0.686, -0.606, -0.497, -0.352,
        -0.207, -0.144, -0.107, -0.077, -0.057, -0.056, -0.059, -0.034,
    )),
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


def measured_table(rate):
    """Measured S-curve of the nearest rate, resampled on the grid of
    s_table with the sign of s_curve."""
    key = ("measured", min(MEASURED_S, key=lambda item: abs(item[0] - rate))[0])
    if key not in S_TABLES:
        values = dict(MEASURED_S)[key[1]]
        bins = len(values)
        table = []
        for i in range(S_GRID + 1):
            pos = (i / S_GRID) * bins - 0.5
            j = min(max(int(math.floor(pos)), 0), bins - 2)
            frac = min(max(pos - j, 0.0), 1.0)
            table.append(-(values[j] + frac * (values[j + 1] - values[j])))
        S_TABLES[key] = table
    return S_TABLES[key]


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

def pull_in_ok(rate, sp, si, f, lead, gear, beats=3000, measured=False):
    period = 1.0 / rate
    lanes = 8.0 / period
    g = target_at(rate)
    table = measured_table(rate) if measured else s_table(g)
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


def subwin_bits(nominal):
    """Sub-window length in bits, 32 from 79% and 35 below (section 6.9.2)."""
    return 32 if nominal >= 0.79 else 35


def lead_samples(nominal, rate):
    """Distance from the centre of the estimator's last sub-window (nominal
    bit 2.5 S) to the first position of the apply beat A = L + 7, in samples,
    over which a period error turns into a phase error (sections 6.3 and
    6.6)."""
    bits = subwin_bits(nominal)
    last = math.ceil(3 * bits / nominal) - 1
    apply_sample = 8 * ((last >> 3) + 7) - 13
    return apply_sample - 2.5 * bits / rate


def pull_in(rate, sp, si, lead, gear, measured=False):
    """Largest period error, in steps of 0.01%, from which both signs lock."""
    f = 0.0
    while f < 0.02:
        trial = f + 0.0001
        if not (pull_in_ok(rate, sp, si, trial, lead, gear, measured=measured)
                and pull_in_ok(rate, sp, si, -trial, lead, gear, measured=measured)):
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
                     pull_in(rate, sp, si, lead, False), pull_in(rate, sp, si, lead, True),
                     pull_in(rate, sp, si, lead, True, measured=True)))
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
            for (rate, kp, ki, pm, bn, lanes, lead, pull, pull_gear,
                 pull_measured) in report_band(low, high, p, i):
                print("  rate %.4f  Kp %.4f  Ki %.6f  PM %5.1f deg  Bn %.4f /beat %.5f /bit  "
                      "lead %5.1f  pull-in %.2f%% / %.2f%% with gear / %.2f%% measured S-curve" %
                      (rate, kp, ki, pm, bn, bn / lanes, lead, 100 * pull, 100 * pull_gear,
                       100 * pull_measured))


if __name__ == "__main__":
    main()
