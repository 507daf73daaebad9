Interface
=========

This is what you see at the ports and registers of ``ebc_top``. The numeric
behaviour behind them is given in the architecture document.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NumStreams``
     - 4
     - Streams, 1 to 4. Stream s uses TDATA bits 16s+15 to 16s.
   * - ``MaxLog2N``
     - 13
     - log2 of the largest FFT length, 8 to 13
   * - ``SkewRows``
     - 1024
     - Rows of the skew buffer per stream
   * - ``BeamEnable``
     - 1
     - Beam weighting and ring transport are built
   * - ``SpectrometerEnable``
     - 1
     - The spectrometer is built

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk_core_i``
     - in
     - 1
     -
     - Core clock, 437.5 MHz. Also PCLK.
   * - ``rst_core_ni``
     - in
     - 1
     - async
     - Core reset, active low
   * - ``clk_ingest_i``
     - in
     - 1
     -
     - Ingest clock, 250 MHz, frequency-locked to the core clock at 4:7
   * - ``rst_ingest_ni``
     - in
     - 1
     - async
     - Ingest reset, active low
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - ingest
     - Ingest AXI4-Stream TVALID
   * - ``s_axis_tready_o``
     - out
     - 1
     - ingest
     - Ingest TREADY
   * - ``s_axis_tdata_i``
     - in
     - 64
     - ingest
     - One 8+8 sample per stream, I in the low byte
   * - ``s_axis_tuser_i``
     - in
     - 64
     - ingest
     - Sample count of the packet's first beat, ignored on other beats
   * - ``s_axis_tlast_i``
     - in
     - 1
     - ingest
     - Last beat of a packet
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - core
     - Output AXI4-Stream TVALID
   * - ``m_axis_tready_i``
     - in
     - 1
     - core
     - Output TREADY
   * - ``m_axis_tdata_o``
     - out
     - 512
     - core
     - Header or payload beat
   * - ``m_axis_tlast_o``
     - out
     - 1
     - core
     - Last beat of a packet
   * - ``ring_east_valid_i``, ``ring_west_valid_i``
     - in
     - 1
     - core
     - A flit arrives from the east or west neighbour
   * - ``ring_east_sop_i``, ``ring_west_sop_i``
     - in
     - 1
     - core
     - The flit is a header
   * - ``ring_east_data_i``, ``ring_west_data_i``
     - in
     - 512
     - core
     - Flit
   * - ``ring_east_valid_o``, ``ring_west_valid_o``
     - out
     - 1
     - core
     - A flit leaves toward the east or west neighbour
   * - ``ring_east_sop_o``, ``ring_west_sop_o``
     - out
     - 1
     - core
     - The flit is a header
   * - ``ring_east_data_o``, ``ring_west_data_o``
     - out
     - 512
     - core
     - Flit
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - core
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - core
     - Byte address, word aligned
   * - ``pwdata_i``
     - in
     - 32
     - core
     - Write data
   * - ``pstrb_i``
     - in
     - 4
     - core
     - Write strobes. A write with any strobe low returns PSLVERR.
   * - ``pprot_i``
     - in
     - 3
     - core
     - Ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - core
     - APB4 response
   * - ``prdata_o``
     - out
     - 32
     - core
     - Read data
   * - ``irq_o``
     - out
     - 1
     - core
     - Interrupt, level, high while any enabled status bit is set

Ingest stream
-------------

Each beat carries one sample of every stream. The first beat after reset, and
the first beat after a beat with TLAST, starts a packet, and its TUSER gives the
sample count of that beat. Every further beat of the packet has the next count.
The gateway is a real-time source, so it must send each sample close to its due
time and drop what it cannot send on time. While the ingest runs it never needs
to hold TREADY low, because its FIFO holds 64 beats and the time base takes one
beat per sample period.

