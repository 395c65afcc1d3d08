=============
2 Interface
=============

The block has one clock and one reset, and every port is synchronous to the
rising edge of ``clk_i``. The reader ports take one beat of eight samples per
cycle, the drive-controller inputs are sampled with the beat, the output leaves
on AXI4-Stream and software configures the block over an APB4 slave. The
register map, the zone table and the interrupt are the same in both builds.

2.1 Ports
=========

The table lists the ports of ``urn_tdmr3``. The build ``urn_tdmr2`` has the
same ports without those of reader 2.

=====================  ===  =====  =========================================================
Port                   Dir  Width  Description
=====================  ===  =====  =========================================================
clk_i                  in   1      Beat clock, 575 MHz
rst_ni                 in   1      Reset, active low, asserted asynchronously
rdr0_sample_i          in   48     Reader 0 samples, lane k in bits 6k+5:6k
rdr0_valid_i           in   1      Reader 0 samples of this beat are valid
rdr0_overload_i        in   1      Reader 0 ADC overload on this beat
rdr1_sample_i          in   48     Reader 1, as reader 0
rdr1_valid_i           in   1      Reader 1, as reader 0
rdr1_overload_i        in   1      Reader 1, as reader 0
rdr2_sample_i          in   48     Reader 2, as reader 0 (``urn_tdmr3`` only)
rdr2_valid_i           in   1      Reader 2, as reader 0 (``urn_tdmr3`` only)
rdr2_overload_i        in   1      Reader 2, as reader 0 (``urn_tdmr3`` only)
rd_gate_i              in   1      Read gate
servo_gate_i           in   1      Servo gate
zone_i                 in   5      Zone index, selects a zone table entry
psel_i                 in   1      APB4 select
penable_i              in   1      APB4 enable
pwrite_i               in   1      APB4 write
paddr_i                in   12     APB4 byte address, bits 1:0 are ignored
pwdata_i               in   32     APB4 write data
pstrb_i                in   4      APB4 write strobes, bit b for bits 8b+7:8b
pprot_i                in   3      APB4 protection, accepted and ignored
prdata_o               out  32     APB4 read data
pready_o               out  1      APB4 ready
pslverr_o              out  1      APB4 error
m_axis_tvalid_o        out  1      AXI4-Stream valid
m_axis_tready_i        in   1      AXI4-Stream ready
m_axis_tdata_o         out  64     Output samples, lane k in bits 8k+7:8k
m_axis_tkeep_o         out  8      Bit k set when lane k holds a baud sample
m_axis_tuser_o         out  3      Bit 0 sector start, bit 1 sync found, bit 2 erasure
m_axis_tlast_o         out  1      Last beat of a sector
irq_o                  out  1      Interrupt, active high, level
=====================  ===  =====  =========================================================

Reader samples are 6-bit two's complement. Lane 0 is the oldest sample of the
beat and lane 7 the newest. A reader's samples are taken on every cycle, and a
beat with the valid bit low is handled as an erasure by the front end. Output
samples are 8-bit two's complement in time order from lane 0, and tkeep is
contiguous from lane 0 except on beats the output buffer section describes.

Read gate, servo gate and the zone index are sampled on every cycle together
with the reader samples of that cycle. Section 1.4 gives the rules by which they
start and end a sector. All outputs are driven from registers.

2.2 Reset
=========

While the logic is in reset, every control register holds its reset value,
``pready_o``, ``pslverr_o``, ``m_axis_tvalid_o`` and ``irq_o`` are low, and no
port accepts a transfer. An APB transfer that is in flight when reset asserts
is dropped. The APB slave takes a transfer whose select is high on the first
cycle after reset ends, in the setup or in the access phase, so a master that
holds its transfer through reset is served.

Reset does not clear the zone table RAM, but it marks every entry invalid
(section 2.6). The RAM contents are undefined after power-up and are kept
through a reset. An entry becomes valid when a commit writes staged words to
it, and a sector whose zone index selects an invalid entry is refused. After
power-up software must therefore write all 16 words of every entry that a zone
index can select and commit them. Reset also ends a commit burst in progress,
and the entry of a burst that it cuts holds the new words written so far and
the old ones after them. An entry whose commit may have been cut by a reset
must be written whole before it is committed. Every other entry keeps its
stored contents through a reset and is made valid again by writing and
committing any one of its words. All other registers take the reset values
given in section 2.4. After reset the block is disabled until software sets
``CTRL.ENABLE`` and commits.

