=============
13 Budgets
=============

The two latency targets are budgeted below in register stages. Both follow
from the fixed latencies of section 1.2, and the package checks both sums at
elaboration.

13.1 Timing loop
================

The timing loop is counted on its proportional path, from the NCO phase
register back to it. The integrator path is one cycle longer (section 5.5). The
table lists the stages.

==================================================  ======  =============
Stage                                               Cycles  Section
==================================================  ======  =============
Lane positions, reader complements, base select     1       4
Farrow cubic in Estrin form                         2       4
Combiner products, adder tree, branch sum           3       7
Preliminary detector to fast decisions              5       9
Mueller-Muller differences                          1       5
Terms shifted and merged into the NCO candidates    1       5
NCO phase register                                  1       5
Total (requirement: at most 14)                     14
==================================================  ======  =============

The figure of 14 cycles is measured by ``make test-unit-timing``, which injects
an error in one of two identical loops and sees the phase register move 14
cycles after the affected beat left it.

13.2 ADC to output
==================

Latency is counted from the beat in which the last sample of an output baud
sample's Farrow window enters on a reader with zero programmed delay, to the
output beat that carries the sample with ``m_axis_tready_i`` high. Skew added to
the other readers is head geometry and is not counted. The table lists the
stages.

==================================================  ========  =============
Stage                                               Cycles    Section
==================================================  ========  =============
Input registers                                     1         1.4
Front end                                           5         3
Skew buffer with the window's look-ahead            4         4
Lane select and Farrow cubic                        3         4
Combiner                                            3         7
Deep decisions and sync search (output delay)       10        10
Packer, FIFO and output register                    3         11
Packer wait for a full beat (worst at 40%)          0 to 2    11
Skid queue holding an older beat                    0 to 1    11
Total (requirement: at most 48)                     29 to 32
==================================================  ========  =============

The sum is computed from the stage latencies (LAT_IN, LAT_FE, LAT_SKEW,
LAT_INTERP, LAT_COMB and LAT_SEQ of the package), and the elaboration check of
the core holds it to 48 with six cycles allowed for the output buffer. The
latency test measures 28 cycles at 97% + 1% and at 40% - 1% on both builds
(``make test-top-latency-urn_tdmr3`` and ``make test-top-latency-urn_tdmr2``),
counted from the cycle in which the block samples the input beat to the cycle
in which the closing beat is accepted (section 14.5).

13.3 Synthesis
==============

Both builds are synthesized whole by ``make synth`` at the slow corner of the
ASAP7 library (regular threshold, SS) with the constraints of
``syn/urn_tdmr.sdc``: a 1739 ps clock with 50 ps uncertainty, and port delays
of 40 % of the period. The three memory macros stay black boxes timed by their
Liberty models. Every module is kept in the netlist so that cells can be
counted by unit, and logic is still optimised across module borders. A flat
build of urn_tdmr3 from the same sources gave the same cells, area and worst
slack. Worst slack is the synthesis estimate of the layout, which counts wires,
the clock tree and buffers at the ports. The whole builds use the same
libraries, cell exclusions, constraints, effort and goal as the synthesis of
single units.

The table gives the figures of both builds. Area is the sum of the Liberty
cell areas, macros included.

==========================  ==============  ==============
Figure                      urn_tdmr3       urn_tdmr2
==========================  ==============  ==============
Cells                       543,994         407,872
Registers                   57,678          44,412
Memory macros               3               3
Area (um2)                  80,707          60,487
Worst slack (ps)            -38             -0.1
Failing endpoints           7,850           5,249
Run time, wall (s)          100             73
Peak memory (MB)            2,238           1,711
==========================  ==============  ==============

Every unit met the clock alone, while the whole builds first missed it by
about 1.06 ns. The cause was one path out of reach in the combiner, which
summed its 16 products under per-tap tests. Synthesis of the whole design built
that sum as a chain of adders, and with the clock out of reach it relaxed every
other path to the same miss. The combiner now clears a product outside the tap
window at its stage-1 register and sums all 16 products without tests, with
the same result on every beat. Both builds now miss by less than the 3 % that
layout is expected to differ from the estimate.

Failing endpoints are counted by the static timing of the netlist with an
ideal clock and wire loads by fan-out, which gives a worst slack of -416 ps
for urn_tdmr3 and -333 ps for urn_tdmr2. By the layout estimate the latest
path of urn_tdmr3 runs inside the alignment unit, from the summed magnitudes
(``mag_q``) through the member selection, the mean of the phase advances and
its product with one third to ``delta_avg_q``. The latest path of urn_tdmr2 is
the coefficient accumulator of the adaptation engine (``coef_acc_q`` back to
itself through the subtraction and the clamp).