TREADY is low while either domain is in reset, and until the core domain has
left reset and cleared its RAMs. The ingest never locks to a packet whose first
beat was presented while TREADY was low. It takes that packet's beats as soon
as TREADY rises and discards them up to its TLAST.

Output stream
-------------

Every packet is a header beat and its payload, and ``m_axis_tlast_o`` marks the
last beat. TVALID is low while the core is in reset. The header beat is laid
out as follows, bit 0 first.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - kind
     - 0 antenna chunk, 1 beam chunk, 2 spectrometer dump
   * - 7:4
     - format
     - 0 for 8+8, 1 for 4+4
   * - 15:8
     - stream
     - Stream number
   * - 23:16
     - beam
     - Beam number of a beam chunk, else 0
   * - 31:24
     - log2n
     - log2 of the stream's FFT length for the chunk
   * - 95:32
     - timestamp
     - Sample count of the chunk's first sample, a multiple of 512. In a
       spectrometer dump, the count of the integration's first frame.
   * - 111:96
     - epoch
     - Epoch of the stream's settings for the chunk, the beam epoch in a beam
       chunk
   * - 127:112
     - node
     - Node identifier register
   * - 135:128
     - chunk
     - Chunk index within the frame, 0 at N = 256. In a spectrometer dump,
       the packet number within the dump.
   * - 143:136
     - flags
     - bit 0 refill, 1 fill, 2 delay, 3 overflow, 4 RAM error. A beam chunk
       carries the ring flags, which add bit 5 (a member's local contribution
       was missing), 6 (a sum saturated) and 7 (skip unit). Its bit 4 is also
       set when a double-bit error in the tail's staging buffer made a payload
       row go out as zeros. A spectrometer dump carries the flags of the
       frames it left out, adds bit 4 when a word is incomplete, and sets bit
       5 for a short integration.
   * - 151:144
     - contributors
     - Contributing antennas of a beam chunk, else 0
   * - 159:152
     - payload beats
     - Number of payload beats that follow
   * - 191:160
     - frames
     - Frames accumulated in a spectrometer dump, else 0
   * - 207:192
     - stream epoch
     - Epoch of the stream's settings in a beam chunk, else 0
   * - 223:208
     - left out
     - Frames left out of a spectrometer dump, else 0
   * - 511:224
     - reserved
     - Zero

An antenna chunk or a beam chunk has 14 payload beats in 8+8 and 7 in 4+4. The
payload layout is given in the architecture document. A beam chunk of a skip
unit is its header alone, with payload beats 0, 0 contributors and flag bit 7
set. A spectrometer dump (kind 2, format 0) has 56 payload
beats of 8 channels in 64 bits, or 28 at N = 256, and its fields are given in
the spectrometer document.

Ring links
----------

The default and reduced builds send and receive ring packets as the ring
document describes. The correlator build holds every ring output at zero and
ignores every ring input.

A link carries one 512-bit flit per core cycle with a valid bit and a
start-of-packet bit, and has no backpressure. A packet is one header flit and
32 payload flits, or a header flit alone for a skip packet. A payload flit holds
one row of 14 channels in 18+18 (channel i in bits 36i+35 to 36i) and 8 reserved
zero bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - kind
     - 0 data, 1 skip
   * - 15:8
     - beam
     - Beam number
   * - 23:16
     - stream
     - Stream number
   * - 87:24
     - timestamp
     - Sample count of the chunk's first sample
   * - 95:88
     - log2n
     - log2 of the stream's FFT length
   * - 103:96
     - chunk
     - Chunk index within the frame
   * - 119:104
     - beam epoch
     - Epoch of the beam's settings for the timestamp
   * - 135:120
     - stream epoch
     - Epoch of the stream's settings for the timestamp
   * - 143:136
     - contributors
     - Antennas summed so far
   * - 151:144
     - flags
     - As in the output header
   * - 159:152
     - hops
     - Hops taken
   * - 479:160
     - reserved
     - Zero
   * - 511:480
     - crc
     - CRC-32 over bits 479:0 of the header and all payload flits