Reset also returns the capture buffer to IDLE and keeps its RAM contents
(section 12.7). A capture that is armed or running when reset asserts is
abandoned. An access in the first cycle after reset is decoded as any other,
so ``CAP_STATUS`` reads IDLE with a count of zero and a read of ``CAP_DATA0``
to ``CAP_DATA4`` returns the RAM word at address 0, the reset value of
``CAP_ADDR``.

2.3 APB4 slave
==============

The slave decodes ``paddr_i[11:2]`` as a word address and ignores bits 1:0.
``pprot_i`` is accepted and ignored on every access. The slave registers the
transfer on its setup cycle s and decodes it on the next cycle d = s + 1, the
first access cycle, so that no decode logic lies behind the bus inputs. A
register access therefore has one wait state, and ``pready_o`` is high on cycle
s + 2. A read returns the register as it was on cycle d. A read of ``CAP_DATA0``
to ``CAP_DATA4`` that is served has two wait states. A read of the zone table
has two wait states, and more while the zone prefetch is reading the table
(section 2.6). A write to ``CMD`` that commits staged zone words has 17 wait
states, 16 of them while the words are written to the table. Every other access
has one wait state.

A write acts only on the byte lanes whose ``pstrb_i`` bit is set. This holds for
read-write fields, for the write-one-to-clear bits of ``STICKY`` and
``INT_STATUS`` and for the command bits of ``CMD``, so a command bit acts only
when the strobe of its byte is set. A write with ``pstrb_i`` all zero changes
nothing and completes without error. The zone table is the exception: a write to
it must have all four strobes set, and any other strobe pattern is answered with
an error. Reads ignore ``pstrb_i``.

A transfer ends with ``pslverr_o`` set, and changes no state, when it is one of
the cases below. A read that errors returns zero.

* The address is not in the register map (section 2.4), read or write.
* A write to a read-only register.
* A write to the zone table with a strobe other than ``4'b1111``.
* A write to the zone table for an entry other than the staged entry while
  staged words are pending (section 2.6).
* A read of ``CAP_DATA0`` to ``CAP_DATA4`` while the capture is ARMED or
  RUNNING on the decode cycle (section 12.7).

The slave takes the whole transfer (address, direction, write data and
strobes) into registers on its setup cycle and acts only on that copy, so
signals that the master changes later have no effect. Let cycle c be the cycle
on which the transfer completes, or would complete, with ``pready_o`` high. A
write acts on cycle c, and only if ``psel_i`` and ``penable_i`` are high on every
wait state and on c. Otherwise the master has abandoned the transfer, which then
changes nothing. When ``psel_i`` or ``penable_i`` is low on a wait state,
``pready_o`` stays low on c. The slave is idle from c + 1 in either case.

The exception is a write to ``CMD`` that starts a commit burst. Once the slave
has decoded it, on cycle d, the commit always completes. Every staged word is
written, and on cycle c every command bit of the write acts as it does on
completion (section 2.5), whatever the master has done. Unless a reset cuts
the burst (section 2.2), the table therefore never holds staged words without
the commit that empties the staging buffer, marks the entry valid and restarts
the prefetch.

Reads of ``CMD`` return zero without error. Fields of reader 2 in the build
``urn_tdmr2`` are mapped and read as zero. Writes to those in read-write
registers are ignored without error. A write to a read-only register of reader
2 (TA_COUNT2, OFFSET2 or a snapshot word of reader 2) ends with an error, as in
``urn_tdmr3``.

2.4 Register map
================

The table lists every register outside the preset bank, the snapshot and the
zone table. Access RW is read-write, RO is read-only, WO is write-only and
W1C is write one to clear. A shadowed register is written by APB into its shadow
copy, reads return the shadow, and the value acts only after a commit (section
2.5).

