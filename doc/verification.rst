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
                   ``pslverr_o`` against the expected value, a model write
                   call in the cycle a write completes, and a model read after
                   the setup cycle of a read, compared when the read completes
AXI4-Stream sink   ``m_axis_tready_i`` always high, low in isolated stalls of a
                   given length and spacing, random at a given percentage, or
                   held low
Scoreboard         Every accepted beat (tdata, tkeep, tuser, tlast) against the
                   model's next beat in order, a record of every sector on the
                   stream, and every model beat with the cycle it appeared on
Interrupt check    ``irq_o`` on every edge after reset against the model's
                   interrupt register of the same cycle, an unknown value
                   counting as a mismatch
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
samples per 1,000 beats. The parameters are listed below, with the values of
the testbench's channel where it sets one.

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
                                                       reader
Drift                  0 or 0.25 samples per 1,000     Change of the delay over time
                       beats
Amplitude              ADC LSBs                        Peak of an isolated transition
Electronic noise       ADC LSBs RMS                    White Gaussian of that RMS per
                                                       sample, ahead of the filter
Analog filter          8th order, cutoff 0.5 of the    Butterworth low-pass ahead of
                       baud rate, at most 0.37 of the  every ADC, -3 dB at the cutoff
                       sample rate
Thermal asperity       Reader, beat, height, decay     Baseline pulse with a
                                                       four-sample rise and an
                                                       exponential decay
Dead reader            Reader, beat, mode              From that beat, noise only or
                                                       valid held low
Interference level     0 to 20 dB per reader           Centre-track power over that
                                                       of both side tracks, which are
                                                       scaled together
Adjacent preamble      Reader, weight 0 to 0.5 of the  ``++--`` pattern on an
                       pulse peak                      otherwise flat adjacent track
                                                       over each sector's lead-in and
                                                       preamble, at a random phase of
                                                       0 to 4 bits per sector
=====================  ==============================  ==============================

With a Lorentzian response a track contributes the sum over k of
(a_k - a_(k-1)) / 2 times the response at t - t_k, where a_k is +1 for bit 1
and -1 for bit 0. With the erf response the same sum is formed with the step
response, and the transitions beyond the summed span are replaced by the bit
they leave. The sum is taken over 28 bits either side for the Lorentzian
response and 10 for the erf response, each widened by the bits that the
filter's impulse response spans. The signal is scaled by the amplitude, the
noise and asperity baseline are added, and each sample is rounded to the
nearest integer and clipped to -32 to 31. A beat with a clipped sample carries
overload.

The analog filter stands for the continuous-time filter of a read channel's
front end, so the 6-bit samples are band-limited as on a real head. It acts
on the continuous-time readback before sampling and quantization, on every
reader, in the following ways:

* The transition response is convolved with the filter's impulse response in
  double precision (Simpson's rule at 1/32 sample), tabulated at 1/32 sample
  and read by cubic interpolation.
* The electronic noise is white noise through the filter, sampled exactly
  from the filter's state equations, so its variance is sigma squared times
  twice the filter's noise bandwidth in cycles per sample (0.40 sigma squared
  at 40%, 0.70 at 70% and 0.75 at 97%).
* The asperity baseline, a difference of two exponentials, is filtered in
  closed form.

The filter's group delay at DC (2.2 samples at 97%, 4.1 at 40%) is taken out
of all three, so bit instants and reader delays keep their meaning. With a
cutoff of half the baud rate the signal band is kept, and the cap holds the
power of the readback above half the sample rate well below the power under
it. ``make test-gen`` measures 34.9 dB at 97% + 1%, 46.8 dB at 70% and
85.4 dB at 40% - 1%. The set-up call is
``urn_gen_set_filter``, and the testbench's channel passes the values of
``GEN_CTF_ORDER``, ``GEN_CTF_CUTOFF`` and ``GEN_CTF_CAP`` in
``dv/tb/urn_gen_dpi.sv``.

The drift moves d_r by the stated number of samples for every 1,000 beats
from beat 0. At 0.25 samples per 1,000 beats (``GEN_SKEW_DRIFT``) a 64 kbit
sector moves the drifting reader by 2.0 samples at 97% + 1% and by 5.2 at
40% - 1%, so every long sector crosses an integer sample. No top-level test
sets a drift yet.

A sector on the centre track is a lead-in of preamble bits, the preamble of
the ``++--`` pattern at the baud rate, an optional decoy pattern followed by
random bits, the sync mark (first bit is the most significant bit of the
pattern) and random data bits. Random bits fill the track between sectors.
Read gate rises on the beat that holds the first preamble bit at a reader with
zero delay. It falls four beats after the first beat that lies 24 samples plus
the largest reader delay after the last data bit at that reader. For each beat
the generator also returns the true bits whose instants fall in the beat and
the true delay of every reader.

The adjacent-track preamble stands for the preamble of the neighbouring track
written in the same slot as the sector's own. Its phase against the centre
track's preamble is drawn from a stream of its own when a sector is planned,
and ``urn_gen_side_phase`` returns it. The preamble is off unless a reader is
given a weight (``urn_gen_set_side_preamble``), and the other draws do not
depend on it, so every existing test keeps its samples.

14.3 Solver
===========

The solver gives the ideal combiner for the same channel and the same ADC. It
works on the quantized ADC samples that the block receives. Each reader's
samples are interpolated in double precision at the instant where that reader
sees bit k, the sample position m with m + d_r(m) equal to the bit's instant,
by a 64-tap Kaiser-windowed sinc (beta 7). On tones up to 0.45 cycle per
sample its error is 81 dB below the signal (``make test-gen``). The solver
then solves the normal equations, in double precision by a Cholesky
factorization, for 16 taps per reader and a monic target of 3 to 5 taps. The
unknowns are the taps f_r[j] and the target taps g_1 to g_(L-1), chosen so that
the sum of f_r[j] x_r[k + c - j] minus the sum of g_i a_(k-i) best predicts
a_k, where x_r[k] is the interpolated sample. The decision delay c is swept
over the middle half of the taps, and the smallest mean squared error is kept,
with the main tap at 1.

The solver runs in two ways. Before a sector, for the presets, it draws a
private stream of the same channel with its own bits and noise and fits 6,000
bits. After a sector it fits the second half of that sector's data field on
the generator's own samples (``urn_gen_solve_sector``), which are the bits that
the accuracy test scores, and that figure is the MMSE of the accuracy test.

The solver's taps also serve as presets. A coefficient f, in main-tap units
per ADC LSB, becomes the preset value round(128 M f / G), where M is the main
tap in combined LSBs (384 in the tests) and G the front-end gain. G is 4.0,
the gain that a preset load sets, and the zone's gain target is four times the
mean absolute ADC sample over the fitted bits, so that the gain loop holds G
there. The target taps become round(M g_i).

The timing shifts of the zone are the recommended gains of section 5 by the
zone's nominal rate: ``timing_kp`` / ``timing_ki`` of 3 / 4 below 56% of the
sample rate, 4 / 5 below 79% and 5 / 6 from there to 97%. Every zone carries
a ``zero_phase`` of -0.125 sample (code -128), chosen with the model alone
(``make gen-tune``, seeds 1 to 3 of 8 sectors per rate). It is the one value
that brings the mean phase error at the first position of the apply beat,
taken against the settled lock point, within 0.04 bit at 40%, 70% and 97% on
the testbench's channel, where 0 left it up to 0.14 bit late on average
(section 5.8). The
adaptation steps of every zone are ``coef_mu`` 14 and ``target_mu`` 12 for the
first 1,024 adapted bits (``mu_switch``), then ``coef_mu_trk`` 16 and
``target_mu_trk`` 14, a quarter of the first steps. They were chosen with the
model alone (``make gen-tune``, four seeds of one 8,192-bit sector at 40% and
70%). Tracking shifts from 14 to 18 for the coefficients, with the target two
shifts below, gave the same MSE over the second half of the data within
0.05 dB in every sector that held lock, so the schedule settles well inside
the first half. On the accuracy test's channel the LMS share of section 13.4
at 40% (``make test-gen-budget`` with the zone's steps changed, before the
tracking and pipelining changes of section 6.10 and 8.7) stayed between 2.44%
and 2.56% for ``coef_mu`` 12 to 15, ``coef_mu_trk`` 12 to 28,
``target_mu_trk`` 13 to 28 and ``mu_switch`` 0 to 8,192, and was 2.60% with
adaptation held off by tracking shifts of 28 from the first bit. The adapted
equalizer stays close to its presets, and the share hardly depends on the
step schedule, so the schedule is the same at every rate.

``align_mu`` is 10 below 56% of the sample rate, 11 from 56% to 79% and 12
from there, the recommended values of section 6.10.8. Every other loop gain and threshold is
one value for all zones. The TA sum threshold is
120, below the low-passed beat sum of about 200 that the 28-LSB asperity of
the TA test gives, and no other test raised a TA with it.

The step schedule was chosen with ``dv/gen/urn_tune.c`` (built by ``make
gen-tune``), which programs the model alone as the testbench does and reads
sectors from the generator, without the simulator. It prints the output MSE of
every sector over the second half of its data in blocks of 256 samples, each
against the solver's target on the true bits at the best lag and after a
least-squares gain, next to the solver's figure for the same bits.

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
* The model's STICKY.NO_LOAD must not rise in a sector that the test plans
  with a clean reader. Only the one-beat read-gate pulse of gate, which holds
  no preamble, and the sectors of noload with every reader in TA are planned
  without one. The block's bit is compared with the model's on every read of
  STICKY and INT_STATUS, and every test that drains the stream reads STICKY.
* A sector that the written-bit check or the no-loss count finds slipping
  must raise SLIP on the model, or it fails as a silent slip. A SLIP in a
  locked sector is noted and not judged, because a locked sector whose error
  stays above the limit raises it (section 12.10). The block's bit is compared
  with the model's on every read of STICKY and INT_STATUS and on irq_o.
* Every APB read is compared with the model. The model returns the register,
  snapshot, table or capture word as it holds it on the read's setup cycle,
  and its error response, and both must equal the block's.
* ``irq_o`` equals the model's interrupt on every edge after reset. The model
  registers it from INT_STATUS and INT_ENABLE as section 2.8 gives, so it
  rises and falls one cycle after the bits that drive it.
* ``m_axis_tvalid_o`` is never unknown out of reset, ``pslverr_o`` is never
  unknown on a completed transfer, and every concurrent assertion in the RTL
  holds.
* Every cover point that the test lists in section 14.6 was reached.
* Whenever a test drains the stream, a snapshot (``CMD.SNAPSHOT``) is read
  back. The main target tap must equal the value programmed in the zone, and a
  target tap or coefficient at the limit of its range (-512 or 511, -2048 or
  2047) that no zone entry or preset put there must have set ``TARGET_SAT`` or
  ``COEF_SAT[r]`` in STICKY.

Every sector with sync is also checked against the generator's true bits and
the model's NCO, so that a lost, repeated or slipped sample fails even where
the data count closes.

* Written bits. From the first data sample to the last sample of the sector,
  the stream is cut into blocks of 256 samples. Each block is compared, after
  a least-squares gain, with the solver's target applied to the written bits
  at shifts of -3 to 3 bits, where shift 0 puts the first data sample on the
  first data bit. Every block must fit best at shift 0.
* No-loss count. Each NCO instant of the sector beats (from the sector-start
  beat to the beat before the fall) is placed on the medium from the model's
  count and phase of its beat (section 14.5). It is given the nearest bit,
  after the sector's mean phase against the bit grid over its data is
  removed. In a sector that completed, the stream must hold exactly the
  instants up to the one on the last data bit plus the decision delay, the
  samples before the data must equal the instants before the first data bit
  plus the decision delay, and the bits of the data instants must follow one
  another. No allowance is given. The decision delay is the centre tap of the
  solver's presets.

For the output MSE, the samples are compared with the solver's target applied
to the true bits at the best lag from -4 to 24 and after a least-squares gain,
and the residual is given in dB relative to the main tap.

14.5 Test plan
==============

The table lists the top-level tests. Each runs on both builds, is selected by
``+URN_TEST=name``, and prints a line beginning with PASS or FAIL. Run times
are for one build, on the RTL of the run that timed each test, with eight runs
sharing the machine unless the text after the table says otherwise. The run
times of dstep and anchor were not recorded.

============  ====================================================  ===================================  =======
Test          What it does                                          Target                               Time
============  ====================================================  ===================================  =======
clean         One 1,024-bit sector at 70% with no noise,            Sync, data count, bit-exact          4 s
              interference or skew (``+URN_CLEAN_DELAYS`` and
              ``+URN_CLEAN_NOISE`` add reader delays or noise)
smoke         One 1,024-bit sector at 70% with noise, jitter,       Sync, data count, bit-exact          4 s
              interference and three reader delays
rates         A 2,048-bit sector at 40% - 1%, 70% and 97% + 1%,     Sync, data count, bit-exact,         5 s
              one zone each                                         no-loss count and written bits
