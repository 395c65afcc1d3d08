=====================
8 Adaptation engine
=====================

The adaptation engine (``urn_adapt``) owns the live FIR coefficients of every
branch and the live target. It forms the error of every baud sample against
the target applied to the detector's deep decisions, and adapts coefficients
and target jointly by LMS under the monic constraint: the main tap of the
target never adapts. Step sizes are powers of two and change from an
acquisition to a tracking pair after a programmed number of adapted bits. The
engine delays the combined samples and the FIR input samples internally so
that they meet their decisions.

8.1 Ports
=========

The table lists the ports.

==============  ====  ==================================  ==================================================
Port            Dir   Type                                Meaning
==============  ====  ==================================  ==================================================
cfg_i           in    urn_sector_cfg_t                    Active configuration
preset_coef_i   in    coef_t [reader][tap]                Preset coefficients of the zone
mask_i          in    logic [reader]                      Reader enabled and not dead (live)
win_mark_i      in    urn_mark_t                          Marker at the interpolator input
interp_ctl_i    in    urn_baud_ctl_t                      Marker and n at the combiner input
interp_i        in    interp_sample_t [reader][lane]      FIR input samples
interp_erase_i  in    logic [reader]                      Reader erasure at the combiner input
comb_i          in    urn_comb_beat_t                     Combined beat
deep_i          in    urn_deep_dec_t                      Deep decisions
seq_state_i     in    urn_seq_state_e                     Sequencer state
resp_i          in    logic [reader][16][16]              Bit responses R'_r(i) of the offset tracker
resp_valid_i    in    logic                               Pulse: ``resp_i`` holds a new block
coef_o          out   coef_t [reader][tap]                Live coefficients
target_o        out   tap_t [tap]                         Live target, tap 0 is the main tap
err_o           out   urn_err_beat_t                      Error and combined sample per lane
x_deep_o        out   interp_sample_t [reader][lane]      FIR input samples of the beat on ``deep_i``
coef_sat_o      out   logic [reader]                      Pulse: a coefficient of the branch was clamped
target_sat_o    out   logic                               Pulse: a target tap was clamped
scale_o         out   share_scale_t [subset]              Erased-lane scale of every reader subset
scale_mask_o    out   logic [reader]                      Live set that ``scale_o`` was formed for
==============  ====  ==================================  ==================================================

8.2 Timing reference
====================

A beat enters the combiner on cycle I, where ``interp_ctl_i`` and
``interp_i`` carry it. It is on ``comb_i`` on cycle I + LAT_COMB and its deep
decisions are on ``deep_i`` on cycle D = I + LAT_COMB + LAT_PDET_DEEP. Lane k
of ``deep_i`` holds the decision for lane k of that beat's combined samples.
The engine delays ``comb_i`` by LAT_PDET_DEEP cycles and ``interp_i`` by
LAT_COMB + LAT_PDET_DEEP cycles, so all three meet on cycle D.

``win_mark_i`` carries the marker of a beat LAT_INTERP cycles before
``interp_ctl_i`` carries it (section 4). The engine delays it by LAT_INTERP - 1
cycles, so it knows on cycle I - 1 that the beat of cycle I is an ``sos`` beat.

8.3 Sector start and presets
============================

The engine acts on a sector start on cycle S = I - 1, one cycle before the
``sos`` beat is on ``interp_ctl_i``. On cycle S it registers the fields
``fir_taps``, ``target_len``, ``coef_mu``, ``target_mu``, ``coef_mu_trk``,
``target_mu_trk``, ``mu_switch``, the zone's target taps 1 to 4 (``target``,
for the leak of section 8.6) and the freeze bits ``coef`` and ``target`` from
``cfg_i``. Sector starts are at least PIPE_CLEAR beats apart, so
``cfg_i`` already holds the new sector's configuration on cycle S. When
``load_preset`` is also set it loads the state below. Without ``load_preset``
coefficients, target and the adapted-bit count of section 8.6 carry over,
except that a reader that leaves the live set scales the others (section
8.9).

* Every coefficient accumulator takes ``preset_coef_i`` in its upper 12 bits,
  with zero below. ``coef_o`` shows the preset values from cycle I, so the
  ``sos`` beat and every later beat of the sector are filtered with the
  preset.
* Target tap j takes the zone's ``target[j]`` in its upper 10 bits when j is
  below ``target_len``, and zero otherwise. ``target_o`` shows it from cycle I.
* The adapted-bit count B of section 8.6 is cleared.

A sector start also discards every coefficient and target update of a beat
that entered the combiner before the ``sos`` beat and that would be written on
cycle S or later. Such a beat adds nothing to B. The tail of one sector
therefore never modifies the next sector's state, with or without
``load_preset``.

