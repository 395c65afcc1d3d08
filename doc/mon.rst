===========
12 Monitor
===========

The monitor measures the mean squared error of the equalized stream and its
mean signal power over a programmable window of baud samples, and forms an SNR
estimate in dB from the two. It reads the error beat of the adaptation engine
(``urn_err_beat_t``), which carries for each lane the combined sample and its
error against the target applied to the deep decisions. The results are read
from the registers MON_MSE, MON_POWER and MON_SNR (section 2.4). The capture
buffer is later work and is not part of this release.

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
0      Lane selection, W taken on an sos beat
1      Window count, split of the beat at the window end, squares
2-4    Masked adder trees of the two parts, three levels
5      Window sums, accumulator restarted with the second part
6      Means by right shift, leading-one positions
7      Mantissas, L(Se) and L(Sp)
8      Difference D
9      Product by 3083, shift, results registered
10     ``result_o`` valid
=====  ==============================================================