long          A 64 kbit sector at 40% and at 97%, each at - 1%      No OVERFLOW, no sample lost or       19 s
              and + 1%, with 64-beat stalls 4,000 cycles apart      duplicated (exact count, written
                                                                    bits), data count, bit-exact
b2b           Two sectors 12 beats apart at 97% + 1%, then a        Both tails and heads intact,         6 s
              sector cut by read gate and one started at once       ABORT, bit-exact
gate          Read gate dropped in idle, preamble, sync search,     ABORT closes with erasure, normal    8 s
              data and after the data, servo gate in the data,      close after the data, SERVO, an
              and a first sector at 50% cut on its beat 8           empty closing beat after 32 samples
sync          A decoy mark with tolerance + 1 errors before the     Sync on the true mark, then          6 s
              true mark, then a sector without a mark               NO_SYNC
stall         A 64-beat stall at 97% + 1% in a 16 kbit sector,      No OVERFLOW, then OVERFLOW,          8 s
              then ready 40% of the time                            DROP_COUNT, closing beat
cfg           A format write and a commit completing from 3         Old or new format whole,             8 s
              cycles before to 3 after a rise, then a zone change   bit-exact, ZONE_LATE
              on the rise beat
align         Four sets of delays from 0 to 47.6 samples, the       Residual delay at the move to        10 s
              programmed delay off by up to 0.4 sample, at          DATA under 1/16 bit RMS
              97% + 1% and 40% - 1%, the last reader with an
              adjacent-track preamble of 0.3
ta            An asperity on one reader in the preamble (from bit   Sync and data count, erasure flag,   7 s
              10, in TA up to about bit 125) and one in the data    TA[r] set
reset         Reset in mid-sector, an APB read held through         INFO read, PSLVERR where due, no     7 s
              reset, a read-gate rise on the first cycle after,     sector while disabled, next sector
              and accesses that must answer with an error           bit-exact
latency       One sector at 40% - 1% and one at 97% + 1% with       ADC to output at most 48 cycles,     7 s
              tready high, then the timing-loop probe below         timing loop at most 14
accuracy      An 8,192-bit sector at 40%, 70% and 97% for each of   Output MSE over the second half of   23 s
              five skews from 0 to 47.5 samples, a table of the     the data within 0.5 dB of the
              15 figures                                            solver for the same sector
zonestep      Seven zones at 97% + 1% whose reader delays differ    Every sector finds sync and          5 s
              by up to 2 bits from the zone before, each followed   completes, no-loss count and
              at once by a 1,024-bit sector                         written bits
tastrong      Two sectors at 97% + 1% with a 28-LSB asperity on     Sync, reader 0 keeps its offset,     3 s
              reader 0 (the strongest) from preamble bit 10, in     clean readers within 1/16 bit of
              TA over the estimation window up to about bit 125     the true delay between them
dead          Reader 2 (reader 1 in ``urn_tdmr2``) falls to noise   DEAD[r] and the mask, coefficients   11 s
              in the data of the first of three sectors in one      of the dead branch held and the
              zone (dead after 24 beats under 1.5 ADC LSB), then    others moving, sectors complete,
              DEAD[r] is cleared before the third                   DEAD[r] set again, bit-exact
taone         Asperities on reader 1 alone, one that ends in the    Sync in every sector, data on the    9 s
              preamble before the mark, one in the data of the      written bits, NO_SYNC clear,
              next sector and one over the mark of the third        TA_COUNT1 of 3 and the others 0,
                                                                    TA[1] alone,
                                                                    erasure before the mark, in the
                                                                    data and in the window, reader 1's
                                                                    offset at sync as loaded, the
                                                                    model's offsets unchanged on every
                                                                    data cycle after six cycles with an
                                                                    active reader in TA
wrap          Reader 1 drifts by 0.5 sample per 1,000 beats and     OFFSET1 crosses the integer, offset  9 s
              crosses 14 samples halfway through an 8,192-bit       residual under 1/16 bit RMS, output
              sector at 70%                                         error across the crossing within
                                                                    1 dB, bit-exact
mask          Two zones whose reader_en leaves out one reader       Model mask equals reader_en in the   9 s
              (reader 1 then reader 0 in ``urn_tdmr3``, reader 0    sector, no DEAD, sectors complete,
              then reader 1 in ``urn_tdmr2``), which carries        OFFSETr every 40 cycles, bit-exact
              noise alone so that the solver's presets suit the
              others
trackres      One sector at each of 40%, 70% and 97%, plus and      OFFSETr against the true delays,     14 s
              minus 1%, six delay sets from 0 to 47.6 samples,      under 1/16 bit RMS at the move to
              readers drifting by 0.4 and -0.3 sample per 1,000     DATA and through the data
              beats
capture       Input side from the arm, output side from a sector    Every stored beat read back over     59 s
              start wrapping to its end, input side from sync       APB equals the model's, COUNT and
              found, output side from an asperity to a stop         WRAPPED, data reads refused while
              command, re-arms, a stop while armed, a reset in      armed or running, IDLE and the RAM
              mid-capture with reads on the first cycle after it,   word after reset, the input records
              and one sector start to the next                      of the first capture against the
                                                                    driven ports
zoneinv       Read-gate rises on entries never committed since      No sector and ZONE_INVALID on a      11 s
              reset, one selected two beats before the rise,        refused entry, ZONE_LATE as well
              before and after a reset that keeps the table, and    for the late one, an entry accepted
              an entry made valid by one word                       after its commit
readback      Two 4,096-bit sectors with reads of the status,       Every read equals the model,         13 s
              counters, monitor and offsets, and snapshots, in      MON_DONE, MON_MSE not zero
              and after the data, with two monitor windows
drift         Eleven 2,048-bit sectors at 70% in one zone with      Centroid P_r and d_r / T of every    8 s
              noise, interference and delays of 0, 13.4 and 29.8    branch with C_r of 128 or more
              samples, no skew drift, the preset loaded by the      moving under 0.02 tap per sector
              first sector alone and the tracking step of the       and 0.25 tap in all, OFFSETr -
              coefficients at the acquisition step, a snapshot      OFFSET0 under 1/16 bit RMS of the
              and OFFSETr read at every sector end                  true delay, a coefficient moving
                                                                    after the first sector, bit-exact
mixed         Five 64 kbit sectors at 40%, 70% and 97%, readers of  Every reader pair under 1/16 bit     65 s
              PW50 0.94 to 1.18 bit, side-track interference of 0   at 16 points of the data,
              to 10 dB and one reader 5 dB down, one change at a    bit-exact
              time and then all at once, the last reader with an
              adjacent-track preamble of 0.3 in every case, that
              reader and the 0 dB reader ranked 3 in the zone
              entry, the model's anchor checked against them,
              PHASE_UNQUAL against the anchor's rank, and the
              data of a sector with PHASE_UNQUAL not judged
dstep         One 16 kbit sector at 70% with a 3-tap target and     Every pair under 1/16 bit before     n/a
              one at 97% with a 5-tap target, reader 1 and then     the step and at the end of the
              reader 0 stepping by 0.2 bit a quarter into the data  field, the offsets back within
                                                                    1/16 bit, bit-exact
anchor        200 sectors of 1,024 bits at 70% in one zone with     STATUS.ANCHOR and TRACK_ANCHOR       n/a
              reader 1 strongest and first in the zone entry's      name reader 1, every pair under
              reader order, the others 1.5 dB down, only the        1/16 bit, no OFS_LIMIT, bit-exact
              anchor's zone delay exact
ofslimit      The last reader at 51.5 samples in zone 1, with       OFS_LIMIT set again after every      28 s
              OFS_LIMIT cleared at sync, in the data and after the  clear in zone 1 and clear after
              sector, then zone 2 with every delay inside, then     every clear in zones 2 and 3,
              zone 3 with the last reader at 51.5 samples and left  OFFSETr above 51 samples, bit-exact
              out of reader_en
standin       Three 2,048-bit sectors at 70% in one zone with       STATUS.ANCHOR 1 throughout,          32 s
              reader 1 strongest and first in the zone entry's      TRACK_ANCHOR the next reader in the
              reader order, and an asperity on reader 1 over the    second sector and 1 in the third,
              estimation window of the second                       every pair under 1/16 bit,
                                                                    bit-exact
adaptsat      Two 36,000-bit sectors in one zone with mu_switch     The adapted-bit count saturates,     50 s
              65,535, then a sector of a zone whose four step       TARGET_SAT and COEF_SAT[r] of every
              shifts are zero                                       branch, bit-exact
deadeach      An asperity at data bit 400 and a death at data bit   TA[r] and DEAD[r] of every reader,   26 s
              1,400 on each reader in turn, the reader revived and  the reader out of the mask after
              its bits cleared before the next sector               its death and back after the clear,
                                                                    bit-exact
capstop       Captures armed to start on SECTOR_START and stopped   COUNT 0 up to the start and then     22 s
              by CAP_STOP writes one cycle apart, from 6 cycles     1, 2, 3 and so on, STOPPED after
              before to 6 after the model's sector start            every stop, bit-exact
zoneread      Zone changes 14 to 21 cycles before a rise, each      2 wait states with the prefetch      26 s
              once alone and once with a zone-table read decoded    idle and 19 - j on r + j, ZONE_LATE
              on cycle r + j of the prefetch                        for a rise before r + 18 with or
                                                                    without the read, bit-exact
apbdrop       A write abandoned after its setup cycle, a write      Neither change acts, the bursts      19 s
              whose data and strobes change after it, and three     complete on c without pready_o and
              commit bursts whose psel_i falls on wait state 3, 9   leave their entries valid, the next
              or 17                                                 sector completes, bit-exact
caprearm      A full capture, then a capture re-armed after 300     The five addresses around each       133 s
              beats and one ended by a reset after 500 beats,       dropped beat hold the beats of the
              each followed by reads around the address of the      driven ports that section 12.6
              beat that it drops                                    gives, bit-exact
anchorfade    500 sectors of 2,048 bits at 70% in one zone whose    STATUS.ANCHOR 1 in sector 0, then    150 s
              reader_rank puts reader 1 first, reader 1's           moved off reader 1 and never back,
              interference rising from 20 dB to 0 dB in even        every sector with sync, no-loss
              steps from sector to sector, on two generators of     count and written bits, bit-exact
              250 sectors each
lonereturn    Four zones at 97% + 1% with delays of up to 47.6      Every sector with sync, no-loss      22 s
              samples, each with as many 2,048-bit sectors as the   count and written bits, TA falling
              generator holds asperities (4 and 8), reader 0        -1 to 3 cycles ahead of the edge
              clean and every other reader in TA from preamble bit  that takes in the first sync bit's
              10 (28 LSB, decay of 2 beats)                         beat, TA_COUNTr, PERIOD_HELD and
                                                                    NO_SYNC clear, bit-exact
rankout       Four zones at 70% of ten 4,096-bit sectors, reader 0  The model's anchor and               49 s
              at 0 dB with an adjacent-track preamble of 0.3 and    STATUS.ANCHOR reader 1 in sector 0
              ranked 3 in sectors 0 to 3 and on its own track from  and never reader 0 at 0 dB, OFFSET0
              sector 4, its delay moved by 0.2 sample on every      kept at the loads of sectors 0 to 4
              other sector                                          and moved by 0.1 sample or more at
                                                                    those of sectors 6 to 9, every
                                                                    sector with sync, no-loss count and
                                                                    written bits, bit-exact
deadfig       Two zones of nine 4,096-bit sectors at 70% + 0.3%     Qualified readers of section 6.10.9  73 s
              with every reader at 20 dB. In the first, reader 0    from the model's figures, the
              is ranked first and dies in the data of sector 2. In  masked reader without a figure from
              the second, the last reader is ranked first and       the next start, PERIOD_HELD set
              masked by a zone entry rewritten in sector 2. The     when and only when no reader in the
              other readers go to 8 dB from sector 4                mask is qualified, offsets of
                                                                    unqualified readers kept at the
                                                                    load, ANCHOR and TRACK_ANCHOR, the
                                                                    mask from the next start, NO_SYNC
                                                                    for every sector without sync,
                                                                    no-loss count and written bits,
                                                                    bit-exact
handback      Twelve 4,096-bit sectors at 70% + 0.3% in one zone,   STATUS.ANCHOR and TRACK_ANCHOR by    52 s
              reader 1 ranked first and at 5 dB of interference in  section 6.6 on the model's figures,
              sectors 2 to 4, 10 dB in sectors 5 to 7 and 20 dB     the handover, the anchor kept away
              otherwise, the other readers at 20 dB                 while qualified below the hand-back
                                                                    level, the hand-back, every sector
                                                                    with sync, no-loss count and
                                                                    written bits, bit-exact
deadbest      As deadfig, with the reader that dies or is masked    As deadfig                           50 s
              at 30 dB and the others at 20 dB
