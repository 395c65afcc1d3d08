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
qual_i          in    logic [reader]              Own-track quality at the threshold (6.10.9)
qual_back_i     in    logic [reader]              Own-track quality at the hand-back threshold
qual_known_i    in    logic [reader]              Reader has a quality figure (6.10.9)
qual_better_i   in    logic [reader][reader]      [r][o]: quality of r above that of o
qual_near_i     in    logic [reader][reader]      [r][o]: quality of r at least 7/8 of that of o
qual_nearer_i   in    logic [reader][reader]      [r][o]: quality of r at least 15/16 of that of o
period_i        in    period_t                    Period in force in timing recovery, Q2.22
ofs_o           out   ofs_t [reader]              Reader offset d to the skew buffers, Q7.12
acq_load_o      out   logic                       One-cycle pulse, estimates valid
acq_phase_o     out   phase_t                     Zero phase for timing recovery, Q5.22
acq_period_o    out   period_t                    Period estimate, Q2.22
anchor_load_o   out   logic                       One-cycle pulse on cycle L + 11 of a load
anchor_o        out   logic [READER_W]            Acquisition anchor p, valid with ``anchor_load_o``
home_o          out   logic [READER_W]            Anchor of the zone, ``home`` or the stand-in
                                                  (section 6.6)
period_held_o   out   logic                       One-cycle pulse on cycle L + 12, the load holds
                                                  the period
phase_unqual_o  out   logic                       One-cycle pulse on cycle L + 12, the load takes
                                                  its zero phase from a reader not qualified
no_load_o       out   logic                       One-cycle pulse on cycle L + 12, no reader was
                                                  clean and the sector has no load
ref_load_o      out   logic                       One-cycle pulse, period refinement valid
                                                  (section 6.6.2)
ref_period_o    out   logic signed [25]           Period difference dT, 2^-22 sample
ref_phase_o     out   logic signed [22]           Phase step dphi, 2^-22 sample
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
it is the zone delay, d = min(``delay[r]`` << 6, 52 x 4096) (Q6.6 to Q7.12).
The Q6.6 field reaches 63.98 samples, so a zone delay above 52 samples is
loaded as 52 samples. Otherwise it is the offset the reader has now, the value
on ``ofs_o`` on cycle 0. The new offsets reach ``ofs_o`` on cycle LAT_FE = 5,
which is the cycle the sector-start beat reaches the skew buffers, so the tail
of the previous sector keeps its own offsets.

For each reader the integer window shift and its complement are

* D = clamp(ceil(d), 0, 52) = clamp((d + 4095) >>> 12, 0, 52),
* c = clamp(D x 4096 - d, 0, 4095), in units of 2^-12 sample.

Neither clamp acts for offsets from -1 to 52 samples, and c is then the
complement that the skew buffer uses. D and c of the sector are those of the
offsets formed on cycle 0.

Every offset is clamped to [-2 x 4096, 52 x 4096] wherever it is written,
the preset load included, so ``ofs_o`` and the OFFSETr registers hold no value
outside that range. On every cycle from cycle L + 12 (section 6.7), the first
cycle on which the acquired offsets are on ``ofs_o``, up to and including the
cycle before the next sector start, each offset takes d = clamp(d +
``step_i[r]``), so the step on ``step_i`` in cycle t is on ``ofs_o`` in cycle
t + 1. No step is added from
the sector-start cycle until cycle L + 12 of that sector, and none after reset
until the first sector reaches its cycle L + 12. A sector whose estimator finds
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

The sub-window length S depends on the zone's nominal rate. C = S / 4 is the
number of preamble cycles in a sub-window, and the constant round(2^18 / C)
is used by the estimates of section 6.6. The table gives both bands.

==========================  ========  ============  ===============
Zone                        S (bits)  C             round(2^18 / C)
==========================  ========  ============  ===============
R >= 0xCA3D71 (79%)         32        8 cycles      32768
R below 0xCA3D71            35        8.75 cycles   29959
==========================  ========  ============  ===============

Sample i is in sub-window k = floor(beta(i) / (S x 2^24)) for k = 0, 1 and 2,
and samples with beta(i) >= 3 S x 2^24 are in no window. The window therefore
spans nominal bits 0 to 3 S (96 or 105) in three sub-windows, at the same raw
samples for every reader. A reader with delay d sees the medium d samples
ahead of the reader with zero delay, so its preamble starts before the sector
start and ends d samples earlier. Every reader with a delay of up to 52
samples has preamble on all window samples when the preamble is at least 3 S
bits plus 52 samples long. Placing a reader's sub-windows by its delay instead
would cut its own span by its delay, because samples before the sector-start
beat are not kept.

The last window beat L is the beat that holds the last sample with
beta(i) < 3 S x 2^24. All results follow from L on fixed cycles (section 6.7),
and the apply beat is A = L + 7. The table gives the schedule at the ends of
the rate range, at both sides of the band edge and at 70%. The first sync bit
assumes that the first preamble bit reaches the reader with zero delay at
sample 0 of the sector-start beat, which is the earliest it can come, and a
preamble of 160 bits.

==========================  ========  ========  ========  =========  ============
Zone                        Last      L         A         Apply      Apply to
                            sample                        sample     first sync
==========================  ========  ========  ========  =========  ============
97% + 1%, T = 1.0207        98        12        19        139        23.8 bits
97% - 1%, T = 1.0413        98        12        19        139        26.5 bits
79% - 1%, T = 1.2786        121       15        22        163        32.5 bits
78.9% + 1%, T = 1.2549      133       16        23        171        23.7 bits
70%, T = 1.4286             150       18        25        187        29.1 bits
40% + 1%, T = 2.4752        262       32        39        299        39.2 bits
40% - 1%, T = 2.5253        262       32        39        299        41.6 bits
==========================  ========  ========  ========  =========  ============

The apply sample is the raw sample of the reader with zero delay at the first
position of the apply beat, 8A - SKEW_BASE (section 6.7), with the skew base
delay SKEW_BASE = 13 of section 4. The last column counts true bits from there
to the first sync bit. A shorter skew base delay moves the apply sample later
and shrinks that margin by as many samples. The 16-tap FIR span, the target
memory and the detector's survivor depth, about 20 bits together, therefore
lie between the apply beat and the first sync bit at every rate. The margin
is smallest at the top of each band and is 23.7 bits or more at every rate.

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
with j(i) = floor(64 (beta(i) - S k x 2^24) / (S x 2^24)), its position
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

both s23 (each product is at most 32 x 63 x 15 in magnitude, and a
sub-window holds at most 90 samples for rates down to 39%). A beat whose
``adc_i.valid`` is low adds its samples like any other. The whole-window sums
are I[r] = I[r][0] + I[r][1] + I[r][2] and Q[r] likewise, s25. They are
accumulated beside the sub-window sums, so they are complete on the same
cycle.

6.4.1 Short phasors and coherence
---------------------------------

Each correlator is also read out once per preamble period. Period m holds the
window samples with beta(i) >> 26 = m, four bits each, and its short phasor
s[r][m] is the sum of the same tapered products x C w as the sub-window sums.
Both parts are s20 for rates down to 39%, where a period holds at most 11
samples. The short phasors of a reader add up to its whole-window sum, and
the sub-window sums and every estimate are formed as before. Period m ends on
the beat that holds its last sample, which is the sample whose successor lies
in period m + 1 or outside the window.

The coherence test of reader r runs over the periods that end on beats 0 to
L - 1. With t[m] = s[r][m] >>> 6 (both parts s14) and t[-1] = 0, each such
period adds

* Re(t[m] conj t[m - 1]) = t_re[m] t_re[m - 1] + t_im[m] t_im[m - 1] to the
  sum P[r] (each term s28),
* abs(t[m])^2 = t_re[m]^2 + t_im[m]^2 to the sum E[r] (each term u28),

and the reader is coherent when 4 P[r] - 3 E[r] >= 0, which is P / E >= 0.75
(the constant COHERENCE_NUM / 2^COHERENCE_SHIFT = 3 / 4 of
``urn_align_corr``). The test sum 4 P - 3 E is s37. The real part is taken
instead of the magnitude, because a rate error of 1% turns a short phasor by
0.01 cycle per period, which lowers P by 0.2%. The taper weights the periods
near the sub-window centres most, so a clean reader gives P / E of about 0.85
to 0.9 rather than 1.

The periods that end on beat L are left out, because their products could not
reach the test before cycle L + 4. Their end flags are not raised, so no
product is formed for them. Before beat L at most two periods end on one beat,
one even and one odd, because a beat holds 8 samples and a period more than 4.
Below 79% the window ends at bit 105 and its last period (26) is one bit long,
so on beat L it can end together with periods 24 and 25. The table gives the
periods in the test, counted from the schedule of section 6.3. Every period but
the first adds one conjugate product.

==========================  =======  ====================
Zone                        L        Periods in the test
==========================  =======  ====================
97% - 1% and 97% + 1%       12       0 to 22
79% - 1%                    15       0 to 22
78.9% + 1%                  16       0 to 24
70%                         18       0 to 24
40% - 1% and 40% + 1%       32       0 to 24
==========================  =======  ====================

The signal ``coherent[r]`` is registered on cycle L + 3, so it is valid from
cycle L + 4 and holds until cycle L + 3 of the next sector. A member that is
not coherent adds no products to the frequency sum of section 6.6. The
pipeline of the test is given below, for a period that ends on beat b.

=====  ==============================================================
Cycle  Action
=====  ==============================================================
b + 1  Period index of each lane, its slot and its start flags, and
       its end flags for b below L
b + 2  Short phasor updated in slot m mod 4 with beat b
b + 3  Product with the phasor before and square formed, one unit for
       even and one for odd periods
b + 4  Both terms added to the test sum, 4 P - 3 E
=====  ==============================================================

The threshold was chosen from runs of the reference model (``make
gen-coherence``), 300 sectors per case on both reader counts, the clean cases
on the readback generator's standard channel and the others on the channels
of ``make gen-sir``. The table gives the share of loads in which the reader
passed.

===================================  ==============  ==============
Case                                 urn_tdmr3       urn_tdmr2
===================================  ==============  ==============
Clean, each of the seven rates       100%            100%
Clean, least P / E                   0.821 (70%)     0.857 (70%)
Reader 1 at 0 dB, 70%                9.3%            8.7%
Reader 0 at 0 dB, 40%                17.7%           14.7%
Readers at 10 dB in those cases      100%            100%
===================================  ==============  ==============

The clean rates are 40% - 1%, 40% + 1%, 70%, 79% - 1%, 78.9% + 1%, 97% - 1%
and 97% + 1%. A reader at 0 dB signal-to-interference fails the test in 82%
to 91% of sectors. A threshold of 0.8 would pass it in 0.7% to 2% of
sectors, but it lies within 0.03 of the least value of a clean reader. In
the same runs 4.0% and 5.0% of the sectors with a reader at 0 dB found no
sync on urn_tdmr3, and 8.3% and 10.0% on urn_tdmr2, against 10.0% to 18.3%
without the test (section 6.9.4). Every clean sector found sync.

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
input magnitude). With the correlator signs of section 6.4, a sample stream
x(i) = A cos(2 pi (theta(i) + psi)) gives phase psi.

The reader CORDICs work on block-normalized sums. The whole-window CORDIC
takes I[r] and Q[r] and gives psi[r] and mag[r], and the last sub-window's
CORDIC takes I[r][2] and Q[r][2] and gives psi2[r], whose magnitude is not
used. For each of the two, one shift serves both parts, and it is chosen from
the sums over beats 0 to L - 1, before the last window beat is added. Each
part v of those sums is folded to a = v for v >= 0 and a = -v - 1 for v < 0,
n is the bit length of max(a_re, a_im), and

* s = max(n, 18) - 14,
* x = I >>> s and y = Q >>> s, formed from the complete sums.