A node combines an upstream packet only when both its beam epoch and its stream
epoch match the local settings for that timestamp. A stream arm that reaches one
node and is refused at another therefore cannot mix two pointings in one sum.

The CRC is the IEEE 802.3 CRC-32 (polynomial 0x04C11DB7, reflected, initial
value 0xFFFFFFFF, final inversion). It is computed over the header's 480 low bits
and then each payload flit's 512 bits, every word taken from bit 0 upward.

Resets
------

Both resets are asserted asynchronously and released through synchronizers.
Number the rising edges of the ingest clock that sample both resets high (after
their synchronizers) as R1, R2 and so on, and the later edges that see the RAM
clear finished (LOCK bit 1) as E1, E2 and E3. TREADY is high from the cycle after
E3, so after an ingest reset alone the first transfer is at R6. The ingest reset
is released through a two-stage synchronizer, so R1 is the third edge that
samples rst_ingest_ni high at the port, and an ingest reset alone gives its
first transfer at the eighth. The RAM clear
after a core reset takes one cycle per word of the deepest RAM.

.. list-table::
   :header-rows: 1

   * - Reset
     - What it does
   * - Core alone
     - Every core register and the time base are reset, every RAM is cleared,
       TREADY goes low, TVALID and the ring outputs go low, and APB accesses
       wait. The ingest FIFO is flushed from both sides. After release the
       ingest relocks on the first packet that starts after the rule in the
       ingest section allows it.
   * - Ingest alone
     - TREADY goes low and the FIFO is flushed from both sides. The core keeps
       its time base and its settings and fills every slot with flagged zeros
       while locked, so frames stay aligned. After release the ingest takes
       beats whose counts still fall in the lock window.

Registers
---------

The control port is an APB4 slave on the core clock with 32-bit registers at
word-aligned byte addresses. The register tables below and the C header
``sw/ebc_regs.h`` are both generated from one register description by
``scripts/gen_regs.py``. Bits that a table does not name are reserved. They
read as 0 and writes to them are ignored.

Transfers
~~~~~~~~~

Every transfer has one wait state. PREADY is low in the first access cycle and
high in the second, so a register transfer takes three cycles including the
setup phase. You can start the next setup phase in the cycle after PREADY is
high, and no idle cycle is needed between transfers. PPROT is ignored, and
PSTRB is ignored on reads. A few transfers wait longer, as the table below
gives.

.. list-table::
   :header-rows: 1

   * - Transfer
     - PREADY is held low until
   * - TBL_DATA write
     - the write buffer has room (it holds 4 writes)
   * - TBL_DATA read
     - every earlier table write has been answered, and then the table answers
       the read
   * - ARM_CMD write
     - no check is running and the write buffer is empty
   * - ARM_RESULT read, RELOCK write
     - no check is running

The access types behave as follows:

* RO registers ignore writes and answer OKAY.
* RW registers read back what was written, limited to their fields.
* WO registers read as 0.
* W1C bits are cleared by writing 1 to them.
* RC registers are read only, and a write of any value clears them.

First access after reset
~~~~~~~~~~~~~~~~~~~~~~~~

The core reset is released through a two-stage synchronizer, so the control
block leaves reset on the second rising edge of ``clk_core_i`` after
``rst_core_ni`` rises. A transfer may start at any time after ``rst_core_ni``
rises. If its setup phase falls in the two synchronizer cycles, the control
block takes it up when it leaves reset and holds PREADY low until then, so a
setup phase in the first cycle after ``rst_core_ni`` rises completes with
PREADY high in the fifth cycle at the latest. Registers do not wait for the
RAMs to clear.

TBL_DATA transfers and ARM_CMD writes are different. They hold PREADY low
until every RAM has finished its clear after reset (LOCK.ram_ready). A write
with a strobe low and an address that is not mapped are answered at once.
Every other check is made when the wait ends.

