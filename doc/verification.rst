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
APB4 master        Setup and access phases with PSTRB and a random PPROT per
                   transfer, wait states on ``pready_o``, a check of
                   ``pslverr_o`` against the expected value, and a model write
                   call in the cycle a write completes
AXI4-Stream sink   ``m_axis_tready_i`` always high, low in isolated stalls of a
                   given length and spacing, random at a given percentage, or
                   held low
Scoreboard         Every accepted beat (tdata, tkeep, tuser, tlast) against the
                   model's next beat in order, a record of every sector on the
                   stream, and every model beat with the cycle it appeared on
Watchdog           A test fails when no beat is accepted, no APB transfer
                   completes and no sector starts for 20,000 cycles
=================  ==============================================================

The model is stepped on every edge with the reader, drive-controller and
``m_axis_tready_i`` values that the block samples on that edge. While
``rst_ni`` is low the model's reset call replaces the cycle call. Reset is
normally driven on a clock edge. The reset test moves both of its reset edges
to a random point between two clock edges (0.1 to 1.6 ns after the edge), so
the block enters reset at once and the model follows on the next edge, the
first on which the testbench sees ``rst_ni`` low. An APB write is passed to
the model on the edge on which ``psel_i``, ``penable_i`` and ``pready_o`` are
high and ``pslverr_o`` is low, before that edge's cycle call.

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
seed reproduce a run exactly. The readback generator of a test is seeded with
the seed that the test names plus 7,919 times (``SIM_SEED`` - 1), so seed 1
keeps the named seeds and every other seed draws other bits and noise. The
testbench also compiles in Verilator for coverage, so it avoids
``randomize()`` and uses ``$urandom`` with a fixed seed.

14.2 Readback generator
=======================

The generator computes each reader's signal in double precision from the bits
of three tracks: the centre track, which carries the sectors, and the two
adjacent tracks with independent random bits and their own write phase. Time
is counted in ADC samples. Bit k of a track is written at
t_k = t_0 + k T + j_k T, where T is the baud period in samples and j_k is the
transition jitter (Gaussian, in bits). Reader r sees the medium at
t + d_r(t), so it leads reader 0 by its delay d_r, which is the delay that the
skew buffer and interpolator add to that reader. d_r has a linear drift in
samples per 1,000 beats. The parameters are listed below.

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
zero delay. It falls four beats after the first beat that lies 24 samples plus
the largest reader delay after the last data bit at that reader. For each beat
the generator also returns the true bits whose instants fall in the beat and
the true delay of every reader.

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

The timing shifts of the zone follow the rate: ``timing_kp`` / ``timing_ki``
of 2 / 2 below 55% of the sample rate, 3 / 3 up to 85% and 3 / 4 above. Every other loop gain
and threshold is one value for all zones. The TA sum threshold is 120, below
the low-passed beat sum of about 200 that the 28-LSB asperity of the TA test
gives, and no other test raised a TA with it. The shifts were chosen with
``dv/gen/urn_tune.c`` (built by ``make gen-tune``), which programs the model
alone as the testbench does and reads sectors from the generator, without the
simulator. Shifts of 2 to 6
were swept for both paths. With the generator's default noise, jitter and
interference, the reader delays of the smoke test, a 160-bit preamble, a
20-bit sync mark with tolerance 2 in a 48-bit window and 2,048 data bits,
eight seeds of four sectors gave the results below. The output MSE of a
sector is taken over the second half of its data in blocks of 256 samples,
each against the solver's target on the true bits at the best lag and after
a least-squares gain, and the gap is that MSE minus the solver's.

=============  ===========  ============  ==============  ===============
Rate           Sync found   Solver MSE    Gap, median     Gap under 1 dB
=============  ===========  ============  ==============  ===============
40% - 1%       24 of 32     -18.4 dB      0.7 dB          13 of 24
70%            18 of 32     -18.8 dB      4.0 dB          0 of 18
97% + 1%       15 of 32     -19.4 dB      11.5 dB         0 of 15
=============  ===========  ============  ==============  ===============

The last column counts the sectors with sync. A sector with a large gap found
sync and then slipped, because its best lag moves steadily from block to
block, so its timing loop never locked.

