=========================
6 Alignment estimator
=========================

The alignment estimator (``urn_align``) owns the reader offsets and acquires
the preamble. Each reader has a quadrature correlator on its raw ADC samples
against a reference at the preamble frequency and a pipelined CORDIC that turns
the correlation into magnitude and phase. On a fixed cycle after the windows
close, the estimator writes new offsets for the readers and hands timing
recovery (section 5) a zero phase and a period, and all of them act on the same
beat. The schedule is fixed in beats from the sector start and is set by the
fastest zone (97% of the sample rate plus 1%, section 6.7).

Offsets hold their acquired values through the data phase of the sector. The
decision-directed tracking of each fractional delay is not built in this
release. Its inputs (``branch_i``, ``err_i``, ``deep_i``) are present at the
ports and unused.

6.1 Ports
=========

The table lists the ports. Every output is registered.

==============  ====  ==========================  ==============================================
Port            Dir   Type                        Meaning
==============  ====  ==========================  ==============================================
adc_i           in    urn_adc_beat_t [reader]     Registered ADC beat of every reader
mark_i          in    urn_mark_t                  Marker of that beat (input registers)
cfg_i           in    urn_sector_cfg_t            Active configuration
ta_i            in    logic [reader]              Reader in TA, aligned with the front-end output
mask_i          in    logic [reader]              Reader enabled and not dead
branch_i        in    comb_sample_t [reader][8]   Branch outputs (unused)
err_i           in    urn_err_beat_t              Equalizer error (unused)
deep_i          in    urn_deep_dec_t              Deep decisions (unused)
ofs_o           out   ofs_t [reader]              Reader offset d to the skew buffers, Q7.12
acq_load_o      out   logic                       One-cycle pulse, estimates valid
acq_phase_o     out   phase_t                     Zero phase for timing recovery, Q5.22
acq_period_o    out   period_t                    Period estimate, Q2.22
==============  ====  ==========================  ==============================================

Cycles in this section are counted from the cycle in which the sector-start
beat is on ``adc_i`` (cycle 0). Beat b of the sector is on ``adc_i`` in cycle b,
and its lane l holds raw sample i = 8b + l of each reader. The unit takes the
configuration from ``cfg_i`` on cycle 0.

6.2 Offsets and sector start
============================

On cycle 0 the new offset of every reader is formed. With ``cfg_i.load_preset``
it is the zone delay, d = ``delay[r]`` << 6 (Q6.6 to Q7.12). Otherwise it is the
offset the reader has now, the value on ``ofs_o`` on cycle 0. The new offsets reach ``ofs_o`` on cycle LAT_FE = 5,
which is the cycle the sector-start beat reaches the skew buffers, so the tail of
the previous sector keeps its own offsets.

For each reader the integer window shift and its complement are

* D = clamp(ceil(d), 0, 52) = clamp((d + 4095) >>> 12, 0, 52),
* c = clamp(D x 4096 - d, 0, 4095), in units of 2^-12 sample.

Neither clamp acts for offsets from -1 to 52 samples, and c is then the
complement that the skew buffer uses.

6.3 Correlators
===============

The reference phase of raw sample i is theta(i) = i R / 4 cycles, with R the
zone's ``rate`` field (Q0.24 baud per sample), because the preamble pattern
++-- has a period of four bits. The unit keeps theta in units of 2^-24 cycle,
modulo 1. The phase of beat b is 2 b R, and lane l adds l R / 4 (floor, 24 bits).

The reference values come from a 256-entry table indexed by the top eight bits
of the phase, k = theta[23:16]:

   C(k) = round(63 cos(2 pi (k + 0.5) / 256)),

rounded to nearest in double precision (no value falls on a half). The in-phase
reference is C(k), the quadrature reference is C((k + 64) mod 256), which is -63
sin of the bin centre. The table is held as one quarter wave of 64 entries. A
64-entry table moves the frequency estimate by 0.13% RMS at 97% of the sample
rate through its phase steps alone, so the finer table is used.

Each reader's window holds 32 raw samples, from s = 56 - D to s + 31, in two
halves of 16 samples. A reader with a larger delay leads on the medium, so its
window opens earlier on its own raw samples. Every window therefore covers the
same stretch of medium, 56 to 87 samples after sector start in the frame of a
reader with zero delay, and the measured phase holds only the residual delay
d minus D.

