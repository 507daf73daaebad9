Output packetizer
=================

``ebc_packetizer`` turns the channels of every stream into antenna packets, and
the units that the tail engines finish into beam packets, on the 512-bit output
AXI4-Stream. Each stream assembles its own chunk into beats.
When a chunk begins, space for its whole packet is reserved in the output FIFO,
and the beats are written straight into that space as they fill. The header is
written last, once the chunk's flags are known. Packets then leave whole, one
after another, so they never interleave. The header layout is the one of the
interface specification (Output stream), and the payload layout is the one of
the architecture document (Output packetizer).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - Core clock and asynchronous active-low reset
   * - ``time_i``
     - in
     - ``timebase_t``
     - Time base, used to rebuild the header timestamp
   * - ``node_id_i``
     - in
     - 16 bits
     - Node identifier for the header
   * - ``chan_valid_i``, ``chan_i``
     - in
     - one per stream, ``chan_t``
     - Channels from the channel stages
   * - ``tail_i``
     - in
     - one per engine, ``tail_flit_t``
     - Finished units of tail beams, index 0 from the eastward engine
   * - ``spec_valid_i``, ``spec_i``
     - in
     - one per stream, ``spec_out_t``
     - Dumped words of the spectrometer with their header fields
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``, ``m_axis_tdata_o``,
       ``m_axis_tlast_o``
     - out, in, out, out
     - 1, 1, 512, 1
     - Output AXI4-Stream
   * - ``inject_i``
     - in
     - ``ecc_inject_t``
     - Error injection for RAM group ``RamOutFifo``
   * - ``init_done_o``
     - out
     - logic
     - The FIFO RAM has been cleared after reset
   * - ``ecc_o``
     - out
     - ``ecc_event_t``
     - Corrected or detected error on a FIFO read
   * - ``drop_o``
     - out
     - one per stream
     - Pulse for each dropped packet of that stream
   * - ``beam_drop_o``
     - out
     - one per engine
     - Pulse for each dropped beam packet of that engine
   * - ``spec_drop_o``
     - out
     - one per stream
     - Pulse for each dropped dump packet of that stream

The parameters are ``NumStreams``, ``MaxLog2N``, ``SkewRows`` and
``SpectrometerEnable``, which builds the dump region. ``MaxLog2N`` must match
the channel stages, because the timestamp is rebuilt from the latency that it
implies. ``MaxLog2N`` and ``SkewRows`` must match the ring, because they set
the size of the beam region (see Beam packets).

Assembly
--------

The channels are registered at the port, and a stream opens a packet on a
channel with ``chunk_first`` and takes the format, length, epoch and chunk
index from it. Channels are shifted into a 512-bit
register from the top, so after 32 channels (8+8) or 64 channels (4+4) channel
0 of the beat sits in the lowest bits. A full beat moves to a holding register
that waits for the FIFO write port, and the register starts on the next beat.
The flags of all 448 channels are ORed into the header flags. The packet closes
on the channel with ``chunk_last``, which is also the last channel of the last
beat.

Space is reserved two to ``NumStreams`` + 1 cycles after ``chunk_first``, one stream
per cycle with the lowest stream number first. A reservation needs 15 free beats
(8+8) or 8 (4+4) and a free entry in an order queue of 2 x ``NumStreams``
packets. Without them the whole chunk is dropped and counted, and the stream
waits for the next ``chunk_first``.

Header
------

The header is built in two cycles and written to the first reserved beat. Its
timestamp is rebuilt from the 13-bit chunk index with

.. code-block:: text

   ref       = T - InputLatency - 512 + 4096
   timestamp = ref - ((ref - chunk_index) mod 8192)

where ``InputLatency`` is 144 + 2 Nmax, the estimate that the channel stage
also uses. The header is written a few cycles after the chunk's last channel,
so the real latency may differ from the estimate by about 3,500 samples either
way. The chunk field is ``chunk_index[12:9]`` limited to the chunks of one
frame, which gives 0 for N of 512 or less.