noload        Two zones of four 2,048-bit sectors, at 40% and at    NO_LOAD in STICKY and INT_STATUS     55 s
              97% + 1%, every reader in TA (28 LSB, decay of 16     after that sector alone, irq_o by
              and 5 beats) from the beat before the rise of the     INT_ENABLE, the W1C clear, the
              second sector, a capture armed on START_SEL 24        capture running from the event,
              before it, NO_LOAD enabled in the first zone and      every reader in TA over the window,
              enabled only after the event in the second            the later sectors with sync,
                                                                    no-loss count and written bits,
                                                                    bit-exact
refine        Eighteen 2,048-bit sectors in sixteen zones:          Late cycles of section 6.6.2 and     80 s
              preamble length registers of 112, 116, 128 and 200    the readers left out or dropped as
              bits, every reader delayed by 45 samples or more,     built, the refinement taken or not
              readers that their delays leave out of the late       as built, every sector but the one
              phasor, a TA on its only candidate and on one of      cut by read gate with sync and
              several, the last reader declared dead inside it, a   written bits, the no-loss count but
              one-sample delay step of every reader that puts the   after the step, bit-exact
              refinement beyond its limit, read gate low from beat
              40 to 63 of a 40% sector, 40% - 1%, 97% + 1%, 98%
              and written rates 0.6% off the zone's with one
              reader at 5 dB
lockedge      64 sectors of 2,048 bits, 16 per case, at 97% + 1%    No sector slipped or without sync,   150 s
              and 98%: reader 0 alone with the others in TA from    no-loss count and written bits,
              preamble bit 10 to the mark, and readers 0 and 1      bit-exact, a count per case
              with reader 1 at 5 dB, the third reader of urn_tdmr3
              left out of reader_en
deadqual      Six 1,200-bit sectors at 70% in one zone, the live    The live readers within 7/8 of each  6 s
              readers at 3.5 LSB of noise and reader 0 at 0.2 of    other and qualified in the model at
              it, reader 0 dead from data bit 1,000 of sector 2     every start after the death,
              (``dead_level`` 8, ``dead_beats`` 16)                 PERIOD_HELD and PHASE_UNQUAL clear
                                                                    in every sector, DEAD[0], bit-exact
deadlevel     As deadqual                                           Sync and data count in every         5 s
                                                                    sector, no-loss count and written
                                                                    bits in all but the sector of the
                                                                    death, output gain of sectors 3 to
                                                                    5 within 10% of that of sector 1,
                                                                    the checks of deadqual
validlow      Two 4,096-bit sectors at 70%, the first of a zone     ANCHOR and TRACK_ANCHOR the last     4 s
              with valid low on beat 3 of every reader but the      reader in the first sector,
              last, the next with valid low on beat 5 of the last   PERIOD_HELD and PHASE_UNQUAL clear
              reader alone                                          in both, NO_SYNC clear, bit-exact
ofsclamp      Two 4,096-bit sectors at 70% with reader 0 at 52      OFFSET0 at its old value or 0x34000  6 s
              samples and its zone delay at 53.09 samples (3398),   from the sector start and 0x34000
              loaded with the preset                                after 16 reads, at sync and near
                                                                    both sector ends, ANCHOR and
                                                                    TRACK_ANCHOR reader 0 at sync, the
                                                                    other readers placing it within
                                                                    0.25 sample of 52, bit-exact
corrpair      Two 2,048-bit sectors in each of five zones at        Periods 24 to 26 ending on beat L    6 s
              78.08% (rate 0xC7E0B5), 65.7%, 69.4%, 73.1% and       at every rate, sectors complete, no
              77.6%                                                 assertion
                                                                    (``one_period_per_unit``),
                                                                    bit-exact
entrysir      Ten 4,096-bit sectors at 70% + 0.3% in one zone,      Qualified readers of section 6.6.1   11 s
              reader 1 ranked first and reader 0 second, every      among the readers in the mask, from
              reader at 20 dB, then reader 0 at 30 dB, reader 1     the model's figures, PERIOD_HELD,
              at 7 dB and reader 2 of urn_tdmr3 at 10 dB from       PHASE_UNQUAL, ANCHOR, TRACK_ANCHOR
              sector 1 and at 7 dB from sector 4. Zone entries      and the offsets kept at each load
              written in the data drop reader 0 at the starts of    by section 6.6, every drop of
              sectors 2, 5 and 8, return it in sectors 3 and 6,     reader 0 giving another
              and leave it alone in sector 7, so that the others    qualification, anchor or flag when
              return without figures in sector 8                    its figure is kept, the mask and
                                                                    known figures from each start,
                                                                    bit-exact. Sync and data are not
                                                                    judged, because readers at 7 dB on
                                                                    presets for 20 dB lose sectors
                                                                    (section 14.9)
entrydrop     Thirty-two 1,500-bit sectors at 70% in one zone,      No PERIOD_HELD or PHASE_UNQUAL in    8 s
              erf channel, 1 + D target and equal one-tap           any sector, every reader left at a
              presets, reader 0 first in order at 1.4 LSB of noise  drop qualified among the live
              (1.1 LSB on urn_tdmr2) and the others at 7.0 LSB      readers and reader 0 qualified
              (5.5 LSB). In every round of four sectors a zone      elsewhere, from the model's figures
              entry committed in the data of the third drops        by section 6.6.1, the dropped
              reader 0 from the fourth without a preset load, and   reader's figure changing the
              one committed in the data of the fourth returns it    qualification at every drop, the
              with ``CMD.PRESET_REQ``, eight drops in all           mask kept by each commit until the
                                                                    next start, the mask and known
                                                                    figures after each start, sync,
                                                                    data count, no-loss count and
                                                                    written bits in every sector,
                                                                    bit-exact
freezeloss    Six 2,048-bit sectors at 70% in one zone, readers of  The mask without the dead reader,    6 s
              equal level at 0.5 LSB of noise, the coefficients     DEAD set, output gain within 3% of
              frozen from sector 2, the last reader dead from data  the target's level and last-span
              bit 300 of sector 2 (``dead_level`` 8,                error within its limit in sectors 3
              ``dead_beats`` 16) and the freeze lifted from sector  to 5, bit-exact
              3
freezemask    Five sectors of the freezeloss channel, the           The mask without reader 0 in sector  4 s
              coefficients frozen from sector 2, and in sector 2    3, the gain and error limits of
              one commit that lifts the freeze and drops reader 0   freezeloss in sectors 3 and 4,
              from ``reader_en``                                    bit-exact
twoloss       The freezeloss channel at 48%, reader 0 out of        The mask at every step, the gain     6 s
              ``reader_en`` from sector 2, reader 1 dead from data  and error limits of freezeloss in
              bit 700 of it, DEAD[1] cleared after it and reader 0  the sectors after the returns,
              back, in ``urn_tdmr2`` with reader 1 alone for a      bit-exact
              sector before reader 0 returns
restorelevel  Zones at 45%, 70% and 95% of six 2,048-bit sectors    The mask, the gain and error limits  7 s
              of the freezeloss channel, a random reader out of     of freezeloss in sectors 2 to 5 of
              ``reader_en`` in sectors 2 and 4 and back in sectors  every zone, bit-exact
              3 and 5
tatwo         Six 2,048-bit sectors at 70% with the erf transition  Reader 0 clipped and in TA over the  5 s
              response, every reader on one tap of a 1 + D target,  whole mark, sync and written bits
              reader 0 clipped in TA (40 LSB, decay of 16 beats,    in every sector, the mark's samples
              ``ta_ovl_thr`` 2, ``ta_hang`` 4) from four beats      erased, TA_COUNT0 of 6 and the
              before the sync mark to past its last bit             others 0, NO_SYNC clear, bit-exact
weakrdr       Four 4,000-bit sectors at 70% with the erf            Every sector complete, output MSE    4 s
              transition response, reader 0 with an adjacent track  over the second half of the last
              at 0.9 of its level, equal one-tap presets, the       within 3 dB of the solver's with
              target frozen at 1 + D, ``coef_mu`` 9 and             the same target on the same
              ``coef_mu_trk`` 12 after 2,000 bits                   samples, bit-exact
slipflag      Four 8,192-bit sectors in one zone at 40%, delays 0,  SLIP in STICKY, INT_STATUS and       7 s
              6.3 and 12.7 samples, noise of 1.2 LSB (MMSE          irq_o after the third sector alone,
              -16.2 dB), sync distance 4, a delay step of 0.8       the W1C clear, the model's SLIP in
              sample on every reader at preamble bit 64 of the      that sector only, that sector off
              third sector, which loads a period 0.33% off and      the written bits after sync, the
              slips                                                 others locked, bit-exact
weakstep      The weakrdr channel and zone with readers 1 and 2     Every sector complete, output MSE    7 s
              at 38.4 and 38.0 samples in two zones of four         over the second half of each
              4,000-bit sectors, ``coef_mu`` and ``coef_mu_trk`` 4  zone's last sector within 3 dB of
              in the first and 9 and 12 after 2,000 bits in the     the solver's with the same target
              second                                                on the same samples, bit-exact
taspan        Two zones of four 6,144-bit sectors at 97% - 1% and   Every pair with reader 1 within      8 s
              88% + 1%, ``fir_taps`` 8 on every reader with the     1/16 bit of the generator's delays
              solver's 8-tap combiner on taps 4 to 11, eight TAs    from 320 beats into the data,
              of reader 1 per sector in the data (64 LSB for two    every TA entered and left, sync and
              beats, ``ta_ovl_thr`` 1, ``ta_hang`` 2), 80 beats     written bits in every sector,
              apart                                                 bit-exact
tasweep       Seven zones from 40% - 1% to 97% - 1% with            Lane flags of section 7.3 from the   25 s
              ``fir_taps`` of 4 (8) to 31 (16) and one tap at the   model's input flags, the erasure
              window's edge or the solver's presets on the window,  bit of every beat as they give it,
              two clean 320-bit sectors and one per reader, TA of   data samples within the clean
              1, 5 or 28 beats and its end in the preamble, mark    bound (N / K times it for erased
              or data, and on urn_tdmr3 pairs of readers in         lanes), every planned TA, sync in
              overlapping TAs                                       every sector, bit-exact
tablock       Fifteen 600-bit sectors at 40% - 1% in one zone, erf  Every reader qualified by section    14 s
              channel on the centre track alone at 0.5 LSB of       6.10.9 from the model's figures at
              noise, delays of 0 and 34.75 samples (16.9 for        every start after the first, the
              reader 2), equal one-tap presets, 1 + D target,       model's qualification as the rule
              ``ta_ovl_thr`` 2 and ``ta_hang`` 4. From the second   gives it, PERIOD_HELD, PHASE_UNQUAL
              sector readers 0 and 1 in turn (readers 1 and 2,      and NO_SYNC clear, ANCHOR reader 0,
              then reader 0, on urn_tdmr3) clip from beat 14 after  TA[r] and one TA for each clipped
              the sos beat to the beat of the first data bit, of    reader alone, TA_COUNTr, the data
              the first mark bit, or one or three beats after the   levels of taend, sync, no-loss
              first data bit                                        count and written bits, bit-exact
tashare       One zone at 50.8% - 0.45% of fourteen 600-bit         Sync, data count, no-loss count and  6 s
              sectors (eight on urn_tdmr2), delays 0, 15.75 and     written bits in every sector,
              14.42 samples, erf transition response, target        NO_SYNC clear and TA events as
              frozen at 1 + D, ``coef_mu`` 9, one-tap presets at    built, each clipped reader in TA
              the maximum-ratio shares of reader 0 at 0.53 LSB      over the whole mark, erased lanes
              (0.75 LSB on urn_tdmr2) and the others at 1.5 LSB.    at the clean lanes' level within
              After two clean sectors reader 0, reader 1, reader    10% and every erased sample within
              2 and readers 1 and 2 are clipped in turn (56 LSB,    half that level of its own,
              ``ta_ovl_thr`` 2, ``ta_hang`` 4) from four beats      bit-exact
              before the mark to the first data bit
============  ====================================================  ===================================  =======

The last ten tests before rankout and mixed were timed with two or three runs
at once on a loaded machine, compilation included. Refine and lockedge were timed with
two runs at once, compilation included, with ``+URN_JUDGE_MODEL`` on the
model of section 6.6.2 before its RTL was merged. Rankout was timed on
urn_tdmr3 beside a two-process run of ``make test-gen-lock``. Deadfig and
handback were timed with two runs at once, compilation included, and deadbest
within ``make test``. Noload was timed on urn_tdmr3 with two or three runs
at once, compilation included. The eleven tests from deadqual to weakrdr were
timed in the run of section 14.9 (Status), three runs at once, from the start
to the end of each log with compilation included, and the table gives the
longer of the two builds. Weakstep was timed alone on each build, compilation
included. Tasweep, entrysir and tashare were timed with two runs at once,
compilation included, and taspan alone. Tablock was timed with two runs at
once, compilation included.

In taspan the combiner flags the 11 lanes after an erased sample, while the
offset tracker's lags reach 15 back, so the tracker must keep its own flag
history (sections 6.10.2 and 6.10.4). The offsets are read from the model
every 16 beats and over APB before every fourth TA. On this channel the
tracked offsets with and without that history differ by less than 0.003 bit,
well inside the limit, so the limit checks the tracking through the
erasures, and only the comparison with the model tells the two lane rules
apart.