A core reset clears every arm, pending or draining, and every bank returns to
its reset value with bank 0 active. Nothing of an arm survives it.

Error responses
~~~~~~~~~~~~~~~

A transfer that returns PSLVERR changes nothing, except the TBL_DATA read with
a double-bit error noted in the table. An arm that is refused does not return
PSLVERR. Its reason is given in ARM_RESULT.

.. list-table::
   :header-rows: 1

   * - Case
     - Transfer
   * - Address not in the register map, or not word aligned. This includes the
       stream windows of streams at or above NumStreams, and the beam windows
       and the ring counters when BeamEnable is clear.
     - read or write
   * - Any PSTRB bit low
     - write
   * - INGEST_CFG.playout below 2 or above 48
     - write
   * - RELOCK.relock set while it is refused (see Relock)
     - write
   * - ARM_CMD with both arm and cancel set
     - write
   * - Any register of the active bank of a stream or beam
     - write
   * - A register of the shadow bank of a target that is locked (see Locks)
     - write
   * - CTRL.log2n below 8 or above MaxLog2N
     - write
   * - Beam LAUNCH_DELAY or DEADLINE above the delay limit of the build (ring
       specification, Limits)
     - write
   * - TBL_DATA with TBL_SEL.table 3 to 15. The beam table (3) is not built in
       this release.
     - read or write
   * - TBL_DATA with TBL_INDEX at or above the table size (7 Nmax / 8 gain
       entries per bank, 24,576 resampler coefficients, 8 Nmax prototype
       entries)
     - read or write
   * - TBL_DATA with an empty stream mask, or a mask bit at or above NumStreams
     - read or write
   * - TBL_DATA to the resampler coefficients or the prototype of a selected
       stream that is running or has an arm in check, pending or draining
     - write
   * - TBL_DATA to a locked gain bank of a selected stream (see Locks)
     - write
   * - TBL_DATA read that no unit answers within 64 cycles. PRDATA is 0 and
       TBL_INDEX does not step.
     - read
   * - TBL_DATA read that hits a double-bit error. PRDATA still carries the
       word and TBL_INDEX still steps.
     - read

Banks and arms
~~~~~~~~~~~~~~

Every run-time setting belongs to a target, which is one of the streams or one
of the ten beams. A target has two banks of registers. One is active and is
used by the datapath, the other is the shadow that you write. ACTIVE_BANKS and
STREAM_STATUS.active_bank tell you which is which. Bank 0 is active after
reset. The active bank can never be written, and a write to it returns
PSLVERR. Both banks can always be read.

A change takes effect through an arm. You write the new settings into the
shadow banks of the targets, give every target of one arm the same epoch,
write the targets to ARM_TARGETS and the landing count C to ARM_COUNT_LO and
ARM_COUNT_HI, and write 1 to ARM_CMD.arm. The commit engine checks the arm
and writes the result to ARM_RESULT. A read of ARM_RESULT waits for a running
check, so the read that follows the ARM_CMD write returns this arm's result.

If the arm is accepted, every unit uses the shadow bank for data with counts
at or above C and the active bank for data below C. The arm is pending while
T is below C and draining from the cycle in which T reaches C. When T reaches
C + 8 Nmax (65,536 in the default build) the landing has left every unit,
including the ring's deadline, and the arm is released. The shadow bank
becomes the active bank, and the old active bank is overwritten with a copy of
the new active bank in which CTRL.model_load is clear. The copy takes one
cycle. The release sets STATUS.arm_landed.

.. list-table::
   :header-rows: 1

   * - Event
     - First cycle in which it shows
   * - ARM_PENDING clears and ARM_DRAINING sets
     - k + 4, where k is the first cycle in which T >= C
   * - Release: ARM_DRAINING clears, ACTIVE_BANKS flips, the released bank
       holds the copy, STATUS.arm_landed is set
     - k + 4, where k is the first cycle in which T >= C + 8 Nmax

