==================================
4 Skew buffer and interpolator
==================================

Each reader's delay d (in samples) is applied in two parts. The skew buffer
(``urn_skew``, one per reader) delays the reader's front-end samples by the
integer s = ceil(d), reads a window of 18 samples around the beat and forms the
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

Window sample j (0 to 17) of beat b holds

   w[j] = X[8b - 12 + j - s]

Window sample j sits at position P = j - 5 relative to the beat (WIN_FIRST = -5),
so the window holds X[8b + P - 7 - s] at position P. The skew buffer therefore
adds a base delay of 7 samples to every reader on top of its offset. The base
delay lets the newest window sample come from beat b itself at s = -2 and so
gives the look-ahead of 5 samples beyond the beat that the interpolator needs.

The window's erase flag is the OR of the ``erase`` flags of every beat that
holds at least one of the 18 sample numbers 8b - 12 - s to 8b + 5 - s. Beats
before beat 0 count as not erased. Depending on s, the window touches two or
three beats.

The sub-filter outputs of the window of beat b, with the complement and erase
flag formed from ``ofs_i`` and the beats up to b, leave ``win_o`` LAT_SKEW = 2
cycles after beat b is on ``fe_i``. The buffer holds 9 beats (72 samples) in
flops, which is exactly the span from the oldest sample of a window at s = 52
to the newest at s = -2.

The table gives the pipeline of the skew buffer.

=====  ==========================================================================
Cycle  Action
=====  ==========================================================================
0      Beat b written to the buffer. s, comp and the buffer rows are chosen from
       ``ofs_i`` and registered.
1      Four consecutive beats are read and shifted by (s + 12) mod 8 to form the
       window. The sub-filter outputs of the window, comp and the erase flag
       are registered on ``win_o``.
=====  ==========================================================================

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
and the outputs of that beat leave LAT_INTERP = 3 cycles later. ``ctl_o.mark``,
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

Each sub-filter has eight taps, the samples at positions i - 3 to i + 4. They
are used in four pairs q = 0 to 3, the sample at position i + 1 + q and its
mirror at i - q. In window samples (position P is window sample P + 5):

* A_q = w[i + 6 + q],
* B_q = w[i + 5 - q],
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
(236, 362, 445 and 428 input LSB for v_0 to v_3) fit s16, so no value
saturates.

4.2.3 Cubic in Estrin form
--------------------------

The polynomial y = (v_0 + v_1 m) + m^2 (v_2 + v_3 m) is evaluated over two
stages. The table gives each value, its format and the cycle (counted from the
input) at whose end it is registered.

=====  =====  ======================================================  =================
Value  Cycle  Definition                                              Format
=====  =====  ======================================================  =================
v_k    0      ``win_i.v`` of the selected base position                s16, 5 frac. bits
m      0      mu - 2048                                               s12, 12 frac. bits
a      1      (v_0 x 4096 + v_1 x m + 2048) >>> 12                    s16, 5 frac. bits
b      1      (v_2 x 4096 + v_3 x m + 2048) >>> 12                    s16, 5 frac. bits
m2     1      (m x m + 2048) >>> 12                                   u11, 12 frac. bits
y      2      a x 4096 + m2 x b                                       s29, 17 frac. bits
out    2      sat((y + 16384) >>> 15, -512, 511)                      s10, 2 frac. bits
=====  =====  ======================================================  =================

Every shift is arithmetic, so each rounding is to nearest with ties toward plus
infinity. ``sample_o[r][k]`` is ``out`` for lane k below n and zero for every
lane at or above n. The interpolated sample is in units of a quarter of a
front-end LSB, and it saturates to -512 and 511, that is, -128 and 127.75
front-end LSB.

4.3 Coefficients
================

The table gives C[k][q] in units of 2^-10. Coefficients are s12. Every constant
product is built from the canonical signed digits of its coefficient, at most
four digits each and 46 in all.

=====  ======  ======  ======  ======
k      q = 0   q = 1   q = 2   q = 3
=====  ======  ======  ======  ======
0      644     -185    84      -32
1      1280    -124    33      -10
2      -537    759     -351    134
3      -1036   501     -133    40
=====  ======  ======  ======  ======

The coefficients are the least-squares solution over the centred fraction
m / 4096 in [-1/2, 1/2) and the band 0 to 0.4898 cycle per sample (half the baud
rate at 97% plus 1%). The weight is the sum of the spectra of a random NRZ
sequence through a Lorentzian transition response with PW50 of 0.8 and 1.0
bit, multiplied by the power response of (1 + D) at that baud rate, plus a
floor of 10^-3 of the peak, and the response at DC is held at one by a heavily
weighted point. The (1 + D) factor makes the error count as it does after an
equalizer to a partial-response target with a null at half the baud rate. They
are produced by ``scripts/farrow_design.py``, which writes the constant package
``urn_farrow_coef_pkg``.

