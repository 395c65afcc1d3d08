6.9.1 Lock margin
-----------------

The loads of section 6.6 leave timing recovery a phase error and a period
error. The loop runs blind for its 14-cycle delay after the apply beat, so its
first correction meets the loaded phase error plus the period error times
the samples of 14 beats. A Mueller-Muller detector with decisions loses its
bit once the error reaches half a bit, and it must then also hold the
remaining period error with its proportional path when the gear of section
5.5 ends. The lock margin is measured on the reference model against those
two limits.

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
the apply beat. The limit is mean plus five standard deviations below half a
bit for both errors, with every reader clean, at every rate of the range.

The table gives the result with every reader clean, 10,000 sectors per rate
(``make test-gen-lock``, seed 1, urn_tdmr3). Rate 98% lies above the rate
range and is given as a stress point only.

@CLEAN_TABLE@

Runs with one clean reader cover two cases. With one reader enabled the zone
enables one reader and the others carry noise alone. With the others in TA
over the window every other reader has an asperity of 28 LSB from preamble bit
10, as the ``taone`` test places it, and returns to the combination before the
sync mark. Each case runs 250 sectors per rate and build, and the lone reader
takes every reader in turn. The table gives the sectors that did not lock or
slipped.

@LONE_TABLE@

The failures follow the loaded period error more than the phase error. The
table counts the sectors that did not lock or slipped by the magnitude of the
loaded period error, every case of a rate pooled.

@BIN_TABLE@

Three findings follow.

* The pull-in range of section 5.9 is a bound without noise. Its model runs
  the loop on the mean S-curve with correct decisions. On the reference
  model, decision errors and noise kick the phase over the peak of the
  S-curve while the proportional path holds the drift of the remaining
  period error, and sectors slip from period errors of about 0.13% at 96% to
  98% and 0.14% at 70%, against 0.28% and 0.37% in section 5.9. A loop
  without the gear, or with the gear on the integrator alone, slipped five
  and three times as often at 96% (1,000 sectors each), so the gear is kept.
* The ``taone`` sector is a case of the first finding. Its estimates come
  from one reader, whose period error is larger than that of three readers
  (0.06% to 0.09% RMS against 0.05%) because the frequency sum has one
  member, and 0.15% is above the range that the loop holds at 70%. The zero
  phase of a lone reader is not biased, because its error at the first
  correction has the same mean as with every reader clean (within 0.01 bit),
  so a zero phase per lone reader would not help.
* With one reader enabled, readers 1 and 2 fail often at every rate. Their
  adjacent-track interference of 0.14 and 0.22 of the pulse peak is not
  cancelled by a second reader, the solver's MMSE with that reader alone is
  -12 dB and -9 dB, and the fast decisions err too often for the detector.
  No change of acquisition removes this.

The design therefore narrows the period error. The sub-windows are lengthened
and the chain from the last window beat to the apply beat is cut by two
cycles, which leaves the apply beat at the top of the range where it was and
keeps 23.8 bits or more from the apply beat to the first sync bit. Section
6.9.2 gives the changes. The table gives the result with them, 1,000 sectors
per rate with every reader clean and 250 per case with one clean reader.

@FIX_TABLE@

6.9.2 Wider sub-windows and a shorter chain
-------------------------------------------

The sub-window length S depends on the zone's nominal rate R (``rate``).

==========================  ========  ============  ==============
Zone                        S (bits)  C = S / 4     round(2^18 / C)
==========================  ========  ============  ==============
R >= 0xCA3D71 (79%)         32        8 cycles      32768
R below 0xCA3D71            35        8.75 cycles   29959
==========================  ========  ============  ==============

Section 6.3 takes sample i into sub-window k = floor(beta(i) / (S x 2^24)) for
k = 0, 1 and 2, the window spans nominal bits 0 to 3 S, and the last window
beat L holds the last sample with beta(i) < 3 S x 2^24. The taper position of
section 6.4 is j(i) = floor(64 (beta(i) - S k x 2^24) / (S x 2^24)). A
sub-window holds up to 89 samples at 39% of the sample rate, so I[r][k] and
Q[r][k] are s23 and the whole-window sums s25, the whole-window CORDIC
takes 27-bit x and y and the last sub-window's CORDIC 25-bit, z[r][k] takes
14 bits and the frequency sum of section 6.6 is s31.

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