======  ===============  ======  ========  ========================================
Offset  Name             Access  Shadowed  Description
======  ===============  ======  ========  ========================================
0x000   INFO             RO      no        Build parameters
0x004   CTRL             RW      yes       Enable, freeze bits, monitor window
0x008   CMD              WO      no        Commands
0x00C   STATUS           RO      no        Sector state and configuration state
0x010   STICKY           W1C     no        Sticky error and event status
0x014   INT_STATUS       W1C     no        Interrupt status
0x018   INT_ENABLE       RW      no        Interrupt enable
0x01C   STAGE            RO      no        Zone staging buffer state
0x020   SECTOR_FMT       RW      yes       Preamble length, sync length and tolerance
0x024   SYNC_PATTERN     RW      yes       Sync pattern
0x028   SYNC_WINDOW      RW      yes       Sync search window
0x02C   DATA_LEN         RW      yes       Data length
0x040   TA_COUNT0        RO      no        Thermal asperities on reader 0
0x044   TA_COUNT1        RO      no        Thermal asperities on reader 1
0x048   TA_COUNT2        RO      no        Thermal asperities on reader 2
0x04C   DROP_COUNT       RO      no        Beats dropped after an overflow
0x050   COMB_SAT_COUNT   RO      no        Saturated combiner samples
0x060   MON_MSE          RO      no        Monitor mean squared error
0x064   MON_POWER        RO      no        Monitor mean signal power
0x068   MON_SNR          RO      no        Monitor SNR estimate
0x070   OFFSET0          RO      no        Reader 0 offset
0x074   OFFSET1          RO      no        Reader 1 offset
0x078   OFFSET2          RO      no        Reader 2 offset
0x080   CAP_CTRL         RW      no        Capture source, start and stop events
0x084   CAP_STATUS       RO      no        Capture state, count and oldest beat
0x088   CAP_ADDR         RW      no        Capture beat to read
0x08C   CAP_DATA0        RO      no        Capture record bits 31:0
0x090   CAP_DATA1        RO      no        Capture record bits 63:32
0x094   CAP_DATA2        RO      no        Capture record bits 95:64
0x098   CAP_DATA3        RO      no        Capture record bits 127:96
0x09C   CAP_DATA4        RO      no        Capture record bits 155:128
0x400   PRESET           RW      yes       Preset bank, 0x400 to 0x5FF
0x600   COEF_SNAP        RO      no        Coefficient snapshot, 0x600 to 0x65F
0x680   TARGET_SNAP      RO      no        Target snapshot, 0x680 to 0x68B
0x800   ZONE             RW      staged    Zone table, 0x800 to 0xFFF
======  ===============  ======  ========  ========================================

Every address not listed, and every hole inside the ranges as stated below,
is unmapped. Bits not named in a register read as zero and ignore writes.

The fields of each register are given below with their bits and reset values.

===============  =====  ===============  =====  =========================================
Register         Bits   Field            Reset  Description
===============  =====  ===============  =====  =========================================
INFO             3:0    READERS          3 / 2  Readers of the build
INFO             7:4    PRESETS          4      Preset sets
INFO             15:8   ZONES            32     Zone table entries
INFO             31:16  VERSION          1      Register map version
CTRL             0      ENABLE           0      Block enabled
CTRL             8      FREEZE_DC        0      Hold the DC loops
CTRL             9      FREEZE_GAIN      0      Hold the gain loops
CTRL             10     FREEZE_TIMING    0      Hold the timing loop integrator and gain
CTRL             11     FREEZE_ALIGN     0      Hold the reader offsets
CTRL             12     FREEZE_TARGET    0      Hold the target taps
CTRL             13     FREEZE_COEF      0      Hold the FIR coefficients
CTRL             19:16  MON_WINDOW       0      Monitor window, log2 of samples (section 12)
CMD              0      COMMIT           0      Commit shadows and staged zone words
CMD              1      SNAPSHOT         0      Latch live coefficients and target
CMD              2      PRESET_REQ       0      Load presets at the next sector start
CMD              3      CLEAR_COUNTERS   0      Clear the five counters
CMD              4      DISCARD          0      Drop the staged zone words
CMD              5      CAP_ARM          0      Arm the capture buffer (section 12.6)
CMD              6      CAP_STOP         0      Stop the capture buffer
STATUS           2:0    SEQ_STATE        0      Sequencer state: 0 IDLE, 1 ACQUIRE,
                                                2 SYNC_SEARCH, 3 DATA, 4 END
STATUS           4      ZONE_READY       0      Prefetched copy ready for zone_i
STATUS           5      COPY_VALID       0      Prefetch of the copy complete
STATUS           6      RD_GATE          0      Read gate as sampled
STATUS           7      ENABLED          0      Committed enable bit
STATUS           12:8   COPY_ZONE        0      Zone number of the prefetched copy
STATUS           20:16  ACTIVE_ZONE      0      Zone number of the active sector
STATUS           24     PRESET_PENDING   0      A preset request waits for a start
STATUS           29:28  ANCHOR           0      Anchor of the zone, or its stand-in after a
                                                handover on quality (section 6.6)
