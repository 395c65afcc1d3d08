==================================
4 Skew buffer and interpolator
==================================

Each reader's delay d (in samples) is applied in two parts. The skew buffer
(``urn_skew``, one per reader) delays the reader's front-end samples by the
integer s = ceil(d), reads a window of 30 samples around the beat and forms the
Farrow sub-filter outputs of that window at every base position. The
interpolator (``urn_interp``) adds the complement c = s - d, which lies in
[0, 1), to the common timing phase of every baud instant, selects the
sub-filter outputs of the resulting position and evaluates the cubic. The
position interpolated is therefore the common phase minus d. The integer and
the complement travel with the beat they belong to, so a change of d that moves
s takes effect in both places on the same beat, and an offset tracks across an
integer sample boundary without a step.

The sub-filters do not depend on the timing phase. They are formed in the skew
buffer before the NCO result arrives, which keeps them off the timing loop.

4.1 Skew buffer
===============

The table lists the ports of ``urn_skew``. The output is registered.

=======  ====  ===============  ======================================================
Port     Dir   Type             Meaning
=======  ====  ===============  ======================================================
fe_i     in    urn_fe_beat_t    Front-end beat, eight samples and erase flag
ofs_i    in    ofs_t            Reader offset d for this beat, s19 Q7.12
win_o    out   urn_win_t        Sub-filter outputs, complement and erase of the beat
=======  ====  ===============  ======================================================

The output structure ``urn_win_t`` holds ``erase``, ``comp`` (u12) and
``v[base][k]``, the outputs v_k of sub-filter k at base position base - 2
(section 4.2.2), each s16 with 5 fractional bits.

Beats on ``fe_i`` are numbered b = 0, 1, 2 and so on, beat 0 being the beat
sampled on the first rising clock edge after reset is released. With the reset
synchronizer of section 1.6 that is the third rising edge after ``rst_ni``
rises, the same edge on which the input registers capture beat 0 of the
reader ports. Beat 0 of the ports therefore reaches the skew buffer as beat
LAT_IN + LAT_FE = 6, and beats 0 to 5 hold what the front end outputs in its
first cycles after reset (section 3). Lane l of beat b is front-end sample
number 8b + l. The buffer stores X[8b + l], which is the
sample value, or zero when the beat's ``erase`` is set. Every sample number
below zero reads as zero, so nothing written before reset is ever seen.

The offset ``ofs_i`` is an integer D in units of 2^-12 sample (d = D / 4096).
The read shift and the complement are

* s = ceil(d) = (D + 4095) >>> 12, clamped to the range -2 to 52,
* comp = (-D) mod 4096, an unsigned 12-bit fraction (c = comp / 4096).

The complement is formed from the unclamped offset. The valid offset range is
-3 < d <= 52, inside which the clamp never acts.

Window sample j (0 to 29) of beat b holds

   w[j] = X[8b - 24 + j - s]

Window sample j sits at position P = j - 11 relative to the beat
(WIN_FIRST = -11, WIN_LEN = 30), so the window holds X[8b + P - 13 - s] at
position P. The skew buffer therefore adds a base delay of SKEW_BASE = 13
samples to every reader on top of its offset. The base delay lets the newest
window sample come from beat b itself at s = -2 and so gives the look-ahead of
11 samples beyond the beat that the interpolator needs. It equals
WIN_FIRST + WIN_LEN - 8 + 2, the window's last position less the beat's last
lane less the smallest shift.

The window's erase flag is the OR of the ``erase`` flags of every beat that
holds at least one of the 30 sample numbers 8b - 24 - s to 8b + 5 - s. Beats
before beat 0 count as not erased. Depending on s, the window touches four or
five beats.

