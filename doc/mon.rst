===========
12 Monitor
===========

The monitor measures the mean squared error of the equalized stream and its
mean signal power over a programmable window of baud samples, and forms an SNR
estimate in dB from the two. It reads the error beat of the adaptation engine
(``urn_err_beat_t``), which carries for each lane the combined sample and its
error against the target applied to the deep decisions. The results are read
from the registers MON_MSE, MON_POWER and MON_SNR (section 2.4). From the same
errors the monitor checks every sector for a slip of its baud instants and
raises the SLIP event (section 12.10). The monitor also holds the capture
buffer, which records 2,048 beats of the input or of the output side for
software (sections 12.4 to 12.7).

12.1 Window
===========

A lane k of a beat is counted when k is below the beat's count n, its erasure
flag is clear and the beat's marker has ``in_sector`` set. Counted samples are
taken in time order, beat by beat and from lane 0 up within a beat. A window is
N = 2^W counted samples, where W is ``CTRL.MON_WINDOW`` of the sector, and
values of W below 3 are used as 3. A window can therefore end inside a beat, and
the counted samples of that beat after the window's last one are the first
samples of the next window.

When the sos marker reaches the monitor, W is taken from the sector's
configuration and the window restarts empty, so the samples of the sos beat are
the first of the new window. A window that has not completed when the next
sector starts is dropped. Between sectors no sample is counted.

12.2 Results
============

For a completed window the monitor forms the exact sums below, with e the
13-bit error and s the 12-bit combined sample of each counted lane.

==========  ===========================  ======  ===================================
Result      Definition                   Width   Register
==========  ===========================  ======  ===================================
Se          sum of e squared             40 bit  none
Sp          sum of s squared             40 bit  none
MSE         Se >> W                      32 bit  MON_MSE
POWER       Sp >> W                      32 bit  MON_POWER
SNR         see below                    16 bit  MON_SNR, signed Q8.8 dB
==========  ===========================  ======  ===================================

The SNR uses a piecewise-linear log2 of the two sums. For x above zero let e be
the bit position of the leading one of x and f the eight bits that follow the
leading one, filled with zeros below bit 0 when e is less than 8. The
approximation is L(x) = 256 e + f, which is log2 x in Q.8 with the mantissa
taken as linear between powers of two. L(0) is 0. With D = L(Sp) - L(Se), the
SNR is the arithmetic right shift by 10 of D times 3083, where 3083/1024
approximates 10 log10(2). When Se is zero the SNR is 32767.

The results leave the monitor 10 cycles after the error beat that holds the
last sample of the window is at its input. On that cycle ``result_o.valid`` is
high for one cycle and all three results change together. They hold until the
next window completes. Each completed window also sets ``INT_STATUS.MON_DONE``
on the following cycle.

12.3 Pipeline
=============

The table gives the register stages of the monitor, counted from the cycle in
which an error beat is at its input (cycle 0).

=====  ==============================================================
Cycle  Work
=====  ==============================================================
0      Lane selection, W and M taken on an sos beat
1      Window and block counts, split of the beat at the window end and
       at the block end, squares
2-4    Masked adder trees of the two parts of the window and of the block,
       three levels
5      Window and block sums, accumulators restarted with the second part
6      Means by right shift, leading-one positions, block sum against L,
       slip state, L formed from M on an sos beat
7      Mantissas, L(Se) and L(Sp)
8      Difference D
9      Product by 3083, shift, results registered
10     ``result_o`` valid, ``slip_o``
=====  ==============================================================

12.4 Capture buffer
===================

The capture buffer is a single-port RAM of 2,048 words of 156 bits, built from
four fakeram7_2048x39 macros side by side behind the RAM wrapper in both
builds. It records one beat per cycle from one of two sources, chosen by
``CAP_CTRL.SOURCE``.

* Input side (SOURCE 0). The input beat of every reader with read gate and
  servo gate, as the beat leaves the input registers, so that the beats can
  later be replayed through the input stage from a sector start.
* Output side (SOURCE 1). The error beat as it leaves the adaptation engine
  (section 8), with the combined samples, their count n, the deep decisions of
  the same beat, the error, the erasure flags and the marker.

Software arms a capture with ``CMD.CAP_ARM``. The capture then waits for its
start event, stores beats at consecutive addresses from address 0, and stops
after 2,048 beats or, with ``CAP_CTRL.WRAP`` set, keeps overwriting the oldest
beats until a stop event, so that it holds the beats before the stop. Software
reads the stored beats over APB once the capture has stopped. The registers
are given in section 2.4 and the outcome of requests that meet in section 2.9.