STATUS           31:30  TRACK_ANCHOR     0      Tracking anchor (section 6.10.3)
STAGE            4:0    STAGE_ZONE       0      Entry of the staged words
STAGE            31:16  STAGE_MASK       0      Bit w set when word w is staged
SECTOR_FMT       11:0   PREAMBLE_LEN     0      Preamble length in bits
SECTOR_FMT       21:16  SYNC_LEN         0      Sync pattern length, 1 to 32 bits
SECTOR_FMT       28:24  SYNC_TOL         0      Accepted Hamming distance
SYNC_PATTERN     31:0   SYNC_PATTERN     0      Sync pattern, bit order in section 10
SYNC_WINDOW      11:0   SYNC_WINDOW      0      Search window in bits after the preamble
DATA_LEN         19:0   DATA_LEN         0      Data length in bits
TA_COUNTr        15:0   COUNT            0      Saturating count of TA starts
DROP_COUNT       31:0   COUNT            0      Saturating count of dropped beats
COMB_SAT_COUNT   31:0   COUNT            0      Saturating count of saturated samples
MON_MSE          31:0   MSE              0      Mean of err squared, combined LSBs squared
MON_POWER        31:0   POWER            0      Mean of sample squared, combined LSBs squared
MON_SNR          15:0   SNR              0      Signed, Q8.8 dB
OFFSETr          18:0   OFFSET           0      Live offset d of reader r, signed Q7.12 samples
CAP_CTRL         0      SOURCE           0      Record source, 0 input side, 1 output side
CAP_CTRL         1      WRAP             0      Wrap until a stop instead of 2,048 beats
CAP_CTRL         6:4    ERR_SHIFT        0      Right shift of the error in output records
CAP_CTRL         12:8   START_SEL        0      Start event, bit position in STICKY
CAP_CTRL         15     START_EN         0      Start on START_SEL, else at the arm
CAP_CTRL         20:16  STOP_SEL         0      Stop event, bit position in STICKY
CAP_CTRL         23     STOP_EN          0      Stop on STOP_SEL
CAP_STATUS       1:0    STATE            0      0 idle, 1 armed, 2 running, 3 stopped
CAP_STATUS       3      WRAPPED          0      An older beat was overwritten
CAP_STATUS       14:4   OLDEST           0      Address of the oldest stored beat
CAP_STATUS       27:16  COUNT            0      Beats stored, 0 to 2,048
CAP_ADDR         10:0   ADDR             0      Address of the beat that CAP_DATAw reads
CAP_DATAw        31:0   DATA             none   Word w of the record at ADDR (w = 4: 27:0)
===============  =====  ===============  =====  =========================================

The meaning of each sector-format field (preamble, sync and data lengths, the
window and the pattern bit order) is given in section 10, and of each freeze
bit in the section of the loop it holds. The capture registers are described in
sections 12.4 to 12.7. OFFSETr reads the offset that the alignment estimator
drives to the skew buffer of reader r on the decode cycle of the read, which
always lies within the clamp of -2 to 52 samples (section 6.2), also after a
preset load of a larger zone delay. The OFFSET2 field reads zero in
``urn_tdmr2``. ``STATUS.RD_GATE`` reads read gate
as the input registers sampled it, that is ``rd_gate_i`` on the cycle before
the decode cycle, and ``STATUS.ZONE_READY`` reads the ready flag of the decode
cycle itself (section 2.6).

STICKY and INT_STATUS share the bit positions below. Bits 3:0 exist only in
INT_STATUS and read as zero in STICKY. Every bit resets to zero.

=====  ============  ==============================================================
Bit    Name          Set by
=====  ============  ==============================================================
0      SECTOR_START  The sos marker left the input registers, on the cycle after
                     ``start_o`` (INT_STATUS only)
1      SYNC_FOUND    The sync mark was found (INT_STATUS only)
2      SECTOR_DONE   A sector ended after its data count (INT_STATUS only)
3      MON_DONE      A monitor window completed (INT_STATUS only)
4      ABORT         Read gate fell before the data count ended, or no reader was left
5      SERVO         Servo gate rose while read gate was high
6      NO_SYNC       The sync window ended without a match
7      OVERFLOW      The output FIFO overflowed
8      ZONE_LATE     A sector start waited for the zone copy
9      TARGET_SAT    A target update was clamped
10     COMB_SAT      A combined sample was saturated
11     ZONE_INVALID  A sector start was refused because its entry was never committed
14:12  COEF_SAT[r]   A coefficient update of branch r was clamped
15     PERIOD_HELD   No qualified reader at acquisition, tracked period kept
18:16  DEAD[r]       Reader r was declared dead
19     PHASE_UNQUAL  The zero phase of a load came from a reader not qualified
22:20  TA[r]         A thermal asperity started on reader r
23     OFS_LIMIT     An active offset came within one sample of the clamp
24     NO_LOAD       No reader was clean at acquisition, the sector had no load
25     SLIP          Two blocks in a row exceeded the slip limit (section 12.10)
=====  ============  ==============================================================

