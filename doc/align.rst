=========================
6 Alignment estimator
=========================

The alignment estimator (``urn_align``) owns the reader offsets and acquires
the preamble. Each reader has one quadrature correlator on its raw ADC samples
against a reference at the preamble frequency. The correlator is read out over
three consecutive sub-windows whose placement is counted in bits of the zone's
nominal rate, so the acquisition covers the same stretch of preamble in bits at
every rate. The products of each sub-window with the conjugate of the one
before, summed over sub-windows and readers, give the frequency through one
CORDIC. The sum of a reader's three sub-windows gives its phase for the
offsets, and its last sub-window the phase for the zero phase, each through a
CORDIC of the reader's own. On a fixed cycle after the last window beat the
estimator writes new offsets for the readers and hands timing recovery
(section 5) a zero phase and a period, and all of them act on the same beat.

Between that beat and the next sector start the offsets move by the steps of
the offset tracking (section 6.10), which arrive on ``step_i``.

6.1 Ports
=========

The table lists the ports. Every output other than ``ofs_limit_o`` is
registered, and ``ofs_limit_o`` compares the offset registers with ``mask_i``.

==============  ====  ==========================  ==============================================
Port            Dir   Type                        Meaning
==============  ====  ==========================  ==============================================
adc_i           in    urn_adc_beat_t [reader]     Registered ADC beat of every reader
mark_i          in    urn_mark_t                  Marker of that beat (input registers)
cfg_i           in    urn_sector_cfg_t            Active configuration
ta_i            in    logic [reader]              Reader in TA, aligned with the front-end output
mask_i          in    logic [reader]              Reader enabled and not dead
step_i          in    ofs_t [reader]              Offset step from tracking, 2^-12 sample
ofs_o           out   ofs_t [reader]              Reader offset d to the skew buffers, Q7.12
acq_load_o      out   logic                       One-cycle pulse, estimates valid
acq_phase_o     out   phase_t                     Zero phase for timing recovery, Q5.22
acq_period_o    out   period_t                    Period estimate, Q2.22
anchor_load_o   out   logic                       One-cycle pulse on cycle L + 13 of a load
anchor_o        out   logic [READER_W]            Acquisition anchor p, valid with ``anchor_load_o``
home_o          out   logic [READER_W]            Anchor of the zone, ``home`` (section 6.6)
ofs_limit_o     out   logic                       An active offset lies within a sample of the clamp
==============  ====  ==========================  ==============================================

Cycles in this section are counted from the cycle in which the sector-start
beat is on ``adc_i`` (cycle 0). Beat b of the sector is on ``adc_i`` in cycle b,
and its lane l holds raw sample i = 8b + l of each reader. The unit takes the
configuration from ``cfg_i`` on cycle 0. Products are exact unless a shift is
written, ``>>`` and ``>>>`` are floor shifts of unsigned and signed values, and
"mod 2^16" keeps the low 16 bits, read as s16 where the text says signed.

6.2 Offsets, sector start and steps
===================================

On cycle 0 the new offset of every reader is formed. With ``cfg_i.load_preset``
it is the zone delay, d = ``delay[r]`` << 6 (Q6.6 to Q7.12). Otherwise it is the
offset the reader has now, the value on ``ofs_o`` on cycle 0. The new offsets
reach ``ofs_o`` on cycle LAT_FE = 5, which is the cycle the sector-start beat
reaches the skew buffers, so the tail of the previous sector keeps its own
offsets.

For each reader the integer window shift and its complement are

* D = clamp(ceil(d), 0, 52) = clamp((d + 4095) >>> 12, 0, 52),
* c = clamp(D x 4096 - d, 0, 4095), in units of 2^-12 sample.

Neither clamp acts for offsets from -1 to 52 samples, and c is then the
complement that the skew buffer uses. D and c of the sector are those of the
offsets formed on cycle 0.

Every offset is clamped to [-2 x 4096, 52 x 4096] wherever it is written. On
every cycle from cycle L + 14 (section 6.7), the first cycle on which the
acquired offsets are on ``ofs_o``, up to and including the cycle before the
next sector start, each offset takes d = clamp(d + ``step_i[r]``), so the step
on ``step_i`` in cycle t is on ``ofs_o`` in cycle t + 1. No step is added from
the sector-start cycle until cycle L + 14 of that sector, and none after reset
until the first sector reaches its cycle L + 14. A sector whose estimator finds
no clean reader still starts the steps on that cycle.

``ofs_limit_o`` is high on every cycle on which some reader with ``mask_i``
high has an offset on ``ofs_o`` below -4096 (-1 sample) or above 51 x 4096
(51 samples), which is within one sample of a clamp limit. It is the OFS_LIMIT
event of the register block (interface, section 2.4), which sets its status
bit on the cycle after, so clearing the bit while the condition holds has no
lasting effect.