The beat of cycle t is the record formed from the capture point of the chosen
source on cycle t. An event occurs on cycle t when it sets its STICKY or
INT_STATUS bit at the end of cycle t. The beat of cycle t is written to the RAM
on cycle t + 1.

12.5 Records
============

The table gives the record of the input side. Reader r takes 50 bits in the
order of ``urn_adc_beat_t``, and lane k of its samples is in bits
50r + 6k + 5 to 50r + 6k. The record of cycle t holds the reader samples,
valid and overload bits that leave the input registers on cycle t, and read
gate and servo gate as they were sampled with that beat (on the ports on cycle
t - 1). In ``urn_tdmr2`` the bits of reader 2 are zero.

========  ================  =================================================
Bits      Field             Description
========  ================  =================================================
47:0      SAMPLE0           Reader 0 samples, 6-bit two's complement per lane
48        OVERLOAD0         Reader 0 ADC overload
49        VALID0            Reader 0 samples valid
99:50     READER1           Reader 1, as reader 0
149:100   READER2           Reader 2, as reader 0 (zero in ``urn_tdmr2``)
150       RD_GATE           Read gate
151       SERVO_GATE        Servo gate
155:152   none              Zero
========  ================  =================================================

The output record holds the error beat that the adaptation engine shows on
``err_o`` on cycle t, and the deep decisions of the same beat, which were on
``deep_i`` on cycle t - 1. The full beat does not fit 156 bits, so each
combined sample keeps its ten upper bits and each error is shifted and
saturated to six bits. The sample field of lane k is S = s >> 2 (bits 11:2 of
the 12-bit sample s). The error field is E = e >> ERR_SHIFT, arithmetic, then
saturated to the range -32 to 31, with e the 13-bit error and ERR_SHIFT from
``CAP_CTRL``. Every lane field of a lane at or above the beat's count n is
zero, decisions included. Bits 152:144 hold ``urn_baud_ctl_t`` of the beat.

========  ================  =================================================
Bits      Field             Description
========  ================  =================================================
79:0      SAMPLE            S of lane k in bits 10k + 9 to 10k, signed
127:80    ERROR             E of lane k in bits 80 + 6k + 5 to 80 + 6k, signed
135:128   DECISION          Deep decision of lane k in bit 128 + k, 1 is +1
143:136   ERASE             Erasure flag of lane k in bit 136 + k
147:144   N                 Baud samples in the beat, 0 to 8
148       SERVO             Marker, servo gate high
149       EOS_SERVO         Marker, sector closed by servo gate
150       EOS               Marker, first beat after a sector
151       SOS               Marker, first beat of a sector
152       IN_SECTOR         Marker, beat belongs to a sector
155:153   none              Zero
========  ================  =================================================

Software reads a record as five words, CAP_DATA0 holding bits 31:0 and
CAP_DATA4 bits 155:128 in its bits 27:0.

12.6 Start and stop
===================

A write of ``CMD.CAP_ARM`` that completes on cycle c takes ``CAP_CTRL`` as it
is on cycle c, sets COUNT and WRAPPED to zero and the write address to 0, and
moves the capture to ARMED at the end of cycle c. Writes of ``CAP_CTRL`` after
that act at the next arm.

The start condition of a cycle holds when ``CAP_CTRL.START_EN`` is clear, or
when the event at bit position ``START_SEL`` of STICKY and INT_STATUS
(section 2.4) occurs on that cycle. Positions that hold no event never start a
capture. The first beat stored is the beat of the first cycle t, from c on, on
which the start condition holds, so a capture with START_EN clear stores the
beats of cycles c, c + 1 and so on. The state is RUNNING from the end of cycle
t + 1.

Each following cycle stores its beat at the next address. The stop condition
of a beat holds when ``CAP_CTRL.STOP_EN`` is set and the event at bit position
``STOP_SEL`` occurs on the beat's cycle. It is checked on every stored beat
after the first, so a stop event on the start beat is not taken, and a capture
with the same start and stop event holds one sector start to the next. The
capture ends with the first beat for which one of the following holds.

* The stop condition holds on the beat, and the beat is stored.
* WRAP is clear and the beat is the 2,048th stored.
* A write of ``CMD.CAP_STOP`` completes on the cycle after the beat's cycle.
  A stop completing on cycle c' therefore stores the beats up to cycle c' - 1.