SECTOR_START reads set from the cycle after its event, two cycles after
``start_o``, and a capture started on it holds the sos beat as its first
record.

INT_ENABLE has one enable bit at each position of INT_STATUS and resets to
zero.

2.5 Shadow, committed and active copies
=======================================

Every register that affects the datapath has a shadow, a committed and an
active copy. These are CTRL, SECTOR_FMT, SYNC_PATTERN, SYNC_WINDOW, DATA_LEN,
the preset bank and the zone table. APB writes the shadow copy (for the zone
table, the staging buffer of section 2.6) and reads return it (for the zone
table, the committed table). A write of ``CMD.COMMIT`` copies every shadow into
the committed copy in one cycle, writes the staged zone words into the table
and restarts the zone prefetch. At a sector start the committed registers and
the prefetched zone copy become the active configuration, ``urn_sector_cfg_t``,
which stays unchanged until the next sector start.

The active configuration is held in a register. The register block loads it at
the end of the beat on which the input stage decides a start, so the new
configuration, ``STATUS.ACTIVE_ZONE`` and the reader mask change on the cycle
in which the sos marker leaves the input registers. No logic lies between the
start marker and the configuration outputs, so their timing does not depend on
the fan-out of the marker.

The cycles of a commit are as follows. Let cycle c be the access cycle in which
the commit write completes (``pready_o`` high).

* In the 16 cycles before c, the staged words are written to the table, one
  word per cycle in word order, and the prefetch makes no table read. With no
  staged words there are no such cycles, and the write has the one wait state
  of every access.
* At the end of c, the staging buffer is emptied, the prefetched copy is
  marked invalid and the prefetch restarts.
* At the end of c + 1, every shadow register and the shadow preset bank are
  copied into the committed copy. ``STATUS.ENABLED`` and the block enable
  change at this edge.

A sector start on cycle c + 1 can still be issued, because it was decided on
cycle c with the copy ready. It takes the previous committed registers and the
previous zone copy, both complete. A start on a later cycle waits for the new
prefetch and takes the new values. A sector start never takes part of a commit.

Software can request that the next sector loads its coefficients from the
presets even though its zone is unchanged, by writing ``CMD.PRESET_REQ``. The
request is held in ``STATUS.PRESET_PENDING`` and is consumed by the next sector
start. A request whose write completes on or before the beat on which the
input stage decides a start (``start_o``) is taken by that start, and one that
completes later is kept for the next start.

The active configuration carries ``load_preset``, set when any of the following
holds on the start cycle: the prefetched copy's zone differs from the zone of
the previous sector, a preset request is pending, or this is the first sector
since the committed enable bit was last low (reset included).

The preset set used by a sector is the committed set that the active zone's
``preset_sel`` picks, taken on the start cycle and held until the next start.
The reader mask seen by the datapath is the active zone's ``reader_en`` with
every reader whose ``STICKY.DEAD`` bit is set removed. It changes on the cycle
after a dead event sets the bit and on the cycle after software clears it. When
the mask loses a reader without a preset load, the adaptation engine scales
the remaining branches by the share that left, and it gives that share back
when the reader returns. While ``CTRL.FREEZE_COEF`` is set in the active
configuration, both wait for a sector whose configuration clears it (section
8.9).

2.6 Zone table
==============

The zone table holds 32 entries of 16 words in a single-port RAM. Entry e,
word w is at byte offset ``0x800 + 64 e + 4 w``. An entry is written through a
staging buffer, so that a sector start never sees a half-written entry, except
one whose commit burst a reset cut (section 2.2).

A write to the table stores the word in the staging buffer, sets bit w of
``STAGE.STAGE_MASK`` and sets ``STAGE.STAGE_ZONE`` to e. While any word is
staged, a write to another entry is refused with an error and changes nothing.
A commit writes every staged word of the entry to the table, and
``CMD.DISCARD`` empties the staging buffer without writing. When a write of
``CMD`` sets both, the staged words are discarded and the rest of the commit
proceeds. Unstaged words of the entry keep their table values. After a commit
or a discard, STAGE_MASK reads zero and STAGE_ZONE still reads the last staged
entry.

A read of the table returns the committed word from the RAM, with reserved bits
and the fields of an absent reader read as zero. A staged word is not visible
to reads until it is committed.