6.3 Schedule in bits
====================

Each sample has a bit position counted from sample 0 of the sector-start beat
with the zone's nominal rate R (``rate``, Q0.24 baud per sample). For lane l of
beat b (i = 8b + l) it is

* beta(i) = 8b x R + ((l x (R >> 12)) << 12), in units of 2^-24 bit (exact,
  with no wrap).

The lane term uses the upper 12 bits of R, which moves a lane by less than
0.002 bit and keeps the sector-start beat, whose rate arrives on that beat,
to a short product.

Sample i is in sub-window k = floor(beta(i) / (27 x 2^24)) for k = 0, 1 and 2,
and samples with beta(i) >= 81 x 2^24 are in no window. The window therefore
spans nominal bits 0 to 81 in three sub-windows of 27 bits, at the same raw
samples for every reader. A reader with delay d sees the medium d samples
ahead of the reader with zero delay, so its preamble starts before the sector
start and ends d samples earlier. Every reader with a delay of up to 52
samples has preamble on all window samples when the preamble is at least 81
bits plus 52 samples long. Placing a reader's sub-windows by its delay instead
would cut its own span by its delay, because samples before the sector-start
beat are not kept.

The last window beat L is the beat that holds the last sample with
beta(i) < 81 x 2^24. All results follow from L on fixed cycles (section 6.7),
and the apply beat is A = L + 9. The table gives the schedule at the ends of
the rate range and at 70%. The first sync bit assumes that the first preamble
bit reaches the reader with zero delay at sample 0 of the sector-start beat,
which is the earliest it can come, and a preamble of 160 bits.

==========================  ========  ========  ========  =========  ============
Zone                        Last      L         A         Apply      Apply to
                            sample                        sample     first sync
==========================  ========  ========  ========  =========  ============
97% + 1%, T = 1.0207        83        10        19        139        23.8 bits
97% - 1%, T = 1.0413        83        10        19        139        26.5 bits
70%, T = 1.4286             115       14        23        171        40.3 bits
40% + 1%, T = 2.4752        202       25        34        259        55.4 bits
40% - 1%, T = 2.5253        202       25        34        259        57.4 bits
==========================  ========  ========  ========  =========  ============

The apply sample is the raw sample of the reader with zero delay at the first
position of the apply beat, 8A - SKEW_BASE (section 6.7), with the skew base
delay SKEW_BASE = 13 of section 4. The last column counts true bits from there
to the first sync bit. A shorter skew base delay moves the apply sample later
and shrinks that margin by as many samples. The 16-tap FIR span, the target memory
and the detector's survivor depth, about 20 bits together, therefore lie
between the apply beat and the first sync bit at every rate.

6.4 Correlators and sub-windows
===============================

The reference phase of raw sample i is theta(i) = beta(i) / 4 cycles, because
the preamble pattern ++-- has a period of four bits. The reference values come
from a 256-entry table indexed by k(i) = (beta(i) >> 18) mod 256:

   C(k) = round(63 cos(2 pi (k + 0.5) / 256)),

rounded to nearest in double precision (no value falls on a half). The
in-phase reference is C(k), the quadrature reference is C((k + 64) mod 256),
which is -63 sin of the bin centre. The table is held as one quarter wave of 64
entries.

Each sub-window is tapered to keep the image of the preamble at minus its
frequency out of the phase. The weight of sample i in sub-window k is w[j]
with j(i) = floor(64 (beta(i) - 27 k x 2^24) / (27 x 2^24)), its position
within the sub-window in 64 steps, and w[j] = round(15 sin^2(pi (j + 0.5) /
64)). The weights are listed below for j = 0 to 31, and w[63 - j] = w[j].

=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
j      0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15
w[j]   0   0   0   0   1   1   1   2   2   3   4   4   5   6   6   7
j      16  17  18  19  20  21  22  23  24  25  26  27  28  29  30  31
w[j]   8   9   9   10  11  11  12  13  13  14  14  14  15  15  15  15
=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

For reader r and sub-window k, with x the 6-bit sample of reader r, the sums
run over the samples i of the sector with k(i) in that sub-window:

* I[r][k] = sum of x C(k(i)) w[j(i)],
* Q[r][k] = sum of x C((k(i) + 64) mod 256) w[j(i)],

both s22 (each product is at most 32 x 63 x 15 in magnitude, and a
sub-window holds at most 69 samples for rates down to 39%). A beat whose
``adc_i.valid`` is low adds its samples like any other. The whole-window sums
are I[r] = I[r][0] + I[r][1] + I[r][2] and Q[r] likewise, s24.

6.5 CORDIC and normalization
============================