Beam packets
------------

Each engine delivers a unit on ``tail_i`` as a ring packet, a header flit with
``sop`` and 32 payload flits of 14 partial sums, or the header alone for a skip
unit. It can deliver one flit in every cycle, and both engines can do so in the
same cycle. Each engine has its own assembly path. The header flit becomes the
output header at once: kind 1, the format of ``tail_i.fmt``, the stream, beam,
log2n, timestamp and chunk of the ring header, the beam epoch in the epoch
field, the stream epoch in bits 207:192, the ring flags, the contributor count
and the node identifier. Every partial sum is requantized by the beam's format
and placed in kept-channel order, as in an antenna packet:

.. code-block:: text

   c8 = sat8(rnd(sum, 10))
   c4 = sat4(rnd(sum, 14))

A row of 14 channels does not fill a beat, so the rows are packed into a
register and a beat leaves at every 32 channels (8+8) or 64 channels (4+4).
The header and the beats pass through a queue of six entries per engine.

Each engine owns one bank of the beam region, with its own reservation and
its own write port, so an entry leaves the queue in the cycle it reaches the
head and neither engine ever waits for the other. A header reserves 15 beats
(8+8) or 8 beats (4+4) and is written to the first of them in the same cycle,
and the payload beats follow into the rest. A skip unit is sent as its header
alone, with payload beats 0, and reserves one beat. Both engines can
therefore deliver a skip header in every cycle at the same time, and a data
unit at the rate of the ring's row path (one per 33 cycles per engine).

A row with the lost mark (bit 504 of the flit, ``TailRowLostBit``) arrives as
zeros and is placed as zeros. The header of its packet is already in the
bank by then, so the packet keeps one RAM error bit beside its size, and flag
bit 4 is set in the header as the reader takes it out of the RAM.

Packets of one engine leave in the order in which that engine delivered them.
When both banks have a finished packet, the reader takes the engines in turn,
and the order between the engines is otherwise free.

A bank holds P packets that wait for the reader and 2P beats, where P is the
receive queue depth of the build (``rx_queue_depth`` in ``ebc_ring_pkg``, see
the ring specification, Limits). P is 128 in the default build and 64 in the
reduced build and the four-node test build, so a bank has 256 or 128 beats.

The bank is sized for the largest burst that a tail engine can hand over
without backpressure. The engine delivers a packet for each decision that
sends a unit, and the packets that it decides in one run have waited in its
receive queue, which holds at most P. Skip headers of such a run come at up
to one per cycle and data units at most one per 33 cycles, the rate of the
row path. The worst case is P packets in one run while the antenna region and
the other engine keep the reader busy, and the bank takes it even when none
of it is read during the run. The beats of a burst are one per skip header
and 15 per data unit in 8+8, so 2P beats hold P packets of which one in
sixteen is a data unit. A run of skip headers on both engines at once fills
the banks by about one header per cycle, and faster while antenna packets are
being read (see the table under Output FIFO).

A catch-up at the tail itself adds skip headers that have not waited in the
receive queue, one per lost unit every 6 cycles while its packet holds the
head of the queue. The bank holds those only as far as the reader keeps up
with them.

A beam packet is dropped whole and counted on ``beam_drop_o`` in these cases:

* its header finds more than three entries in the engine's queue, or the
  queue full for a skip header, which cannot happen while the bank takes an
  entry in every cycle,
* its reservation finds too little space in its engine's bank, or P packets
  of that engine already waiting there,
* it is cut short by the next header, in which case that header is dropped too.

A cut packet keeps its place in the order of its bank and is skipped by the
reader like a void antenna packet.

Dump packets
------------

