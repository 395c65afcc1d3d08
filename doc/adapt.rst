=====================
8 Adaptation engine
=====================

The adaptation engine (``urn_adapt``) owns the live FIR coefficients of every
branch and the live target. It forms the error of every baud sample against
the target applied to the detector's deep decisions, and adapts coefficients
and target jointly by LMS under the monic constraint: the main tap of the
target never adapts. Step sizes are powers of two. The engine delays the
combined samples and the FIR input samples internally so that they meet their
decisions.

8.1 Ports
=========

The table lists the ports.

==============  ====  ==================================  ==================================================
Port            Dir   Type                                Meaning
==============  ====  ==================================  ==================================================
cfg_i           in    urn_sector_cfg_t                    Active configuration
preset_coef_i   in    coef_t [reader][tap]                Preset coefficients of the zone
mask_i          in    logic [reader]                      Reader enabled and not dead (live)
interp_ctl_i    in    urn_baud_ctl_t                      Marker and n at the combiner input
interp_i        in    interp_sample_t [reader][lane]      FIR input samples
interp_erase_i  in    logic [reader]                      Reader erasure at the combiner input
comb_i          in    urn_comb_beat_t                     Combined beat
deep_i          in    urn_deep_dec_t                      Deep decisions
seq_state_i     in    urn_seq_state_e                     Sequencer state
coef_o          out   coef_t [reader][tap]                Live coefficients
target_o        out   tap_t [tap]                         Live target, tap 0 is the main tap
err_o           out   urn_err_beat_t                      Error and combined sample per lane
coef_sat_o      out   logic [reader]                      Pulse: a coefficient of the branch was clamped
target_sat_o    out   logic                               Pulse: a target tap was clamped
==============  ====  ==================================  ==================================================

8.2 Timing reference
====================

A beat enters the combiner on cycle I, where ``interp_ctl_i`` and
``interp_i`` carry it. It is on ``comb_i`` on cycle I + LAT_COMB and its deep
decisions are on ``deep_i`` on cycle D = I + LAT_COMB + LAT_PDET_DEEP. Lane k
of ``deep_i`` holds the decision for lane k of that beat's combined samples.
The engine delays ``comb_i`` by LAT_PDET_DEEP cycles and ``interp_i`` by
LAT_COMB + LAT_PDET_DEEP cycles, so all three meet on cycle D.

8.3 Sector start and presets
============================

The engine acts on a sector start when the ``sos`` beat is on
``interp_ctl_i`` (cycle I of that beat). On that cycle it registers the fields
``fir_taps``, ``target_len``, ``coef_mu``, ``target_mu`` and the freeze bits
``coef`` and ``target``. When ``load_preset`` is also set it loads the state
below. Without ``load_preset`` coefficients and target carry over.

* Every coefficient accumulator takes ``preset_coef_i`` in its upper 12 bits,
  with zero below. ``coef_o`` shows the preset values from cycle I + 1. The
  ``sos`` beat itself is therefore still filtered with the previous
  coefficients, and the beats after it with the preset. A bypass that let the
  ``sos`` beat use the preset put the sector-start decode and a 576-bit select
  in front of the combiner's multipliers, which did not meet the clock.
* Target tap j takes the zone's ``target[j]`` in its upper 10 bits when j is
  below ``target_len``, and zero otherwise. ``target_o`` shows it from cycle
  I + 1.

A sector start also discards every coefficient and target update of a beat
that entered the combiner before it and that is not written by the end of the
cycle before the start. The tail of one sector therefore never modifies the
next sector's state, with or without ``load_preset``.

After reset every accumulator is zero, both freeze bits read as set, and no
tap is active, so nothing adapts before the first sector start.

8.4 Error
=========

Word lengths, shifts and saturation are written as in section 7.3. On cycle D
the decision of lane k is a = +1 when its bit is 1 and -1
otherwise. The engine keeps the four newest decisions of the sector before the
beat. The ``sos`` beat on ``deep_i`` starts from four decisions of bit 0
(a = -1). The reference level and error of lane k below n are

   ref[k] = sum over j = 0 to 4 of target_o[j] x a[k - j]      (s13, exact)

   e[k]   = sat_13(combined[k] - ref[k])