Tablock clips the readers in turn, so that the tracker's first data blocks
after each erasure keep few contributing lanes (sections 6.10.2 and 6.10.4)
while the other readers are clean. Its readers are of equal quality, so the
figure of each must stay within 7/8 of every other (section 6.10.9). The
figures are read from the model from eight beats before each rise until they
have stood still for three cycles, because the model's qualification shows
the figures of three cycles before, and the last block of a sector can still
update them close to the next rise. The data of every sector are held to the
level check of taend, which compares every data sample with the target on
the written bits. The test prints, in lines beginning with TABLOCK, the
readers clipped in each sector, where the clipping ends, the figures and the
qualification at the sector start, and the load flags of the sector.

Unless a test sets its own format, every sector has a 160-bit preamble, the
20-bit mark 0xB4C73 with a tolerance of 2 and a sync window of 64 bits. Bit 0
of a sector is lane 0 of its sector-start beat (section 10.4), so the count to
the mark includes the rise alignment of up to 8 samples, the skew buffer's
base delay of 13 samples and the equalizer's centre. On the model alone the
mark, written to end at preamble bit 179, ended between sector bits 188 and
194 at 40% and as late as bit 211 at 97%. A window of 48 bits ends at bit 207
and missed some sectors above about 85%, while the window of 64 bits ends at
bit 223.

In taone the first asperity starts at preamble bit 10 and decays over 2
beats, so reader 1 leaves TA before the mark. Because reader 1 is in TA over
the estimation window, it must keep the zone delay that the sector loaded
(section 6.6). The third asperity starts at preamble bit 40, decays over 6
beats and keeps reader 1 in TA through the mark. The combined lanes then
carry erasure but are not empty (section 7.4), and the detector decides them
from the clean readers' branches (section 9.5). That sector must therefore
find sync and deliver its data on the written bits.

In noload the asperity of every reader starts one beat before the rise of
the sector without a load. The sector start clears the low-pass sum of the
TA detection (section 3.7), so beat 0 of the sector is not in TA and every
reader enters TA again on beat 1. One window beat in TA is enough to keep a
reader out of the load (section 6.6). The test fails when a reader enters TA
after beat 2 or leaves it before beat L + 2, as the model's front end shows
it. On seed 1 the readers left TA after beats 42 to 46 at 40% (L = 32) and
20 to 21 at 97% + 1% (L = 12). NO_LOAD is the only enabled interrupt in the
first zone, so the interrupt check of every edge compares the cycle of the
event with the model there. In the second zone NO_LOAD is enabled only after
it was read, and the capture's COUNT, compared with the model and with the
cycles since the model's event, times it. The sector without a load runs at
the zone's period with the loop open, and its data are not judged. At 40% it
found sync and delivered its data count on urn_tdmr3 and found no sync on
urn_tdmr2, and at 97% + 1% it found no sync on either build. A copy of the
model whose pulse came one cycle late failed the test on urn_tdmr3, on the
interrupt in the first zone and on COUNT in both.

Refine reads the model's refinement through its probes: the late cycles n,
the candidates, the readers dropped by TA or the mask, the refinement members
and the step that timing recovery takes, with dT and dphi (section 6.6.2).
Each sector is built for one corner and fails when the model does not reach
it. The test prints every step as a fraction of the period, with the NCO
period against the written rate on the cycle of the step and after it, in
lines beginning with REFINE. A preamble length register below the written
preamble shortens the late span, and the sync window is then widened by the
difference, so that it still reaches the mark. The sector at 40% - 1% that
read gate cuts from beat 40 to beat 63 has the 16-cycle cap, and the next
start comes PIPE_CLEAR beats after its own, before its refinement. That sector
must take none, and the restarted sector, which reads the rest of the same
420-bit written preamble, must take its own. The TAs inside the late phasor
lie on readers that are not the anchor. For the TA on the only candidate the
written preamble runs 80 bits past the register's, so that the TA ends before
the mark, because that sector with the TA over the mark found no sync
(section 14.9). The delay step of one sample on every reader after the window
turns the late phasor by a quarter cycle, which is beyond the limit. A step
of 0.48 sample, near the least that crosses it, left that sector without sync
on the model. A whole bit keeps the loop near lock but slips the instants by one bit
in the preamble, so that sector's no-loss count is not taken.

Lockedge prints, per case, the sectors that slipped (written bits or no-loss
count) and those without sync, in lines beginning with LOCKEDGE, and passes
only with none. Its 64 sectors stand for the corner and are far fewer than
the lock-margin run of section 6.9.1.

Deadqual and deadlevel give the live readers 3.5 LSB of noise. Their
own-track figures then lie between 0.78 and 0.90, above the threshold of 24/32
and below 7/8 of the figure of reader 0 before its death (1.02 to 1.06). The
sectors after the death therefore show whether the live readers are still
compared with the dead reader's figure (section 6.10.9, Own-track quality).
Deadqual judges the load flags and the qualification alone, and its sectors
after the death need not find sync. Deadlevel also requires sync in them and
an output gain within 10% of that of the sector before the death.
``+URN_NOISE=LSB`` changes the live readers' noise for a diagnosis.

The valid-low beat of the first sector of validlow keeps every reader but the
last out of that sector's acquisition, so the last reader becomes the anchor,
and the valid-low beat of the second sector falls on that anchor. Neither
sector may raise PERIOD_HELD or PHASE_UNQUAL. Ofsclamp reads OFFSET0 16 times
from the sector start. It must read the old offset until the new one reaches
the skew buffer and 0x34000 (52 samples) from then on, and because the
generator places reader 0 at 52 samples, the other readers track to it only
when the skew buffer applies the clamped delay. Corrpair computes from each
zone's rate the preamble periods that end on the last window beat L (section
6.3, Schedule in bits) and fails unless two of them have one parity, so every
zone meets the case of section 6.4.1 (Short phasors and coherence). The
correlator's assertion, which every test checks, is then its target.

The gain restore tests (freezeloss, freezemask, twoloss and restorelevel) give
every reader the same level and no side track, so every branch carries an
equal share of the gain. They fit the output to the solver's target on the
written bits over the first 300 and the last 500 data bits of every sector
after an event. The gain must lie within 3% of the target's level (the main
tap over 16, section 7.5, Output sample rounding), and the error of the last
span may exceed the mean of a sector with every reader by at most the solver's
loss for the readers out plus 4 dB. The first span is judged on its gain
alone, because a restore restarts the acquisition steps (section 8.9.3,
Scaling).

Tatwo and weakrdr program every branch as one tap at the centre of its window
with a 1 + D target. One tap fits that target only on a step response, so
both use the erf transition response. Both set ``ta_sum_thr`` to 1,023,
because the long runs of that channel would otherwise start TAs from the beat
sum, and the overload count finds the asperity of tatwo. Weakrdr scales
reader 0's own and adjacent tracks by 1/1.9, so that the reader does not clip
and is not erased as a TA. It compares the output with the solver for the
zone's fixed target on the same quantized samples and prints the four sectors
in lines beginning with WEAKRDR. ``+URN_SIDE_LEVEL`` sets the adjacent
track's level and ``+URN_MMSE_PRESETS`` starts from the solver's presets, for
a diagnosis.

Weakstep runs the channel and zone of weakrdr with readers 1 and 2 at 38.4
and 38.0 samples, so that they read the medium at nearly one instant. The
first zone adapts with both shifts at 4, whose fastest mode has a gain of
0.032 on urn_tdmr3 and 0.019 on urn_tdmr2, below the limit of 0.085 of
section 8.7. The second zone has the steps of weakrdr. Each zone makes a new
generator of the same seed, so both see the same bits and noise, and each
loads its one-tap presets on its first sector. The test prints every sector
in lines beginning with WEAKSTEP, with the coefficient energy of every
branch, live at the end of the sector and in the solver's combiner of the
zone's last sector, over the preset's.

Tasweep places the end of an erasure across the reach of the branch taps.
The table gives its zones.

=====  ==========  ================================  ==========================================
Zone   Rate        ``fir_taps`` (readers 0, 1, 2)    Presets and channel
=====  ==========  ================================  ==========================================
1      40% - 1%    8, 8, 8                           One tap at tap 4, no low-pass
2      55% + 1%    16, 16, 16                        One tap at tap 12, no low-pass
3      70% - 1%    13, 13, 13                        One tap at tap 13, no low-pass
4      70% + 1%    4, 31, 12 (clamped to 8, 16, 12)  One tap at tap 9, no low-pass
5      85% + 1%    11, 11, 11                        Solver on taps 3 to 13, low-pass
6      97% + 1%    16, 16, 16                        Solver on taps 0 to 15, low-pass
7      97% - 1%    9, 9, 9                           Solver on taps 4 to 12, low-pass
=====  ==========  ================================  ==========================================

Every zone has the erf transition response on the centre track alone and a
1 + D target, as in tatwo. A DC offset of 150 LSB clips a reader, and with
``ta_ovl_thr`` 2 and ``ta_hang`` 0 a clip of c beats gives a TA of
c + min(c, 15) - 3 beats, so clips of 2, 4 and 16 beats give 1, 5 and 28
beats. A TA ends at preamble bit 100, at mark bit 10 or up to two beats after
the first data bit. Its clip ends at least four beats after the read gate
rises, because the ``sos`` beat restarts TA detection, so a long TA whose end
falls in the preamble of a fast zone is shorter and ends later.

The test applies the rule of section 7.3 to the readers' erasure flags at the
combiner input and the live mask, both read from the model on every cycle,
with the window of the zone's ``fir_taps``. The lane flags it predicts must
equal the model's, and the erasure bit of every output beat must equal the
OR of its lanes. The bound of a zone is taken from the model's output over
its two clean sectors, separately for data samples whose target is 0 and
+-2 (48 LSB): the worst distance from the target's level on the written bits
plus three times its RMS. A data sample in an unflagged beat, and a lane that
every live reader feeds, must lie within the bound, and a lane fed by K of N
readers within N / K times it. The test prints the bounds of every zone and
every sector in lines beginning with TASWEEP, and ``+URN_TASWEEP_DUMP=i``
prints the data samples of sector i. The bounds from the clean sectors were
10.6 to 33.6 LSB at target 0 and 6.5 to 15.8 LSB at +-2 over seeds 1 to 3.

Tashare gives the branches unequal shares of the level. Every branch is one
tap on tap 8, and the sum of the taps that puts the output on the target's
level, found as in taend, is split at the maximum-ratio shares of the
readers' noise. Reader 0 then carries 0.80 of the level and the others 0.10
each (0.20 on urn_tdmr2), with presets of 1,126, 141 and 141 on urn_tdmr3 and
1,125 and 281 on urn_tdmr2. The offset clips every sample of the beats from
four before the beat of the first mark bit to the beat of the first data bit,
so on urn_tdmr3 the sectors with reader 0 clipped leave two weak branches to
feed the mark's lanes, and those with readers 1 and 2 clipped leave reader 0
alone. On urn_tdmr2 the sectors with reader 1 clipped leave reader 0 alone.
Each clipped reader must enter TA once, no later than the beat of the first
mark bit, and leave it after the beat of the last one, and STICKY must show
TA for the clipped readers alone.

The erased lanes' level is judged on the model's stream with the model's
lane flags. Every output sample is given its written bit from the model's
NCO instants, as for the no-loss count, with the sector's mean phase taken
from 64 bits before the mark, and lanes from that bit on are counted. The
table gives the rule.

==========================  ===================================================
Quantity                    Rule
==========================  ===================================================
Clean level                 Least-squares gain of the unflagged lanes against
                            the 1 + D target on the written bits, 0.5 or more
Erased level                Least-squares gain of the erased lanes whose
                            target is nonzero, 0.9 to 1.1 times the clean level
Erased sample               Within 0.5 of the clean level from its own level
Lanes                       At least 8 clean lanes, at least 8 erased lanes
                            when a reader is clipped and none otherwise
==========================  ===================================================

The test prints every sector in lines beginning with TASHARE, with the TA
beats of each reader against the mark's and the output error of the data
against the written bits, and ``+URN_TASHARE_DUMP=i`` prints the samples of
sector i from 64 bits before the mark.

In the offset tests OFFSETr is read over APB and compared with the
generator's true delays. The generator's reader r sees the medium d_r samples
ahead of reader 0, and the offset d_r is the delay that the skew buffer and
the interpolator add to reader r, so aligned readers have offset differences
OFFSETr - OFFSET0 equal to the true d_r - d_0. The residual in bits is that
difference error times the baud ratio, with the true delay taken on the beat
of the read.

The drift test computes the centroid P_r = M_r / C_r of section 8.8 from the
snapshot, over the active window of the branch. Section 8.8 bounds both P_r
and the offset d_r / T of each reader, and the test applies that rule to the
offsets as their per-sector drift bound: less than 0.02 bit per sector on
average over the ten sectors after the first, and less than 0.25 bit from the
value at the end of the first sector. The offset differences are also held to
the alignment target of 1/16 bit RMS over all sector ends. The tracking step
of the coefficients is raised to the acquisition step, because with the
default step no coefficient changes after the second sector and the centroid
check would see frozen branches.