4.4 Accuracy
============

The table gives the interpolation error of the quantized coefficients at 97%
plus 1% of the sample rate, in dB below signal power. The signal is random NRZ
through a Lorentzian transition response, band-limited to half the baud rate by
an ideal low-pass filter, and the fraction is uniform. The second column weights
signal and error by (1 + D), which shows the part of the error left after an
equalizer to a target with a null at half the baud rate. These figures are
computed in the frequency domain by the generator and exclude the fixed-point
rounding of section 4.2, which adds noise about 55 dB below the signal.

===========  =================  ======================
PW50         Error at output    Error after (1 + D)
===========  =================  ======================
0.8 bit      -16.7 dB           -31.4 dB
1.0 bit      -17.8 dB           -32.4 dB
===========  =================  ======================

Almost all of the error at the output lies between 0.4 and 0.49 cycle per
sample. The next table gives the largest error on a single tone over the
fraction.

=====================  ========
Tone (cycle/sample)    Error
=====================  ========
0 (DC)                 -54 dB
0.1                    -34 dB
0.245 (preamble)       -35 dB
0.3                    -33 dB
0.35                   -29 dB
0.4                    -20 dB
0.45                   -7 dB
=====================  ========

Against a weight by the readback spectrum alone, the (1 + D) factor costs
about 1.3 dB of output error and gains 5 to 6 dB after (1 + D) and a much
smaller error below 0.35 cycle per sample. No eight-tap interpolator does well between 0.45 and 0.49 cycle
per sample. With the readback weight alone, six taps give 1.7 dB more output
error and sixteen taps 5 dB less, so the sub-filter length is not what limits
the accuracy near 97%. Whether the error is 10 dB below the MMSE error of the
accuracy tests is to be judged with the accuracy test at the 97% zone.

4.5 Negative positions
======================

A beat can carry at most eight baud lanes. When a ninth instant of a beat would
still fall below position 8, timing recovery leaves it for the next beat as a
negative phase (section 5), so lane 0 of the next beat can sit at a position
down to -2. The lowest base position is therefore -2, whose taps reach window
position -5 (WIN_FIRST), and the highest lane position with the largest
complement is just under 9, whose taps reach window position 12. The 18-sample
window covers both ends, no instant is lost, and the unit test drives positions
from -2 to 8 - 2^-12 with complements of 0 and 4095.

4.6 Implementation
==================

The table gives the results of synthesis of each module alone at the slow
corner with the 575 MHz clock (1,739 ps period) and the project constraints,
which give every input 40% of the period.

==============  ===========  ==========  =============  ==============================
Module          Instances    Cells       Slack          Latest path
==============  ===========  ==========  =============  ==============================
urn_skew        per reader   14,821      +6 ps          row select to sub-filter output
urn_interp      1 (3 rdr)    41,244      +39 ps         m register to b register
==============  ===========  ==========  =============  ==============================

Synthesis trades spare time for area, so the small slack figures do not mean
that the paths are at their limit. Its estimate for a build for speed is about
500 ps to spare in both modules. The three-reader build holds three skew
buffers, about 44,500 cells, and one interpolator.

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
  with the coefficients of section 4.3 and the exact fraction. The error bound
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
  must stay within 0.2 x 2^-12 of zero. Rounding to nearest gives +0.007 x 2^-12,
  because squares are not uniform modulo 4096, and a floor gives -0.49 x 2^-12.

Lanes at or above n must be zero, and the marker, n and erase flag must match
the inputs of the beat three cycles earlier and the beats the window touches.
The test runs every lane count 0 to 8, corner positions (-2, -2 + 2^-12, whole
samples, fractions just under one, 8 - 2^-12), corner offsets (complement 0, 1
and 4095, offsets just above -3 and at 52), offsets ramping across integer
boundaries in both directions while a smooth source runs, an NCO that carries
negative phases, erased beats, saturating inputs, and a reset in mid-traffic.

The table gives the results of the test with seed 1. Seeds 2 to 8 also pass.

=============================================  ==============================
Result                                         Value
=============================================  ==============================
Lanes checked, against the source              151,644, 142,730
Lanes differing from the integer model         0
Worst error against the Farrow reference       0.166 LSB (bound 0.26)
Mean and RMS error against the reference       0.0006 LSB, 0.072 LSB
Error against the source, tones to 0.35        -36.3 dB
Error against the source, tones to 0.45        -27.4 dB
Integer crossings of the ramping offsets       77, worst error near one 1.78 LSB
Smallest margin to the source bound            0.51 LSB
=============================================  ==============================