Each half is tapered to keep the image of the preamble at minus its frequency
out of the phase. Without the taper that image moves the frequency estimate by up
to 0.9% of the period at 40% of the sample rate. Sample j (0 to 15) of a half has
the weight w[j] = round(15 sin^2(pi (j + 0.5) / 16)), listed below.

=====  ==  ==  ==  ==  ==  ==  ==  ==
j      0   1   2   3   4   5   6   7
w[j]   0   1   3   6   9   12  14  15
=====  ==  ==  ==  ==  ==  ==  ==  ==

The second eight weights mirror the first (w[15 - j] = w[j]). For sample j of a
half, with x the 6-bit sample and k its table index:

* I_h = sum of x C(k) w[j],
* Q_h = sum of x C((k + 64) mod 256) w[j],

both s20 (each product is at most 32 x 63 x 15 in magnitude). The products of a
beat are registered on cycle b + 1, and the products of each half are added to
that half's accumulators on cycle b + 2, so an accumulator holds beat b from
cycle b + 3. Accumulators are cleared on cycle 0.

6.4 CORDIC
==========

Each reader has one CORDIC in five register stages of two iterations each. A
half enters on the cycle its accumulators are complete, (s + 15) >> 3 + 3 for
the first and (s + 31) >> 3 + 3 for the second, and leaves five cycles later. The
input is x = I, y = Q, sign-extended to 22 bits. The angle z is in units of
2^-16 cycle, modulo 1.

