======================
10 Sector sequencer
======================

The sector sequencer ``urn_seq`` follows each sector through preamble, sync
search and data, finds the sync mark in the deep decisions, and marks the
combined stream for the output buffer. The combined stream passes through a
fixed delay that covers the deep-decision latency and the sync search, so every
mark lands on the exact sample it belongs to. The sequencer never stalls, and
every beat in gives one beat out.

10.1 Ports
==========

The ports are listed below. All outputs are registered.

=================  =========  ================  ===============================================
Port               Direction  Type              Meaning
=================  =========  ================  ===============================================
clk_i              in         logic             Beat clock
rst_ni             in         logic             Asynchronous reset, active low
cfg_i              in         urn_sector_cfg_t  Active configuration
comb_i             in         urn_comb_beat_t   Combined stream from the combiner
deep_i             in         urn_deep_dec_t    Deep decisions, LAT_PDET_DEEP after comb_i
any_reader_i       in         logic             At least one reader is unmasked
out_o              out        urn_out_beat_t    Marked output beat to the output buffer
state_o            out        urn_seq_state_e   State after the beat on out_o
sync_found_o       out        logic             Event, sync mark accepted
sector_done_o      out        logic             Event, sector closed after its last data bit
abort_o            out        logic             Event, sector closed by read gate or no reader
servo_o            out        logic             Event, sector closed by servo gate
no_sync_o          out        logic             Event, sync window ended without a match
=================  =========  ================  ===============================================

10.2 Timing
===========

A beat that is on ``comb_i`` in cycle t is on ``out_o`` in cycle t + LAT_SEQ,
with LAT_SEQ = LAT_PDET_DEEP + 3 = 10. Its deep decisions arrive on ``deep_i``
in cycle t + LAT_PDET_DEEP and pass through the three search stages below. The
events of a beat are raised in the same cycle as its ``out_o``, and ``state_o``
changes in that cycle too.

The search stages are listed below.

=====  ==============================================================================
Stage  Work
=====  ==============================================================================
S1     Decision history, comparison with the pattern at every lane, window counters
S2     Hamming distance of every lane, data counts for every possible sync lane
S3     Tolerance test, first match, state, data count, closes, events
=====  ==============================================================================

The sequencer acts on the marker of ``deep_i``. The marker on ``comb_i`` is
the same marker LAT_PDET_DEEP cycles earlier and is not used. ``any_reader_i``
is sampled together with the beat on ``comb_i`` and travels with it. LAT_SEQ is
the output delay of the ADC-to-output budget.

Every control register is reset. After reset the state is IDLE, ``out_o`` and
the events are zero, and a sector begins only with an sos marker on
``deep_i``. A sector whose sos marker passed before the reset sends nothing
more, and its eos raises no event.

10.3 Configuration
==================

The fields below are registered when the sos marker of ``deep_i`` arrives,
and the sos beat itself already uses the new values. They are read from
``cfg_i`` one cycle earlier, which the configuration contract allows because
``cfg_i`` holds the sector's values from its start at the input. Out-of-range
values are replaced as the table states.

================  =====  ===================================  ====================
Field             Bits   Meaning                              Value used
================  =====  ===================================  ====================
preamble_len      12     Preamble length P in bits            P
sync_pattern      32     Sync pattern, bit 0 is the last bit  as written
sync_len          6      Pattern length L                     0 as 1, above 32 as 32
sync_tol          5      Hamming tolerance                    as written
sync_window       12     Window length W in bits              0 as 1
data_len          20     Data length D in bits                below 8 as 8
================  =====  ===================================  ====================

The block is specified for a preamble of up to 200 bits. A longer preamble is
counted as written, but the loops can then leave the output off the target's
levels after the load.

10.4 Bit positions
==================

Bits are the baud samples of the sector, counted from 0. Bit 0 is lane 0 of the
sos beat, and each beat advances the count by its n. Beats with in_sector
clear carry no bits. The preamble is bits 0 to P - 1 and the sync window is bits
P to P + W - 1. A sync mark is accepted only when its last bit lies inside the
window, and the first data bit is the bit after the last bit of the mark.

10.5 Sync search
================

The search keeps a 32-bit history h of deep decisions, newest in bit 0, with
decision 1 (+1) stored as 1. The history is cleared to zero at the sos beat
before that beat's decisions enter, so a window that reaches back before bit 0
sees zeros. Decisions enter in lane order and erasure flags are ignored.

For every lane j below n, the window w(j) is the 32-bit history after the
decision of lane j has entered. The distance of lane j is the number of ones in
(w(j) XOR sync_pattern) AND (2^L - 1). Lane j matches when the distance is at
most sync_tol and the bit of lane j lies inside the window. The first matching
lane of a beat is accepted, and later lanes of that beat and later beats are
not searched again.

