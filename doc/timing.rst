=====================
5 Timing recovery
=====================

Timing recovery (``urn_timing``) places the baud instants of every beat. An NCO
in units of ADC samples holds the position of the next instant and the baud
period, and hands the interpolator the count n and the position of each
instant of the beat. The Mueller-Muller outputs, which the preliminary
detector forms on the combined samples and its fast decisions (section 9),
drive a proportional-integral loop that corrects the phase and the period. The loop does not acquire from scratch. On
one beat of the preamble it takes the zero-phase and frequency estimates of
the alignment estimator (section 6) and tracks from then on.

5.1 Ports
=========

The table lists the ports. ``nco_o`` and ``period_o`` are registered.

==============  ====  ==================  ============================================
Port            Dir   Type                Meaning
==============  ====  ==================  ============================================
mark_i          in    urn_mark_t          Marker of the beat at the interpolator input
cfg_i           in    urn_sector_cfg_t    Active configuration
fast_i          in    urn_fast_dec_t      Count, erase flags and Mueller-Muller outputs
acq_load_i      in    logic               Load the estimates below on this cycle
acq_phase_i     in    phase_t             Phase of the first loaded beat, Q5.22
acq_period_i    in    period_t            Estimated period, Q2.22
ref_load_i      in    logic               Refine the loaded period on this cycle
ref_period_i    in    logic signed [25]   Period difference dT, 2^-22 sample
ref_phase_i     in    logic signed [22]   Phase step dphi, 2^-22 sample
nco_o           out   urn_nco_beat_t      Count n and lane positions of the beat
period_o        out   period_t            Period in force, T_acc >> 8, Q2.22
==============  ====  ==================  ============================================

``nco_o`` of a cycle belongs to the beat whose window and marker are at the
interpolator input on the same cycle. ``mark_i`` is that marker.

5.2 Number formats
==================

The table gives the word length of every state and intermediate value. Values
are two's complement integers in units of the LSB given.

=============  =====  ============  ==================================================
Value          Bits   LSB           Range and meaning
=============  =====  ============  ==================================================
phi            s27    2^-22 sample  Phase register, position of lane 0 (Q5.22)
n_reg          u4     1             Count register, 0 to 8
T_acc          u32    2^-30 sample  Period accumulator (Q2.30)
T              u24    2^-22 sample  Period in force, T_acc >> 8 (Q2.22)
P[j]           s29    2^-22 sample  Candidate j (Q7.22), j = 0 to 15
A[j]           s29    2^-22 sample  Sum phi + P[j]
pos[k]         s17    2^-12 sample  Lane position on ``nco_o`` (Q5.12)
y              s12    1 comb LSB    Combined sample
r              s13    1 comb LSB    Reference level R(w) of section 9.4, unsaturated
a, b           s24    1             Products y[k] r[k-1] and y[k-1] r[k]
z              s25    1             Detector output a - b of one lane
terms          s17    see below     z shifted and saturated
p              s20    2^-22 sample  Proportional correction of one beat
delta          s20    2^-30 sample  Integrator step of one beat
=============  =====  ============  ==================================================

The period is clamped to the range below. The lower bound keeps every beat at
eight instants or fewer with a margin that absorbs the largest proportional
correction (section 5.5). The upper bound leaves margin above the slowest
zone, 40% of the sample rate minus 1%, whose period is 2.525 samples.

======  ============  ==============================
Bound   Value         Q2.22 code
======  ============  ==============================
T_MIN   1.015625      0x410000 (1 + 1/64)
T_MAX   2.75          0xB00000
======  ============  ==============================

The fastest zone, 97% plus 1% (0.9797 baud per sample, T = 1.0207), lies 0.5%
above T_MIN.

5.3 NCO
=======

The NCO keeps phi, the position of lane 0 of the beat now on ``nco_o``, and
n_reg, its count (a reload of section 5.6 sets them differently for one cycle). The next beat's instants are positions phi + (n_reg + k) T - 8
+ p for k = 0, 1 and so on. The candidates P[j] = j T - 8 + p are formed a cycle
ahead for j = 0 to 15, so the recurrence is one add, a threshold and a select.
On every cycle:

* A[j] = phi + P[j] for j = 0 to 15,
* lane k (0 to 7) of the next beat is valid when A[n_reg + k] < 8 (its sample
  code is below 8 x 2^22),
* the next count is the number of valid lanes, which are always lanes 0 to
  n - 1 because the positions rise with k,
* pos[k] = A[n_reg + k] >>> 10, taken to 17 bits, for valid lanes and zero for
  the others,
* the next phi is A[n_reg], taken to 27 bits, and the next n_reg is the next
  count.

These rules hold for every count, zero included. When no lane is valid the beat
has n = 0 and every position zero, phi takes A[n_reg] and n_reg takes zero. Only
a loaded phase of 8 samples or more can give such a beat, because the first
instant of every other beat lies below T_MAX + 0.125.

A beat therefore never has more than eight instants. When a ninth instant of
the beat would still fall below 8 it is not dropped. The next beat starts at it,
with phi = phi + 8 T - 8 + p below zero, and the interpolator window covers the
negative position. For example, at T = 1.0207 and phi = -0.18 the instants are
-0.18 to 6.965, and the next phase is -0.014 rather than an instant at 7.986.

The candidate stage computes P[j] = j T + p - 8 x 2^22 exactly, from the period
T in force on that cycle and the proportional correction p of the error products
registered on the cycle before. The error terms enter the candidates in the same
carry-save tree as the multiples of T, so there is no separate resolved sum.

5.4 Mueller-Muller detector
===========================

The detector output of lane k is

   z[k] = y[k] r[k-1] - y[k-1] r[k],

with y[k] the combined sample of lane k and r[k] the reference level of its
window on the path of the detector's best state. The preliminary detector
forms z[k] for every lane below n in its last stage and hands it over on
``fast_i.ted`` with the fast decisions (section 9.10.1), LAT_PDET_FAST = 5
cycles after the beat left the combiner. The predecessor of lane 0 is the last
valid lane of the previous beat with a nonzero count. Its erase flag and a
valid bit are held in a history register of this unit.

A lane contributes when all of the following hold, and contributes nothing
otherwise:

* k is below n (``fast_i.n``),
* neither lane k nor its predecessor is erased (``fast_i.erase``),
* for k = 0, the history is valid,
* the beat is tracked (section 5.6).

The terms are formed in the cycle in which the outputs are on ``fast_i``,
with the shift amounts in force on that cycle. Each z[k] is shifted right
arithmetically (floor) once for each path, by s_p = ``timing_kp`` and s_i =
``timing_ki``, and saturated to -65536..65535. With sat() for that saturation:

* p = sum over contributing lanes of sat(z[k] >>> s_p),
* delta = sum over contributing lanes of sat(z[k] >>> s_i).

p is in units of 2^-22 sample and delta in units of 2^-30 sample, so the
integrator gain at a given shift is 2^-8 of the proportional gain. Eight
saturated terms bound the magnitude of p by 2^19, that is 0.125 sample, and
that of delta by 2^19 (2^-11 sample), without a clamp on the sums. The
difference is taken before the saturation because a and b are both large when
the timing error is large. Saturating them apart would cancel the correction
exactly when it is needed. The reference levels are not saturated either, so
z[k] is exact for every target of section 9.4.

The gain of the detector grows with the square of the rate and of the target's
main tap, so the shifts are chosen per rate band (section 5.9). The unit test
uses its own shifts, s_p = 6, s_i = 7 at 97% and s_p = s_i = 4 at 40%, for
its channel of other amplitude.

A positive z means the samples are taken early, and p is added to the phase
with a positive sign. The sign follows from the pulse shape: for a target whose
peak lies between two instants, z falls as the sampling instant moves late. The
closed-loop runs of section 5.8 lock with this sign.

The history register takes the erase flag of the last valid lane of every
tracked beat with n above zero. It is cleared (valid low) by every beat that is
not tracked.

5.5 Loop filter and period
==========================

The proportional path adds p to the candidates in the cycle in which the
detector's outputs are on ``fast_i``, so p moves phi two cycles later
(LAT_NCO = 2). The integrator path is one cycle longer. Its terms are reduced
to a sum and a carry word, which are registered, and on the next cycle the
period accumulator takes the step:

* T_acc = T_acc + delta, unless delta > 0 and T_acc >= T_MAX x 2^8 - 2^19, or
  delta < 0 and T_acc < T_MIN x 2^8 + 2^19, in which case it holds,

and the candidates of the next cycle use the new T = T_acc >> 8. The period
therefore never leaves [T_MIN, T_MAX].

delta is forced to zero, so the integrator holds, on a beat where any lane below
n is erased, on a beat that is not tracked and while the timing freeze bit
(``glb.freeze.timing`` of the sector, section 5.6) is set. The freeze bit does
not stop the proportional path.

For the first 1,024 bits after a load the loop runs with higher gains, which
widens its pull-in range (section 5.8). The gear count G (u11) is set to 1,024
at the end of the reload cycle of a load and to zero at the end of the reload
cycle of a sector start. On every other cycle on which the beat on ``fast_i``
is tracked, G decreases by that beat's count (``fast_i.n``) and stops at zero.
The terms formed on a cycle on which G is above zero use the shifts
s_p - 1 and s_i - 1, where a shift of zero stays zero, except that an integral
shift s_i of 6 or more becomes s_i - 2. The terms of any other cycle use s_p
and s_i. The first tracked beat reaches ``fast_i`` 13 cycles after the reload
cycle, so the gear covers the first 1,024 bits that drive the loop,
about 131 beats at 97% plus 1% and 323 beats at 40% minus 1%.

The gear must last until the integrator has taken up most of the loaded period
error, because with its own gains the loop holds only about 0.1% of period
error once the fast decisions err (section 6.9.2). The integral shift drops by
two only from 6 up, which the recommended gains of section 5.9 use in the
fastest band alone. At the top of the middle band, where the proportional gain
is highest, the same step would leave the gear without phase margin.

With the proportional correction bounded by 0.125 sample and 8 (T_MIN - 1) =
0.125, phi never falls below -0.125 sample plus the small step that a period
change makes between two beats (under 0.005 sample). It stays below T_MAX +
0.125. Every position on ``nco_o`` lies in [-0.13, 8), inside the [-2, 8)
that the interpolator window covers.

5.6 Sector start, load and tracking
===================================

The unit registers ``timing_kp``, ``timing_ki``, ``glb.freeze.timing`` and the
clamped ``cfg_i.zone.period`` on the cycle ``mark_i.sos`` is high, and the
clamped ``acq_period_i`` with ``acq_phase_i`` on the cycle ``acq_load_i`` is high.
The NCO runs on every cycle, inside and outside sectors. Two events reload it,
both through the same path.

====================  =========================  ==========================
Event on cycle c      Phase of the new beat      Period
====================  =========================  ==========================
``mark_i.sos``        0                          ``cfg_i.zone.period``
``acq_load_i``        ``acq_phase_i``            ``acq_period_i``
====================  =========================  ==========================

If both occur on one cycle, the sector start wins. The period is clamped to
[T_MIN, T_MAX]. The event is registered first, so the reload acts on cycle
c + 1, the reload cycle. The period that the candidate stage uses on the next
cycle, the reload period or the new T, is selected and registered on every
cycle, so the candidate stage starts from a register. At the end of the reload
cycle, T_acc takes the clamped period x 2^8, the candidates are computed with
that period and with p = 0, phi takes the new phase plus 8, and n_reg takes
zero. ``nco_o`` of cycle c + 2 is still the beat computed from the old state.
``nco_o`` of cycle c + 3 is the first beat of the new state, with lane k at the
new phase plus k times the new period.

Between a sector start and the load the NCO therefore free-runs at the zone's
nominal period, and its first instant is at position 0 of the beat three beats
after the sector-start beat. Between sectors it keeps running with the period
and phase it had.

Reset puts the NCO in the state that a reload with phase 0 and period 2.0
leaves, with the loop open. The table gives every register after reset.

