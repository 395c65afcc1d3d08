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
NO_LOAD event, from the known-issues list. Rows D1 to D16 came from lists of
defects found in runs after those reviews, not from a review. The table keeps
each finding with its severity, the fix or the reason for none, and the test
or run that covers it. For the C rows the last column says which of those were
run on the sources with rank 3 and at what size, all with seed 1.
``test-unit-timing`` and the 10,000-sector run of ``test-gen-lock`` were made
before the 7/8 comparison of the figures, the other runs after it. For the D
rows the top-level verdicts and figures are those of the run of section 14.9
(Status), the figures before a fix come from the sources without it, and the
unit, layout and lint runs were made on the sources of each fix before it was
merged, all with seed 1. The results of the tests are in the README, whose
known-issues list names every one that fails.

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
   * - D1
     - In ``urn_tdmr2`` with both readers on equal one-tap presets and a 1 + D
       target, a TA on reader 0 over the sync mark left every sector without
       sync. The combiner summed the clean branch of an erased lane without
       rescaling, so the lane carried half the level, where the levels of a
       1 + D target tie.
     - Serious
     - When only the readers of a set K contribute to a lane, their sum is
       scaled by the reciprocal of their share of the level, which the
       adaptation engine forms from the branch gains, so an erased lane keeps
       the target's level (section 7.3, Word lengths and rounding, section
       7.6, Pipeline, and section 8.9.7).
     - ``test-top-tatwo`` on both builds (sync and the written bits in six of
       six sectors, the mark's lanes erased, passes, and on the sources before
       the fix no sync in six of six sectors on ``urn_tdmr2`` and two of six
       on ``urn_tdmr3``), ``test-unit-comb`` (scaled beats of one of two, one
       of three and two of three readers, passes).
   * - D2
     - A reader lost while ``CTRL.FREEZE_COEF`` held the coefficients was
       never restored, also when one commit lifted the freeze and dropped the
       reader, because the restore's live set followed the mask while the
       freeze held the restore off. The output stayed at 0.65 to 0.72 of the
       target's level on ``urn_tdmr3``, and ``urn_tdmr2`` lost sync in most
       later sectors.
     - Serious
     - The restore is gated by the freeze bit of the active configuration, and
       its live set holds while that bit is set, so a loss or return under the
       freeze is restored or undone at the start of the first sector whose
       configuration clears it (section 8.9.1, Start, and section 2.5, Shadow,
       committed and active copies).
     - ``test-top-freezeloss`` and ``test-top-freezemask`` on both builds
       (0.988 to 1.009 of the target's level, pass, and on the sources before
       the fix 0.645 to 0.660 on ``urn_tdmr3`` and 0.109 to 0.503 or no sync
       on ``urn_tdmr2``),
       ``test-unit-adapt-seeds`` (seeds 1 to 8, each with a restore of a loss
       held by the freeze, pass).
   * - D3
     - With three equal readers, one reader removed from the zone entry, a
       second that died in the next sector and both returned left the branches
       at 1/3 + 1/2 + 1/2 of the level, an output gain of 1.31 and an error of
       -10 dB against about -27 dB. Only the last restore was kept, and its
       undo consumed it.
     - Serious
     - Every reader that a restore takes out keeps a record of the share that
       the rest carried when it left, and its return scales the live set by
       that share. An undo leaves the records of the other readers held
       (section 8.9.4, Undo).
     - ``test-top-twoloss`` on both builds (0.987 to 1.002 of the target's
       level, passes, and on the sources before the fix 1.324 to 1.333 on
       ``urn_tdmr3`` and no sync on ``urn_tdmr2``), ``test-unit-adapt-seeds``
       (each seed with an undo that leaves another record held, passes).
   * - D4
     - When the cleanest reader died mid-zone, the later sectors raised
       PERIOD_HELD and PHASE_UNQUAL until a preset load, although the live
       readers were clean and within 7/8 of each other. The dead reader kept
       its own-track figure, and every reader was compared with it.
     - Serious
     - The figure, weight and known flag of a reader are cleared on every
       cycle on which its mask is low, so the live readers are compared only
       with each other and a returning reader starts without a figure (section
       6.10.9, Own-track quality). A reader that a zone entry drops at a
       sector start loses its figure on cycle 0, but the acquisition takes the
       quality outputs of cycle 0, which show cycle -3, so that one sector
       still compares the live readers with its figure.
     - ``test-top-deadqual`` on both builds (no flag in six sectors, passes,
       and on the sources before the fix both flags in the three sectors after
       the death), ``test-unit-track`` (masked and returning reader, passes).
       ``test-top-deadlevel`` on the same channel fails on both builds,
       listed, because no scale of the kept branches gives the level (section
       14.9, Status).
   * - D5
     - A single beat with valid low kept a reader unclean for the rest of its
       sector, so it got no own-track figure, and a sector after one such beat
       on every reader but the anchor and then one on the anchor raised
       PERIOD_HELD and PHASE_UNQUAL.
     - Serious
     - A block gives a reader a figure when its mask was high and its TA flag
       low on the 64 cycles that hold the block's samples, and the flag that
       lasts to the end of the sector serves only the tracking anchor (section
       6.10.9, Own-track quality, and section 6.10.3, Tracking anchor).
     - ``test-top-validlow`` on both builds (neither flag, passes, and on the
       sources before the fix both flags in the second sector),
       ``test-unit-track`` (one-beat TA, passes).
   * - D6
     - With reader 0 at about 1 dB signal-to-interference and equal one-tap
       presets, the output stayed 7.9 dB (``urn_tdmr2``) and 10.3 to 11.0 dB
       (``urn_tdmr3``) above the MMSE combiner of the same samples over four
       4,000-bit sectors, against 3 dB, and reader 0's branch kept 98.2% to
       99.7% of its preset energy.
     - Serious
     - None, a miss. The gap remains with reader 0 clean (9.5 and 10.5 dB)
       and falls to 0.1 to 1.8 dB from the solver's presets. At ``coef_mu`` 9 and
       ``coef_mu_trk`` 12 the eigenmodes of the reader inputs that carry the
       presets' excess error settle in 45,000 to several million adapted bits,
       and a plain double-precision LMS with the same steps on the same
       samples leaves the same gap within 0.02 dB. Convergence within a few
       sectors from one-tap presets would need a new update rule (section 8.6,
       Updates) with its own stability limit (section 8.7, Pipeline and update
       latency), which was not tried.
     - ``test-top-weakrdr`` on both builds (fails, listed), ``make gen-weak``
       (the update replicated on the solver's samples and the eigenmodes of
       the test's channel), and a copy of the model with each rule of the
       adaptation engine switched off in turn, which moved the gap by at most
       0.01 dB and was not kept.
   * - D7
     - With an adjacent track at 0.3 of the last reader's level, written with
       the same preamble 0.25 to 0.75 bit away, the offsets acquired on the
       first sector of a zone lay 0.061 to 0.099 bit RMS from the true delays
       on ``urn_tdmr3`` and 0.087 to 0.134 bit RMS on ``urn_tdmr2``, against
       1/16 bit.
     - Serious
     - None, a miss. The adjacent preamble lies at the frequency of the
       sector's preamble, so it turns that reader's phasor by a fixed angle
       that acquisition takes for delay, and on a zone's first sector no
       quality figure is known to keep the reader out (section 6.6.1,
       Qualification and reader order).
     - ``test-top-align`` on both builds (0.1045 bit RMS on ``urn_tdmr3`` and
       0.1448 bit RMS on ``urn_tdmr2``, the reader with the adjacent preamble
       0.146 and 0.145 bit RMS, fails, listed).
   * - D8
     - A zone delay above 52 samples (3398, 53.09 samples) was loaded without
       the offset clamp, so OFFSET0 read 0x35180, the skew buffer's assertion
       ``ofs_in_range`` fired, and the reader was delayed by 51.09 samples
       instead of 52.
     - Minor
     - A preset load writes d = min(``delay[r]`` << 6, 52 x 4096), and the
       offset, OFFSETr, the window shift and its complement all take the
       clamped value (section 6.2, Offsets, sector start and steps).
     - ``test-top-ofsclamp`` on both builds (OFFSET0 0x34000, reader 0 placed
       at 51.995 to 52.014 samples by the others, no assertion, passes, and on
       the sources before the fix ``ofs_in_range`` fired).
   * - D9
     - At rates below 79% such as 0xC7E0B5 (78.08%), the one-bit last period
       26 ended on beat L together with periods 24 and 25, two of one parity,
       and the correlator's assertion ``one_period_per_unit`` fired on cycle
       L + 4, although no result was wrong.
     - Minor
     - No period end is flagged on beat L, so the correlator units never see
       two period ends of one parity, and the periods that end on beat L stay
       out of the test as before (section 6.4.1, Short phasors and coherence).
     - ``test-top-corrpair`` on both builds (five such rates, each checked to
       end periods 24 to 26 on beat L, passes, and on the sources before the
       fix the assertion fired 60 times on ``urn_tdmr3`` and 40 on
       ``urn_tdmr2``).
   * - D10
     - The unit constraints false-pathed ``rst_ni``, which is a register
       output on ``clk_i`` in every unit, so recovery and removal were not
       timed, and hold at the block's own input ports was closed against an
       early input delay of 100 ps and a hold uncertainty of 10 ps where the
       block gives 20 ps and 50 ps. The lint waiver of SYNCASYNCNET was global
       and gave a false reason.
     - Serious
     - Every unit times ``rst_ni`` as a register output (100 ps late, 35 ps
       early), the block's input ports take 20 ps and 50 ps through a virtual
       clock, and hold repair after clock-tree synthesis runs without a cap on
       added buffers. The waiver covers only the reset synchronizer, whose
       stages shift into one another as data while the last one drives the
       core's asynchronous reset. No datasheet section changes.
     - Layout and equivalence of ``urn_inreg``, ``urn_zone``, ``urn_obuf``,
       ``urn_fe``, ``urn_seq``, ``urn_skew``, ``urn_interp``, ``urn_mon`` and
       ``urn_pdet`` on the new constraints (both corners met, a recovery and a
       removal check at every reset pin at both corners, every routed netlist
       proved equal). Not laid out on them: ``urn_align``,
       ``urn_align_track``, ``urn_adapt``, ``urn_comb``, ``urn_regs`` and
       ``urn_timing``. ``make lint`` passes, and without the waiver lint
       reports one SYNCASYNCNET, on the synchronizer's register.
   * - D11
     - After an erasure ended at 40%, the first lanes carried the returning
       reader's branch without its main tap and unflagged (-19 and -20 where
       the written bits give -40 on ``urn_tdmr2``). The erase flag covered
       only the interpolator window, while the branch taps reach 15 samples
       back into the zeroed samples.
     - Serious
     - Each branch keeps an erasure flag beside every history sample, and a
       lane is spoilt while the taps of its active window reach a flagged
       sample. The contributing set and the scale are formed lane by lane
       (sections 7.3 and 7.4). The offset tracker, whose lags reach 15
       samples back, keeps a flag history of its own and counts a lane only
       while all 16 of its lags are clear (sections 6.10.2 and 6.10.4).
     - ``test-top-taend`` on both builds (passes, and fails on the sources
       before the fix), ``test-unit-comb``, layout and equivalence of
       ``urn_comb``. ``test-top-taspan`` on both
       builds, ``test-unit-track`` (bursts whose lags 12 to 15 reach a zeroed
       sample), layout and equivalence of ``urn_align_track``. On taspan's
       channel the tracked offsets with and without the history differ by
       less than 0.003 bit, so only the comparison with the model tells the
       two rules apart there. ``test-top-tablock`` on both builds at
       seeds 1 to 3 passes with the lane limit of section 6.10.4 and fails
       on the sources with the flag history before that limit, because the
       first data blocks after an erasure that ends at the data start keep
       few contributing lanes and lift the clean readers' own-track figures,
       so that a later sector raises PERIOD_HELD and PHASE_UNQUAL.
   * - D12
     - A reader dropped from the zone entry at a sector start was still
       compared with its old figure in that sector, which raised PERIOD_HELD
       and PHASE_UNQUAL with clean live readers.
     - Serious
     - The tracker gives the thresholds and the pairwise 7/8 and 15/16
       relations apart, and the estimator combines them on cycle 0 over the
       readers whose mask is high on that cycle (sections 6.6.1 and 6.10.9).
     - ``test-top-entrydrop`` on both builds (no flag after any drop, and
       STICKY apart from the model under mutant M71 on ``urn_tdmr3``; its
       data fail on the noisy channel, and its drops on ``urn_tdmr2`` do not
       tell the rules apart, listed), ``test-top-entrysir`` on both builds at seeds 1 to 3
       (the dropped reader the cleanest, the qualification, anchor and flags
       of section 6.6 at every drop, passes, and mutant M71 with the old rule
       killed), ``test-unit-track``, ``test-unit-timing``, layout and
       equivalence of ``urn_align`` and ``urn_align_track``.
   * - D13
     - A weak reader at about 1 dB SIR from equal one-tap presets stayed far
       above the MMSE after 16,000 bits.
     - Moderate
     - None in the RTL. An instrumented model found no constraint, clamp,
       step limit or excluded lane holding the branch. At step shifts of 4
       the gap is 2.4 to 2.7 dB (``urn_tdmr3``) and 0.4 to 1.1 dB
       (``urn_tdmr2``) over seeds 1 to 5, and at shifts of 9 and 12 the
       slow modes of the LMS take hundreds of thousands of bits.
     - ``test-top-weakstep`` on both builds (the zone at shifts of 4 passes,
       the zone at 9 and 12 fails, listed) and ``weakrdr`` (listed).
   * - D14
     - An adjacent-track preamble of 0.3 on the last reader left its offset
       0.146 bit RMS from the true delay at sync on a zone's first sector.
     - Moderate
     - None. The preamble is one tone, so the adjacent preamble's phase
       cannot be told from a delay. Only the zone entry's rank 3 keeps such
       a reader on its zone delay on a zone's first sector.
     - ``test-top-align`` on both builds (fails, listed).
   * - D15
     - The whole design's estimate was reported to have risen from 150 and
       92 ps to 226 and 159 ps past the clock.
     - Moderate
     - Runs with five synthesis seeds spread by up to 176 ps on one commit,
       so the rise was within the spread. The latest paths of the alignment
       estimator are shortened in the RTL: the period refinement's
       late products are chosen in the correlators and summed over their
       lanes in a stage of their own, the normalization shift of the
       frequency sum and of W is made in the frequency CORDIC's first stage,
       and the CORDIC iterations select between both directions. The present
       sources, with the erased-lane scale of section 7.3, miss by 142 and
       60 ps, within the limits, with the latest path of ``urn_tdmr3`` in a
       reader CORDIC stage of three iterations. ``make synth-check`` fails a
       run past the limits.
     - ``make synth`` and ``make synth-check`` on the present sources and on
       commits 4d69c60 and 72f8cab, ``make gls`` on the present sources
       (passes), seed runs on earlier commits outside the make targets.
   * - D16
     - With one-tap presets at the maximum-ratio shares of the readers'
       noise (reader 0 at 0.80 of the level), an asperity on reader 0 over
       the sync mark lost every sector on both builds. The N / K scale put
       the mark's erased lanes at 0.30 (``urn_tdmr3``) and 0.40
       (``urn_tdmr2``) of the level, and reader 0 left alone at 1.6 to 2.7
       times it.
     - Serious
     - An erased lane is scaled by the reciprocal of the summed shares of
       the branches that feed it, from the adaptation engine's share table
       (sections 7.3 and 8.9.7), as in row D1.
     - ``test-top-tashare`` on both builds at seeds 1 to 4 (every sector
       with sync and the written bits, erased lanes at 0.97 to 1.03 of the
       clean lanes' level, passes, and on the sources before the fix every
       sector with reader 0 clipped without sync).
