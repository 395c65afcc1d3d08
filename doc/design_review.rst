==================
15 Design review
==================

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through it and reported only faults they
could show. A second reading of the plan against the requirements gave six
more cases (S1 to S6). A later revision of the acquisition, the capture buffer
and the accuracy reference was reviewed once more in the same way (A1 to A5),
and so was the revision of the offset tracking, the lock margin and the
closing of the clock (B1 to B4), and the qualification of readers by their
own-track quality (C1 to C4). Row C5, the zone entry's rank 3, came from the
failing mixed and align tests rather than from a review, and row C6, the
NO_LOAD event, from the known-issues list. The table keeps each
finding with its severity, the fix or the reason for none, and the test or
run that covers it. For the C rows the last column says which of those were
run on the sources with rank 3 and at what size, all with seed 1.
``test-unit-timing`` and the 10,000-sector run of ``test-gen-lock`` were made
before the 7/8 comparison of the figures, the other runs after it. The
results of the tests are in the README, whose known-issues list names every
one that fails.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - At 97% with 48 samples of skew, converting the whole correlated delay
       with the nominal period left up to 0.47 bit of alignment error.
     - Serious
     - Each reader's phase is taken less the part that its integer window
       shift explains at the estimated rate, so only the residual is
       converted (section 6.6). The windows are no longer placed by delay
       (A2).
     - ``test-top-align``
   * - R2
     - The reader fraction was applied in the wrong direction, so an offset
       carrying across an integer stepped the delay by almost two samples.
     - Serious
     - Read at ceil(d) and add the complement ceil(d) - d to the common phase,
       both carried with the beat (section 4).
     - ``test-unit-interp`` (offset ramp across an integer)
   * - R3
     - At 97% plus 1% the 160-bit preamble lasts 20.4 beats, too short for a
       shared CORDIC and a closed-loop acquisition.
     - Serious
     - Open-loop acquisition on raw samples with a CORDIC per reader, all
       estimates applied on one beat (sections 6.5 and 6.7).
     - ``test-top-rates``, ``test-top-align``
   * - R4
     - The timing loop counted 16 to 19 cycles against 14.
     - Serious
     - Stage-by-stage budget of 14 cycles (section 13). A slicer in the loop
       was not adopted because the requirements give the detector to every
       loop.
     - ``test-unit-timing`` (loop latency), ``make syn-unit`` on the loop units, ``make synth``
   * - R5
     - The detector's add-compare-select did not fit one cycle.
     - Serious
     - Six pairwise comparisons in parallel as signs, narrow modulo metrics
       (section 9).
     - ``make syn-unit UNIT=urn_pdet``
   * - R6
     - The next sector cleared the pipeline while the previous sector's tail
       was still in it, and its closing beat was lost.
     - Serious
     - Sector markers ride with the beats and every unit acts on them
       (section 1.3).
     - ``test-top-b2b``
   * - R7
     - A multi-word configuration update could tear at a read-gate rise.
     - Serious
     - Shadow, committed and active copies with a one-cycle commit (section 2).
     - ``test-unit-regs``, ``make formal`` (regs proof), ``test-top-cfg``
   * - R8
     - A TA on the reference reader during the preamble gave the NCO a random
       phase. Presets per reader subset were proposed and not adopted, so beats
       derived from a reader in TA still carry erasure.
     - Serious
     - Estimates from the clean reader with the largest magnitude, offsets of
       readers in TA held, coefficients held during a TA (sections 3 and 6).
     - ``test-unit-timing`` (reader in TA), ``test-top-ta``
   * - R9
     - A four-tap Lagrange interpolator leaves only 15 to 19 dB of error margin
       near 97%.
     - Serious
     - Band-optimized sub-filters, cubic in the fraction (section 4).
     - ``test-unit-interp`` (interpolation error figure)
   * - R10
     - A sync close and a full beat can need two FIFO writes in one cycle.
     - Minor
     - One skid beat after the packer (section 11).
     - ``test-unit-obuf`` (closes at every lane)
   * - R11
     - A zone-index change in the read-gate rise cycle was missed.
     - Minor
     - Tagged prefetch; a mismatch delays the start and raises ZONE_LATE.
     - ``test-unit-regs``, ``test-top-cfg``
   * - R12
     - Random backpressure overflows the FIFO at 97%, contradicting the no-loss
       run.
     - Minor
     - No-loss runs use isolated stalls; heavy backpressure expects OVERFLOW.
     - ``test-unit-obuf``, ``test-top-stall``
   * - R13
     - The front end needs six stages.
     - Minor
     - ADC-to-output budget redone (section 13).
     - ``test-top-latency``
   * - R14
     - A zone entry did not fit eight words.
     - Minor
     - Sixteen words per entry (section 2).
     - Register map, ``test-unit-regs``
   * - R15
     - Each large unit is over the 40,000-cell layout point.
     - Minor
     - Layout runs unit by unit.
     - Not run: the layout flow is not set up yet (``make synth`` gives the cell counts by unit)
   * - S1
     - Correlator windows were shifted the wrong way for the readers' skew, so
       two readers' windows were 96 samples apart on the medium at 48 samples
       of skew.
     - Serious
     - Each window opened at the marker plus the largest integer delay of the
       zone minus the reader's own. This was later replaced by the common
       sub-windows of A2, which lie inside every reader's preamble
       (section 6.3).
     - ``test-top-align``
   * - S2
     - A reference reader in TA or below threshold moved the offsets of the
       good readers.
     - Serious
     - Relative phases are taken against the clean reader that supplies the
       zero phase, and a reader failing the quality check keeps its offset
       (section 6).
     - ``test-unit-timing`` (TA on the strongest reader)
   * - S3
     - A negative timing correction could need a ninth baud lane and lose a
       sample.
     - Serious
     - Signed phase, at most eight instants a beat, the remaining instant
       carried as a negative phase, bounded correction, window to -2 samples
       (sections 4 and 5).
     - ``test-unit-timing`` (ninth instant carried), ``test-unit-interp`` (positions to -2), ``test-top-long``
   * - S4
     - A reader stuck in TA, or a DC step above the TA threshold, erased every
       beat with no exit.
     - Serious
     - Maximum TA duration after which the DC loop runs, then a dead
       declaration that masks the reader (section 3).
     - ``test-unit-fe``
   * - S5
     - A sector could start with a half-written zone entry.
     - Serious
     - Zone entries are staged and written to the table in one burst at
       commit, with no prefetch in between (section 2).
     - ``test-unit-regs``, ``make formal`` (regs proof)
   * - S6
     - After an overflow with a full FIFO, the next sector could vanish
       without a report.
     - Serious
     - Each sector that could not be closed is remembered, and one closing beat
       with sector start, tlast and erasure is written for it when an entry
       frees (section 11).
     - ``test-unit-obuf``, ``make formal`` (buffer proofs)
   * - A1
     - At 97% plus 1% the estimates applied on the last beat before the first
       sync bit, so after a zone change that moved offsets by up to 2 bits the
       first sync bits were filtered partly on the old grid and the sector
       ended NO_SYNC.
     - Serious
     - The schedule is counted in bits and the apply beat leaves the FIR
       span, the target memory and the survivor depth (about 20 bits) before
       the first sync bit (section 6.3).
     - ``test-top-zonestep``
   * - A2
     - Frequency windows confined to the part of the preamble common to every
       delay spanned 115 of 163 samples at 97% plus 1%, with 1.5 times the
       period error of windows placed by delay.
     - Serious
     - Three sub-windows of 32 bits from 79% and 35 bits below, counted in
       bits from the sector start and on the same raw samples for every
       reader, end 96 or 105 bits into the preamble, which lies inside every
       reader's preamble for delays up to 48 samples at every rate. Conjugate products are summed over sub-windows and readers
       (sections 6.3 to 6.5). Placing the windows by delay was not adopted,
       because a reader with delay d sees its preamble d samples before the
       sector start, where no samples are kept.
     - ``test-unit-timing`` (acquisition statistics over 0 to 48 samples)
   * - A3
     - A TA on reader 0 over its phase window kept it as the phase reference,
       so the other readers were corrected by a noise phase of up to 2 bits.
     - Serious
     - Phases are taken against a clean anchor reader, the strongest on a
       preset load, and readers that fail the clean check keep their offsets
       (section 6.6).
     - ``test-top-tastrong``, ``test-unit-timing`` (reader in TA)
   * - A4
     - The output-side capture record did not fit three 39-bit macros in the
       two-reader build, and the input record had no gate bits to mark a
       sector start.
     - Serious
     - Four 2,048 x 39 macros (156 bits) in both builds, read gate and servo
       gate in the input record (section 12).
     - ``test-top-capture``
   * - A5
     - An interpolation error 10 dB below the MMSE error and a single LMS
       step with a 200-bit time constant left no room in the 0.5 dB margin.
     - Serious
     - Interpolation error at least 20 dB below the MMSE error, a step
       schedule that settles before the measured half of the data, and an
       explicit 0.5 dB budget (sections 4, 8 and 13).
     - ``test-gen-interp``, ``test-top-accuracy``
   * - B1
     - A Mueller-Muller difference of a reader against the reference settles
       on equal errors, not equal delays: with the reference at 10 dB and
       reader r at 0 dB signal-to-interference and the common phase 0.25 bit
       off, reader r settles 0.08 bit away, and a weak reference gives no
       equilibrium at all.
     - Serious
     - Each reader's bit response is estimated by correlation with the deep
       decisions, and the offset is driven by the slope of the
       cross-correlation of the reader's and the anchor's responses, which
       neither gain, pulse width nor uncorrelated interference moves
       (section 6.10). A reader whose slope term changes more from block to
       block than its curvature explains takes up to three smaller steps, so
       a reader at 0 dB does not wander (section 6.10.5). The area and
       first-moment form of the fix was built first and dropped, because the
       bit response of the test channel has no usable area.
     - ``test-top-mixed``, ``test-unit-track``
   * - B2
     - The gain and sign of a Mueller-Muller rule follow the adaptive target:
       a 5-tap target reverses the sign, so aligned readers are an unstable
       point.
     - Serious
     - The decision-correlation estimator of B1, which does not depend on the
       target (section 6.10).
     - ``test-top-dstep`` (3-tap and 5-tap targets, one reader's delay stepped
       by 0.2 bit in the data)
   * - B3
     - Acquisition held the strongest reader and tracking the lowest-numbered
       clean reader, so the offsets crept together from sector to sector
       until one reached the skew buffer's limit.
     - Serious
     - One anchor reader for both phases, chosen by signal quality on a
       preset load and handed over only on mask, death or TA, with the zone's
       anchor moved only by a preset load, and the
       OFS_LIMIT event when an offset comes within one sample of a limit
       (sections 6.6 and 6.10).
     - ``test-top-anchor`` (200 sectors), ``test-gen-anchor`` (5,000 sectors on
       the model)
   * - B4
     - A registered copy of the live coefficients beside the combiner applies
       each update a beat late, so every sample after the first update
       differs from the model and the LMS gains a beat of delay.
     - Serious
     - The coefficients and the target are duplicated at their source, every
       copy taking the same next value as the master, and the beat on which
       an update first takes effect is stated (section 8.7).
     - Every top-level test (bit-exact with the model), ``test-unit-adapt``
       (update delay measured)
   * - C1
     - A side reader at about 0 dB signal-to-interference has about the
       correlation power of a clean one while its sub-window phasors turn at
       random. It weights the period estimate and can become the preset
       anchor, so the ``mixed`` sectors slip and 10% to 18% of such sectors
       on the model find no sync.
     - Serious
     - Readers are qualified by their own-track quality, measured by the
       offset tracking in the data phase and carried across the sectors of a
       zone. Only qualified readers enter the period sum, the anchor is the
       first clean reader in the quality order, and with no qualified member
       the period is the one timing recovery tracked, flagged by PERIOD_HELD
       (sections 6.6, 6.6.1 and 6.10.9).
     - Run: ``test-top-mixed`` on both builds with the reader at 0 dB and the
       reader with the adjacent-track preamble ranked 3 (fails, see the
       known issues and C5), ``make gen-sir SIR_SECTORS=500 SIR_LONE=200``
       on both builds (one sector of 500 lost with reader 1 at 0 dB at
       97% + 1% on each build, the first of its zone, none at 5 dB, with the
       adjacent preamble or clean), ``test-unit-timing`` (passes),
       ``test-top-deadfig`` on both builds (no reader qualified at three
       sector starts after a death on ``urn_tdmr3``, each loading the tracked
       period with PERIOD_HELD, passes, and fails on ``urn_tdmr2``, see the
       known issues). Not run again: ``test-unit-track``.
   * - C2
     - The anchor was fixed for a zone on one sector's test. When the 0 dB
       reader wins the first sector's test, or a clean anchor drifts onto the
       track edge later in the zone, every later sector corrects the other
       readers by a random phase, about 1.15 bits RMS.
     - Serious
     - The anchor is checked at every sector start and handed over when it
       fails the quality test as on TA, handed back at the higher hand-back
       threshold, and no correction measured against an anchor that is not
       clean and coherent is applied (section 6.6).
     - Run: ``test-top-rankout`` on both builds (four zones of ten 4,096-bit
       sectors, the anchor reader 1 on every first sector and never the
       reader at 0 dB, passes), ``test-unit-timing`` (hand-over below the
       threshold, hand-back only at the hand-back level, held period,
       passes), ``test-top-handback`` on both builds (twelve 4,096-bit
       sectors, the anchor away for six, in three of them qualified but
       below the hand-back level, and then handed back, passes). Not run
       again: ``test-top-anchorfade`` (the anchor's interference from 20 dB
       to 0 dB over 500 sectors of one zone, fails, see the known issues),
       ``test-top-standin``, ``test-top-ta``, ``test-top-anchor``.
   * - C3
     - An adjacent track whose preamble lies in the same slot gives a side
       reader a steady phasor of the right frequency and a wrong phase, which
       no in-sector coherence test detects.
     - Serious
     - Readers are ranked by the energy of the bit response correlated with
       the deep decisions against the mean-square sample, carried across the
       zone's sectors, with the zone entry's ``reader_rank`` on a zone's first
       sector, where a reader of rank 3 is left out of the frequency sum
       and the corrections. A reader whose figure lies below 7/8 of another
       reader's is not qualified, which keeps a reader at 5 dB out of the
       sum (sections 6.6.1, 6.9.4 and 6.10.9).
     - Run: ``test-top-mixed`` on both builds (an adjacent-track preamble on
       the last reader, ranked 3, fails as in C1), ``test-top-rankout`` on
       both builds (the reader at 0 dB also carries an adjacent-track
       preamble, passes), ``test-unit-timing`` (a reader of rank 3 behind the
       others, kept at its zone delay and out of the frequency sum, passes),
       ``gen-sir`` in the run of C1 (its adjacent-preamble and 5 dB cases).
       Not run again: ``test-unit-track`` (a noisy reader ranked below the
       others, the figures cleared by a preset load, every quality output
       against a model on every cycle), ``test-top-anchor``,
       ``test-top-anchorfade``, ``test-top-align`` (every reader ranked
       equal, fails, see the known issues).
   * - C4
     - A third interpolator stage makes the timing loop 15 cycles. The fast
       decisions are the best state's block path without traceback, so they
       have no depth to give, and dropping the best-state pick would commit
       the last lanes with one sample of look-ahead.
     - Serious
     - The Mueller-Muller stage folds into the detector's last stage. The
       products of combined samples and target taps are formed while the
       detector runs, and each survivor's decision-signed sum is built in
       carry-save beside the best-state compare and selected with the best
       state (sections 5.7, 9 and 13.1).
     - Run: ``test-unit-timing`` (loop latency of 14 cycles, passes),
       ``make test-gen-lock LOCK_ARGS='sectors=2000 lone=0 kinds=1'`` on the
       present model (2,000 sectors per rate with every reader clean on
       urn_tdmr3, none slipped, the mean plus five standard deviations at
       most 0.402 bit at the first correction and 0.330 bit in the
       transient within the rate range and 0.427 and 0.346 bit at 98%, the
       figures of section 6.9.1 to the last digit),
       ``LOCK_ARGS='sectors=10000 lone=1000'`` on the model before the 7/8
       comparison of the figures (fails: with every reader clean one sector
       of 10,000 at 70% found no sync and one at 96% slipped, both with a
       period error of 0.09% to 0.12%, while the mean plus five standard
       deviations stayed within 0.399 bit at the first correction and 0.333
       bit in the transient at every rate of the range, 0.414 and 0.342 bit
       at 98%, where 3 sectors slipped. With one clean reader reader 2 of
       urn_tdmr3 enabled alone failed in 48 of 500 sectors of the range).
       Not run again: ``test-unit-pdet`` (Mueller-Muller outputs against the
       written bits).
   * - C5
     - On a zone's first sector no quality figure is known, so the zone
       entry's order qualified every reader. A reader straddling the
       adjacent track, at 0 dB or with the adjacent preamble, entered the
       frequency sum and the offset corrections, and the ``mixed`` and
       ``align`` sectors slipped or lost their alignment.
     - Serious
     - A reader of rank 3 is neither qualified nor at the hand-back level
       while the zone entry's order stands in. It is behind every reader of a
       lower rank, keeps its zone delay, stays out of the frequency sum and
       is the anchor only when no other reader is clean. From the second
       sector on its own-track figure decides (section 6.6.1). The sum then
       has fewer members on the first sector. In ``mixed`` the cases left
       with one or two readers load periods 0.16% to 0.19% off and slip,
       which is the lock margin of section 6.9.1, so the fix does not close
       that test.
     - Run: ``test-top-rankout`` on both builds (passes, the offset of the
       reader of rank 3 kept at four first-sector loads and moved at all 16
       loads once its figure qualified it), ``test-top-mixed`` on both
       builds (fails, see the known issues), ``test-unit-timing`` (three
       cases of rank 3, passes). ``test-top-align`` ranks every reader equal
       and does not cover the fix.
   * - C6
     - A sector on which no reader is clean at acquisition received no load
       and raised no event. Timing recovery ran it at the zone's period with
       the loop open, so its data could leave the written bits while the
       status showed only the readers' TA.
     - Serious
     - The alignment estimator pulses ``no_load_o`` on cycle L + 12 of such
       a sector, the NO_LOAD event in bit 24 of STICKY, INT_STATUS and
       INT_ENABLE, and software treats the sector as one without sync
       (section 6.6 and interface, sections 2.4 and 2.10).
     - Run: ``test-top-noload`` on both builds (every reader in TA over the
       window of one sector of a zone at 40% and at 97% + 1%, NO_LOAD in
       that sector alone, the interrupt, the clear and a capture started on
       the event, the later sectors on the written bits, passes), and
       ``make test-top`` with the check that the model raises no NO_LOAD in
       a sector planned with a clean reader (77 of 86 runs pass, the nine
       that fail are listed, and none fails on the check).