Every entry has a valid flag in flops. Reset clears all 32 flags and keeps the
RAM. A commit that writes at least one staged word to entry e sets the flag of
e at the end of its completion cycle, and a commit with nothing staged or with
``CMD.DISCARD`` sets none. The prefetch takes the flag of its entry with the
last word of the copy, so a ready copy always carries the flag of its entry.

A sector start is refused when its entry is invalid. On a beat that meets every
condition of section 1.4 for issuing a pending start, with the ready copy from
an invalid entry, no sos is issued, the pending start is cancelled and
ZONE_INVALID is raised. The input stage drives the event one cycle after that
beat, as it does ZONE_LATE, so the STICKY bit is set at the end of that cycle.
Read gate must then fall and rise again before a sector can start, and a
rise on which the copy is late raises ZONE_LATE first and ZONE_INVALID once
the copy is ready.

The table is read by APB and by the prefetch and written only by the commit.
The prefetch copies the entry that ``zone_i`` selects into the next-sector copy,
one word per cycle, and tags the copy with its zone number. It restarts from
word 0 in each of these cases: on the first cycle after reset, when ``zone_i``
differs from the tag of the copy or of the prefetch in progress, and on the
cycle a commit completes. It runs whether read gate is high or low, because the
copy is separate from the active configuration.

The prefetch timing is counted from cycle r, the cycle on which the restart
condition holds (for a zone change, the first cycle on which ``zone_i`` differs
from the tag). At the end of cycle r the copy is marked invalid and tagged with
``zone_i`` of cycle r. The table gives the following cycles when no other
restart and no commit burst intervenes. APB reads never change them.

================  ==============================================================
Cycle             Event
================  ==============================================================
r + 1 + w         Word w (0 to 15) is read from the RAM
r + 2 + w         Word w is written into the copy at the end of the cycle
r + 17            The copy is marked complete at the end of the cycle
r + 18            ``STATUS.COPY_VALID`` reads 1, and the copy is ready if the
                  tag equals ``zone_i``
================  ==============================================================

The prefetch owns the table's port, so an APB read of the table takes the RAM
only on a cycle on which the prefetch reads no word. Let cycle d be the cycle on
which the slave decodes the read (section 2.3). The read is made on the first
cycle g, from d on, on which the prefetch reads no word, so g is d when no
prefetch is reading and at most d + 16 otherwise. A prefetch
reads on the cycles r + 1 to r + 16 of its restart r that come before the next
restart, so every restart cycle and every cycle after r + 16 is free. The read
returns the word that the RAM holds on cycle g. It is registered at the end of
cycle g + 1 and ``pready_o`` is high on cycle g + 2, so the read has g - d + 2
wait states. ``pready_o`` stays low and the transfer
waits meanwhile, as APB4 allows.

A commit burst has the RAM on the 16 cycles c - 16 to c - 1 before its
completion cycle c (section 2.5), whether or not words of the prefetch remain.
The prefetch reads no word on those cycles, and a copy with words left to read
when the burst began stays incomplete, so no sector can start from it. A copy
whose last word was read on cycle c - 17 still completes at the end of c - 16. The
restart on c begins a new count. No other transfer can start during the burst.

The copy is ready (``STATUS.ZONE_READY``) on every cycle on which it is complete
and its tag equals ``zone_i`` of that same cycle. ZONE_READY combines the
registered complete flag and tag with the port value and is not registered
again. The input stage checks it on the beat that it makes the first of a
sector (section 1.4), so after a zone change on cycle r the first beat that can
carry sos is the beat on the ports in cycle r + 18, and its marker leaves the
input registers in cycle r + 19. The register block loads the active
configuration from the copy and the committed registers at the end of the beat
on which the start is decided, so the new configuration and the sos marker
appear together on the next cycle. No restart can change the copy in between,
because a new prefetch first writes the copy at the end of the second cycle
after its restart condition.

The table lists the layout of an entry. Signed fields are two's complement.
Reserved bits are not stored in the copy and read as zero.

