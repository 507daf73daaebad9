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
     - Sample count of the chunk's first sample, a multiple of 512
   * - 111:96
     - epoch
     - Epoch of the stream's settings for the chunk
   * - 127:112
     - node
     - Node identifier register
   * - 135:128
     - chunk
     - Chunk index within the frame, 0 at N = 256
   * - 143:136
     - flags
     - bit 0 refill, 1 fill, 2 delay, 3 overflow, 4 RAM error
   * - 151:144
     - contributors
     - Contributing antennas of a beam chunk, else 0
   * - 159:152
     - payload beats
     - Number of payload beats that follow
   * - 191:160
     - frames
     - Frames accumulated in a spectrometer dump, else 0
   * - 511:192
     - reserved
     - Zero

An antenna chunk has 14 payload beats in 8+8 and 7 in 4+4. The payload layout
is given in the architecture document.

Ring links
----------

The ring transport is not built yet, so every ring output is held at zero and
every ring input is ignored. The link format below is fixed so that the
testbench and the package agree on it.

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
E3, so after an ingest reset alone the first transfer is at R6. The RAM clear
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
high, and no idle cycle is needed between transfers. A TBL_DATA transfer keeps
PREADY low until the table answers. PPROT is ignored, and PSTRB is ignored on
reads.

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

TBL_DATA transfers and writes to a stream's CTRL register are different. They
hold PREADY low until every RAM has finished its clear after reset
(LOCK.ram_ready). A write with a strobe low and an address that is not mapped
are answered at once. Every other check is made when the wait ends.

Error responses
~~~~~~~~~~~~~~~

A transfer that returns PSLVERR changes nothing, except the TBL_DATA read with
a double-bit error noted in the table.

.. list-table::
   :header-rows: 1

   * - Case
     - Transfer
   * - Address not in the register map, or not word aligned. This includes the
       stream windows of streams at or above NumStreams and the beam windows
       when BeamEnable is clear.
     - read or write
   * - Any PSTRB bit low
     - write
   * - INGEST_CFG.playout above 48
     - write
   * - RELOCK.relock set while any stream is enabled, running or has a change
       pending
     - write
   * - CTRL.log2n other than MaxLog2N, in either bank
     - write
   * - A register of the active bank of a stream that is enabled, running or
       has a change pending, unless the write is a stop
     - write
   * - A start or a stop while the time base is not locked
     - write
   * - TBL_DATA with TBL_SEL.table other than 0 (gain) or 2 (prototype).
       Tables 1 and 3 are not built in this release.
     - read or write
   * - TBL_DATA with TBL_INDEX at or above the table size (7 Nmax / 8 gain
       entries per bank, 8 Nmax prototype entries)
     - read or write
   * - TBL_DATA with an empty stream mask, or a mask bit at or above NumStreams
     - read or write
   * - TBL_DATA to the prototype of a selected stream that is enabled, running
       or has a change pending
     - write
   * - TBL_DATA to the gain bank that is active for a selected stream that is
       enabled, running or has a change pending
     - write
   * - TBL_DATA read that hits a double-bit error. PRDATA still carries the
       word and TBL_INDEX still steps.
     - read

Stream start and stop
~~~~~~~~~~~~~~~~~~~~~

Bank 0 of every stream is active, and the commit engine that switches banks
is not built yet. Until it is, you write the active bank of a stopped stream
and then start the stream with a CTRL write that sets enable. A start is
accepted only when the stream is stopped with nothing pending and the time
base is locked. The stream then starts at count S, the first multiple of
8,192 that is at or above T + 1,024. T is the time base in the cycle before
PREADY rises.

A stop is a CTRL write to the active bank that clears enable and leaves every
other CTRL field unchanged. It is accepted only when the stream is running
with nothing pending and the time base is locked. It stops the stream at S,
computed the same way.