The sums before the last beat are then inside [-2^14, 2^14). The last beat
adds less than 2^18 to each part (8 x 32 x 63 x 15), which the floor of 18
keeps below 2^(14 + s), so one guard bit holds the complete sums and both
inputs lie in [-2^15, 2^15). The CORDIC has 16-bit inputs and 18-bit x and y
inside, and its magnitude is returned to the scale of the sums,
mag[r] = x << s (u27), so the strength of section 6.6 keeps its definition.
Note that mag[r] has its lowest s bits zero. The shift s is at most 10 for the
whole window and at most 8 for the last sub-window.

The shift drops less than one LSB of either part, and the narrower iterations
round more coarsely. Where the larger part of the shifted sum is at least
2^13, which holds for every reader whose sums before the last beat reach
2^18, the shift turns the input by less than sqrt(2) x 2^-13 radian, or 1.8
units of 2^-16 cycle. Over uniform phases, the narrow CORDIC at input
magnitudes of 2^17 and more has an error of 11.8 units RMS and 24 at most,
against 11.7 and 22 for a CORDIC on the full sums, so the normalization adds
about 0.7 unit RMS (0.00001 cycle). For smaller sums, where the floor holds
the shift at 4, the error grows to 18 units RMS at a magnitude of 2^13
(``make test-gen-cordic``).

The reader CORDICs make the shift, the prerotation and one iteration in
their first register stage, two iterations in each of the next two, three in
the fourth and two in the fifth, on cycles L + 3 to L + 7. The frequency
CORDIC makes the shift of its normalization and three iterations in its
first stage, three iterations in its second and four in its third.

The frequency sum S (s31, section 6.6) is normalized before its CORDIC, so that
the precision of the angle does not depend on the signal level. Each part v is
folded to a = v for v >= 0 and a = -v - 1 (its one's complement) for v < 0.
With M = max(a_re, a_im) and n the bit length of M (the smallest n with
M < 2^n, zero for M = 0), the shift is s = max(0, n - 14), and the inputs are
x = S_re >>> s and y = S_im >>> s, both in [-2^14, 2^14). The fold keeps a
negation off the path and still bounds both inputs. This CORDIC has 15-bit x
and y inputs (17 bits inside, where its largest x is below 1.65 x 2^15), and
its angle read as s16 is e, the phase advance per sub-window in units of 2^-16
cycle. The prerotation's one's complement is taken on S before the shift,
which gives the same inputs because ~(v >>> s) = (~v) >>> s.

6.6 Estimates
=============

Per reader the constants below are formed from the sector's configuration on
cycles 1 and 2. R is the rate code, P the period code (``period``, Q2.22), Z
the signed ``zero_phase`` code (Q2.10) and K = round(2^18 / C) the constant of
the zone's band (section 6.3).

=======  ================================================  ================================
Value    Definition                                        Meaning
=======  ================================================  ================================
G        (D x R) >> 10, u20                                D R / 4 cycles, 2^-16 cycle
g        (-G) mod 2^16                                     -D R / 4 cycles
G6       (G x K) >> 18, u18                                G / C
P6       (P x K) >> 18, u24                                P / C
zr       (Z x R) >>> 18, mod 2^16                          zero_phase x R bauds
=======  ================================================  ================================

After L is known (section 6.3) each reader also has, with
N = 8 (L + 7) - SKEW_BASE - D, the raw sample of the apply beat's first
position less the integer delay. The lever starts at the centre of the last
sub-window, bit 2.5 S, which is B = 2.5 S x 256 in units of 2^-8 bit (20480
for S = 32 and 22400 for S = 35).

=======  ================================================  ================================
Value    Definition                                        Meaning
=======  ================================================  ================================
h        ((N x R) >> 8) + ((c x R) >> 20), mod 2^16         (N + c / 4096) R bauds
lambda   ((N x R) >> 16) + ((c x R) >> 28) - B, s18         lever from bit 2.5 S, 2^-8 bit
lambda6  (lambda x K) >>> 18, s16                           lambda / C
=======  ================================================  ================================

A reader is present when

* ``mask_i`` is high on cycle L + 3,
* ``adc_i.valid`` was high on every beat from 0 to L,
* ``ta_i`` was low on every cycle from LAT_FE = 5 to L + 3.

A present reader that is qualified (section 6.6.1) and coherent (section 6.5)
is a member and takes part in the frequency sum. The TA flags of the last two
window beats reach the unit too late for the sum, so they are not checked
there. A present reader is clean when in addition

* it is coherent,
* ``ta_i`` was low on every cycle from L + 4 to L + 5, which covers those two
  beats,
* its strength str = (mag x (R >> 12)) >> 21 (u18) is at least ``corr_thr``.

A clean reader need not be qualified. It may give the zero phase when no
qualified reader is clean, but only a clean and qualified reader has its
offset corrected.

The factor R makes the strength the same at every rate of a band for one
signal level, because a window of 3 S bits holds 3 S / R samples. Below 79%
the longer window gives about 9% more strength for the same signal.

The frequency sum runs over the sub-window products of every member. With
z[r][k] = (I[r][k] >>> 9) + j (Q[r][k] >>> 9), both parts s14, and the complex
product a conj(b) = (a_re b_re + a_im b_im) + j (a_im b_re - a_re b_im):

* S = sum over members r of z[r][1] conj(z[r][0]) + z[r][2] conj(z[r][1]),
  exact, s31 for each part.

S is normalized and its angle e (s16) is taken as in section 6.5. The rate
error is epsilon = e / (C x 2^16), because a sub-window holds C preamble
cycles.

When no reader is a member on cycle L + 4, the period is held. Then e is
taken as zero and the period P of the estimates below is the held period
instead of the zone's ``period``. The held period is ``period_i`` on cycle 0,
the period that timing recovery tracked through the previous sector, or the
zone's ``period`` on a sector with ``cfg_i.load_preset``. A load with a held
period pulses ``period_held_o`` on cycle L + 12, which is the PERIOD_HELD
event of the register block (interface, section 2.4).

One clean reader, the acquisition anchor p, keeps its offset and gives the zero
phase. The zone's anchor is held in the register ``home`` (a reader index,
zero after reset), beside a flag ``away`` (clear after reset) that records
that ``home`` failed its test on the last load that found it present. Home is
present on a sector when it is present as defined above and ``ta_i`` was low
on cycles L + 4 and L + 5. A reader that is incoherent, weak or unqualified is
therefore present. Home passes on a sector when it is clean and qualified, or,
with ``away`` set, clean and at the hand-back level. p is chosen as follows.

* On a sector with ``cfg_i.load_preset`` set (the first sector of a zone or a
  software request), p is the first clean reader in the reader order of
  section 6.6.1.
* On every other sector, p is ``home`` when it passes. Otherwise p is the
  first clean and qualified reader in the cyclic order ``home`` + 1, ...,
  NUM_READERS - 1, 0, ..., and when there is none, the first clean reader in
  the cyclic order from ``home`` itself.

On a sector with a load and ``cfg_i.load_preset`` set, ``home`` takes p on
cycle L + 11, the cycle on which the new offsets are formed, so it holds p
from cycle L + 12 on, and ``away`` is cleared. On every other sector with a
load ``home`` keeps its value, and when ``home`` is present ``away`` takes the
inverse of its pass test. A stand-in chosen while ``home`` is masked, dead or
in TA hands the zone back at the first sector start on which ``home`` is clean
and qualified. A stand-in chosen while ``home`` is present but fails its test
hands it back only once ``home`` is also at the hand-back level. When no reader
is clean there is no load, and ``home``, ``away`` and the stand-in register
keep their values.

The anchor of the zone on ``home_o`` is ``home``, or while ``away`` is set, the
register ``standin`` (zero after reset), which takes p on cycle L + 11 of every
load. A handover on quality therefore shows at once, and a stand-in for a
masked or dead ``home`` or one in TA does not.

Keeping the anchor of the zone from sector to sector keeps the offsets from
creeping together, which they would if acquisition and tracking held different
readers. The offset tracking starts from the same reader (section 6.10.3).

Because p is always clean, and so coherent, no correction is applied that was
measured against an anchor that failed its test. A stand-in keeps the offset
it has.

A load whose anchor p is not qualified pulses ``phase_unqual_o`` on cycle
L + 12, which is the PHASE_UNQUAL event of the register block (interface,
section 2.4). Its zero phase comes from a reader that the zone entry or the
own-track quality leaves out, and that phase can be off by a fixed angle
(section 6.6.1). The data of a sector with PHASE_UNQUAL are therefore not
known to be sound, even when the sync mark is found, and software should
treat them as it treats a sector without sync.

A sector on which no reader is clean has no load, and the unit pulses
``no_load_o`` on cycle L + 12 instead, which is the NO_LOAD event of the
register block (interface, section 2.4). Timing recovery then runs the whole
sector from the reload of its sector start, at the zone's ``period`` and
phase 0 with the loop open (section 5.6). No zero phase or period is loaded
in such a sector, so its data, like those of a sector with PHASE_UNQUAL, are
not known to be sound.

The estimates are formed in the order below, each value exact before the
shift that the line gives.

========  ==============================================================  =========
Value     Definition                                                      Width
========  ==============================================================  =========
p1        (P6 x e) >>> 16                                                 s26
e6        (e x K) >>> 18                                                  s16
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
the last sub-window at bit 2.5 S, which lies nearer the apply beat than the
window centre and so carries less of the period error into the phase. rel[r]
is the phase of reader r against reader p less the part that the integer
delays explain at the estimated rate, in cycles. For every clean reader r
other than p the new offset is

* d[r] = clamp(d[p] + (D[r] - D[p]) x 4096 + corr[r], -2 x 4096, 52 x 4096),

with d[p], D[r] and D[p] the offsets and shifts formed on cycle 0. Reader p and
every reader that is not both clean and qualified keep their offsets. When no reader is clean, no
load is issued and every offset is kept. The outputs of a load are
``acq_phase_o`` = phase (in [0, T_lin), zero-extended to 27 bits) and
``acq_period_o`` = T_est. Timing recovery clamps the period to its own range.

The instants follow the preamble phase: lane positions are where the baud
phase 4 (theta + psi), taken zero_phase samples earlier, is a whole number.
zero_phase is calibrated per zone and absorbs the channel's delay.

6.6.1 Qualification and reader order
------------------------------------

A reader at 0 dB signal-to-interference has about the correlation power of a
clean one, and an adjacent preamble in the same slot gives it a steady phasor
of the right frequency and a wrong phase. Readers are therefore qualified by
the own-track quality that the offset tracking measures in the data phase
(section 6.10.9), which adjacent-track signal does not raise. The unit takes
the six quality inputs (``qual_i`` to ``qual_nearer_i``), ``mask_i``,
``cfg_i.zone.reader_rank`` and ``cfg_i.load_preset`` on cycle 0, and forms the
qualification and the order from them on cycle 1.

Reader r has a figure in the sector when ``qual_known_i[r]`` and ``mask_i[r]``
are both high on cycle 0. The mask is applied here because the quality inputs
of cycle 0 show the figures of cycle -3 (section 6.10.9). A reader that the
sector's zone entry leaves out, or one found dead in the last cycles before
the sector start, therefore still shows its figure on cycle 0 but has none in
the sector. The qualification, the hand-back level and the order of a sector
compare only the readers that have a figure in it.

The zone entry's order stands in when ``cfg_i.load_preset`` is set or no
reader has a figure. Every reader with ``reader_rank`` 0 to 2 then counts as
qualified and at the hand-back level, and reader r is ahead of reader o when
``reader_rank[r]`` is lower than ``reader_rank[o]``, or equal with r below o.
A reader with ``reader_rank`` 3 is neither qualified nor at the
hand-back level while the order stands in, and it is behind every reader of a
lower rank. The zone's calibration gives rank 3 to a reader that straddles the
adjacent track in that zone, because neither its preamble phase nor its
correlation power tells it apart from a clean reader. Such a reader keeps the
zone delay, stays out of the frequency sum and can be the anchor only when no
other reader is clean. From the second sector on its own-track quality decides.