====  =====  ==============  ======  ==================================================
Word  Bits   Field           Format  Description
====  =====  ==============  ======  ==================================================
0     23:0   period          Q2.22   Nominal baud period in samples
1     23:0   rate            Q0.24   Nominal baud rate in baud per sample
2     11:0   delay[0]        Q6.6    Reader 0 delay in samples
2     27:16  delay[1]        Q6.6    Reader 1 delay in samples
3     11:0   delay[2]        Q6.6    Reader 2 delay in samples
3     18:16  reader_en       bits    Bit r enables reader r
3     25:24  preset_sel      uint    Preset set of the zone
3     30:28  target_len      uint    Target taps in use, 3 to 5
4     4:0    fir_taps[0]     uint    Active taps of branch 0, 8 to 16
4     12:8   fir_taps[1]     uint    Active taps of branch 1
4     20:16  fir_taps[2]     uint    Active taps of branch 2
4     25:24  reader_rank[0]  uint    Reader 0 place in the first-sector order, 0 best, 3 left out
4     27:26  reader_rank[1]  uint    Reader 1 place in the first-sector order
4     29:28  reader_rank[2]  uint    Reader 2 place in the first-sector order
5     9:0    target[0]       signed  Main target tap, combined LSBs
5     25:16  target[1]       signed  Target tap 1
6     9:0    target[2]       signed  Target tap 2
6     25:16  target[3]       signed  Target tap 3
7     9:0    target[4]       signed  Target tap 4
8     3:0    coef_mu         uint    FIR step size, right shift
8     7:4    target_mu       uint    Target step size, right shift
8     11:8   align_mu        uint    Offset step size, right shift
8     19:16  timing_kp       uint    Timing proportional gain, right shift
8     23:20  timing_ki       uint    Timing integral gain, right shift
9     3:0    dc_mu           uint    DC loop step, right shift
9     7:4    gain_mu_acq     uint    Gain loop step in acquisition, right shift
9     11:8   gain_mu_trk     uint    Gain loop step in tracking, right shift
9     23:16  gain_target     uint    Gain loop target, mean absolute value
10    7:0    asym[0]         signed  Reader 0 asymmetry coefficient
10    15:8   asym[1]         signed  Reader 1 asymmetry coefficient
10    23:16  asym[2]         signed  Reader 2 asymmetry coefficient
11    9:0    ta_sum_thr      uint    TA threshold on the filtered beat sum
11    19:16  ta_ovl_thr      uint    TA threshold on overload flags
11    31:24  ta_hang         uint    TA hangover in beats
12    11:0   ta_max          uint    Beats of TA before the DC loop resumes
12    27:16  ta_dead         uint    Further beats of TA before the reader is dead
13    7:0    dead_level      uint    Dead-reader signal level
13    27:16  dead_beats      uint    Beats below the level before the reader is dead
14    11:0   corr_thr        uint    Preamble correlation magnitude threshold
14    27:16  zero_phase      Q2.10   Zero-phase offset in samples, signed
15    4:0    coef_mu_trk     uint    FIR step size after mu_switch, right shift
15    12:8   target_mu_trk   uint    Target step size after mu_switch, right shift
15    31:16  mu_switch       uint    Adapted bits of a zone before the tracking steps
====  =====  ==============  ======  ==================================================

The register block stores every field as written. The ranges and the use of
each field are given in the section of the unit that takes it.

2.7 Preset bank and coefficient snapshot
========================================

The preset bank holds PRESETS (4) sets, each of one 16-tap coefficient vector
per reader, in a shadow and a committed copy. Each word holds two 12-bit
coefficients: the even tap in bits 11:0 and the odd tap in bits 27:16. Set s,
reader r, taps 2p and 2p + 1 are at ``0x400 + 128 s + 32 r + 4 p``. Offsets 96
to 127 of each set are unmapped. Reads return the shadow copy, and the bank
resets to zero.

A write of ``CMD.SNAPSHOT`` latches the live coefficients and target taps of
the adaptation engine into the snapshot registers, all from the same cycle.
The snapshot takes the values held by the engine during the cycle in which the
command write completes. An update that the engine makes at the end of that
cycle is not in the snapshot and appears in the next one. The snapshot resets
to zero. The coefficients use the layout of the preset bank at
``0x600 + 32 r + 4 p``. The target taps are at 0x680 (taps 0 and 1), 0x684
(taps 2 and 3) and 0x688 (tap 4), with the even tap in bits 9:0 and the odd tap
in bits 25:16.

2.8 Status, interrupts and counters
===================================

A STICKY or INT_STATUS bit is set on the cycle after its event and stays set
until software writes a one to it. When an event and a clear of the same bit
fall on one cycle, the set wins and the bit stays set, so no event is lost.
``irq_o`` is a register. It rises on the cycle after a bit of
``INT_STATUS & INT_ENABLE`` becomes set and falls on the cycle after the last
such bit is cleared.

A reader whose ``STICKY.DEAD`` bit is set is masked. Writing one to the bit
unmasks the reader, and if the reader is still dead the bit is set again on the
cycle after its next dead event.

