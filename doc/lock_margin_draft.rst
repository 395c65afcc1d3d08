6.9.1 Lock margin
-----------------

The loads of section 6.6 leave timing recovery a phase error and a period
error. The loop runs blind for its 14-cycle delay after the apply beat, so its
first correction meets the loaded phase error plus the period error times the
samples of 14 beats. From then on the proportional path must hold the drift of
the remaining period error while the integrator removes it, and the detector
loses its bit if the error reaches half a bit. The lock margin is measured on
the reference model against these limits.

``make test-gen-lock`` runs the model with the readback generator's standard
channel (Lorentzian pulse of PW50 1 bit, the analog low-pass filter, 0.8 LSB of
noise, 0.02 bit of jitter and the two adjacent tracks of the top-level tests).
Each zone carries 25 sectors of a 160-bit preamble, the 20-bit sync mark and
2,000 data bits. Reader 0 has no delay and the other readers have random
delays of 0 to 48 samples, new in every zone. Every sector must find sync,
close cleanly with the exact data count, pass the no-loss count of the
top-level tests and fit the written bits best at shift zero in every block of
256 samples.

The errors are taken in bits against the settled lock point, the mean phase
of the sector's last 1,024 data instants. Each instant from the apply beat is
given the bit after its predecessor's, so a slip shows as an error of a whole
bit. The error at the first correction is that of the last instant of the
13th beat after the apply beat, and the transient covers the 512 instants from
the apply beat. With every reader clean, the mean plus five standard
deviations of both errors must lie below half a bit at every rate of the
range, and every sector must lock. Rate 98% lies above the range and is a
stress point only.

Runs with one clean reader cover two cases. With one reader enabled, the zone
enables one reader and the others carry noise alone. With the others in TA
over the window, every other reader has an asperity of 28 LSB from preamble
bit 10, as the ``taone`` test places it, and returns to the combination before
the sync mark. Each case runs 250 sectors per rate and build, and the lone
reader takes every reader in turn.

6.9.1.1 Estimates of section 6.6
................................

The table gives the result of the estimates of sections 6.3 to 6.7, with a
window of 81 bits and the apply beat at L + 9, and every reader clean
(10,000 sectors per rate, ``make test-gen-lock``, seed 1, urn_tdmr3). Errors
are in bits.

========  =======  ======  =======  ===========  =====  =======  =============  =====  =======  ==========  ==========  ========
Rate      Sectors  Locked  Slipped  First, mean  sigma  m + 5 s  Largest, mean  sigma  m + 5 s  Period RMS  Period max  Time (s)
========  =======  ======  =======  ===========  =====  =======  =============  =====  =======  ==========  ==========  ========
40% - 1%  10,000   10,000  0        -0.001       0.047  0.238    0.053          0.027  0.188    0.051%      0.178%      3,029
40% + 1%  10,000   9,998   0        -0.001       0.048  0.241    0.053          0.027  0.190    0.051%      0.209%      1,483
70%       10,000   9,974   9        -0.035       0.069  0.379    0.083          0.040  0.285    0.049%      0.203%      1,010
96%       10,000   9,970   30       +0.014       0.090  0.462    0.088          0.056  0.367    0.049%      0.185%      726
97% - 1%  10,000   9,974   25       +0.002       0.091  0.457    0.089          0.056  0.369    0.049%      0.197%      748
97% + 1%  10,000   9,982   18       +0.016       0.091  0.470    0.092          0.054  0.360    0.048%      0.174%      741
98%       10,000   9,972   28       +0.013       0.091  0.469    0.092          0.055  0.366    0.049%      0.193%      647
========  =======  ======  =======  ===========  =====  =======  =============  =====  =======  ==========  ==========  ========

The next table gives the sectors that did not lock or slipped with one clean
reader, of 250 per case.