The ADC-to-output latency is measured on the ports, as section 13.2 defines
it. The last data sample of a sector comes from the NCO instant at position p
of beat b (from the model's count and phase, as for the no-loss count). The
newest tap of its Farrow window is at window position floor(p) + 10 with the
20-tap sub-filters of section 4, which is raw sample
8 b + floor(p) + 10 - SKEW_BASE of reader 0 (zero delay). The testbench takes
both offsets from the package constants of the interpolator window. The
latency runs from the cycle in which the block samples the input beat that
holds this sample, to the cycle in which the beat with tlast is accepted with
tready high. It is taken only from a sector that found sync and closed after
its data count. The sector-start latency, from the cycle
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

The no-loss count places the NCO instants on the medium without a port of the
block, from the model's NCO count and phase register, so it stands for the
block only while the stream is bit-exact. The model's count and phase taken
LAT_IN + LAT_FE + LAT_SKEW - 1 cycles (nine) after the cycle in which the
ports sample generator beat b belong to beat b, whose window and marker are at
the interpolator input. Lane k of beat b then lies at raw sample
8 b + phi + k T - SKEW_BASE of reader 0, with phi and T the phase and period
of the beat and SKEW_BASE (13) the skew buffer's base delay. Only the spread
of single instants around the sector's mean phase decides their bits, and in a
sector that holds lock it is far below half a bit.

The long test reads four 64 kbit sectors, one in a zone at each of 40% - 1%,
40% + 1%, 97% - 1% and 97% + 1%. tready is low for 64 cycles in every 4,064,
the first stall about 1,500 cycles after each rise. A stall fills the FIFO by
about 63 beats, which drain in about 3,200 cycles at 97% + 1%, so the stalls
are isolated and OVERFLOW must stay clear.

The alignment error is read from the model's reader offsets on the cycle its
sequencer enters DATA, relative to reader 0, against the generator's true
delays. It equals the block's figure only as long as the stream is bit-exact.

In align the last reader also reads an adjacent-track preamble of 0.3 at the
frequency of its own, so the two add up to one tone of another phase and
level, and its phasor is turned by a fixed angle. ``make gen-side`` rebuilds
the eight zones of align at seed 1 on the generator alone. For that reader it
gives the turn of the whole-window phasor, and it fits the preamble with the
adjacent track to the best scaled and shifted copy of the reader's own
preamble. The table compares the turn with the model's error at the move to
DATA in ``make test-top-align-urn_tdmr3`` and ``-urn_tdmr2`` at seed 1 (0.1045
and 0.1448 bit RMS over all readers), and it gives the residual of the fit on
urn_tdmr3 (urn_tdmr2 lies within 0.002 LSB of it). Turns and errors are in
bits.

====  ========  =====  ===========  ===========  ===========  ===========  ==========
Zone  Rate      Side   Turn,        Error,       Turn,        Error,       Fit, LSB
                phase  urn_tdmr3    urn_tdmr3    urn_tdmr2    urn_tdmr2    RMS
====  ========  =====  ===========  ===========  ===========  ===========  ==========
1     97% + 1%  2.265  +0.1115      +0.1039      +0.1158      +0.1379      0.0047
2     97% + 1%  0.451  -0.1027      -0.1266      -0.1033      -0.1172      0.0054
3     97% + 1%  1.199  -0.2264      -0.2019      -0.2095      -0.1840      0.0097
4     97% + 1%  2.263  +0.1005      +0.0852      +0.0998      +0.0995      0.0037
5     40% - 1%  2.913  +0.2064      +0.2306      +0.1997      +0.2210      0.0860
6     40% - 1%  0.373  -0.0940      -0.0642      -0.0827      -0.0842      0.0211
7     40% - 1%  0.571  -0.1385      -0.1034      -0.1296      -0.1229      0.0437
8     40% - 1%  2.322  +0.1587      +0.1689      +0.1391      +0.1418      0.0285
====  ========  =====  ===========  ===========  ===========  ===========  ==========

The side phase is the generator's, in bits behind the centre track's
preamble. The error less the turn is 0.023 bit RMS on urn_tdmr3 and 0.015 on
urn_tdmr2, against 0.021 for reader 1 of urn_tdmr3, so the residual of the
test is the turn.

Nothing in the window tells the turn from a delay at 97% + 1%. The third
harmonic of the preamble lies above half the sample rate at every rate above
66.7%, and here it is 61 dB below the fundamental at the ADC. The copy
therefore leaves at most 0.017 LSB on the 99 window samples, against 0.68 to
0.86 LSB RMS of noise, jitter and quantization. The three sub-windows of the
preamble alone give the same turn within 0.001 bit, so the early and late
parts of the window agree. The reader's level is 0.70 to 1.30 of that without
the adjacent preamble, but side phases of x and 4 - x bits give the same
level and opposite turns, so the level cannot give the sign of the turn.
Keeping the reader on its zone delay would leave that delay's error, up to
0.4 sample in the test (0.23 bit RMS at 97% + 1%). The sync mark starts 23.7
bits or more after the apply beat (section 6.3), so the load never sees it.

At 40% - 1% the third harmonic is 41.8 dB below the fundamental, as at every
rate below 74%, where the generator's low-pass cutoff is half the baud rate.
The fit then leaves 0.021 to 0.086 LSB RMS on 263 samples against 0.54 to
0.64 LSB of noise. With the turn removed from those four zones alone, the
test would still give 0.071 bit RMS on urn_tdmr3 and 0.098 on urn_tdmr2. The
requirement of 1/16 bit RMS cannot therefore be met from the preamble when
every reader has rank 0 on a zone's first sector.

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
                             (urn_seq_state_e) when the fall reaches the       S = 1 to 4
                             sequencer, 24 cycles later (the package
                             latencies from the ports to the sequencer,
                             less 2)
servo_in_sector_cycles       Servo gate and read gate are high together        gate
gate_rise_after_reset        Read gate rises within 3 cycles after reset ends  reset
reset_in_sector              Reset is low while the model's sequencer is not   reset
                             idle
stall_64_beats               tready was low for 64 or more cycles with tvalid  stall, long
                             high
fifo_level_max               Largest FIFO level of the model                   none
sync_found                   A beat with sync found is accepted                all
close_clean                  A beat with tlast and no erasure is accepted      all
close_with_erasure           A beat with tlast and erasure is accepted         gate, b2b,
                                                                               stall
close_empty_beat             A closing beat with tkeep zero is accepted        gate
lost_sector_marker           A marker beat of a lost sector is accepted        none
erased_beat                  A beat with erasure and no tlast is accepted      ta, tastrong,
                                                                               tatwo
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
Sector of 65,536 data bits at each rate extreme       long
Closing beat with tkeep zero, as section 11.2 gives   gate
Zone change moving reader offsets by up to 2 bits     zonestep
Asperity on the strongest reader in the preamble      tastrong
Sector start 12 beats after the previous end          b2b
Read gate low in ACQUIRE, SYNC_SEARCH, DATA and END   gate
Sync accepted with a decoy inside the window          sync
Sync window ended without a match                     sync
Commit completing in each cycle from rise - 3 to +3   cfg
Reader delays in each eighth of 0 to 48 samples       align (3-reader)
Asperity in the preamble and in the data              ta
Asperity on one reader over the sync mark             taone
APB transfer held through reset                       reset
APB error on an unmapped address, a read-only         reset
register and a partial zone write
OFS_LIMIT cleared while an offset stays near a limit  ofslimit
A stand-in anchor serving a sector of the zone        standin
Adapted-bit count at 65,535, every clamp              adaptsat
TA start and death on every reader                    deadeach
CAP_STOP on each cycle around the start event         capstop
Zone-table read decoded during a prefetch             zoneread
psel_i dropped during a commit burst                  apbdrop
Capture beat dropped by a re-arm and by a reset       caprearm
No reader clean at acquisition, no load               noload
Reader masked by a zone entry rewritten in its zone   deadfig
Gain restored and undone as readers leave and return  deadeach, deadfig, deadbest
Undo leaving a record held (``gain_undo_held_c``)     twoloss (3-reader)
Anchor away on its figure and handed back             handback
Cleanest reader dropped by the zone entry at a start  entrysir, entrydrop
Readers returning without figures beside a drop       entrysir
Late phasor of 0, 4 and 16 preamble cycles            refine
Member left out of the late phasor by its delay       refine
TA and a masked reader inside the late phasor         refine
Refinement beyond its limit, dropped                  refine
Sector start inside the refinement schedule           refine
Slips at 97% + 1% and 98%, one clean reader           lockedge
Readers clipped in turn to the first data bit         tablock
====================================================  ==============

14.7 Running the tests
======================

``make test-top-NAME`` runs test NAME on both builds and ``make
test-top-NAME-urn_tdmr3`` on one. ``SIM_SEED`` sets the seed of the simulator,
of the block's random start state, of the testbench and of the generator. Each
run writes its log to ``top/BUILD/NAME/sim.log`` under the build folder.

``TOP_PLUSARGS`` adds plusargs to a run. With ``+URN_JUDGE_MODEL`` the sector
records, the written-bit checks and the no-loss count are taken from the
model's beats instead of the block's, while every beat is still compared. A
test can so be tried on a model that is ahead of the block, and such a run
fails on the comparison and says nothing of the block. ``+URN_REF_TRACE``
prints every refinement step that the model's timing recovery takes, with the
sector count, the late cycles, dT, dphi and the NCO period.

``make test-top`` runs every test on both builds, ``TOP_JOBS`` (8) at a time,
and judges each run against ``dv/tests/known_issues.txt``. That file holds one
line per test and build, with the test name, the build and a one-line reason.
The verdicts are listed below. The target fails on a FAIL or a NOT RUN line
and ends with a count of each. It covers the 130 runs of the tests in section
14.5, and ``make test`` includes them. ``make test-top-accuracy-urn_tdmr3``
prints the accuracy table of section 14.9 in lines beginning with ACCURACY.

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

``make test-unit-NAME`` runs the unit testbench ``dv/unit/NAME`` at the seed
``SIM_SEED``. The adaptation engine's testbench draws its first zone from the
seed, so ``make test-unit-adapt-seeds`` runs it at seeds 1 to 8
(``ADAPT_SEEDS``), which took 77 s, and ``make test`` includes it. Every one of
those seeds passed in the simulator and in the coverage run's simulator, with
the figures of section 8.10.

``make vl-top`` builds the testbench of both builds in Verilator for
coverage (``VL_EXTRA`` adds options such as ``--coverage``). The C sources
are first compiled as C into a library under ``vl/`` in the build folder,
because Verilator compiles ``.c`` sources as C++. The executable is
``vl/BUILD/tb_BUILD`` and takes the same plusargs. Verilator stops at the
first ``$error`` unless ``+verilator+error+limit+N`` raises the limit.

14.8 Generator self-check
=========================

``make test-gen`` builds a small C program that checks the generator and the
solver without the simulator. It checks the following:

* One seed and one call sequence give the same samples, a reader with an
  integer delay of 13 samples repeats the samples of reader 0 exactly, the
  preamble repeats every four bits, and clipped samples stay in range and
  raise overload.
* The gain of the analog filter, measured on the spectrum of the noiseless
  readback against the same readback unfiltered at 40% - 1%, 70% and
  97% + 1%, is that of an 8th-order Butterworth response within 0.1 dB up to
  the cutoff and 0.5 dB beyond. The power above half the sample rate is more
  than 30 dB below the power under it, and the passband is flat within
  0.01 dB to a quarter of the baud rate.
* The filtered noise has the expected variance within 3% and lag-1
  correlation within 0.02, and the filtered asperity is zero before its
  start, keeps its peak within 10% and follows the unfiltered decay within
  0.1% from 40 samples on.
* The solver's interpolator has an error below -55 dB on tones up to 0.45
  cycle per sample and equals an independent copy on the ADC record, and the
  readback at 97% + 1% is rebuilt from its samples to within -30 dB, the
  folded residue above half the sample rate.
* On a known channel (three readers that each see A a_k plus white noise at
  integer instants) the solver's MMSE is within 0.1 dB of s / (3 A^2 + s),
  with s the noise and quantization variance.
* The solver's MSE rises with noise, does not rise with a longer target, comes
  with a monic target and is under -25 dB without noise. Its taps, fitted on
  30,000 bits of a sector at 40%, 70% and 97% + 1% with noise and
  interference, reach the same MSE within 0.1 dB on the next 29,000 bits, and
  the second half of the sector gives the same figure within 0.3 dB.
* A reader with a drift of 0.25 samples per 1,000 beats moves against reader
  0 by the expected amount within 0.03 samples over a 64 kbit sector at
  97% + 1%, across an integer sample.
* An adjacent-track preamble of weight 0.5 on one reader gives, in the middle
  of each of three preambles at 70%, a tone of that weight within 1% and of
  the drawn phase within 0.01 bit against the centre track's preamble, and
  nothing in the data. With a weight of zero every sample equals that of a
  generator without the call.

``make test-gen-interp`` compares the model's Farrow interpolator with the
solver's interpolator on the accuracy test's channel at 97% + 1% for the five
skews of that test (section 13.4). Both interpolate the same samples, the
front-end samples of the noiseless readback for the error and the ADC samples
for the MMSE. The error at the bit instants is taken through the solver's
combiner and must be at least 20 dB below the MMSE, and the MMSE refitted on
the Farrow samples must be within 0.04 dB of the solver's. The program also
fits least-squares cubic Farrow filters of 8 to 24 taps to the same signal and
prints their error, to show the sub-filter length that the limit needs.

``make gen-sir`` runs acquisition on the reference model alone against
interference, with the channel of ``make test-gen-lock`` (section 6.9.1) in
zones of 25 sectors of 2,000 data bits and random reader delays. It takes
four cases at 40%, 70% and 97% + 1% on both builds, listed below. A sector is
lost when it finds no sync, closes without the exact data count, or slips
(the no-loss count or a data block off the written bits at shift zero, as in
the top-level tests). The run passes when no case loses more sectors than
the clean case at the same rate.

=====================  ==============================================================
Case                   Channel
=====================  ==============================================================
Reader 1 at 0 dB       Side tracks of reader 1 scaled to 0 dB signal-to-interference
Reader 1 at 5 dB       The same at 5 dB
Adjacent preamble      Adjacent-track preamble of 0.5 on the last reader
Every reader clean     The channel as it is
=====================  ==============================================================

A fifth run places reader 0 alone with every other reader in TA from preamble
bit 10, as the lonereturn test does, at 97% + 1%, and passes only when every
sector finds sync. ``SIR_SECTORS`` (10,000) sets the sectors per case and
rate, ``SIR_LONE`` (1,000) those of the fifth run, and ``SIR_JOBS`` (2) the
processes. The count of sectors that set PERIOD_HELD is printed as well. The
log is ``gen/urn_sir.log`` under the build folder.

A run of 500 sectors per case and rate and 200 lone sectors on the present
model (``make gen-sir SIR_SECTORS=500 SIR_LONE=200 SIR_JOBS=2``) gave the
figures below, as sectors lost with those without sync in parentheses. It
fails on one case, because one sector with reader 1 at 0 dB at 97% + 1% is
lost on each build where the clean case loses none. It slipped on urn_tdmr3
and found no sync on urn_tdmr2. On both builds it is the first sector of the
zone of seed 140003, where the program's zone entry ranks every reader equal,
so rank 3 does not act there. The model set PERIOD_HELD in no sector. The four
cases took 527 s of wall time on urn_tdmr3 and 500 s on urn_tdmr2 with two
processes on a shared machine, which puts the full count of 10,000 per case
at about three hours per build, and it was not run. Section 6.9.4 gives the
same run before the figures were compared with each other.

====================  ========  ================  ================
Case                  Rate      urn_tdmr3         urn_tdmr2
====================  ========  ================  ================
Reader 1 at 0 dB      40%       0                 0
Reader 1 at 0 dB      70%       0                 0
Reader 1 at 0 dB      97% + 1%  1 (0)             1 (1)
Reader 1 at 5 dB      40%       0                 0
Reader 1 at 5 dB      70%       0                 0
Reader 1 at 5 dB      97% + 1%  0                 0
Adjacent preamble     40%       0                 0
Adjacent preamble     70%       0                 0
Adjacent preamble     97% + 1%  0                 0
Every reader clean    40%       0                 0
Every reader clean    70%       0                 0
Every reader clean    97% + 1%  0                 0
Reader 0 alone        97% + 1%  0                 0
====================  ========  ================  ================

The programs that run the reference model alone (``make test-gen-lock``,
``gen-sir``, ``gen-coherence``, ``gen-walk``, ``gen-tune``, ``gen-fade``,
``test-gen-accuracy``, ``test-gen-anchor`` and ``test-gen-budget``) are built
on one sector runner, ``dv/gen/urn_run.c``. It sets up the generator's
channel, resets the model and programs the zone as the testbench does, places
the sectors, runs the model and records the output samples of every sector
and the NCO state of every beat. The slip checks of ``make test-gen-lock`` and
``make gen-sir`` (the no-loss count and the data blocks against the written
bits) belong to it. Each program holds only its cases, its measurement of a
sector and its report. A program with several zones hands them to the number
of processes that its ``jobs=`` argument sets, one zone per process, and the
results of a zone do not depend on the process that ran it.

14.9 Status
===========

The tests of section 14.5 were last run on both builds with seed 1 by ``make
test-top``, three runs at once, on the sources with the erased-lane scale
from the branch shares, the tracker's lane limit and the shortened paths of
the alignment estimator. Of the 130 runs of 65 tests, 112 pass, and the 18
that fail are listed with their reasons in ``dv/tests/known_issues.txt``, so
none fails unlisted. Tasweep on urn_tdmr2 is listed for its failure at seed
2 and passes at seed 1. The block and the model agree on every beat, read
and interrupt edge of every run, failing or not. One sector of entrydrop on
urn_tdmr3 at seed 2 slips three times without SLIP (section 12.10 leaves a
few slips in a short sector unflagged), and no run at seed 1 reports a
silent slip. The table gives the failing runs.

============  ==========================================  ==========================================
Test          urn_tdmr3                                   urn_tdmr2
============  ==========================================  ==========================================
anchorfade    Fails: handover to reader 2 in sector 289   Fails: handover to reader 0 in sector 288
              (8.4 dB) and none back, 1 of 500 sectors    (8.5 dB) and none back, 1 of 500 sectors
              lost, sector 467 (1.3 dB) without sync      lost, sector 486 (0.5 dB) without sync
align         Fails: 0.105 bit RMS, the reader with the   Fails: 0.145 bit RMS, the reader with the
              adjacent-track preamble 0.146 bit RMS       adjacent-track preamble 0.145 bit RMS
dstep         Fails: first reading of the 97% case        Passes
              0.0728 bit against 1/16
deadfig       Fails: readers 1 and 2 at 8 dB, sector 4    Fails: reader 1 alone at 8 dB, sector 5
              without sync after a load 1,115 ppm off     without sync after a load 1,202 ppm off,
              the tracked period, sector 5 slipping 6     sector 6 slipping 5 times from sample 1551
              times from sample 1013
deadbest      Fails: dead-zone sector 4 without sync      Fails: reader 1 alone at 8 dB, dead-zone
              after a load 1,122 ppm off, sector 5        sectors 5 and 6 slipping 3 times each from
              slipping 3 times from sample 805,           samples 1883 and 1535 after loads 1,124
              masked-zone sector 6 slipping 6 times from  and 26 ppm off
              sample 1102
deadlevel     Fails: sectors 3 to 5 without sync after    Fails: as on urn_tdmr3, output gain 0.24
              reader 0 dies, output gain 0.03 to 0.04 of  to 0.31 of that before the death
              that before the death
restorelevel  Passes                                      Fails: at 95% the kept reader's main tap
                                                          clamps, 0.848 to 0.862 of the target's
                                                          level with reader 1 out and 0.898 to 0.929
                                                          after its return
weakrdr       Fails: -6.03 dB in the last sector against  Fails: -4.85 dB in the last sector against
              -16.90 dB for the solver, a gap of 10.3 to  -12.77 dB, a gap of 7.9 dB, sector 2
              11.0 dB in every sector                     without sync
weakstep      Fails: the zone at ``coef_mu`` 9 and        Fails: 8.00 dB at 9 and 12, 0.57 dB at 4
              ``coef_mu_trk`` 12 is 11.01 dB from the     and 4
              solver in its last sector, the zone at 4
              and 4 passes with 2.70 dB
entrydrop     Fails: no flag at any drop, but drop        Fails: no flag at any drop, but reader 1
              sector 15 without sync on the noisy         stays above 7/8 of reader 0, so no drop
              readers                                     tells the two rules apart
============  ==========================================  ==========================================

In anchorfade the fading reader is handed over when its figure falls below
7/8 of the others'. The sector still lost lies near 1 dB, where that reader
is out of the period sum and the corrections but still in the combination.
The equalizer does not turn its branch down. The table gives the coefficient
energy of the fading branch over that of the others, live on the model and
in the solver's MMSE combiner at the same SIR, from ``make gen-fade``, which
runs the test's channel and zone on the model alone.

==========================  ==========  ==========  ==========  ==========
SIR of the fading reader    20 dB       10 dB       2 dB        0 dB
==========================  ==========  ==========  ==========  ==========
urn_tdmr3, live             0.314       0.313       0.308       0.305
urn_tdmr3, solved           0.313       0.005       0.003       0.002
urn_tdmr2, live             0.378       0.378       0.372       0.368
urn_tdmr2, solved           0.379       0.009       0.003       0.002
==========================  ==========  ==========  ==========  ==========

The solver's MSE moves by less than 0.9 dB through the fade (-17.4 dB at
20 dB and -17.1 dB at 0 dB on urn_tdmr3, -17.4 dB and -16.9 dB on
urn_tdmr2) and never falls behind the other readers alone (-16.5 dB and
-16.4 dB), because it turns the branch off. With ``coef_mu_trk`` 10, 64 times the step of the zone defaults
(``FADE_ARGS=coef_mu_trk=10``), the live ratio at 0 dB is still 0.054 and
0.070. On urn_tdmr2 the test's output against the written bits falls from
-12.4 dB averaged over sectors 0 to 24 to -5.9 dB over 475 to 499, and the
lost sector shows -3.8 dB. On urn_tdmr3 it falls from -7.6 dB to -7.0 dB,
and the lost sector shows -7.9 dB. The loss is not the limit of an MMSE
combiner at that SIR. It comes from the tracking steps of the adaptation,
which were chosen on stationary channels and follow slow drift only. Mixed and align run every case on the first
sector of a zone, where no figure is known and the zone entry's order stands
in. Align ranks every reader equal, so the order qualifies the reader with the
adjacent-track preamble. Mixed gives rank 3 to that reader and to the reader
at 0 dB, as the zone's calibration would (section 6.6.1), and the model's
anchor is then never a reader of rank 3 while another reader is clean. The
cases left with one or two readers in the frequency sum loaded periods 0.16%
to 0.19% off the generator's and slipped, which is the lock margin of section
6.9.1. With the period refinement of section 6.6.2 the testbench reports
loaded periods from -0.031% to +0.061% of the generator's on both builds, and
no sector slips.
On urn_tdmr2 the 40% case has both readers at rank 3, and it takes the zero
phase from the reader with the adjacent-track preamble, because the 0 dB
reader is not clean. That sector repeated a bit 586 times (section 6.6.1).
It now raises PHASE_UNQUAL, which the test requires, and its data are not
judged (``make test-top-mixed-urn_tdmr2``).

