=============
7 Combiner
=============

The combiner (``urn_comb``) filters each reader's compacted baud stream with a
16-tap FIR branch and sums the branches into one combined stream. The
coefficients come from the adaptation engine (section 8). A beat leaves exactly
LAT_COMB = 3 cycles after it entered, with its control word (marker and count
n) unchanged.

7.1 Ports
=========

The table lists the ports. All outputs are registered.

============  ====  ==================================  ============================================
Port          Dir   Type                                Meaning
============  ====  ==================================  ============================================
cfg_i         in    urn_sector_cfg_t                    Active configuration (``fir_taps``)
ctl_i         in    urn_baud_ctl_t                      Marker and count n of the beat
sample_i      in    interp_sample_t [reader][lane]      Interpolated samples, lanes 0 to n-1 valid
erase_i       in    logic [reader]                      Reader's beat is erased
mask_i        in    logic [reader]                      Reader enabled and not dead (live)
coef_i        in    coef_t [reader][tap]                Live coefficients
scale_i       in    share_scale_t [subset]              Erased-lane scale per set of feeding readers
scale_mask_i  in    logic [reader]                      Live set that ``scale_i`` was formed for
comb_o        out   urn_comb_beat_t                     Combined beat
empty_o       out   logic [lane]                        Erased lane with no contributing reader
sat_o         out   logic                               Pulse: the beat on comb_o saturated
============  ====  ==================================  ============================================

7.2 Branch filter
=================

Let x_r[k] be the k-th baud sample of reader r in the sector, in time order,
and c_r[t] the coefficient of tap t (0 to 15). The branch sum for sample k is

   S_r[k] = sum over t = 0 to 15 of a_r[t] x c_r[t] x x_r[k - t]

where a_r[t] is 1 for an active tap and 0 otherwise, and x_r[j] is zero for
j before the first sample of the sector. Tap 0 multiplies the newest sample.
Each branch keeps the 15 newest samples of the sector as its history. The
``sos`` beat uses a zero history, and every beat shifts its n samples in.

The active taps form one contiguous window of N taps centred on tap 8, where N
is the zone's ``fir_taps`` for the reader clamped to 8 to 16. The window runs
from tap F = 8 - floor(N/2) to tap F + N - 1, so 16 taps cover 0 to 15, 12 taps
cover 2 to 13, and 8 taps cover 4 to 11. The window of a sector is taken from
``cfg_i`` on the cycle the ``sos`` beat enters and applies to that beat and all
later ones. Coefficients outside the window are kept by the adaptation engine
but multiply as zero. After reset the history is zero and no tap is active
until the first ``sos`` beat, so every branch sum is zero.

7.3 Word lengths and rounding
=============================

In this section sN is an N-bit signed integer, ``>>>`` is an arithmetic
right shift and sat_N clamps to the range of sN. Coefficients are s12 with 9
fractional bits (value c / 512, -4.0 to 3.998).
Interpolated samples are s10 integers. The table gives the values formed for
one lane.

===========  ======  =============================================================
Value        Format  Definition
===========  ======  =============================================================
product      s22     c_r[t] x x_r[k - t], exact
S_r          s26     sum of the 16 products of the branch, exact
C            s28     sum of S_r over the contributing readers, exact
M            u4.6    scale of the lane, M = m / 64 with m from 0 to 1023
C_s          s38     C x m, exact
combined     s12     sat_12((C_s + 2^14) >>> 15)
===========  ======  =============================================================

A baud sample x_r[j] is erased when ``erase_i[r]`` was high on the beat that
carried it, and samples before the first sample of the sector are not erased.
Each branch keeps an erasure flag beside every sample of its history. The
lane of reader r that carries x_r[k] is spoilt when any of the samples
x_r[k - L_r] to x_r[k] is erased, where L_r is the last tap of the branch's
active window (section 7.2), and L_r is 0 before the first ``sos`` beat after
reset, when no tap is active. The branch's taps reach L_r samples back, so the
lanes of the L_r samples that follow the last erased one are spoilt as well,
and every lane of a beat with ``erase_i[r]`` high is spoilt.

A reader is live when its ``mask_i`` is high on the cycle the beat enters, and
it contributes to C for lane k when it is live and lane k of the reader is not
spoilt. Let N be the number of live readers and K the set of readers that
contribute to the lane. Each live branch carries a share of the target's
level, and when only the readers of K contribute, C is scaled by the
reciprocal of their summed shares so that the erased lane keeps that level.
The adaptation engine forms the scale of every proper subset of the live
readers from the branch gains (section 8.9.7) and presents it on
``scale_i``, indexed by the subset as a reader mask, together with the live
set it was formed for on ``scale_mask_i``. The table gives m for each case.
Both ports, ``mask_i`` and the spoilt flags are taken on the cycle the beat
enters.