where ``target_o`` is read on cycle D. The port itself shows zero for every
tap j at or above the registered ``target_len`` of section 8.3, whatever its
accumulator holds, so the detector and the error see the same taps. The
registered value changes on the cycle after an ``sos`` beat is on
``interp_ctl_i``, so beats of the previous sector still between the combiner
and cycle D are compared with the new sector's ``target_len``. Lanes at or
above n have e = 0.

The erasure of each reader is taken from the combined beat, whose erasure is
the OR over the active readers, so ``interp_erase_i`` is not used.

``err_o`` carries, on cycle D + 1, the beat's control word from ``deep_i``,
the error and the combined sample of every lane below n, and the erasure flag
of lane k, which is the OR of ``deep_i.erase[k]`` and the combined beat's
``erase[k]``. Lanes at or above n are zero.

8.5 Update conditions
=====================

Lane k of the beat on cycle D contributes to updates when all of the
conditions below hold on cycle D.

* k is below n, and its erasure flag (section 8.4) is clear. The combined
  erasure is the OR over every active reader, so no update is made while any
  active reader is in TA or has valid low.
* The beat's marker has ``in_sector`` set.
* ``seq_state_i`` is SEQ_DATA on cycle D. Adaptation is frozen in the
  preamble, the sync search and outside sectors.

``seq_state_i`` is used as it is on cycle D, with no delay. It is the
sequencer's state after the beat that was on ``deep_i`` on cycle D - 3
(section 10.2). Adaptation therefore starts with the third beat after the
beat that holds the last sync bit, and it continues through the second beat
after the beat that holds the last data bit, as long as those beats are in the
sector.

A coefficient of branch r and tap t updates on the beat only when at least
one lane of the beat contributes, ``mask_i[r]`` is high on cycle D,
``freeze.coef`` is clear, and t is inside the sector's active window (section
7.2). A beat with no contributing lane, which includes every beat outside the
data phase, therefore leaves every coefficient unchanged, and its centroid
correction (section 8.8) is not applied either. A target tap j updates when j
is from 1 to ``target_len`` - 1 and ``freeze.target`` is clear. Its step is
zero on a beat with no contributing lane. Tap 0 never updates. Frozen
coefficients and taps keep their values.

8.6 Updates
===========

Every coefficient has a 24-bit accumulator A (s24). The coefficient is
A[23:12], so A holds 12 bits below the coefficient LSB. Every target tap has a
22-bit accumulator T (s22), and the tap is T[21:12]. Let x_r[k - t] be the
FIR input sample that multiplied tap t for lane k (section 7.2), taken from the
delayed input with the same history rule. For the beat whose decisions arrive
on cycle D:

   g[r][t] = sum over contributing lanes k of e[k] x x_r[k - t]      (s26)

   h[j]    = sum over contributing lanes k of e[k] x a[k - j]        (s16)

   s[r][t] = (g[r][t] >>> coef_mu) + 2 x (t - 8) x (M_r(D) - R_r)     (section 8.8)

   A = A - s[r][t]

   T = T + ((h x 256) >>> target_mu)

Both results are clamped to their accumulator range. The step s is limited to
-2^25 to 2^25 - 1 before the subtraction, which never changes the result,
because any larger step clamps as well. A clamp raises ``coef_sat_o[r]`` (any
tap of branch r) or ``target_sat_o`` for one cycle, one cycle after the clamped
value first shows on the outputs (cycle D + 6). A coefficient that does not update this beat
(section 8.5) receives no centroid correction either.

8.7 Pipeline and update latency
===============================

The update is pipelined over five stages, given below.

=====  ========  ==========================================================
Stage  Cycle     Work
=====  ========  ==========================================================
E      D         Reference level, error, lane conditions, input window
1      D + 1     384 gradient products, summed in lane pairs, and the
                 lane-pair sums of h
2      D + 2     Sums of the four lane pairs, g and h
3      D + 3     Step-size shifts, centroid correction, step limit
4      D + 4     Accumulate and clamp
=====  ========  ==========================================================

