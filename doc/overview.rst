==========================
1 Overview and pipeline
==========================

Uraninite-TDMR combines the readers of a multi-reader head into one equalized
partial-response sample stream for a downstream detector. The block runs on one
clock, the ADC beat clock of 575 MHz, and the APB port shares it. Each beat
brings eight 6-bit samples per reader. Two builds come from one source tree:
``urn_tdmr3`` with three readers and ``urn_tdmr2`` with two. They differ only in
the number of reader ports and of the per-reader units behind them. The register
map is the same in both, and fields of an absent reader read as zero.

1.1 Signal path
===============

The units below form the path from the reader ports to the AXI4-Stream port.
Each row names the module and the datasheet section that specifies it.

============================  ===============  =======
Unit                          Module           Section
============================  ===============  =======
Input registers and markers   urn_inreg        1.4
Reader front end              urn_fe           3
Skew buffer                   urn_skew         4
Interpolator                  urn_interp       4
Timing recovery               urn_timing       5
Alignment estimator           urn_align        6
Offset tracking               urn_align_track  6.10
Combiner                      urn_comb         7
Adaptation engine             urn_adapt        8
Preliminary detector          urn_pdet         9
Sector sequencer              urn_seq          10
Output buffer                 urn_obuf         11
Monitor                       urn_mon          12
Registers and zone table      urn_regs         2
============================  ===============  =======

.. code-block:: text

   reader ADC ─┬─► input reg ─► front end ─► skew buffer ─► interpolator ─► combiner ─┬─► output delay ─► packer ─► FIFO ─► AXI4-Stream
               │                                               ▲    ▲                   │
               └─► alignment estimator (raw samples) ──────────┘    │                   ├─► preliminary detector ─► fast / deep decisions
                                                        timing recovery ◄── fast decisions
                                                                                        └─► adaptation engine, sequencer, monitor

The alignment estimator sets every reader's offset from the preamble. In the
data, the offset tracking correlates each reader's interpolated samples with
the deep decisions and sends offset steps back to the alignment estimator,
which adds them to every reader's offset other than that of the tracking
anchor.

Up to the interpolator every beat carries eight sample lanes per reader. From
the interpolator on, a beat carries a count n of 0 to 8 baud samples packed into
lanes 0 to n-1 in time order. Lanes at or above n carry nothing and change no
state. Every beat is accepted on every cycle, and nothing in the path stalls
before the output FIFO.

1.2 Beat timing and latencies
=============================

Every unit has a fixed latency in cycles from its input to its registered
output. The table gives the figures that the reference model must follow. They
are the constants ``LAT_*`` of ``urn_tdmr_pkg``.

======================================  ======  =============================
Stage                                   Cycles  Constant
======================================  ======  =============================
Input registers                         1       LAT_IN
Front end                               5       LAT_FE
Skew buffer with window look-ahead      4       LAT_SKEW
Lane select and Farrow cubic            4       LAT_INTERP
Combiner products, tree and sum         3       LAT_COMB
Detector to fast decisions              5       LAT_PDET_FAST
Detector to deep decisions              see 9   LAT_PDET_DEEP
Error sum with candidates, phase reg    2       LAT_NCO
======================================  ======  =============================

The timing loop, from the NCO phase register back to it, is LAT_INTERP +
LAT_COMB + LAT_PDET_FAST + LAT_NCO = 14 cycles. The Mueller-Muller outputs
leave the detector with its fast decisions (section 9.10.1). Section 13 gives
the ADC-to-output budget.

The marker of a beat leaves the front end of reader 0 and follows the skew
buffer's fixed latency to the interpolator input, where it meets the window of
every reader and the NCO output for the same beat. Each reader's window is
further delayed by that reader's offset inside the skew buffer, which is head
geometry and is not counted as latency.

1.3 Sector markers
==================

Read gate and servo gate are sampled with the beat, and the result travels with
that beat through every unit as the marker below.

=========  =================================================================
Field      Meaning
=========  =================================================================
in_sector  The beat belongs to a sector.
sos        First beat of a sector. in_sector is also set.
eos        First beat after a sector. in_sector is clear.
eos_servo  With eos, the sector was closed by servo gate.
servo      Servo gate was high on this beat.
=========  =================================================================

Every unit clears its sector histories and registers its configuration on the
cycle the sos marker reaches its own input, and closes its sector work on the
eos marker. The tail of one sector and the head of the next can therefore be in
the pipeline together, and neither disturbs the other.