=================================  ==========================================
Register                           Value after reset
=================================  ==========================================
phi, n_reg                         8 (0x2000000), 0
T_acc                              2.0 x 2^30 (0x80000000)
P[j], j = 0 to 15                  (2 j - 8) x 2^22, that is p = 0 and T = 2
``nco_o``                          n = 0, every position 0
s_p, s_i, freeze bit               0, 0, 0
Gear count G                       0
Registered sos and load requests   0
Registered refinement request      0
Loaded phase, period of the tree   0, 2.0
Tracked state, delay-line flags    0
Integrator step (so delta)         0
History register                   e = 0, valid low
=================================  ==========================================

The first beat after reset on ``nco_o`` therefore has n = 4 at positions 0, 2, 4
and 6, and the NCO runs at period 2.0 until the first sector start.

A beat is tracked when it leaves ``nco_o`` after a load and before the next
sector start, the first tracked beat being the first beat of the loaded state.
The unit carries a tracked flag with every beat through an 11-cycle delay line
(LAT_INTERP + LAT_COMB + LAT_PDET_FAST), so the flag meets the beat's fast
decisions and Mueller-Muller outputs. The tracked state is set at the end of the reload cycle of a load
and cleared at the end of the reload cycle of a sector start. Nothing formed
before the reload reaches the NCO after it:

* the integrator step registered at the end of cycle c is in use on the reload
  cycle, where the reload of T_acc replaces it,
* the flag at the end of the delay line is taken as low on the reload cycle, so
  the terms formed then are zero and the history register is cleared,
* every flag of the delay line is cleared at the end of the reload cycle.

Only tracked beats drive the loop, so neither the preamble before the load nor
the tail of the previous sector moves the NCO after a reload. A sector whose
alignment estimator finds no clean reader receives no load (section 6.6), and
its NCO free-runs at the nominal period with the loop open.

The period refinement of the alignment estimator (section 6.6.2) arrives on
``ref_load_i`` with dT on ``ref_period_i`` and dphi on ``ref_phase_i``. It is
taken on a cycle c on which the tracked state is set, ``mark_i.sos`` is low
and c is not a reload cycle, and is registered, so it acts on cycle c + 1, the
refinement cycle. A reload on that cycle wins, and the refinement is lost. On
the refinement cycle

* the candidates are computed as P[j] = j T - 8 + p + dphi, so every instant
  from the next beat on moves by dphi,
* T_acc = clamp(T_acc + delta + dT x 2^8, T_MIN x 2^8, T_MAX x 2^8), in place
  of the step of section 5.5,
* the flag at the end of the delay line is taken as low, so the terms formed
  then are zero, the history register is cleared and G does not count,
* every flag of the delay line is cleared at the end of the cycle.

The terms of the beats that left ``nco_o`` before the refinement would correct
an error that the step has already removed, so they are dropped as on a
reload. The gear count, the shifts and the tracked state are kept.

5.7 Pipeline and loop latency
=============================

The table gives the register stages of the loop, counted from the cycle a beat
leaves ``nco_o`` (cycle 0).

=====  ==================================================================
Cycle  Stage
=====  ==================================================================
0      Beat on ``nco_o``, its tracked flag registered beside it
4      Interpolator output (LAT_INTERP)
7      Combiner output (LAT_COMB)
12     Fast decisions and Mueller-Muller outputs on ``fast_i``
13     Terms shifted and saturated, candidates P[j] with p as a sum and a
       carry word, and the integrator step as a sum and a carry word,
       registered
14     Phase stage: phi + P[j] from both words, the beat on ``nco_o`` moves.
       T_acc takes the integrator step.
=====  ==================================================================

The loop latency is 14 cycles, measured in the unit test of section 5.8: a step
in the combined samples of the beat that left ``nco_o`` on cycle t first moves
the beat on ``nco_o`` at cycle t + 14. The period register moves at cycle
t + 14, and the integrator reaches ``nco_o`` at cycle t + 16.

5.8 Verification
================

The unit test (``dv/unit/timing``) drives ``urn_timing`` with the combiner and
detector replaced by a delay of 7 and 12 cycles. A stand-in for the detector's
last stage forms the Mueller-Muller outputs of section 5.4 from the test's
combined samples and levels. The table lists what it runs.
Every beat of ``nco_o`` in the first four runs is compared with a cycle model of
this section in C.