After the last beat the state is STOPPED. With WRAP set, the write address
wraps from 2,047 to 0 and each further beat overwrites the oldest one, so the
buffer then holds the 2,048 beats up to and including the last.

The stop command follows the same rule in ARMED. A stop that completes on cycle
c' stores the beats of the cycles from t up to c' - 1, and none when the start
condition has not held on any cycle from c up to c' - 1. When the start
condition first holds on cycle c' - 1, ``CAP_STATUS`` still reads ARMED on
cycle c', and at the end of c' the beat of cycle c' - 1 is written and the
capture moves to STOPPED with COUNT 1. A capture with START_EN clear that is
stopped by a write completing on c + 1 therefore holds the beat of cycle c.
A stop command in IDLE or STOPPED does nothing. An arm in any state restarts
the capture as above and discards the capture in progress. When one write of
CMD sets both CAP_ARM and CAP_STOP, the arm is taken and the stop ignored.

A discarded capture writes no further beat to the RAM. An arm that completes
on cycle c writes nothing on cycle c, so the beat of cycle c - 1 that the
capture in progress had taken is dropped, and its address keeps the beat
written there before. In the same way no beat is written on a cycle that ends
with ``rst_ni`` low. When reset asserts in cycle r, the beat of cycle r - 1 is
dropped and the last beat written is that of cycle r - 2.

12.7 Status and readback
========================

``CAP_STATUS`` gives the state of the capture, whether it wrapped, the address
of the oldest stored beat and the number of stored beats. The fields are
updated at the end of the cycle on which a beat is written, so a read sees the
beats written before its decode cycle (section 2.3).

=======  ==================================================================
Field    Value
=======  ==================================================================
STATE    0 IDLE, 1 ARMED, 2 RUNNING, 3 STOPPED (``urn_cap_state_e``)
WRAPPED  Set when a beat has overwritten an older beat of the same capture
OLDEST   Address of the oldest stored beat: 0 until WRAPPED, then the
         address that the next beat would be written to
COUNT    Beats stored since the arm, 0 to 2,048
=======  ==================================================================

The stored beats, oldest first, are at addresses OLDEST + i modulo 2,048 for i
from 0 to COUNT - 1. Software writes the address of a beat to ``CAP_ADDR`` and
reads ``CAP_DATA0`` to ``CAP_DATA4``. Each data read reads the RAM at
CAP_ADDR on the decode cycle and returns its word of the record, with two wait
states. A data read is served in IDLE and STOPPED. In ARMED and RUNNING the
capture has the RAM, and a data read completes with one wait state, with
``pslverr_o`` set, and returns zero, so the capture is never disturbed. The
state is taken on the decode cycle of the read.

Reset returns the capture to IDLE with COUNT, WRAPPED and OLDEST zero and does
not clear the RAM. Beats written before a reset keep their values and can be
read in IDLE, but their order is no longer given by the status. After
power-up the RAM contents are undefined.

The capture is controlled by ``urn_mon_cap``. The RAM is read only by APB
and written only by the capture, one word per cycle, and no logic searches it.

12.8 Unit tests
===============

The capture testbench (``dv/unit/mon_cap``) drives ``urn_mon_cap`` of both
builds with random reader beats, error beats, decisions and events, and with
arms, stops and reads, and compares the status on every cycle and every read
word with a model written from sections 12.4 to 12.7. It covers full and
wrapped captures of both sources, every error shift, a stop while armed with
and without the start event on the cycle before, a stop on the cycle after the
arm with START_EN clear, an arm together with a stop, a re-arm
while running, the same start and stop event, an event position that holds no
event, and a reset in mid-capture followed by reads of the kept beats. After a
re-arm and after a reset it reads the address of the dropped beat and the two
addresses on either side. With seed 1, ``make test-unit-mon_cap`` checks
645,519 values, reads back 4,665 beats and runs 88 captures, and Verilator measures 100% of the lines and
branches of ``urn_mon_cap.sv`` (``make coverage``).

The register testbench (``dv/unit/regs``) reaches the capture through APB.
It checks the cycle of the first and last stored beat for an arm and a stop
command and for start and stop events, the output record at three error
shifts, a wrapped capture read around OLDEST, the refused data reads in ARMED
and RUNNING and the beats kept through a reset.

12.9 Synthesis
==============