Count S is the first count that every unit processes with the new enable.
The change stays pending until it has left every unit, which is when T reaches
S + 8 Nmax (65,536 in the default build). STREAM_STATUS stops showing it as pending two cycles after the
first cycle in which T is at or above S + 8 Nmax (65,536 in the default build).

While a stream is enabled, running or pending, every other write to its active
bank returns PSLVERR. Writes to the other bank are always accepted, and in this
release they are only stored. Run-time FFT lengths come with the commit
engine, so CTRL.log2n must be MaxLog2N for now. FFT_SCALE resets to 0x1FFF,
which halves the output of every stage.

Beam banks are stored in the same way, with bank 0 active. No unit uses them
yet, and writes to either bank are always accepted.

STREAM_STATUS shows the state of the switch:

.. list-table::
   :header-rows: 1

   * - State
     - STREAM_STATUS
   * - Stopped
     - 0x0
   * - Start pending
     - 0x2
   * - Running
     - 0x1
   * - Stop pending
     - 0x5

A relock moves T. It is refused while any stream is enabled, running or
pending, and an accepted write of 1 to RELOCK gives a one-cycle relock pulse to
the ingest.

Table window
~~~~~~~~~~~~

You reach the gain and prototype tables through TBL_SEL, TBL_INDEX and
TBL_DATA. Each TBL_DATA access becomes one table transfer per selected stream.
A write goes to every stream in the mask, one stream after the other from the
lowest. A read uses the lowest stream in the mask. TBL_INDEX steps by one
after every TBL_DATA access that reached the tables, and wraps at 16 bits. It
does not step after an access that was refused.

.. list-table::
   :header-rows: 1

   * - Table
     - TBL_INDEX
     - TBL_DATA
   * - 0, gain
     - kept channel c, in the bank TBL_SEL.bank
     - imaginary part in bits 31:16, real part in bits 15:0
   * - 2, prototype
     - k Nmax + j for coefficient P[k][j]
     - bits 17:0, sign-extended on reads

Status, interrupt and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

STATUS bits are sticky. ``irq_o`` is a register that is high while any STATUS
bit with its IRQ_MASK bit set is 1. It follows STATUS by one cycle. Every
counter saturates at 0xFFFFFFFF and adds at most one per cycle. The STATUS
bits of several streams or RAM groups share one bit, so events that arrive
together set it once.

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
   * - Write to ECC_CAPTURE and a double-bit error
     - The new error is captured
   * - Double-bit errors in several RAM groups
     - The lowest group is captured
   * - TIME_LO read
     - TIME_HI latches T bits 63:32 from the same cycle as the TIME_LO data

.. include:: registers.inc.rst

Shared tables and banks
~~~~~~~~~~~~~~~~~~~~~~~

Software and the datapath meet on the tables and the settings banks. The
outcome is fixed in every case:

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A TBL_DATA access and the datapath on one RAM
     - The datapath has priority. The access waits for a free RAM cycle, which
       comes within a few cycles, and PREADY stays low meanwhile.
   * - A write to the prototype of a stream that is enabled, running or has a
       change pending
     - PSLVERR, nothing is written
   * - A write to the gain bank that is active for a stream that is enabled,
       running or pending
     - PSLVERR, nothing is written. The other gain bank can be written.
   * - A write to a register of the active bank of such a stream
     - PSLVERR, except the CTRL write that only clears the enable bit (a stop)
   * - A write to the shadow bank
     - Accepted. It takes effect when the commit engine lands it.
   * - A start or stop while another change of the same stream is pending
     - PSLVERR. Changes of different streams are independent.
   * - Starts of several streams written before the same start count
     - The streams start together at that count
   * - A relock while any stream is enabled, running or pending
     - PSLVERR, no relock
   * - A broadcast table write
     - Goes to the selected streams one after another, lowest first

The commit engine, the background scrubber and the arms are not built yet. Their
rules (two arms at one count, an arm racing its own landing, a scrubber write
after a software write) are given in the architecture document under "Arms and
landings" and will be added here with those units.