=================================  ===============================================
Run                                Checks
=================================  ===============================================
Random, 6,000 cycles               Random samples, levels, erasures, gains, freeze,
                                   sector starts and loads, bit for bit, with
                                   loads on a start's cycle, on the cycle before
                                   one and on two cycles in a row
Ninth instant                      Load at T = 1.0207, phase -0.18: eight instants,
                                   next beat at -0.014, 2,000 beats lose no instant
Closed loop                        1 + D channel with ideal decisions, locks
                                   without a slip at 97% + 1% from 0.15% and 0.22%
                                   and at 40% - 1% from 0.36% of period error
Acquisition then loop              1,000 preambles at each of five rates
                                   (section 6.8), each followed by the loop
                                   started from its estimates
Latency                            Twin units, one error injected in the combined
                                   samples and levels of one
Pull-in sweep                      The closed loop on the C model alone, with
                                   the gear, in steps of 0.01%
=================================  ===============================================

A closed-loop run fails when any instant takes a bit other than the one after
its predecessor's (a slip), when the mean timing error over the last 400 beats
exceeds 0.05 bit or when the period is off by more than 0.05%.

The latency run measures 14 cycles from a beat on ``nco_o`` to the first beat that
its error moves, and 14 cycles to the period register, so the integrator reaches
``nco_o`` after 16.

The pull-in range is set by the period error f of the estimates. The
estimator extrapolates its phase from the centre of its last sub-window
(nominal bit 2.5 S, with S the sub-window length of section 6.3) to the first
position of the apply beat (sections 6.3 and 6.6). For the reader with zero
delay this lever is about 57 samples at 97% plus 1% (S = 32) and 78 samples
at 40% minus 1% (S = 35), so a period error comes with a phase error of that
many samples times f, of the same sign. The loop then runs blind for its
14-cycle delay, 112 samples, so at 97% plus 1% its first correction meets a
timing error of about 169 f samples. A Mueller-Muller detector with correct
decisions slips once that error approaches half a bit, which bounds the
pull-in range near 0.30% there whatever the gains. At 40% minus 1% half a bit
is 1.26 samples, so the gains rather than the delay set the range. These are
bounds for an S-curve of correct decisions. The fast decisions err well
before half a bit, and section 6.9 gives the measured S-curve and the
pull-in range that follows from it.
The closed-loop runs start from such pairs of errors.

The calibration error of the zone's ``zero_phase`` (section 6.6) adds to the
phase error at the apply beat and uses up the same half bit. With
``zero_phase`` left at 0 on the readback generator's default channel, runs of
the reference model alone (``make gen-tune``, seeds 1 to 3 of 8 sectors per
rate) placed the first position of the apply beat late against the settled
lock point by 0.06 bit on average at 40% and 70%, and by 0.12 to 0.14 bit at
97% plus or minus 1% (0.27 bit at most). In a top-level run at 97% plus 1%
(``tastrong``, seed 2) a sector loaded with 0.26 bit of phase error and 0.135%
of period error did not lock. Its loop ran about 0.1% slow for the whole
sector and lost one bit in about 130 beats, which no choice of shifts
prevents. A ``zero_phase`` of -0.125 sample (code -128) brought the mean error
within 0.04 bit at every rate and the largest to 0.11 bit, and every zone must
carry a calibrated value.

The acquisition run takes the pull-in range of each rate from a sweep of the
C cycle model in steps of 0.01%, with the run's own shifts and the gear, and
fails on any estimate outside it. The table gives the result of seed 1
(``make test-unit-timing``, 1,000 preambles per rate).

==========  =======  =============  ==================  ==================
Rate        Shifts   Pull-in range  Period error, RMS   Period error, max
==========  =======  =============  ==================  ==================
39.6%       4 / 4    0.43%          0.035%              0.165%
40.4%       4 / 4    0.43%          0.032%              0.110%
70%         5 / 5    0.35%          0.033%              0.137%
96.0%       6 / 7    0.27%          0.040%              0.133%
98.0%       6 / 7    0.26%          0.038%              0.161%
==========  =======  =============  ==================  ==================