In deadfig and deadbest a dead or masked reader's own-track figure is cleared
while it is out of the mask (section 6.10.9, Own-track quality), so the live
readers are compared only with each other, and no sector of either test holds
its period. The one or two readers left set every later load. With their
interference at 8 dB, the sectors without sync loaded periods 1,115 to 1,202
ppm off the tracked one, and the slipping sectors loaded periods 26 to 1,124
ppm off it. These losses are taken for the lock margin of section 6.9.1 (Lock
margin), and those of deadbest on urn_tdmr3 were not traced further. The
output's gain over the sector of the death is given in section 8.9.6
(Results).

Deadlevel fails on both builds. On urn_tdmr3 the gain restore starts at the
death, but the dead reader carried 880 to 1,480 times the coefficient energy
of each kept branch, and a probe of the restore read shares of +1.7% and -2.5%
of the level for the kept branches. Their sum is negative, so the scale stays
at 1.0 (section 8.9.2, Gain of a branch), and no scale of those branches gives
the target's level. New coefficients for the kept readers, from presets or a
new acquisition, would be needed. Restorelevel fails on urn_tdmr2 at 95%,
where the scale of 2.0 clamps the kept reader's main tap (section 8.9.6,
Results).

Weakrdr fails on both builds. From equal one-tap presets at ``coef_mu`` 9 and
``coef_mu_trk`` 12 the coefficients do not converge within the 16,000 bits of
the test. With reader 0 clean (``+URN_SIDE_LEVEL=0``) the gap to the solver is
still 9.5 dB on urn_tdmr2 and 10.5 dB on urn_tdmr3, and from the solver's
presets (``+URN_MMSE_PRESETS``) it is 0.1 to 0.4 dB and 0.5 to 1.8 dB. A
plain double-precision LMS with the same steps on the same samples leaves the
same gap within 0.02 dB in the replica of ``make gen-weak``, so no rule of
section 8 (Adaptation engine) holds the coefficients away from the solution.