The copy is written at the end of cycle k + 3 of the release, and the target
is still locked in that cycle.

Because the copy keeps every setting, you only write what changes before the
next arm, and a later arm never reverts a setting. Only a segment that you
write with CTRL.model_load set restarts the delay and phase model, so an arm
that changes only a gain, a length or an epoch leaves the model continuous.
The gain tables are not copied. A stream bank selects its gain table bank with
CTRL.gain_bank, and the copy keeps that bit, so both register banks use the
same gain table bank after a release. To change gains, write the other gain
table bank and arm a shadow bank whose gain_bank selects it.

The ARM_CMD transfer is committed in the cycle before its PREADY rises, and
T in the rules below is the time base in that cycle. The check decides four
cycles later. From the fifth cycle after the commit, ARM_RESULT holds the
result and an accepted arm shows in ARM_PENDING and in the settings that the
units see. The arm is refused when any of these holds, and ARM_RESULT.reason
gives the lowest code that applies:

#. The time base is not locked.
#. ARM_TARGETS is empty, or names a stream at or above NumStreams, or a beam
   when BeamEnable is clear.
#. C is at or before T + 1,024 (the guard).
#. A named target already has an arm pending or draining.
#. C equals the count of another pending arm.
#. A beam is named and C is not a multiple of 8,192.
#. C is not a multiple of 512 and of the frame length of every named stream,
   both at the length of its active bank and at the length of its shadow bank.

A beam spans every stream, and only a multiple of 8,192 is a frame boundary at
every length. So a later arm that changes a stream's length can never move a
pending beam arm off a frame boundary. A refused arm changes nothing, sets
STATUS.arm_reject and its reason code, and its targets are unlocked again when
the check ends.

A cancel removes a pending arm. You write the arm's count to ARM_COUNT and 1
to ARM_CMD.cancel. ARM_TARGETS is not used. A cancel is refused only as
``NO_ARM`` or ``TOO_LATE``: with reason ``NO_ARM`` when no arm is pending or
draining at that count, and with reason ``TOO_LATE`` when C is at or before
T + 256, because the landing may already have reached a unit. A cancel that is accepted returns every target of that
arm to idle, and the shadow banks keep what you wrote. A refused cancel sets
STATUS.arm_reject. ARM_RESULT.cancel is set for the result of a cancel.

Locks
~~~~~

A target is locked from the cycle after its ARM_CMD transfer is committed
until the check refuses the arm, the arm is cancelled, or the release has
made its copy. While a stream is locked, these writes return PSLVERR:

* any register of its shadow bank,
* the gain table bank selected by its shadow bank's gain_bank,
* its resampler coefficients and prototype.

While a beam is locked, every register of its shadow bank returns PSLVERR.
Without the lock, a write made after the check could land a length that the
check never saw, or reach two units that meet count C thousands of samples
apart with different values. A gain table write to the bank selected by the
active bank returns PSLVERR while the stream is running or locked.

Stream start and stop
~~~~~~~~~~~~~~~~~~~~~

A stream starts and stops by an arm that changes CTRL.enable. The enable bit
switches at C like every other setting. To start stream s after reset:

#. Load the gain table bank that you select in CTRL.gain_bank, the resampler
   coefficients and the prototype while the stream is stopped.
#. Write the shadow bank, which is bank 1 after reset: EPOCH, FFT_SCALE, the
   delay and phase differences, and CTRL with enable, log2n and model_load
   set.
#. Write ARM_TARGETS with bit s, ARM_COUNT with a count C that is a multiple
   of 8,192 and later than T + 1,024, and 1 to ARM_CMD.arm. The stream is
   stopped, but the rule of both lengths still applies, and bank 0 holds
   log2n = MaxLog2N after reset.