Each stream delivers its dump words on ``spec_i`` at up to one word per two
cycles, with ``chunk_first`` on the first word of a packet and ``chunk_last``
on its 448th (224th at N = 256). Words are shifted into a 512-bit register
from the top, so a beat holds 8 words with the first in the lowest bits. A
packet reserves 57 beats (29 at N = 256) on its first word, in a region of its
own with ``ebc_packetizer_spectrum``, and its beats are written as they fill.
The header is built from the fields on the words, with flag bit 4 set when any
word of the packet is incomplete, and is written after the last beat. A packet
that finds too little space or a full order queue of 2 x ``NumStreams``
packets is dropped whole and counted on ``spec_drop_o``, and the stream waits
for the next first word. A packet is closed as void on the rules of a broken
antenna chunk, with 224 or 448 words in place of 448 channels.

Output FIFO
-----------

The FIFO is an ``ebc_ram_1r1w`` of 256 words of 512 bits (523 stored bits with
SECDED). Beam packets use two more ``ebc_ram_1r1w`` of 2P words, one bank
per engine, each with its own write port and pointers, so they never hold up
an antenna reservation.
Dump packets use a third ``ebc_ram_1r1w`` of 128 x ``NumStreams`` words
(512 in the default build), which holds two dump packets of every stream.
The antenna and dump regions are both built by ``ebc_packetizer_region``, which
holds a region's assembly registers, reservations, packet order, write port and
RAM. The antenna header reaches its write port two cycles after the packet is
offered, and a dump header in the same cycle. The pointers and the space check
of every region and bank are kept by ``ebc_packetizer_space``.
A region decides from its own registers and the incoming channel whether the
channel starts, joins, closes or aborts a packet (``ebc_packetizer_decide``).
The parent needs the same decision in the same cycle for its header fields, so
it repeats it from the region's registered status (open, granted, word count,
age limit and refusal) and never takes it from the region's outputs. A region
latches the size of a packet as the packet starts, and the space check uses
that copy, so no region output depends on a region input in the same cycle.
Reservations advance a write pointer, and reads advance a read pointer,
both modulo the region size. A packet whose header has been written becomes complete, and
packets are released to the reader in the order of their reservations, so a
complete packet waits behind an older packet that is still filling. When the antenna
and beam regions both have a complete packet, the reader takes them in turn,
a whole packet at a time, and issues one read per cycle. A beam turn goes to
the engines in turn as well. A complete dump
packet takes every other turn while other packets wait, and the antenna and
beam regions keep their own turns among the rest, so without dumps the order
is the same as in a build without the dump region.

The reader picks the next packet one cycle ahead of its pop, and the pop, the
freed beats of a void packet and the start of the read come from registers.
While a region's head is being popped, the head has not yet moved, so the
region also offers whether a complete packet waits behind it
(``desc_next_valid_o``) and, for the antenna and dump regions, whether that
packet is void (``desc_next_void_o``). The pick takes the packet behind the
head, so every region can give a packet in every cycle. A void antenna or dump
packet takes no turn and does not wait for the window. It is popped as soon as
it reaches the head, and its beats are freed once the reads of the packets
ahead of it have issued, so a run of void packets does not delay the packet
behind it as long as the packets reach the head before the read ahead ends.
A region hands its finished packets to the reader at one a cycle, in the
order of their reservations. A void beam packet (a cut packet) is taken in
its turn like any other. The read words are registered, a stage of six
beats in flops (``ebc_fifo_sync``) covers the three-cycle read latency, and two
output registers after the stage drive TDATA, which stays stable while TVALID
is high and TREADY low. The stage is popped whenever the second output
register is free, so TREADY reaches only flops. With TREADY high, packets
leave back to back at one beat per cycle, and a beat leaves five cycles after
its read. A cycle without a read, and so a cycle without a beat on TDATA,
comes only after the last beat of a packet, when no whole packet waited for
the pick or the packet picked was a cut beam packet. A void antenna or dump
packet that reaches the head two cycles or more before the last read ahead of
it costs no output cycle (``make formal-packetizer_reader``).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Source
   * - Header on TDATA after the chunk's last channel, idle output
     - 15 cycles
     - ``make test-packetizer``, case ``plain``
   * - Load with four streams in 8+8, no beams
     - 60 beats per 896 cycles (2.048 us)
     - Format
   * - TREADY low without loss, four streams in 8+8, no beams, any phase
     - 2,560 cycles (5.85 us)
     - ``make test-packetizer``, case ``absorb``
   * - Two engines with back-to-back data units next to four streams in 8+8,
       TREADY high
     - no drops
     - ``make test-packetizer``, case ``beam_both``
   * - Skip headers back to back on both engines at once, started while the
       antenna packets of a chunk boundary are read, TREADY high
     - 32 per engine, three times, no drops
     - ``make test-packetizer``, case ``beam_skip_both``
   * - Burst of P units on one engine (runs of 15 skip headers, each
       followed by a data unit in 8+8) beside back-to-back data units on the
       other engine, once while the antenna packets of a chunk boundary are
       read and once with TREADY low for the whole burst
     - no drops at P = 128 and at P = 64
     - ``make test-packetizer`` and ``make test-packetizer-reduced``, case
       ``beam_burst``
   * - Bursts of P units on both engines at once next to four antenna streams
       and dumps of four streams at the shortest integration, TREADY high in
       75% of cycles
     - no drops in the bursts
     - ``make test-packetizer``, case ``mixed_load``