A zone entry that gives rank 3 to every enabled reader leaves no reader
qualified on the zone's first sector. That sector's load then holds the
period (PERIOD_HELD) and takes its zero phase from the first clean reader in
reader order, and it raises PHASE_UNQUAL (section 6.6). In case 3 of the test
``mixed`` on ``urn_tdmr2`` (40%, ``make test-top-mixed-urn_tdmr2``), reader 0
is at 0 dB and not clean and reader 1 carries the adjacent-track preamble.
Before the event was added, that sector loaded a period 0.017% from the
written rate and a zero phase from reader 1 that left the first instants
about 0.37 bit early. The phase drifted through the half-bit point about 550
bits after the load, the decisions failed, and the integrator walked the
period away, to 1.8% short by the end of the 65,536-bit field. The NCO then
repeated a bit 586 times while the status showed only SYNC_FOUND and
PERIOD_HELD. This is a runaway from a wrong zero phase, not a slip from a
wrong period, and the sector has no other clean reader to take the phase
from.

Otherwise reader r is qualified when it has a figure, ``qual_i[r]`` is set, and
``qual_near_i[r][o]`` is set for every other reader o that has a figure. It is
at the hand-back level when it has a figure, ``qual_back_i[r]`` is set, and
``qual_nearer_i[r][o]`` is set for every other reader o that has a figure.
A qualified reader is ahead of one that is not. Between two readers that are
both qualified or both not, r is ahead of o when both have a figure and
``qual_better_i[r][o]`` is set. When that holds for neither r over o nor o
over r, r is ahead of o when r is below o.

6.6.2 Period refinement
-----------------------

The window of three sub-windows ends at bit 96 or 105, while the preamble runs
on past it. The lever of the frequency estimate is therefore short, and a
loaded period can lie outside the pull-in of the timing loop
(section 6.9.1). Each correlator also sums an untapered late phasor over the
preamble that follows the window, and the angle of that phasor against the
first two sub-windows, taken over a lever of 2 (S + n) bits, refines the
period after the load. Timing recovery takes the refinement once, as a step
of its integrator and its phase (section 5.6).

The late span starts at bit 3 S. Its end is set from the preamble length
P_len (``glb.preamble_len`` of cycle 0, in bits), a margin of 4 bits and each
reader's integer delay D, in whole preamble cycles of four bits. For reader r

* E[r] = (P_len - 4) x 2^24 - D[r] x R, in units of 2^-24 bit,
* n[r] = 0 when E[r] < 3 S x 2^24, otherwise min(16, (E[r] - 3 S x 2^24) >> 26).

A reader is a candidate when it is qualified (section 6.6.1), ``mask_i`` is
high on cycle L, ``adc_i.valid`` was high on every beat from 0 to L - 1 and
``ta_i`` was low on every cycle from LAT_FE = 5 to L - 1. The largest n[r] of
the candidates is n, and a candidate with n[r] below n leaves, so the reader
with the most preamble sets the end and the others stay out. When n is below 4
there is no refinement. Otherwise the late span ends at E = 3 S x 2^24 + n x
2^26, and the last late beat F is the last beat with 8 F x R < E.

The late sums of reader r run over the samples with 3 S x 2^24 <= beta(i) < E,
with the reference values of section 6.4 and a constant weight:

* I_L[r] = sum of x C(k(i)) w_L,
* Q_L[r] = sum of x C((k(i) + 64) mod 256) w_L,

with x the 6-bit sample of reader r and w_L = 8, both s24 for rates down to
39%. A candidate is dropped from the refinement when ``adc_i.valid`` is low
on a beat from L + 1 to F, or when ``ta_i`` is high or ``mask_i`` is low on a
cycle from L + 4 to F + 5. The refinement
members are the members of the frequency sum (section 6.6) that are still
candidates and were not dropped.

The sum is formed on cycle V = max(F + 6, L + 11). With y[r] = (I_L[r] >>> 9)
+ j (Q_L[r] >>> 9) and z01[r] = ((I[r][0] + I[r][1]) >>> 9) + j ((Q[r][0] +
Q[r][1]) >>> 9), all parts s15,

* W = sum over refinement members r of y[r] conj(z01[r]), exact, s32 for each
  part.

W is normalized as the frequency sum of section 6.5 and goes through the
frequency CORDIC, which is idle after the load, and its angle read as s16 is
the advance a. The centre of the first two sub-windows lies at bit S and the
late phasor's at bit 3 S + 2 n, so a spans 2 (S + n) / S sub-windows. It is
scaled to the advance per sub-window e2 with the gain Gn = round(2^15 S / (S
+ n)), formed as floor((2^16 S + S + n) / (2 (S + n))). The table gives the
gain of every n.

==  =========  =========  ==  =========  =========
n   S = 32     S = 35     n   S = 32     S = 35
==  =========  =========  ==  =========  =========
4   29127      29407      11  24385      24932
5   28340      28672      12  23831      24402
6   27594      27973      13  23302      23893
7   26887      27307      14  22795      23406
8   26214      26672      15  22310      22938
9   25575      26065      16  21845      22488
10  24966      25486
==  =========  =========  ==  =========  =========

The refined estimates are formed as the load's (section 6.6), from the zone's
``period`` P and each value exact before its shift.

========  ==============================================================  =========
Value     Definition                                                      Width
========  ==============================================================  =========
e2        (a x Gn) >>> 16                                                 s16
p1'       (P6 x e2) >>> 16                                                s22
e6'       (e2 x K) >>> 18                                                 s16
p2'       (p1' x e6') >>> 16                                              s22
T_lin'    P - p1', mod 2^24                                               u24
T'        clamp(T_lin' + p2', 0, 2^24 - 1)                                u24
dT        T' - T_est                                                      s25
b         lambda[p] + ((8 (V - L - 4) x R) >> 16)                         s20
dphi      clamp((b x dT) >>> 8, -2^20, 2^20)                              s22
========  ==============================================================  =========

b is the lever in 2^-8 bit from the centre of the last sub-window to a point
V - L - 4 beats after the apply beat's first position, and dphi is the drift
of the period difference over that lever, in 2^-22 sample. The first beat
that the refinement moves leaves ``nco_o`` on cycle V + 13, three cycles
after the pulse, which is V - L - 3 beats after the apply beat (section 6.7).
The lever is therefore one beat short, and dphi leaves a drift of 8 R dT
samples uncorrected, about 0.008 sample at 70% for a period difference of
0.1%.

There is no refinement when e2 and e differ by more than 2048 (a rate
difference of 0.39% at S = 32), when the load held the period or was not issued, or when the sector has no
refinement member. Otherwise ``ref_load_o`` pulses on cycle V + 10 with
``ref_period_o`` = dT and ``ref_phase_o`` = dphi. A sector start cancels a
refinement in progress. The table gives the pipeline relative to L and V.

=========  ==============================================================
Cycle      Action
=========  ==============================================================
L          Candidates taken
L + 1      n, the remaining candidates and E formed
L + 2      Threshold of F + 5 formed
L .. F     Late lanes of each beat chosen while the beat is on ``adc_i``
L + 1 ..   Late products of beats L to F formed
F + 1
L + 2 ..   Late products of each beat summed over its lanes
F + 2
L + 3 ..   Late sums updated with beats L to F
F + 3
F + 4      Products of the parts of y and z01 formed
F + 5      Parts of y conj(z01) of every reader formed
V          W formed over the refinement members with the shift of its
           normalization
V + 1      W shifted, frequency CORDIC starts
V + 4      a leaves the frequency CORDIC, e2 formed
V + 5      Limit test, p1' and e6' formed
V + 6      p2' and T_lin' formed
V + 7      T' and dT formed
V + 8      Halves of b x dT formed
V + 9      dphi formed
V + 10     ``ref_load_o``, ``ref_period_o`` and ``ref_phase_o`` on the
           ports
=========  ==============================================================

With a preamble of 160 bits, a zone at 97% and a reader of zero delay give
n = 15, F = L + 8 and V = L + 14, and a zone at 40% gives n = 12, F = L + 15
and V = L + 21.

6.7 Apply beat and pipeline
===========================

The new offsets are formed on cycle L + 11 and appear on ``ofs_o`` on cycle
L + 12, so the skew buffers apply them with the beat that enters them then,
front-end beat A = L + 7 of the sector. That beat reaches the interpolator
input LAT_SKEW = 4 cycles later, on cycle L + 16. Timing recovery registers a
load and starts its first loaded beat three cycles after the pulse, so
``acq_load_o`` pulses with ``acq_phase_o`` and ``acq_period_o`` valid on cycle
L + 9 + LAT_SKEW (L + 13), and the estimates formed on cycle L + 10 wait
LAT_SKEW - 2 cycles in registers. Both then act on beat A. Position x of interpolator beat b
holds raw sample 8b + x - SKEW_BASE - d (section 4), so the first position of
the apply beat holds raw sample 8A - SKEW_BASE - d of each reader, which the
constants h and lambda use.

The schedule runs to its end once a sector has started, also when the sector
ends before cycle L + 13. A sector start during the schedule starts it again
and the earlier sector receives no load.

The table gives the pipeline relative to the last window beat L (cycle L + t).

=====  ==============================================================
t      Action
=====  ==============================================================
0      Last window beat on ``adc_i``, registered with its reference
       values and weights (the qualification and the held period were
       taken on cycle 0 of the sector)
1      Products of beat L formed
2      Sub-window and whole-window sums updated with beat L
3      Conjugate products formed, reader CORDICs start
4      Member flags and the held-period flag taken, frequency sum S
       formed with the shift of its normalization
5      S shifted, frequency CORDIC starts
8      psi, psi2 and mag of every reader, strength and pairwise
       magnitude comparisons formed, e leaves the frequency CORDIC,
       p1, e6, kd and X formed
9      Clean flags and acquisition anchor p, and with them u, rel,
       T_lin and p2 formed
10     phase, T_est and corr formed
11     New offsets formed, the tracking anchor and ``standin`` take
       p, ``home`` takes p on a sector with ``cfg_i.load_preset`` and
       ``away`` is updated
12     Offsets on ``ofs_o``, steps start, ``period_held_o``,
       ``phase_unqual_o`` and ``no_load_o``
13     ``acq_load_o``, ``acq_phase_o`` and ``acq_period_o`` on the
       ports
16     Apply beat A = L + 7 at the interpolator input
=====  ==============================================================

The members are known on cycle L + 4 and e is needed on cycle L + 8, so the
sum over the members shares a stage with the bit length of its normalization,
and the frequency CORDIC, which makes the shift in its first stage, has three
stages. The first stage of each reader CORDIC also holds the prerotation.
These stages are longer than the others of the unit.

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
with the phase error that a period error brings over the lever from bit 2.5 S
to the apply beat. The loop shifts s_p / s_i are 4 / 4 at 40%, 5 / 5 at 70%
and 6 / 7 at 97%. The table gives the results over 1,000 preambles at each
rate with seed 1. The zone entry of the test ranks every reader equal and no
quality figure is known, so reader 0 is the anchor whenever it is clean.

========================  ========  ========  ========  ========  ========
Result                    40% - 1%  40% + 1%  70%       97% - 1%  97% + 1%
========================  ========  ========  ========  ========  ========
Period error, RMS         0.035%    0.032%    0.033%    0.040%    0.038%
Period error, largest     0.165%    0.110%    0.137%    0.133%    0.161%
Pull-in range             0.43%     0.43%     0.35%     0.27%     0.27%
Zero phase, RMS (bit)     0.021     0.021     0.025     0.033     0.032
Zero phase, largest       0.072     0.081     0.082     0.128     0.144
Relative offset, RMS      0.017     0.017     0.017     0.022     0.022
Relative offset, largest  0.058     0.058     0.081     0.082     0.074
Loops not locked          0         0         0         0         0
========================  ========  ========  ========  ========  ========

The relative offsets meet the alignment target of 1/16 bit RMS at every rate.
The period error is set mostly by the adjacent-track interference, which is
specified in bits and common to the readers, so it hurts every rate alike and
does not average out over readers. The pull-in range of this test assumes the
ideal S-curve of section 5.9, which the detector does not reach on the
readback channel (section 6.9.2).