#. Read ARM_RESULT and check that the reason is 0.

The stream starts at C. After the release (STATUS.arm_landed, or
STREAM_STATUS.arm_draining clear) the shadow bank is a copy of the running
settings with model_load clear. To stop the stream, write CTRL of the shadow
bank with enable clear and arm it. Streams named in one arm start or stop
together at C.

STREAM_STATUS shows the state of the switch. Bit 3 is the active bank, which
changes at every release, so mask it when you compare.

.. list-table::
   :header-rows: 1

   * - State
     - STREAM_STATUS bits 2:0
     - Bits 5:4
   * - Stopped, no arm
     - 0x0
     - 0
   * - Start pending or draining
     - 0x2
     - 1 while pending, 2 while draining
   * - Running, no arm
     - 0x1
     - 0
   * - Stop pending or draining
     - 0x5
     - 1 while pending, 2 while draining
   * - Running or stopped with another arm
     - 0x1 or 0x0
     - 1 while pending, 2 while draining

A stream is running while its active bank has enable set. A start or stop
shows as pending from the check until the release.

Relock
~~~~~~

A relock moves T. A write of 1 to RELOCK.relock is refused with PSLVERR while
any of these holds:

* a stream is running,
* an arm would change a stream's enable,
* an arm has C at or before T + 256, where T is the time base four cycles
  before the RELOCK write is committed. This covers every draining arm.

An accepted relock gives a one-cycle relock pulse to the ingest and cancels
every pending arm (a beam arm, or a stream arm that keeps the stream
stopped). The arms are gone from the second cycle after the RELOCK write is
committed. When the relock cancels at least one arm, ARM_RESULT reads reason
``RELOCK`` with cancel set, and STATUS.arm_reject is set.

Table window
~~~~~~~~~~~~

You reach the tables through TBL_SEL, TBL_INDEX and TBL_DATA. Each TBL_DATA
access becomes one table transfer per selected stream. A write goes to every
stream in the mask, one stream after the other from the lowest. A read uses
the lowest stream in the mask. TBL_INDEX steps by one after every TBL_DATA
access that is accepted, and wraps at 16 bits. It does not step after an
access that was refused.

Table writes are posted. An accepted TBL_DATA write enters a buffer of four
writes and completes at once, so a table loads at about one APB transfer per
word. The buffer sends its writes in order. A table read waits until the
buffer is empty, so it always returns what was written before it. A table
transfer that no unit answers within 64 cycles is ended. A posted write that
ends this way is dropped and sets STATUS.table_timeout.

.. list-table::
   :header-rows: 1

   * - Table
     - TBL_INDEX
     - TBL_DATA
     - Written
   * - 0, gain
     - kept channel c, in the bank TBL_SEL.bank
     - imaginary part in bits 31:16, real part in bits 15:0
     - outside its locks
   * - 1, resampler coefficients
     - 24 p + i for tap i of phase p (1,024 phases of 24 taps)
     - bits 15:0, signed, sign-extended on reads
     - only while every selected stream is stopped with no arm
   * - 2, prototype
     - k Nmax + j for coefficient P[k][j]
     - bits 17:0, sign-extended on reads
     - only while every selected stream is stopped with no arm

Every table can be read at any time.

Every table is cleared to zero at reset. The resampler coefficients have no
built-in default, so you must load all 1,024 phases of a stream before you
start it. A stream started with a cleared table outputs zeros. The default
table is given in the resampler document.

A write to the resampler coefficients reads the phase word, replaces one tap
and writes the word back. If the word holds a double-bit error, the write is
still accepted. It stores the new tap with a fresh code, and the other 23
taps keep the values that the decoder returned, so you repair such a phase by
rewriting all 24 of its taps.

Status, interrupt and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

STATUS bits are sticky. ``irq_o`` is a register that is high while any STATUS
bit with its IRQ_MASK bit set is 1. It follows STATUS by one cycle. The STATUS
bits of several streams or RAM groups share one bit, so events that arrive
together set it once.

