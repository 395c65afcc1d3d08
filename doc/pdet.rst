==========================
9 Preliminary detector
==========================

The preliminary detector (``urn_pdet``) decides the bits of the combined stream
for every loop of the block. It is a reduced-state Viterbi detector with four
states, the two latest bits, on the current target of three to five taps. Taps
three and four are cancelled per survivor from that survivor's own path, so
with a three-tap target the detector is a full-state Viterbi detector. Each
beat is one block of up to eight trellis steps and passes through five pipeline
stages. Fast decisions leave LAT_PDET_FAST = 5 cycles after the beat entered,
together with the Mueller-Muller outputs of timing recovery, which the last
stage forms on the best state's path. Deep decisions, traced back two more
beats, leave LAT_PDET_DEEP = 7 cycles after the beat entered.

9.1 Ports
=========

The table lists the ports. All outputs are registered.

==========  ===  ========================  ================================================
Port        Dir  Type                      Meaning
==========  ===  ========================  ================================================
cfg_i       in   urn_sector_cfg_t          Active configuration (``zone.target_len`` only)
comb_i      in   urn_comb_beat_t           Combined beat: marker, n, erasures, samples
empty_i     in   logic [8]                 Lanes with no contributing reader (section 7.4)
target_i    in   tap_t [5]                 Live target, tap 0 is the main tap
fast_o      out  urn_fast_dec_t            n, erasures, fast decisions, Mueller-Muller outputs
deep_o      out  urn_deep_dec_t            Marker, n, erasures and deep decisions
==========  ===  ========================  ================================================

9.2 Conventions
===============

A beat enters on cycle c, when it is on ``comb_i``. Stage k (1 to 5) is the
logic between pipeline register k-1 and pipeline register k, and the beat is in
stage k on cycle c+k-1. Its fast decisions are on ``fast_o`` on cycle c+5 and
its deep decisions on ``deep_o`` on cycle c+7. Lane k of both outputs belongs
to the baud sample on lane k of ``comb_i``.

A bit d is 0 or 1 and stands for the symbol 2d-1, so bit 1 is +1. The beat
has n valid lanes (0 to 8). Lanes 0 to n-1 are trellis steps in time order, and
lanes n to 7 are identity steps, which change no state and decide nothing. The
bit decided on lane k of a beat is written d[k], and d[-1], d[-2] and so on are
the bits of the same survivor before the beat.

All arithmetic is two's complement. ``>>>`` is an arithmetic right shift, which
rounds toward minus infinity. ``sat_N(x)`` clamps x to the range of an N-bit
signed integer. In every minimum below, candidates are numbered, and among
candidates of equal metric the one with the lowest number wins.

A context is a 4-bit number H = d[-1] + 2 d[-2] + 4 d[-3] + 8 d[-4] taken at a
point of a path, with the newest bit in bit 0. Its state is s = H mod 4 and its
older bits are o = H div 4. A window of lane k is the 5-bit number w = d[k] +
2 d[k-1] + 4 d[k-2] + 8 d[k-3] + 16 d[k-4].

9.3 Pipeline
============

The table lists what each stage computes and registers. Only stage 4 feeds
back on itself.

=====  ===============================================  =====================================
Stage  Work                                             Registered
=====  ===============================================  =====================================
1      Branch metrics of 8 lanes x 32 windows           8 x 32 branch metrics, 8 bits
2      Pair sums, path metrics and best paths of each   2 x 16 x 4 half entries, 10 + 2 bits
       half beat
3      Combination of the halves                        64 block entries, 11 + 2 + 8 bits
4      Add-compare-select over the block, products of   Metrics, older bits, path memory,
       samples and taps                                 products
5      Best state, its bits, sums of every survivor     ``fast_o``, ``deep_o.bits``
       selected with the best state
=====  ===============================================  =====================================

Two pipelines run beside the stages. The reference tables of every length are
formed from ``target_i`` in two register stages ahead of stage 1, and the target
is delayed by four more cycles to meet its beat in stage 4. The samples are
delayed by three registers, and the marker, n and erasure flags of the beat by
seven.

9.4 Target and reference levels
===============================

The target length L is taken from ``cfg_i.zone.target_len`` as it was on the
cycle before a beat with ``sos`` is on ``comb_i``, and holds until the next such
beat. That beat and every later one use the new length. The length code is
registered beside the branch metrics on every cycle, so ``cfg_i`` must be
steady for one cycle ahead of the ``sos`` beat. In the core it changes one
cycle ahead of the ``sos`` marker at the input registers, many cycles before
the marker reaches the detector, so this always holds. A value of 3 or less gives L = 3, 4
gives L = 4, and 5 or more gives L = 5. After reset L is 3. Beats of the
previous sector still in the detector keep their own length.