The replica splits the presets' excess error over the eigenmodes of the
correlation of the branch inputs, 16 taps per branch. Modes common to every
branch follow the readback spectrum. Modes that set reader 0 against the
others lie below them, because reader 0 differs from the others only by its
adjacent track and its lower own level. On urn_tdmr3 a third kind, reader 1
against reader 2, holds 6% of the excess at eigenvalues of 150 to 315. A mode
of eigenvalue lambda settles in 2^(mu_c + 21) / lambda adapted bits. The
table gives the two main kinds.

=========  =========  =================  ======  ==================  ====================
Build      Kind       Eigenvalues        Excess  Bits at shift 9     Bits at shift 12
=========  =========  =================  ======  ==================  ====================
urn_tdmr3  Common     21,352 to 177,458  41%     6,051 to 50,287     48,405 to 402,298
urn_tdmr3  Reader 0   1,720 to 12,664    53%     84,788 to 624,171   678,307 to 4,993,369
urn_tdmr2  Common     12,745 to 106,358  40%     10,096 to 84,250    80,764 to 673,998
urn_tdmr2  Reader 0   1,698 to 12,611    60%     85,143 to 632,287   681,143 to 5,058,295
=========  =========  =================  ======  ==================  ====================

Even the fastest mode needs 48,405 bits (urn_tdmr3) and 80,764 bits
(urn_tdmr2) at a shift of 12, so no update whose fastest mode keeps its
present gain brings the zone within 3 dB at shifts of 9 and 12. The replica
has two variants of the gradient (``WEAK_ARGS=update=1`` and ``2``). The
first scales every branch's step by the mean branch input power over its own,
which is 1.52 (urn_tdmr3) and 1.43 (urn_tdmr2) for reader 0 and 0.82 to 0.89
for the others. The second multiplies the gradient by the inverse correlation
of the whole run times its largest eigenvalue, so every mode settles at the
fastest mode's rate, which bounds every decorrelated update whose fastest
mode keeps the gain of its shift. The table gives the gap to the solver in dB
over the last 4,000 of 16,000 bits, in the arithmetic of section 8.6, at the
shifts ``coef_mu`` and ``coef_mu_trk`` with the switch after 2,000 bits
(``make gen-weak WEAK_ARGS="update=U mu=M mu_trk=K"``).

=========  ============  =====  =====  =====  =====  =====
Build      Update        9, 12  8, 11  7, 10  6, 6   5, 5
=========  ============  =====  =====  =====  =====  =====
urn_tdmr3  Section 8.6   10.38  9.80   9.00   4.08   2.74
urn_tdmr3  Branch power  10.47  9.89   9.04   3.47   2.35
urn_tdmr3  Decorrelated  6.55   2.94   0.29   0.06   0.35
urn_tdmr2  Section 8.6   7.49   7.00   6.27   1.64   0.44
urn_tdmr2  Branch power  7.59   7.17   6.47   1.52   0.36
urn_tdmr2  Decorrelated  5.55   3.45   1.00   0.01   0.05
=========  ============  =====  =====  =====  =====  =====

With the update of section 8.6 the zone needs shifts of 5 and 5 on urn_tdmr3
and 6 and 6 on urn_tdmr2 to come within 3 dB. An ideal decorrelated update
would need 7 and 10 on both builds, and it needs the inverse of the 48 by 48
input correlation.

Weakstep was added after that run and was run alone on both builds at seeds
1 to 5. Its zone at ``coef_mu`` and ``coef_mu_trk`` 4 ends 2.40 to 2.70 dB
from the solver on urn_tdmr3 and 0.39 to 1.07 dB on urn_tdmr2. At seed 1 the
gap falls in every sector, from 6.08 to 3.88, 2.72 and 2.70 dB on urn_tdmr3.
The zone at 9 and 12 stays 10.4 to 11.0 dB and 7.9 to 8.1 dB from it.
The gap at those steps is the step's. In the replica of ``make gen-weak``
with the test's delays, the modes that carry half of the presets' excess
take 270,000 to 1,060,000 bits at a shift of 12 on urn_tdmr3 and 450,000 to
1,380,000 bits on urn_tdmr2, and a double-precision LMS with the same steps
leaves the same gap within 0.07 dB. A copy of the model that summed the
terms of every update by sector found, in both zones, every data lane
contributing, no step limited, no accumulator clamped, no gain restore, a
preset load on the first sector alone and every reader within 0.08 sample
of its written delay. Along the line from each branch to the solver's, the
centroid correction moved it by at most 14 coefficient LSB per sector and
the removal of each step's own moment by at most 53, against up to 338 for
the gradient at shifts of 4. Shifts of 3 left sectors of
urn_tdmr3 without sync on the model, so 4 is the fastest schedule that the
test's zone holds.

After the merge of rank 3 (section 6.6.1) only mixed and rankout were run
again, on both builds with seed 1 (``make test-top-mixed``, ``make
test-top-rankout``). Rankout passes on both builds. Its reader of rank 3
kept its offset at the load of each of the four first sectors and of every
sector while its own-track figure was that of 0 dB, and its offset moved at
every one of the 16 loads from the second sector on its own track. Whether a
reader is in the frequency sum can be read from neither the register map nor
the model's probes, so rankout infers it from the offset correction, which a
load makes only for a clean and qualified reader. After the removal of each
LMS step's own first moment (section 8.8), smoke, rates, long, latency,
accuracy and drift were run again on both builds with seed 1, and every one
passed.