1.4 Input registers and sector start
====================================

``urn_inreg`` registers every reader's samples, valid and overload with the
beat, and forms the marker of that beat from the read gate, servo gate and
state below. All fields are computed from the port values of the beat itself,
so the marker and the samples leave the input registers on the same cycle.

A rise of read gate is a beat with read gate high, following a beat with read
gate low, on which the block is enabled. A rise makes a start pending. A read gate
that is already high when the block becomes enabled is ignored until it falls
and rises again. A pending start is cancelled when read gate falls before the
start is issued, and also when the block is disabled.

A pending start is issued on the first beat that meets all of the conditions
below. That beat carries sos and is the first beat of the sector.

* Read gate is high and servo gate is low on the beat.
* The zone copy is ready: the prefetch of the entry for the zone index has
  completed and its tag equals the zone index on the beat (section 2).
* The beat is PIPE_CLEAR (64) or more beats after the previous sos. After an
  sos on beat q, beat q + 64 is the first that can carry the next sos.

When the zone copy is not ready on the beat of the rise, the ZONE_LATE event is
raised once for that start, and the start waits as above. The last condition
keeps the active configuration stable until the previous start marker has left
the pipeline, so every unit reads the same copy when the marker reaches it. A
sector shorter than 64 beats therefore delays the next start, and no ZONE_LATE
event is raised for that wait.

A start whose zone entry has not been committed since reset is refused on the
beat that would otherwise issue it. No sos is issued, the pending start is
cancelled and ZONE_INVALID is raised (section 2.6), so read gate must fall and
rise again.

A sector ends on the first beat that has read gate low, servo gate high, or
the block disabled. That beat carries eos and is not part of the sector. When
servo gate closed the sector while read gate is still high and the block is
enabled, eos_servo is also set. Disabling the block takes precedence, so a beat
that raises servo gate and drops the enable bit together closes the sector
without eos_servo. A sector closed by servo gate does not restart when servo gate falls;
read gate must fall and rise again.

The input stage has two outputs besides the marker and the samples, both
toward the register block. ``start_o`` is high on the beat that is issued as
the first of a sector, one cycle before that beat leaves the input registers
with its sos marker, so the register block can load the active copy in time.
``zone_late_o`` is registered like the marker and is high for one cycle on the
cycle after the beat of the rise.

The table gives the marker of a beat as a function of the state before the
beat. RG and SG are read gate and servo gate on the beat, and EN is the enable
bit.

=========================  ==========================================================
Condition                  Marker and next state
=========================  ==========================================================
in sector, RG, not SG, EN  in_sector
in sector, otherwise       eos, eos_servo if SG, RG and EN, sector ends, pending clear
not in sector, start ok    sos and in_sector, sector begins, pending clear
otherwise                  no marker bit other than servo
=========================  ==========================================================

1.5 Configuration
=================

Every register that affects the datapath has three copies. APB writes the
shadow copy, a commit copies all shadows into the committed copy in one cycle,
and the committed copy together with the prefetched zone entry becomes the
active copy on the cycle an sos is issued. The active copy is the structure
``urn_sector_cfg_t``. Each unit registers the fields it needs when the sos
marker reaches it and uses only its own registers for the rest of the sector.

The field ``load_preset`` of the active copy is set when the sector's zone
differs from the previous sector's zone, when software has requested a preset
load since the previous start, and on the first sector after the block is
enabled. With ``load_preset`` set, the FIR coefficients load from the preset
bank, the target and the reader offsets from the zone entry, and the front-end
loops from their zone values. Otherwise all of them carry over, so adaptation
continues across the sectors of one zone.

The reader mask is live. It is the active zone's reader enable with every reader
marked dead removed, and a reader that dies in a sector is masked from the
cycle its dead status is set.

1.6 Reset
=========

There is one clock and one reset. ``rst_ni`` asserts asynchronously and
deasserts through a two-stage synchronizer, so the logic leaves reset on the
second rising edge after ``rst_ni`` rises. While the logic is in reset, every
control register holds its reset value, ``pready_o`` and ``m_axis_tvalid_o``
are low, and the reader and drive-controller inputs are ignored. After reset the
block is disabled until software sets the enable bit, and a read gate that is
already high at that point is ignored until its next rise.