If no lane has matched by the beat that holds bit P + W - 1, the sector closes
after that bit with NO_SYNC.

10.6 States
===========

The state is updated once per beat in stage S3, in the priority order of the
table. A sector is open from its sos beat until it closes, and a closed sector
sends no further samples until its eos.

========================================  ===========================================  ===========
Condition on the beat                     Output and action                            Next state
========================================  ===========================================  ===========
eos, sector open, eos_servo clear         n = 0, close with erasure, abort_o           IDLE
eos, sector open, eos_servo set           n = 0, close with erasure, servo_o           IDLE
eos, sector closed                        n = 0                                        IDLE
in_sector clear                           n = 0                                        IDLE
sector open, any_reader low               n = 0, close with erasure, abort_o           END
sector closed                             n = 0                                        END
searching, lane j matches first           n, sync_found_o, data start (section 10.7)   DATA
searching, bit P + W - 1 in lane j        n = j + 1, close, no_sync_o                  END
searching, otherwise                      n                                            see below
data                                      n, or n = c at the close (section 10.7)      DATA, END
========================================  ===========================================  ===========

While searching, the next state is ACQUIRE when the count of bits after the
beat is at most P, so that bit P has not been reached yet, and SYNC_SEARCH
otherwise. The sos beat is treated as a searching beat of a new sector whatever
the state before it. ``out_o.sos`` is set on the sos beat, even when its n is
0.

10.7 Data phase
===============

When lane j holds the last bit of the mark, the first data bit is lane j + 1 of
the same beat if j + 1 < n. Then ``data_start`` is set with ``data_lane`` = j +
1. Otherwise the data start is pending, and it is set with ``data_lane`` = 0 on
the next beat of the sector whose n is not 0.

The data count starts at D. Every data bit counts once, so the sync beat
subtracts n - j - 1. On a data beat, if the count c is at most n, the sector
closes after lane c - 1 with ``out_o.n`` = c and ``sector_done_o``. Otherwise the
count becomes c - n. Because D is at least 8, a close falls on the beat of
``data_start`` only when ``data_lane`` is 0.

10.8 Output samples
===================

Each output sample is the combined sample rounded to 8 bits by the rule of
section 7.5. The erasure flag of each lane passes through unchanged. Lanes at
or above ``out_o.n`` carry the delayed samples of the beat and must be ignored.

The fields of ``out_o`` are listed below.

==========  ===========================================================================
Field       Meaning
==========  ===========================================================================
n           Lanes 0 to n - 1 belong to the sector
sos         First beat of the sector
data_start  Lane data_lane holds the first data bit
data_lane   Lane of the first data bit
close       The sector ends after lane n - 1
close_err   The closing beat carries erasure (abort, servo, no reader)
erase       Erasure flag of each lane
sample      Rounded and saturated samples
==========  ===========================================================================

Every sector sends exactly one close, either on a sample or on a beat with n =
0. ``close`` and ``data_start`` meet on one beat only with ``data_lane`` = 0.

10.9 Synthesis and verification
===============================

The unit was synthesized alone at the slow corner for the 1,739 ps clock
(``make syn-unit UNIT=urn_seq``), with the unit constraints that give every
input 40% of the period as external delay. In the core ``deep_i`` comes
straight from a register of the detector, so the worst path below has more
room there. The table gives the result as estimated by synthesis before
layout.

==============================  ==================================
Measure                         Value
==============================  ==================================
Cells                           4,492
Registers                       1,519
Slack at 1,739 ps               +4 ps
Slack at 1,539 ps               +12 ps
Worst path                      deep_i to the window counters
==============================  ==================================

Synthesis spends spare time on smaller cells, so the slack at 1,739 ps stays
small. The margin is measured by the same target with the clock shortened by
200 ps in a copy of the constraints, the port delays kept at 40% of 1,739 ps.
The unit met that clock, so its margin is more than 200 ps.

The unit testbench (``dv/unit/seq``) compares every output beat, event and
state with a model written from this section that shifts decisions in one at a
time. It runs 400 sectors of 2 to 100 beats with lane counts 0 to 8, random
sector formats including sync lengths of 0 and 33 and data lengths below 8, a
sync pattern planted near the window with up to one error more than the
tolerance, ends by read gate and by servo gate, and a reader loss on one beat
in about one sector in ten. Sector starts are at least PIPE_CLEAR beats apart.
Two resets fall at random points of the traffic, with a beat in the first
cycle after each, and ``out_o``, ``state_o`` and every event are checked to be
zero (IDLE) from the second clock edge in reset on. Data lengths above 400
bits are not simulated.
