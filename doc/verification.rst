=================
14 Verification
=================

The block is verified at the top level by a SystemVerilog testbench that
drives both builds through their ports and compares every AXI4-Stream beat with
the reference model. The model is C, written from this datasheet, and is called
over DPI once per clock cycle with the same port values as the block. A
readback generator in C supplies the reader samples and the true bits, and a
double-precision solver gives the ideal combiner against which accuracy is
judged. The hardest units also have testbenches of their own, which are not
described here.

14.1 Testbench
==============

The testbench is a set of plain classes stepped once per rising clock edge by
the top module ``tb_top``. Each class computes the port values of the next
cycle, and the top applies them with nonblocking assignments, so the block and
the model see the same values on the same edge. The components are listed
below.

=================  ==============================================================
Component          Function
=================  ==============================================================
ADC and head       Reader samples, valid and overload of every beat from the
                   readback generator (section 14.2)
Drive controller   Read gate from the generator's sector plan, forced drops,
                   servo gate windows and the zone index, with an optional zone
                   change on the beat of a rise
APB4 master        Setup and access phases with PSTRB, wait states on
                   ``pready_o``, a check of ``pslverr_o`` against the expected
                   value, and a model write call in the cycle a write completes
AXI4-Stream sink   ``m_axis_tready_i`` always high, low in isolated stalls of a
                   given length and spacing, random at a given percentage, or
                   held low
Scoreboard         Every accepted beat (tdata, tkeep, tuser, tlast) against the
                   model's next beat in order, and a record of every sector on
                   the stream
Watchdog           A test fails when no beat is accepted, no APB transfer
                   completes and no sector starts for 20,000 cycles
=================  ==============================================================

The model is stepped on every edge with the reader, drive-controller and
``m_axis_tready_i`` values that the block samples on that edge. While
``rst_ni`` is low the model's reset call replaces the cycle call. An APB write
is passed to the model on the edge on which ``psel_i``, ``penable_i`` and
``pready_o`` are high and ``pslverr_o`` is low, before that edge's cycle call.

The model produces its beats on the same cycles as the block. The scoreboard
still pairs beats by order only, so a beat that leaves one cycle early or late
is reported by content rather than by time. More than 64 block beats waiting
for a model beat, a model beat that the block never sends and a block beat that
the model never produced are errors. Beats that the model holds when a reset
asserts are discarded, because the block's FIFO is cleared by the same reset.

Registers are programmed through C helpers that take the register map from the
software header, so the testbench contains no register address. A helper
queues the APB transfers of one task (a zone entry, a preset set, the sector
format, a command) and the APB master takes them from the queue.

The block starts every test from a random state of its flops, and all
randomness of the testbench comes from seeded generators, so a test name and a
seed reproduce a run exactly. The testbench also compiles in Verilator for
coverage, so it avoids ``randomize()`` and uses ``$urandom`` with a fixed seed.

14.2 Readback generator
=======================

The generator computes each reader's signal in double precision from the bits
of three tracks: the centre track, which carries the sectors, and the two
adjacent tracks with independent random bits and their own write phase. Time
is counted in ADC samples. Bit k of a track is written at
t_k = t_0 + k T + j_k T, where T is the baud period in samples and j_k is the
transition jitter (Gaussian, in bits). Reader r sees the medium at
t - d_r(t), where d_r is its down-track delay, with a linear drift in samples
per 1,000 beats. The parameters are listed below.

=====================  ==============================  ==============================
Parameter              Range used                      Meaning
=====================  ==============================  ==============================
Baud ratio             0.396 to 0.980                  Baud per sample, 40% to 97%
                                                       with a plus or minus 1% offset
PW50                   0.8 to 1.2 bits                 Width of the transition
                                                       response
Transition response    Lorentzian or erf               1 / (1 + (2t / PW50)^2), or
                                                       erf(2 sqrt(ln 2) t / PW50)
Track weights          0 to 1 per reader and track     Cross-track position of the
                                                       reader
