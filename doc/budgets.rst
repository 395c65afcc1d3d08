=============
13 Budgets
=============

The two latency targets are budgeted below in register stages. Both follow
from the fixed latencies of section 1.2, and the package checks both sums at
elaboration.

13.1 Timing loop
================

The timing loop is counted on its proportional path, from the NCO phase
register back to it. The integrator path takes one more cycle into the period
register (section 5.5). The table lists the stages.

==================================================  ======  =============
Stage                                               Cycles  Section
==================================================  ======  =============
Lane positions, reader complements, base select     1       4
Farrow cubic in Estrin form                         3       4
Combiner products, adder tree, branch sum           3       7
Preliminary detector to fast decisions and          5       9
Mueller-Muller outputs
Terms shifted and merged into the NCO candidates    1       5
NCO phase register                                  1       5
Total (requirement: at most 14)                     14
==================================================  ======  =============

The Mueller-Muller outputs are formed in the detector's last stage, beside its
best-state compare, so the interpolator's third Estrin stage costs the loop no
cycle. The figure of 14 cycles is measured by ``make test-unit-timing``, which
injects an error in one of two identical loops and sees the phase register
move 14 cycles after the affected beat left it.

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
Lane select and Farrow cubic                        4         4
Combiner                                            3         7
Deep decisions and sync search (output delay)       10        10
Packer, FIFO and output register                    3         11
Packer wait for a full beat (worst at 40%)          0 to 2    11
Skid queue holding an older beat                    0 to 1    11
Total (requirement: at most 48)                     30 to 33
==================================================  ========  =============

The sum is computed from the stage latencies (LAT_IN, LAT_FE, LAT_SKEW,
LAT_INTERP, LAT_COMB and LAT_SEQ of the package), and the elaboration check of
the core holds it to 48 with six cycles allowed for the output buffer. The
latency test measures 30 cycles at 40% - 1% and 29 cycles at 97% + 1% on both
builds (``make test-top-latency-urn_tdmr3`` and ``make
test-top-latency-urn_tdmr2``), counted from the cycle in which the block
samples the input beat to the cycle in which the closing beat is accepted
(section 14.5). The interpolator's fourth stage, which the Estrin cubic needs
to keep one carry-propagate add per stage, adds one cycle at both rates.

13.3 Synthesis
==============

Both builds are synthesized whole by ``make synth`` at the slow corner of the
ASAP7 library (regular threshold, SS) with the constraints of
``syn/urn_tdmr.sdc``: a 1739 ps clock with 50 ps uncertainty, and port delays
of 40 % of the period. The three memory macros stay black boxes timed by their
Liberty models. Every module is kept in the netlist so that cells can be
counted by unit, and logic is still optimised across module borders. The
estimate of the layout counts wires, the clock tree and buffers at the ports.
The whole builds use the same libraries, cell exclusions, constraints, effort
and goal as the synthesis of single units.

The table gives the figures of both builds. Area is the sum of the Liberty
cell areas, macros included. The estimate is the synthesis estimate of the
layout, and the unrepaired slack is the static timing of the netlist with an
ideal clock and wire loads by fan-out.

==========================  ==============  ==============
Figure                      urn_tdmr3       urn_tdmr2
==========================  ==============  ==============
Cells                       789,178         567,632
Registers                   94,593          69,108
Memory macros               7               7
Area (um2)                  132,025         99,292
Estimate                    misses by 180   misses by 160
Unrepaired worst slack      -312 ps         -373 ps
Failing endpoints           5,492           4,342
Run time, wall (s)          306             295
Peak memory (MB)            2,577           1,834
==========================  ==============  ==============

Both estimates are set by the CORDICs of the alignment estimator. The next
table lists the ten units with the most cells. A unit counts all its instances
(three front ends and three skew buffers in urn_tdmr3, two of each in
urn_tdmr2).

=============  =========  =========  =========  =========
Unit           Cells,     Registers  Cells,     Registers
               tdmr3      tdmr3      tdmr2      tdmr2
=============  =========  =========  =========  =========
urn_adapt      189,521    24,048     127,807    16,408
urn_comb       156,332    16,766     99,383     11,207
urn_skew       119,739    15,024     79,834     10,016
urn_pdet       85,569     6,937      85,433     6,892
urn_align      80,082     5,515      55,435     3,956
urn_interp     44,467     3,722      29,296     2,495
urn_regs       25,616     7,648      19,425     5,648
urn_align_tr.  24,583     4,081      16,379     2,761
urn_fe         22,701     3,088      15,135     2,067
urn_timing     15,568     1,898      15,027     1,895
=============  =========  =========  =========  =========