The monitor was synthesized alone with three readers at the slow corner for
the 1,739 ps clock (``make syn-unit UNIT=urn_mon``), with the unit constraints
that give every input 40% of the period as external delay. The capture
macros are black boxes timed by their Liberty models. The table gives the
result as estimated by synthesis before layout.

==============================  ==================================
Measure                         Value
==============================  ==================================
Cells                           11,392
Registers                       2,653
Slack at 1,739 ps               +31 ps
Slack at 1,539 ps               +10 ps
Worst path                      window split to adder tree level 1
==============================  ==================================

Synthesis spends spare time on smaller cells, so the slack at 1,739 ps stays
small. The margin is measured with the clock shortened by 200 ps, the port
delays kept at 40% of 1,739 ps (``make syn-stages UNIT=urn_mon PERIOD=1539``).
The unit met that clock, so its margin is more than 200 ps. Every output
leaves a register or a capture macro. OLDEST is registered from the next
address and wrap flag, so it changes on the same cycle as before.

12.10 Slip check
================

A sector whose baud instants slip against the written bits loses or repeats a
bit at every slip, so its data are not sound even when it finds sync and closes
with the exact data count. While the timing error passes through half a bit
the deep decisions follow the wrong instants, and the error of the equalized
stream grows toward the level of the signal. A sector whose loop holds a
period outside its pull-in range slips again and again, and its error stays
high. The monitor therefore sums the squared error of every sector in blocks
and raises SLIP when two blocks in a row exceed a fixed fraction of the
target's level. The check has no configuration and does not depend on
``CTRL.MON_WINDOW``.

SLIP marks a sector whose data are not known to be sound. It is raised by a
sector that keeps slipping or has lost lock, and also by a locked sector whose
error stays above the limit, about 9 dB below the main tap squared, for
example under strong interference. A single slip from which the loop locks
again raises the error of a few tens of samples, well under the limit of a
block, so it is not flagged.

The check counts the same samples as the window (section 12.1), in the same
time order. When the sos marker reaches the monitor, the check restarts and
takes the main tap M (``target[0]`` of the zone entry, signed, in combined
LSBs) from the sector's configuration as W is taken. The samples of the sos
beat are the first of block 0.

A block holds 1,024 counted samples. It can end inside a beat, and the counted
samples of that beat after its last one are the first of the next block.
Blocks end at multiples of 1,024 counted samples from the sos beat, so a beat
holds one block end at most. The table gives the state of the check and its
value after the sos beat. Every sum is exact.

=====  =====  ============================================  ==================
Value  Bits   Definition                                    At sos
=====  =====  ============================================  ==================
M2     u19    M x M                                         From M
L      u26    M2 x 128, the limit of a block                From M2
E      u35    Sum of e squared over the block's samples,    0
              e the 13-bit error of the lane
C      u10    Counted samples of the block so far           0
B      u1     Block 0 has completed                         0
V      u1     The last block after block 0 exceeded L       0
R      u1     SLIP has been raised in the sector            0
=====  =====  ============================================  ==================

A block exceeds the limit when E > L, that is, when its mean squared error is
above M2 / 8, 9 dB below the main tap squared. When a block completes:

* it raises SLIP when V is set, it exceeds the limit and R is clear, and R is
  then set,
* V is set when B is set and the block exceeds the limit, and cleared
  otherwise,
* B is set, and E and C restart from zero with the next counted sample.

Block 0 holds the lead-in, the preamble, the load of timing recovery (section
5.6) and the transient that follows it, so it neither raises the event nor
counts as the block before. A burst of decision errors in a locked sector
raises the error of one block, and the event needs two. A sector raises SLIP
once at most and no earlier than at the end of block 2, so a sector of fewer
than 3,072 counted samples is never flagged. A block that has not completed
when the next sector starts is dropped, and between sectors no sample is
counted.

The event leaves the monitor on ``slip_o``, high for one cycle, 10 cycles
after the error beat that holds the last sample of the block is at the
monitor's input (cycle 0 of section 12.3). It is the cycle on which
``result_o.valid`` would be high for a window that the same beat completes,
and STICKY.SLIP and INT_STATUS.SLIP are set on the following cycle (section
2.8).