Deadfig and handback were added after that and run on both builds with seed 1
(``make test-top-deadfig``, ``make test-top-handback``), together with smoke,
which passes. They read the own-track figures and the quality outputs through
the model's probes. Handback passes on both builds. The anchor is handed over
at the first sector start after its figure falls to about 0.77 of the
others', stays away for three sectors in which it is qualified but below the
hand-back level (0.91 to 0.92 of the others'), and is handed back at
sector 9.

Refine and lockedge were added with the period refinement of section 6.6.2 and
first run on its model before its RTL was merged, with the sectors judged on
the model's stream (``TOP_PLUSARGS=+URN_JUDGE_MODEL``). In refine every sector
but the one cut by read gate found sync on the written bits and reached the
corner it was built for. None of the 64 sectors of lockedge slipped or missed
sync on either build then. On the present sources every sector of lockedge finds sync
on both builds. In the first runs after the merge of its RTL, the NCO
period on the cycle of the step lay up to 0.19% (urn_tdmr3) and 0.13%
(urn_tdmr2) from the written rate, and within 0.05% after it. In the two
sectors of refine whose written rate lies 0.6% off the zone's, it lay only
0.016% and 0.025% off before the step on urn_tdmr3, so those sectors do not
show a large load error.

Refine and lockedge were also run with seed 2 (``SIM_SEED=2``). Lockedge
passes on both builds and refine on urn_tdmr3. On urn_tdmr2 sector 16 of
refine (70% + 0.6%, reader 1 at 5 dB) ends NO_SYNC with the block and the
model equal. Its NCO period was 0.165% short on the cycle of the step and
0.002% short after it. A copy of the model that drops every refinement also
ends that sector NO_SYNC, so the step does not cause the loss. At 70% the step
acts about 12 beats after the apply beat, near sector bit 198, and at 40% near
bit 177, within the sync mark, so it comes too late for a sector whose loaded
period has already carried the phase away.

While refine was built, a sector at 97% + 1% with a TA on reader 0 from beat
14 through the sync mark, and readers 1 and 2 clean, found no sync on both
builds. It did so on the model with reader 0 as the anchor and with reader 0
ranked behind reader 1, and on the block in the first of these runs. Its cause
was not traced, and refine now ends that TA before the mark.

Entrysir was added after that run and was run on both builds with seeds 1
to 3 (``make test-top-entrysir-BUILD SIM_SEED=N``). All six runs pass, and
the block and the model agree on every beat and read. At the start of sector
2 on urn_tdmr3 reader 1 lies at 0.835 to 0.842 of the figure of the dropped
reader 0 and at 0.905 to 0.915 of that of reader 2. It therefore stays
qualified and keeps the zone, where a comparison with reader 0 would hand the
zone to reader 2. At the drops of sectors 5 and 8, and at every drop on
urn_tdmr2, a comparison with reader 0 would leave no live reader qualified
and raise PERIOD_HELD and PHASE_UNQUAL. The hand-back level among the live
readers decides no sector, because readers at 7 dB lie below the absolute
level of 30/32. Some sectors find no sync, with the block and the model
equal: sector 6 on urn_tdmr3 at seeds 1 and 2, where reader 0 returns, and
sector 2 at seed 3, and sector 8 on urn_tdmr2 at every seed, where reader 1
returns alone, and sector 9 at seed 1. Their cause was not traced.

Entrydrop was run on both builds with seeds 1 and 2
(``make test-top-entrydrop-BUILD SIM_SEED=N``). No sector of the four runs
raises PERIOD_HELD or PHASE_UNQUAL, every reader left at a drop is qualified
among the live ones, and the block and the model agree on every beat and
read. All four runs fail on other checks and are listed as known issues. On
urn_tdmr3 readers 1 and 2 lie at 0.79 to 0.85 of the figure of the dropped
reader 0, so every drop tells the rules apart. The drop sectors give -4.5 to
-2.9 dB against the written bits, against -7.4 to -4.2 dB with reader 0, and
sector 15 at seed 1 and sector 19 at seed 2 find no sync, while sector 23 at
seed 2 slips three times without SLIP. On urn_tdmr2 reader 1 at 5.5 LSB lies
at 0.878 to 0.894 of reader 0's figure, above 7/8, so no drop tells the rules
apart, and at seed 2 the drop sectors 7 and 31 find no sync. With reader 1
at 7.0 LSB (``TOP_PLUSARGS=+URN_NOISE=7.0``) every drop tells them apart.

Tashare was run on both builds with seeds 1 to 4
(``make test-top-tashare-BUILD SIM_SEED=N``). All eight runs pass, with the
block and the model equal on every beat and read. Every sector finds sync
and delivers the written bits. The erased lanes lie at 0.985 to 1.030 of the
clean lanes' level with reader 0 clipped, at 0.970 to 1.004 with reader 1 or
2 clipped and at 0.970 to 0.997 with readers 1 and 2 clipped, and the worst
erased sample lies 0.292 of the clean level from its own (urn_tdmr2, reader 0
clipped). The data give -21.0 to -13.9 dB against the written bits in the
sectors with a reader clipped and -20.4 to -16.2 dB in the clean sectors.

The figures measured by the passing runs are listed below, each with the
target that measured it. They are from the run on commit 0303dda and equal
those measured on the sources with the period refinement.

=====================================  ===============  ===============  ==========================================
Measure                                urn_tdmr3        urn_tdmr2        Target
=====================================  ===============  ===============  ==========================================
ADC to output, 97% + 1% and 40% - 1%   30 cycles        30 cycles        ``make test-top-latency-BUILD``
No-loss count, four 64 kbit sectors    exact            exact            ``make test-top-long-BUILD``
Tracking residual with drift           0.034 bit RMS    0.038 bit RMS    ``make test-top-trackres-BUILD``
Accuracy, largest gap to the solver    0.33 dB          0.33 dB          ``make test-top-accuracy-BUILD``
=====================================  ===============  ===============  ==========================================

The accuracy test gives the gaps below, in dB over the second half of an
8,192-bit data field against the solver for the same sector. Skew is the
largest reader delay of the setting in samples.

==========  ======  ===========  ===========
Rate        Skew    urn_tdmr3    urn_tdmr2
==========  ======  ===========  ===========
40%         0.0     0.23         0.25
40%         12.7    0.33         0.33
40%         35.1    0.21         0.20
40%         31.6    0.21         0.15
40%         47.5    0.28         0.26
70%         0.0     0.21         0.16
70%         12.7    0.19         0.17
70%         35.1    0.26         0.20
70%         31.6    0.19         0.14
70%         47.5    0.32         0.24
97%         0.0     0.24         0.20
97%         12.7    0.23         0.24
97%         35.1    0.29         0.30
97%         31.6    0.27         0.23
97%         47.5    0.28         0.24
==========  ======  ===========  ===========

The largest gap is 0.33 dB on both builds (0.33 and 0.34 dB before the period
refinement), within the limit of 0.5 dB.
``make test-top-accuracy-seeds`` runs the same test at seeds 1 to 3 on both
builds, and seeds 2 and 3 are not part of ``make test-top``.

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
regs           urn_regs with urn_zone,     property-directed reachability   about 90 s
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
which words are read and when, never the stored values. No rule of the APB4
master is assumed, so the master can drop psel, raise penable, change the
request or start a new transfer on any cycle, including the wait states of a
commit burst. The start input is assumed to come only with a ready zone copy
and the block enabled, and sos_i to follow it by one cycle.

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
f_burst_commits        The cycle after the last word of a burst completes a commit without discard
f_commit_writes        A commit that takes staged words comes on the cycle after a burst
f_fill_steady          The prefetch reads on every cycle on which it has words left, no burst
                       runs and no restart holds, whatever APB asks for
f_grant_free           An APB read of the table is granted only on a cycle with no prefetch read
                       and no burst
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
entries swapped in the output buffer. The register block that took the command
bits of a commit from the bus on the completing cycle, instead of from the
decoded request, fails f_commit_writes with the free master. They are not part
of the regular run.

14.10.5 Running the proofs
--------------------------

``make formal`` stages the sources, runs the four proofs one after the other
and then the three simulations with the bound properties. It prints one PASS
or FAIL line per proof and per simulation, and takes about one minute.
``make formal-proofs`` and ``make formal-sim`` run each half alone. One proof
is run by naming it after the build folder, for example
``URN_ROOT=$PWD dv/formal/run_formal.sh build/formal regs``, and a name that
matches no proof fails the run.

14.11 Coverage
==============

Line, branch and cover-point coverage is collected with Verilator from the
unit testbenches and from the top-level tests of both builds. Every testbench
is built with line and user coverage. In the Verilator release used (5.052),
line coverage also records both outcomes of every if and every case item as
branch points, and no separate branch option exists. The C sources of a
testbench are compiled as C and linked in. Flops start from random values, and
the top-level builds also take the time-zero edge of their reset, because
their reset synchronizer would otherwise start released.

The top-level testbench is built once for each build, and each test runs on
that model in a folder of its own, so that every run writes its own data. The
per-cycle code and the runtime of the top-level model are compiled at -O1 and
its one-time code at -O0, in one C++ group per compile job. The two top-level
builds start first, each with half the jobs, and the unit builds take the
remaining slots. Up to ``COV_JOBS`` builds or runs go at once, the core count
by default. The results of all runs are
merged, and each RTL file is held against a target of 90% for lines and for
branches. A unit run that does not build, fails, fails an assertion after
time 0 or ends without a PASS line fails the target, even when every file
meets it. Verilator checks the concurrent assertions once at time 0, before
the reset has reached any register, and those failures are not counted. A
top-level run that ``dv/tests/known_issues.txt`` lists may fail without
failing the target, and so may a unit run listed there with the build name
``coverage``, for a failure that only the coverage run's random stimulus
shows. A failing top-level test stops before the simulator writes its data,
so the points that only it reaches are missing from the merged data.

Every top-level test of section 14.5 takes part except the ones below, which
are left out for their run time.

========  ==================================================================
Test      Reason
========  ==================================================================
long      60,088 cycles, which took 389 s on one build in Verilator, against
          19 s in the simulator
accuracy  Fifteen sectors of 8,192 bits, the longest of the other timed tests
          in section 14.5 (23 s in the simulator)
capture   Over 835 s on urn_tdmr3 in Verilator, for its many capture
          readbacks. Both capture points at the top level are reached by
          capstop, and every line of the capture buffer by its own testbench
mixed     Five sectors of 64 kbit, which took 109 s and 75 s in the
          simulator on a loaded machine
dstep     Two sectors of 16 kbit, and it fails on urn_tdmr3
anchor    200 sectors of 1,024 bits. The adapted-bit count at saturation,
          which it reaches, is reached by adaptsat as well
refine    18 sectors, about 80 s in the simulator. Its time in Verilator was
          not measured, and at the ratio of long it would pass 20 minutes.
          Every other test takes or drops a refinement in each sector
lockedge  64 sectors, about 150 s in the simulator, not measured in Verilator
========  ==================================================================

The lines and points that these eight tests alone would reach were not
measured.

The cover points of the RTL (``URN_COVER``) are counted for every instance
path in the merged data, so a unit counts once at the top level and once in
each unit testbench that instantiates it. Where Verilator records the
instances of a generate loop under one path, as for the interpolator lanes
(``g_reader[*]``), that path counts once. Every point must
be reached by some run or excluded with its reason in
``dv/coverage/exclusions.txt``, and a point that is neither fails the target.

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
Capture points of the    The register testbench carries the monitor only to reach the
register testbench       capture registers over APB, and capstop and the capture
                         testbench reach both points
Register points of the   The 2-reader instance checks the fields of reader 2, and the
2-reader instance in     3-reader instance and the top level reach both points
the register testbench
Skew buffer and          Instantiated only to feed the unit, and reached in their own
interpolator points of   testbenches and at the top level
the tracking testbench
Lowest base position     Base position -2 comes only from a ninth instant left over from
of the interpolator      a beat, which needs a rate above 112% of the sample rate, outside
lanes                    the specified 40% - 1% to 97% + 1%. The interpolator testbench
                         reaches it
Beat of one instant at   A beat carries the NCO instants of eight samples, at least 3 at
the detector             40% - 1%, so one instant needs a rate below 25%. The detector
                         testbench reaches it
=======================  ===================================================================

The figures below are from the ``make coverage`` run (seed 1) of a
``.ci/run`` from a clean clone of the present sources, with the erased-lane
scale from the branch shares, the tracker's lane limit and the shortened
paths of the alignment estimator. It took about 14 minutes (856 s) on eight
cores with no other work. The two top-level builds took 218 s and 194 s, and
the longest top-level runs were anchorfade (373 s on urn_tdmr3 and 231 s on
urn_tdmr2). Every unit testbench and every top-level run built and passed,
except the runs that the known-issues list gives, which fail as listed. The
reference model self-test contains no RTL and is not part of the run. The top
files of both builds and the one-read one-write RAM wrapper contain only
instances and continuous assignments,
which carry no coverage points. Every file meets the target.

=======================  ==========  ============
File                     Lines       Branches
=======================  ==========  ============
urn_adapt.sv             100.0%      100.0%
urn_adapt_centroid.sv    100.0%      100.0%
urn_adapt_grad.sv        100.0%      100.0%
urn_adapt_restore.sv     100.0%      100.0%
urn_adapt_share.sv       100.0%      99.4%
urn_adapt_step.sv        98.8%       98.6%
urn_align.sv             100.0%      99.8%
urn_align_cordic.sv      100.0%      100.0%
urn_align_corr.sv        100.0%      100.0%
urn_align_est.sv         98.6%       98.4%
urn_align_qual.sv        100.0%      100.0%
urn_align_ref.sv         98.2%       97.8%
urn_align_track.sv       100.0%      100.0%
urn_align_track_lags.sv  100.0%      100.0%
urn_comb.sv              99.6%       99.3%
urn_csa_tree.sv          100.0%      100.0%
urn_fe.sv                98.9%       98.3%
urn_inreg.sv             100.0%      100.0%
urn_interp.sv            100.0%      100.0%
urn_interp_bank.sv       100.0%      100.0%
urn_interp_lane.sv       100.0%      100.0%
urn_mon.sv               100.0%      100.0%
urn_mon_cap.sv           100.0%      100.0%
urn_obuf.sv              100.0%      99.2%
urn_obuf_pack.sv         100.0%      100.0%
urn_pdet.sv              100.0%      96.7%
urn_pdet_acs.sv          98.0%       96.6%
urn_pdet_block.sv        100.0%      100.0%
urn_pdet_bm.sv           100.0%      100.0%
urn_pdet_half.sv         100.0%      100.0%
urn_pdet_ref.sv          100.0%      100.0%
urn_pdet_ted.sv          100.0%      100.0%
urn_ram_1p.sv            100.0%      100.0%
urn_regs.sv              99.5%       99.6%
urn_regs_coef.sv         100.0%      100.0%
urn_regs_event.sv        100.0%      100.0%
urn_rst_sync.sv          100.0%      100.0%
urn_seq.sv               100.0%      100.0%
urn_skew.sv              100.0%      100.0%
urn_tdmr_core.sv         100.0%      100.0%
urn_timing.sv            97.8%       96.4%
urn_zone.sv              98.7%       98.9%
Total                    99.5%       99.3%
=======================  ==========  ============

Of the 69 cover-point paths, 60 are reached and 9 are excluded, so the target
is met.

``make coverage`` builds and runs every testbench, merges the results and
prints the file table, the cover points and a PASS or FAIL line. The merged
data, an lcov file and annotated sources are written to the coverage folder of
the build.

14.12 Mutants
=============

A mutant is a one-line change of the RTL that its test must catch. The rows of
``dv/mutants/table.tsv`` give the file, the line, the old and the new text,
the catching test and a status. ``make mutants`` applies each row to a copy
of the tree and runs its test there. A row is killed when the test reaches a
verdict of failure: a FAIL line, a failed assertion or the testbench's cycle
watchdog, found in the make output or in any simulation log of the copy. A
build error or a wall-clock time-out is no kill and fails the row. A row
marked equivalent is not run but proved equal to the original by
``scripts/mutants_equiv.sh``, which reads both trees with the mutated unit as
top and proves every output and every register of the same name by induction
over two cycles. The register that the mutated line assigns is left unpaired,
because it may differ in reset while the outputs do not. A waived row is
skipped with the reason given in the table, and at most two rows may be
waived.

The old text of a row is located with every blank ignored, so the rows
survive a change of layout. The text on the recorded line is taken first,
and otherwise the text must occur exactly once in the file, whole or spread
over several lines but never inside a name. A text found nowhere or in
several places fails the row. ``make mutants-locate`` looks up every row
without running a test.

Rows are drawn by ``scripts/mutants_draw.sh`` with a fixed seed, half from
control lines and half from datapath arithmetic, each with the first operator
of a fixed list that it contains. A draw can be limited to the files that
match a pattern and to the lines added since a commit. Continuation lines of
assertions are skipped. Rows are only appended, and the header of the table
records every draw.

Rows M52 to M63 were drawn from the lines added since commit 9d1aeb8, and they
fall in the alignment estimator, the tracker, timing recovery, the
interpolator lanes and the register block. Rows M64 to M66 were drawn from
the lines added since commit 113fb8c in the adaptation step, the estimator and
the event register. M64 changes the reset value of the PHASE_UNQUAL strobe,
which no unit test reads, so it runs the top-level smoke test. Rows M67 to
M70 were drawn from the lines added since commit 8ecd52d in the gain restore,
the period refinement, timing recovery, the estimator and the event register.
Three of them fall in the refinement unit, which no unit test reads, so they
run the top-level refine test. M70 changes a strict comparison to an inclusive
one where both arms give a shift of zero at the tie, so it is equivalent, but
the induction proof of ``make mutants`` gave no verdict on the refinement unit
within its 900 s, and the row is waived. That makes three waived rows. Row
M71 was written by hand rather than drawn. It removes the mask of the
sector-start cycle from the figures that the estimator compares, so a reader
that the zone entry drops at a start is still compared with the live ones,
and it runs the top-level entrysir test. Row M72 was drawn from the lines of
the tracker's flag history. Rows M73 and M74 were written by hand. Each
removes the lane limit of section 6.10.4, M73 from the own-track figures and
M74 from the noise measure. All three run the tracking unit test. Row M75
was written by hand. It gives every erased lane the scale N / K in place of
the share table of section 7.3 and runs the combiner's unit test. The table
gives the result of the 65 rows. The rows of the register, timing and
tracking tests among M01 to M51 (M02, M04, M06, M19, M23, M26, M39, M41, M45,
M46 and M47) were run again one at a time after the checks below were added,
and all were killed.

===========  =====  ======  ==========  ======  ============================================
Rows         Count  Killed  Proved      Waived  Run
                            equivalent
===========  =====  ======  ==========  ======  ============================================
M01 to M51   41     39      0           2       The last ``make mutants`` run
M52 to M63   12     11      1           0       One row at a time through
                                                ``scripts/mutants_run.sh``
M64 to M66   3      3       0           0       The three rows alone through
                                                ``scripts/mutants_run.sh``
M67 to M70   4      3       0           1       The four rows alone through
                                                ``scripts/mutants_run.sh``
M71          1      1       0           0       The row alone through
                                                ``scripts/mutants_run.sh``
M72 to M74   3      3       0           0       One row at a time through
                                                ``scripts/mutants_run.sh``
M75          1      1       0           0       The row alone through
                                                ``scripts/mutants_run.sh``
Total        65     61      1           3
===========  =====  ======  ==========  ======  ============================================

Four of the new rows survived their tests at first and are caught by checks
added to the unit testbenches. The register test lets go of a preset write in
its wait state and reads the word back. The timing test compares every
reader's normalized phasors and shifts with the correlator sums (section
6.5) on every cycle, and it adds preambles in which one reader's periods are
turned against each other, so that the reader fails the coherence test and
keeps its offset. The tracking test forces the noise average and the stored
curvature to the tie of each comparison of the noise shift (section 6.10.5).
Row M52 changes the reset value of a strobe that only loads registers which
hold zero in the first cycle after reset, and it is proved equivalent.

Under M71 entrysir fails at seed 1 on both builds in its own checks as well
as against the model. On urn_tdmr3 sector 2 ends with ANCHOR and
TRACK_ANCHOR on reader 2 where section 6.6 gives reader 1, and sectors 5, 7
and 8 raise PERIOD_HELD and PHASE_UNQUAL. On urn_tdmr2 sectors 2, 5 and 8
raise both flags. The row itself runs urn_tdmr3 alone.

Row M71 was also run alone through ``scripts/mutants_run.sh`` with
entrydrop on urn_tdmr3 in place of entrysir. The block then differs from the
model in 8 reads of STICKY, and the run ends with 1,295 errors against 2 on
the sources at seed 1.
