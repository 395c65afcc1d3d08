=====================
5 Timing recovery
=====================

Timing recovery (``urn_timing``) places the baud instants of every beat. An NCO
in units of ADC samples holds the position of the next instant and the baud
period, and hands the interpolator the count n and the position of each
instant of the beat. A Mueller-Muller detector on the combined samples and the
preliminary detector's fast decisions drives a proportional-integral loop that
corrects the phase and the period. The loop does not acquire from scratch. On
one beat of the preamble it takes the zero-phase and frequency estimates of
the alignment estimator (section 6) and tracks from then on.

5.1 Ports
=========

The table lists the ports. ``nco_o`` is registered.

==============  ====  ================  ============================================
Port            Dir   Type              Meaning
==============  ====  ================  ============================================
mark_i          in    urn_mark_t        Marker of the beat at the interpolator input
cfg_i           in    urn_sector_cfg_t  Active configuration
comb_i          in    urn_comb_beat_t   Combined samples, erase flags and n
fast_i          in    urn_fast_dec_t    Fast decisions and their reference levels
acq_load_i      in    logic             Load the estimates below on this cycle
acq_phase_i     in    phase_t           Phase of the first loaded beat, Q5.22
acq_period_i    in    period_t          Estimated period, Q2.22
nco_o           out   urn_nco_beat_t    Count n and lane positions of the beat
==============  ====  ================  ============================================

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
y, d           s12    1 comb LSB    Combined sample and reference level
a, b           s24    1             Products y[k] d[k-1] and y[k-1] d[k]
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

``comb_i`` is delayed inside the unit by LAT_PDET_FAST = 5 cycles, so that each
combined beat meets its own fast decisions on ``fast_i``. For lane k below n
(``fast_i.n``) the combined sample is y[k] (``comb_i.sample``), its erase flag
e[k] and its reference level d[k] (``fast_i.level``). The predecessor of lane 0 is
the last valid lane of the previous beat with a nonzero count, held in a history
register (y, d, e and a valid bit).

The detector output of lane k is

   z[k] = y[k] d[k-1] - y[k-1] d[k].

A lane contributes when all of the following hold, and contributes nothing
otherwise:

* k is below n,
* neither lane k nor its predecessor is erased,
* for k = 0, the history is valid,
* the beat is tracked (section 5.6).

The detector outputs are formed, shifted and registered in the cycle after the
beat meets its decisions (LAT_TED = 1). Each z[k] = a[k] - b[k], with
a[k] = y[k] d[k-1] and b[k] = y[k-1] d[k], is shifted right arithmetically
(floor) once for each path, by s_p = ``timing_kp`` and s_i = ``timing_ki``, and
saturated to -65536..65535. With sat() for that saturation:

* p = sum over contributing lanes of sat(z[k] >>> s_p),
* delta = sum over contributing lanes of sat(z[k] >>> s_i).

p is in units of 2^-22 sample and delta in units of 2^-30 sample, so the
integrator gain at a given shift is 2^-8 of the proportional gain. Eight
saturated terms bound the magnitude of p by 2^19, that is 0.125 sample, and
that of delta by 2^19 (2^-11 sample), without a clamp on the sums. The
difference is taken before the saturation because a and b are both large when
the timing error is large. Saturating them apart would cancel the correction
exactly when it is needed.

As a guide to the gains, combined samples of amplitude 1000 LSB on a 1 + D
target give a proportional correction of about 2.9 x 2^-s_p of the timing error
per beat at 97% of the sample rate, and 0.47 x 2^-s_p at 40%. The 14-cycle loop
is stable up to about 0.1 per beat. The unit test uses s_p = 6, s_i = 7 at 97%
and s_p = s_i = 4 at 40%.

A positive z means the samples are taken early, and p is added to the phase
with a positive sign. The sign follows from the pulse shape: for a target whose
peak lies between two instants, z falls as the sampling instant moves late. The
closed-loop runs of section 5.8 lock with this sign.

The history register takes the last valid lane of every beat with n above
zero. It is cleared (valid low) by every beat that is not tracked.

5.5 Loop filter and period
==========================

The proportional path adds p to the candidates on the cycle after the products
are registered, so p moves phi one cycle later (LAT_NCO = 2). The integrator
path is one cycle longer. On the same cycle as the candidates, the period
accumulator takes its step:

* T_acc = T_acc + delta, unless delta > 0 and T_acc >= T_MAX x 2^8 - 2^19, or
  delta < 0 and T_acc < T_MIN x 2^8 + 2^19, in which case it holds,

and the candidates of the next cycle use the new T = T_acc >> 8. The period
therefore never leaves [T_MIN, T_MAX].

delta is forced to zero, so the integrator holds, on a beat where any lane below
n is erased, on a beat that is not tracked and while the timing freeze bit
(``glb.freeze.timing`` of the sector, section 5.6) is set. The freeze bit does
not stop the proportional path.

