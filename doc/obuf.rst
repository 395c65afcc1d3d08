===================
11 Output buffer
===================

The output buffer ``urn_obuf`` packs the marked baud samples of the sequencer
into full eight-lane beats, stores them in a 128-entry elastic FIFO and sends
them on the AXI4-Stream master port. A packed stream needs fewer beats than the
input delivers, so the FIFO absorbs a downstream stall of 64 beats and drains
during the same sector. When the FIFO cannot take a sector, the sector is closed
or replaced by a marker beat, and the loss is always visible on the stream.

11.1 Ports
==========

The ports are listed below.

================  =========  ==============  =========================================
Port              Direction  Type            Meaning
================  =========  ==============  =========================================
clk_i             in         logic           Beat clock
rst_ni            in         logic           Asynchronous reset, active low
out_i             in         urn_out_beat_t  Marked beat from the sequencer
m_axis_tvalid_o   out        logic           AXI4-Stream valid
m_axis_tready_i   in         logic           AXI4-Stream ready
m_axis_tdata_o    out        logic [63:0]    Eight samples, lane k in bits 8k+7 to 8k
m_axis_tkeep_o    out        logic [7:0]     Lane k holds a sample
m_axis_tuser_o    out        logic [2:0]     Sector start, sync found, erasure
m_axis_tlast_o    out        logic           Last beat of the sector
overflow_o        out        logic           Event, a sector was closed early or lost
drop_o            out        logic           Event, one beat dropped
================  =========  ==============  =========================================

The AXI4-Stream outputs come from registers and from the registered read port
of the FIFO macro. tdata, tkeep, tuser and tlast are stable while tvalid is high
and tready is low. During reset tvalid is low.

11.2 Packer
===========

The packer sees the samples of a sector as one sequence in time order, lanes 0
to n - 1 of each beat. It holds up to seven samples that do not yet fill a beat.
New samples are appended behind them, and every time eight samples are present
they leave as one full beat, the oldest in lane 0. A beat with k samples has
them in lanes 0 to k - 1, and tkeep is 2^k - 1. Lanes with tkeep clear carry
zero.

The beat with sos starts a new sector, and anything still held is discarded.
It cannot hold anything in normal operation, because the previous sector has
closed by then.

A partial beat is closed in two cases:

* Data start. With ``data_start``, the held samples and lanes 0 to data_lane - 1
  of the beat form the beats before the data. If they are more than eight,
  the first eight leave as a full beat and the rest as a partial beat,
  otherwise they leave as one beat, and if there are none, no beat leaves.
  Lane ``data_lane`` then becomes lane 0 of a new beat, and that beat carries
  sync found.
* Sector close. With ``close``, the held samples and lanes 0 to n - 1 leave, the
  first eight as a full beat if there are more than eight, and the rest as the
  closing beat. The closing beat carries tlast. If there is nothing at all to
  send, the closing beat has tkeep zero.

On a beat with both ``data_start`` and ``close``, the data start is applied
first. The sequencer sets both only with ``data_lane`` = 0. A packer step
therefore leaves at most two beats.

The tuser bits are listed below.

====  ============  =========================================================================
Bit   Name          Set on
====  ============  =========================================================================
0     sector start  The first beat of the sector
1     sync found    The beat whose lane 0 is the first data bit
2     erasure       A beat with any erased sample, the closing beat of a close with close_err,
                    and the beats that section 11.4 marks
====  ============  =========================================================================

11.3 FIFO and timing
====================

The beats that the packer forms from ``out_i`` in cycle t are registered and
admitted (section 11.4) in cycle t + 1. Admitted beats enter a skid queue of
two beats in order, and the oldest one is written to the FIFO in the same
cycle. The FIFO data of 128 x 64 bits sits in the one-read one-write register-
file macro behind the RAM wrapper, and tkeep, tuser and tlast are held in flops
beside it. A beat written in cycle c can be read in cycle c + 1. A read is
issued when the FIFO holds a beat written in an earlier cycle and the output
beat is empty or is taken in the same cycle, and the beat appears on the port
in the next cycle. A beat completed by ``out_i`` in cycle t therefore reaches
the port in cycle t + 3 when the skid queue and FIFO are empty.

Reset empties the packer, the skid queue, the FIFO, the owed markers and the
drop counter, and tvalid is low. Until the first beat with sector start after
reset, packer beats are dropped and counted, so a sector cut by the reset
leaves nothing on the stream.

11.4 Admission and overflow
===========================

The occupancy F counts the beats in the skid queue and in the FIFO. It rises
with every admitted beat and falls with every FIFO read, and it never exceeds
128. The last FIFO entry is kept for a closing beat. The skid queue drains one
beat in every cycle, so it keeps no entry back, but it must hold every beat
admitted in the cycle. Two rooms are therefore used, both counted at the start
of the cycle and reduced by one for every beat admitted earlier in the same
cycle. A FIFO read in the same cycle adds no room.

* RF = 128 - F, the FIFO room.
* RS = 3 - S, the skid room, where S is the skid occupancy.

A beat fits when RF and RS are both at least 1. A beat fits with reserve when
RF is at least 2 and RS is at least 1, or at least 2 when a second packer beat
follows it in the same cycle. RS limits a beat only when the packer leaves two
beats in a cycle while S = 2, which needs two closes in a row without a cycle
that leaves no beat.