No setting of the timing shifts, sync tolerance or window reached sync in
every sector. The one-shot period estimate of the alignment estimator
(section 6.5) was recomputed in double precision on the generator's samples
over 100 seeds, with the phase advance averaged over the three readers. Its
error is compared below with 0.28%, the pull-in range that section 5.8 gives
at 97% + 1% (0.44% at 40% - 1%).

============  ============================  ==============  ============
Rate          Channel                       Error, RMS      Over 0.28%
============  ============================  ==============  ============
40% - 1%      noise and interference        0.88%           70 of 100
70%           noise and interference        0.39%           49 of 100
97% + 1%      no noise, no interference     0.59%           100 of 100
97% + 1%      noise and interference        0.65%           86 of 100
============  ============================  ==============  ============

At 97% + 1% the third harmonic of the preamble aliases to 0.27 cycles per
sample, next to the fundamental at 0.245, and moves the phase advance between
the two 16-sample halves even without noise. Elsewhere the random bits of the
adjacent tracks dominate.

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
* Every cover point that the test lists in section 14.6 was reached.

Several tests also compare the stream with the generator's true bits. In a
sector with sync, the samples before the data must equal the model's NCO
instants on sector beats 0 to 17 (before the acquisition load), plus the bits on
the medium from the load to the first data bit, plus the decision delay of the
solver's presets (its centre tap), within 2 (section 14.5). For the output MSE,
the samples are compared with the solver's target applied to the true bits at the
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
                                                                of the count below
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
after the preamble. The front-end loops are frozen, the zone's timing shifts
are 0 (proportional) and 15 (integral) and the sync window is 1,500 bits, so
the timing loop is the only path by which the bump can reach later samples.
The bump first changes a few output beats directly. The loop changes the
output again once its correction reaches the NCO. The reading is the number
of cycles between the first differing beat and the first differing beat after
four equal ones.

The first correction often moves the output by less than one LSB, so the
reading can exceed the loop latency by several cycles. The same reading is
therefore taken on the model's own stream, with each model beat timed by the
cycle on which it appeared, and the block passes when its reading is at most
the model's plus one cycle of packing. The test also checks that the package
latencies of the loop add up to at most 14.

The rates and long tests count the samples of each sector with sync before
its first data sample. The NCO follows the medium only from the acquisition
load, because the sector-start beat and the two beats after it carry instants
of the previous NCO state and the next beats run at the zone period from phase
0 (sections 5.6 and 6.6). The expected count is therefore the sum of three
terms:

* the NCO instants of sector beats 0 to 17, before the apply beat, read from
  the model's count of NCO instants,
* the bits on the medium from the first bit at or after raw sample 8 x 18 - 7
  of the sector-start beat's frame (reader 0, zero delay) up to the first data
  bit, taken from the generator's bit instants,
* the decision delay of the solver's presets (its centre tap).

The stream count must equal this sum within 2. The model's count taken seven
cycles after the cycle in which the ports sample the rise beat includes the
instants of the sector-start beat. This offset was read from a first sector after reset at
40% - 1%, where the period changes from 2.0 to the zone period on sector beat
3. The first term stands for the block only while the stream is bit-exact, and
the second assumes that the load puts the first loaded instant on the first
medium bit after the apply beat's start, which the slack of 2 covers.

The no-loss count of the long test is taken from the model's count of NCO
instants, because no port or named signal of the block carries it, so it
stands for the block only while the stream is bit-exact. The instants of the
sector are those of its beats from the sector-start beat to the beat before
the fall, taken from the count with the offset given above. For a
completed sector the instants after its last data sample are subtracted,
counted on the medium of reader 0 from the bit after the data plus the
decision delay. The rest must equal the samples of the sector on the stream
within one beat of instants (ceil(8 x baud ratio)).

The alignment error is read from the model's reader offsets on the cycle its
sequencer enters DATA, relative to reader 0, against the generator's true
delays. It equals the block's figure only as long as the stream is bit-exact.

14.6 Cover points
=================

The testbench counts the cover points below on every cycle and prints each
count as a line beginning with COVER at the end of a test. Each test lists the
points that its scenario is built to reach, given in the last column, and a
listed point with a count of zero fails the test. The largest FIFO level is
printed only.

===========================  ================================================  ============
Name                         Counted when                                      Test
===========================  ================================================  ============
gate_fall_in_state_S         Read gate falls, by the model's sequencer state   gate, for
                             (urn_seq_state_e) 22 cycles later, when the fall  S = 1 to 4
                             reaches the sequencer