The sub-filter outputs of the window of beat b, with the complement and erase
flag formed from ``ofs_i`` and the beats up to b, leave ``win_o`` LAT_SKEW = 4
cycles after beat b is on ``fe_i``. The buffer holds 11 beats (88 samples) in
flops, which are exactly the beats from the oldest sample of a window at
s = 52 (8b - 76) to the newest at s = -2 (8b + 7).

The table gives the pipeline of the skew buffer.

=====  ==========================================================================
Cycle  Action
=====  ==========================================================================
0      Beat b written to the buffer. s, comp and the buffer rows are chosen from
       ``ofs_i`` and registered.
1      Five consecutive beats are read and shifted by (s + 24) mod 8 to form the
       window. The pair sums and differences of every base position (section
       4.2.2), comp and the erase flag are registered.
2      The signed digits of each sub-filter are reduced to a sum word and a
       carry word, which are registered.
3      The two words of each sub-filter are added and rounded, and the
       sub-filter outputs are registered on ``win_o`` with comp and the erase
       flag.
=====  ==========================================================================

The twenty-tap sub-filters take three cycles. Formed in one, they left no room
for the wires of the whole design. The pair sums and differences are
registered in place of the window. In cycle 2 each signed digit of a
sub-filter is one word, shifted from its pair sum or difference, and a negative
digit enters as the complement of that word. The words are reduced by 3:2
compressors modulo 2^22 to two words, so the cycle holds no carry-propagate
add, and the final add and rounding are left for the last cycle. The rounding
constant and the +1 of every complement form one further word. The sum of the
two words modulo 2^22 is acc_k, which never leaves s22.

4.2 Interpolator
================

The table lists the ports of ``urn_interp``. All outputs are registered.

=========  ====  ========================================  =======================================
Port       Dir   Type                                      Meaning
=========  ====  ========================================  =======================================
win_i      in    urn_win_t [reader]                        Sub-filter outputs of each reader
mark_i     in    urn_mark_t                                Sector marker of this beat
nco_i      in    urn_nco_beat_t                            Count n and lane positions of this beat
ctl_o      out   urn_baud_ctl_t                            Marker and n, delayed
sample_o   out   interp_sample_t [reader][lane]            Interpolated samples, s10 Q8.2
erase_o    out   logic [reader]                            Window erase flag, delayed
=========  ====  ========================================  =======================================

The inputs of one cycle form one beat. The sub-filter outputs of every reader,
the NCO positions and the marker of a beat meet at the input on the same cycle,
and the outputs of that beat leave LAT_INTERP = 4 cycles later. ``ctl_o.mark``,
``ctl_o.n`` and ``erase_o`` are the inputs of the beat passed through unchanged.

Lane positions ``nco_i.pos[k]`` are s17 Q5.12 sample positions relative to the
beat, on the same scale as the window positions P of section 4.1. Timing
recovery keeps them in [-2, 8). A negative position is an instant carried over
from the previous beat (section 5), and the window covers it.

4.2.1 Position and fraction
---------------------------

For every reader r and every lane k below n, with integers in units of 2^-12:

* p = pos[k] + comp_r, s18,
* i = clamp(p >>> 12, -2, 8), the base position,
* mu = p mod 4096, the fraction (0 to 4095),
* m = mu - 2048, the centred fraction, s12 (-2048 to 2047).

With positions in [-2, 8) and comp in [0, 4096), p lies in [-2, 9) samples and
the clamp never acts. The interpolated point is base position i plus
mu / 4096 samples, that is, i + 1/2 + m / 4096.

4.2.2 Sub-filters
-----------------

Each sub-filter has twenty taps, the samples at positions i - 9 to i + 10.
They are used in ten pairs q = 0 to 9, the sample at position i + 1 + q and its
mirror at i - q. In window samples (position P is window sample P + 11):

* A_q = w[i + 12 + q],
* B_q = w[i + 11 - q],
* sum_q = A_q + B_q and diff_q = A_q - B_q, both s9.