==================================================  ========================================================================
Lane                                                m
==================================================  ========================================================================
Not erased, or no reader contributes                64 (1.0)
Erased, ``scale_mask_i`` equal to ``mask_i``        ``scale_i[K]``
Erased, ``scale_mask_i`` not equal to ``mask_i``    64 x N / \|K\|: 128 (one of two), 192 (one of three), 96 (two of three)
==================================================  ========================================================================

The last row is the scale of equal shares, which the lane takes while no
table has been formed for the present live set. Rounding is to nearest with
ties toward plus infinity. The combined sample is rounded once from the exact
scaled sum C_s.

7.4 Output beat
===============

For lanes k below n, ``comb_o.sample[k]`` is the combined sample and
``comb_o.erase[k]`` is high when lane k of at least one live reader is spoilt
(section 7.3). ``empty_o[k]`` is high when ``comb_o.erase[k]`` is high and no
reader contributes to C for that lane, which is when lane k of every live
reader is spoilt. A lane that is erased
but not empty holds the clean readers' branches scaled to the level of the live
readers (section 7.3). For lanes at or above n the sample, erasure flag and
empty flag are zero. ``sat_o`` is high for one cycle with a beat on ``comb_o``
in which at least one lane below n saturated, so the register block counts
saturated beats, not samples.

7.5 Output sample rounding
==========================

The sequencer sends the combined sample to the output as an 8-bit sample with
the rule below, which is defined here for every unit that uses it.

   out = sat_8((combined + 8) >>> 4)

This is round to nearest with ties toward plus infinity, saturated to
-128 to 127.

7.6 Pipeline
============

The three register stages are given below. Beat b enters on cycle c.

=====  =========  ==========================================================
Stage  Cycle      Work
=====  =========  ==========================================================
1      c          History select (nine-way), radix-4 Booth digits of every
                  sample, 384 products with coef_i of cycle c as two
                  carry-save words each, products outside the tap window or
                  before the sector start set to their bias as they are
                  registered, spoilt flags of every lane from the erasure
                  history, contributing set K of each lane, ``scale_i`` and
                  ``scale_mask_i`` registered
2      c+1        Carry-save tree of the 32 words per branch and lane, sum of
                  the contributing branches, C registered as a sum word and a
                  carry word, scale m of each lane looked up and registered as
                  six radix-4 Booth digits
3      c+2        Carry-save sum of the six Booth rows of C and the constant
                  word, carry-propagate add, saturation, erasure, empty and
                  saturation flags
=====  =========  ==========================================================

Each product is formed from the five radix-4 Booth digits of its sample. Row
i is the coefficient times digit i (0, 1, 2, -1 or -2), a 13-bit value whose
sign bit is inverted, which adds 2^12 and makes the row positive. A negative
digit takes the complement of its multiple and a +1 in a sixth word. The six
words of a product, row i shifted by 2i, are reduced by 3:2 compressors to two
positive 22-bit words, whose sum is the product plus the bias 2^12 x 341. A
product outside the window is registered as the bias alone. Stage 2 adds the
32 words of a branch with 4:2 compressors modulo 2^31. Every word of that
tree is positive and below the sum of the products and their biases, which
is below 2^26, so the pair is exact and is widened to 39 bits without a sign
correction. One 3:2 level at 39 bits removes the sixteen biases, AND gates
drop the branches that do not contribute to the lane, and a tree of three
3:2 levels (two with two readers) reduces the six words (four) to the pair
of C.

Stage 3 multiplies C by m as six radix-4 Booth rows of the pair, row d
shifted by 2d. A negative digit takes the complement of its multiple, and
the 4^d of each of its two words is bit 2d + 1 of a constant word, which
also holds the rounding bit 2^14. A tree of five levels of 3:2 compressors
reduces the 13 words to two, and one carry-propagate add and a fixed shift
by 15 bits give the sample. The words are 39 bits wide, so every value stays
exact modulo 2^39 and C_s is the exact product of section 7.3.