servo_in_sector_cycles       Servo gate and read gate are high together        gate
gate_rise_after_reset        Read gate rises within 3 cycles after reset ends  reset
reset_in_sector              Reset is low while the model's sequencer is not   reset
                             idle
stall_64_beats               tready was low for 64 or more cycles with tvalid  stall
                             high
fifo_level_max               Largest FIFO level of the model                   none
sync_found                   A beat with sync found is accepted                all
close_clean                  A beat with tlast and no erasure is accepted      all
close_with_erasure           A beat with tlast and erasure is accepted         gate, b2b,
                                                                               stall
close_empty_beat             A closing beat with tkeep zero is accepted        gate
lost_sector_marker           A marker beat of a lost sector is accepted        none
erased_beat                  A beat with erasure and no tlast is accepted      ta
apb_done                     An APB transfer completes without PSLVERR         all
apb_error                    An APB transfer completes with PSLVERR            reset
apb_wait_cycles              An access phase waits with pready low             all
zone_change_on_rise          The zone index changes on the beat of a rise      cfg
===========================  ================================================  ============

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

``make test-top-NAME`` runs test NAME on both builds and ``make
test-top-NAME-urn_tdmr3`` on one. ``SIM_SEED`` sets the seed of the simulator,
of the block's random start state, of the testbench and of the generator. Each
run writes its log to ``top/BUILD/NAME/sim.log`` under the build folder.

``make test-top`` runs every test on both builds, ``TOP_JOBS`` (8) at a time,
and judges each run against ``dv/tests/known_issues.txt``. That file holds one
line per test and build, with the test name, the build and a one-line reason.
The verdicts are listed below. The target fails on a FAIL or a NOT RUN line
and ends with a count of each. The whole set took 50 s with eight jobs on an
eight-core machine that other runs shared, and ``make test`` includes it.

===========  ===================================================================
Verdict      Run
===========  ===================================================================
PASS         The log has a PASS line and the simulator exited with zero
FAIL         The test reached a verdict of failure (a FAIL line, or a PASS line
             with a failed assertion) and is not listed
KNOWN ISSUE  As FAIL, and listed
NOW PASSES   As PASS, and listed, so the line can leave the list
NOT RUN      No verdict in the log (build error, crash, missing file), listed
             or not
===========  ===================================================================

``make vl-top`` builds the testbench of both builds in Verilator for
coverage (``VL_EXTRA`` adds options such as ``--coverage``). The C sources
are first compiled as C into a library under ``vl/`` in the build folder,
because Verilator compiles ``.c`` sources as C++. The executable is
``vl/BUILD/tb_BUILD`` and takes the same plusargs. Verilator stops at the
first ``$error`` unless ``+verilator+error+limit+N`` raises the limit.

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

Every test was run on both builds with ``make test-top`` on the RTL and model
of the last run. All runs build and run to the end, and every stream was
bit-exact against the model. Clean, smoke, sync and stall pass on both builds.
The other 20 runs fail and are listed with their reasons in
``dv/tests/known_issues.txt``, which ``make test-top`` reads so that only a new
failure fails the target.

Most failing runs fail because a sector finds no sync and closes with NO_SYNC
after its window, so its data count, ABORT or asperity check cannot be met. The
table gives the sectors without sync by test.

========  ======================================  ======================================
Test      urn_tdmr3                               urn_tdmr2
========  ======================================  ======================================
rates     the sector at 70%                       the sector at 40% - 1%
long      the sector at 97% + 1%                  the sector at 97% + 1%
b2b       the three sectors before the last       the last sector
gate      the two sectors that should reach DATA  none
cfg       seven of eight                          seven of eight
align     three at 97% + 1%, one at 40% - 1%      four at 97% + 1%, two at 40% - 1%
ta        both sectors                            the first sector
reset     the sector after reset                  the sector after reset
latency   the sector at 97% + 1%                  both sectors
========  ======================================  ======================================

The other failures are the following:

* In long on urn_tdmr3 the 40% - 1% sector found sync and then slipped, so
  read gate closed it with erasure 512 data samples short.