6.9 Limits of the estimates
===========================

The window ends at nominal bit 96 from 79% and at bit 105 below, because the
fastest zone of each band leaves no time for more before its apply beat. At
lower rates of a band the same bits hold more samples, and the preamble after
the window is not used.

A reader whose TA starts in the last two window beats stays a member of the
frequency sum, because its flag arrives after the sum is formed. Its TA is
still seen by the clean check, so it keeps its offset and gives no zero phase.
A weak reader below ``corr_thr`` is a member and adds its small products to the
sum, which weights each reader by its signal power.

6.9.1 Lock margin
-----------------

The loads of section 6.6 leave timing recovery a phase error and a period
error. The loop runs blind for its 14-cycle delay after the apply beat, so its
first correction meets the loaded phase error plus the period error times the
samples of 14 beats. From then on the proportional path must hold the drift of
the remaining period error while the integrator removes it, and the detector
loses its bit if the error reaches half a bit. The lock margin is measured on
the reference model against these limits, and the RTL is bit-exact with it. A
sector that keeps slipping or loses lock raises SLIP (section 12.10).

``make test-gen-lock`` runs the model with the readback generator's standard
channel (Lorentzian pulse of PW50 1 bit, the analog low-pass filter, 0.8 LSB of
noise, 0.02 bit of jitter and the two adjacent tracks of the top-level tests).
Each zone carries 25 sectors of a 160-bit preamble, the 20-bit sync mark and
2,000 data bits. Reader 0 has no delay and the other readers have random
delays of 0 to 48 samples, new in every zone. Every sector must find sync,
close cleanly with the exact data count, pass the no-loss count of the
top-level tests and fit the written bits best at shift zero in every block of
256 samples.

The errors are taken in bits against the settled lock point, the mean phase
of the sector's last 1,024 data instants. Each instant from the apply beat is
given the bit after its predecessor's, so a slip shows as an error of a whole
bit. The error at the first correction is that of the last instant of the
13th beat after the apply beat, and the transient covers the 512 instants from
the apply beat. With every reader clean, the mean plus five standard
deviations of both errors must lie below half a bit at every rate of the
range, and every sector must lock. Rate 98% lies above the range and is a
stress point only.

The table gives the result with every reader clean, 1,000 sectors per rate on
urn_tdmr3 (``make test-gen-lock``, ``LOCK_ARGS='sectors=1000 lone=1000'``).
Errors are in bits.

========  =======  ======  =======  ===========  =====  =======  =============  =====  =======  ==========  ==========
Rate      Sectors  Locked  Slipped  First, mean  sigma  m + 5 s  Largest, mean  sigma  m + 5 s  Period RMS  Period max
========  =======  ======  =======  ===========  =====  =======  =============  =====  =======  ==========  ==========
40% - 1%  1,000    1,000   0        +0.002       0.035  0.178    0.042          0.020  0.144    0.037%      0.151%
40% + 1%  1,000    1,000   0        -0.001       0.033  0.166    0.042          0.019  0.136    0.034%      0.110%
70%       1,000    1,000   0        -0.037       0.046  0.266    0.068          0.028  0.209    0.033%      0.123%
96%       1,000    999     1        +0.010       0.067  0.347    0.072          0.042  0.281    0.038%      0.142%
97% - 1%  1,000    1,000   0        -0.004       0.070  0.355    0.071          0.041  0.278    0.039%      0.155%
97% + 1%  1,000    1,000   0        +0.019       0.071  0.374    0.078          0.040  0.280    0.039%      0.129%
98%       1,000    1,000   0        +0.021       0.072  0.382    0.080          0.042  0.289    0.040%      0.127%
========  =======  ======  =======  ===========  =====  =======  =============  =====  =======  ==========  ==========

Both errors lie below half a bit at every rate, but one sector of 1,000 at 96%
slipped, so the margin is not met there. A run of 3,000 sectors per rate
(``make test-gen-lock``) slipped in 3 of 21,000 sectors, 2 at 96% and 1 at
97% minus 1%, with the mean plus five standard deviations of both errors
within 0.38 bit at every rate. With sub-windows of 27 bits and the
apply beat at L + 9, sectors slipped at 96% and at 97% plus 1%, and every
slipped sector had a period error of 0.13% or more.

The tables of this section were measured with a gear of 256 bits. With the
gear of 1,024 bits of section 5.5, no sector slipped in 10,000 per rate at
96% and 97% minus and plus 1%, where 5 had slipped with the shorter gear on
the same sectors, nor in 2,000 per rate at 40% minus and plus 1%, 70% and 98%
(``make test-gen-lock``). The longer gear costs transient error. The mean plus
five standard deviations of the error at the first correction reaches 0.41
bit at 97% plus 1% and 0.44 bit at 98%. The one-reader runs below were not
repeated with it.

With the interpolator's fourth stage, the Mueller-Muller outputs of the
detector, the qualification of readers and the coherence test, the run was
made again at 2,000 sectors per rate on urn_tdmr3 (``make test-gen-lock``,
``LOCK_ARGS='sectors=2000 lone=400'``). The table gives the errors in bits
with every reader clean. No sector slipped.

========  =======  =======  ===========  =====  =======  =============  =====  =======
Rate      Sectors  Slipped  First, mean  sigma  m + 5 s  Largest, mean  sigma  m + 5 s
========  =======  =======  ===========  =====  =======  =============  =====  =======
40% - 1%  2,000    0        +0.003       0.034  0.175    0.043          0.019  0.138
40% + 1%  2,000    0        -0.001       0.034  0.170    0.043          0.019  0.137
70%       2,000    0        -0.038       0.047  0.274    0.070          0.029  0.215
96%       2,000    0        +0.009       0.075  0.384    0.086          0.044  0.308
97% - 1%  2,000    0        -0.005       0.075  0.380    0.086          0.045  0.311
97% + 1%  2,000    0        +0.006       0.079  0.402    0.097          0.047  0.330
98%       2,000    0        +0.015       0.082  0.427    0.100          0.049  0.346
========  =======  =======  ===========  =====  =======  =============  =====  =======

The run at the full size of 10,000 sectors per rate with every reader clean
and 1,000 per rate with one clean reader (``make test-gen-lock``,
``LOCK_ARGS='sectors=10000 lone=1000'``) was made on the sources before the
comparison of the quality figures against each other (section 6.10.9), which
the clean runs at 2,000 sectors per rate match to the last digit. It fails
the margin. The table gives the clean part, errors in bits.

========  =======================  =================  =====================
Rate      Slipped or without sync  First, m + 5 s     Largest, m + 5 s
========  =======================  =================  =====================
40% - 1%  0 of 10,000              0.171              0.136
40% + 1%  0 of 10,000              0.169              0.137
70%       1 of 10,000, no sync     0.274              0.215
96%       1 of 10,000, slipped     0.385              0.307
97% - 1%  0 of 10,000              0.384              0.310
97% + 1%  0 of 10,000              0.399              0.333
98%       3 of 10,000, slipped     0.414              0.342
========  =======================  =================  =====================

The loaded period errors of the sectors lost at 70% and 96% were -0.116% and
-0.088%. Without the period refinement described at the end of this section,
the clean part at full size has not been run on the sources after the
comparison.

The part with one clean reader was run alone on the sources of commit 113fb8c
(``make test-gen-lock``, ``LOCK_ARGS='sectors=0 lone=1000'``), on the same
sectors as the full-size run. The table gives the sectors that did not lock
or slipped over the six rates of the range, by lone reader. The counts are
those of the run on the sources before the comparison.

=========  ======  ==============  ==============
Build      Reader  Enabled alone   Others in TA
=========  ======  ==============  ==============
urn_tdmr3  0       0 of 500        0 of 500
urn_tdmr3  1       3 of 500        0 of 500
urn_tdmr3  2       48 of 500       9 of 500
urn_tdmr2  0       0 of 750        0 of 768
urn_tdmr2  1       2 of 750        2 of 732
=========  ======  ==============  ==============

Every one of these sectors had a loaded period error of 0.087% or more. At
the 98% stress point 8 sectors of reader 2 failed with one reader enabled on
urn_tdmr3, and one each in the other three cases.

Runs with one clean reader cover two cases. With one reader enabled, the zone
enables one reader and the others carry noise alone. With the others in TA
over the window, every other reader has an asperity of 28 LSB from preamble
bit 10, as the ``taone`` test places it, and returns to the combination before
the sync mark. Each case runs 250 sectors per rate and build, and the lone
reader takes every reader in turn. The table gives the sectors that did not
lock or slipped.

========  ====================  ===================  ====================  ==================
Rate      Enabled alone, tdmr3  Others in TA, tdmr3  Enabled alone, tdmr2  Other in TA, tdmr2
========  ====================  ===================  ====================  ==================
40% - 1%  11 of 250             0 of 250             0 of 250              0 of 250
40% + 1%  10 of 250             0 of 250             0 of 250              0 of 250
70%       17 of 250             2 of 250             2 of 250              0 of 250
96%       30 of 250             5 of 250             1 of 250              3 of 250
97% - 1%  23 of 250             13 of 250            2 of 250              1 of 250
97% + 1%  26 of 250             34 of 250            1 of 250              2 of 250
98%       16 of 250             16 of 250            1 of 250              6 of 250
========  ====================  ===================  ====================  ==================

The next table counts the sectors that did not lock or slipped by the
magnitude of the loaded period error, every case of a rate pooled.

========  ===========  ==============  ==============  ==============  ==============  ==============
Rate      Below 0.05%  0.05% to 0.10%  0.10% to 0.15%  0.15% to 0.20%  0.20% to 0.25%  0.25% and more
========  ===========  ==============  ==============  ==============  ==============  ==============
40% - 1%  0 of 1,572   2 of 378        5 of 44         4 of 6          0 of 0          0 of 0
40% + 1%  0 of 1,647   1 of 318        6 of 30         3 of 5          0 of 0          0 of 0
70%       0 of 1,580   6 of 366        10 of 49        4 of 4          1 of 1          0 of 0
96%       2 of 1,538   6 of 362        20 of 85        10 of 13        2 of 2          0 of 0
97% - 1%  6 of 1,478   4 of 423        16 of 84        9 of 11         4 of 4          0 of 0
97% + 1%  25 of 1,478  10 of 442       17 of 68        9 of 10         0 of 0          2 of 2
98%       11 of 1,537  3 of 387        17 of 64        7 of 11         1 of 1          0 of 0
========  ===========  ==============  ==============  ==============  ==============  ==============

The reference model of commit e4bf61f refines the loaded period from a late
phasor of each member, summed from the end of the window to four bits before
the end of the preamble less the reader's integer delay, and timing recovery
takes the difference once. The RTL does not have this refinement, so these are
figures of the model alone, and the RTL runs of the top-level tests are a
separate check. The full-size run on that commit (``make test-gen-lock``,
``LOCK_JOBS=3``, ``LOCK_ARGS='sectors=10000 lone=1000'``) fails the margin,
with one clean sector without sync and the lone-reader sectors of section
6.9.3. The table gives the clean part, errors in bits, with the period error
after the refinement, which is the one the program records.

========  =======================  ================  ==================  ==========  ==========
Rate      Slipped or without sync  First, m + 5 s    Largest, m + 5 s    Period RMS  Period max
========  =======================  ================  ==================  ==========  ==========
40% - 1%  0 of 10,000              0.181             0.144               0.017%      0.080%
40% + 1%  0 of 10,000              0.179             0.146               0.017%      0.072%
70%       1 of 10,000, no sync     0.167             0.201               0.017%      0.082%
96%       0 of 10,000              0.207             0.236               0.018%      0.077%
97% - 1%  0 of 10,000              0.203             0.234               0.019%      0.073%
97% + 1%  0 of 10,000              0.223             0.254               0.019%      0.074%
98%       0 of 10,000              0.204             0.236               0.018%      0.071%
========  =======================  ================  ==================  ==========  ==========