The new values of coefficients and target are on ``coef_o`` and ``target_o``
from cycle D + 5, four cycles after the beat's error is on ``err_o``. A beat
entering the combiner on cycle D + 5 is the first one filtered with them. With
the current constants (LAT_COMB = 3, LAT_PDET_DEEP = 7) the update made from a
beat entering the combiner on cycle I first acts on the beat entering on cycle
I + 15.

8.8 Branch centroid constraint
==============================

A branch FIR and its reader's delay loop can both shift the branch in time, so
their split is not defined by the error alone. The engine therefore holds the
first moment of each branch about the centre tap near a reference:

   M_r = sum over active taps t of (t - 8) x c_r[t]      (s20, coefficients
   as on ``coef_o``)

The reference R_r is M_r of the preset over the new window. It is taken from
the moment pipeline below two cycles after a preset load (section 8.3), when
that pipeline holds the loaded coefficients, and no update can land in
between. It is zero after reset and carries over with the coefficients. Every update subtracts 2 x (t - 8) x (M_r - R_r) from the
accumulator of tap t (section 8.6), which moves M_r back toward R_r by about
2 x Q x (M_r - R_r) / 4096 coefficient LSB per update, where Q is the sum of
(t - 8)^2 over the active window (44 for 8 taps, 344 for 16). The gain stays
below the stability limit of the five-cycle loop for every window.

The moment used by the update of the beat on cycle D is M_r(D), formed from
``coef_o`` on cycle D. It is summed in groups of four taps on cycle D, the
groups are added on cycle D + 1, and the correction 2 x (t - 8) x (M_r - R_r)
is formed on cycle D + 2 for stage 3 on cycle D + 3.

The constraint is soft. While the equalizer converges, M_r settles at a small
offset from R_r that is proportional to the rate at which the error pushes the
centroid. An exact projection of every update onto constant moment would need
a divide by Q per branch in the update path and is not built.

8.9 Synthesis and verification
==============================

The unit was synthesized alone with three readers at the slow corner for the
1,739 ps clock. The table gives the result as estimated by synthesis before
layout. The products of a lane pair are summed in the multiplier stage because
a single eight-input lane sum in stage 2 missed the clock by 23 ps, and the
clamp flags leave a cycle after the clamp because the sixteen-input OR behind
the accumulator add missed it by 2 ps.

==============================  ==================================
Measure                         Value
==============================  ==================================
Cells                           139,717
Registers                       14,299
Slack at 1,739 ps               +11 ps
Worst path                      error register to gradient product
==============================  ==================================

Synthesis spends spare time on smaller cells, so the slack above stays small
whatever the logic depth. With the clock shortened by 50 ps (1,689 ps) the
unit missed by 27 ps at the normal effort, on a ripple-carry accumulator
chosen for area, and met it with 20 ps to spare at high effort. A build
weighted toward speed reached a period of 1,178 ps, limited by the gradient
products. The gradient products and lane sums are in ``urn_adapt_grad``.

The unit testbench (``dv/unit/adapt``) closes the loop through ``urn_comb``
with three readers on a channel with a different five-tap pulse per reader and
noise, and replaces the detector with the true bits delayed by LAT_PDET_DEEP.
A C model written from this section runs cycle by cycle on the same inputs,
and ``coef_o``, ``target_o``, ``err_o`` and both clamp flags are compared on
every cycle. The run covers twelve sectors with preset loads and carry-over,
random tap windows, target lengths 3 to 5, lane counts 0 to 8, erased beats,
mask changes, both freeze bits, and a sector with zero step-size shifts that
drives coefficients and taps into their clamps. It also checks that the
error power falls by more than 13 dB between the start of the first sector and
the end of the fourth, and that the first moment of every branch stays within
200 coefficient LSB x taps of the zero reference (measured 139 to 141 on three
seeds, against 477 with the correction removed). A reset in the middle of the
seventh sector checks that every output is zero in reset, and the model
restarts with the unit. The two-reader configuration is not simulated.