* Gate misses the cover point of a closing beat with tkeep zero on both builds.
* Accuracy misses the 0.5 dB limit at every rate. Sectors that kept lock are
  0.5 to 0.9 dB above the solver at 40% and 3.1 to 3.9 dB above it at 70%.
  The other sectors found no sync or slipped.

The timing-loop probe of the latency test read 16 cycles on urn_tdmr3 and 18
on urn_tdmr2, equal to the model's reading in both cases, against 14 cycles by
the package latencies.

Where a sector reached DATA, its samples before the data matched the count of
section 14.5 within 2 (rates and long, both builds, at 40% - 1%, 70% and
97% + 1%). The no-loss count of the long test differed by 0 at 40% - 1% on
both builds.

Zone defaults from 55% to 85% use timing shifts 3 / 3 instead of 2 / 2, and
rates below 55% keep 2 / 2 because of the second table row pair below. With 3 /
3 up to 85% the top-level tests kept the eight passing runs passing, and the
failing runs failed in the same sectors with the following exceptions. In align
one more 40% - 1% sector finds sync on each build. In accuracy on urn_tdmr3 one
more 40% sector finds sync and then slips, and the 70% sectors gain 0.1 to
0.3 dB. In long on urn_tdmr3 the slipping sector keeps 141 more data samples
before it is cut. With the model alone (``make gen-tune``, eight seeds of four
sectors) the shifts gave the results below.

======================  =======  ===========  ==============  ===============
Rate, preamble          Shifts   Sync found   Gap, median     Gap under 1 dB
======================  =======  ===========  ==============  ===============
70%, 400 bits           2 / 2    17 of 32     32.2 dB         0
70%, 400 bits           3 / 3    28 of 32     22.2 dB         0
40% - 1%, 160 bits      2 / 2    24 of 32     0.7 dB          13
40% - 1%, 160 bits      3 / 3    21 of 32     13.6 dB         5
======================  =======  ===========  ==============  ===============

At 70% the larger shifts find sync more often but most sectors still slip. At
40% - 1% they find sync less often and hold lock in fewer sectors than 2 / 2.

The generator self-check passes.

14.10 Formal proofs
===================

Three property sets are proven with SymbiYosys on the units where simulation
is least likely to reach the failing case: the output buffer, the register
block with its zone table, and the input registers. Each set is a property
module bound into its unit, and the same module carries every property twice.
The proof form is an immediate assertion on one expression, and the simulation
form is a concurrent assertion built with the assertion macros. The
simulation form runs in the output buffer and register unit testbenches and
in the smoke test of the 3-reader build.

Every proof is unbounded. A proof that fails, stays undecided or passes its
time limit of 300 seconds fails the run. Each proof starts from reset with
every input free, except for the environment rules listed with it, and resets
may occur at any later cycle. Assertions inside the units are compiled out for
the proofs and checked only in simulation.

The proofs and their engines are listed below.

=============  ==========================  ===============================  ==========
Proof          Unit and size               Engine                           Time
=============  ==========================  ===============================  ==========
inreg          urn_inreg                   property-directed reachability   about 5 s
regs           urn_regs with urn_zone,     property-directed reachability   about 20 s
               3 readers
obuf control   urn_obuf, FIFO depth 8      property-directed reachability   about 20 s
obuf order     urn_obuf, FIFO depth 8      k-induction, depth 6             about 10 s
=============  ==========================  ===============================  ==========

14.10.1 Output buffer
---------------------

The output buffer is proven with a FIFO depth of 8 instead of 128, so the FIFO
RAM wrapper takes its flop mapping. The depth is changed in a staged copy of the
source, and nothing else differs. The sequencer's beat rules are assumed:
n is at most 8, a data start lies below n and is in lane 0 when it comes with a
close, a sector start never arrives inside a sector, and outside a sector only
a sector start carries samples, a data start or a close.

One admitted beat is picked at a free cycle and lane and followed to the
stream. The count of beats ahead of it is the occupancy (output register,
FIFO and skid queue) when it is admitted, plus the beats admitted before it in
the same cycle, and it falls by one on every handshake. The properties are
listed below.

====================  ===========================================================================
Property              Statement
====================  ===========================================================================
f_conserve            The occupancy rises by the beats admitted and falls by the handshakes
f_no_write_full       No FIFO write when the FIFO holds 8 beats
f_no_read_empty       No FIFO read when the FIFO is empty
f_pointers            Write address minus read address equals the FIFO count
f_occupancy           FIFO count plus skid count is at most the depth
f_skid_range          The skid queue holds at most 2 beats
f_stable              With tvalid high and tready low, the next cycle has tvalid high and the
                      same tdata, tkeep, tuser and tlast