Delay                  0 to 48 samples                 Down-track position of the
                                                       reader, with drift
Amplitude              ADC LSBs                        Peak of an isolated transition
Electronic noise       ADC LSBs RMS                    White Gaussian, per sample
Thermal asperity       Reader, beat, height, decay     Baseline pulse with a
                                                       four-sample rise and an
                                                       exponential decay
Dead reader            Reader, beat, mode              From that beat, noise only or
                                                       valid held low
=====================  ==============================  ==============================

With a Lorentzian response a track contributes the sum over k of
(a_k - a_(k-1)) / 2 times the response at t - t_k, where a_k is +1 for bit 1
and -1 for bit 0. With the erf response the same sum is formed with the step
response, and the transitions beyond the summed span are replaced by the bit
they leave. The sum is taken over 28 bits either side for the Lorentzian
response and 10 for the erf response. The signal is scaled by the amplitude,
the noise and asperity baseline are added, and each sample is rounded to the
nearest integer and clipped to -32 to 31. A beat with a clipped sample carries
overload.

A sector on the centre track is a lead-in of preamble bits, the preamble of
the ``++--`` pattern at the baud rate, an optional decoy pattern followed by
random bits, the sync mark (first bit is the most significant bit of the
pattern) and random data bits. Random bits fill the track between sectors.
Read gate rises on the beat that holds the first preamble bit at a reader with
zero delay. It falls on the first beat after the last data bit has passed the
most delayed reader by 24 samples, plus four beats. For each beat the
generator also returns the true bits whose instants fall in the beat and the
true delay of every reader.

14.3 Solver
===========

The solver gives the ideal combiner for the generator's channel. It draws a
second stream with the same channel and its own bits, samples each reader at
the baud instants shifted by that reader's true delay, and adds the
electronic noise and the quantization noise of the ADC (1/12 LSB squared). It
then solves the normal equations, in double precision by a Cholesky
factorization, for 16 taps per reader and a monic target of 3 to 5 taps. The
unknowns are the taps f_r[j] and the target taps g_1 to g_(L-1), chosen so that
the sum of f_r[j] x_r[k + c - j] minus the sum of g_i a_(k-i) best predicts
a_k. The decision delay c is swept over the middle half of the taps, and the
smallest mean squared error is kept. It is the MMSE figure of the accuracy
test, with the main tap at 1.

The solver's taps also serve as presets. A coefficient f, in main-tap units
per ADC LSB, becomes the preset value round(128 M f / G), where M is the main
tap in combined LSBs (384 in the tests) and G the front-end gain. G is 4.0,
the gain that a preset load sets, and the zone's gain target is four times the
mean absolute ADC sample of the channel, so that the gain loop holds G there.
The target taps become round(M g_i).

14.4 Checks
===========

Every test applies the checks below. A test that cannot build or run fails.

* Every accepted beat equals the model's beat in order, and no beat is
  missing or extra on either side.
* Each sector on the stream starts with sector start and ends with one beat
  carrying tlast, and the outcome matches the test's expectation. A completed
  sector has sync found, a clean close, and exactly the programmed number of
  data samples from the beat with sync found to tlast. An aborted or
  overflowed sector closes with erasure. A sector without sync closes without
  erasure and without sync found.
* Where a test expects it, the sticky status bit of the event is read back
  over APB.
* ``m_axis_tvalid_o`` is never unknown out of reset, ``pslverr_o`` is never
  unknown on a completed transfer, and every concurrent assertion in the RTL
  holds.

Several tests also compare the stream with the generator's true bits. The
samples before the data must equal the number of bits on the medium from the
sector-start beat to the first data bit within 2. For the output MSE, the
samples are compared with the solver's target applied to the true bits at the
best lag from -4 to 24 and after a least-squares gain, and the residual is
given in dB relative to the main tap.

14.5 Test plan
==============

The table lists the top-level tests. Each runs on both builds, is selected by
``+URN_TEST=name``, and prints a line beginning with PASS or FAIL. Run times
are for one build on the RTL of the last run, with eight runs sharing the
machine, and will grow as the units fill in.