The TREADY-low figure follows from the reservation. Once TREADY falls, the
FIFO still takes the reservations of three chunk boundaries (180 beats) on top
of the packets in progress, so the loss starts at the fourth boundary, about
2,688 cycles (6.1 us) later in the worst phase. The test holds TREADY low for
2,560 cycles at 16 phases spread over one chunk period.

Broken chunks
-------------

The channel stages deliver whole chunks, so the following happens only after a
fault upstream. A packet is closed as void when its stream delivers a new
``chunk_first`` before ``chunk_last``, a 449th channel, a ``chunk_last`` on any
other channel count than 448, or no ``chunk_last`` within 1,023 slots of the
first channel. A void packet keeps its place in the FIFO order, its header is
marked void, and the reader skips its beats without sending them. It is counted
as a drop. A new ``chunk_first`` that closes a packet also opens the next one.
A ``chunk_first`` that arrives before the open packet's space is granted drops
that packet and counts it, and the new packet asks for space in its place. When
the grant falls in the same cycle, the reserved space is kept as a void packet.

Each stream has room for one closed packet that waits for its header to be
written. A packet that ends while its stream's previous header still waits is
closed as void without a header and counted as a drop, whether it is whole or
broken, and the waiting header is kept. This can happen only when other streams
keep the write port busy with broken chunks.

Drops are counted per stream. When two drops of one stream fall in the same
cycle, ``drop_o`` pulses on consecutive cycles.

Errors
------

A single-bit error in a FIFO word is corrected. A double-bit error is reported
on ``ecc_o`` with its address, and the word is sent as read. The bank of
engine 0 starts at address 256, the bank of engine 1 at 256 + 2P and the dump
RAM at 256 + 4P. That is 256, 512 and 768 in the default build, and 256, 384
and 512 in the reduced build. When several RAMs report in one cycle,
the antenna RAM's address is given first, then the beam banks' in engine
order. The packet has already started, so it cannot be flagged.

Reset
-----

A core reset drops every packet in the FIFO and in assembly, holds TVALID low,
and starts the clear of the FIFO RAMs, one word per cycle. Channels and tail
flits are ignored until the 256-word RAMs are clear, and dump words until the
dump RAM is clear as well. Each stream then starts on its next
``chunk_first``.

Verification
------------

