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