After reset every accumulator and B are zero, every registered field is zero,
both freeze bits read as set, and no tap is active, so nothing adapts before
the first sector start.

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
registered value changes at the end of cycle S (section 8.3), so beats of the
previous sector still between the combiner and cycle D are compared with the
new sector's ``target_len``. Lanes at or above n have e = 0.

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

   s[r][t] = rnd(g[r][t], mu_c) + 2 x (t - 8) x (M_r(D + 1) - R_r) - (t - 8) x p_r

   p_r     = (sum over active taps t of (t - 8) x (g[r][t] >>> mu_c) + 2^(k_r - 1)) >>> k_r

   A = A - s[r][t]

   T = T + rnd(h x 256, mu_t) - v x rnd(T' - 4096 x z[j], TARGET_LEAK)

where mu_c and mu_t are the step sizes of the schedule below (right shifts of
0 to 15 in acquisition and of 0 to 31 in tracking), the last two terms of s
and the shift k_r are those of section 8.8, and rnd is a right shift rounded
to nearest, with halves rounded up:

   rnd(x, m) = (x + 2^(m - 1)) >>> m   for m from 1 to 31

   rnd(x, 0) = x

The last term of the target update is its leak (below). In it z[j] is the
zone's tap j registered at the last sector start (section 8.3), T' is the
accumulator as it stands at the start of cycle D + 5, TARGET_LEAK = 16, and v
is 1 when the beat has at least one contributing lane and 0 otherwise. Both
results are clamped to their accumulator range. The step s is limited to
-2^25 to 2^25 - 1 before the subtraction, which never changes the result,
because any larger step clamps as well. A clamp raises ``coef_sat_o[r]`` (any
tap of branch r) or ``target_sat_o`` for one cycle, on the cycle on which the
clamped value first shows on the outputs (cycle D + 9). The register block
keeps them as the sticky flags COEF_SAT[r] and TARGET_SAT, so a clamp never
goes unreported. A coefficient that does not update this beat (section 8.5)
receives no centroid correction either.

Both shifts are rounded because a shift alone rounds every step toward minus
infinity, which adds half an LSB to every coefficient accumulator and takes
half an LSB from every target accumulator on every update. Over thousands of
sectors of one zone that bias moves the tap sum of every branch, which the
readback does not pull back because it has no content at DC, and the target
walks with it. The rounded step equals x >>> m plus bit m - 1 of x. That bit
is registered beside the shifted value in stage 4 (section 8.7). For a
coefficient it fills the LSB of the centroid correction, which is even, and
for the target it joins the sum that forms the step in stage 5, so the
rounding needs no adder of its own. For the target the bit is zero while mu_t
is 8 or less.

The error fixes the target only together with the equalizer, and some joint
changes of both leave the MSE almost unchanged. Without the leak, the target
walked along such a change over thousands of sectors of one zone, tap 1 by
about 6 LSB every 500 sectors, until the zone's calibrated zero phase no
longer fitted and sectors found no sync (``make gen-walk``). The leak moves
every adapted tap toward the zone's value by 2^-16 of its distance on every
beat that adapts, far less than the error moves it within a sector, and it
bounds the walk. Its rounding leaves a band of 8 tap LSB on either side of the
zone's value in which the leak is zero. The leak is formed in stage 5 from the
accumulator of that cycle, so it stays off the accumulator's own path.

With the leak, ``make test-gen-anchor`` finds sync in 4,999 of 5,000 sectors
on each build, and every reader pair lies within 1/16 bit (0.040 bit worst
with three readers, 0.024 bit with two). Over 12,000 sectors with two readers
(``make gen-walk``) every target tap stays within 1 LSB of its value at sector
1,000 and 2 sectors find no sync, where without the leak 12 of the first
5,000 found none, 11 of them after sector 3,000. One of the two, sector 1,080,
misses sync with or without the leak, with its offsets and target where they
were in the sectors around it, so the remaining misses are not the walk's. The
same run on commit 113fb8c found sync in 11,999 of the 12,000 sectors.

Step sizes follow a schedule over the adapted bits of a zone. A 16-bit count B
holds the number of bits that have adapted since the last preset load. The
beat whose decisions arrive on cycle D carries L, the number of its
contributing lanes (section 8.5, 0 to 8) when at least one of the registered
freeze bits (section 8.3) is clear on cycle D, and L = 0 when both are set.
When the beat reaches stage 7 on cycle D + 7 and is not discarded by a sector
start (section 8.3), B becomes min(B + L, 65535) at the end of that cycle, so
B saturates and never wraps. B is cleared by a preset load on cycle S, by a
gain restore (section 8.9) and by reset, and it carries over across sectors
without ``load_preset``, so the later sectors of a zone keep the tracking
steps.

Stage 4 of the update on cycle D + 4 uses

* mu_c = ``coef_mu`` and mu_t = ``target_mu`` when B < ``mu_switch``, and
* mu_c = ``coef_mu_trk`` and mu_t = ``target_mu_trk`` when B >= ``mu_switch``,

where B is the count at the start of cycle D + 4, after every update written
up to the end of cycle D + 3, and the fields are those registered at the last
sector start. A beat's own bits therefore count only for updates whose stage 4
runs after its own stage 7. With ``mu_switch`` = 0 the tracking steps apply
from the start. A beat with a TA or an erasure on any active reader, a beat
outside the data phase and a beat with no contributing lane add nothing to B.
Freezing only the coefficients or only the target still counts the bits, since
the other part adapts on them.

8.7 Pipeline and update latency
===============================

The update is pipelined over nine stages, given below.

=====  ========  ==========================================================
Stage  Cycle     Work
=====  ========  ==========================================================
E      D         Reference level, error, lane conditions, input window,
                 operand registers of the multipliers
1      D + 1     Products of the upper and lower halves of every sample,
                 each half summed over a lane pair, and the lane-pair sums
                 of h
2      D + 2     Halves joined, two lane pairs per sum
3      D + 3     Sums of the two, g and h
4      D + 4     Step-size shifts by the schedule, rounding bits
5      D + 5     Rounding bits added, centroid correction, target leak,
                 first moment of the shifted gradient (section 8.8)
6      D + 6     Step's own moment removed, step limit
7      D + 7     Accumulate and clamp, count B
8      D + 8     Live copies
=====  ========  ==========================================================

The new values of coefficients and target are on ``coef_o`` and ``target_o``
from cycle D + 9, eight cycles after the beat's error is on ``err_o``. This
LMS update delay is ADAPT_UPD_LAT = 8 in the reference model, whose
accumulators take the update seven cycles after ``err_o`` (ADAPT_ACC_LAT). A
beat entering the combiner on cycle D + 9 is the first one filtered with them.
With the current constants (LAT_COMB = 3, LAT_PDET_DEEP = 7) the update made
from a beat entering the combiner on cycle I first acts on the beat entering
on cycle I + 19, and the error of that beat is on ``err_o`` on cycle I + 30.
The target has no use for stage 6, and its step waits there a cycle so that
coefficients and target show the same beat's update.

Every load of the live values has a register of its own beside it: one per
combiner branch (``coef_o[r]``), one for the detector's reference levels
(``target_o``) and one for the error of section 8.4. In stage 8 every copy
takes the value that the accumulators hold, so all loads see an update from
the same beat, cycle D + 9. A preset load is the exception. It is written into
the copies on cycle S, on the same edge as into the accumulators, so that
``coef_o`` and ``target_o`` show the preset from cycle I (section 8.3). The
register block reads the same ``coef_o`` and ``target_o`` for its snapshot.
``target_o`` is zero at and above the registered ``target_len``, so the copies
are written with the next sector's length on cycle S.

The update delay limits the gain of the two adaptive loops. A mode that an
update scales by 1 - k, with the update written at the end of cycle n from the
state of cycle n - d, stays stable while k < 2 sin(pi / (2 (2d + 1))). The
live values written at the end of cycle D + 8 come from the beat that entered
the combiner on cycle D - 10, so d = 18 and the limit is 0.085 (0.090 without
stage 6, d = 17). The step sizes of a zone must keep the fastest
mode's gain below it. That gain is at most L x P / 2^(mu_c + 21), where L is the number of
contributing lanes and P the summed mean square of the FIR input samples over
every active tap of every branch, in interpolated-sample LSB squared.

On the zones of the accuracy test, ``make test-gen-budget`` (section 13.4)
gives the LMS share of the MMSE below, with the rounded steps and the target
leak of section 8.6. The row of ADAPT_UPD_LAT = 6 is from the sources without
the live copies of stage 8, and the row of 7 from those without the removal of
each step's own moment in stage 6. Each change moves the share by less than
0.1% of the MMSE, and the share stays below its budget of 4.5% at every rate.

================  ==========  ==========  ==========
ADAPT_UPD_LAT     40%         70%         97% + 1%
================  ==========  ==========  ==========
6                 2.27%       2.21%       2.80%
7                 2.34%       2.30%       2.77%
8                 2.41%       2.23%       2.75%
================  ==========  ==========  ==========

The centroid correction of section 8.8 is formed from the accumulators'
M_r of cycle D + 1 and written into them at the end of cycle D + 7, so
d = 6 and stage 8 is not part of its loop. Its largest gain,
2 x 344 / 4096 = 0.168 for 16 taps, stays below the limit of 0.241 (0.285 for
d = 5). The removal of each step's own moment (section 8.8) acts within the
beat and is no loop.

8.8 Branch centroid constraint
==============================

A branch FIR and its reader's delay loop can both shift the branch in time, so
their split is not defined by the error alone. The engine therefore holds the
first moment of each branch about the centre tap near a reference:

   M_r = sum over active taps t of (t - 8) x c_r[t]      (s20, coefficients
   A[23:12] as the accumulators hold them)

The reference R_r is M_r of the preset over the new window. It is taken from
the moment pipeline below two cycles after a preset load (section 8.3), when
that pipeline holds the loaded coefficients, and no update can land in
between. A gain restore retakes it in the same way (section 8.9). It is zero
after reset and carries over with the coefficients.
Two terms of every update hold it (section 8.6).

* The step of the beat is cleared of its own first moment. The moment of the
  shifted gradient over the active taps, m_r, is divided by Q, the sum of
  (t - 8)^2 over the window, and (t - 8) x m_r / Q is subtracted from the step
  of tap t. The divide is a right shift by k_r, rounded to nearest, so the
  step keeps a part 1 - Q / 2^k_r of its moment, at most 0.42 of it with
  13 taps.
* The accumulator of tap t is reduced by 2 x (t - 8) x (M_r - R_r), which
  moves M_r back toward R_r by about 2 x Q x (M_r - R_r) / 4096 coefficient
  LSB per update. This correction takes up what the shift leaves and the
  slow drift. Its gain stays below the stability limit of its loop for every
  window (section 8.7).

The table gives Q and k_r for every count of active taps (section 7.2).

===========  =====  =====  ===========
Active taps  Q      k_r    Q / 2^k_r
===========  =====  =====  ===========
8            44     5      1.375
9            60     6      0.938
10           85     6      1.328
11           110    7      0.859
12           146    7      1.141
13           182    7      1.422
14           231    8      0.902
15           280    8      1.094
16           344    8      1.344
===========  =====  =====  ===========

The step of one beat in acquisition can tilt the outer taps of a long window
enough to move M_r by about 100, and the correction, whose loop delay is six
cycles, cannot act on it before it lands. The removal in the same beat keeps
that step from reaching the moment.

The moment used by the update of the beat on cycle D is M_r(D + 1), formed
from the accumulators on cycle D + 1, which ``coef_o`` shows on cycle D + 2.
It is summed in groups of four taps on cycle D + 1, the groups are added on
cycle D + 2, M_r - R_r is formed on cycle D + 3, and the correction
2 x (t - 8) x (M_r - R_r) is formed on cycle D + 4 for stage 5 on cycle
D + 5. The step's own moment m_r is summed in stage 5 from the shifted
gradient of stage 4, without its rounding bit, and removed in stage 6.

The constraint is soft. While the equalizer converges, M_r settles at a small
offset from R_r, set by the part of each step's moment that the shift leaves
and by the rounding.

Neither the centroid nor the reader offset may drift while a zone carries
over. The centroid of branch r in taps is P_r = M_r / C_r, where C_r is the sum
of the active coefficients of the branch. The delay of reader r in bits is
d_r / T, where d_r is its offset (OFFSETr, section 6) and T the zone's nominal
period in samples. One tap is one bit, so both are in taps. A multi-sector
test of one zone, with a preset load on the first sector only and at least ten
further sectors of at least 2,000 data bits each, reads both at the end of
every sector. It checks every reader whose C_r is at least 128 (0.25) at the
end of every sector. The test passes when, for every such reader, P_r and
d_r / T each move by less than 0.02 tap per sector on average (the change from
the end of the first sector to the end of the last, divided by the number of
sectors in between) and never by more than 0.25 tap from their values at the
end of the first sector.

8.9 Gain restore after a reader leaves
======================================

The monic target fixes the level that the combined sample must reach, and
every branch carries a share of it. When a reader leaves the live set, its
branch drops out of the sum and the combined gain falls by that share at
once. The coefficients adapt only in the data of a sector that found sync
(section 8.5), so a large loss is not adapted away. The engine therefore
scales the remaining branches by the gain that left, as soon as the live set
shrinks and adaptation is allowed, and restarts the acquisition steps. A
reader that returns takes its share back from the others. The restore is in
``urn_adapt_restore``.

8.9.1 Start
-----------

The engine keeps the set L of readers that the coefficients are scaled for.
L changes only on the cycles given in this section. A preset load on cycle S
stops the engine, sets L to ``mask_i`` and clears every record of section
8.9.4, because the zone's presets are made for its own reader set. After
reset L is empty, the engine is idle and no record is held.

The restore and its undo are gated by F, the bit ``glb.freeze.coef`` of
``cfg_i`` as it stands on the cycle, not by the copy registered on cycle S
(section 8.3). The register block changes ``cfg_i`` and ``mask_i`` on the
same cycle at a sector start (section 2.5), so a change of the mask is
judged with the freeze bit of the sector in which it happened. While F is
set, L holds. A reader that leaves or returns under the freeze is therefore
restored or undone on the first cycle on which F is clear, which is the
start of the first sector whose configuration clears the freeze.

On every cycle on which the engine is idle, F is clear and no preset is
loaded, the engine takes the first of the actions below whose condition
holds.

1. Restore: ``mask_i`` lacks a reader of L, and at least one reader of L is
   in ``mask_i``. O = L and K = L AND ``mask_i`` are registered, L becomes K,
   and a count N starts at 0 on the next cycle and rises by one per cycle.
2. Undo: ``mask_i`` holds a reader that L lacks and that has a record
   (section 8.9.4). The undo starts for the lowest-numbered such reader.
3. Otherwise L becomes L OR ``mask_i``. A reader that joins without a record
   is taken into L with no scaling. A reader of L that has left ``mask_i``
   stays in L while no reader of L is in ``mask_i``, so its loss is restored
   as soon as one of them is back.

A restore covers a dead event, which removes the reader from ``mask_i``
(sections 2.5 and 3), and a zone entry whose ``reader_en`` drops a reader at
a sector start without ``load_preset``. L does not change while the engine
runs, so a loss or a return in that time is handled when it is idle again.
Several readers that return together are undone one after the other, each
undo starting on the cycle after the previous one ends.

8.9.2 Gain of a branch
----------------------

The gain of branch r against the bits is its coefficients correlated with
the reader's bit response. The offset tracker gives the response of every
reader at the 16 lags of the FIR span as R'_r(i) on ``resp_i`` with a pulse on
``resp_valid_i`` at the end of every block of 31 data beats (section 6.10.1).
Lag i is the sample that tap i multiplies, so the correlation of the branch
output with the decisions is its taps weighted with the response, up to a
factor common to every reader.

One block holds 100 to 240 bits, and the engine averages the blocks with a
weight of 1/8. For every reader r and lag i it keeps the
newest block Q_r(i) (s16) and an average U_r(i) (s19). On a cycle with
``resp_valid_i`` high, no preset load, ``mask_i[r]`` high and every reader of
L in ``mask_i``, from the values before the cycle,

   U_r(i) = U_r(i) + Q_r(i) - (U_r(i) >>> 3)

   Q_r(i) = ``resp_i[r][i]``

U never leaves the s19 range. The restore uses the response

   Rm_r(i) = U_r(i) >>> 3      (s16)

which weights the blocks by 1/8, 7/64, 49/512 and so on, newest first, but
takes in a block only on the pulse after its own. The last block of a reader
that dies can already hold beats after its signal was lost (the dead test's
second death gave a last block with a response near zero), so it is left out.
Q and U of a reader hold while it is out of ``mask_i``, so the later restores
of a returned reader read its response from before the loss. Q and U of every
reader hold while a reader of L is out of ``mask_i``, which is the case while
a loss waits for the freeze to clear. The decisions of that time come from an
output that lacks the lost branch, and the restore must read the responses
from before the loss. A preset load on cycle S clears Q and U, also when a
pulse falls on that cycle, because the responses of the previous zone do not
fit the new presets. Both are zero after reset and carry over across sectors
without ``load_preset``. Until the second pulse after a reset or a preset
load, U is zero and no restore changes the gain.

Let c_r[t] be the accumulator as read on the cycle on which N = floor(t / 4),
cut to its upper ten bits (A[23:14], floor), and zero outside the branch's
active window. With Rm_r(t) formed from U as it stands on the same cycle,

   g_r = sum over taps t of c_r[t] x Rm_r(t)      (s30)

   P_O = sum over r in O of g_r      P_K = sum over r in K of g_r      (s32)

and the scale G, an unsigned 12-bit value with 8 fractional bits, is

* 256 (1.0) when P_K or P_O is zero or negative,
* 4095 when P_O >= 16 x P_K, and
* floor(256 x P_O / P_K) otherwise.

A reader whose branch cancels interference can have a negative g_r. When it
leaves, G is below 1.0 and the kept branches are turned down.

8.9.3 Scaling
-------------

Taps 4j to 4j + 3 of every branch r in K whose window holds them are scaled
on the cycle on which N = 26 + j (j = 0 to 3). The accumulator A read on the
cycle on which N = 22 + j is replaced by

   A' = clamp((A x G + 128) >>> 8)

which is rounded to nearest with halves up and clamped to the accumulator
range. A clamp raises ``coef_sat_o[r]`` as an update clamp does (section
8.6). The write takes the place of any update of the tap on that cycle, and
updates of the tap on the four cycles before it are lost. On the cycle on
which N = 29 the engine returns to idle and the count B of section 8.6 is
cleared, so the next ``mu_switch`` adapted bits use the acquisition steps. The
centroid reference R_r of every branch is retaken from the moment pipeline
two cycles later, as after a preset load (section 8.8), so the scaled moment
is not pulled back.

8.9.4 Undo
----------

A reader that returns, for example when software clears its ``STICKY.DEAD``
bit, still has the coefficients it had when it left, so it carries the share
of the level that it carried then. The branches in L must give that share
back. The engine therefore keeps a record for every reader that a restore
took out of L. A record holds a valid flag and two s32 values, V_r and W_r.
On the cycle on which N = 29 of a restore, every reader r in O and not in K
gets a valid record with

   V_r = P_O - g_r      W_r = P_O

from the sums of section 8.9.2, so V_r / W_r is the part of the level that
the rest of O carried when r left.

An undo for reader j (section 8.9.1) registers K = L AND ``mask_i``, clears
the record of j, and adds j to L. P_O is set to V_j and P_K to W_j, and N
starts at 8 on the next cycle. The rules of sections 8.9.2 and 8.9.3 then
scale K by G = floor(256 x V_j / W_j), with the same checks, from N = 22, and
clear B on N = 29. An undo writes no record.

Every return therefore scales L by one minus the share of the returning
reader, which gives the target's level back after any sequence of losses
and returns, in any order, as long as the bit responses hold. With three
equal readers, the loss of reader 0 scales readers 1 and 2 by 3/2 and that of
reader 1 scales reader 2 by 2, with V / W of 2/3 and 1/2. When reader 1
returns first, reader 2 is scaled by 1/2, and the return of reader 0 scales
readers 1 and 2 by 2/3, so each branch carries 1/3 of the level again. In the
other order, the return of reader 0 scales reader 2 by 2/3 and that of reader
1 scales readers 0 and 2 by 1/2. The branches then carry 1/6, 1/2 and 1/3
of the level, and the LMS shares it out again.

An undo leaves the records of the other readers that are still out held. A
record is cleared only by the undo of its own reader or by a preset load,
and it is written again when its reader leaves again. A reader in L never
has a record.

8.9.5 Pipeline
--------------

The table gives the cycles of one restore, counted by N from the cycle after
the start.

=========  ============================================================
N          Work
=========  ============================================================
0 to 3     Taps 4N to 4N + 3 of every branch read, cut and windowed,
           with their lags of the averaged response
1 to 4     c_r[t] x Rm_r(t) of the four taps
2 to 5     Sums over the four taps, per branch
3 to 6     g_r accumulated per branch
3 to 6     Sums over the branches of O and of K
4 to 7     P_O and P_K accumulated
8          Checks of P_O and P_K, remainder P_O >>> 4, first cycle of an
           undo
9 to 20    One quotient bit per cycle, restoring division by P_K
21         G registered
22 to 25   Four taps of every branch read
23 to 26   Products with G of the upper and lower 12 bits of each
24 to 27   Lower product rounded
25 to 28   Scaled value summed and clamped
26 to 29   Four taps written
29         B cleared, records written, centroid reference taken two
           cycles later
=========  ============================================================

The restore takes 30 cycles and an undo 22, so a mask changed at a sector
start is restored before the sync mark. With three readers it holds 12
multipliers of 10 x 16 bits for the gains and 24 of 12 x 12 bits for the
scaling, and the division compares 33-bit values. The averages add 48 sums
of 19 bits, one per reader and lag, which act only on a pulse.

8.9.6 Results
-------------

A first version took the share from the coefficients alone, as the
projection of the kept branches on the combined filter before the loss,
sum over t of C_K[t] x C_O[t] against sum over t of C_O[t]^2 with C_O and
C_K the tap sums over O and K. That is the share only when every branch is a
multiple of one filter. In ``make test-top-deadeach-urn_tdmr3`` it scaled the
kept readers by 6.04 when reader 0 died, where a probe of the model that
correlated each branch with the last block's response gave their share of the
gain as 8% (g_r of 1,885,906, 273,687 and -108,149), which would take a scale
of 12.4. Reader 2 cancels interference, and its branch has a negative gain.

The table gives the output's gain against the true bits over a sector with
the restore of this section, from the top-level tests ``deadfig`` (every
reader at 20 dB) and ``deadbest`` (the leaving reader at 30 dB and the
others at 20 dB). The reader dies at data bit 1,000 of sector 2.

=====================================  ========  ========
Run                                    Sector 1  Sector 2
=====================================  ========  ========
``make test-top-deadfig-urn_tdmr3``    23.4      23.3
``make test-top-deadfig-urn_tdmr2``    23.6      22.7
``make test-top-deadbest-urn_tdmr3``   23.5      22.7
``make test-top-deadbest-urn_tdmr2``   23.8      22.3
=====================================  ========  ========

No sector 2 slips. Later sectors of ``deadfig`` on both builds and of
``deadbest`` on ``urn_tdmr3`` slip after a period load, at the lock margin of
section 6.9.1. In ``deadeach`` the sector in which reader 0 dies at data bit
1,400 shows an output of -0.1 dB against the true bits on ``urn_tdmr3``
(-2.4 dB with the projection), because the scale of the weak branches raises
their noise with their gain. Its data are not judged, and the returning
reader gives its share back before the next sector.

The gain restore tests run readers of equal level at 0.5 LSB noise in a
carry-over zone and fit the output to the target over the first 300 and the
last 500 data bits of every sector after an event. In ``freezeloss`` the last
reader dies under the freeze, in ``freezemask`` one commit lifts the freeze
and drops a reader, in ``twoloss`` two readers leave and return, and in
``restorelevel`` a reader leaves for one sector, twice in each of three zones
at 45%, 70% and 95%. The table gives the output's gain against the target's
level over those spans (seed 1).

=========================================  ================
Run                                        Gain
=========================================  ================
``make test-top-freezeloss-urn_tdmr3``     0.988 to 1.000
``make test-top-freezeloss-urn_tdmr2``     0.992 to 0.996
``make test-top-freezemask-urn_tdmr3``     0.992 to 1.003
``make test-top-freezemask-urn_tdmr2``     1.000 to 1.009
``make test-top-twoloss-urn_tdmr3``        0.988 to 0.995
``make test-top-twoloss-urn_tdmr2``        0.987 to 1.002
``make test-top-restorelevel-urn_tdmr3``   0.971 to 1.015
``make test-top-restorelevel-urn_tdmr2``   0.848 to 1.006
=========================================  ================

The restore misses on ``urn_tdmr2`` at 95%. Its shares are right, a scale of
2.0 for the kept reader, but that branch's main tap of 1,225 would become
2,450 and clamps at 2,047 (COEF_SAT is raised). The output then gives 0.848
to 0.862 of the level while the reader is out, and 0.898 to 0.929 after its
return, because the undo halves the clamped tap. The zones at 45% and 70%
give 0.983 to 1.006 on that build.

8.9.7 Erased-lane scales
------------------------

The combiner scales a lane that only the readers of a set K feed by the
reciprocal of their share of the level (section 7.3). The engine forms that
scale for every proper subset of the live readers from the branch gains of
section 8.9.2 on a sweep of 20 cycles, which runs without a pause from reset
and restarts on the cycle after a preset load. Let s be the step of the sweep
(0 to 19). On step 0 the engine registers M = ``mask_i``. For every reader r
and tap t, on the step s = floor(t / 4),

   g_r = sum over taps t of c_r[t] x Rm_r(t)      (s32)

   d_r = sum over taps t of a_r[t]      (s32)

with c_r[t] and Rm_r(t) as in section 8.9.2 and a_r[t] the accumulator's
upper 12 bits (A[23:12], floor), both zero outside the branch's active
window. The averaged response is zero from a preset load until the second
block of data, so when the sum of g_r over M is not positive the engine
takes d_r in place of g_r, which gives the shares of readers with the same
response. With the chosen gains, P_M is their sum over M and P_K their sum
over K. The scale m of K, an unsigned 10-bit value with 6 fractional bits,
is

* 64 x N / \|K\| when P_K or P_M is zero or negative, with N the number of
  readers in M (128, 192 or 96),
* 1023 when P_M >= 16 x P_K, and
* floor(64 x P_M / P_K) otherwise.

The table is published on step 19 when M still equals ``mask_i``, no gain
restore ran (section 8.9.5) and ``mask_i`` did not change on any step of the
sweep. Then ``scale_o[K]`` takes m for every proper subset K of M, every other
entry takes 64, and ``scale_mask_o`` takes M. A sweep that fails these
conditions publishes nothing, because its gains mix coefficients of two
scalings. A preset load clears ``scale_mask_o``, so the combiner uses N / K
until the first sweep after the load is published, which is 21 cycles after
the load, so at most 168 baud samples into the sector. After reset ``scale_o``
and ``scale_mask_o`` are zero.

The table gives the work of each step.

=========  ============================================================
Step       Work
=========  ============================================================
0          M registered, gains cleared
0 to 3     Taps 4s to 4s + 3 of every branch read and windowed, with
           their lags of the averaged response
1 to 4     c_r[t] x Rm_r(t) of the four taps
2 to 5     Sums over the four taps, d_r accumulated
3 to 6     g_r and its sum over M accumulated
7          Gains chosen, P_M and P_K of every subset registered
8          Checks, remainder P_M >>> 4
9 to 18    One quotient bit per cycle, a divider per subset
19         Table published
=========  ============================================================

With three readers the sweep holds 12 multipliers of 10 x 16 bits and six
dividers of 33 bits, and with two readers 8 multipliers and two dividers.

8.10 Synthesis and verification
===============================

The unit was synthesized alone with three readers at the slow corner for the
1,739 ps clock (``make syn-unit UNIT=urn_adapt``), with the gain restore and
the erased-lane scales of section 8.9. The table gives the result as
estimated by synthesis before layout.

==============================  =======================================
Measure                         Value
==============================  =======================================
Cells                           239,230
Registers                       33,612
Slack at 1,739 ps               -41 ps
Slack at 1,539 ps               -59 ps
Worst path at 1,739 ps          Quotient step of the gain restore
Worst path at 1,539 ps          Quotient step of the erased-lane scales
==============================  =======================================

The layout of the unit (``make pnr-urn_adapt``) meets 1,739 ps with 14.8 ps
to spare at the slow corner. The quotient steps of sections 8.9.5 and 8.9.7
are the longest paths, because each is one 33-bit subtraction, which
synthesis builds as a ripple chain, and the six dividers of the scales make
the unit larger, which lengthens the estimated wires. Without the
erased-lane scales the unit had 227,473 cells and 31,979 registers, with
+12 ps at 1,739 ps and +21 ps at 1,539 ps. The erased-lane scales
synthesized alone (``make syn-unit UNIT=urn_adapt_share``) have 10,944
cells and 1,633 registers and meet 1,739 ps with 18 ps to spare. Each of
their dividers has its own copy of the dividend's low bits, because one
register that fed all six set the latest path of ``urn_adapt`` at 36 ps
past 1,739 ps.

Before the gain restore the unit had 198,881 cells and 27,498 registers, with
+15 ps at 1,739 ps and +3 ps at 1,539 ps, where the worst path ran from the
``deep_i`` port into the error (stage E).

The gain restore synthesized alone (``make syn-unit UNIT=urn_adapt_restore``)
has 25,817 cells and 4,464 registers and meets 1,739 ps with 8 ps to spare.
At 1,539 ps (``make syn-stages UNIT=urn_adapt_restore PERIOD=1539``) every
path between its registers meets the clock, the worst being the product with
G at +20 ps. Every branch has its own copy of G, because with one register,
which fanned out to all 24 products, that path missed the shortened clock of
``urn_adapt`` by 13 ps. The path from ``tap_en_i`` to ``write_o`` misses by
11 ps, because the port delays of the unit leave it 20% of the period. In ``urn_adapt`` that path runs from the window register
through one gate into the accumulator select. The division forms one
quotient bit per cycle, so its longest path is one 33-bit subtraction.

Synthesis spends spare time on smaller cells, so the slack at 1,739 ps stays
small whatever the logic depth. The margin is therefore measured with the
clock shortened by 200 ps, the port delays kept at 40% of 1,739 ps (``make
syn-stages UNIT=urn_adapt PERIOD=1539``). Without the erased-lane scales the
unit met that clock with 21 ps to spare, so its margin at 1,739 ps was about
200 ps, and with them it is about 140 ps. Before stage 6 of
section 8.7 it missed the shortened clock by 15 ps in stage 2 of the
gradients, with 183,851 cells and 25,965 registers. Before the live copies
had a stage of their own it met that clock with 12 ps to spare, with the worst
path in stage 1 of the gradients, which that stage does not touch.

Several choices in the update path come from timing. Each sample is split into
a signed upper and an unsigned lower half of five bits, and stage 1 forms the
products of each half summed over a lane pair. The full products summed in
pairs missed the shortened clock by 81 ps. Stage 2 joins the halves of two
lane pairs, and stage 3 adds the two sums, because a single eight-input lane
sum missed the full clock by 23 ps. Every multiplier pair takes its two samples
from its own register, and every eight taps of a branch take the error from
their own register, written in stage E. With one shared window register the
sample fanned out to eight products, and the path from it was the longest of
the unit before buffer repair (-288 ps against -120 ps with the copies, at the
cost of about 3,500 registers). With one error register per branch, stage 1
missed the shortened clock by 30 ps. Every tap has its own register of the coefficient shift,
which a single register drove into 48 shifters. The discard of the target and
count updates is decided a cycle ahead from the marker delay line. The clamp
flags leave a cycle after the clamp because the sixteen-input OR behind the
accumulator add missed by 2 ps. The delay lines, the error, the target sums
and stages 4 to 6 are in ``urn_adapt_step``, which holds the gradient
products and lane sums in ``urn_adapt_grad``. The branch centroid of section
8.8 is in ``urn_adapt_centroid``, the gain restore of section 8.9 in
``urn_adapt_restore`` and the erased-lane scales of section 8.9.7 in
``urn_adapt_share``. The sector fields, the accumulators of stage 7 and the
live copies stay in ``urn_adapt``. The offset tracker takes the delayed FIR input samples
(``x_deep_o``, cycle D) from a register of its own. The sixth stage, the
copies and the split products cost about 6,700 registers over the five-stage
update, which had 160,515 cells and 17,833 registers.

The step shift has a stage of its own, because with the shift, the centroid
correction and the step limit in one stage the path missed the clock by 193 ps
in the synthesis of the whole design (``make synth``). Synthesis builds a sum
as one ripple chain, so the step sum of stage 5 and the accumulator difference
of stage 7 are carry selects. Each forms its upper half for both carries of
the lower half and takes the one that the lower half's carry selects. As plain
sums they missed the shortened clock by 117 ps and 94 ps. The seventh stage
costs about 1,450 registers.

The live copies take the accumulators' registered value in stage 8 rather
than their next value, because the path from the accumulators through the
difference, the clamp and the load select into the copies missed the clock
by 141 ps in the synthesis of the whole design. The copies existed before,
so their stage adds no register. With it no path into the copies fails in
the synthesis of the whole design, and the worst path of the unit before
repair is the step-size shift from the bit count, at -105 ps (urn_tdmr3).

The step's own moment of section 8.8 follows the same rules. Stage 5 sums it
in a carry-save tree of the weights' power-of-two terms per branch, which ends
in a carry-select sum, and stage 6 subtracts up to two shifted terms of the
rounded quotient through one carry-save level and a carry-select sum. At
1,539 ps the latest path of the unit runs from the window register into the
moment tree of stage 5. Stage 6 and the moment trees cost about 1,530
registers and 15,000 cells.

The unit testbench (``dv/unit/adapt``) closes the loop through ``urn_comb``
with three readers on a channel with a different five-tap pulse per reader and
noise, and replaces the detector with the true bits delayed by LAT_PDET_DEEP.
The beats are generated LAT_INTERP cycles ahead of the combiner input, so that
``win_mark_i`` leads ``interp_ctl_i`` as in the core. A C model written from
this section runs cycle by cycle on the same inputs, and ``coef_o``,
``target_o``, ``err_o``, both clamp flags, the count B and the two shifts of
the schedule are compared on every cycle.

The run starts with twelve sectors in one zone, a preset load on the first
only. The first sector runs 14,000 beats, so the equalizer converges from the
zero preset and the count saturates at 65,535 within it, with ``mu_switch`` at
65,535, so the switch to the tracking steps happens there. The other eleven
run 1,200 beats. Eight
single sectors follow: a new zone with only the coefficients frozen, a
carry-over sector with only the target frozen, a reset in mid-sector, a zone
whose tracking shift is 17 and which switches within the sector, a carry-over
sector with zero shifts that drives coefficients and taps into their clamps, a
zone with ``mu_switch`` = 0, a carry-over sector with both freeze bits set, in
which B must hold, and a zone whose load restarts the count from the tracking
steps. Tap windows, target lengths 3 to 5, lane counts 0 to 8, erased beats and
mask changes are random, and the C model restores and undoes the gain of
section 8.9 as the unit does. Every 31 to 40 cycles the testbench drives a
block of bit responses on ``resp_i``, each reader's pulse at the decision
delay times 12 with noise of up to 8 LSB. Besides the comparisons, the run
fails unless it sees at least three switches to the tracking steps, one
restart by a preset load, two carry-over sector starts that keep the tracking
steps, a saturated count, a gain restore, an undo, a restore of a loss held
by the freeze and an undo that leaves another record held. The scale table of
section 8.9.7 and its live set are compared with the model on every cycle,
and the run fails unless a table is published with an entry more than 1/8
away from N / K (2,373 such entries in 832 tables).

The target adapts far enough from the zone's taps that the leak of section
8.6 acts, and the run fails against a model whose leak shift is 15.

The run also checks that the error power falls by more than 13 dB between the
start of the first sector and the end of the twelfth, that the first moment of
every branch stays within 200 coefficient LSB x taps of the zero reference,
and the drift rule of section 8.8 on the centroid over the twelve sectors. The
run measures the update delay of section 8.7 after every preset load that
leaves something to adapt. Cycle D is that of the first beat of the sector
whose error shows a contributing lane. No accumulator may change before cycle
D + 8, and one must change on it. On every cycle that follows neither a
preset load nor a reset, ``coef_o`` and ``target_o`` must equal the
accumulators of the cycle before, so the outputs show the update from cycle
D + 9. The run fails unless at least four loads are measured.

The seed sets the first zone's windows and target length, and a 3-tap target
with a 14- or 16-tap window pushes the centroid hardest during acquisition.
``make test-unit-adapt-seeds`` therefore runs the testbench at seeds 1 to 8,
and ``make test`` includes it. The table gives the figures of seeds 1 to 8,
the moment in coefficient LSB x taps, in the simulator (``make
test-unit-adapt-seeds``) and in the coverage run's simulator
(``dv/coverage/run_coverage.sh`` with ``COV_SEED`` set). The simulator's
figures are from the sources with the gain restore of section 8.9, where every
seed made 6 to 11 restores and 3 to 9 undos. The coverage run's figures are
from the sources before it and were not measured again. Every run measured
five loads, each with the update on the outputs nine cycles after D.

==============================  ====================  ====================
Measure                         Simulator             Coverage simulator
==============================  ====================  ====================
Largest first moment            28 to 82              49 to 96
Centroid drift per sector       0.0002 to 0.0033 tap  0.0003 to 0.0028 tap
Largest centroid excursion      0.012 to 0.055 tap    0.014 to 0.146 tap
==============================  ====================  ====================

Before the removal of each step's own moment (section 8.8), the largest first
moment reached 249 at seed 6 in the simulator and 226 at seed 2 in the
coverage run's simulator, past the bound.
The main target tap is checked against the zone's value on every cycle after
the first load. Assertions in the unit check that every clamp raises its flag
two cycles later, that the main tap changes only on a load, that every copy of
the live values equals the accumulators of the cycle before, or the preset
after a load, and that every copy of the shift equals its master.
A reset in the middle of a sector checks that every output is zero in reset,
and the model restarts with the unit. The two-reader configuration is not
simulated, and the reader offset of section 8.8 is not part of this unit.
