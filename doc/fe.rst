=====================
3 Reader front end
=====================

Every reader has its own front end (``urn_fe``, parameter ``READER``). It takes
the registered ADC beat of its reader and corrects each of the eight sample
lanes in the order DC removal, gain and MR asymmetry correction. It also detects
thermal asperities (TA) and dead readers. The output beat carries eight 8-bit
samples and an erasure flag, and leaves exactly LAT_FE = 5 cycles after the beat
entered. The sector marker of the beat travels with it unchanged.

3.1 Ports
=========

The table lists the ports. All outputs are registered.

==============  ======  ==================  ===========================================
Port            Dir     Type                Meaning
==============  ======  ==================  ===========================================
adc_i           in      urn_adc_beat_t      Registered ADC beat: valid, overload, 8 lanes
mark_i          in      urn_mark_t          Marker of that beat
cfg_i           in      urn_sector_cfg_t    Active configuration
mask_i          in      logic               Reader enabled and not dead (live)
fe_o            out     urn_fe_beat_t       Corrected samples and erasure flag
mark_o          out     urn_mark_t          Marker, LAT_FE cycles after mark_i
ta_o            out     logic               Beat on fe_o is erased (TA or valid low)
ta_start_o      out     logic               Pulse: a TA starts on the beat on fe_o
dead_o          out     logic               Pulse: the reader is declared dead
==============  ======  ==================  ===========================================

3.2 Conventions
===============

A beat b enters on cycle c, when it is on ``adc_i``. Stage k (1 to 5) is the
logic between pipeline register k-1 and pipeline register k, and beat b is in
stage k on cycle c+k-1. The beat leaves on ``fe_o`` on cycle c+5.

All arithmetic is two's complement, and sN and uN name N-bit signed and
unsigned integers. ``>>>`` is an arithmetic right shift, which
rounds toward minus infinity. ``sat_N(x)`` clamps x to the range of an N-bit
signed integer. Every sum below is computed at a width that cannot overflow
before the stated saturation.

A beat is *active* when its marker has ``in_sector`` set, ``servo`` clear and
``mask_i`` was high on the cycle the beat entered. The loops, TA detection and
dead detection act only on active beats. On every other beat they hold their
state, and nothing is counted.

Every beat is processed with the configuration of the sector it belongs to:
each stage takes its own fields from ``cfg_i`` when the sector's first beat
(``sos``) enters that stage. Beats of the previous sector still in the pipeline
finish with their own values. The fields are ``dc_mu``, ``gain_mu_acq``,
``gain_mu_trk``, ``gain_target``, ``asym[READER]``, ``ta_sum_thr``,
``ta_ovl_thr``, ``ta_hang``, ``ta_max``, ``ta_dead``, ``dead_level``,
``dead_beats``, ``rate``, and from the global part ``preamble_len``,
``freeze.dc`` and ``freeze.gain``. Before the first sector after reset every
field reads as zero.

During reset every output is zero. The pipeline registers then hold beats
with valid low and a zero marker, so the first four clock edges after reset
put erased beats on ``fe_o``: ``fe_o.erase`` and ``ta_o`` set, samples and
marker zero, no pulses. The beat on ``adc_i`` at the first edge leaves with
the fifth edge, as every beat does.

3.3 Datapath
============

The table gives the word length of every value on the sample path, for one
lane with ADC sample a.

============  ============  ======================================================
Value         Format        Definition
============  ============  ======================================================
a             s6            ADC sample
D             s18           DC offset state, ADC LSB x 2^-12
u             s9            4a - (D >>> 10), quarter ADC LSB (never overflows)
GA            u20           Gain state
G             u12           GA[19:8], gain G/256 (0 to 15.996)
p             s21           u x G
w_g           s8            sat_8((p + 512) >>> 10)
q             u15           w_g x w_g
m             s23           asym[READER] x q
w             s8            sat_8(w_g - ((m + 4096) >>> 13))
out           s8            0 when the beat is erased, w otherwise
============  ============  ======================================================

With G = 1024 (gain 4.0), the ADC full scale maps to the output full scale. The
asymmetry coefficient is signed, and w_g^2 x asym / 8192 is subtracted, so a
positive coefficient reduces positive and negative peaks alike by the square
term.