Every counter of the register map (the registers named CNT\_) follows one
rule. A counter is 32 bits wide and is 0 after a core reset. It adds one in
each cycle in which its event reaches it, and it stops at 0xFFFFFFFF until it
is cleared. A read returns the count of the cycle before PREADY is high and
changes nothing. A write of any value clears the counter at the clock edge at
which PREADY goes high. An event that reaches the counter in the cycle before
that edge is kept, as the table below gives. A write to any other address
clears no counter. TX_FLITS and CYCLES of one link are the only pair. A write
to either clears both, so that their ratio is the load of the link since that
write.

Where a register write and a hardware event meet in one cycle, the outcome is
fixed:

.. list-table::
   :header-rows: 1

   * - Same cycle
     - Outcome
   * - W1C of a STATUS bit and its event
     - The bit stays set
   * - Write to a counter and its event
     - The counter reads 1
   * - Write to TX_FLITS or CYCLES and a flit
     - TX_FLITS reads 1, CYCLES reads 1
   * - Write to ECC_CAPTURE and a double-bit error
     - The new error is captured
   * - Double-bit errors in several RAM groups
     - The lowest group is captured
   * - Double-bit errors in several RAMs of one group
     - The lowest instance is captured
   * - TIME_LO read
     - TIME_HI latches T bits 63:32 from the same cycle as the TIME_LO data

Counted events
^^^^^^^^^^^^^^

Every event that this specification or a unit document counts has a counter:

.. list-table::
   :header-rows: 1

   * - Event
     - Counter
     - Per
   * - Slot filled with a flagged zero
     - CNT_FILLED, CNT_STREAM_FILLED
     - node, running stream
   * - Stale beat dropped
     - CNT_STALE, CNT_STREAM_STALE
     - node, running stream
   * - Beat dropped outside the lock window, on either side of the FIFO
     - CNT_OUT_OF_WINDOW, CNT_STREAM_OUT_OF_WINDOW
     - node, running stream
   * - Ingest FIFO full with TVALID high
     - CNT_INGEST_OVERFLOW
     - node
   * - Loss of lock
     - CNT_LOSS_OF_LOCK
     - node
   * - Arm or cancel refused, relock that cancelled arms
     - CNT_ARM_REJECT
     - node
   * - Resampler output with a clamped delay
     - CNT_CLAMP
     - stream
   * - Delay jump
     - CNT_JUMP
     - stream
   * - FFT frame that overflowed
     - CNT_FFT_OVERFLOW
     - stream
   * - Requantizer saturation
     - CNT_REQUANT_SAT
     - stream
   * - Antenna packet dropped at the output
     - CNT_OUT_DROP
     - stream
   * - Spectrometer integration ended, dump packet dropped
     - CNT_SPEC_DUMP, CNT_SPEC_DROP
     - stream
   * - Beam row blanked (skew-buffer double-bit error or tag miss), tag miss,
       saturated beam row
     - CNT_BLANK, CNT_TAG_MISS, CNT_BEAM_SAT
     - stream, both ring directions together
   * - Ring packet dropped, by cause (CRC, late, early, mismatch, hop limit,
       receive queue full)
     - CNT_LINK_DROP\_
     - link input
   * - Skip packet sent, packet generated, valid flit sent, core cycle
     - CNT_LINK_SKIP_SENT, CNT_LINK_GENERATED, CNT_LINK_TX_FLITS,
       CNT_LINK_CYCLES
     - link output
   * - Tail beam packet dropped at the output
     - CNT_LINK_BEAM_OUT_DROP
     - link
   * - Beam row blanked, tag miss
     - CNT_LINK_BLANK, CNT_LINK_TAG_MISS
     - link output of the engine that read the row
   * - Corrected single-bit error, detected double-bit error
     - CNT_SEC, CNT_DED
     - RAM group