Sub-filters 0 and 2 are symmetric and use the sums. Sub-filters 1 and 3 are
antisymmetric and use the differences. With C[k][q] the coefficients of
section 4.3 (s12, 10 fractional bits):

* acc_k = sum over q of C[k][q] x sum_q for k = 0 and 2,
* acc_k = sum over q of C[k][q] x diff_q for k = 1 and 3,
* v_k = (acc_k + 16) >>> 5, s16 with 5 fractional bits.

The skew buffer forms the sub-filter outputs for every base position -2 to 8,
independent of the NCO, and in the first stage of the interpolator each lane
selects the four outputs of its base position i. The worst-case magnitudes
(321, 388, 798 and 535 input LSB for v_0 to v_3) fit s16, and acc_k stays
within s22, so no value saturates.

4.2.3 Cubic in Estrin form
--------------------------

The polynomial y = (v_0 + v_1 m) + m^2 (v_2 + v_3 m) is evaluated over three
stages. The table gives each value, its format and the cycle (counted from the
input) at whose end it is registered.

=====  =====  ======================================================  =================
Value  Cycle  Definition                                              Format
=====  =====  ======================================================  =================
v_k    0      ``win_i.v`` of the selected base position                s16, 5 frac. bits
m      0      mu - 2048                                               s12, 12 frac. bits
m2     1      (m x m + 2048) >>> 12                                   u11, 12 frac. bits
a      2      (v_0 x 4096 + v_1 x m + 2048) >>> 12                    s16, 5 frac. bits
b      2      (v_2 x 4096 + v_3 x m + 2048) >>> 12                    s16, 5 frac. bits
y      3      a x 4096 + m2 x b                                       s29, 17 frac. bits
out    3      sat((y + 16384) >>> 15, -512, 511)                      s10, 2 frac. bits
=====  =====  ======================================================  =================

Every shift is arithmetic, so each rounding is to nearest with ties toward plus
infinity. ``sample_o[r][k]`` is ``out`` for lane k below n and zero for every
lane at or above n. The interpolated sample is in units of a quarter of a
front-end LSB, and it saturates to -512 and 511, that is, -128 and 127.75
front-end LSB.

Every product is kept in carry-save form up to one carry-propagate add per
stage. In cycle 1 the rows of v_1 x m and v_3 x m, one per bit of m with the
sign row complemented, are reduced with v x 4096 and the rounding constant to
a sum and a carry word, which are registered. Cycle 2 adds each pair and
rounds it to a and b, and reduces the eleven rows of m2 x b to two words.
Cycle 3 reduces those two words with a x 4096 and the rounding constant, adds
them and saturates. All sums are taken modulo 2^30, so the result equals the
table.

4.3 Coefficients
================

The table gives C[k][q] in units of 2^-10. Coefficients are s12. Every constant
product is built from the canonical signed digits of its coefficient, at most
five digits each and 120 in all.

=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
k      q = 0  q = 1  q = 2  q = 3  q = 4  q = 5  q = 6  q = 7  q = 8  q = 9
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
0      652    -211   126    -85    65     -48    37     -28    17     -13
1      1298   -140   49     -25    14     -10    6      -4     2      -2
2      -571   867    -526   355    -271   201    -155   118    -73    55
3      -1107  570    -202   102    -59    39     -25    18     -9     7
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

The coefficients of sub-filter 0 sum to 512, so the response at DC is exactly
one, and those of sub-filter 2 sum to zero.