The register stages are listed below.

=====  =====================================================================
Stage  Work
=====  =====================================================================
1      u of every lane from the DC state (section 3.4), or u = 4a for the
       ``sos`` beat of a load
2      p = u x G. Beat sums for the DC loop, TA and dead detection
3      w_g and q = w_g^2. DC state update. TA and dead state machines
4      m = asym[READER] x q as two parts. Gain error and gain step
5      w. Gain state update. Erased lanes forced to zero
=====  =====================================================================

Stage 4 registers m as two parts, asym[READER] times the low eight bits of q
(unsigned) and asym[READER] times its high bits, and each lane holds its own
copy of asym[READER]. Each lane also holds its own copy of G, which takes the
next value of the gain state in the same cycle as GA, or the initial gain one
cycle before GA on a load (section 3.6), so stage 2 reads G on the same beat
as it would read GA. Stage 5 forms w_g - ((m + 4096) >>> 13) as
(w_g x 8192 + 4095 - m) >>> 13, one sum that takes both parts, which gives the
same value.

3.4 DC loop
===========

The DC loop integrates the mean of the corrected samples u. For beat b the
stage-2 sum is S = sum of u over the eight lanes (s12). The step is S x 128
(s19) shifted right by ``dc_mu`` and rounded to nearest, with halves rounded up:

    dD = (S x 128 + 2^(dc_mu-1)) >>> dc_mu (s19)

When ``dc_mu`` is 0 no rounding term is added and dD = S x 128. The step is
rounded because a shift alone biases every step by half an LSB of D toward
minus infinity, which holds the DC state off zero and lets the correction
D >>> 10 change between two codes while a sector runs. The correction itself
is not rounded. The rounded step equals (S x 128) >>> dc_mu plus bit
dc_mu - 1 of S x 128, which is zero for ``dc_mu`` up to 7. That bit is
registered with the step at the end of stage 2 and enters the state addition
of stage 3 as its carry-in, so the rounding needs no adder of its own. In
stage 3 the state becomes D = sat_18(D + dD) when the beat is active, valid, not held by TA
(section 3.7) and ``freeze.dc`` is clear. The update is written at the end of
cycle c+2, so beat b+3 is the first beat whose u uses it.

3.5 Gain loop
=============

The gain loop drives the mean absolute value of w_g toward ``gain_target``. For
beat b the stage-4 error is E = sum over the eight lanes of
(gain_target - abs(w_g)) (s12, with gain_target unsigned). The step is
E x 256 (s20) shifted right by mu and rounded to nearest in the same way as
the DC step:

    dGA = (E x 256 + 2^(mu-1)) >>> mu (s20)

Here mu is ``gain_mu_acq`` for beats of the preamble and ``gain_mu_trk`` after
it, and no rounding term is added when mu is 0. The rounding removes the same
half-LSB bias from the gain state. The rounding term is bit mu - 1 of
E x 256, zero for mu up to 8, and it is registered with the truncated step at
the end of stage 4 and enters the state addition of stage 5 as its carry-in. In
stage 5 the state becomes GA = GA + dGA, clamped to 0 to 2^20 - 1, when the
beat is active, valid, not in TA and ``freeze.gain`` is clear. The update is
written at the end of cycle c+4. The product p of beat b+4 is the first to use
it.

``gain_target`` should be the mean absolute level of w_g over the data at the
gain that the presets assume, which is 4.0 after a preset load. The preamble
is a periodic pattern whose mean absolute level is not that of the data, so a
preamble step larger than the data's pulls the gain off that level on every
sector, and the slow data step does not bring it back within the sector.
``gain_mu_acq`` should therefore be no smaller than ``gain_mu_trk`` unless
``gain_target`` is calibrated on the preamble. The zones of the tests use 12
for both. With ``gain_mu_acq`` at 8 the gain settled 0.9% to 1.5% below 4.0
at 40%, and with 12 it stays within 0.3% of 4.0 at every rate
(``make test-gen-budget``).