The failing paths of urn_tdmr3 are grouped below by the unit that launches
them and the unit that captures them, with the worst unrepaired slack of each
group.

===================  =====================  =========  ========
Launch               Capture                Endpoints  Slack ps
===================  =====================  =========  ========
urn_align            urn_align              1,128      -312
urn_adapt            urn_adapt              2,901      -185
urn_align_track      urn_align_track        51         -174
urn_interp           urn_interp             359        -162
urn_pdet             urn_timing             170        -136
urn_fe               urn_fe                 78         -117
urn_mon              urn_mon                45         -101
urn_timing           urn_timing             192        -100
APB inputs           urn_mon                15         -98
urn_pdet             urn_pdet               361        -66
urn_seq              urn_obuf               64         -58
urn_obuf             urn_obuf               1          -34
APB inputs           urn_regs               97         -32
urn_comb             urn_comb               20         -26
urn_skew             urn_interp             1          -21
urn_skew             urn_skew               9          -20
===================  =====================  =========  ========

Three datapaths of the signal path were put in carry-save form for this run.
The skew buffer's sub-filter digits, the detector's block compares and the
combiner's products each end their cycle without a carry-propagate add, which
took the worst groups of urn_skew from -204 to -20 ps, of urn_pdet from -160
to -66 ps and of urn_comb from -108 to -26 ps in urn_tdmr3, for about 33,000
cells and 1,700 registers. The worst path of urn_pdet is now the half-beat
table of stage 2. The run writes the netlist and its reports to
``synth/TOP`` in the build folder, and ``units.rpt`` there holds both tables.

The figures of this section were taken before the interpolator's fourth
stage, the Mueller-Muller outputs of the detector's last stage and the
registered integrator step (sections 4.2.3, 9.10.1 and 5.5). Those changes
address the groups urn_interp, urn_pdet to urn_timing and urn_timing of the
table above, and the whole builds have not been synthesized with them. Section
5.10 gives the stage slacks of the three units alone.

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
  and 0.007 bit RMS at the three rates.
* The DC and gain loops are the second run less a third one that also holds
  the DC and gain loops of every reader (``freeze.dc`` and ``freeze.gain``) at
  their load values of section 3.6, D = 0 and a gain of 4.0.

The table gives the mean share over the five skews at each rate. A rate fails
when the mean exceeds the share of the row.

=====================================  =========  =========  =========
Cause                                  40%        70%        97% + 1%
=====================================  =========  =========  =========
LMS misadjustment and lag              2.41%      2.23%      2.75%
Coefficient and target quantization    0.01%      0.01%      0.01%
Sample quantization after the ADC      0.81%      0.52%      0.41%
Output rounding                        0.77%      0.59%      0.60%
Timing jitter                          1.22%      1.50%      1.95%
Residual reader delay                  -0.02%     0.01%      0.36%
DC and gain loops                      -0.10%     0.01%      0.00%
=====================================  =========  =========  =========

The rows of LMS misadjustment and of the DC and gain loops are from the run
with the rounded LMS steps, the target leak and the nine-stage update of
section 8, and with a preamble gain step equal to the data's (section 3.5),
in which every row holds and ``make test-gen-budget`` passes. The DC and gain
loops take at most 0.10% either way, and the gain stays within 0.3% of 4.0 at
every rate.
The other rows are from the earlier run. The frozen
run lies 0.22, 0.12 and 0.21 dB above the MMSE at the three rates, and 0.15,
0.14 and 0.22 dB with the loops held as well. The measured rows on the frozen
run add to 0.19, 0.09 and 0.14 dB, so with the interpolation row the table
accounts for the gap at every rate within 0.03 dB. The adapted run lies 0.33,
0.19 and 0.32 dB above the MMSE.

Both loops round their step to nearest (sections 3.4 and 3.5). With steps
that rounded toward minus infinity, the DC and gain loops took 5.28%, 1.40%
and 0.66% at the three rates and the frozen run lay 0.37 dB above the MMSE at
40%, because the DC correction D >>> 10 changed between two codes while the
sector ran. With the preamble gain step at 8 and the data's at 12, the loops
still took 1.64% at 40%. Holding the gain loop alone then gave 1.53% and
holding the DC loop alone 0.02%, because the gain settled 0.9% to 1.5% below
the gain of 4.0 that the presets assume. The gain target is the level of the
data, and the preamble's fast step drew the gain toward the level of the
preamble, which the slow data step did not undo within the sector.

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