The counters increment once per event and stop at their maximum value.
``CMD.CLEAR_COUNTERS`` sets all five to zero. When an event falls on the cycle
of the clear, the counter restarts at one, so the event is counted.

The monitor registers show the results of the last completed window from the
cycle in which the monitor reports them (section 12) and reset to zero.

2.9 Requests that meet
======================

The table gives the outcome wherever two requests can meet on one register or
resource.

==============================================  ==============================================
Requests                                        Outcome
==============================================  ==============================================
APB read of the table and a prefetch read       The prefetch first, the APB read waits with
                                                ``pready_o`` low (section 2.6)
Commit burst and the prefetch                   The burst has the RAM. The prefetch restarts
                                                when the commit completes
Commit and a sector start                       A start on the cycle after the commit
                                                completes takes the previous copies, a later
                                                start the new ones (section 2.5)
Zone index change and the prefetch              The prefetch restarts for the new zone
Zone index change on the cycle of a rise        The start waits, ZONE_LATE (section 1.4)
Snapshot and a coefficient update               Snapshot holds the values before the update
Master drops ``psel_i`` during a commit burst   The commit completes on cycle c as if the
                                                write had completed, without ``pready_o``
Reset during a commit burst                     The burst ends, and its entry is invalid
                                                and holds new words, then old ones
                                                (section 2.2)
Event and a W1C clear of its bit                The bit stays set
Event and CLEAR_COUNTERS                        The counter becomes one
Preset request and a sector start               A request completed on or before the beat
                                                that decides the start is taken by it, a
                                                later one is kept for the next start
Dead event and a clear of DEAD[r]               DEAD[r] stays set, the reader stays masked
Commit of an entry and a start decided on its   The start takes the valid flag of the ready
completion cycle                                copy, as it takes its fields (section 2.5)
APB read of the capture buffer and a capture    The capture has the RAM. A CAP_DATAw read
write                                           in ARMED or RUNNING ends with ``pslverr_o``
                                                and reads zero, so the two never meet
CAP_ARM while a capture is armed or running     The capture restarts from address 0 with
                                                the current CAP_CTRL, the old one is dropped
CAP_ARM and CAP_STOP in one write               The arm is taken
CAP_STOP in ARMED and a start event on the      The beat of that cycle is stored, then
cycle before the stop completes                 STOPPED with COUNT 1 (section 12.6)
Start and stop event on one beat                The beat starts the capture, the stop is
                                                not taken
Reset while a capture is armed or running       IDLE, beats already written stay in the RAM
==============================================  ==============================================

2.10 Error events
=================

The table gives, for each error, how the sector ends or is marked and the
status bits set. Each also sets its INT_STATUS bit and raises ``irq_o`` when
enabled.

=============================================  ===============================================  ==============
Event                                          Behaviour                                        Status
=============================================  ===============================================  ==============
Read gate falls before the data count ends     Samples before the fall are delivered, the       ABORT
                                               last beat carries tlast and erasure
Servo gate rises while read gate is high       Sector ends as for ABORT. While servo gate is    SERVO
                                               high the front-end loops hold and nothing is
                                               output
Sync window ends without a match               Sector ends with tlast                           NO_SYNC
Output FIFO full                               Reserved entry closes the sector with tlast      OVERFLOW,
                                               and erasure, the rest is dropped and counted     DROP_COUNT
Coefficient or target update clamped           Flag per branch or for the target                COEF_SAT[r],
                                                                                                TARGET_SAT
Thermal asperity on a reader                   Erasure on affected beats, loops hold            TA[r],
                                                                                                TA_COUNTr
Reader dead                                    Reader masked, anchor handover. With no          DEAD[r],
                                               reader left the sector ends as ABORT             ABORT
Offset within one sample of the clamp          Flag only, the offsets keep tracking             OFS_LIMIT
Zero phase from a reader not qualified         Flag only, the data are not known to be sound    PHASE_UNQUAL
No reader clean at acquisition                 No load, flag only, the data are not known to    NO_LOAD
                                               be sound
Error above the slip limit in a sector: the    Flag only, the data are not known to be sound    SLIP
timing slipped or lost lock, or the error of
a locked sector stays high
Zone copy stale or late at read-gate rise      Sector start waits for the prefetch              ZONE_LATE
Entry never committed since reset              Sector start refused until the next rise         ZONE_INVALID
APB unmapped address or read-only write        ``pslverr_o``, no state change                   none
=============================================  ===============================================  ==============