No estimate lay outside the range and every loop locked. The shifts of the
unit test suit its 1 + D channel of amplitude 1000. The shifts of the zones
are chosen in section 5.9.

5.9 Loop gains
==============

The shifts follow from a discrete-time model of the loop with one step per
beat. A timing error of x bits (late positive) makes each contributing lane
give a mean detector output of about K M^2 x, where M is the target's main tap
in combined LSBs and K the slope of the Mueller-Muller S-curve of the target
g (main tap 1). With the equalized pulse taken as the target interpolated by
sinc between the baud instants, which holds for readback band-limited to half
the baud rate,

   K = sum over m of h'(m) (g[m + 1] - g[m - 1]),   h(t) = sum over j of g[j] sinc(t - j).

A beat holds n = 8 / T lanes on average, and an error of e samples is e / T
bits, so the proportional and integral gains per beat, in samples of
correction per sample of error, are

* Kp = 8 K M^2 / (T^2 2^(s_p + 22)),
* Ki = 64 K M^2 / (T^3 2^(s_i + 30)), the phase that the period change of
  one beat adds per beat.

With the latencies of section 5.7 the open loop is

   L(z) = Kp z^-14 / (1 - z^-1) + Ki z^-16 / (1 - z^-1)^2.

The phase margin is read at the crossover of L, and the noise bandwidth is

   B = (1 / 2 pi) x (integral from 0 to pi of abs(L / (1 + L))^2 dw),

in cycles per beat. The pull-in range is found by running the same loop beat by beat with
the S-curve in place of K x, taken modulo one bit because the decisions follow
the nearest bit, and with the term saturation of section 5.4. Each run starts
from a period error f and a phase error of f times the distance from the
centre of the estimator's last sub-window (nominal bit 2.5 S) to the first
position of the apply beat, about 57 samples at 97% plus 1% and 78 at 40%
minus 1% (section 5.8). The range is the largest f, in steps of 0.01%, from
which both signs lock without a slip. The program is
``dv/unit/timing/loop_gains.py``. Because the S-curve of correct decisions is
used, the ranges of this section are bounds. The S-curve measured on the
model and the pull-in range it gives are in section 6.9.

The zones of the tests use M = 384 and the three-tap target of the readback
solver for Lorentzian transitions of PW50 1 bit, band-limited to half the baud
rate. The table gives that target and its K by rate.

==========  ===========================  =======
Rate        Target g                     K
==========  ===========================  =======
40% - 1%    1, -0.296, -0.612            3.86
55%         1, -0.294, -0.610            3.85
70%         1, -0.246, -0.636            3.87
78%         1, -0.068, -0.808            4.40
85%         1, 0.012, -0.874             4.69
97% + 1%    1, 0.004, -0.856             4.61
==========  ===========================  =======

A 1 + D target has K = 3 and 1 - D^2 has K = 5.33. Another main tap moves the
gains by M^2, so doubling M calls for both shifts two steps higher.

The shifts are chosen so that Kp lies between about 0.02 and 0.05 per beat, with
a phase margin of at least 35 degrees at both ends of the band including the
1% offset, and s_i = s_p + 1. A lower s_i raises the margin only a little
(s_i = s_p + 2 adds 8 to 11 degrees) but slows the integrator, which must take
up the period error left by the acquisition. With the readback generator's
default channel, runs of the reference model alone (``make gen-tune``, seeds
31 to 38 of 4 sectors each) gave a smaller median gap to the solver with s_i = s_p + 1 in
every band: 0.48 dB against 0.96 dB at 40% minus 1% (3 / 4 against 3 / 5),
0.38 dB against 0.64 dB at 70% (4 / 5 against 4 / 6) and 0.80 dB against
0.92 dB at 97% plus 1% (5 / 6 against 5 / 7).

The table gives the recommended gains by the zone's nominal rate.

.. table:: Recommended gains

   ===================  =========  =========
   Rate band            timing_kp  timing_ki
   ===================  =========  =========
   40% to below 56%     3          4
   56% to below 79%     4          5
   79% to 97%           5          6
   ===================  =========  =========

The table below gives the model's figures at the ends of each band, with the
1% offset. The pull-in range is given without and with the gear.