The coefficients are the least-squares solution over the centred fraction
m / 4096 in [-1/2, 1/2) and the band from 0 to half the sample rate, at the
highest rate (97% plus 1% of the sample rate). The error at each frequency is
weighted as it counts after the equalizer. The readback is random NRZ through
a Lorentzian transition response with PW50 of 0.8, 1.0 and 1.2 bit and the
eighth-order Butterworth low-pass ahead of the ADC (-3 dB at 0.37 of the sample
rate), folded about the sample rate. The equalizer is the MMSE filter of three
readers to the best monic three-tap target, with the electronic noise of the
accuracy tests (0.8 LSB RMS ahead of the low-pass, on an 18 LSB transition) and
the ADC rounding. The weight is the target's power response times
(SNR / (1 + SNR))^2, so the band edge, where the low-pass leaves little signal
above the noise, counts little. A floor of 10^-4 of the peak is added, and the
response at DC is held at one by a heavily weighted point. The coefficients
are produced by ``scripts/farrow_design.py``, which writes the constant
package ``urn_farrow_coef_pkg``.

Twenty taps is the shortest length that meets the accuracy of section 4.4 at
every reader skew. Designed with the same weight and measured as in
section 4.4, eighteen taps leave the error 19.4 to 20.8 dB below the MMSE
error and sixteen taps 17.9 to 19.3 dB. Ten or eleven coefficient fraction
bits give the same error, so the coefficients keep ten.

4.4 Accuracy
============

The interpolation error is measured by ``make test-gen-interp`` on the
accuracy tests' channel at 97% plus 1% of the sample rate (PW50 of 1.0 bit,
the analog filter of the readback generator, three readers at five sets of
skews). The bit-exact interpolator of sections 4.1 to 4.3 and a
double-precision interpolation of the same front-end samples are taken at
every reader's bit instants, and their difference is passed through the ideal
combiner that the generator solves on the ideal samples. The table gives the
error of the noiseless input against the signal and, through the combiner,
against the MMSE error of -15.35 dB, which must be at least 20 dB larger, and
the rise of the MMSE error when the combiner is solved on the interpolated
samples instead, which must stay below 0.043 dB.

=================  ===============  ====================  ==============
Skews (samples)    Below signal     Below MMSE error      MMSE rise
=================  ===============  ====================  ==============
0, 0, 0            39.6 dB          20.7 dB               0.018 dB
0, 6.3, 12.7       39.6 dB          21.4 dB               -0.003 dB
0, 18.4, 35.1      39.5 dB          21.6 dB               0.000 dB
0, 31.6, 9.2       39.6 dB          22.0 dB               -0.011 dB
0, 47.5, 24.8      39.6 dB          22.1 dB               0.003 dB
=================  ===============  ====================  ==============

The next table gives the largest error on a single tone over the fraction,
computed by ``scripts/farrow_design.py`` for the quantized coefficients.

=====================  ========
Tone (cycle/sample)    Error
=====================  ========
0 (DC)                 none
0.1                    -38 dB
0.245 (preamble)       -42 dB
0.3                    -37 dB
0.35                   -36 dB
0.4                    -30 dB
0.45                   -25 dB
=====================  ========

4.5 Negative positions
======================

A beat can carry at most eight baud lanes. When a ninth instant of a beat would
still fall below position 8, timing recovery leaves it for the next beat as a
negative phase (section 5), so lane 0 of the next beat can sit at a position
down to -2. The lowest base position is therefore -2, whose taps reach window
position -11 (WIN_FIRST), and the highest lane position with the largest
complement is just under 9, whose taps reach window position 18. The 30-sample
window covers both ends, no instant is lost, and the unit test drives positions
from -2 to 8 - 2^-12 with complements of 0 and 4095.

4.6 Implementation
==================

The table gives the results of synthesis of each module alone at the slow
corner with the 575 MHz clock (1,739 ps period) and the project constraints,
which give every input 40% of the period.

==============  ===========  ==========  ==========  =======  ==========  ==================================
Module          Instances    Cells       Registers   Slack    Margin      Latest path
==============  ===========  ==========  ==========  =======  ==========  ==================================
urn_skew        per reader   39,980      5,008       +5 ps    > 200 ps    window rows to pair difference
urn_interp      1 (3 rdr)    61,281      6,933       +7 ps    > 200 ps    window input to base select
==============  ===========  ==========  ==========  =======  ==========  ==================================