A beat that enters on cycle c uses the taps h[0] to h[4] that were on
``target_i`` on cycle c-2, for its branch metrics and for its output levels.
Taps at and above L are taken as zero, whatever ``target_i`` holds there. A
beat that enters on one of the first two cycles after reset sees all taps as
zero. The reference level of window w is

    R(w) = sum over j < L of h[j] (2 w_j - 1)

where w_j is bit j of w. R lies in -2560 to 2560. The branch metrics use R
rounded to a quarter, Q(w) = (R(w) + 2) >>> 2, an 11-bit signed value. The
Mueller-Muller outputs use R(w) of the decided window as it is.

9.5 Stage 1: branch metrics and pair sums
=========================================

The sample x of lane k is reduced to y = x >>> 2, a 10-bit signed value. For
each of the 32 windows w the branch metric is formed as below.

==================  ====================================================  ======
Quantity            Definition                                            Width
==================  ====================================================  ======
Difference          D = y - Q(w)                                          12 s
Magnitude           D when D >= 0, otherwise -D - 1                       11 u
Branch metric       bm_k(w) = min(magnitude, 255)                         8 u
==================  ====================================================  ======

The magnitude is the distance from the centre of the quantization interval of
y, less half an LSB, so it needs no increment. On an identity lane (k >= n) and
on an empty lane (``empty_i[k]`` set) every branch metric is zero. An empty
lane therefore adds nothing to any path, and its bit is decided from the
neighbouring lanes through the target.

A lane that is erased but not empty keeps its branch metrics, because its
sample then holds the clean readers' branches scaled by the reciprocal of
their share of the level (section 7.3), so it lies at the target's levels.
While some readers are in TA the decisions then follow the bits, and a sync
mark under such an asperity can still be found (section 10.5). The erasure
flags pass to ``fast_o`` and ``deep_o`` unchanged, so adaptation, timing
recovery and the output still treat the lane as erased.

Lanes are summed in pairs p = 0 to 3 (lanes 2p and 2p+1). The pair window u is
a 6-bit number whose bit 0 is d[2p+1] and bit 5 is d[2p-4], and the pair sum is

    P_p(u) = bm_{2p+1}(u mod 32) + bm_{2p}(u div 2)

a 9-bit value. Stage 1 registers the 8 x 32 branch metrics, and the pair sums
are formed at the start of stage 2.

9.6 Stage 2: half-beat tables
=============================

Half h (0 or 1) covers lanes 4h to 4h+3 and has v_h valid steps, v_0 = min(n,
4) and v_1 = max(n - 4, 0). For an 8-bit path word X, whose upper four bits are
a start context and whose lower four bits are the four bits of the half (the
newest in bit 0), the half path metric is

    PM_h(X) = P_{2h}(X div 4) + P_{2h+1}(X mod 64)

a 10-bit value. The metric of identity lanes is zero, so with v_h < 4 the
trailing bits of X do not change PM_h(X).

For every start context H (16 values) and end state e (4 values) the table
entry T_h[H][e] is the best path of the half that starts in H and ends in
state e. Its older bits q_h[H][e] are bits 2 and 3 of the end context, the two
bits before e on that path. The candidates depend on v_h as the table shows.
Candidate j (0 to 3) of the v_h = 4 row is the path word 16 H + 4 j + e, and the
v_h = 3 row has candidates j0 = 0 and 1.

=====  ===============================  =================  =====================
v_h    Candidates (path word X)         Older bits q       Entry exists when
=====  ===============================  =================  =====================
4      16 H + 4 j + e                   j of the winner    always
3      16 H + 8 j0 + 2 e                2 H_0 + j0         always
2      16 H + 4 e                       H mod 4            always
1      16 H + 8 e_0                     (H div 2) mod 4    e_1 = H_0
0      none, T = 0                      H div 4            e = H mod 4
=====  ===============================  =================  =====================

Here H_0 is bit 0 of H, and e_0 and e_1 are bits 0 and 1 of e. An entry that
does not exist is never chosen later. The bits that the half decides follow
from the end context C = 4 q + e. The half has v_h new bits, and lane 4h+i of
them (i < v_h) is bit v_h - 1 - i of C. Identity lanes decide 0. Stage 2
registers T_h (10 bits) and q_h of both halves.

9.7 Stage 3: block table
========================

The two halves are combined into the block table B[H][e] for every start
context H of the beat and end state e. Candidate m (0 to 3) is the middle
state. It passes from H to m in half 0 and then from the context 4 q_0[H][m] +
m to e in half 1, with the metric

    T_0[H][m] + T_1[4 q_0[H][m] + m][e]