The sector without sync at 70% had a period error of -0.001% after the
refinement. In the sectors of ``make gen-walk`` at 70% that were traced with a
copy of that program, the refinement reached timing recovery after the sync
mark had passed the interpolator, so it does not help the sync search there.
The next table counts the sectors that did not lock or slipped in that run by
the magnitude of the period error after the refinement, every kind of a rate
pooled.

========  ===========  ==============  ==============  ==============  ==============
Rate      Below 0.05%  0.05% to 0.10%  0.10% to 0.15%  0.15% to 0.20%  0.20% to 0.25%
========  ===========  ==============  ==============  ==============  ==============
40% - 1%  1 of 10,867  1 of 128        0 of 5          0 of 0          0 of 0
40% + 1%  0 of 10,876  1 of 119        0 of 5          0 of 0          0 of 0
70%       1 of 10,850  3 of 137        2 of 13         0 of 0          0 of 0
96%       1 of 10,814  1 of 167        2 of 18         1 of 1          0 of 0
97% - 1%  1 of 10,766  2 of 210        3 of 24         0 of 0          0 of 0
97% + 1%  0 of 10,794  2 of 179        4 of 26         1 of 1          0 of 0
98%       0 of 10,809  0 of 174        3 of 13         2 of 3          1 of 1
========  ===========  ==============  ==============  ==============  ==============

No sector had an error of 0.25% or more.

6.9.2 Detector S-curve
----------------------

The pull-in range of section 5.9 runs the loop on the S-curve of correct
decisions, which grows to about twice the main tap squared at half a bit. On
the model the fast decisions err once the timing error passes about 0.2 bit,
and the detector output falls back towards zero beyond it. The table gives
the S-curve measured on the model with the loop held open (shifts of 15, the
integrator, coefficients and target frozen), output per lane in units of the
main tap squared, from 300 sectors per rate (``make test-gen-lock``,
``LOCK_ARGS='scurve=1 sectors=300 lone=0'``).

==========  =========  ================  ================
Rate        Slope      Early lobe        Late lobe
==========  =========  ================  ================
40% - 1%    2.5 / bit  +0.40 at -0.14    -0.61 at +0.21
40% + 1%    3.0 / bit  +0.39 at -0.16    -0.64 at +0.21
70%         3.4 / bit  +0.41 at -0.14    -0.67 at +0.21
96%         4.1 / bit  +0.70 at -0.21    -0.71 at +0.21
97% - 1%    4.2 / bit  +0.69 at -0.19    -0.69 at +0.19
97% + 1%    3.7 / bit  +0.68 at -0.19    -0.71 at +0.19
98%         4.4 / bit  +0.68 at -0.19    -0.70 at +0.19
==========  =========  ================  ================

The proportional path holds a drift only up to its gain times the lobe, so
the loop holds far less period error than section 5.9 gives. The loop model
of section 5.9 run on the measured S-curve (``dv/unit/timing/loop_gains.py``)
gives the pull-in range below, at the ends of each band with the gear of
1,024 bits.

==========  =======  ==================  ==================
Rate        Shifts   Ideal S-curve       Measured S-curve
==========  =======  ==================  ==================
39.6%       3 / 4    0.57%               0.17%
56.6%       3 / 4    0.49%               0.20%
55.4%       4 / 5    0.41%               0.13%
79.8%       4 / 5    0.36%               0.14%
78.2%       5 / 6    0.31%               0.11%
98.0%       5 / 6    0.29%               0.16%
==========  =======  ==================  ==================

The measured ranges agree with the period errors from which sectors slip on
the model. A loop without the gear, or with the gear on the integrator alone,
slipped in 33 and 21 sectors of 1,000 at 96%, against 6 with the gear, so the
gear is kept. Freezing the coefficients and target changed nothing at 96% (6
of 1,000), so the equalizer does not take part in the slips.