==========  =======  ======  ========  =======  ===========  ================
Rate        Shifts   Kp      Margin    B        Pull-in      Pull-in, gear
==========  =======  ======  ========  =======  ===========  ================
39.6%       3 / 4    0.021   57 deg    0.0094   0.37%        0.57%
56.6%       3 / 4    0.043   45 deg    0.026    0.41%        0.49%
55.4%       4 / 5    0.021   51 deg    0.010    0.27%        0.41%
79.8%       4 / 5    0.049   37 deg    0.035    0.31%        0.36%
78.2%       5 / 6    0.024   44 deg    0.014    0.22%        0.32%
98.0%       5 / 6    0.039   38 deg    0.027    0.23%        0.29%
==========  =======  ======  ========  =======  ===========  ================

The noise bandwidth B is in cycles per beat. Divided by n it is 0.0022 to
0.0056 cycle per bit over the three bands. Above about 90% of the sample rate
the pull-in range is set by the 14-beat delay and the extrapolation from the
window rather than by the gains, and no choice of shifts takes it above 0.3%.

The period error of the estimates must stay below the pull-in range with the
gear. The table compares the two at the rates of the acquisition test of
section 6.8 (``make test-unit-timing``, 1,000 preambles per rate with noise and
adjacent-track interference on the band-limited channel) and the pull-in
range of ``dv/unit/timing/loop_gains.py`` with the recommended gains.

==========  ==========================  ========================
Rate        Period error, largest       Pull-in range, gear
==========  ==========================  ========================
39.6%       0.165%                      0.57%
40.4%       0.110%                      0.57%
70%         0.137%                      0.39%
96.0%       0.133%                      0.30%
98.0%       0.161%                      0.29%
==========  ==========================  ========================

The margin is smallest at 98.0%, 0.13% of period error. It leaves room for
the zone's zero-phase calibration error only when that error is small
(section 5.8).

The gear of section 5.5 widens the pull-in range at the low end of each band
(0.37% to 0.57% at 40% minus 1%) and changes it little at the high end, where
the 14-beat delay sets the range. Its gains leave a margin of 6 to 17 degrees
at the top of each band and 24 to 49 degrees at the bottom for the first 1,024
bits. What the gear adds at the high rates is time. The proportional path of
the normal gains holds only about 0.1% of period error on the measured
S-curve, so a sector loaded with more must have its integrator take up the
excess before the gear ends. A gear of 256 bits with both shifts one step
lower left about two thirds of the error in place. On the measured S-curve
the present gear raises the pull-in range of ``loop_gains.py`` by up to
0.02% over that one at the band ends. Runs of a copy of the reference model
with the earlier gear removed gave the same median gap to the solver within
0.05 dB at both ends of every band, and one more sector of 32 at 56% minus 1%
more than 3 dB from the solver.

The lock margin of section 6.9.1 was measured with both gears on the same
sectors, every reader clean, 10,000 sectors per rate (``make test-gen-lock``,
``LOCK_ARGS='sectors=10000 points=56 kinds=1 lone=0'``). The table gives the
sectors that slipped and the largest error in the transient, mean plus five
standard deviations, in bits. Every slipped sector of the earlier gear had a
loaded period error of 0.142% or more.

==========  ===================  ===================  ===============  ===============
Rate        Slipped, 256 bits    Slipped, 1,024 bits  m + 5 s, 256     m + 5 s, 1,024
==========  ===================  ===================  ===============  ===============
96%         3 of 10,000          0 of 10,000          0.271            0.309
97% - 1%    2 of 10,000          0 of 10,000          0.273            0.311
97% + 1%    0 of 10,000          0 of 10,000          0.278            0.332
==========  ===================  ===================  ===============  ===============

The longer gear costs about 0.04 bit of transient error at these rates, well
inside the half bit.

The same run was made again with the four-cycle interpolator, the detector's
Mueller-Muller outputs and the registered integrator step, on the merged
design. One sector of 10,000 slipped at 96% and none at 97% - / + 1%, and the
mean plus five standard deviations of the largest error in the transient was
0.307, 0.311 and 0.334 bit. The sector that slipped was loaded with -0.088% of
period error and -0.35 bit of phase at the apply beat, which had grown to
-0.44 bit at the first correction.