A sector is decided at its first beat, which is the beat with sector start, as
the table shows. M is the count of owed marker beats (below).

==========================================  =================================================
First beat of a sector                      Outcome
==========================================  =================================================
M = 0, closing beat that fits               Admitted, the sector runs normally
M = 0, other beat that fits with reserve    Admitted, the sector runs normally
M = 0, other beat that fits                 Admitted with tlast and erasure, sector overflowed
otherwise                                   Dropped, sector lost, M increments
==========================================  =================================================

Later beats of a normal sector are treated as the table shows.

=====================================  ======================================================
Beat of a normal sector                Outcome
=====================================  ======================================================
Closing beat                           Admitted, it may take the last entry
Other beat that fits with reserve      Admitted
Other beat                             Admitted with tlast and erasure, sector overflowed
=====================================  ======================================================

Every further beat of an overflowed sector is dropped, its own closing beat
included. After each beat of a normal sector the next beat still fits, so every
later beat of a normal sector fits, its closing beat always finds the last
entry free, and the last entry is used only by a closing beat. A beat of a
normal sector that does not fit therefore never occurs, and the unit asserts
this.

A lost sector has every beat dropped. Its loss is owed to the stream as one
marker beat, with tkeep zero, tdata zero, tuser sector start and erasure, and
tlast. While M is not 0, no beat is admitted in the cycle and RF is at least
1, one marker is admitted and M decrements. Every sector that starts while
M is not 0 is lost as well, so a marker is never overtaken by later data. M
saturates at 65,535.

The events come from registers. When the beats of ``out_i`` in cycle t are
admitted or dropped in cycle t + 1, the events follow in cycle t + 2 as the
table shows.

==========  ===========================================================================
Event       Behaviour
==========  ===========================================================================
overflow_o  One pulse in cycle t + 2 for every overflowed sector and every lost sector
drop_o      One pulse per dropped beat, from cycle t + 2 on, at most one per cycle
==========  ===========================================================================

The overflow pulse belongs to the decision, not to a closing beat. For an
overflowed sector, t is the cycle in which ``out_i`` brings the beat that is
admitted with tlast and erasure, and for a lost sector the cycle of its first
beat. A sector
decides at most once, and at most one sector decides in a cycle, so the pulses
never merge.

Two beats can be dropped in one cycle, so dropped beats wait in a counter. The
counter adds the beats dropped in a cycle at the end of that cycle and
subtracts one at the end of every cycle in which it is not zero. ``drop_o`` is
high in every cycle in which the counter is not zero.

11.5 Sector after an overflow
=============================

A downstream stall near the end of sector A fills the FIFO to 127 entries, and
the closing beat of A takes the last entry, so A ends normally. When sector B
starts while tready is still low, its first beat finds RF = 0. B is lost, every
beat it leaves is dropped and counted, ``overflow_o`` pulses for B, and one
marker beat is owed. When entries free up, the marker is written before any
later data, so B appears on the stream as a beat with sector start, erasure and
tlast. A sector C that starts before the marker is written is lost the same
way and gets a marker of its own. The loss of every sector is therefore
visible on the stream and counted by its own event, whatever the sticky
status already holds.

11.6 Synthesis and verification
===============================

The unit was synthesized alone at the slow corner for the 1,739 ps clock
(``make syn-unit UNIT=urn_obuf``), with the unit constraints that give every
input 40% of the period as external delay. The table gives the result as
estimated by synthesis before layout.

==============================  ==============================
Measure                         Value
==============================  ==============================
Cells                           8,018
Registers                       1,970
Slack at 1,739 ps               +24 ps
Slack at 1,539 ps               +21 ps
Worst path                      out_i to the packer registers
==============================  ==============================

Synthesis spends spare time on smaller cells, so the slack at 1,739 ps stays
small. The margin is measured by the same target with the clock shortened by
200 ps in a copy of the constraints, the port delays kept at 40% of 1,739 ps.
The unit met that clock, so its margin is more than 200 ps. Every output
leaves a register or the FIFO macro. ``drop_o`` is registered from the next
drop count.

The unit testbench (``dv/unit/obuf``) checks the stream against a packer model
written from section 11.2 that works one sample at a time. It runs 400 random
sectors with lane counts 0 to 8, data starts and closes at every lane, aborts
with and without held samples (40 of them before any sample), and erased
samples, and 1,000 short sectors back to back at 85% full beats that fill the
skid queue, then eight sectors of 12 to 16 kbit at 85% full beats with an
isolated 64-cycle stall every 4,000 cycles, where nothing may be lost. A run
under random backpressure (tready high 45% of the time) must overflow, and
every sector is then checked to arrive whole, closed early with tlast and
erasure, or as a marker, with ``drop_o`` and ``overflow_o`` counts equal to the
model's. Three directed runs cover section 11.5: one in which the closing
beat of A takes the last entry and two later sectors leave markers, one in
which A is closed early, and one in which the first beat of B finds a single
free entry and is admitted alone with tlast and erasure. The latency of
section 11.3 is measured once. A last run resets the unit under backpressure in mid-sector, checks that tvalid is low
during reset, and sends 40 sectors from the first cycle after reset, which must
arrive whole. The testbench stops with a fatal error after 20 errors, and
after 20,000 cycles in which no input beat is taken and no drain ends.