an 11-bit value. Candidate m exists when both entries exist. The smallest
metric wins, with the lowest m on ties. The entry holds the metric B[H][e], the
end older bits q_end = q_1[4 q_0[H][m] + m][e] of the winner, and the eight
lane bits of the block, half 0 from (q_0[H][m], m) and half 1 from (q_end, e)
as in section 9.6. A block entry exists when e can be reached from the state s
= H mod 4 in n steps: always for n >= 2, for n = 1 when bit 1 of e equals bit
0 of s, and for n = 0 when e = s.

The six pairwise compares take the sign of the difference of two candidates
from one 3:2 level of their four half metrics, beside the candidate sums
rather than after them, and the winner selects its entry by a one-hot AND-OR.

9.8 Stage 4: add-compare-select
===============================

Stage 4 is the only recursive step. The detector holds for each state s a
path metric M[s] (14 bits, modulo 2^14), the older bits o[s] of its survivor,
the start context of its latest block and the lane bits of its three latest
blocks. For every end state e the four candidates are the states s, with the
metric

    c_s = (M[s] + B[4 o[s] + s][e]) mod 2^14

so the block entry of each predecessor is selected by that predecessor's own
older bits. A candidate exists when its block entry exists. Candidate s' is
better than candidate s when the 14-bit two's complement value of (c_s' - c_s)
mod 2^14 is negative. The winner is the existing candidate that no other
existing candidate beats, and among equal ones the lowest s. The six pairwise
signs are formed in parallel from the metric and branch differences, and the
winner is decoded from them.

The winner s* of end state e gives the new state values below, all written on
the same clock edge.

======================  ============================================================
Register                New value
======================  ============================================================
M[e]                    c_{s*}
o[e]                    q_end of B[4 o[s*] + s*][e]
start context of e      4 o[s*] + s*
lane bits, latest       lane bits of B[4 o[s*] + s*][e]
lane bits, previous     lane bits, latest, of s*
lane bits, oldest       lane bits, previous, of s*
======================  ============================================================

The metrics are never normalized. The spread between the metrics of the four
states is at most 2295 (8 x 255 after a beat with n >= 2, and one more step of
255 after a beat with n = 1), and two candidates differ by at most 2295 + 2040 =
4335, below 2^13. The modulo compare is therefore exact.

9.9 Sector start
================

A beat that carries ``sos`` starts a new trellis in stage 4. The first bits of
a sector lie in the preamble, whose pattern ++-- repeats every four bits, so the
two bits of a state fix the two bits before them. For the ``sos`` beat the
add-compare-select takes M[s] = 0 and o[s] = 3 - s for every state s, that is
d[-3] = 1 - d[-1] and d[-4] = 1 - d[-2]. The detector therefore starts in any
of the four states, each with the history that continues the preamble, and taps
three and four are cancelled correctly from the first bit at every phase of the
pattern. The older bits enter the block entry 4 o[s] + s of each candidate and
the start context of the winner, so the levels of the first lanes use them too.

The lane bits, previous and oldest, of every state are set to the lane bits,
latest and previous, of the best state of the beat before (section 9.10). The
deep decisions of the previous sector's last beats are therefore its own,
traced back less far, and the new sector never changes them. The target length
is taken at the same beat (section 9.4). A beat after reset that carries no
``sos`` keeps o[s] = 0 (section 9.11).

9.10 Stage 5: decisions
=======================

The best state b is the state whose metric no other state beats, compared
modulo 2^14 as in section 9.8, with the lowest s on ties. Stage 5 of the beat
that entered on cycle c registers the outputs below. The deep fields belong to
the beat that entered on cycle c-2.

================  ======================================================================
Field             Value
================  ======================================================================
fast_o.n          n of the beat
fast_o.erase      Erasure flags of the beat
fast_o.bits[k]    Lane bit k of the latest block of b, 0 for k >= n
fast_o.ted[k]     Mueller-Muller output z[k] of section 9.10.1, 0 for k >= n
deep_o.ctl        Marker and n of the beat of cycle c-2
deep_o.erase      Erasure flags of that beat
deep_o.bits[k]    Lane bit k of the oldest block of b, 0 for k >= n of that beat
================  ======================================================================

Deep decisions are traced back two beats, whatever n those beats carry, so
their extra depth in bits is the number of lanes of the two later beats.

9.10.1 Mueller-Muller outputs
-----------------------------

For lane k below n the output is

    z[k] = y[k] r[k-1] - y[k-1] r[k]

with y[k] the sample of lane k on ``comb_i`` and r[k] = R(w) of section 9.4
for the window w of lane k on the path of b. The window takes its older bits
from the start context of b's latest block, so r includes the survivor's bits
before the beat. R uses the taps of the beat's own cycle c-2 and the length L
of the beat. For k = 0 the predecessor is the last valid lane of the latest
earlier beat with n above zero: its sample, and R of its window on the path
that was best for that beat, with that beat's taps. After reset the
predecessor is a sample of 0 and the all-zero window with taps of 0.