* Prerotation: if x < 0, then x = ~x, y = ~y (one's complement) and z = 32768,
  otherwise z = 0.
* Iteration k = 0 to 9: if y >= 0, then x = x + (y >>> k), y = y - (x >>> k),
  z = z + a[k], otherwise x = x - (y >>> k), y = y + (x >>> k), z = z - a[k],
  both new values formed from the old x and y.

The angle constants a[k] = round(2^16 atan(2^-k) / (2 pi)) are given below.

===  =====  ===  =====
k    a[k]   k    a[k]
===  =====  ===  =====
0    8192   5    326
1    4836   6    163
2    2555   7    81
3    1297   8    41
4    651    9    20
===  =====  ===  =====

The outputs of a half are the phase psi = z (u16) and the magnitude m = x (u22,
about 1.647 times the correlation magnitude). With the correlator signs of
section 6.3, a sample stream x(i) = A cos(2 pi (theta(i) + psi)) gives phase
psi.

6.5 Estimates
=============

From the two halves of reader r (phases psi1, psi2, magnitudes m1, m2), with
16-bit arithmetic modulo 2^16 for phases:

* Delta = psi2 - psi1, read as s16, the phase advance over 16 samples,
* q = psi1 + (Delta >>> 1), the phase at the window centre,
* adj = q + g, the phase relative to the window's own start,
* mag = m1 + m2, u23.

The per-reader constants below are formed from the sector's configuration on
cycles 1 and 2. R is the rate code, P the period code, Z the signed
``zero_phase`` code (Q2.10), and the products are exact before the shift.

=======  ================================================  ========================
Value    Definition                                        Meaning
=======  ================================================  ========================
g        -((D x R) >> 10) mod 2^16                         -D R / 4 cycles
h        ((137 - D) x R >> 8) + (c x R >> 20), mod 2^16    (137 - d) R bauds
K        16768 + (c >>> 4), u15                            65.5 + c / 4096 samples
zr       (Z x R) >>> 18, mod 2^16                          zero_phase x R bauds
T2       ((P >> 10) x (P >> 10)) >> 12, u16                P squared, Q4.12
=======  ================================================  ========================

A reader is clean when all of the following hold, and only a clean reader is
used:

* ``mask_i`` is high on the decision cycle (cycle 19),
* ``adc_i.valid`` was high on every beat b from s >> 3 to (s + 31) >> 3, the
  beats that hold a sample of its window,
* ``ta_i`` was low on cycle b + LAT_FE for every such beat b,
* (mag >> 8) >= ``corr_thr``.

The estimator reader e is the clean reader with the largest mag, the lowest
number on a tie. Its offset is held. For every other clean reader r

* rel = adj_r - adj_e, read as s16 (cycles),
* corr = ((P >> 8) x rel) >>> 16, in units of 2^-12 sample (4 P rel),
* d_r = clamp(d_e + (D_r - D_e) x 4096 + corr, -2 x 4096, 52 x 4096).

A reader that is not clean keeps its offset.

The frequency is common to every reader, so the phase advance is averaged over
the clean readers of similar strength. Reader r is a member when it is clean
and 4 mag_r >= 3 mag_o for every clean reader o, so e is always a member. With
S the sum of Delta over the members (s18) and N their number:

* Delta_m = S for N = 1, S >>> 1 for N = 2 and (S x 21846 + 32768) >>> 16 for
  N = 3, in s17.

A reader of less than three quarters of the strongest magnitude is left out
because its phase noise would raise the variance of the mean.

The zero phase is taken from reader e and both estimates from Delta_m:

* kd = (Delta_m x K_e) >>> 10, mod 2^16, the frequency term over the distance
  from the window centre of e to the apply beat,
* u = zr - h_e - (q_e << 2) - kd, mod 2^16, the fraction of a baud to the
  first instant,
* T_est = P - ((T2 x Delta_m) >>> 8), taken to 24 bits, the period (first-order
  in Delta_m),
* acq_phase = ((T_est >> 8) x u) >> 8, Q5.22 in [0, T_est),
* acq_period = T_est.

Timing recovery clamps the period to its own range. The instants follow the
preamble phase: lane positions are where the baud phase 4 (theta + psi), taken
zero_phase samples earlier, is a whole number. zero_phase is calibrated per zone
and absorbs the channel's delay.

6.6 Apply beat
==============

The estimates leave on cycle 22, when ``acq_load_o`` pulses with
``acq_phase_o`` and ``acq_period_o`` valid. The schedule runs to its end once a
sector has started, also when the sector ends before cycle 23. The new offsets appear on ``ofs_o`` on
cycle 23. Timing recovery registers the load and starts its first loaded beat
three cycles after the pulse, and the skew buffers apply the offsets with the
beat that enters them on cycle 23. Both act on the same beat, front-end beat 18 of
the sector, which is at the interpolator input on cycle 25 (apply beat A = 18). The constants
h and K above assume A = 18 and the skew base delay of 7 samples of section 4.1,
by which position x of interpolator beat b holds raw sample 8b + x - 7 - d.

When no reader is clean, ``acq_load_o`` stays low and every offset is kept.

The table gives the pipeline for a reader with D = 0, which finishes last.

=====  ==============================================================
Cycle  Action
=====  ==============================================================
0      Configuration and new offsets taken, D, c, s formed
1      Constants g, h parts, K, zr, T2, products of beat 0
2      h, accumulation of beat 0
7      Samples 56 to 63 (beat 7), first window beat
10     Beat 10 (samples 80 to 87), last window beat
11     First half complete (samples 56 to 71), enters the CORDIC
13     Second half complete, enters the CORDIC
18     CORDIC output of the second half
19     Delta, q, adj, mag (P1)
20     Clean flags, estimator e, members and Delta_m (P2)
21     rel, kd, u and T_est (P3)
22     corr and acq_phase products (P4), acq_load_o, acq_phase_o and
       acq_period_o on the ports
23     Offsets on ``ofs_o``
25     Apply beat 18 at the interpolator input
=====  ==============================================================

6.7 Acquisition schedule
========================

The schedule assumes that the first preamble bit reaches the reader with zero
delay at sample 0 of the sector-start beat. That reader sets the interpolator's
time frame and sees the sync mark last, so this is the worst case. Counted from
the ADC ports, the sector-start beat spends one cycle in the input registers,
LAT_FE = 5 in the front end and LAT_SKEW = 2 in the skew buffer. With the skew
base delay of 7 samples, raw sample i of that reader is at interpolator
coordinate x = i + 7, in beat b = x >> 3 at position x - 8b, and that beat is at
the interpolator input 8 + b cycles after the sector-start beat was at the ports
(cycle 7 + b in the count of this section).

At 97% plus 1% (0.9797 baud per sample, T = 1.0207) with a 160-bit preamble the
first sync bit is raw sample 163.3, position 170.3, in beat 21. The table lists
the schedule in bits of that zone.

=================================  =========  =============  ==============
Event                              Beat       Raw samples    Bits
=================================  =========  =============  ==============
Correlator window (medium)         7 to 10    56 to 87       54.9 to 86.2
First instant of the apply beat    18         137            134.2
First sync bit                     21         163.3          160
=================================  =========  =============  ==============

The loaded NCO therefore runs for 26 bits before the first sync bit, which
flushes the combiner and detector histories of the free-running instants.

The schedule is the same at every rate and delay, because it is fixed in beats.
The table shows both ends of the rate range.

========================  ==============  ================  ==============
Zone                      Window (bits)   Apply beat (bit)  Sync bit beat
========================  ==============  ================  ==============
97% + 1%, T = 1.0207      54.9 to 86.2    134.2             21
40% - 1%, T = 2.5253      22.2 to 34.8    54.3              51
========================  ==============  ================  ==============

A reader delay of D samples moves only that reader's window, to raw samples 56 -
D to 87 - D, so delays of 0 to 52 samples keep every window inside the sector
and every window ends by beat 10. The first sync bit must come after the apply
beat, which needs a preamble of at least 137 raw samples, that is 134.2 bits at
97% plus 1% and 54.3 bits at 40% minus 1%.

6.8 Accuracy
============

The window has 32 samples at every rate, so the noise of the relative phase in
bits is the same at every rate. The residual is converted with the nominal
period, which costs at most 1% of a residual of under half a preamble period.

The unit test of section 5.8 generates the preamble of three readers in double
precision, with amplitudes of 18 to 24 LSB, uniform noise of plus or minus one
LSB and, where it lies below the Nyquist frequency, a third harmonic of 12%. It
compares the results with the generator's true delays, phase and period. Each
seed runs 39 sectors at 97% and 40% of the sample rate, at plus and minus 1%, with
delays of 0 to 48 samples, random residuals of up to 0.4 sample and random
preamble phases. Over seeds 1 to 10 the relative offset error is 0.008 to 0.011
bit RMS per seed. The table gives the other figures over the 160 sectors per
rate of the sweep, with readers of 18, 20 and 22 LSB, which lie within the 3/4
bound of the mean.

================================  =================  =================
Result                            97%                40%
================================  =================  =================
Zero phase error, RMS             0.034 bit          0.030 bit
Zero phase error, largest         0.11 bit           0.08 bit
Period error, RMS                 0.052%             0.11%
Period error, largest             0.18%              0.29%
================================  =================  =================

The relative offsets meet the alignment target of 1/16 bit RMS by a wide
margin. Taking Delta from reader e alone, the same sectors gave a zero phase
error of 0.055 bit RMS and 0.15 bit largest and a period error of 0.086% RMS and
0.23% largest at 97%, and 0.050 bit, 0.13 bit, 0.19% and 0.47% at 40%. The
period estimate is coarser at 40% because the phase advance over a half window
is small there. The pull-in range of timing recovery against these errors is
given in section 5.8.

6.9 Limits of the one-shot estimate
===================================

The figures of section 6.8 hold for an ADC input that is band-limited below
the Nyquist frequency, as the continuous-time filter of the analog front end
provides. The third harmonic of the preamble lies at 3R/4 cycles per sample.
Above about 88% of the sample rate it aliases to 1 - 3R/4, inside the taper's
main lobe around the fundamental at R/4, and shifts the phase advance between
the halves by an amount that depends on the preamble phase. The window is too
short to separate the two components.

The window has 32 samples at every rate, so at 40% of the sample rate it spans
only 12.7 bits and the period estimate is sensitive to noise and to
adjacent-track interference.

Both effects were computed in double precision by the rules of sections 6.3 to
6.5 (mean phase advance over three equal readers) on the readback generator's
Lorentzian channel with PW50 1.0 bit, a peak amplitude of 18 LSB and a
160-bit preamble, with no band limit, over 100 sectors per row. The table gives
the period error.

=========  ======================================  =======  ========
Zone       Channel                                 RMS      Largest
=========  ======================================  =======  ========
97% + 1%   No noise, PW50 1.0 bit                  0.59%    0.59%
97% - 1%   No noise, PW50 1.0 bit                  0.90%    0.90%
97% + 1%   No noise, PW50 1.5 bit                  0.29%    0.29%
97% + 1%   No noise, PW50 2.0 bit                  0.19%    0.19%
85%        No noise, PW50 1.0 bit                  0.001%   0.001%
40% - 1%   Noise 0.8 LSB RMS                       0.34%    0.93%
40% - 1%   Interference, weights 0.04 to 0.22      0.82%    2.0%
70%        Noise 0.8 LSB RMS and interference      0.39%    1.1%
=========  ======================================  =======  ========

Where the period error exceeds the pull-in range of section 5.8, the loop can
slip before it locks and the sync mark can be missed. The estimator therefore
meets its pull-in budget only for an input band-limited below the Nyquist
frequency, with noise and interference at the level of the unit test. A window
fixed in bits instead of samples, with a later apply beat at low rates, would
lengthen the frequency baseline there. It is not built in this release.