Each branch keeps the erasure flags of its 15 history samples in a register
beside the samples, shifted by the same nine-way select and cleared by an
``sos`` beat. In stage 1 the spoilt flag of lane k of reader r is
``erase_i[r]`` ORed with an AND-OR of the history flags that lane k reaches
and a reach mask that is high for the taps up to L_r. The mask comes from the
registered window, because the history of an ``sos`` beat is empty, so
``cfg_i`` does not reach the flags. From the spoilt flags and ``mask_i``,
stage 1 registers the contributing set and the erasure flag of every lane,
and the comparison of ``scale_mask_i`` with ``mask_i``. The table lookup, the
N / K scale and the Booth recoding of m are done in stage 2, off the path of
the branch sums, so stage 3 reads registered digits only. The empty flag of
a lane is registered in stage 2 as its erasure flag with an empty
contributing set.

Products of beat b use the coefficients on ``coef_i`` on cycle c. The
adaptation engine's update latency (section 8) is stated against this cycle.
When a sector loads its preset, the engine loads it one cycle before the
``sos`` beat enters (section 8.3), so ``coef_i`` already carries the preset
for the ``sos`` beat.

The tap window and the empty history of an ``sos`` beat set the products to
their bias at their registers, after the rows. Applying them in front of the
rows put the ``sos`` decode on the product path, and applying them inside the
stage-2 sum made the adder tree too slow in the whole design, so stage 2 adds
all 32 words with no condition.

7.7 Synthesis and verification
==============================

The unit was synthesized alone with three readers at the slow corner for the
1,739 ps clock (``make syn-unit UNIT=urn_comb``). The unit constraints give
every input 40% of the period as external delay, so the paths from
``coef_i`` and ``sample_i`` into the product registers have far more room in
the core, where both come straight from registers. The table gives the result
as estimated by synthesis before layout.

==============================  ==================================
Measure                         Value
==============================  ==================================
Cells                           161,862
Registers                       16,334
Slack at 1,739 ps               +28 ps
Slack at 1,539 ps               -2 ps
Worst path at 1,739 ps          product registers to C (stage 2)
Worst path at 1,539 ps          product registers to C (stage 2)
==============================  ==================================

Synthesis trades spare time for area, so the slack it reports at 1,739 ps
stays small whatever the logic depth. The second slack is that of the same
unit with the clock shortened by 200 ps and the port delays kept at 40% of
1,739 ps (``make syn-stages UNIT=urn_comb PERIOD=1539``), so the margin is
about 200 ps. The multiply by the lane's scale costs about 8,000 cells. It
saves 614 registers, because stage 2 registers one pair of C per lane in
place of one pair of S_r per reader and lane. The sum of the branches moved
the latest path into stage 2, and stage 3, with its six Booth rows, has
more room at 1,539 ps than the three-row select it replaced. The per-lane
erasure flags of sections 7.3 and 7.4 add 450 cells (the erasure history,
the contributing set and erasure flag of every lane in stage 1, and the
scale digits and flags in stage 2), and the paths into the stage-1 flag
registers have 143 ps to spare at 1,539 ps before any repair. The
carry-save products add 1,800 registers to the unit against the two registered
parts of each product, and take the carry-propagate add out of stage 1. The
combiner has no branch outputs, because the offset tracking works on the deep
decisions and the interpolated samples, which saves 288 registers with three
readers.

The unit testbench (``dv/unit/comb``) runs 20,000 beats against a C model
written from this section, with random lane counts from 0 to 8, coefficients
changing on every beat, random tap windows including counts outside 8 to 16,
sector starts 64 to 300 beats apart, random masks, erasures on single beats
and in bursts of one to eight beats per reader that end while their samples
are still within the taps' reach, scale tables drawn at random over the whole
range of m, three in four of them for the present mask, every case of section
7.3 lane by lane, stretches with full-scale samples and coefficients that
saturate, and a reset in mid-traffic. Every output lane, erasure and empty
flag and ``sat_o`` is compared on every beat. The run must hold beats with
both erased and clean lanes (918), lanes erased by the history alone with the
widest live window at 8, 12 and 16 taps (20,109 in all) and sector starts
right after an erased beat (30). A second instance built for two readers takes
readers 0 and 1 of the same stimulus, and its combined beat is compared on the
beats on which reader 2 is masked (10,016 of them). After the random beats, a
sector with the shares 0.8, 0.1 and 0.1 on one tap and equal samples on every
reader erases reader 0 for one beat, with the table the engine forms from
those shares. Every lane, the 23 erased ones included, must lie within 1 LSB
of the clean level of 100. The N / K scale puts the erased lanes at 30.