Since R(w) = sum over j of h[j] (2 w_j - 1), each product is a signed sum of
the products of a sample with the taps. Stage 4 forms y[k] h[j] for every lane
and tap, the predecessor's sample times the taps and the first sample times
the predecessor's taps. Stage 5 builds z[k] of every state in carry-save form
from those products, complemented where the state's bit is 0 in the first
product and 1 in the second, beside the best-state compare. The sum of the
best state is selected and added once. The result lies within s25, because
abs(y) <= 2048 and abs(R) <= 2560.

9.11 Reset
==========

Reset clears every metric, older bits, start context and lane bit register, the
target length register (L = 3), the pipeline of markers, n and erasures, and
both outputs. The first beat after reset is decided from the all-zero state
like the first beat of a sector, but without the copy of the path memory.

9.12 Performance
================

The unit testbench compares both outputs bit for bit with a beat-level model
written from this section, and the bit error rate with a full-state
maximum-likelihood search in double precision (squared distance, 2^(L-1)
states, unlimited decision depth) over the same samples. Every beat carries a
random n and rubbish on the lanes at and above n. The table gives the bit error
rates of the default seed. The first four bits of a sector are not counted. The
testbench fails when the deep error count is above 3 times, or the fast error
count above 6 times, that of the search.

=========================  =====  ======  ======  ======  =======  =======
Target (taps)              n      Sigma   Bits    Search  Deep     Fast
=========================  =====  ======  ======  ======  =======  =======
410, 290, 95               0-8    180     35,977  7.3e-3  1.06e-2  1.33e-2
330, 300, 150, 55, -25     0-8    140     36,174  4.8e-3  7.10e-3  9.98e-3
300, 200, 30, -110, -60    0-8    120     35,967  2.7e-3  4.75e-3  6.51e-3
330, 300, 150, 55, -25     3-4    140     31,518  3.2e-3  6.28e-3  1.08e-2
330, 300, 150, 55, -25     7-8    140     33,803  4.5e-3  6.77e-3  8.25e-3
=========================  =====  ======  ======  ======  =======  =======

Sigma is the standard deviation of white Gaussian noise in combined-sample
LSBs. Over six seeds the deep error count was 1.25 to 2.04 times, and the fast
one 1.63 to 3.33 times, that of the search. With sigma 8 LSBs the detector made
no error in four sectors of 3-, 4- and 5-tap targets (23,805 bits), in five
short sectors with a new target and length at every start, in a sector of beats
with at most two lanes, in a sector whose target moves every cycle, and in the
deep decisions of a sector with 3% of its lanes erased, about half of them
empty. Twelve short sectors
that start on the ++-- preamble at a random phase, with the 4- and 5-tap targets
and the gap before them on the same pattern, are scored from their first bit
and have no error. With older bits of zero at the start
(section 9.9), nine of the twelve failed on the reference levels of their
first lanes. In the sectors at high SNR without erasures or target drift,
every Mueller-Muller output whose predecessor lies in the same sector is also
compared with y[k] R[k-1] - y[k-1] R[k] on the written bits (27,249 outputs,
none differing, at the default seed).

9.13 Synthesis
==============

The unit was synthesized alone at the slow corner for the 1,739 ps clock
(``make syn-unit UNIT=urn_pdet``), with the unit constraints that give every
input 40% of the period as external delay. The table gives the result as
estimated by synthesis before layout.

==============================  ==================================
Measure                         Value
==============================  ==================================
Cells                           115,569
Registers                       8,075
Slack at 1,739 ps               +28 ps
Slack at 1,539 ps               +18 ps
Worst path at 1,739 ps          survivor path to Mueller-Muller output
==============================  ==================================

Synthesis trades spare time for area, so the slack it reports at 1,739 ps
stays small whatever the logic depth. The second slack is that of the same
unit with the clock shortened by 200 ps and the port delays kept at 40% of
1,739 ps (``make syn-stages UNIT=urn_pdet PERIOD=1539``), so the margin is
more than 200 ps. Stage 1
registers the branch metrics and leaves the pair sums to stage 2, because the
samples reach it over the wires from the combiner, and the target length code
is registered beside the branch metrics. Stage 4 gives each end state its own
register of the sector start and of the states it can be reached from, formed
from the beat one stage ahead. Stage 3 forms its compares from carry-save
differences (section 9.7), which costs about 6,500 cells and took the stage
from 160 ps short of the clock in the whole design to 14 ps (section 13.3).
The products of samples and taps and the survivor sums of section 9.10.1
add about 28,000 cells and 1,100 registers. Section 5.10 gives the slack of
each stage.