========  ====================  ===================  ====================  ==================
Rate      Enabled alone, tdmr3  Others in TA, tdmr3  Enabled alone, tdmr2  Other in TA, tdmr2
========  ====================  ===================  ====================  ==================
40% - 1%  23 of 250             1 of 250             1 of 250              0 of 250
40% + 1%  19 of 250             4 of 250             1 of 250              0 of 250
70%       22 of 250             11 of 250            4 of 250              4 of 250
96%       29 of 250             24 of 250            7 of 250              7 of 250
97% - 1%  37 of 250             26 of 250            8 of 250              8 of 250
97% + 1%  43 of 250             44 of 250            14 of 250             8 of 250
98%       43 of 250             28 of 250            8 of 250              12 of 250
========  ====================  ===================  ====================  ==================

The mean plus five standard deviations lies below half a bit at every rate,
by a little over 0.03 bit at the top of the range, but not every sector
locks. From 96% to 97% plus 1% 18 to 30 sectors in 10,000 slipped and 9 at
70%, every one with a period error of 0.12% or more, and 17 sectors at 70%
and 2 at 40% plus 1% did not find sync, with period errors of 0.085% or more.
Time is the summed run time of a rate's zones, and the run of 77,000 sectors
took 4,622 s on two processes. At 79% minus 1%, the low end of the top gain
band, 13 of 1,000 sectors with every reader clean failed (``LOCK_ARGS='points=128
sectors=1000 lone=1000'``).

6.9.1.2 Detector S-curve
........................

The pull-in range of section 5.9 runs the loop on the S-curve of correct
decisions, which grows to about twice the main tap squared at half a bit. On
the model the fast decisions err once the timing error passes about 0.2 bit,
and the detector output falls back towards zero beyond it. The table gives
the S-curve measured on the model with the loop held open (shifts of 15, the
integrator, coefficients and target frozen), output per lane in units of the
main tap squared, from 300 sectors per rate (``make test-gen-lock``,
``LOCK_ARGS='scurve=1 sectors=300 lone=0'``).

==========  =========  ================  ================
Rate        Slope      Early lobe        Late lobe
==========  =========  ================  ================
40% - 1%    2.5 / bit  +0.40 at -0.14    -0.61 at +0.21
40% + 1%    3.0 / bit  +0.39 at -0.16    -0.64 at +0.21
70%         3.4 / bit  +0.41 at -0.14    -0.67 at +0.21
96%         4.1 / bit  +0.70 at -0.21    -0.71 at +0.21
97% - 1%    4.2 / bit  +0.69 at -0.19    -0.69 at +0.19
97% + 1%    3.7 / bit  +0.68 at -0.19    -0.71 at +0.19
98%         4.4 / bit  +0.68 at -0.19    -0.70 at +0.19
==========  =========  ================  ================

The proportional path holds a drift only up to its gain times the lobe, so
the loop holds far less period error than section 5.9 gives. The loop model
of section 5.9 run on the measured S-curve (``dv/unit/timing/loop_gains.py``)
gives the pull-in range below, at the ends of each band with the gear and the
lever of section 6.9.2.

==========  =======  ==================  ==================
Rate        Shifts   Ideal S-curve       Measured S-curve
==========  =======  ==================  ==================
39.6%       3 / 4    0.57%               0.16%
56.6%       3 / 4    0.49%               0.19%
55.4%       4 / 5    0.41%               0.12%
79.8%       4 / 5    0.36%               0.14%
78.2%       5 / 6    0.31%               0.09%
98.0%       5 / 6    0.29%               0.14%
==========  =======  ==================  ==================

The measured ranges agree with the period errors from which sectors slip on
the model. A loop without the gear, or with the gear on the integrator alone,
slipped in 33 and 21 sectors of 1,000 at 96%, against 6 with the gear, so the
gear is kept. Freezing the coefficients and target changed nothing at 96% (6
of 1,000), so the equalizer does not take part in the slips.

The ``taone`` sector is a case of the same limit. Its estimates come from
reader 0 alone. With one member in the frequency sum the period error is
larger than with three readers (0.06% to 0.09% RMS against 0.05%), and its
0.15% lies above the range of about 0.13% that the loop holds at 70%. The
zero phase of a lone reader is not biased: the mean error at the first
correction with the others in TA lies within 0.01 bit of the mean with every
reader clean at 70%, so a zero phase per lone reader would not help.

With one reader enabled, readers 1 and 2 fail at every rate. Their
adjacent-track interference of 0.14 and 0.22 of the pulse peak is not
cancelled by a second reader, the solver's MMSE with that reader alone is
about -12 dB and -9 dB against -15 to -17 dB with three readers, and the
fast decisions err too often for the detector. No change of acquisition
removes these failures.

With the others in TA over the window at 97% plus 1% on urn_tdmr3, about one
sector in eight from the second sector of a zone does not find sync although
its period error is below 0.06%, with and without the changes of section
6.9.2. Its cause is not found here, and it is counted among the failures.

6.9.1.3 Wider sub-windows
.........................

The design narrows the period error. The sub-windows are lengthened and the
chain from the last window beat to the apply beat is cut by two cycles, which
leaves the apply beat at the top of the range where it was and keeps 23.7
bits or more from the apply beat to the first sync bit. Section 6.9.2 gives
the changes. The table gives the result with them, 1,000 sectors per rate
with every reader clean (``make test-gen-lock``, ``LOCK_ARGS='sectors=1000
lone=1000'``).

========  =======  ======  =======  ===========  =====  =======  =============  =====  =======  ==========  ==========  ========
Rate      Sectors  Locked  Slipped  First, mean  sigma  m + 5 s  Largest, mean  sigma  m + 5 s  Period RMS  Period max  Time (s)
========  =======  ======  =======  ===========  =====  =======  =============  =====  =======  ==========  ==========  ========
40% - 1%  1,000    1,000   0        +0.002       0.035  0.178    0.042          0.020  0.144    0.037%      0.151%      201
40% + 1%  1,000    1,000   0        -0.001       0.033  0.166    0.042          0.019  0.136    0.034%      0.110%      166
70%       1,000    1,000   0        -0.037       0.046  0.266    0.068          0.028  0.209    0.033%      0.123%      80
96%       1,000    999     1        +0.010       0.067  0.347    0.072          0.042  0.281    0.038%      0.142%      68
97% - 1%  1,000    1,000   0        -0.004       0.070  0.355    0.071          0.041  0.278    0.039%      0.155%      84
97% + 1%  1,000    1,000   0        +0.019       0.071  0.374    0.078          0.040  0.280    0.039%      0.129%      61
98%       1,000    1,000   0        +0.021       0.072  0.382    0.080          0.042  0.289    0.040%      0.127%      61
========  =======  ======  =======  ===========  =====  =======  =============  =====  =======  ==========  ==========  ========

The one sector that slipped at 96% had a period error of 0.14% and a loaded
phase error of 0.48 bit. At 79% minus 1% one sector of 1,000 failed, against
13 without the changes. The run of 14,000 sectors took 1,459 s on one
process.

The next table gives the sectors that did not lock or slipped with one clean
reader, of 250 per case, with the changes.

========  ====================  ===================  ====================  ==================
Rate      Enabled alone, tdmr3  Others in TA, tdmr3  Enabled alone, tdmr2  Other in TA, tdmr2
========  ====================  ===================  ====================  ==================
40% - 1%  11 of 250             0 of 250             0 of 250              0 of 250
40% + 1%  10 of 250             0 of 250             0 of 250              0 of 250
70%       17 of 250             2 of 250             2 of 250              0 of 250
96%       30 of 250             5 of 250             1 of 250              3 of 250
97% - 1%  23 of 250             13 of 250            2 of 250              1 of 250
97% + 1%  26 of 250             34 of 250            1 of 250              2 of 250
98%       16 of 250             16 of 250            1 of 250              6 of 250
========  ====================  ===================  ====================  ==================

The table counts the sectors that did not lock or slipped with the changes
by the magnitude of the loaded period error, every case of a rate pooled.

========  ===========  ==============  ==============  ==============  ==============  ==============
Rate      Below 0.05%  0.05% to 0.10%  0.10% to 0.15%  0.15% to 0.20%  0.20% to 0.25%  0.25% and more
========  ===========  ==============  ==============  ==============  ==============  ==============
40% - 1%  0 of 1,572   2 of 378        5 of 44         4 of 6          0 of 0          0 of 0
40% + 1%  0 of 1,647   1 of 318        6 of 30         3 of 5          0 of 0          0 of 0
70%       0 of 1,580   6 of 366        10 of 49        4 of 4          1 of 1          0 of 0
96%       2 of 1,538   6 of 362        20 of 85        10 of 13        2 of 2          0 of 0
97% - 1%  6 of 1,478   4 of 423        16 of 84        9 of 11         4 of 4          0 of 0
97% + 1%  25 of 1,478  10 of 442       17 of 68        9 of 10         0 of 0          2 of 2
98%       11 of 1,537  3 of 387        17 of 64        7 of 11         1 of 1          0 of 0
========  ===========  ==============  ==============  ==============  ==============  ==============

6.9.2 Wider sub-windows and a shorter chain
-------------------------------------------

The sub-window length S depends on the zone's nominal rate R (``rate``).

==========================  ========  ============  ===============
Zone                        S (bits)  C = S / 4     round(2^18 / C)
==========================  ========  ============  ===============
R >= 0xCA3D71 (79%)         32        8 cycles      32768
R below 0xCA3D71            35        8.75 cycles   29959
==========================  ========  ============  ===============

Section 6.3 takes sample i into sub-window k = floor(beta(i) / (S x 2^24)) for
k = 0, 1 and 2, the window spans nominal bits 0 to 3 S, and the last window
beat L holds the last sample with beta(i) < 3 S x 2^24. The taper position of
section 6.4 is j(i) = floor(64 (beta(i) - S k x 2^24) / (S x 2^24)). A
sub-window holds up to 89 samples at 39% of the sample rate, so I[r][k] and
Q[r][k] are s23 and the whole-window sums s25, the whole-window CORDIC takes
27-bit x and y and the last sub-window's CORDIC 25-bit, z[r][k] takes 14 bits
and the frequency sum of section 6.6 is s31.

In section 6.6 the constant 38836 becomes round(2^18 / C) of the table in G6,
P6, e6 and lambda6, the rate error is epsilon = e / (C x 2^16), and the lever
of lambda starts at the centre of the last sub-window, 2.5 S bits, so 17280
becomes 2.5 S x 256 (20480 or 22400).

The estimates are formed on cycle L + 10 and the new offsets on cycle L + 11,
which reach ``ofs_o`` on cycle L + 12 with ``acq_load_o``. The apply beat is
A = L + 7, N of section 6.6 is 8 (L + 7) - SKEW_BASE - D, and the steps of
section 6.2 start on cycle L + 12. Two register stages of the pipeline of
section 6.7 between the last window beat and the estimates are removed. The
table gives the schedule of section 6.3 with these changes.

==========================  ========  ========  ========  =========  ============
Zone                        Last      L         A         Apply      Apply to
                            sample                        sample     first sync
==========================  ========  ========  ========  =========  ============
97% + 1%, T = 1.0207        98        12        19        139        23.8 bits
97% - 1%, T = 1.0413        98        12        19        139        26.5 bits
79% - 1%, T = 1.2786        121       15        22        163        32.5 bits
78.9% + 1%, T = 1.2549      133       16        23        171        23.7 bits
70%, T = 1.4286             150       18        25        187        29.1 bits
40% + 1%, T = 2.4752        262       32        39        299        39.2 bits
40% - 1%, T = 2.5253        262       32        39        299        41.6 bits
==========================  ========  ========  ========  =========  ============