For the first 256 bits after a load the loop runs one gain step faster, which
widens its pull-in range (section 5.8). The gear count G (u9) is set to 256 at
the end of the reload cycle of a load and to zero at the end of the reload cycle
of a sector start. On every other cycle on which the beat at the product stage
is tracked, G decreases by that beat's count (``fast_i.n``) and stops at zero.
The products formed on a cycle on which G is above zero use the shifts s_p - 1
and s_i - 1, where a shift of zero stays zero, and those of any other cycle use
s_p and s_i. The first tracked beat reaches the product stage 12 cycles after
the reload cycle, so the gear covers the first 256 bits that drive the loop,
about 32 beats at 97% plus 1% and 81 beats at 40% minus 1%.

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
Loaded phase, period of the tree   0, 2.0
Tracked state, delay-line flags    0
Products a, b (so p, delta)        0
History register                   y = d = 0, e = 0, valid low
Delayed combined beats             0
=================================  ==========================================

The first beat after reset on ``nco_o`` therefore has n = 4 at positions 0, 2, 4
and 6, and the NCO runs at period 2.0 until the first sector start.

A beat is tracked when it leaves ``nco_o`` after a load and before the next
sector start, the first tracked beat being the first beat of the loaded state.
The unit carries a tracked flag with every beat through an 11-cycle delay line
(LAT_INTERP + LAT_COMB + LAT_PDET_FAST), so the flag meets the beat's fast
decisions. The tracked state is set at the end of the reload cycle of a load
and cleared at the end of the reload cycle of a sector start. Nothing formed
before the reload reaches the NCO after it:

* the products registered at the end of cycle c are in use on the reload cycle,
  where p is replaced by zero in the candidates and delta by the reload of T_acc,
* the flag at the end of the delay line is taken as low on the reload cycle, so
  the products formed then are zero and the history register is cleared,
* every flag of the delay line is cleared at the end of the reload cycle.

Only tracked beats drive the loop, so neither the preamble before the load nor
the tail of the previous sector moves the NCO after a reload. A sector whose
alignment estimator finds no clean reader receives no load (section 6.6), and
its NCO free-runs at the nominal period with the loop open.

5.7 Pipeline and loop latency
=============================

The table gives the register stages of the loop, counted from the cycle a beat
leaves ``nco_o`` (cycle 0).

=====  ==================================================================
Cycle  Stage
=====  ==================================================================
0      Beat on ``nco_o``, its tracked flag registered beside it
3      Interpolator output (LAT_INTERP)
6      Combiner output (LAT_COMB)
11     Fast decisions on ``fast_i``, combined beat from the internal delay
12     Products a, b shifted and gated, registered (LAT_TED)
13     Candidates P[j] with p, and T_acc with delta, registered
14     Phase stage: the beat on ``nco_o`` moves
=====  ==================================================================

The loop latency is 14 cycles, measured in the unit test of section 5.8: a step
in ``comb_i`` applied with the beat that left ``nco_o`` on cycle t first moves
the beat on ``nco_o`` at cycle t + 14. The integrator reaches ``nco_o`` at
cycle t + 15.

5.8 Verification
================

The unit test (``dv/unit/timing``) drives ``urn_timing`` with the combiner and
detector replaced by a delay of 6 and 11 cycles. The table lists what it runs.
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
Acquisition then loop              32 sectors of section 6 followed by the loop
                                   started from the estimates they delivered
Latency                            Twin units, one error injected in ``comb_i``
Pull-in sweep                      The closed loop on the C model alone, with and
                                   without the gear, in steps of 0.01%
=================================  ===============================================

A closed-loop run fails when any instant takes a bit other than the one after
its predecessor's (a slip), when the mean timing error over the last 400 beats
exceeds 0.05 bit or when the period is off by more than 0.05%.

The latency run measures 14 cycles from a beat on ``nco_o`` to the first beat that
its error moves, and 13 cycles to the period register, so the integrator reaches
``nco_o`` after 15.

The pull-in range is set by the period error f of the estimates. The estimator
extrapolates its phase over the 65.5 samples from the centre of its window to
the apply beat, so a period error comes with a phase error of about 65.5 f
samples of the same sign. The loop then runs blind for its 14-cycle delay, 112
samples, and its first correction meets a timing error of about 177 f samples.
A Mueller-Muller detector with decisions slips once that error approaches half
a bit, which bounds the pull-in range near 0.28% at 97% plus 1% whatever the
gains. At 40% minus 1% half a bit is 1.26 samples, so the gains rather than the
delay set the range there. The runs start from such pairs of errors, a period error f with a phase
error of 65.5 f samples.

The table gives the largest period error from which every run of the pull-in
sweep locks, over 20 bit sequences and both signs, with the gains of the unit
test.

========================  =============  ===============  ==================
Zone, shifts s_p / s_i    Without gear   With the gear    Estimator, largest
========================  =============  ===============  ==================
97% + 1%, 6 / 7           0.21%          0.25%            0.18%
40% - 1%, 4 / 4           0.39%          0.44%            0.29%
========================  =============  ===============  ==================

The last column is the largest period error of the 160 sectors at each rate of
the acquisition run of seeds 1 to 10. All 390 closed-loop runs of those seeds
locked without a slip. The input of that run is band-limited below the Nyquist
frequency. Section 6.9 gives the estimator's period error without a band limit
and with noise and interference, where it exceeds the pull-in range.