The preamble is counted in bits from the sector start. A bit counter B (u25,
bits x 2^-12) is 0 for the ``sos`` beat. A beat is in the preamble when
B < preamble_len x 2^12 on that beat, and an active beat in the preamble adds
8 x rate[23:12] to B after its own test. Valid is not checked for this count.
B stops on the first beat that is no longer in the preamble, so it neither
wraps nor saturates. Its largest value is below 2^24 + 2^15. Beats before the
first ``sos`` after reset use ``gain_mu_trk``.

3.6 Loading and carry-over
==========================

When the ``sos`` beat enters with ``cfg_i.load_preset`` set, the loop states
load their initial values: D = 0 (its u already uses it) and GA = 2^18 (gain
4.0, first used by the ``sos`` beat's p). A load discards every update of an
earlier beat that has not been written yet. Without ``load_preset`` the
states carry over from the previous sector. After reset D = 0 and GA = 2^18.

3.7 Thermal asperity detection
==============================

TA detection watches a low-passed beat sum and an overload count, both updated
in stage 2 by every active, valid beat and cleared by the ``sos`` beat before
its own update.

* The low-pass state L (s13) follows L = L + ((S - L) >>> 2), with S the
  stage-2 sum of u.
* The overload count O (u4) increments (saturating at 15) on a beat with
  ``overload`` set and decrements (not below 0) on a beat without.

The ``sos`` beat clears L and O even when it is not active. In stage 3 the TA
condition of the beat is abs(L) > ta_sum_thr, or O >= ta_ovl_thr with
ta_ovl_thr not zero, where L and O include the beat itself. The state machine
below runs on active, valid beats and holds on others. The ``sos`` beat resets
it (and the quiet counter of section 3.9) whether or not it is active, and then
runs it from the idle state when it is active and valid.

=================  =======================  =========================================
State              Beat                     Action
=================  =======================  =========================================
idle               condition                enter TA, ``ta_start_o``, H = 0, N = 1
idle               no condition             stay idle
in TA              condition                H = 0, N = N + 1
in TA              no condition, H < hang   H = H + 1, N = N + 1
in TA              no condition, H = hang   leave TA, the beat is not in TA
=================  =======================  =========================================

H counts beats back inside the thresholds, hang is ``ta_hang``, and N (u13,
saturating) counts the beats of the TA. N of a beat is its value after the
beat's own update, so the first TA beat has N = 1. A TA therefore ends
``ta_hang`` beats after both measures are back inside: with the first inside
beat k, beats k to k + ta_hang - 1 are still in TA and beat k + ta_hang is
clear.

Only an active, valid beat can be in TA. A beat that is not active is never
in TA, whatever the held state, so its erasure flag is its valid low alone.
A beat in TA is erased. Its output samples are zero, and the DC and gain loops
and the reader's alignment (through ``ta_o`` and the erasure flag) hold.

A lasting DC step above the threshold would start a TA that holds the very loop
that removes it, and a shorted element sits at full scale with overload
asserted for good. Two zone limits bound a TA for this reason.

* When ``ta_max`` is not zero, the DC loop runs again on TA beats with
  N > ta_max, N taken after the beat's own update. The samples stay erased
  and the gain loop still holds. A DC step is then removed, the sum returns
  inside and the TA ends after its hangover.
* When ``ta_max`` and ``ta_dead`` are both non-zero, the TA beat with
  N = ta_max + ta_dead raises ``dead_o``. The register block then masks the
  reader.

3.8 Valid low
=============

A beat with ``valid`` low is erased like a TA beat. It does not update L, O,
the TA state machine or the loops, and it raises no ``ta_start_o``.
``ta_o`` is high for every erased beat, TA or valid low, so that the alignment
loop holds in both cases. ``fe_o.erase`` equals ``ta_o``.

The erasure flag of every beat follows from the table below.

======================================  ===================================
Beat                                    ``fe_o.erase`` and ``ta_o``
======================================  ===================================
Active, valid high                      1 when the beat is in TA, else 0
Active, valid low                       1
Not active (outside a sector, servo,    valid low, whatever the held TA
or ``mask_i`` low)                      state
======================================  ===================================

3.9 Dead reader
===============

The level of a beat is the mean absolute value of u, (sum over lanes of
abs(u)) >>> 3 (u9), formed in stage 2. In stage 3 an active beat is quiet when
its level is below ``dead_level`` or its valid is low. A quiet counter (u12)
counts consecutive quiet beats, is cleared by a beat that is not quiet, and is
reset by the ``sos`` beat before its own count. When ``dead_beats`` is not zero,
the beat that brings the counter to ``dead_beats`` raises ``dead_o``, once. The
counter then stops at that value until it is cleared. When ``dead_beats`` is
zero the counter does not count, so it stays at zero from the ``sos`` beat on,
and ``dead_o`` is never raised by it.

``dead_o`` and ``ta_start_o`` are one-cycle pulses aligned with the beat on
``fe_o`` that caused them. The register block keeps the dead status sticky and
removes the reader from ``mask_i``. A masked reader's beats are not active, so
its loops, TA and dead detection hold.

3.10 Latency summary
====================

The table collects the cycle on which each state update of beat b (entering on
cycle c) is written, and the first beat that sees it.

==================  ============  ======================
Update              Written at    First beat using it
==================  ============  ======================
DC state D          end of c+2    b+3
Gain state GA       end of c+4    b+4
L, O                end of c+1    b (its own TA test)
TA and dead state   end of c+2    b+1
==================  ============  ======================

3.11 Synthesis and verification
===============================

The unit was synthesized alone at the slow corner for the 1,739 ps clock
(``make syn-unit UNIT=urn_fe``). The table gives the result as estimated by
synthesis before layout.

==============================  ===================================
Measure                         Value
==============================  ===================================
Cells                           7,891
Registers                       1,112
Slack at 1,739 ps               0 ps
Slack at 1,539 ps               +3 ps
Worst path at 1,539 ps          u operand into the gain product
==============================  ===================================

Synthesis spends spare time on smaller cells, so the slack it reports stays
small whatever the logic depth. The second slack is that of the same target
with the clock shortened by 200 ps in a copy of the constraints, the port
delays kept at 40% of 1,739 ps, so the margin is more than 200 ps. The square
is formed in stage 3 and the asymmetry product in stage 4 as two parts, and
every lane holds its own copy of the coefficient. With one coefficient
register driving the multipliers of all eight lanes, the asymmetry path was
among the longest of the whole design after buffer repair.

The sector marker drives every front end and most other units, so the front
end gives it as few loads as it can. The preset load of the DC and gain states
of section 3.6 is written a cycle late, at the end of cycle c+1, from a
register of its own, and the next beat reads D as zero in stage 1. With the
load taken from the marker directly, the marker's path into the front ends
missed the clock by 114 ps in the synthesis of the whole design
(``make synth``).

The ``sos`` beat of a load takes u = 4a and the initial G. Both are selected
as the beat is registered at the end of stage 1, into the stage-2 operands
of every lane (u and the lane's copy of G), so the select sits in front of
those registers and stage 2 starts at its operands. With the select in stage
2, in front of the gain product and the beat sums, the path from the load
register through the product missed the clock by 155 ps in the synthesis of
the whole design, and the same register through the beat sum to L was the
longest path of the unit at 1,539 ps. The latency LAT_FE is unchanged, and
the unit has 56 registers fewer, because the registered ADC samples and the
lanes' copies of the load flag are no longer needed. The marker's load now
drives the operand selects of every lane. In the synthesis of the whole design
(urn_tdmr3) the gain product from its operand registers misses by 81 ps before
repair, and the worst path of the unit is the asymmetry product at -84 ps.

The unit testbench (``dv/unit/fe``) runs 60 sectors against a C model written
from this section and compares every sample, erasure flag, marker, ``ta_o``,
``ta_start_o`` and ``dead_o`` on every beat. Sectors carry random zone
settings, preset loads and carry-over, freeze bits, servo beats between
sectors, mask changes and a reset in mid-traffic. Directed sectors cover a TA
burst, a lasting DC step above the TA threshold (the TA must end after
``ta_max`` lets the DC loop remove the step), an element stuck at full scale
with overload (``dead_o`` must follow after ``ta_max`` + ``ta_dead`` beats),
a signal that falls below ``dead_level``, and beats with valid low. After
every reset it checks that the outputs are zero in reset and that the four
beats held in the pipeline leave erased.