The figures were measured by ``make syn-unit`` (``UNIT=urn_skew`` and
``UNIT=urn_interp``). Synthesis trades spare time for area, so the slack it
reports stays small whatever the logic depth. The margin is measured by the
same target with the clock shortened by 200 ps in a copy of the constraints,
the port delays kept at 40% of 1,739 ps (for urn_interp ``make syn-stages
UNIT=urn_interp PERIOD=1539``). Both modules met that clock. The
three-reader build holds three skew buffers, about 120,000 cells, and one
interpolator. The sub-filters of the twenty-tap table take most of the skew
buffer, and its registered pair sums and carry-save words most of its
registers. The carry-save words cost about 8,000 cells per reader over two
partial sums added in cycle 2, whose carry-propagate adds left that cycle
204 ps short in the whole design.

Each lane of the interpolator holds three copies of m, one beside each
product of stage 2, and the output range is tested on the bits of y above the
output's sign, so stage 4 holds no compare. The carry-save words of stages 2
and 3 take the interpolator from 3,722 to 6,933 registers. Section 5.10 gives
the slack of each stage.

4.7 Verification
================

The unit test (``dv/unit/interp``) drives three skew buffers and the
interpolator together, with the flops of the interpolator starting from a
random state. The source of each reader is
a sum of six tones with known amplitude, frequency and phase, rounded to
front-end samples. Every valid lane of every beat is checked three times.

* Bit for bit against an integer model of the rules of sections 4.1 and 4.2,
  written in the C part of the testbench. One differing lane fails the test.
* Against a double-precision Farrow interpolator on the same front-end samples,
  with the coefficients of section 4.3 and the exact fraction. The C part holds
  its own copy of the table of section 4.3, and the test fails when the
  design's table differs from it. The error bound
  is 0.26 LSB. The roundings of v, a, b and the output and the rounding of m2
  times the largest b add up to 0.254 LSB.
* Against the source itself at the instant the lane stands for, when the
  window holds no erased or pre-reset sample. The bound is the sum of the
  filter's largest error on each tone over the fraction, half an LSB times the
  largest sum of the tap magnitudes (input rounding), and the 0.26 LSB above.

Two statistics of the error against the double-precision interpolator catch
a rounding that has turned into a floor, which the bound above cannot see.

* The mean must stay within 0.004 LSB of zero. A floor in place of the rounding
  of v moves it by about 0.015 LSB.
* The regression of the error on b estimates the mean rounding error of m2. It
  must stay within 0.2 x 2^-12 of zero. Rounding to nearest gave -0.047 x 2^-12
  in the run of the table below, because squares are not uniform modulo 4096,
  and a floor gives -0.49 x 2^-12.

Lanes at or above n must be zero, and the marker, n and erase flag must match
the inputs of the beat four cycles earlier and the beats the window touches.
The test runs every lane count 0 to 8, corner positions (-2, -2 + 2^-12, whole
samples, fractions just under one, 8 - 2^-12), corner offsets (complement 0, 1
and 4095, offsets just above -3 and at 52), offsets ramping across integer
boundaries in both directions while a smooth source runs, an NCO that carries
negative phases, erased beats, saturating inputs, and a reset in mid-traffic.

The table gives the results of the test with seed 1. Seeds 2 to 8 also pass.

=============================================  ==============================
Result                                         Value
=============================================  ==============================
Lanes checked, against the source              151,614, 140,712
Lanes differing from the integer model         0
Worst error against the Farrow reference       0.160 LSB (bound 0.26)
Mean and RMS error against the reference       0.0009 LSB, 0.072 LSB
Error against the source, tones to 0.35        -37.6 dB
Error against the source, tones to 0.45        -35.8 dB
Integer crossings of the ramping offsets       77, worst error near one 1.48 LSB
Smallest margin to the source bound            0.88 LSB
=============================================  ==============================