A stream runs at count T when its settings that hold count T (the active bank,
or the shadow bank once a pending arm's count C is at or below T) have enable
set. A fill is counted for the stream if it runs at the count of the filled
slot. A stale or out-of-window drop is counted for every stream that runs at
the value of T in the cycle in which CNT_STALE or CNT_OUT_OF_WINDOW counts it.
The node counters count whether or not any stream runs, so they also cover the
lock after a relock, when every stream is stopped. An ingest event reaches the
stream ingest counters two cycles after it reaches the node counters, and the
clearing rule above applies to the cycle in which it reaches each counter.

The transmit queues cannot overflow (see the ring document), so they have no
drop counter. A double-bit error read from a transmit queue does not hold back
its packet. The packet is sent whole with a CRC that fails, so the next node
drops it and counts a CRC drop, and the ring document (Transmit queue) gives
which counters move on each node.

A counter adds at most one per cycle. Where several sources share one counter
(the RAMs of the four streams in one RAM group, both ring directions for one
stream, two drops of one stream at the output), events that meet in one cycle
are passed on in later cycles, so the count is exact and can lag by a few
cycles. A RAM group holds at most 15 such events of each kind (SEC and DED),
and events beyond that are lost. Errors that one unit merges internally (the
taps of the polyphase front end, the FFT stages) count once per cycle.

ECC_CAPTURE holds the last double-bit error that reached it, with its RAM
group, its instance and its word address. The instance tells apart the RAMs of
one group, as the RAM group table below gives: the stream for the per-stream
RAMs, the link for the RAMs of the ring, and 0 for the output FIFO. The three
RAMs of one ring engine in group 9 share an instance, so the address names the
RAM in bits 19:16 (0 receive queue, 1 staging buffer, 2 transmit queue) and
gives the word in bits 15:0, as the ring document details. A
double-bit error in a later cycle replaces the capture, and a write clears it.
When several RAMs of one group fail in one cycle, the errors reach ECC_CAPTURE
in consecutive cycles, each with the address and instance of the lowest of
them, so the lowest instance is kept.

.. include:: registers.inc.rst

Shared tables and banks
~~~~~~~~~~~~~~~~~~~~~~~

Software and the datapath meet on the tables and the settings banks, and
arms meet each other. The outcome is fixed in every case:

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A TBL_DATA access and the datapath on one RAM
     - The datapath has priority. The table transfer waits for a free RAM
       cycle, which comes within a few cycles.
   * - A bank write committed in the four cycles after an ARM_CMD that names
       the target, or in cycle k + 3 of the release
     - PSLVERR, because the target is locked in all of these cycles, also
       when the check then refuses the arm. A write to another target's
       shadow bank in those cycles is accepted.
   * - A posted gain table write and an arm that locks its bank
     - The ARM_CMD write waits until the buffer is empty, so the table write
       lands before the check starts.
   * - Two arms at one count
     - The second is refused with ``DUPLICATE``
   * - Two arms that name one target
     - The second is refused with ``BUSY`` until the first is released
   * - A stream length arm and a pending beam arm
     - Independent. The beam arm stays on a multiple of 8,192, which is a
       frame boundary at every length.
   * - A cancel and its own landing
     - Refused with ``TOO_LATE`` once C is at or before T + 256
   * - A relock and pending arms
     - The pending arms are cancelled, see Relock
   * - A core reset and pending or draining arms
     - Every arm is gone and bank 0 is active
   * - A broadcast table write
     - Goes to the selected streams one after another, lowest first
   * - A table write or a datapath write and a scrub write-back of one word
     - The scrub write-back is dropped when the other write commits after
       the scrub read, so the word holds the written value. The scrubber
       document gives the exact window.
   * - A TBL_DATA access or the datapath and the scrubber on one RAM
     - The access goes first. The scrubber waits for a free cycle.