The limit was set on the reference model (``make gen-slip``, 600 sectors of
8,192 data bits per point in zones of eight, urn_tdmr3). The channel is the
readback generator's standard channel of section 6.9.1, at reader delays of 0,
6.3 and 12.7 samples or, for the points marked random, at random delays of 0 to
48 samples new in every zone. Point 40% at -16 dB carries noise of 1.2 LSB,
for an MMSE combiner error of -16.2 dB. The last six points force the loaded
period off the written one by the given error, alternating in sign, three of
them well beyond the pull-in range of section 5.9 and three near its edge.
A sector is locked when it finds sync, closes with the exact data count and
its instants keep the written bits. The pair figure is the lower mean squared
error of two blocks in a row after block 0, at its largest in the sector,
against M2.

=====================  =======  ======  ====  =======  ====  =======  ====  ===========  ===========
Point                  Sectors  Locked  SLIP  Slipped  SLIP  No sync  SLIP  Pair, lock   Pair, slip
=====================  =======  ======  ====  =======  ====  =======  ====  ===========  ===========
40%, -16 dB            600      600     0     0        0     0        0     -15.5 dB     none
40%                    600      600     0     0        0     0        0     -16.6 dB     none
70%                    600      600     0     0        0     0        0     -16.0 dB     none
97% + 1%               600      600     0     0        0     0        0     -14.7 dB     none
40% - 1%, random       600      600     0     0        0     0        0     -16.4 dB     none
70%, random            600      600     0     0        0     0        0     -16.0 dB     none
96%, random            600      600     0     0        0     0        0     -14.7 dB     none
97% + 1%, random       600      600     0     0        0     0        0     -14.5 dB     none
40%, 0.70% off         600      0       0     52       52    548      548   none         -5.7 dB
70%, 0.45% off         600      0       0     173      173   427      427   none         -5.6 dB
97% + 1%, 0.30% off    600      0       0     489      489   111      111   none         -6.2 dB
40%, 0.50% off         600      0       0     17       17    583      583   none         -5.3 dB
70%, 0.35% off         600      0       0     298      296   302      302   none         -15.8 dB
97% + 1%, 0.24% off    600      0       0     590      590   10       10    none         -6.3 dB
=====================  =======  ======  ====  =======  ====  =======  ====  ===========  ===========

No locked sector of these channels raised SLIP. Every sector that found no
sync raised it, and all but two of the 1,619 sectors that slipped after sync.
The largest pair figure of a locked sector lies 5.5 dB under the limit. The
two sectors without SLIP, at 70% with the period 0.35% off, slipped three
times and twice. Both left the lock point by more than a bit in the first 512
instants after the load, and their pair figures were -10.9 dB and -15.8 dB.
Their data are off the written bits, and the check misses them. No sector of
the run slipped exactly once.

In the top-level tests, locked sectors whose error stays near or above the
limit raise SLIP as well. The table gives every test of those run with seed 1
that raises SLIP outside slipflag. Block and model agree on every event. The
output is that of the locked sectors with SLIP against the written bits,
relative to the main tap.

==========  =========  ==================  ==================  ==================  ===============
Test        Build      Sectors with SLIP   Slipped or no sync  Locked with SLIP    Output
==========  =========  ==================  ==================  ==================  ===============
deadfig     urn_tdmr3  4 to 8, 13 to 17    4 to 8              13 to 17            -6.2 to -5.0 dB
deadfig     urn_tdmr2  4 to 8, 13 to 17    5 to 8              4, 13 to 17         -5.6 to -4.2 dB
deadbest    urn_tdmr3  4 to 8, 13 to 17    4, 5, 16            6 to 8, 13 to 15,   -5.9 to -4.2 dB
                                                               17
deadbest    urn_tdmr2  4 to 8, 13 to 17    none                4 to 8, 13 to 17    -4.8 to -3.0 dB
handback    urn_tdmr2  2 to 4              none                2 to 4              -7.6 to -6.5 dB
mixed       urn_tdmr3  4                   none                4                   -9.3 dB
mixed       urn_tdmr2  3, 4                3 (not judged)      4                   -8.5 dB
dstep       urn_tdmr3  1                   none                1                   -9.5 dB
dstep       urn_tdmr2  0, 1                none                0, 1                -8.7 to -8.6 dB
==========  =========  ==================  ==================  ==================  ===============

The sectors of deadfig and deadbest carry 8 dB of interference after a
reader's death, and every sector of theirs that slipped raised SLIP. Sector 3
of mixed on urn_tdmr2 loads its zero phase from a reader that is not
qualified, so its data are not judged. Locked sectors with an output of
-9.7 dB (dstep, urn_tdmr3, sector 0) and -9.0 dB (handback, urn_tdmr2, sector
6) raised no SLIP.