========  ====================================================  ===================================  =======
Test      What it does                                          Target                               Time
========  ====================================================  ===================================  =======
clean     One 1,024-bit sector at 70% with no noise,            Sync, data count, bit-exact          4 s
          interference or skew (``+URN_CLEAN_DELAYS`` and
          ``+URN_CLEAN_NOISE`` add reader delays or noise)
smoke     One 1,024-bit sector at 70% with noise, jitter,       Sync, data count, bit-exact          4 s
          interference and three reader delays
rates     A 2,048-bit sector at 40% - 1%, 70% and 97% + 1%,     Sync, data count, bit-exact,         5 s
          one zone each                                         samples before the data within 2
long      A 64 kbit sector at 40% - 1% and at 97% + 1%          No stall, no sample lost or          10 s
                                                                duplicated, data count, bit-exact
b2b       Two sectors 12 beats apart at 97% + 1%, then a        Both tails and heads intact,         6 s
          sector cut by read gate and one started at once       ABORT, bit-exact
gate      Read gate dropped in idle, preamble, sync search,     ABORT closes with erasure, normal    8 s
          data and after the data, servo gate in the data       close after the data, SERVO
sync      A decoy mark with tolerance + 1 errors before the     Sync on the true mark, then          6 s
          true mark, then a sector without a mark               NO_SYNC
stall     A 64-beat stall at 97% + 1% in a 16 kbit sector,      No OVERFLOW, then OVERFLOW,          8 s
          then ready 40% of the time                            DROP_COUNT, closing beat
cfg       A format write and a commit completing from 3         Old or new format whole,             8 s
          cycles before to 3 after a rise, then a zone change   bit-exact, ZONE_LATE
          on the rise beat
align     Four sets of delays from 0 to 47.6 samples, the       Residual delay at the move to        10 s
          programmed delay off by up to 0.4 sample, at          DATA under 1/16 bit RMS
          97% + 1% and 40% - 1%
ta        An asperity on one reader in the preamble and one     Sync and data count, erasure flag,   7 s
          in the data                                           TA[r] set
reset     Reset in mid-sector, an APB read held through         INFO read, PSLVERR where due, no     7 s
          reset, a read-gate rise on the first cycle after,     sector while disabled, next sector
          and accesses that must answer with an error           bit-exact
latency   One sector at 40% - 1% and one at 97% + 1% with       ADC to output at most 48 cycles,     7 s
          tready high, then the timing-loop probe below         timing loop at most 14
accuracy  An 8,192-bit sector at 40%, 70% and 97% for each of   Output MSE over the second half of   10 s
          five skews from 0 to 47.5 samples                     the data within 0.5 dB of the
                                                                solver
========  ====================================================  ===================================  =======

The ADC-to-output latency is measured on the ports. It runs from the cycle in
which the block samples the beat that completes the interpolator window of the
last data bit on reader 0 (zero delay), to the cycle in which the beat with
tlast is accepted with tready high. It is taken only from a sector that found
sync and closed after its data count. The sector-start latency, from the cycle
on which the model issues a sector start to the cycle in which the first beat
of that sector is accepted, is reported for every test.

The timing-loop latency is measured on the ports by reading one sector twice
from reset with the same samples at 97% + 1%, the second time with a small
baseline bump (6 LSB, decaying over about a third of a beat) on every reader
after the preamble. The front-end loops are frozen and the sync window is
1,500 bits, so the timing loop is the only path by which the bump can reach
later samples. The bump first changes a few output beats directly. The loop
changes the output again once its correction reaches the NCO. The latency is
the number of cycles between the first differing beat and the first differing
beat after four equal ones. Packing adds up to one cycle of uncertainty, so
the limit applied is 15 cycles. The test also checks that the package
latencies of the loop add up to at most 14.

The alignment error is read from the model's reader offsets on the cycle its
sequencer enters DATA, relative to reader 0, against the generator's true
delays. It equals the block's figure only as long as the stream is bit-exact.

