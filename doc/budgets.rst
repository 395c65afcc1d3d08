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
Mueller-Muller products                             1       5
Error sum merged into the NCO candidates            1       5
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
Skew buffer with the window's look-ahead            2         4
Lane select and Farrow cubic                        3         4
Combiner                                            3         7
Deep decisions and sync search (output delay)       10        10
Packer, FIFO and output register                    3         11
Packer wait for a full beat (worst at 40%)          0 to 2    11
Skid queue holding an older beat                    0 to 1    11
Total (requirement: at most 48)                     27 to 30
==================================================  ========  =============

The sum is computed from the stage latencies, and the elaboration check of the
core holds it to 48 with six cycles allowed for the output buffer.

13.3 Synthesis
==============

Both builds are synthesized whole by ``make synth`` at the slow corner of the
ASAP7 library (regular threshold, SS) with the constraints of
``syn/urn_tdmr.sdc``: a 1739 ps clock with 50 ps uncertainty, and port delays
of 40 % of the period. The three memory macros stay black boxes timed by their
Liberty models. Every module is kept in the netlist so that cells can be
counted by unit, and logic is still optimised across module borders. A flat
build of urn_tdmr3 came within 1 % of the cells and area below and within 10 ps
of its slack. Worst slack is the synthesis estimate of the layout, which counts
wires, the clock tree and buffers at the ports.

The table gives the figures of both builds. Area is the sum of the Liberty
cell areas, macros included.

==========================  ==============  ==============
Figure                      urn_tdmr3       urn_tdmr2
==========================  ==============  ==============
Cells                       558,857         419,445
Registers                   57,947          44,449
Memory macros               3               3
Area (um2)                  82,068          61,646
Worst slack (ps)            -1,059          -1,114
Failing endpoints           19,564          15,925
Run time, wall (s)          150             94
Peak memory (MB)            2,425           1,781
==========================  ==============  ==============

Failing endpoints are counted by the static timing of the netlist with an
ideal clock and wire loads by fan-out, which gives a worst slack of -1214 ps
for urn_tdmr3 and -1333 ps for urn_tdmr2. In both builds the latest path by
the layout estimate runs inside the combiner, from the control and tap enable
registers of its first stage (``ctl_s1_q``, ``tap_en_s1_q``) through the
product and sum tree to ``sum_q``. The clock is missed in both builds.

The next table lists the ten units with the most cells. A unit counts all its
instances (three front ends and three skew buffers in urn_tdmr3, two of each
in urn_tdmr2).

==========  =========  =========  =========  =========
Unit        Cells,     Registers  Cells,     Registers
            tdmr3      tdmr3      tdmr2      tdmr2
==========  =========  =========  =========  =========
urn_comb    152,792    9,683      106,475    6,499
urn_adapt   130,227    13,808     88,725     9,568
urn_pdet    77,577     7,121      77,039     7,121
urn_interp  40,173     3,071      26,838     2,060
urn_skew    37,914     3,972      25,267     2,648
urn_align   37,348     3,509      25,726     2,467
urn_regs    25,847     7,497      19,177     5,500
urn_fe      18,574     2,069      12,489     1,419
urn_timing  15,038     1,574      14,952     1,574
urn_mon     8,540      1,980      8,543      1,980
==========  =========  =========  =========  =========

The failing paths of urn_tdmr3 are grouped below by the unit that launches
them and the unit that captures them, with the worst slack of each group by
the ideal-clock timing. Groups with a slack above -500 ps are left out.

===================  =====================  =========  ========
Launch               Capture                Endpoints  Slack ps
===================  =====================  =========  ========
urn_align            urn_align              1,422      -1214
urn_comb             urn_comb               2,294      -1208
urn_skew             urn_skew               1,772      -952
urn_timing           urn_timing             576        -916
urn_inreg            urn_align              99         -903
urn_interp           urn_timing             50         -884
urn_adapt            urn_adapt              5,121      -826
urn_mon              urn_mon                162        -797
urn_fe               urn_fe                 407        -788
APB inputs           urn_regs               2,267      -736
urn_interp           urn_interp             683        -730
urn_seq              urn_mon                13         -703
urn_pdet             urn_timing             68         -675
urn_pdet             urn_pdet               1,490      -595
===================  =====================  =========  ========

Every figure above is that of the sources at the time ``make synth`` was run.
The run writes the netlist and its reports to ``synth/TOP`` in the build
folder, and ``units.rpt`` there holds both tables.