f_progress            With tready held high, a picked beat waits at most depth + 5 cycles
f_inside              A picked beat still waiting has fewer beats ahead than the occupancy
f_held_output         A picked beat with none ahead and tvalid high is the output beat
f_held_ram            A picked beat in the FIFO is stored at the read address plus its position
f_held_skid           A picked beat in the skid queue is stored at its position there
f_order               The handshake that finds no beat ahead of a picked beat carries exactly it
====================  ===========================================================================

The last five properties form the order proof. Because the picked beat is
arbitrary, every beat leaves once, unchanged and in order. The order proof
takes the first six properties as assumptions, which the control proof
establishes for every reachable state, so its induction starts only from
reachable counts.

14.10.2 Register block and zone table
-------------------------------------

The register block is proven together with its zone table. The table RAM is
replaced by a model whose read data is free, because the properties concern
which words are read and when, never the stored values. The APB4 master rules
are assumed: penable only with psel, an access phase on the cycle after every
setup phase, request signals held until pready, and penable low after the
completing cycle. The start input is assumed to come only with a ready zone
copy and the block enabled, and sos_i to follow it by one cycle.

Every commit is counted. The committed registers take the count when they
load, one cycle after the commit, and the zone copy takes it on the cycle it
becomes valid. The properties are listed below.

=====================  ==========================================================================
Property               Statement
=====================  ==========================================================================
f_no_read_in_burst     No prefetch read while a commit burst writes the table
f_burst_writes         Every table access during a burst is a write
f_fill_address         The k-th prefetch read after a restart reads word k of the tagged entry
f_fill_whole           The copy becomes valid only after all 16 words of the entry were read
f_fill_clean           The copy becomes valid only if no table write hit its entry since the
                       prefetch restarted
f_copy_from_fill       The copy is written only with the data of a prefetch read
f_copy_frozen          A valid copy is never written
f_ready_not_loading    The zone copy is never ready while the committed registers load
f_start_one_epoch      At a decided start, the zone copy and the committed registers come from
                       the same commit
f_commit_after_burst   A commit never completes while its burst runs
=====================  ==========================================================================

Together they show that a sector start never sees a half-written entry and
that a commit takes effect at once for both the registers and the copy.

14.10.3 Input registers
-----------------------

The input registers are proven with all inputs free. A reference of the gate
rules of section 1.4 is kept beside the unit: the gates of the beat each marker
belongs to, the armed state of a pending start, and the beats since the last
sos. The properties are listed below.

===================  ============================================================================
Property             Statement
===================  ============================================================================
f_spaced             Every sos comes at least PIPE_CLEAR (64) beats after the previous one
f_sos_opens          A beat with sos is in the sector and has no eos
f_sos_gates          A beat with sos has read gate high, servo gate low, the block enabled and
                     the zone copy ready
f_sos_armed          A beat with sos follows a rise of read gate that was not cancelled
f_start_marks        start_o is high exactly one cycle before a marker with sos
f_in_sector_gates    A beat in the sector has read gate high, servo gate low and the block enabled
f_continuous         A sector ends only with a beat that carries eos
f_opens_with_sos     A sector begins only with a beat that carries sos
f_eos_closes         A beat with eos is outside the sector and follows a beat inside it
f_eos_servo          eos_servo is set exactly on an eos beat with servo gate and read gate high
                     and the block enabled
f_servo              The servo bit equals servo gate of the beat
f_zone_late          ZONE_LATE is raised only for a rise while the zone copy is not ready
===================  ============================================================================

14.10.4 Checks of the proofs
----------------------------

Each proof was checked once against a faulty copy of its unit, and each copy
failed. The copies were a sector start spacing of 63 beats in the input
registers, eos_servo set from servo gate alone, a prefetch read allowed during
a burst, a commit that does not restart the prefetch, and the two skid queue
entries swapped in the output buffer. They are not part of the regular run.

14.10.5 Running the proofs
--------------------------

``make formal`` stages the sources, runs the four proofs one after the other
and then the three simulations with the bound properties. It prints one PASS
or FAIL line per proof and per simulation, and takes about one minute.
``make formal-proofs`` and ``make formal-sim`` run each half alone.