The previous shifts, 3 / 3 from 55% to 85% and 3 / 4 above, leave a margin of
19 degrees at 70% and give an unstable loop above about 79% (Kp of 0.10 to
0.16 per beat), which explains the slips seen in sectors that had found sync at
70% and above. The former 2 / 2 below 55% had 40 degrees at 40% minus 1% and
13 at 55% plus 1%.

5.10 Synthesis
==============

The three units of the loop were synthesized alone at the slow corner for the
1,739 ps clock (``make syn-unit``), with the unit constraints that give every
input 40% of the period as external delay, and again with the clock shortened
by 200 ps and the port delays kept (``make syn-stages PERIOD=1539``). The table
gives the results as estimated by synthesis before layout.

============  =======  =========  ==============  ==============
Unit          Cells    Registers  Slack, 1,739    Slack, 1,539
============  =======  =========  ==============  ==============
urn_interp    61,281   6,933      +7 ps           +5 ps
urn_pdet      115,569  8,075      +28 ps          +18 ps
urn_timing    9,209    1,234      +19 ps          +26 ps
============  =======  =========  ==============  ==============

Synthesis trades spare time for area, so the slack it reports stays small
whatever the logic depth. The next table gives the worst slack into the
registers of each stage of the loop, from the static timing of the same
netlists with an ideal clock and wire loads by fan-out, before repair
(``make syn-stages UNIT=name PERIOD=1739`` and ``PERIOD=1539``). Cycles count
from the beat on ``nco_o`` as in section 5.7.

=====  ==========  ==============================================  ========  ========
Cycle  Unit        Stage                                           1,739     1,539
=====  ==========  ==============================================  ========  ========
1      urn_interp  Lane positions, complements, base select        -150 ps   -156 ps
2      urn_interp  Rows of v_1 m and v_3 m to two words, m2        +202 ps   +35 ps
3      urn_interp  a and b added and rounded, rows of m2 b         0 ps      -76 ps
4      urn_interp  y added, rounded and saturated                  +5 ps     -34 ps
5-7    urn_comb    Products, adder tree, branch sum                not run   not run
8      urn_pdet    Branch metrics                                  -125 ps   -132 ps
9      urn_pdet    Pair sums and half-beat tables                  -23 ps    -94 ps
10     urn_pdet    Block table                                     -165 ps   -15 ps
11     urn_pdet    Add-compare-select                              -80 ps    -7 ps
11     urn_pdet    Products of samples and taps                    -96 ps    -86 ps
12     urn_pdet    Best state, survivor sums, Mueller-Muller       +1 ps     -22 ps
13     urn_timing  Terms, candidates, integrator step              -116 ps   -129 ps
14     urn_timing  Phase stage                                     +24 ps    +37 ps
15     urn_timing  Period register (integrator path)               -12 ps    -29 ps
=====  ==========  ==============================================  ========  ========

The rows of ``urn_timing`` were run on the sources with the period
refinement of section 5.6, whose phase step enters the candidate tree as its
constant operand, now a register, and whose clamped sum feeds the period
accumulator beside the integrator step. The other units were run on earlier
sources. These slacks are taken before the repair that the estimate of the
first table counts, so they compare the stages with one another rather than with the
clock, and synthesis can size one stage differently at the two periods. The
first stage of each unit starts at an input port, which carries the external
delay of 40% of the period although in the core it comes straight from a
register of the unit before. To meet the shortened clock with that delay, the
proportional terms are reduced to four words and join each candidate's tree
two levels early, which leaves five compressor levels from ``fast_i`` to the
candidate registers.

The interpolator's products and the detector's survivor sums are kept in
carry-save form up to one carry-propagate add per stage. The interpolator's
fourth stage nearly doubles its registers, and the products of samples and taps with
the sums of every survivor add about 28,000 cells to the detector. Timing
recovery loses its multipliers and holds about 6,000 fewer cells. The
integrator step is registered as a sum and a carry word, so the add of the
period accumulator and its hold compare have a cycle to themselves.