Each reader has a CORDIC for its whole-window sum and one for its last
sub-window, and one more CORDIC takes the frequency sum of section 6.6. All of
them make the same ten iterations with the rules below. The input x = I,
y = Q is sign-extended by two bits, and the angle z is in units of 2^-16 cycle,
modulo 1.

* Prerotation: if x < 0, then x = ~x, y = ~y (one's complement) and z = 32768,
  otherwise z = 0.
* Iteration n = 0 to 9: if y >= 0, then x = x + (y >>> n), y = y - (x >>> n),
  z = z + a[n], otherwise x = x - (y >>> n), y = y + (x >>> n), z = z - a[n],
  both new values formed from the old x and y.

The angle constants a[n] = round(2^16 atan(2^-n) / (2 pi)) are given below.

===  =====  ===  =====
n    a[n]   n    a[n]
===  =====  ===  =====
0    8192   5    326
1    4836   6    163
2    2555   7    81
3    1297   8    41
4    651    9    20
===  =====  ===  =====

The outputs are the phase z (u16) and the magnitude x (about 1.647 times the
input magnitude). The whole-window CORDIC takes I[r] and Q[r] (s24, 26-bit x
and y) and gives psi[r] and mag[r] (u26). The last sub-window's CORDIC takes
I[r][2] and Q[r][2] (s22, 24-bit x and y) and gives psi2[r], whose magnitude is
not used. The reader CORDICs register the prerotation on its own and then
make two iterations in each of five register stages. The frequency CORDIC makes three in each of its first two stages and
two in the other two, so its result leaves a cycle earlier. With the
correlator signs of section 6.4, a sample stream
x(i) = A cos(2 pi (theta(i) + psi)) gives phase psi.

The frequency sum S (s29, section 6.6) is normalized before its CORDIC, so that
the precision of the angle does not depend on the signal level. Each part v is
folded to a = v for v >= 0 and a = -v - 1 (its one's complement) for v < 0.
With M = max(a_re, a_im) and n the bit length of M (the smallest n with
M < 2^n, zero for M = 0), the shift is s = max(0, n - 14), and the inputs are
x = S_re >>> s and y = S_im >>> s, both in [-2^14, 2^14). The fold keeps a
negation off the path and still bounds both inputs. This CORDIC has 16-bit x
and y inputs (18 bits inside), and its angle read as s16 is e, the phase
advance per sub-window in units of 2^-16 cycle.

6.6 Estimates
=============

Per reader the constants below are formed from the sector's configuration on
cycles 1 and 2. R is the rate code, P the period code (``period``, Q2.22) and Z
the signed ``zero_phase`` code (Q2.10).

=======  ================================================  ================================
Value    Definition                                        Meaning
=======  ================================================  ================================
G        (D x R) >> 10, u20                                D R / 4 cycles, 2^-16 cycle
g        (-G) mod 2^16                                     -D R / 4 cycles
G6       (G x 38836) >> 18, u18                            G / 6.75
P6       (P x 38836) >> 18, u24                            P / 6.75
zr       (Z x R) >>> 18, mod 2^16                          zero_phase x R bauds
=======  ================================================  ================================

Here 38836 = round(2^18 / 6.75). After L is known (section 6.3) each reader
also has, with N = 8 (L + 9) - SKEW_BASE - D, the raw sample of the apply
beat's first position less the integer delay:

=======  ================================================  ================================
Value    Definition                                        Meaning
=======  ================================================  ================================
h        ((N x R) >> 8) + ((c x R) >> 20), mod 2^16         (N + c / 4096) R bauds
lambda   ((N x R) >> 16) + ((c x R) >> 28) - 17280, s18     lever from bit 67.5, 2^-8 bit
lambda6  (lambda x 38836) >>> 18, s16                       lambda / 6.75
=======  ================================================  ================================

A reader takes part in the frequency sum when it is a member:

* ``mask_i`` is high on cycle L + 3,
* ``adc_i.valid`` was high on every beat from 0 to L,
* ``ta_i`` was low on every cycle from LAT_FE = 5 to L + 3.

The TA flags of the last two window beats reach the unit too late for the sum,
so they are not checked there. A member is clean when in addition

* ``ta_i`` was low on every cycle from L + 4 to L + 5, which covers those two
  beats,
* its strength str = (mag x (R >> 12)) >> 21 (u17) is at least ``corr_thr``.

The factor R makes the strength the same at every rate for one signal level,
because a window of 81 bits holds 81 / R samples.

The frequency sum runs over the sub-window products of every member. With
z[r][k] = (I[r][k] >>> 9) + j (Q[r][k] >>> 9), both parts s13, and the complex
product a conj(b) = (a_re b_re + a_im b_im) + j (a_im b_re - a_re b_im):

* S = sum over members r of z[r][1] conj(z[r][0]) + z[r][2] conj(z[r][1]),
  exact, s29 for each part.

S is normalized and its angle e (s16) is taken as in section 6.5. The rate
error is epsilon = e / (6.75 x 2^16), because a sub-window of 27 bits holds
6.75 preamble cycles.

One clean reader, the acquisition anchor p, keeps its offset and gives the zero
phase. The zone's anchor is held in the register ``home`` (a reader index,
zero after reset), and p is chosen as follows.

* On a sector with ``cfg_i.load_preset`` set (the first sector of a zone or a
  software request), p is the clean reader with the largest mag, the lowest
  number on a tie.
* On every other sector, p is the first clean reader in the cyclic order
  ``home``, ``home`` + 1, ..., NUM_READERS - 1, 0, ...

On a sector with a load, ``home`` takes p on cycle L + 13, the cycle on which
the new offsets are formed, so it holds p from cycle L + 14 on. When no reader
is clean there is no load and ``home`` keeps its value. Keeping the anchor of
the zone from sector to sector keeps the offsets from creeping together, which
they would if acquisition and tracking held different readers. The offset
tracking starts from the same reader (section 6.10.3).

The estimates are formed in the order below, each value exact before the
shift that the line gives.

========  ==============================================================  =========
Value     Definition                                                      Width
========  ==============================================================  =========
p1        (P6 x e) >>> 16                                                 s26
e6        (e x 38836) >>> 18                                              s16
p2        (p1 x e6) >>> 16                                                s26
T_lin     P - p1, the period to first order, mod 2^24                     u24
T_est     clamp(T_lin + p2, 0, 2^24 - 1)                                  u24
kd[r]     (lambda6[r] x e) >>> 8, mod 2^16                                u16
X[r]      G6[r] x e                                                       s35
adj[r]    (psi[r] + g[r]) mod 2^16                                        u16
u         (zr - h[p] - (psi2[p] << 2) - kd[p]) mod 2^16                   u16
rel[r]    (adj[r] - adj[p] - ((X[r] - X[p]) >>> 16)) mod 2^16, signed     s16
corr[r]   ((T_lin >> 8) x rel[r]) >>> 16                                  s18
phase     ((T_lin >> 8) x u) >> 8                                         u24
========  ==============================================================  =========

T_est is P (1 - epsilon + epsilon^2), the period in force at the true rate to
second order. u is the fraction of a baud from the apply beat's first position
to the first instant, extrapolated with the estimated rate from the centre of
the last sub-window at bit 67.5, which lies nearer the apply beat than the
window centre and so carries less of the period error into the phase. rel[r]
is the phase of reader r against reader p less the part that the integer
delays explain at the estimated rate, in cycles. For every clean reader r
other than p the new offset is

* d[r] = clamp(d[p] + (D[r] - D[p]) x 4096 + corr[r], -2 x 4096, 52 x 4096),

with d[p], D[r] and D[p] the offsets and shifts formed on cycle 0. Reader p and
every reader that is not clean keep their offsets. When no reader is clean, no
load is issued and every offset is kept. The outputs of a load are
``acq_phase_o`` = phase (in [0, T_lin), zero-extended to 27 bits) and
``acq_period_o`` = T_est. Timing recovery clamps the period to its own range.

The instants follow the preamble phase: lane positions are where the baud
phase 4 (theta + psi), taken zero_phase samples earlier, is a whole number.
zero_phase is calibrated per zone and absorbs the channel's delay.

6.7 Apply beat and pipeline
===========================

The new offsets are formed on cycle L + 13 and appear on ``ofs_o`` on cycle
L + 14, so the skew buffers apply them with the beat that enters them then,
front-end beat A = L + 9 of the sector. That beat reaches the interpolator
input LAT_SKEW = 3 cycles later. Timing recovery registers a load and starts
its first loaded beat three cycles after the pulse, so ``acq_load_o`` pulses
with ``acq_phase_o`` and ``acq_period_o`` valid on cycle L + 11 + LAT_SKEW
(L + 14 today), and the estimates formed on cycle L + 12 wait LAT_SKEW - 2
cycles in registers. Both then act on beat A. Position x of interpolator beat b
holds raw sample 8b + x - SKEW_BASE - d (section 4), so the first position of
the apply beat holds raw sample 8A - SKEW_BASE - d of each reader, which the
constants h and lambda use.

The schedule runs to its end once a sector has started, also when the sector
ends before cycle L + 14. A sector start during the schedule starts it again
and the earlier sector receives no load.

The table gives the pipeline relative to the last window beat L (cycle L + t).

=====  ==============================================================
t      Action
=====  ==============================================================
0      Last window beat on ``adc_i``, registered with its reference
       values and weights
1      Products of beat L formed
2      Sub-window sums updated with beat L
3      Conjugate products and whole-window sums formed, last
       sub-window CORDICs start
4      Member flags taken, frequency sum S formed, whole-window
       CORDICs start
5      Normalization of S
6      Frequency CORDIC starts
9      psi2 of every reader
10     psi and mag of every reader, strength and pairwise magnitude
       comparisons formed, e leaves the frequency CORDIC, p1, e6, kd
       and X formed
11     Clean flags and acquisition anchor p, and with them u, rel,
       T_lin and p2 formed
12     phase, T_est and corr formed
13     New offsets formed, ``home`` and the tracking anchor take p
14     Offsets on ``ofs_o``, steps start, ``acq_load_o``,
       ``acq_phase_o`` and ``acq_period_o`` on the ports
17     Apply beat A = L + 9 at the interpolator input
=====  ==============================================================

6.8 Accuracy
============

The unit test of section 5.8 (``make test-unit-timing``) measures the
estimates on the RTL. Its readback comes from a generator of its own in double
precision: the ++-- preamble on a Lorentzian channel of PW50 1 bit, written as
its Fourier series with the harmonics at or above half the sample rate removed,
as the analog front end's low-pass filter does. The three readers have
fundamental amplitudes of 12.9, 12.2 and 11.6 LSB (a pulse peak of 18 LSB),
each scaled by a random factor of 0.9 to 1.1, and Gaussian noise of 0.8 LSB
RMS. Two adjacent tracks of random bits lie beside all readers, as in the
readback generator, at weights of 0.04 to 0.22 of the pulse peak, so their
interference is common to the readers. The adjacent tracks are not
band-limited. Reader 0 has no delay, the other two have random delays of 0 to
48 samples, and their zone delays are off by up to 0.4 sample. Each preamble
has a random phase and zero phase. One preamble in eight has a TA on a random
reader from a random window beat on, with its flag LAT_FE cycles after the
beat, and one in eight has a reader of 1 LSB, below the threshold of 300.

The results are compared with the generator's true delays, zero phase and
period. Every estimate is then handed to the cycle model of timing recovery
(section 5.8), which must lock from it on a 1 + D channel, and the period
error must lie inside the pull-in range that the same model gives at that rate
with the phase error that a period error brings over the lever from bit 67.5
to the apply beat. The loop shifts s_p / s_i are 4 / 4 at 40%, 5 / 5 at 70%
and 6 / 7 at 97%. The table gives the results over 1,000 preambles at each
rate with seed 1.

========================  ========  ========  ========  ========  ========
Result                    40% - 1%  40% + 1%  70%       97% - 1%  97% + 1%
========================  ========  ========  ========  ========  ========
Period error, RMS         0.047%    0.045%    0.047%    0.048%    0.046%
Period error, largest     0.166%    0.156%    0.212%    0.156%    0.183%
Pull-in range             0.42%     0.43%     0.33%     0.25%     0.25%
Zero phase, RMS (bit)     0.031     0.029     0.036     0.043     0.041
Zero phase, largest       0.152     0.103     0.134     0.144     0.160
Relative offset, RMS      0.019     0.019     0.020     0.023     0.024
Relative offset, largest  0.080     0.074     0.069     0.098     0.099
Loops not locked          0         0         0         0         0
========================  ========  ========  ========  ========  ========

The relative offsets meet the alignment target of 1/16 bit RMS at every rate.
The period error is set mostly by the adjacent-track interference, which is
specified in bits and common to the readers, so it hurts every rate alike and
does not average out over readers. Its largest value uses 73% of the pull-in
range at 97% + 1% and 64% at 70%.

6.9 Limits of the estimates
===========================

The window ends at nominal bit 81 at every rate, because the fastest zone
leaves no time for more before its apply beat. At lower rates the same 81 bits
hold more samples, and the preamble after the window is not used.

A reader whose TA starts in the last two window beats stays a member of the
frequency sum, because its flag arrives after the sum is formed. Its TA is
still seen by the clean check, so it keeps its offset and gives no zero phase.
A weak reader below ``corr_thr`` is a member and adds its small products to the
sum, which weights each reader by its signal power.

6.10 Offset tracking
====================

In the data phase every reader offset other than that of the tracking anchor
follows a decision-directed loop (``urn_align_track``). On every beat the unit
correlates each reader's interpolated samples with the deep decisions at eight
lags, and over a block of 31 data beats it adds these correlations up. At the
end of the block it compares the lag centre of each reader with that of the
anchor and turns the difference into a signed step in offset LSBs, which the
alignment estimator adds to the reader's offset. The anchor is held, so the
common delay of all readers stays with timing recovery.

The correlation of the decisions with a reader's samples follows the reader's
pulse as seen through the aligned stream, and its centre in lags moves with
the reader's delay error. An offset above the true delay places the reader's
pulse later in the aligned stream, which lowers its lag centre, so the
comparison with the anchor is negative and so is the step. No negation is
applied anywhere in the path. A delay that is common to every reader, such as
a timing error, moves the anchor's centre with the others and gives no step.
This holds when the correlation is one pulse of one sign inside the eight
lags, which the readback generator's channel does not give (section 6.10.8).
Each reader is compared with the decisions rather than with another reader's
noisy samples, and the block sums keep the two divisions of a centroid off the
path by comparing cross products.

6.10.1 Ports
------------

The table lists the ports. ``step_o`` and ``anchor_o`` are registered.

================  ====  ============================  ==================================================
Port              Dir   Type                          Meaning
================  ====  ============================  ==================================================
cfg_i             in    urn_sector_cfg_t              Active configuration (``align_mu``, ``glb.freeze.align``)
mask_i            in    logic [reader]                Reader enabled and not dead
ta_i              in    logic [reader]                Reader in TA, as at the front-end output
fe_sos_i          in    logic                         Sector-start marker at the front-end output
seq_state_i       in    urn_seq_state_e               Sequencer state
deep_i            in    urn_deep_dec_t                Deep decisions (section 9)
x_deep_i          in    interp_sample_t [reader][8]   Interpolated samples of the beat on ``deep_i``
anchor_load_i     in    logic                         Load pulse of the acquisition anchor, cycle L + 13
anchor_i          in    logic [READER_W]              Acquisition anchor p, valid with ``anchor_load_i``
step_o            out   ofs_t [reader]                Offset step, s19 in units of 2^-12 sample
anchor_o          out   logic [READER_W]              Tracking anchor a
================  ====  ============================  ==================================================

In the core, ``mask_i``, ``ta_i`` and ``seq_state_i`` are the nets that the
combiner, the alignment estimator and the adaptation engine receive,
``fe_sos_i`` is the ``sos`` bit of the front end's marker output, ``deep_i``
is the net of deep decisions that the adaptation engine receives, and
``x_deep_i`` is the output ``x_deep_o`` of the adaptation engine, the
interpolated samples that it delays to meet the deep decisions (section 8).
``anchor_load_i`` and ``anchor_i`` come from the alignment estimator, and
``anchor_o`` is read as ``STATUS.TRACK_ANCHOR``.

6.10.2 Beats and history
------------------------

Cycle D is the cycle on which a beat's decisions are on ``deep_i``. On that
cycle lane k of ``x_deep_i[r]`` is the interpolated sample x_r[k] of reader r
at the baud instant of ``deep_i.bits[k]``, and n is ``deep_i.ctl.n``. The unit
keeps no other copy of the samples.

Each reader has a history h_r[0] to h_r[9] of the ten newest samples before
the beat, h_r[9] the newest. The sequence of the beat is

* s_r[j] = h_r[j] for j from 0 to 9,
* s_r[10 + k] = x_r[k] for lanes k below n.

On an ``sos`` beat (``deep_i.ctl.mark.sos``) the history is taken as zero in
this sequence. After every beat the history takes s_r[n] to s_r[n + 9].
After reset the history is zero.

6.10.3 Tracking anchor
----------------------

A reader is clean on cycle c when ``mask_i`` is high, ``ta_i`` is low and it
has not been in TA in the sector so far. The unit keeps a flag per reader, set
by ``ta_i``. On a cycle with ``fe_sos_i`` high it takes ``ta_i`` of that
cycle, and on every other cycle it takes its old value OR ``ta_i``. The flags
and the marker are both as at the front-end output, so the flag covers every
beat of the sector from its first. The clean test of cycle c uses the flag as
it stands on that cycle, before its update. The flags are zero after reset.

The tracking anchor a is a register (zero after reset) that changes at the
end of a cycle as follows.

* On a cycle with ``anchor_load_i`` high, a takes ``anchor_i``, the
  acquisition anchor p of the sector (section 6.6), so a is p from cycle
  L + 14 on.
* On any other cycle on which a is not clean, a takes the first clean reader
  after it in the cyclic order a + 1, ..., NUM_READERS - 1, 0, ... When no
  reader is clean, a is kept.

The new anchor keeps the reader for the rest of the sector, also when the old
anchor is clean again, and the anchor goes back to the zone's anchor only
through the acquisition of the next sector. Nothing is written to any offset at
a handover, so no offset jumps, and the new anchor keeps the offset it has.
A reader that was in TA during the preamble keeps its offset through
acquisition, so its offset may be stale, and the flag keeps it from becoming
the anchor for the rest of the sector.

6.10.4 Correlations and blocks
------------------------------

In this section sN is an N-bit signed integer and ``>>>`` an arithmetic right
shift (floor). Lane k contributes on cycle D when all of the following hold:

* k is below n,
* ``deep_i.erase[k]`` is clear,
* ``deep_i.ctl.mark.in_sector`` is set,
* ``seq_state_i`` is SEQ_DATA on cycle D, as for the adaptation engine
  (section 8.5),
* the beat is not an ``sos`` beat.

With sigma_k = +1 when ``deep_i.bits[k]`` is 1 and -1 otherwise, the beat
gives for every reader r and lag i from 3 to 10

* p_r(i) = sum over the contributing lanes k of sigma_k x s_r[10 + k - i],
  exact, s14.

The lags are centred on 6.5 because the FIR centre tap is tap 8 and the
target's centroid lies about 1.5 bits into it.

A block counter of five bits counts the data beats, the cycles on which
``deep_i.ctl.mark.in_sector`` is set and ``seq_state_i`` is SEQ_DATA. The data
beat on which the counter reaches 31 closes the block, and the counter starts
again from zero with the next beat. The block result R_r(i) (s20) is the sum
of p_r(i) over the data beats of the block, the closing beat included. A beat
that is not a data beat adds nothing. An ``sos`` beat adds nothing, closes no
block, clears the counter and starts a new block. The counter is zero after
reset, and the first block after reset starts from zero sums.

At a block close the unit forms for every reader, each value exact before its
shift:

==========  ======  ==============================================================
Value       Format  Definition
==========  ======  ==============================================================
A_r         s23     sum of R_r(i) over i = 3 to 10
M_r         s25     sum of (2i - 13) x R_r(i) over i = 3 to 10
A'_r        s17     A_r >>> 6
M'_r        s19     M_r >>> 6
==========  ======  ==============================================================

M_r / A_r is the lag centre of reader r less 6.5, in half lags. Because A_r
and M_r are linear in R_r(i), the unit adds the lag sum and the moment of every
beat to one accumulator each and keeps no sum per lag.

6.10.5 Step and residue
-----------------------

Each reader has a residue register Res_r (u15), the part of its scaled
comparison that has not yet reached the offset. With a the tracking anchor on
the closing cycle and the shift h = ``align_mu`` (0 to 15):

* P_r = M'_r x A'_a - M'_a x A'_r, s37, exact,
* t_r = P_r + Res_r, s38,
* q_r = t_r >>> h,
* the new residue is t_r - q_r x 2^h, the low h bits of t_r (0 to 2^h - 1),
* the step is q_r clamped to -256 to 255 and sign-extended to s19.

Because the residue carries what the floor drops, the steps add up to the
scaled comparison over many blocks, with no bias and no dead zone. The clamp
limits one block's step to 1/16 sample and leaves the residue as computed.

Reader r is enabled at a block close when all of the following hold, all on
the closing cycle D:

* ``mask_i[r]`` is high,
* r is not the tracking anchor a,
* a is clean (section 6.10.3),
* ``ta_i[o]`` is low for every reader o with ``mask_i[o]`` high,
* ``glb.freeze.align`` is clear,

and A'_r and A'_a of the block are both above zero. An enabled reader takes its
step and its new residue. Every other reader has a step of zero and keeps its
residue, and every step is zero when no block closes.

On an ``sos`` beat every residue is cleared. Blocks, steps and the clear act in
the order of the beats, so a block that closed before an ``sos`` beat still
gives its step and sets its residues, and the first block of the new sector
starts from zero residues. The fields ``align_mu`` and ``glb.freeze.align`` in
force for a beat are those of the sector the beat belongs to. They are taken
from ``cfg_i`` on cycle D of the ``sos`` beat and apply from that beat on.
After reset every residue is zero, the shift is 0, the freeze bit is clear and
``step_o`` is zero.

6.10.6 Offsets and clamp
------------------------

The alignment estimator adds ``step_o`` of cycle c to the offset of every
reader at the end of cycle c, so the sum is on ``ofs_o`` on cycle c + 1, and
clamps the sum to -2 to 52 samples. It does so from the first cycle on which
the acquired offsets of a sector are on ``ofs_o`` up to the cycle before the
next sector start (section 6.2). Steps on other cycles are ignored.
Offsets carry over into the next sector as section 6.2 states, so the tracked
offsets are the starting point of the next sector of the same zone, where
acquisition measures the offsets against the zone's anchor again.

6.10.7 Pipeline and latency
---------------------------

The table gives the register stages, counted from the cycle D on which the
closing beat is on ``deep_i``. The steps of the block are on ``step_o`` on
cycle D + 6 for that one cycle, and ``step_o`` is zero on every other cycle.

======  ================================================================
Cycle   Action
======  ================================================================
D       Beat on ``deep_i`` and ``x_deep_i``, registered with its lane
        conditions, block counter, anchor and reader enables
D + 1   p_r(i) registered, history updated
D + 2   Lag sum and moment of the beat added to the accumulators, which
        hold A_r and M_r of the block on cycle D + 3
D + 3   A'_r, M'_r and the anchor's values selected, the cross products
        formed in parts with A' split at bit 9 and registered
D + 4   P_r registered
D + 5   Residue add, shift, clamp and gating, ``step_o`` and Res_r
        registered
D + 6   Steps on ``step_o``
D + 7   New offsets on ``ofs_o``
======  ================================================================

A front-end beat that the skew buffer takes with the new offsets has its
decisions on ``deep_i`` about 16 cycles later, which is within the next block
of 31 beats, so the block after the next is the first to see the step in full.

6.10.8 Step size
----------------

The shift ``align_mu`` was searched with the reference model alone, using the
``make gen-tune`` program with reader drift, on the readback generator's
default channel: three readers at 0, 13.4 and 29.8 samples, readers 1 and 2
drifting by +0.4 and -0.3 sample per 1,000 beats, two sectors of 8,192 data
bits, seed 11. No shift from 4 to 14 tracked the drift at any rate. The table
gives the RMS offset error of readers 1 and 2 against the anchor over the data
phase, with the tracking frozen (``CTRL.FREEZE_ALIGN``) and at three shifts.

.. table:: Offset error in bits RMS, readers 1 and 2

   ==========  ============  ============  ============  ============
   Rate        Frozen        align_mu 6    align_mu 10   align_mu 14
   ==========  ============  ============  ============  ============
   40% - 1%    0.250, 0.179  0.264, 0.147  0.251, 0.177  0.251, 0.179
   70%         0.245, 0.225  0.536, 0.286  0.272, 0.231  0.247, 0.225
   97% + 1%    0.250, 0.191  0.250, 0.191  0.250, 0.191  0.250, 0.191
   ==========  ============  ============  ============  ============

The block results explain it. The readback is the response to transitions,
while the decisions are NRZ bits, so R_r(i) is a dipulse whose sum over the
lags is close to zero (at 70%, for example, R_0(3) to R_0(10) of one block
are -7,055, -11,679, 13,440, 3,746, -1,402, 1,022, 1,147 and -96). A'_r then
changes sign from block to block, and M_r / A_r is not a lag centre. The
response also moves with the rate. It lies at lags 3 to 6 at 40% and 70%, and
at lags 8 to 10 at 97% plus 1%, where A'_r is below zero in every block, so no
reader is ever enabled there. Smaller shifts only add noise to the offsets, so
no step size is recommended, and the zone tables keep ``align_mu`` at 10 below
79% and 11 above.

6.10.9 Synthesis and verification
---------------------------------

The tracking unit and the alignment estimator were each synthesized alone
with three readers at the slow corner for the 1,739 ps clock (``make syn-unit
UNIT=urn_align_track`` and ``make syn-unit UNIT=urn_align``). The table gives
the results as estimated by synthesis before layout.

==================  ==========================  ==========================
Measure             urn_align_track             urn_align
==================  ==========================  ==========================
Cells               16,084                      70,011
Registers           1,615                       5,672
Slack at 1,739 ps   +10 ps                      -53 ps
Worst path          Anchor select to the low    ``step_i`` port to the
                    partial product             offset register
==================  ==========================  ==========================

Synthesis spends spare time on area, and for the tracking unit it estimates
638 ps of slack in a build for speed. The unit constraints give every input
40% of the period as external delay, while ``step_i`` comes from the
register ``step_o`` of the tracking unit in the core. With the prerotation
registered, no CORDIC path of the alignment estimator is the worst one. In
the whole ``urn_tdmr3`` (``make synth BUILDS=urn_tdmr3``) the tracking unit's
latest path, the anchor select into a partial product, misses the clock by
255 ps, the data-phase flag from the sequencer into the lag sums by 166 ps,
and the two-iteration stages of the reader CORDICs by up to 308 ps.

The unit test (``dv/unit/track``, ``make test-unit-track``) compares
``step_o`` and ``anchor_o`` with a C model written from this section on every
cycle, and closes the loop in the testbench with band-limited pulses of one
sign. With seed 1 it passes on 66,511 cycles with 1,744 step cycles. A reader
with a delay error of +0.3 sample moves by -617 offset LSBs in its first 400
beats, which confirms the sign of section 6.10, and the delay errors settle
within 0.005 sample mean and 0.007 sample RMS in every run of the test.