14.11 Coverage
==============

Line and branch coverage is collected with Verilator from the unit
testbenches and from the smoke test of both builds. Every testbench is built
with line and user coverage. In the Verilator release used (5.052), line
coverage also records both outcomes of every if and every case item as branch
points, and no separate branch option exists. The C sources of a testbench
are compiled as C and linked in. Flops start from random values, and the
top-level builds also take the time-zero edge of their reset, because their
reset synchronizer would otherwise start released. The results of all runs are
merged, and each RTL file is held against a target of 90% for lines and for
branches. A testbench that does not build, fails or ends without a PASS line
fails the target, even when every file meets it.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line with its
reason, and are listed again below.

=======================  ===================================================================
Excluded                 Reason
=======================  ===================================================================
Both packages            Types and constants only, no statements
Static checks            Elaboration checks, never executed in a passing build
RAM mapping checks       Time-zero check of the RAM wrappers and its error message
Flop mapping of the      Never elaborated, because its only instance maps to the
one-read one-write RAM   register-file macro
Coefficient digit        Evaluated only at elaboration by a static check
check of the
interpolator bank
Two function bodies of   Called on every cycle from the block comparison, but the
the detector block       simulator records no hits inside them, so the calling lines
                         carry the coverage
=======================  ===================================================================

The figures of the last run are listed below. The timing and alignment units
are reached only by the smoke tests, because the timing unit testbench does not
build in Verilator: it calls ``$abs``, which Verilator does not provide. The
reference model self-test contains no RTL and is not part of the run. The top
files of both builds and the one-read one-write RAM wrapper contain only
instances and continuous assignments, which carry no coverage points.

=======================  ==========  ============  =====================================
File                     Lines       Branches      Reached by
=======================  ==========  ============  =====================================
urn_adapt.sv             97.6%       97.3%         adapt, smoke
urn_adapt_grad.sv        100%        100%          adapt, smoke
urn_align.sv             97.4%       97.1%         smoke
urn_align_cordic.sv      100%        100%          smoke
urn_align_corr.sv        98.6%       93.8%         smoke
urn_comb.sv              98.2%       96.9%         comb, adapt, smoke
urn_fe.sv                98.9%       98.1%         fe, smoke
urn_inreg.sv             97.9%       96.5%         smoke
urn_interp.sv            100%        100%          interp, smoke
urn_interp_bank.sv       100%        100%          interp, smoke
urn_interp_lane.sv       100%        100%          interp, smoke
urn_mon.sv               100%        100%          regs, smoke
urn_obuf.sv              100%        99.1%         obuf, smoke
urn_obuf_pack.sv         100%        100%          obuf, smoke
urn_pdet.sv              100%        96.1%         pdet, smoke
urn_pdet_acs.sv          98.1%       96.6%         pdet, smoke
urn_pdet_block.sv        100%        100%          pdet, smoke
urn_pdet_bm.sv           100%        100%          pdet, smoke
urn_pdet_half.sv         100%        100%          pdet, smoke
urn_pdet_ref.sv          97.5%       95.7%         pdet, smoke
urn_ram_1p.sv            100%        100%          regs, smoke
urn_regs.sv              99.0%       98.8%         regs, smoke
urn_rst_sync.sv          100%        100%          smoke
urn_seq.sv               100%        100%          seq, smoke
urn_skew.sv              100%        100%          interp, smoke
urn_tdmr_core.sv         100%        100%          smoke
urn_timing.sv            99.1%       92.6%         smoke
urn_zone.sv              100%        100%          regs, smoke
Total                    99.0%       98.2%
=======================  ==========  ============  =====================================

Every file meets the target. The run still fails it, because the timing unit
testbench does not build. Of the 41 user cover points of the RTL (per instance),
24 were hit. Those never hit include the start of thermal asperity handling
and a dead reader in the front end, coefficient and target saturation in the
adaptation engine, and a commit on the cycle of a sector start. The
cover points of the test plan (section 14.6) are counted by the testbench
itself and are not part of these figures.

``make coverage`` builds and runs every testbench, merges the results and
prints the table with a PASS or FAIL line. It takes under ten minutes. The
merged data, an lcov file and annotated sources are written to the coverage
folder of the build.