The next table lists the ten units with the most cells. A unit counts all its
instances (three front ends and three skew buffers in urn_tdmr3, two of each
in urn_tdmr2).

==========  =========  =========  =========  =========
Unit        Cells,     Registers  Cells,     Registers
            tdmr3      tdmr3      tdmr2      tdmr2
==========  =========  =========  =========  =========
urn_adapt   187,326    23,979     126,422    16,406
urn_comb    158,234    14,990     105,416    10,023
urn_skew    96,342     15,321     64,258     10,214
urn_pdet    77,631     6,878      77,523     6,878
urn_align   42,359     3,470      29,801     2,467
urn_interp  44,029     3,722      29,482     2,495
urn_regs    25,987     7,497      19,213     5,500
urn_fe      22,467     3,034      15,074     2,063
urn_timing  14,613     1,895      14,833     1,895
urn_mon     9,655      2,134      9,652      2,134
==========  =========  =========  =========  =========

The failing paths of urn_tdmr3 are grouped below by the unit that launches
them and the unit that captures them, with the worst slack of each group by
the ideal-clock timing. Groups with a slack above -150 ps are left out.

===================  =====================  =========  ========
Launch               Capture                Endpoints  Slack ps
===================  =====================  =========  ========
urn_align            urn_align              534        -354
APB inputs           urn_regs               661        -279
urn_adapt            urn_adapt              3,498      -276
urn_seq              urn_align_track        66         -254
urn_interp           urn_interp             416        -215
urn_pdet             urn_pdet               1,364      -211
urn_obuf             urn_obuf               42         -196
urn_skew             urn_skew               678        -183
urn_timing           urn_timing             351        -183
urn_mon              urn_mon                58         -167
urn_pdet             urn_adapt              709        -154
===================  =====================  =========  ========

Every figure above is that of the sources at the time ``make synth`` was run.
The rows of urn_adapt and urn_mon in the unit table, and the groups launched by
urn_adapt, urn_mon, urn_seq and urn_obuf or captured by urn_adapt, come from a
later run with the six-stage update of section 8.7 and the decision-directed
offset tracking of section 6.10, in which urn_tdmr3 missed by 269 ps and
urn_tdmr2 by 234 ps. The rows of urn_comb, urn_pdet, urn_skew, urn_interp,
urn_fe and urn_timing, and the groups among them, come from a run of both
together with the pipelined signal path of sections 3, 4, 5, 7 and 9, in which
urn_tdmr3 missed by 315 ps and urn_tdmr2 by 205 ps, both on their latest paths
inside urn_align_track. In that run the worst group of the front end is at -141
ps and that of the combiner at -96 ps, and no path from urn_adapt into
urn_comb, from urn_regs into urn_pdet or from urn_align into urn_skew fails.
The other figures are from the earlier run.
The run writes the netlist and its reports to ``synth/TOP`` in the build
folder, and ``units.rpt`` there holds both tables.

13.4 Accuracy
=============

The converged output MSE may exceed the MMSE of the solver (section 14.3) by
0.5 dB, which is 12.2% of the MMSE. The table shares that excess among its
causes. Each share is given as a fraction of the MMSE and in dB on its own,
and the shares add as fractions. The MMSE of the accuracy test lies between
-18 dB at 40% and -15 dB at 97%, and each share must hold at the rate where it
is largest.

==========================================  ========  ========  ==============================
Cause                                       Share     Alone     Measured by
==========================================  ========  ========  ==============================
Interpolation, 20 dB below the MMSE         1.0%      0.04 dB   ``make test-gen-interp``
LMS misadjustment and lag                   4.5%      0.19 dB   ``make test-gen-budget``
Coefficient and target quantization         0.5%      0.02 dB   ``make test-gen-budget``
Sample quantization after the ADC           1.0%      0.04 dB   ``make test-gen-budget``
Output rounding, main tap of 24 LSBs        1.0%      0.04 dB   ``make test-gen-budget``
Timing jitter of the timing loop            2.0%      0.09 dB   ``make test-gen-budget``
Residual reader delay after alignment       2.0%      0.09 dB   ``make test-gen-budget``
DC and gain loops of the front end          0.2%      0.01 dB   ``make test-gen-budget``
Total                                       12.2%     0.50 dB   ``make test-top-accuracy``
==========================================  ========  ========  ==============================

Output rounding to 8 bits with a main tap of 24 LSBs adds 1/12 LSB squared,
which is 0.9% of the MMSE at 40%. The DC and gain loops have only the 0.2%
that the other rows leave.