14.6 Cover points
=================

The testbench counts the cover points below on every cycle and prints each
count as a line beginning with COVER at the end of a test. The counts are not
yet checked against a minimum, so a test can pass without reaching its cover
points, and they are not collected into a covergroup.

===========================  ================================================  ========
Name                         Counted when                                      Test
===========================  ================================================  ========
gate_fall_in_state_S         Read gate falls, by the model's sequencer state   gate
                             (urn_seq_state_e) 22 cycles later, when the fall
                             reaches the sequencer
servo_in_sector_cycles       Servo gate and read gate are high together        gate
gate_rise_after_reset        Read gate rises within 3 cycles after reset ends  reset
reset_in_sector              Reset is low while the model's sequencer is not   reset
                             idle
stall_64_beats               tready was low for 64 or more cycles with tvalid  stall
                             high
fifo_level_max               Largest FIFO level of the model                   stall
sync_found                   A beat with sync found is accepted                all
close_clean                  A beat with tlast and no erasure is accepted      all
close_with_erasure           A beat with tlast and erasure is accepted         gate, b2b
close_empty_beat             A closing beat with tkeep zero is accepted        gate
lost_sector_marker           A marker beat of a lost sector is accepted        stall
erased_beat                  A beat with erasure and no tlast is accepted      ta
apb_done, apb_error          An APB transfer completes without or with         reset
                             PSLVERR
apb_wait_cycles              An access phase waits with pready low             all
zone_change_on_rise          The zone index changes on the beat of a rise      cfg
===========================  ================================================  ========

The table lists the cases that the tests are built to reach.

====================================================  ==============
Case                                                  Test
====================================================  ==============
Sector completed at each of 40% - 1%, 70%, 97% + 1%   rates
Sector of 65,536 data bits                            long
Sector start 12 beats after the previous end          b2b
Read gate low in ACQUIRE, SYNC_SEARCH, DATA and END   gate
Sync accepted with a decoy inside the window          sync
Sync window ended without a match                     sync
Commit completing in each cycle from rise - 3 to +3   cfg
Reader delays in each eighth of 0 to 48 samples       align (3-reader)
Asperity in the preamble and in the data              ta
APB transfer held through reset                       reset
APB error on an unmapped address, a read-only         reset
register and a partial zone write
====================================================  ==============

14.7 Running the tests
======================

``make test-top-NAME`` runs test NAME on both builds, ``make
test-top-NAME-urn_tdmr3`` on one, and ``make test-top`` runs all of them and
ends with a count of passed and failed runs. ``SIM_SEED`` sets the seed of the
simulator, of the block's random start state and of the testbench. Each run
writes its log to ``top/BUILD/NAME/sim.log`` under the build folder.

14.8 Generator self-check
=========================

``make test-gen`` builds a small C program that checks the generator and the
solver without the simulator. It checks that one seed and one call sequence
give the same samples, that a reader with an integer delay of 13 samples
repeats the samples of reader 0 exactly, that the preamble repeats every four
bits, that clipped samples stay in range and raise overload, and that the
solver's MSE is under -25 dB without noise, rises with noise, does not rise
with a longer target, and comes with a monic target.

14.9 Status
===========

Every test was run on both builds with the RTL and model of the last run. All
of them build and run to the end, and all of them fail. The failures seen are
listed below. They come from units that are still being filled in. The
accuracy test runs, but no sector has yet reached its data phase with a
matching stream, so no accuracy figure exists.

==============================================  ==========================================
Failure                                         Seen in
==============================================  ==========================================
First stream difference from the model is one   every test; clean from beat 24
LSB in one lane (beat 13 with noise or reader
delays), after which the streams diverge
Sync mark not found, sector closes with         every test with noise or interference
NO_SYNC after the window
Alignment error at the move to DATA up to       align
1.1 bit at 40% - 1% (model figure)
Timing loop measured at 24 cycles at the        latency
ports (probe of section 14.5)
==============================================  ==========================================

The generator self-check passes.