``make test-packetizer`` runs ``dv/unit/packetizer`` with the parameters of the
default build (four streams, ``MaxLog2N`` 13 and P = 128).
``make test-packetizer-reduced`` runs it with those of the reduced build (two
streams, ``MaxLog2N`` 10, ``SkewRows`` 256 and P = 64), where streams take at
most 1,024 points and the cases ``spec_mixed``, ``spec_full`` and
``spec_drop_only``, which need four streams, are left out. Both first check
that the ring package gives the build's P. A model class in the testbench builds each expected packet from
the channels it feeds.
Every packet on the output must be whole, correctly framed by TLAST, and equal to
the next expected packet of its stream. An expected packet that never appears
must be matched by exactly one ``drop_o`` pulse of its stream. The testbench
does not predict which packets a full FIFO drops. Beam packets are checked in
the same way per engine against packets that the testbench builds from the
flits it sends, with its own requantization. In the beam cases that allow no
drop, every packet must also be the next one of its engine's expected list,
and the number received must equal the number sent.

In every case the testbench also checks the order rules. Packets of the
antenna region must leave in the order of their reservations, those of each
beam bank in the order of their engine, and dumps in the order of their first
words, give or take ``NumStreams`` cycles, because the order of dumps that
start together is not stated. In ``long_stall``, ``beam_full``, ``spec_full``,
``mixed_load``, ``ready_patterns`` and ``spec_drop_only`` it checks every drop
against the drop rules. For every
dropped packet the testbench bounds the space and the order queue entries in
use when the packet was offered. Beats and packets that have left the output are free, which gives
the upper bound. Beats read but not yet sent, and the reads until the
reservation, are among the next 16 beats on the output, which gives the lower
bound. A drop with room to spare at the upper bound fails the case. A drop
between the bounds cannot be decided at the ports, and the case prints how
many there were. No packet of the first burst of either engine may be
dropped.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``plain``
     - Four streams in 8+8 at N = 8,192 to 512, no backpressure, no drops
   * - ``formats``
     - 4+4 and 8+8 mixed, N = 256 (two frames per chunk), 2,048 and 8,192
   * - ``random_ready``
     - TREADY high 30% of cycles, no drops
   * - ``absorb``
     - TREADY low for 2,560 cycles at 16 phases, no drops
   * - ``long_stall``
     - TREADY low for 6,000 to 12,000 cycles three times, drops counted
       exactly, nothing cut or interleaved
   * - ``cut_chunk``
     - One chunk stops before its last channel, exactly one drop on that
       stream and none on the others
   * - ``broken_burst``
     - Four-stream builds only. After a whole chunk, stream 3 sends a first
       channel in each of four slots while the other streams lose their first
       channels, so that a packet closes over its waiting header. Stream 3
       counts one to four drops, the others none, and every other packet leaves
       exact
   * - ``early_first``
     - Chunks broken one to three channels after their first channel, so that
       the next first channel comes before, in the same cycle as or after the
       grant of the broken packet's space. Five chunks are sent again whole
       from their first channel, five get a second first channel inside the
       chunk, and two rounds of dump packets of every stream are cut after
       one word. Every broken packet is void and counted, every other packet
       leaves exact, and no packet holds channels of two chunks
   * - ``spectrum_close_waiting``
     - Four-stream builds only. Every stream ends a dump packet in the same
       cycle, and the last stream's next packet is cut just after its grant
       while its previous header still waits. Exactly one dump packet is closed
       over that header and counted, and every other packet leaves exact
   * - ``single_bit``
     - Single-bit errors injected into every FIFO write, packets intact
   * - ``reset``
     - Reset in mid-traffic, TVALID low in reset, whole packets after it
   * - ``slow_chunk``
     - Feed held for 300 slots inside a chunk, so that it spans 810 slots, no drops
   * - ``beam_both``
     - Both engines busy in the same cycles, back to back and with gaps, 8+8 and
       4+4, spaced skip units, four antenna streams, no drops
   * - ``beam_full``
     - TREADY low for 3,000 cycles while both engines deliver, beam drops counted
       exactly, nothing cut or interleaved
   * - ``beam_skip``
     - Runs of skip units on both engines, each a header with payload beats 0,
       no drops, every packet in order
   * - ``beam_skip_both``
     - Both engines with 32 skip headers back to back in the same cycles,
       started while the antenna packets of a chunk boundary are read, three
       times, no drops, every packet in order
   * - ``beam_lost_row``
     - Data units with a lost row (rows 0, 5, 18 and 31, 8+8 and 4+4) between
       unmarked units and skips, RAM error flag set in exactly the marked
       packets, lost rows zero
   * - ``beam_skip_alone``
     - One engine at a time with 40 skip headers back to back, then skips
       between back-to-back data units, no drops
   * - ``beam_cut``
     - A header that cuts a packet short, exactly two drops on that engine
   * - ``beam_burst``
     - One engine with P units in runs of 15 skip headers and a data unit,
       the other engine with data units back to back, first while the antenna
       packets of a chunk boundary are read and then with TREADY low for the
       whole burst, no drops, every packet in order
   * - ``spec_mixed``
     - Dump packets of four streams at 256 to 8,192 points with random gaps,
       next to four antenna streams and both beam engines, TREADY high, no
       drops
   * - ``spec_full``
     - TREADY low for 5,000 cycles while four streams dump back to back, dump
       drops counted exactly, nothing cut or interleaved
   * - ``mixed_load``
     - TREADY high in 75% of cycles for 40 chunks of four antenna streams,
       two integrations of dumps of every stream at the shortest integration
       (8,192 samples) and its own length, and on both engines at once a burst
       of P units in runs of 15 skip headers and a data unit, 40 data units
       back to back, 48 skip headers back to back and 80 mixed units. Every
       packet exact and in order, drops counted per stream and engine, and
       every drop allowed by the drop rules as above
   * - ``ready_patterns``
     - Four streams (8+8 and 4+4, N = 256 to 8,192), two integrations of
       dumps of every stream at the shortest integration and both engines
       with data and skip units, while TREADY walks 16 patterns for two chunk
       periods each: single low cycles, ready in one of every 2, 3, 4, 6 or 7
       cycles, the last beat, the header or both held low for 1 to 7 of
       their valid cycles, and alternating runs of up to 3, 8 and 40 cycles.
       Every packet exact, drops counted per stream and engine and allowed
       by the drop rules, and at least one boundary beat held
   * - ``back_to_back``
     - Four streams in 8+8, TREADY low for 2,000 cycles at eight phases.
       At least two chunk boundaries are then complete, and the first
       25 x ``NumStreams`` beats after TREADY rises must leave in as many
       cycles
   * - ``skip_rate_one_bank``
     - TREADY low while P skip headers of engine 0 complete in its bank, with
       no other packet waiting, then TREADY held high. The P one-beat packets
       must leave in P cycles with TVALID high in every one of them, every
       packet exact and in order, no drops
   * - ``skip_rate_both_banks``
     - As ``skip_rate_one_bank`` with P skip headers waiting in each bank at
       once, so 2P one-beat packets in 2P cycles
   * - ``void_run``
     - A packet of stream 0 in 8+8 and in 4+4 held inside its chunk while
       stream 1 restarts its chunk every four channels, once and
       2 x ``NumStreams`` - 2 times, and then sends it whole, TREADY high.
       Every restarted piece is void and counted, and the whole packet, which
       is complete before the held one leaves, must follow the held packet's
       last beat in the next cycle
   * - ``spec_drop_only``
     - Four-stream builds only. Four streams in 8+8 and dumps of 448 words
       back to back on every stream at one word per two cycles, with TREADY
       low for 2,000 cycles (below the 2,560 of the table above). Dump
       packets are dropped and no antenna or beam packet, and each
       ``spec_drop_o`` pulse of a stream falls after the first word of a
       dropped packet of that stream and before its next first word
   * - ``ram_errors``
     - After a reset, single-bit and then double-bit errors injected into
       the writes of each RAM in turn (antenna, engine 0 bank, engine 1 bank,
       dump RAM), then single-bit errors into all four at once. One event per
       word read, of the injected kind with instance 0, at the word's address
       (base of its RAM plus its place from the reservations since the reset),
       and intact packets for single-bit errors. Packets with double-bit
       errors are checked only for their framing by TLAST