The pull-in range is also measured on the model directly. The ``force``
setting of the lock-margin program replaces the period of every load by the
true period times one plus the given error, with the sign alternating from
sector to sector, and leaves the loaded phase as estimated. Its ``lever``
setting also moves that phase by the error times the given number of
samples, as an estimate extrapolated with the wrong period would. The table
gives the sectors that slipped or did not lock, of 100 per rate and error
with every reader clean (``make test-gen-lock``, ``LOCK_ARGS='sectors=100
lone=0 kinds=1 points=1023 force=0.15'`` and the other errors). The rates
55% + 1% and 78% + 1% are the tops of the two lower gain bands.

==========  =======  =======  =======  =======
Rate        0.10%    0.15%    0.20%    0.25%
==========  =======  =======  =======  =======
40% - 1%    0        0        13       42
40% + 1%    0        0        16       41
55% + 1%    0        0        3        20
70%         0        1        48       89
78% + 1%    0        0        13       79
79% - 1%    0        9        87       100
96%         0        4        62       100
97% - 1%    0        2        64       100
97% + 1%    1        7        64       100
98%         2        7        62       100
==========  =======  =======  =======  =======

No rate locks every sector from 0.20%. With the phase moved by a lever of 57
samples at 97% + 1% (``points=32 lever=57``), 0, 1 and 74 sectors of 100
slipped at 0.10%, 0.15% and 0.20%.

At 97% plus 1% a period error of 0.3% alone moves the phase by 0.33 bit over
the 14 beats before the first correction, beyond the 0.2 bit from which the
fast decisions err. Changes of the loop alone were run on a copy of the model
(``make test-gen-lock``, 50 sectors per rate and error). The table gives the
sectors that slipped at 97% + 1% with a forced error of 0.20%, against 36 of
50 for the present loop, and the side effect of each change. None of them
locked every sector there.

============================================  =======  ================================================
Change                                        Slipped  Side effect
============================================  =======  ================================================
Gear proportional shift two steps down        32       55% + 1% and 78% + 1% slip from 0.05%
Gear integral shift one more step down        48       Not run
Gear of 2,047 bits                            34       Not run
Integral shift two lower, first 14 beats      22       2 to 8 of 50 slip at 0.05% from 96% up
Integrator step from the first 14 beats       18       1 or 2 of 500 slip at each rate from 96% up
Double proportional term above 2^18           20       1 of 500 slips at 96% and at 98%
Both of the last two                          7        3 to 6 of 500 slip at each rate from 96% up
============================================  =======  ================================================

The integrator step adds to the period accumulator, once, four times the sum
of the integral terms of beats 7 to 13 of the gear less that of beats 0 to 6.
The double term applies in the gear to a lane whose detector output exceeds
2^18 in magnitude. The side effects at 500 sectors per rate are those with the
estimated period, every reader clean (``LOCK_ARGS='sectors=500 lone=0
kinds=1'``), where the present loop lets no sector slip.

Clipping the detector output of each lane, or dropping lanes whose sample
lies far from its reference level, was measured on the S-curve alone, with a
copy of the program (``scurve=1``). Clipping scales the lobes down without
moving them, and dropping lanes narrows the curve, so neither was run in the
loop.

6.9.3 One clean reader
----------------------

The ``taone`` sector is a case of the same limit. Its estimates come from
reader 0 alone, and because the frequency sum has one member, the period
error is larger than with three readers. The zero phase of a lone reader is
not biased: the mean error at the first correction with the others in TA lies
within 0.01 bit of the mean with every reader clean at 70%, so a zero phase
per lone reader would not help.

With one reader enabled, reader 2 fails at every rate and reader 1 at 70% and
97% - 1%. Their adjacent-track interference of 0.14 and 0.22 of the pulse peak
is not cancelled by a second reader, the solver's MMSE with that reader alone
is -12.6 dB and -10.1 dB against -15 to -17 dB with three readers, and the
fast decisions err too often for the detector. No change of acquisition
removes these failures. A lone reader must therefore reach a solver MMSE of
-15 dB or lower on its own, which reader 0 does with side tracks of 0.06 and
0.04 of the pulse peak. The table gives the sectors that did not lock or
slipped with one reader enabled on urn_tdmr3, 250 per rate with the readers in
turn at the six rates of the range, measured on the sources of commit 113fb8c
(``make test-gen-lock``, ``LOCK_ARGS='sectors=0 lone=1000'``).

========  ===============  ========================
Reader    Solver MMSE      Not locked or slipped
========  ===============  ========================
0         -15.9 dB         0 of 500
1         -12.6 dB         3 of 500
2         -10.1 dB         48 of 500
========  ===============  ========================

Every failure had a loaded period error of 0.087% or more, and reader 0,
which meets the condition, did not fail. A lone reader's frequency sum has
one member, which is where its larger period errors come from.

The full-size run on the model with the period refinement of commit e4bf61f
(section 6.9.1) gives the sectors that did not lock or slipped over the six
rates of the range below, beside the counts without the refinement.

=========  ======  ===========  ===========  ===========  ===========
Build      Reader  Enabled      Enabled      Others in    Others in
                   alone,       alone,       TA,          TA,
                   without      with         without      with
=========  ======  ===========  ===========  ===========  ===========
urn_tdmr3  0       0 of 500     0 of 500     0 of 500     0 of 500
urn_tdmr3  1       3 of 500     0 of 500     0 of 500     0 of 500
urn_tdmr3  2       48 of 500    22 of 500    9 of 500     3 of 500
urn_tdmr2  0       0 of 750     0 of 750     0 of 768     0 of 768
urn_tdmr2  1       2 of 750     1 of 750     2 of 732     0 of 732
=========  ======  ===========  ===========  ===========  ===========

Of the 26 sectors, 19 slipped with period errors of 0.065% to 0.161% in
magnitude after the refinement, and 7 found no sync at 0.015% to 0.081%.
Reader 2 of urn_tdmr3 still misses the solver MMSE of -15 dB asked of a lone
reader, and 25 of the 26 are its sectors.

With the other readers in TA over the window, the lone reader acquires
correctly. The asperity of the test from preamble bit 10 stays above the TA
threshold for about four beats and the zone's hang of 8 beats follows it, so
the TA flags of the other readers fall at the front-end output about one cycle
before the beat that holds the first sync bit enters the block. Behind the
skew buffer and the interpolator the combined lanes stay erased up to the
first few bits of the sync mark. Those lanes are not empty (section 7.4), and
the detector decides them from the lone reader's branch (section 9.5), so the
mark is found. The table gives the sectors at 97% + 1%, 1,000 per build,
before and after the detector took erased lanes that are not empty into its
branch metrics (``make test-gen-lock``, ``LOCK_ARGS='sectors=0 lone=4000
points=32 kinds=4'`` on urn_tdmr3 and ``kinds=16`` on urn_tdmr2).

==============================  =========  ============  ======  =======
Detector                        Build      Sync missing  Locked  Slipped
==============================  =========  ============  ======  =======
Branch metrics zero on erasure  urn_tdmr3  103           888     9
Branch metrics zero when empty  urn_tdmr3  0             986     14
Branch metrics zero on erasure  urn_tdmr2  33            967     0
Branch metrics zero when empty  urn_tdmr2  0             1,000   0
Zero when empty, refinement     urn_tdmr3  0             995     5
Zero when empty, refinement     urn_tdmr2  0             999     1
==============================  =========  ============  ======  =======

Every sector that slipped with the present detector had a loaded period
error of 0.10% or more (2 from 0.10% to 0.15% and 12 from 0.15% to 0.20%),
which is the lock margin of section 6.9.1.

The rows marked refinement were run on the model with the period refinement of
commit e4bf61f (section 6.9.1), with the same arguments and ``LOCK_JOBS=4``.
The sectors that slipped there had period errors after the refinement of
0.111% to 0.185% on urn_tdmr3, all of reader 2, and +0.192% on urn_tdmr2.

6.9.4 Interference on one reader
--------------------------------

A reader at 0 dB signal-to-interference has about the correlation power of a
clean one, so without qualification it can become the preset anchor, and it
weights the frequency sum as much as a clean reader while its sub-window
phasors turn at random. The qualification of section 6.6.1 keeps such a
reader out of the sum and away from the anchor from the second sector of a
zone on. On the first sector the zone entry's order places it last. With
rank 3 it is left out of the sum and keeps its zone delay, and with a lower
rank it counts as qualified and enters the sum unless the coherence test of
section 6.5 drops it.

The model runs the cases of the ``mixed`` test (``make gen-sir``). With the
default settings every sector loads its presets, so only the zone entry's
order acts, and the entry of that program ranks every reader equal. The table
gives the sectors without sync of 100 per case (``make gen-sir
SIR_SECTORS=100``) before and after the qualification, with the coherence
test not yet in the design, and the same runs of 20-sector zones that load
their presets on the first sector alone (the program's ``preset=0``
setting).

=======================  =========  ===========  ===========  ===========  ===========
Case                     Build      Presets on   Presets on   20-sector    20-sector
                                    every        every        zones,       zones,
                                    sector,      sector,      before       after
                                    before       after
=======================  =========  ===========  ===========  ===========  ===========
Reader 1 at 0 dB, 70%    urn_tdmr3  10           6            8            5
Reader 1 at 0 dB, 70%    urn_tdmr2  19           11           16           10
Reader 0 at 0 dB, 40%    urn_tdmr3  8            12           8            1
Reader 0 at 0 dB, 40%    urn_tdmr2  15           19           15           6
=======================  =========  ===========  ===========  ===========  ===========

The standard channel lost no sector in either build before or after. With a
preset on every sector, reader 0 is the first-sector anchor of both cases,
which helps the first case and hurts the second. The zone entry of a drive
would rank its straddling reader last. In the 20-sector zones the figures rank
the 0 dB reader out of the sum from the second sector on. None of the sectors
still lost there is the first of its zone, every one had a clean anchor, and
their period errors were 0.05% to 0.30% from a sum of one member on
urn_tdmr2 and two on urn_tdmr3, the limit of section 6.9.3.

A reader at 5 dB keeps a figure above the threshold of 24/32 and passes the
coherence test. While it stayed in the frequency sum, ``make gen-sir``
(``SIR_SECTORS=300``) lost 7 of its 900 sectors on urn_tdmr3 and 17 on
urn_tdmr2, against none with every reader clean. Every lost sector took its
zero phase from clean reader 0, and its offset corrections lay within 0.12
bit of the true delays. All but two sectors of urn_tdmr2, which found no
sync, slipped. Their period errors were 0.16% to 0.23% on urn_tdmr3 and 0.16%
to 0.29% on urn_tdmr2, where the same sum without reader 1 gives at most
0.13%, so the losses come from the period estimate. The table gives the RMS
period error over the sectors kept at 97% + 1% in that run, with the sum
formed in three ways from the same correlations.

=============================================  ==========  ==========
Frequency sum                                  urn_tdmr3   urn_tdmr2
=============================================  ==========  ==========
Reader 1 at 5 dB a full member                 0.071%      0.075%
Reader 1 at 5 dB at a quarter of its products  0.051%      0.045%
Reader 1 at 5 dB left out                      0.050%      0.038%
Every reader clean, for comparison             0.038%      0.034%
=============================================  ==========  ==========

Leaving the reader out does best on both builds, also in the lost sectors,
so a reader whose figure lies below 7/8 of another reader's is not qualified
(section 6.10.9). The table gives the sectors lost of 900 per case before and
after that comparison (``make gen-sir``, ``SIR_SECTORS=300 SIR_LONE=200``),
and of 200 for the lone reader whose others are in TA to the mark.

=============================  ==============  ==============  ==============  ==============
Case                           urn_tdmr3,      urn_tdmr3,      urn_tdmr2,      urn_tdmr2,
                               before          after           before          after
=============================  ==============  ==============  ==============  ==============
Reader 1 at 0 dB               1               1               1               1
Reader 1 at 5 dB               7               0               17              0
Adjacent-track preamble        0               0               0               0
Every reader clean             0               0               0               0
Lone reader, 97% + 1%          not run         0               not run         0
=============================  ==============  ==============  ==============  ==============

With every reader clean, every sector start of the run gave the same members,
anchor, estimates, offsets and figures before and after. Only the hand-back
flag differs, clear for reader 2 of urn_tdmr3 at 97% + 1% at 148 of 288
sector starts with its figure known, and it acts only on a home that is away. The one sector still lost
with a reader at 0 dB is the first of its zone, where the program's zone entry
ranks every reader equal and no figure is known.

The reference model of commit e4bf61f also refines the loaded period from a
late preamble phasor, which the RTL does not have. On that model ``make
gen-sir`` was run at 500 sectors per case and rate and 200 for the lone reader
(``SIR_SECTORS=500 SIR_LONE=200 SIR_JOBS=1``). The table gives the sectors
lost of 1,500 per case and of 200 for the lone reader, beside the same run
without the refinement.

=============================  ==============  ==============  ==============  ==============
Case                           urn_tdmr3,      urn_tdmr3,      urn_tdmr2,      urn_tdmr2,
                               without         with            without         with
=============================  ==============  ==============  ==============  ==============
Reader 1 at 0 dB               1, slipped      0               1, no sync      1, no sync
Reader 1 at 5 dB               0               0               0               0
Adjacent-track preamble        0               0               0               0
Every reader clean             0               0               0               0
Lone reader, 97% + 1%          0               0               0               0
=============================  ==============  ==============  ==============  ==============

The sector still lost on urn_tdmr2 is again the first of its zone at 97% + 1%,
where no figure is known. The program does not give its loaded period error.

6.10 Offset tracking
====================

In the data phase every reader offset other than that of the tracking anchor
follows a decision-directed loop (``urn_align_track``). On every beat the unit
correlates each reader's interpolated samples with the deep decisions at
sixteen lags, and over a block of 31 data beats it adds these correlations up.
The block result of a reader is an estimate of its bit response as seen
through the aligned stream. At the end of the block the unit correlates each
reader's response with the slope of the anchor's response and turns the result
into a signed step in offset LSBs, which the alignment estimator adds to the
reader's offset. The anchor is held, so the common delay of all readers stays
with timing recovery.

The slope term is the derivative at zero lag of the cross-correlation of the
two responses. It is zero at alignment for any symmetric or antisymmetric bit
response, so for a pulse and for a dipulse alike, and its sign follows the
sign of the delay difference. A larger offset d moves the reader's response to
later indices of the aligned stream, which are lower lags, so the term is
positive for an offset above the aligned value and the step is its negative.
A delay that is common to every reader, such as a timing error, moves the
anchor's response with the others and gives no step.

The architecture (section 3.4) places the pulse centre at the ratio of the
first moment to the area of each response over eight lags and steps by the
cross product of the two. This unit uses the slope term instead, because the
readback is the response to transitions and the decisions are NRZ bits, so
each response is a dipulse whose area is near zero and changes sign from block
to block, and at 97% plus 1% the response lies outside eight lags centred on
6.5.

6.10.1 Ports
------------

The table lists the ports. Every output is registered.

================  ====  ============================  ==================================================
Port              Dir   Type                          Meaning
================  ====  ============================  ==================================================
cfg_i             in    urn_sector_cfg_t              Active configuration (``align_mu``, ``glb.freeze.align``,
                                                              ``load_preset``)
mask_i            in    logic [reader]                Reader enabled and not dead
ta_i              in    logic [reader]                Reader in TA, as at the front-end output
fe_sos_i          in    logic                         Sector-start marker at the front-end output
seq_state_i       in    urn_seq_state_e               Sequencer state
deep_i            in    urn_deep_dec_t                Deep decisions (section 9)
x_deep_i          in    interp_sample_t [reader][8]   Interpolated samples of the beat on ``deep_i``
anchor_load_i     in    logic                         Load pulse of the acquisition anchor, cycle L + 11
anchor_i          in    logic [READER_W]              Acquisition anchor p, valid with ``anchor_load_i``
step_o            out   ofs_t [reader]                Offset step, s19 in units of 2^-12 sample
anchor_o          out   logic [READER_W]              Tracking anchor a
qual_o            out   logic [reader]                Quality at the qualification threshold
qual_back_o       out   logic [reader]                Quality at the hand-back threshold
qual_known_o      out   logic [reader]                Reader has a quality figure (6.10.9)
qual_better_o     out   logic [reader][reader]        [r][o]: quality of r strictly above that of o
qual_near_o       out   logic [reader][reader]        [r][o]: quality of r at least 7/8 of that of o
qual_nearer_o     out   logic [reader][reader]        [r][o]: quality of r at least 15/16 of that of o
resp_o            out   logic [reader][16][16]        R'_r(i) of the last closed block, s16 per lag
resp_valid_o      out   logic                         Pulse: ``resp_o`` holds a new block
================  ====  ============================  ==================================================

In the core, ``mask_i``, ``ta_i`` and ``seq_state_i`` are the nets that the
combiner, the alignment estimator and the adaptation engine receive,
``fe_sos_i`` is the ``sos`` bit of the front end's marker output, ``deep_i``
is the net of deep decisions that the adaptation engine receives, and
``x_deep_i`` is the output ``x_deep_o`` of the adaptation engine, the
interpolated samples that it delays to meet the deep decisions (section 8).
``anchor_load_i`` and ``anchor_i`` come from the alignment estimator, and
``anchor_o`` is read as ``STATUS.TRACK_ANCHOR``. The quality outputs go to the
alignment estimator (section 6.6.1). ``resp_o`` and ``resp_valid_o`` go to the
adaptation engine for its gain restore (section 8.9). ``resp_o`` is the
snapshot R'_r(i) = R_r(i) >>> 4 of section 6.10.5 for every lag, and
``resp_valid_o`` is high for one cycle, three cycles after the closing beat
was on ``deep_i``, when every lag of the snapshot holds the new block.

6.10.2 Beats and history
------------------------

Cycle D is the cycle on which a beat's decisions are on ``deep_i``. On that
cycle lane k of ``x_deep_i[r]`` is the interpolated sample x_r[k] of reader r
at the baud instant of ``deep_i.bits[k]``, and n is ``deep_i.ctl.n``. The unit
keeps no other copy of the samples.

Each reader has a history h_r[0] to h_r[14] of the 15 newest samples before
the beat, h_r[14] the newest. The sequence of the beat is

* s_r[j] = h_r[j] for j from 0 to 14,
* s_r[15 + k] = x_r[k] for lanes k below n.

On an ``sos`` beat (``deep_i.ctl.mark.sos``) the history is taken as zero in
this sequence. After every beat the history takes s_r[n] to s_r[n + 14].
After reset the history is zero.

Beside the samples the unit keeps the erasure flags e[0] to e[14] of the same
15 samples, common to every reader, in the sequence

* f[j] = e[j] for j from 0 to 14,
* f[15 + k] = ``deep_i.erase[k]`` for lanes k below n.

On an ``sos`` beat the flags of the history are taken as clear, and after
every beat they take f[n] to f[n + 14]. They are clear after reset. The
combiner flags a lane only over the reach of the active taps (section 7.3),
which can be shorter than the 16 lags below, so the lags need a flag history
of their own.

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
  L + 12 on.
* On any other cycle on which a is not clean, a takes the first clean reader
  after it in the cyclic order a + 1, ..., NUM_READERS - 1, 0, ... When no
  reader is clean, a is kept.

The new anchor keeps the reader for the rest of the sector, also when the old
anchor is clean again, and the anchor goes back to the zone's anchor only
through the acquisition of the next sector. Nothing is written to any offset at
a handover, so no offset jumps, and the new anchor keeps the offset it has.
A reader that was in TA during the preamble keeps its offset through
acquisition, so its offset may be stale, and the flag keeps it from becoming
the anchor for the rest of the sector. The own-track quality does not use the
flag (section 6.10.9).

6.10.4 Correlations and blocks
------------------------------

In this section sN is an N-bit signed integer and ``>>>`` an arithmetic right
shift (floor). Lane k contributes on cycle D when all of the following hold:

* k is below n,
* f[k] to f[15 + k] are all clear, so no sample that lag 0 to 15 of the lane
  takes is flagged,
* ``deep_i.ctl.mark.in_sector`` is set,
* ``seq_state_i`` is SEQ_DATA on cycle D, as for the adaptation engine
  (section 8.5),
* the beat is not an ``sos`` beat.

With sigma_k = +1 when ``deep_i.bits[k]`` is 1 and -1 otherwise, the beat
gives for every reader r and lag i from 0 to 15, the whole span of the FIR,

* p_r(i) = sum over the contributing lanes k of sigma_k x s_r[15 + k - i],
  exact, s14.

A block counter of five bits counts the data beats, the cycles on which
``deep_i.ctl.mark.in_sector`` is set and ``seq_state_i`` is SEQ_DATA. The data
beat on which the counter reaches 31 closes the block, so a block holds 31
data beats, and the counter starts again from zero with the next beat. The
block result R_r(i) (s20, exact) is the sum of p_r(i) over the data beats of
the block, the closing beat included. A beat that is not a data beat adds
nothing. An ``sos`` beat adds nothing, closes no block, clears the counter and
starts a new block. The counter is zero after reset, and the first block after
reset starts from zero sums.

The count m (u8) of the contributing lanes over the data beats of a block is
about 90 at the longest bit period and up to 248 at the shortest. The first
block after an erasure that ends in the data keeps fewer, because a lane
counts only once its 16 lags are clear. Each lag of R_r(i) holds estimation
noise of about m times the mean-square sample, while its response grows
with m^2, so the noise weighs about 1 / m against the response. A block
with m below 64 (TRACK_MIN_LANES) therefore updates neither the noise values
of section 6.10.5 nor the own-track figures of section 6.10.9. Its steps are
taken, because they scale with m^2 and so weigh no more than the lanes they
hold. The limit lies below the lanes of a full block at every rate, and at
64 lanes one update raises a figure on average by about 0.02 more than a full
block of 248 lanes does, less than the 0.029 by which the least clean ratio of section
6.10.9 clears 7/8.

6.10.5 Step and residue
-----------------------

At the close of a block, with the closing beat on ``deep_i`` on cycle D and a
the tracking anchor on cycle D, the unit forms for every reader r the values
of the table, each exact.

==========  ======  ==============================================================
Value       Format  Definition
==========  ======  ==============================================================
R'_r(i)     s16     R_r(i) >>> 4, for i = 0 to 15
g(i)        s17     R'_a(i + 1) - R'_a(i - 1), for i = 1 to 14
g_r(i)      s17     R'_r(i + 1) - R'_r(i - 1), for i = 1 to 14
P_r         s37     sum over i = 1 to 14 of R'_r(i) x g(i), each product s33
U'_r        s38     sum over i = 1 to 14 of g_r(i) x g(i), each product s34
t_r         s38     Res_r - P_r
==========  ======  ==============================================================

The sign S of the loop is -1, so t_r = S x P_r + Res_r. Each reader has a
residue register Res_r (u15), the part of its scaled term that has not yet
reached the offset. The shift of reader r is h_r = min(h + x_r, 15), with
h = ``align_mu`` (0 to 15) and the noise shift x_r (0 to 3) below:

* q_r = t_r >>> h_r,
* the new residue is t_r - q_r x 2^h_r, the low h_r bits of t_r,
* the step is q_r clamped to -256 to 255 and sign-extended to s19.

Because the residue carries what the floor drops, the steps add up to the
scaled term over many blocks, with no bias and no dead zone. The clamp limits
one block's step to 1/16 sample and leaves the residue as computed.

Interference that one reader sees alone passes into its response and its
slope term as noise, without moving their means, so such a reader's offset
wanders more than the others. The noise shift slows the loop of that reader
alone. Each reader has a noise average N_r (u38), a stored curvature U_r
(s38), the previous slope term Pold_r (s37) and a flag v_r. U'_r is the slope
of P_r against the reader's delay in lag units, so N_r / U_r is the
block-to-block noise of the slope term as a delay. For an enabled reader the
noise shift is taken from N_r and U_r as they stand before the close:

* x_r = 0 when U_r is zero or negative,
* otherwise x_r counts the conditions 32 N_r >= U_r, 128 N_r >= 5 U_r and
  64 N_r >= 3 U_r that hold (exact comparisons).

After the step is formed, N_r takes N_r + ((abs(P_r - Pold_r) - N_r) >>> 4)
if v_r is set, and then Pold_r takes P_r, U_r takes U'_r and v_r is set. A
reader that is not enabled keeps all four, and so does every reader at a
block with m below 64 (section 6.10.4). They are cleared with the residues
on an ``sos`` beat and after reset, so the first two blocks of a sector use
x_r = 0. The anchor's own noise enters P_r through g(i), so it slows every
reader that follows a noisy anchor. On the standard channel of the top-level
tests a clean reader seldom takes a noise shift, and with one reader at 0 dB
signal-to-interference the worst reader-pair error of the ``mixed`` test is
0.026 bit on urn_tdmr3 and 0.022 bit on urn_tdmr2
(``make test-top-mixed-urn_tdmr3`` and ``make test-top-mixed-urn_tdmr2``).

Reader r is enabled at a block close when all of the following hold, all on
cycle D:

* ``mask_i[r]`` is high,
* r is not the tracking anchor a,
* a is clean (section 6.10.3),
* ``ta_i[o]`` is low for every reader o with ``mask_i[o]`` high,
* ``glb.freeze.align`` is clear.

An enabled reader takes its step and its new residue. Every other reader has a
step of zero and keeps its residue, and every step is zero when no block
closes.

On an ``sos`` beat every residue is cleared, and so are N_r, U_r, Pold_r and
v_r. An ``sos`` beat on ``deep_i`` on any cycle from D + 1 to D + 20 also
cancels the block that closed on cycle D, so every step of that block is zero
and the residues and noise values stay cleared. A block whose steps are on
``step_o`` on or before the cycle of the ``sos`` beat keeps them. The first block of the new sector starts from zero residues. The fields
``align_mu`` and ``glb.freeze.align`` in force for a beat are those of the
sector the beat belongs to. They are taken from ``cfg_i`` on cycle D of the
``sos`` beat and apply from that beat on. After reset every residue is zero,
the shift is 0, the freeze bit is clear and ``step_o`` is zero.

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

The steps of a block are on ``step_o`` on cycle D + 21 (TRACK_STEP_LAT) for
that one cycle, and ``step_o`` is zero on every other cycle. The table gives
the register stages, counted from the cycle D on which the closing beat is on
``deep_i``. Each reader forms one product of P_r and one of U'_r per cycle,
each over two stages.

=============  ================================================================
Cycle          Action
=============  ================================================================
D              Beat on ``deep_i`` and ``x_deep_i`` registered with its lane
               conditions, anchor, reader enables, the readers clean over
               the block and sector fields, flag history updated. The
               history of the previous beat is cleared if this is an
               ``sos`` beat
D + 1          Block counter, sample history updated, p_r(i) reduced to two
               carry-save rows and registered
D + 2          p_r(i) completed and added to the accumulators, R'_r(i)
               registered in a shift register of 16 lags per reader
D + 3 to 16    One lag i per cycle, from 1 to 14: R'_r(i), g_r(i) and g(i)
               registered
D + 4 to 17    R'_r(i) x g(i) and g_r(i) x g(i) formed in four parts each,
               with R'_r(i) and g_r(i) split at bit 8 and g(i) at bit 9
D + 5 to 18    Parts added into the two products
D + 6 to 19    Products added to P_r and U'_r
D + 20         Residue, sign, shift, clamp and gating, ``step_o``, Res_r,
               U_r, Pold_r, v_r and P_r - Pold_r registered
D + 21         Steps on ``step_o``, abs(P_r - Pold_r) registered, Q_r, W_r
               and the known flags updated
D + 22         New offsets on ``ofs_o``, abs(P_r - Pold_r) - N_r registered,
               products of the comparisons formed
D + 23         N_r updated, thresholds compared, 7/8 and 15/16 of the
               cross products formed
D + 24         Conditions of x_r registered, figures compared with the other
               readers' figures
D + 25         h_r of the next block registered, quality outputs of the block
               on their ports
=============  ================================================================

The stages of D + 1 and D + 2 are in ``urn_align_track_lags``, which the
tracking unit instantiates. It holds the block counter, the sample history,
the carry-save rows, the accumulators and the shift register of R'_r(i), and it
gives the tracking unit the three lowest lags of that register for every
reader.

The noise measure and the shift are formed once per block, so each of their
cycles holds one wide add. The shift stages run on every cycle, and 5 U_r and
3 U_r are registered from U_r a cycle ahead of the conditions. h_r holds its
final value from cycle D + 26, and the next block reads it on its own cycle
D + 20, at least 31 cycles later.

The sample power runs beside the correlations. On cycle D + 1 the squares of
the contributing lanes are formed, on D + 2 their sums over four lanes, on
D + 3 the block sums, on D + 4 the product M_r and the test of m against 64,
and on D + 5 and D + 6 the bit length of M_r and W'_r. The squares of R'_r(i)
follow the products of P_r one lag per cycle and give E_r on cycle D + 20,
where the shift of E_r is formed.

A front-end beat that the skew buffer takes with the new offsets has its
decisions on ``deep_i`` LAT_SKEW + LAT_INTERP + LAT_COMB + LAT_PDET_DEEP = 18
cycles later, so the loop delay from a block's closing beat to the first
decisions that see its step is 40 cycles. The next block has closed by then,
so the block after the next one is the first to see the step in full.

6.10.8 Step size
----------------

With R'_r about 1,000 at the peak of the response and a delay error of 0.1
bit, P_r is about 2 x 10^5, so a shift of 9 to 12 moves the offset by about an
eighth of its error per block. The shift was searched with the reference model
alone, using the ``make gen-tune`` program on the readback generator's default
channel: three readers at 0, 13.4 and 29.8 samples, two sectors of 8,192 data
bits and seeds 21 to 26. The tables give the RMS offset error of readers 1
and 2 against the anchor over the data phase, first with readers 1 and 2
drifting by +0.4 and -0.3 sample per 1,000 beats, then without drift. A small
shift adds noise, and a large one lags behind the drift.

.. table:: Offset error in bits RMS with drift

   ==========  ========  ========  ========  ========  ========  ========
   Rate        Shift 8   Shift 9   Shift 10  Shift 11  Shift 12  Shift 13
   ==========  ========  ========  ========  ========  ========  ========
   40% - 1%    0.016     0.020     0.036     0.063     0.103     0.143
   55%         0.032     0.020     0.023     0.039     0.068     0.109
   70%         0.045     0.039     0.021     0.027     0.047     0.080
   78%         0.053     0.048     0.029     0.025     0.041     0.072
   97% + 1%    0.066     0.063     0.055     0.028     0.037     0.064
   ==========  ========  ========  ========  ========  ========  ========

.. table:: Offset error in bits RMS without drift

   ==========  ========  ========  ========  ========  ========  ========
   Rate        Shift 8   Shift 9   Shift 10  Shift 11  Shift 12  Shift 13
   ==========  ========  ========  ========  ========  ========  ========
   40% - 1%    0.012     0.008     0.006     0.006     0.008     0.010
   55%         0.030     0.015     0.008     0.007     0.008     0.010
   70%         0.044     0.037     0.014     0.008     0.008     0.010
   78%         0.049     0.046     0.027     0.010     0.008     0.010
   97% + 1%    0.060     0.057     0.050     0.017     0.008     0.007
   ==========  ========  ========  ========  ========  ========  ========

The recommended ``align_mu`` per rate band is one step above the lowest
stable shift at the top of the band. A shift is counted unstable when the loop
cycles against the step clamp, with a spread of the error about its mean of
0.05 sample or more against 0.01 to 0.02 sample for a stable loop, which gives
the lowest stable shifts 9 at 55%, 10 at 78% and 11 at 97% plus 1%. Below 56%
a shift of 9 follows the drift better, but it raised the median output MSE gap
at 40% from 0.48 to 0.50 dB. At 97% plus 1% a shift of 12 halves the noise
without drift and lags further behind the drift, and with 11 a reader pair of
the ``dstep`` test wanders to 0.079 bit at 97% with a 5-tap target.

.. table:: Recommended align_mu

   ================  ========
   Rate band         align_mu
   ================  ========
   Below 56%         10
   56% to 79%        11
   79% and above     12
   ================  ========

6.10.9 Own-track quality
------------------------

Interference from an adjacent track passes into a reader's samples but not
into its correlation with the deep decisions, which are the bits of the own
track. The energy of the reader's bit response against its mean-square
sample is therefore a figure of its own-track quality. The figure is carried
across the sectors of a zone and ranks the readers for the acquisition of
the next sector (section 6.6.1).

The figures are formed in ``urn_align_qual``, which the tracking unit
instantiates. It takes the registered samples and lane flags of every beat,
the clean flags and E_r, which the tracking unit forms beside the slope
products, and it drives the quality outputs.

At the close of a block, with the closing beat on ``deep_i`` on cycle D, the
unit forms for every reader r the values of the table. The block's
contributing lanes and their count m are those of section 6.10.4.

==========  ======  ==============================================================
Value       Format  Definition
==========  ======  ==============================================================
X_r         u26     sum over the contributing lanes of the block of x_r[k]^2
M_r         u34     m x X_r
E_r         u35     sum over i = 1 to 14 of R'_r(i)^2
s_r         u5      max(0, b - 17), with b the bit length of M_r
W'_r        u17     M_r >> s_r when r is clean over the block and m >= 64, else 0
Q'_r        u20     min((E_r x 256) >> s_r, 2^20 - 1)
==========  ======  ==============================================================

Reader r is clean over the block when ``mask_i[r]`` was high and ``ta_i[r]``
low on each of the 64 cycles D - 63 to D. Cycles before the first clock edge
after reset count as cycles with ``mask_i`` low. The samples of a block's 31
beats left the front end between about 57 and 19 cycles before cycle D, so the
window covers them, and a reader that was in TA for a few beats (a beat with
``adc_i.valid`` low among them) loses only the blocks whose window holds them.
The flag of section 6.10.3, which lasts to the end of the sector, serves the
tracking anchor alone.

For a reader whose response and noise are stationary, Q'_r / W'_r is the part
of its sample power that the bits of its own track explain, raised by about
13 / m by the estimation noise of section 6.10.4. Each reader has a
figure Q_r (u20), a weight W_r (u17) and a flag k_r. A block with W'_r of at
least 2^16 updates them. When k_r is clear, Q_r takes Q'_r and W_r takes W'_r,
and otherwise

* Q_r takes Q_r + ((Q'_r - Q_r) >>> 3),
* W_r takes W_r + ((W'_r - W_r) >>> 3),

and k_r is set. The update is made on cycle D + 21 (section 6.10.7). An
``sos`` beat on ``deep_i`` on any cycle from D + 1 to D + 21 cancels it, as it
cancels the steps. An ``sos`` beat with ``cfg_i.load_preset`` set clears Q_r,
W_r and k_r of every reader, so the figures belong to the zone. After reset
they are zero. Any other ``sos`` beat leaves them, so they are carried across
the sectors of a zone.

On every cycle on which ``mask_i[r]`` is low, Q_r, W_r and k_r of reader r are
cleared and no update is made to them on that cycle. A reader that leaves the
live set, because the zone entry disables it or it is dead, therefore loses
its figure, and a reader that returns starts without one until a block update
gives it a new figure.

The outputs on cycle c are formed from Q_r, W_r and k_r as they stand on cycle
c - 3, by multiplication alone. With A[r][o] = Q_r W_o (u37) for every pair of
readers,

* ``qual_known_o[r]`` is k_r,
* ``qual_o[r]`` is set when k_r is set and 32 Q_r >= 24 W_r,
* ``qual_back_o[r]`` is set when k_r is set and 32 Q_r >= 30 W_r,
* ``qual_better_o[r][o]`` is set when k_r and k_o are set and
  A[r][o] > A[o][r], so it is clear on a tie,
* ``qual_near_o[r][o]`` is set when k_r and k_o are set and
  A[r][o] >= A[o][r] - (A[o][r] >> 3),
* ``qual_nearer_o[r][o]`` is set when k_r and k_o are set and
  A[r][o] >= A[o][r] - (A[o][r] >> 4).

The three pairwise outputs are clear for o = r. The comparisons with the other
readers take one stage more than the thresholds, and all outputs wait for
them.

The outputs keep the thresholds and the comparisons apart. The alignment
estimator combines them at each sector start for the readers that are live on
the sector's first cycle (section 6.6.1), because a reader that a zone entry
drops on that cycle loses its figure only on the next one and leaves the
outputs three cycles later. A live reader is therefore not qualified when its
figure lies below 7/8 of the figure of another live reader with a figure, and
not at the hand-back level below 15/16 of it.

The absolute thresholds come from the reference model on the readback
generator's channel, with 100 sectors in zones of 20 and 2,000 data bits each.
The table gives the range of Q_r / W_r at sector starts with a figure known,
by the reader's signal-to-interference.

==========================  =============  =============  =============  =============
Channel                     No interferer  10 dB          5 dB           0 dB
==========================  =============  =============  =============  =============
70%, SIR 10 / 0 / 10 dB                    0.77 to 1.01                  0.45 to 0.60
70%, SIR none / 5 / 0 dB    0.97 to 1.09                  0.74 to 0.85   0.54 to 0.62
40%, SIR none / 5 / 0 dB    1.05 to 1.19                  0.82 to 0.94   0.59 to 0.72
==========================  =============  =============  =============  =============

The qualification threshold of 24/32 (0.75) lies above every 0 dB figure. The
figures of all readers move together with the errors of the deep decisions
and fall with the rate, so no absolute threshold separates a reader at 5 dB
from every clean one. At 97% + 1% with every reader clean, reader 2 of the
channel of ``make gen-sir`` (side tracks of 0.22 and 0.04 of the pulse peak)
ranges from 0.894 to 1.021 and lies below the hand-back level at 30 of 288
sector starts, while reader 1 at 5 dB reaches 0.880 in the same program. The
ratio of a reader's figure to the largest figure of the same sector start is
far steadier. The table gives its range over the sector starts with every
figure known in the cases of ``make gen-sir`` (``SIR_SECTORS=300``), read
from the model's figures. The clean row takes every reader without an
interferer of its own, so it includes the reader with the adjacent-track
preamble.

=========================  =========  ==============  ==============  ==============
Reader                     Build      40%             70%             97% + 1%
=========================  =========  ==============  ==============  ==============
Clean, least ratio         urn_tdmr3  0.936           0.936           0.904
Clean, least ratio         urn_tdmr2  0.967           0.970           0.934
Reader 1 at 5 dB           urn_tdmr3  0.750 to 0.836  0.743 to 0.795  0.759 to 0.801
Reader 1 at 5 dB           urn_tdmr2  0.749 to 0.841  0.742 to 0.787  0.754 to 0.798
Reader 1 at 0 dB           urn_tdmr3  0.509 to 0.615  0.487 to 0.566  0.481 to 0.568
=========================  =========  ==============  ==============  ==============

The limit of 7/8 (0.875) lies 0.029 below the least clean ratio and 0.034
above the largest ratio of a reader at 5 dB, so such a reader leaves the
frequency sum and the corrections, and an anchor at 5 dB is handed over
(section 6.6). In the same runs a figure moved by 0.022 to 0.024 on average
from one sector start to the next, and the ratio by 0.002 to 0.005, because
decision errors lower every reader's figure alike. The hand-back limit of
15/16 keeps a home that has just fallen below 7/8 of the others from taking
the zone back a few sectors later. A clean reader that is not at the
hand-back level is handed nothing, because with every reader clean no home
is ever away.

6.10.10 Synthesis and verification
----------------------------------

The tracking unit was synthesized alone with three readers at the slow corner
for the 1,739 ps clock (``make syn-unit UNIT=urn_align_track``). The table
gives the results as estimated by synthesis before layout.

==================  ============================================
Measure             urn_align_track
==================  ============================================
Cells               50,563
Registers           8,321
Slack at 1,739 ps   +42 ps
Slack for speed     592 ps, estimated without loads
Worst path          Pold_r to the change P_r - Pold_r of the noise measure
==================  ============================================

Synthesis spends spare time on area, so the slack at the target clock stays
small. The own-track quality adds about 15,000 cells and 2,000 registers. The
products of P_r and U'_r are formed from four narrow parts each and added in
the next stage, so no multiplier lies on a path of its own stage with an
adder. The table gives the present sources. Spreading the noise measure and
the shift over the cycles of section 6.10.7 alone, on the unit without the
own-track quality, gave 32,236 cells, 5,653 registers and +29 ps
at 1,739 ps, where the noise measure had missed the clock by 145 ps in the
synthesis of the whole design. The unit with both changes gave 47,618 cells,
7,594 registers and +22 ps at 1,739 ps, and the comparison of each figure
with the others' (section 6.10.9) added about 2,300 cells and 700 registers.
The unit gave the same cells, registers and slack before and after the
quality measure moved into ``urn_align_qual``, and again after the lag
correlations moved into ``urn_align_track_lags``. The flag history of the lags
(section 6.10.2) added 217 cells and 15 registers against the same run on the
sources before it (50,259 cells, 8,305 registers, +48 ps). The lane limit of
section 6.10.4 added 87 cells and one register against the sources before it
(50,476 cells, 8,320 registers, +35 ps, with the latest path from the lane
count of the block to the product M_r).

The unit test (``dv/unit/track``, ``make test-unit-track``) compares
``step_o``, ``anchor_o`` and the quality outputs with a C model written from
this section on every cycle, and closes the loop in the testbench on a channel
with a Lorentzian transition response and on one with an erf transition
response. With seed 1 it runs 120,957 cycles with 3,491 step cycles, and the
outputs equal the model on every cycle. On both channels readers with delay
errors of +0.3 and -0.25 sample move by -811 and +913 offset LSBs (erf) and by
-993 and +1,040 (Lorentzian) in their first 400 beats, which confirms the
negative sign of section 6.10.5, and the delay errors settle within 0.0033
sample mean and 0.0079 sample RMS in every run of the test. A reader with six
times the noise of the others takes the noise shift in 131 blocks, the other
readers in none, and settles within 0.0066 sample mean and 0.0087 sample RMS.
That reader is ranked below the other two by ``qual_better_o`` and lies above
the threshold, but with its figure below 7/8 of theirs (``qual_near_o``) it is
not qualified by the rule of section 6.6.1. A preset load clears every figure, 200 beats later every
reader is measured, and 1,000 beats after that every reader is qualified.
After a preset load and a TA of one beat on reader 1, that reader has a figure
again 200 beats later. A masked reader loses its figure, the other two stay
qualified, and 200 beats after its return it is measured and 1,000 beats
later qualified again. The qualification waits for about 30 blocks because
two readers at equal noise can differ by more than 1/8 on a figure of a few
blocks. Reader 2 is then masked for five beats, which clears its figure, and
every lane is flagged for three blocks and up to ten beats before a block
closes, so that block keeps 38 lanes. Reader 2 is clean over it and would
have a W'_r of at least 2^16, but it takes no figure from the block, and the
next block (198 lanes) gives it one. An ``sos`` beat on
cycle D + 1, D + 10 or D + 20 cancels the block's step.

In one sector reader 2 reads zero over bursts of 4 samples every 64, and each
burst is flagged over the 11 samples after it as by a combiner with 8 active
taps. Lags 12 to 15 of 3,196 clear lanes reach a zeroed sample, the flag
history keeps them out, and both readers hold within 0.0033 sample mean and
0.0044 sample RMS with seed 1. The sector starts after fully flagged beats, so
a flag history that an ``sos`` beat does not clear changes the steps.

A combiner flags at least the reach of its taps after an erased sample, so
the case with erased lanes starts a run of 11 flagged lanes on 5% of the
beats, and the reader started 0.25 sample off settles within the bounds of
the other cases. Flags on lone lanes scattered at random, which a combiner
does not give, let only about 44% of the lanes count at 5%, and there the
reader was still 0.033 sample off on average over beats 4,000 to 8,000.