``make test-gen-budget`` measures the rows from LMS misadjustment to the DC
and gain loops on the model alone. It runs the channel, zone programming and
8,192-bit sector of the accuracy test at 40%, 70% and 97% + 1% with the five
skews of that test, and takes every share over the second half of the data
against the solver's MMSE for the same bits. Every run is scored as the
accuracy test scores it, against the target of the run's own preset, which for
the accuracy test is the target of the solver's fit before the sector. The
shares are isolated as follows:

* LMS misadjustment and lag is the output MSE of the model run as in the
  accuracy test, less that of a second run on the same samples whose presets
  are the solver's taps for the scored bits, with coefficients and target
  frozen.
* Coefficient and target quantization compares the solver's combiner in double
  precision with the same combiner whose taps are rounded to the preset and
  target word lengths.
* Sample quantization after the ADC is the error of the front-end rounding, at
  the gain the model held on each beat, and of the rounding of the
  interpolated sample to two fractional bits, taken through the solver's
  combiner. The gain loop held the gain 0.5% to 1.5% below 4.0, where the
  front-end rounding is not exact.
* Output rounding compares the solver's combiner on the integer datapath of
  section 7 before and after the rounding of section 7.5.
* Timing jitter is the solver refitted on samples taken at the model's NCO
  instants, after their mean phase against the bits is removed. The instants
  scatter by 0.006, 0.007 and 0.011 bit RMS at the three rates.
* Residual reader delay is the solver refitted with the samples of every
  reader moved by the model's offset error on each beat, which is 0.003, 0.006
  and 0.017 bit RMS at the three rates.
* The DC and gain loops are the second run less a third one that also holds
  the DC and gain loops of every reader (``freeze.dc`` and ``freeze.gain``) at
  their load values of section 3.6, D = 0 and a gain of 4.0.

The table gives the mean share over the five skews at each rate. A rate fails
when the mean exceeds the share of the row.

=====================================  =========  =========  =========
Cause                                  40%        70%        97% + 1%
=====================================  =========  =========  =========
LMS misadjustment and lag              2.55%      1.66%      2.74%
Coefficient and target quantization    0.01%      0.01%      0.01%
Sample quantization after the ADC      0.81%      0.52%      0.41%
Output rounding                        0.77%      0.59%      0.60%
Timing jitter                          1.22%      1.50%      1.95%
Residual reader delay                  -0.02%     0.01%      0.36%
DC and gain loops                      1.64%      -0.47%     -0.14%
=====================================  =========  =========  =========

The DC and gain loops exceed their row at 40% (1.64%, 0.07 dB), so
``make test-gen-budget`` fails. At 70% and 97% + 1% holding the loops raises
the MSE, so their share there is negative. Every other row holds at every
rate, and timing jitter at 97% + 1% comes within 0.05% of its row. The frozen
run lies 0.22, 0.12 and 0.21 dB above the MMSE at the three rates, and 0.15,
0.14 and 0.22 dB with the loops held as well. The measured rows on the frozen
run add to 0.19, 0.09 and 0.14 dB, so with the interpolation row the table
accounts for the gap at every rate within 0.03 dB. The adapted run lies 0.33,
0.19 and 0.32 dB above the MMSE.

Both loops round their step to nearest (sections 3.4 and 3.5). With steps
that rounded toward minus infinity, the DC and gain loops took 5.28%, 1.40%
and 0.66% at the three rates and the frozen run lay 0.37 dB above the MMSE at
40%, because the DC correction D >>> 10 changed between two codes while the
sector ran. The share that remains at 40% is the gain loop's. With the third
run's freeze mask reduced to one loop, holding the gain loop alone gives
1.53% at 40% and holding the DC loop alone 0.02%. At 40% the gain loop
settles 0.9% to 1.5% below the gain of 4.0 that the presets assume.

Scored against the target of the solver's fit to the scored bits instead of
the preset's, the LMS share at 40% would be 6.97%. The adapted run keeps the
preset's target, because the target steps of the zones move it by less than
0.005 in a sector at 40%, and at that rate the target of the fit before the
sector and that of the fit to the scored bits are up to 0.035 apart. With
coefficients and target frozen after the preset load the LMS share at 40% is
2.70%, and with steps four times larger than those of section 14.3 it is
2.76%.

``make test-gen-interp`` runs the model's interpolator on the accuracy test's
channel at 97% + 1% with the five skews of the test and compares it with the
solver's interpolator on the same samples. With the 20-tap sub-filters of
section 4 its error, taken through the solver's combiner, is 20.7 to 22.1 dB
below the MMSE, which costs at most 0.04 dB, and refitting the combiner to the
interpolator's samples gives an MMSE at most 0.018 dB above the solver's.
Least-squares cubic Farrow filters fitted to the same signal in double
precision reach 20 dB below the MMSE only from 18-tap sub-filters (10.6 dB with
8 taps, 15.4 dB with 12 and 19.2 dB with 16).
