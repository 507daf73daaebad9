Beams and ring
==============

The default and reduced builds form ten true-time-delay beams by summing every
node's weighted channels along a bidirectional ring. Each node has two links,
east and west, each with one input and one output. A beam whose direction is
east carries its partial sums eastward: a node receives them on its west input
and sends them on its east output. A beam whose direction is west does the
opposite. The correlator build leaves the ring out, holds every ring output at
zero and ignores the ring inputs.

The numbers in this document are the ones the reference model uses, and the RTL
matches every equation bit for bit.

Flows and units
---------------

A flow is one beam and one stream. Its units are the stream's chunks in time
order, named by their timestamp t, a multiple of 512. Every node that is a
member of a beam handles each unit of each of the beam's flows exactly once and
in order, by one of three actions:

* combine the upstream packet with the local contribution,
* forward the upstream packet with its payload unchanged,
* generate a packet from the local contribution alone.

The tail sends every unit it finishes to the output packetizer instead of the
ring. A node whose role for a beam is off forwards that beam's packets with only
the hop count changed.

The settings that apply to a unit are the ones for its timestamp. The beam's
settings come from the beam bank that is active for count t and the stream's
settings (enable, length, epoch) from the stream bank that is active for count
t, both chosen by comparing t with the switch count as every other unit does.

.. list-table:: Beam settings
   :header-rows: 1

   * - Setting
     - Meaning
   * - role
     - off, head, middle or tail
   * - dir
     - direction of the beam's partial sums, east or west
   * - out_fmt
     - format of the tail's beam packets, 8+8 or 4+4
   * - epoch
     - 16-bit beam epoch
   * - launch delay
     - samples after ready at which a head sends a unit
   * - deadline
     - samples after ready at which a middle or tail node stops waiting
   * - phase step, per stream
     - channel phase step at N = 8,192, 32 bits, turns
   * - phase, per stream
     - phase of kept channel 0, 32 bits, turns

Both the launch delay and the deadline are counted in samples of the time base
and share one limit, which depends on the build (see Limits). A write of either
above the limit returns PSLVERR. The deadline resets to 12,000 samples (48 us),
or to the limit if that is lower, and the launch delay resets to 0.

Timing of a unit
----------------

Readiness and deadlines come from the local time base T alone. With Nmax the
largest length of the build, unit t is ready when

.. code-block:: text

   T >= ready(t) = t + 2 Nmax + 1,024

whether or not its rows were written. By then every row of the chunk has left
the channel stage. A head generates unit t when T reaches
``ready(t) + launch_delay``. A middle or tail node waits for the upstream packet
of unit t and generates the unit itself when T reaches ``ready(t) + deadline``.

Flow state
~~~~~~~~~~

Each direction engine keeps, for each of the 40 flows, the timestamp of the
next expected unit, ``next``. While the time base is unlocked nothing is
tracked. When the time base locks, and after every relock, ``next`` of every
flow becomes the smallest multiple of 512 whose unit is not yet ready. The
engine visits every flow in turn and does the following for unit ``next``:

* If the node is not a member of the beam in this engine's direction at
  ``next`` (role off, or dir the other way), the unit is passed without action
  once it is ready, and ``next`` advances by 512.
* If the node is the head, it generates the unit at ``ready + launch_delay``
  and ``next`` advances.
* If the node is a middle or tail node, it generates the unit at
  ``ready + deadline`` and ``next`` advances.

The scan leaves unit ``next`` of a flow alone while a packet of that flow
that arrived before the unit was due waits in the receive queue, because
that packet's decision takes the unit (see Receive). Because ``next``
follows the time base whatever the local data, a stopped stream at a member
node neither stalls its flows nor floods the ring when it restarts.

Receive
-------

A packet is a header flit and 32 payload flits, or a header flit alone for a
skip packet (kind 1). The link format and the CRC are given in the interface
specification. Every link input is received store-and-forward into a queue of
data slots and header entries, 128 of each in the default build and 64 in the
reduced build (see Limits). A skip packet takes a header entry only, so a run
of skip packets can arrive at the link rate while the data slots are in use. A packet is only acted on once its last flit has arrived and its CRC has
been checked. A packet that finds no free header entry at its header flit, or a
data packet that finds no free data slot, is dropped whole. A header flit that
arrives before the packet in progress is complete cuts that packet short, and
the cut packet is dropped as a CRC failure.

The receiver checks the CRC one cycle after the last flit, and a packet that
fails the check, or is cut, never reaches the queue. A header entry and, for a
data packet, a data slot are reserved at the header flit. The header entry is
freed when the engine decides the packet, and the data slot once the engine has
decided the packet and read its last payload row. A valid flit without the
start-of-packet bit outside a packet is ignored and not counted. After a reset,
every flit is ignored and not counted until every RAM of the node has been
cleared, which is when LOCK.ram_ready becomes 1. A flit that arrives in the
first cycle in which the node's RAMs are all clear is taken. Payload rows are
stored without their 8 reserved bits, so a forwarded packet carries zeros
there and in the reserved bits of its header. The payload RAM of a queue holds
32 rows per data slot (4,096 rows in 32 banks of tiles in the default build,
2,048 in 16 banks in the reduced build). It registers each write per bank and
takes each read from the row path one cycle ahead (see RAMs and error
protection in the architecture document), because one register cannot drive
the address pins of all its tiles.

The arrival count A of a packet is the value of T in the cycle in which its
CRC check passes, two cycles after its last flit is at the link input. Every
decision on a received packet uses A in place of T, whenever the engine
makes it, so T is never read for it. A complete packet of flow (b, s) with
timestamp p is checked in this order, and the first check that fails
decides.

.. list-table::
   :header-rows: 1

   * - Check
     - Outcome when it fails
   * - CRC good
     - dropped, cause CRC
   * - ``next`` was not due at A
     - unit ``next`` is handled as its deadline requires, and the check is
       made again
   * - hops below the hop limit (RING_CFG, default 15)
     - dropped, cause hop limit
   * - A before ``ready(p) + L``, where L is the limit of the launch delay and
       the deadline (see Limits)
     - dropped, cause late
   * - beam b has a role other than off at p
     - forwarded on the output of the same direction, hops plus one
   * - role is middle or tail and dir is this engine's direction
     - dropped, cause mismatch
   * - p at or after ``next``
     - dropped, cause late
   * - A at or after ``ready(p)``
     - dropped, cause early
   * - beam epoch, stream epoch, log2n and chunk equal the local settings for p
     - dropped, cause mismatch

A packet whose kind is neither 0 nor 1, whose beam or stream does not exist
in the build, or whose timestamp is not a multiple of 512, belongs to no
flow. It takes no unit and is dropped with cause mismatch right after the
hop check. While the time base is unlocked no unit is due or ready, so a
packet that reaches the first late check passes it, and one that reaches
the second is dropped as early.

A unit is due at A when A is at or after its ``ready`` (a unit in which the
node is not a member), ``ready + launch_delay`` (head) or ``ready +
deadline`` (middle or tail). The due units of the flow are handled first,
whatever the packet's own outcome, so a packet that is then dropped,
forwarded or found late still takes them. Each is handled exactly as the
flow state section describes: it is passed, or generated from local data,
and ``next`` advances. A unit generated this way is counted as generated, as
a deadline is, and the units are taken in order until ``next`` is not due.
When p itself was due, the packet is then dropped as late. As in the scan,
only ``next`` is tested, so a later unit whose deadline is earlier after a
settings switch waits for the units before it.

The first late check reads no setting of the unit. It drops every packet
that arrives after any deadline of the build could have passed, which
includes a packet of a unit before an arm's count that arrives after the
old bank was released. A node that is off for the beam drops such a packet
as late too, instead of forwarding it, because no node downstream could
accept it.

A packet that passes every check is accepted. If p is above ``next``, the
units from ``next`` to p - 512 were lost upstream, and unit ``next`` was not
due at the arrival count. Of those in which the node is a member in this
direction, the first is generated from local data and each of the others is
sent as a skip packet. Then the accepted packet is combined with the local
contribution, or forwarded if the local contribution is missing, and
``next`` becomes p + 512. A skip packet that is accepted is forwarded as it
is, with hops plus one.

Every outcome of a packet therefore follows from its arrival count and the
settings, whenever the engine decides it and whichever flow the scan visits
then. For example, a middle node with a deadline of 1,600 samples misses
units u and u + 512 and receives unit u + 1,024. If the packet arrives at
or after ``ready(u) + 1,600``, unit u is generated as its deadline requires,
unit u + 512 as the first of the catch-up, and the packet is combined. If it
arrives earlier, unit u is generated as the first of the catch-up and unit
u + 512 is sent as a skip packet.

This bounds the burst after an outage to one packet plus one flit for each
skipped unit of each flow, and lets a single packet lost to a CRC error cost
only that packet's upstream contributions.

Around that burst, a flow still sends one packet per unit period (896
cycles), at its deadlines until its first packet after the outage arrives and
then as its packets arrive. The last deadline can fall just before that
arrival, so any window of W cycles after an outage holds at most
``floor(W / 896) + 3`` data packets of each flow, the generated packet of the
catch-up and the accepted packet among them, plus one flit for each skipped
unit. ``ring_link_outage`` checks this bound over the 2,000 cycles after the
outage (5 data packets per flow). In its CI form node 1 sends 1,170 flits
there against a bound of 1,336 with 16 skipped units
(``make tb-run-ring_link_outage``).

Local contribution
------------------

The local contribution of unit t is missing when any of these holds for t:
the stream is not enabled, its chunk has not been written completely, or any
frame flag of its chunk is set. A missing contribution makes the node forward
the upstream packet, or generate an empty packet with a contributor count of
0 and a zero payload.

Row r (0 to 31) of unit t holds the 14 kept channels of count t + 16 r. With
the stream's length N = 2^m at t, lane i of row r is kept channel

.. code-block:: text

   c = 448 j + 14 r + i           N >= 512, j = (t mod N) / 512
   c = 14 (r mod 16) + i          N = 256

Its weight is taken from the rotator's quarter-wave table Q without dither:

.. code-block:: text

   step_N = (step << (13 - m)) mod 2^32
   theta  = (phase + c * step_N) mod 2^32
   a      = theta >>> 20                       12-bit address, sin and cos as in the rotator
   p.re   = x.re * cos - x.im * sin            x is the 8+8 channel, exact
   p.im   = x.re * sin + x.im * cos
   l      = rnd(p, 12)
   sum    = sat18(up + l)

where ``up`` is the upstream partial sum (zero when the unit is generated).
The engine steps theta across the lanes and rows by adding the shifted step,
and restarts it from ``phase`` at every unit (and at row 16 when N = 256), so
the stepped value equals the equation above exactly. A saturation in any lane
sets the saturated flag of the unit and is counted once per row.

A row whose skew-buffer read has a double-bit error or a tag that does not
match is blanked: its sums are ``up`` unchanged, the unit's RAM error flag is
set and the blank is counted for the stream. The other rows are combined.

Packets sent
------------

.. list-table::
   :header-rows: 1

   * - Action
     - Payload
     - Contributors
     - Flags
     - Hops
   * - Generate, local present
     - l of every lane
     - 1
     - as the local rows give
     - 0
   * - Generate, local missing
     - zero
     - 0
     - blank
     - 0
   * - Combine
     - sum of every lane
     - upstream + 1
     - upstream OR local
     - upstream + 1
   * - Forward, member with local missing
     - upstream
     - upstream
     - upstream OR blank
     - upstream + 1
   * - Forward, node off for the beam
     - upstream
     - upstream
     - upstream
     - upstream + 1
   * - Skip
     - none
     - 0
     - skip
     - 0

The header of a generated or combined packet carries the local beam epoch,
stream epoch, log2n and chunk for t. Ring header flags use bits 0 to 4 as in the
output header and add bit 5 (a member's local contribution was missing), bit 6
(a sum saturated) and bit 7 (skip unit).

Transmit queue
--------------

Each link output has one transmit queue of 128 flits, written only by the engine
of its direction in decision order. The CRC is computed while a packet is
written, one flit per cycle, and a packet is sent, flit after flit with no gap,
once it is complete. When a payload row of a data packet was lost to a
staging-buffer error and the header does not yet carry the RAM error flag (bit
4), the queue sets the flag in the header as it sends it and sends the CRC of
the packet with the flag set. Because the engine writes at most one flit per
cycle and the link sends one flit per cycle, the queue holds at most the packet
being written and the packet being sent, 66 flits, so it cannot overflow. An
assertion checks this.

The transmit queue RAM is corrected on read. A double-bit error in a flit is
counted in RAM group 9, and the packet still leaves whole, flit after flit, but
always with a CRC that fails. The flits are sent as they were read, except that
a header read with the error takes its kind from the queue's own count of the
packet, so the packet keeps its length on the link. The queue follows the CRC of
the flits as it sends them, and when it would still match at the last flit
(because the error hit only check bits, for example), it inverts the top
reserved bit of that flit (bit 479 of a skip header, bit 511 of a payload
flit). The rows and the header fields that the next node uses are therefore
never changed by the inversion.

For each packet that was read from the transmit queue of link output L of
node n with k flits holding a double-bit error, the counters move as follows.

.. list-table::
   :header-rows: 1

   * - Node
     - Counters
   * - n
     - CNT_DED of group 9 by k, within the backlog of a RAM group, and
       ECC_CAPTURE with group 9, instance L and the transmit queue word of
       the last such flit. CNT_LINK_TX_FLITS of L counts every flit.
   * - The next node on L
     - CNT_LINK_DROP_CRC of its input by 1. The unit is then lost there, as
       after any CRC failure. A member of the beam in this direction generates
       it from local data when the next packet of the flow is accepted or at
       its deadline, and counts it in CNT_LINK_GENERATED. A node outside the
       beam forwards nothing for it, and the next member downstream catches up
       in the same way.

The ``transmit_ded`` case of ``make test-ring-unit`` fails flits of forwarded
packets as the queue writes them: two data bits of a payload flit, two check
bits of a last flit and the kind bits of a data header and of a skip header.
Every such packet leaves whole with a failing CRC, and only the first keeps
its reserved bits.

Skew buffer
-----------

Each stream's 8+8 channels wait in a circular buffer of SkewRows rows (1,024 in
the default build, 256 in the reduced build), one row of 14 channels per 16
samples of time. The row of count n is at address ``(n / 16) mod SkewRows`` and
stores ``n / (16 SkewRows)`` as its tag together with the OR of its frame
flags. The channel stage writes a row every 28 cycles per stream. Each
direction engine reads its own copy at up to one row per cycle. Both copies sit
behind the SECDED RAM wrapper in RAM group 8, with the write registered per
bank and each read given one cycle ahead, as in the receive queue. A read whose tag differs from the
one expected for the unit is treated as a blank row.

The rows of a unit whose local contribution is missing are never read, so an
error written into them is neither corrected nor counted. Note that this
includes the units after an ingest reset. Its filled slots flag their frames,
and the polyphase front end carries a fill flag on to the next seven frames.
A unit that overlaps any frame from the first one with a filled slot to the
seventh after the last one (at least 8,192 samples at N = 1,024) therefore
counts no error in group 8. The ``skew_sec_fill`` case of ``make
test-ring-unit`` injects single-bit errors into a head's rows before, during
and after such a run of flagged frames and finds corrections only outside it.

Tail output
-----------

The tail sends every unit it finishes to the output packetizer as a beam packet
(kind 1). Its header carries the beam's output format, the stream, the beam, the
log2n, the timestamp, the chunk, the beam epoch in the epoch field, the stream
epoch in bits 207:192, the ring flags and the contributor count. The payload is
laid out as for an antenna packet, 448 values in kept-channel order, requantized
by the beam's format:

.. code-block:: text

   c8 = sat8(rnd(sum, 10))
   c4 = sat4(rnd(sum, 14))

A skip unit gives a beam packet of one beat, the header alone with payload
beats 0, 0 contributors and the skip flag. A catch-up therefore costs the
output one beat per skipped unit, as it costs the link one flit. A beam packet
that finds the output FIFO full is dropped whole and counted.

A row that was lost to a staging-buffer error reaches the packetizer as a
zero row with bit 504 of the flit set (``TailRowLostBit``, the first reserved
bit after the 14 sums). Every other tail flit has the bit clear. The header
of that unit is already in the output FIFO, so the packetizer keeps one RAM
error bit with the packet and sets flag bit 4 in the header as it reads the
header out. The beam packet therefore carries the RAM error flag as a link
packet would, with zeros in the 14 channels of the lost row.

Counters
--------

.. list-table::
   :header-rows: 1

   * - Counter
     - Per
   * - Drops by cause (CRC, late, early, mismatch, hop limit, receive queue full)
     - link input
   * - Skip packets sent, packets generated
     - link output
   * - Valid flits sent and cycles counted, for the link load
     - link output
   * - Blanked rows, tag misses, beam saturations
     - stream

The load of a link is its valid flit count divided by its cycle count. Both
counters are cleared together by a write to either.

Ring load
---------

Five beams per direction at any length give 20 flows, each sending a 33-flit
packet every 512 samples (896 cycles), which loads a link to 73.7 %. Six beams
in one direction give 88 % and seven overload the link, so software must keep
to five beams per direction. An overloaded engine falls behind, so most of the
excess arrives after its unit was generated at the deadline and is dropped as
late, and packets that do not fit the receive queue are dropped as receive
queue full. Both causes are counted.

Direction engine
----------------

Each direction engine (``ebc_ring_engine``) is a decision pipeline followed by
a row path (``ebc_ring_rows``). The engine picks the candidates, keeps the flow
table and decides in stage 5, and ``ebc_ring_checks`` makes the subtracts, bank
compares and settings reads of stages 1 to 4. The pipeline takes one candidate
per cycle and decides it five cycles later. A candidate is either the packet at the head of
the receive queue or the next flow of the scan. A decision that sends a packet
becomes a job in a queue of eight, and the row path works through the jobs in
decision order.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Pick the candidate, read ``next`` of its flow, and take T, or A for a
       received packet
   * - 1
     - Start the bank compares at p and at ``next``, ask the skew buffer for
       the chunk state of ``next``, subtract the low halves of T - ``next``,
       T - p and p - ``next``
   * - 2
     - Subtract the high halves
   * - 3
     - Select the settings of both units, find whether the local contribution
       is present, add the launch delay or deadline to the ready margin, test
       T at or after ``ready(p)`` and at or after ``ready(p) + L``, and p at
       or after ``next``
   * - 4
     - Compare T - ``next`` with that sum, the hop count with the hop limit,
       and the epochs, log2n and chunk with the local settings, and compare
       the ``next`` the candidate carries with the flow table
   * - 5
     - Decide or replay, write ``next``, free or keep the receive entry,
       queue the job

Received packets are picked in arrival order, and the scan visits one flow per
cycle, beam by beam and stream by stream within a beam. When both wait, they
take turns: after a received packet is picked, the next pick goes to the scan.
A scan step does not pick a flow while another candidate of the same flow is in
the pipeline, and a received packet is not picked while a scan candidate of its
flow is. A received packet that belongs to no flow (see Receive) holds no
flow in this way. A received packet that follows another received packet of
its flow in the pipeline carries ``next`` as the packet ahead will leave it if
that one is accepted in sequence (its p + 512), or unchanged when the packet
ahead is at the hop limit. Stage 5 checks the value against the flow
table, and a packet whose value was wrong is replayed: nothing is counted or
sent, and it is picked again. Stages 0 and 4 each read the hop limit
(RING_CFG) in their own cycle, so a write of RING_CFG while packets are in the
pipeline can cause such a replay but never a wrong decision. Every decision therefore sees ``next`` as the
previous decision on its flow wrote it. The replay check comes first, ahead of
every other check of a received packet that belongs to a flow. A candidate is
also held back unless the job queue has room for it and every candidate ahead
of it.

The receive queue moves its pick pointer in the cycle in which the engine
picks the head entry. It takes the same decision itself (``ring_pick`` in
``ebc_ring_pkg``) from the engine's stage, restart and scan turn flops, the
job space, the lock bit, the engine's rewind and its own head entry, so no
pick signal runs from the engine to the queue. The engine evaluates the same
function for its pipeline.

Each header entry of the receive queue keeps the 16 low bits of the arrival
count and whether the time base was locked at it, and the receiver restores
the upper bits from T when the entry is picked. This is exact while a packet waits less than 65,536 samples, and an
assertion checks that the oldest entry has waited less than 32,768 samples.
The engine keeps the arrival count that it holds for a flow (below) in 16 bits
as well, and restores the one that the scan reads in the same way from its
own copy of T.
The engine counts the packets of each flow in the receive queue, from the
cycle after their arrival count until they are popped, whatever their
outcome, and keeps the arrival count of the packet that found the count at
zero. A scan step whose unit is due leaves it alone when the count is not
zero and that unit was not due at the kept arrival count. The kept count can
be older than that of the oldest packet still waiting, so the scan may leave
a unit to a packet that arrived after it was due. That packet takes the unit
in its first pass whatever its outcome, because every received packet of a
flow handles the units due at its arrival count first (see Receive). A scan
step that reads T in the cycle of an arrival count sees the same T as the
packet, so the scan and the packet agree on which units were due.

A catch-up is decided one lost unit per pass. The packet stays at the head of
the receive queue, each pass handles one unit and advances ``next``, and the
packet itself is decided in the pass that finds p equal to ``next``. The
passes whose unit was due at the arrival count come first and leave the
first generation of the catch-up to the unit after them. Once a pass has
found a unit that was not due, the rest of the packet's passes are catch-up
passes. When a received packet leaves stage 5 without being popped (a
catch-up pass or a replay), every received packet behind it in the pipeline is
removed, and picking restarts from the head of the queue in the next cycle.

After a reset and after every relock, the engine stops the scan. It goes on
deciding received packets while the time base is unlocked, and picks none
from the first locked cycle until the flows restart, so that its pipeline
empties. At the first locked cycle with an empty pipeline it captures T,
computes the first ``next`` in two more cycles and writes it to every flow,
and the scan and the received packets start again in the cycle after that. Jobs already queued still go out. A loss of lock leaves T
running, so the flows go on without a restart.

Row path
~~~~~~~~

The header of a packet carries the saturated and RAM error flags of all its
rows, while the transmit queue computes the CRC in the order it is written.
The row path therefore writes the 32 sums into a staging buffer of three banks
of 32 rows (RAM group 9) and sends the header before reading them back. A job
with rows starts once a bank is free, and starts every 33 cycles at most, the
rate of a full link. A skip job is only a header and takes one cycle. For a
data decision made in cycle d the row path works as follows.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - d + 1
     - Take the job and a free bank
   * - d + 2 to d + 33
     - Read the skew row of count t + 16 r, for row r
   * - d + 3 to d + 34
     - Ask the receive queue for the upstream row r
   * - d + 4 to d + 35
     - Read the upstream row r from the receive queue
   * - d + 7 to d + 38
     - Hand row r to the beam lanes, with ``local_ok`` clear for a blanked row
   * - d + 15 to d + 46
     - Write sum r to the bank, collect its saturated and RAM error flags
   * - d + 47
     - Build the header with the collected flags
   * - d + 50 to d + 82
     - Write the header and the 32 rows to the transmit queue or to
       ``tail_o``, one per cycle

A double-bit error in an upstream row read from the receive queue sets the RAM
error flag of the unit.

A double-bit error in a row read back from the staging buffer is counted in RAM
group 9, and the row is sent as zeros, because the staging buffer holds only
the sum and the upstream and local values of that row are gone. The header has
already been written by then, so the RAM error flag is set further on. On a
link output the transmit queue sets it in the header as the packet leaves (see
Transmit queue). On ``tail_o`` the zero row is marked instead, and the output
packetizer sets the flag in the beam packet (see Tail output).

From the last flit of a packet at the link input to its decision takes at
least 8 cycles, 3 in the receiver and 5 in the pipeline. The header of the
packet it causes is written 50 cycles after the decision, 58 cycles after the
last input flit, and the transmit queue sends it once the whole packet is in.
A decision can wait longer behind other decisions or behind a candidate of
the same flow.

Counters and events
~~~~~~~~~~~~~~~~~~~

A unit that a tail generates is counted as generated on its engine's output
link, although it leaves on ``tail_o``. Skip packets sent counts only the skip
packets that a catch-up makes here, not the ones forwarded. The blanked row,
tag miss and saturation pulses of both engines are merged per stream. When both
engines pulse for one stream in one cycle, the second pulse is given in a
later cycle, so the counts are exact but can lag by a few cycles.

The blanked row and tag miss pulses are also given per link, unmerged, on the
output link of the engine that read the row (``blank`` and ``tag_miss`` of
``link_events_t``). An engine reads one row per cycle, so these pulses are
exact and never delayed.

RAM errors pass through ``ebc_ecc_merge``, once over the two skew buffer copies
(group 8) and, for group 9, once over the receive queue, staging buffer and
transmit queue of each engine and then over the two engines. Errors that meet
in one cycle are passed on in later cycles, within the backlog that the
interface specification gives for a RAM group. The event carries the output
link of the engine whose RAM reported it, which the error capture gives as the
instance.

The three RAMs of an engine share group 9 and its instance, so the address of
a group 9 error names the RAM in bits 19:16 and gives the word in bits 15:0.

.. list-table:: RAM group 9 addresses
   :header-rows: 1

   * - RAM
     - Bits 19:16
     - Word
   * - Receive queue
     - 0
     - 32 x data slot + row. Free data slots are taken lowest first, so a
       packet that finds the queue empty is written to slot 0.
   * - Staging buffer
     - 1
     - 32 x bank + row. The row path takes the three banks in turn, starting
       with bank 0 after a reset.
   * - Transmit queue
     - 2
     - Position of the flit in the queue, which is the number of flits sent on
       the link since the reset, modulo 128.

An error in the receive queue at slot 2, row 5, of the west engine is
therefore captured with instance 1 and address 0x00045.

Limits
~~~~~~

Without faults, and with at most five beams in each direction as the ring
load section requires, no receive queue drops a packet. The tail sends every
unit of its beams once, because a decision waits in the job queue until the
row path takes it and nothing after the job queue can drop it. The output
packetizer can still drop a beam packet when its FIFO is full under
backpressure, and counts it in CNT_LINK_BEAM_OUT_DROP.

In normal operation the receive queue holds the most packets at a node that
heads some beams of a direction while the upstream node sends the other beams
of that direction back to back at the link rate. The row path sends one data
packet per 33 cycles, the rate of the link, so every head unit that it sends
while packets arrive leaves one more packet waiting in a data slot. With two
or three head beams launching at one count this reaches about ten packets.
The ``head_launch`` cases of
``make test-ring-unit`` check it. One to four head beams with equal launch
delays launch against the other beams of five arriving back to back, at
phases from 40 samples before the launch to 40 samples after it, and no
packet may be dropped.

.. list-table:: Receive data slots in use, ``make test-ring-unit``
   :header-rows: 1

   * - Case
     - Head beams
     - Arriving beams
     - Most slots in use
   * - ``head_launch_one``
     - 1
     - 4
     - 7
   * - ``head_launch_two``
     - 2
     - 3
     - 10
   * - ``head_launch_three``
     - 3
     - 2
     - 8
   * - ``head_launch_four``
     - 4
     - 1
     - 4

After an outage the receive queue needs more room. A packet lost upstream to
a CRC error, an outage or a reset makes the next node catch up, and the
catch-up adds a generated packet to the row path and spends 6 cycles per lost
unit while its packet holds the head of the queue. Only the lost units that
were not yet due at the packet's arrival count are caught up, because the
scan has handled the others at their deadlines, so a catch-up covers at most
limit / 512 + 2 units, where limit is the largest launch delay and deadline of
the build (below). At five beams per direction the first packets of all 20
flows can arrive within one unit period (896 cycles). The engine then spends
up to 20 x 6 x (limit / 512 + 2) cycles on catch-ups, while the data packets
of the 20 flows go on arriving at 20 per unit period and wait in data slots.
The peak is about 20 + 2.7 (limit / 512 + 2) packets. Each receive queue has
this many data slots and as many header entries, plus four, rounded up to a
power of two (``rx_queue_depth`` in ``ebc_ring_pkg``).

.. list-table:: Receive queue of each build
   :header-rows: 1

   * - Build
     - Delay limit (samples)
     - Units caught up per flow
     - Peak packets with margin
     - Data slots and header entries
   * - Default
     - 13,644
     - 28
     - 99
     - 128
   * - Reduced
     - 1,356
     - 4
     - 35
     - 64
   * - Four-node test build (Nmax 1,024, 1,024 rows)
     - 3,916
     - 9
     - 49
     - 64

The ``outage_catch_up`` case of ``make test-ring-unit`` runs five beams in
each direction at the largest deadline of the four-node test build. The east
input is down for 100 us, and all 20 east flows come back within one unit
period, back to back at the link rate. No packet may be dropped. The case
used at most 27 data slots and 26 header entries of the 64, below the
estimate of 45 packets, which takes the longest catch-up for every flow.

In the CI form of ``ring_outage_five_beams`` (link 0E down for 8,750 cycles)
node 1 dropped no packet as receive queue full, and all 960 packets on link
1E matched the model (``make tb-run-ring_outage_five_beams``).

A deeper queue also lets a catch-up wait longer for its turn. In the default
build at the largest deadline, the first unit of the last catch-up can be
generated about 3,600 cycles (2,060 samples) after its packet arrived, which
is later than the 776 samples that the delay limit leaves between a deadline
and the overwrite of the unit's first skew row. Such rows are blanked and
counted as tag misses, as for the long runs of catch-ups described below.
Deadlines up to the default of 12,000 samples are clear of this.

Beyond these rules the queue can still overflow. Skip packets can arrive as a
run at the link rate when they waited behind a data packet at the node before,
and a run of them right behind data packets that are catching up fills the
job queue and then the header entries. A packet that finds no free header
entry, or a data packet that finds no free data slot, is dropped and counted
as receive queue full. The unit of a dropped packet is not lost. The next
packet of its flow starts a catch-up that generates it from local data, or
its deadline does, so the tail still sends it once, with the contributor count
of what reached it. The ``rx_overflow`` case loses units 2 to 21 of every flow
of five beams. It then sends unit 22 of every flow back to back, followed at
one per cycle by the skip packets of units 23 to 25 of every flow. While the
unit 22 packets catch up, the skip packets fill the 64 header entries, and the
case checks that some of them are dropped (14 in ``make test-ring-unit``) and
that every dropped unit is generated by the next catch-up.

A staging bank is held for about 80 cycles, from its first row to its last
read, so the three banks let the row path start a data job every 33 cycles,
the rate of a full link. With two banks it would fall behind a link loaded
with back-to-back data packets.

The launch delay and the deadline are limited to

.. code-block:: text

   L = min(15,000, 16 SkewRows - 2,740, 6 Nmax - 2,228)

samples, which is 13,644 (54.6 us) in the default build, 1,356 in the
reduced build and 3,916 in the four-node test build (Nmax 1,024 with 1,024
skew rows). The second term keeps the skew rows of a unit in the buffer while
its job waits behind other flows, and the third keeps the old bank of an arm
until the engine has read it for the last time. A received packet that
arrives L samples or more after its unit was ready is late (see Receive).

A due unit waits a bounded time for its decision and its job, whatever
arrives. The scan reaches every flow within NumFlows steps (40 at four
streams), and at most one received packet is picked between two steps, so at
most 40 received packets and 39 scan candidates are decided ahead of a unit
that has fallen due. With the eight jobs that can be queued at its deadline,
each holding the row path for at most 33 cycles, the job of a due unit starts
within 3,000 cycles (1,715 samples) of its deadline. This bound, W, holds for
every unit whose flow has no packet waiting at its deadline that arrived
before it. A packet that belongs to no flow holds no unit. When every flow of
five beams in one direction comes due at one count behind a full job queue,
the last of the 20 jobs starts about 924 cycles (528 samples) after the
deadline.

A unit whose flow has a packet waiting at its deadline that arrived before it
is decided by the first of these events:

* the decision of such a packet that accepts the unit or catches up over it,
* the first pass of the first packet of the flow that arrived at or after
  the deadline, whatever that packet's outcome,
* a scan visit after the last packet of the flow has left the receive queue.

Every one of these packets was in the receive queue at the deadline or is the
first of the flow behind it, so the unit is decided once at most 63 entries of
the receive queue (the 32 that can wait at the deadline and the 31 that can
wait ahead of that first packet) have been decided, or one scan round after
that. Its job then starts within W of that decision. The time those entries
take depends on their catch-ups, one pass per unit from ``next`` to p of each.
A stream of packets of the flow that are dropped, forwarded or late therefore
holds the unit no longer than the first of them that arrives after the
deadline takes to reach the head of the queue.

In the ``outage_due`` case of ``make test-ring-unit`` (a 100 us outage of one
input at five beams per direction, with the beams coming back one unit period
apart), a generated unit leaves the node at most 478 samples after its
deadline, and no row is blanked.

The ``hold_dropped`` case of ``make test-ring-unit`` sends skip packets of
one flow at the hop limit, one in every two samples, from 200 samples before
the deadline of its first lost unit until after the deadline of its sixth.
Each waits at least six cycles for its decision and the next arrives within
four, so the flow's count of waiting packets never falls to zero between the
first and the sixth deadline, which the case checks. Each lost
unit must leave the node within W of its deadline, and the last left 134
samples after it. Before every packet took the units due at its arrival, the
scan left all six units alone until the packets stopped, and one left 3,038
samples after its deadline. The ``bad_flood`` case sends the same packets with
beam 12, which belongs to no flow. The scan must reach the flow of the lost
units although one such packet is always in the pipeline, and the last unit
left 150 samples after its deadline. When such a packet held stream 0 of beam
0 in the pipeline, one left 3,038 samples after it.

The second term of L keeps the first skew row of a unit due at the largest
deadline until it is read: 2,740 samples are the ready margin (1,024), W
(1,715) and one sample to the first row read. The channel stage's latency
beyond 2 Nmax adds to this margin. The ``deadline_wait`` case of
``make test-ring-unit`` sets every flow of ten beams to the largest deadline
of the default build, lets 20 units fall due at each of three deadlines
behind data at the link rate, and checks that no row is blanked and that
some generated unit leaves at least 1,000 samples after its deadline. The
latest left 1,294 samples after it. With the earlier second term
``16 SkewRows - 1,800`` (a deadline of 14,584) the case lost rows. A unit held for a waiting packet can be
decided later than W after its deadline, and then the limit no longer covers
its rows. The tag check blanks such rows and counts them as tag misses, so no
newer data is summed.

The engine reads the beam and stream settings of unit t until it decides the
unit, which is at most W after ``ready(t)`` plus the launch delay or
deadline, unless the unit is held for a waiting packet. For the last unit
before an arm's count C that is ``C + 2 Nmax + 512 + delay + 1,715``. The old
bank of an arm is kept until C + 8 Nmax (see the interface specification), so
the third term keeps the last read before the release. A received packet
that arrives after the release is at least L after its unit's readiness, so
it is dropped as late before any setting is read. The beam bank checks this
ordering, and that a unit due at L is read before its first skew row is
overwritten, when the design is elaborated. A build with beams and Nmax 256,
or with fewer than 172 skew rows, would have no room for a delay and does not
elaborate.

The pipeline model (``ring_pipe``) keeps one received packet in the pipeline
at a time and does not cover the guessed ``next`` and the replay of this
section.

Protocol models
---------------

Two Murphi models check the rules of this document, one at the level of
messages and one at the level of cycles. The cycle model also runs a second
time from a reset, as ``ring_lock``. You run them with ``make model``, which
is not part of CI. It needs the Debian package rumur, compiles each verifier
with ``cc -O2 -mcx16``, runs it on ``MODEL_THREADS`` threads (2 unless you set
it), and fails when a model finds an error or has not finished after 300 s.
Each model prints a ``TEST model_<name>`` line and leaves its log, with the
trace of any error, in ``murphi/<name>.log`` under the build folder.

.. list-table::
   :header-rows: 1

   * - Model
     - Result
     - States
     - Time
   * - ``ring_msg``
     - no error
     - 1,443,941
     - 59 s
   * - ``ring_pipe``
     - no error
     - 3,212,088
     - 33 s
   * - ``ring_lock``
     - error, finding 4
     - 5,783,562 when it stopped
     - 50 s

The figures were measured with ``make model`` (two threads) on a loaded
machine, so the times are only a guide. They are from the rules in which
received packets are decided while the time base is unlocked and none is
picked from the lock until the flows restart.

Message model
~~~~~~~~~~~~~

``dv/murphi/ring_msg.m`` has three nodes on a ring and one beam of one stream
with three units. The units before a switch unit travel east (node 0 head,
node 2 tail) and the later ones west (node 2 head, node 0 tail), so both
engines of every node track the flow. Node 1 is either a middle node or off.
Time is counted in ticks, with units two ticks apart, a launch delay of 0 and
deadlines of 5 ticks at the middle and 7 at the tail.

Before time starts, the model chooses the switch unit (1 or none), the role of
node 1, whether node 1 runs one tick behind the others, and one local fault at
node 1 or 2 from unit 0 or 1: a stopped stream, a stream epoch mismatch or a
beam epoch mismatch. While time runs, any two of these events can happen on
the links inside the chain: a lost packet, a CRC failure, or a link outage
with its recovery. Packets may be delivered at any time, so late and early
packets occur, and the catch-up sends skip packets. A delivered packet first
takes the units that were due at its delivery, as the receive rules require,
whether it is then dropped, forwarded or accepted.

The model checks that every engine handles every unit exactly once and in
order, that every packet sums contributions of one timestamp, one beam epoch
and one stream epoch, that every unit leaves its tail once, in order and by
the tail's deadline, that a catch-up sends one generated packet and fewer
skip packets than the deadline spans units, and that no state is stuck. It
found no error.

It leaves out the payload, the counters, the hop limit (three nodes never reach
it), the lock and relock of the time base (every node tracks its flows from
the start), length changes, the receive and transmit queues, more than three
units and more than two link faults.

Pipeline model
~~~~~~~~~~~~~~

``dv/murphi/ring_pipe.m`` is one engine of a middle node with two flows (two
streams of one beam), stepped cycle by cycle as the direction engine section
describes it: a decision pipeline of five stages that holds a candidate while
one of its flow is in flight, one received packet in the pipeline at a time
and taking turns with the scan, decisions at the arrival, a scan that leaves
a unit to a waiting packet that arrived before the unit was due, a catch-up
of one lost unit per pass, a job queue
that holds candidates back when it is full, a row path that reads one skew row
per payload flit, and a link that sends a packet once it is complete. The
receive queue holds two packets and the job queue four, where the RTL has 16
data slots and eight jobs.

The unit period is scaled so that the link load matches the default build: a
packet is a header and two payload rows, and units are 8 cycles apart, so two
flows of three flits load the link to 75 %. One model cycle stands for 64
samples. The skew buffer holds four units, and the deadline of 4 cycles is the
earlier limit ``16 SkewRows - 1,800`` at that scale, above the present one.
It leaves 15 cycles (960 samples) from a deadline to the overwrite of the
unit's first row, where the RTL has 1,716 samples plus the channel stage's
latency beyond 2 Nmax (about 200 samples). The upstream node sends data or skip packets of four units per flow in
order, from 2 cycles before ready to 3 cycles after the deadline, may leave
units out, and corrupts up to two packets.

The model checks that every skew row is read after it is written and before
it is overwritten, that every unit of every flow is sent exactly once and in
order, that the transmit queue holds at most two packets, that the job queue
never overflows, and that every unit has been sent by the end.

It leaves out the payload, the counters, the hop limit, the epoch, length and
role checks (every packet is of a flow in which the node is a middle node),
heads and their launch delay, the lock and relock of the time base (see
Restart model), the split of the receive queue into
header entries and data slots, the guessed ``next`` and the replay, the staging
banks, the tail output and RAM errors. A packet that arrived locked and is
dropped leaves the queue when it is picked, where the RTL drops it in stage 5
(finding 5). Its fixed latencies (five pipeline
stages, one cycle from decision to the first row read) are large against its
scaled unit period, so its margins in cycles do not carry over to the RTL
exactly.

The row path in the model reads the skew row of a payload flit when it writes
that flit, one cycle after the job starts for the first row. The RTL reads the
rows in the same cycles relative to the job and writes the packet later, so
the read times agree.

Restart model
~~~~~~~~~~~~~

``ring_lock`` is the pipeline model started from a reset. ``make model``
derives it from ``dv/murphi/ring_pipe.m`` by setting ``FROM_RESET``. The time
base is unlocked at the start and locks at a cycle the model chooses, from
cycle 29 to cycle 35, while the upstream node sends as in the pipeline model
(its first header can come at cycle 30). A packet that completes while the
time base is unlocked is marked so. It can be picked while unlocked or after
the restart, goes through the five stages and is dropped as early in the last
one, and it takes no due unit. The scan leaves a flow alone while such a
packet of it waits, as it does when the kept arrival count of the RTL says
that the unit was not due. From the first locked cycle no received packet is
picked. At the first locked cycle with an empty pipeline the model captures T,
writes the first ``next`` (the first unit not yet ready at T) to both flows two
cycles later, and starts the scan and the received packets two cycles after
that.

Besides the checks of the pipeline model, ``ring_lock`` checks that no
decision leaves the pipeline while the flows restart, that the flows restart
at most five cycles (the pipeline latency) after the first locked cycle, so
received packets never hold off the restart, and that the flows are tracked by
the end. Run on a copy in which received packets are still picked after the
lock, it fails the restart check.

It leaves out the relock (packets that arrived locked before a relock and are
decided against the old flow table while unlocked), a loss of lock, an off
node (which forwards a packet that arrived unlocked), and the hop limit and
mismatch checks, as the pipeline model does. It stops at finding 4 below, so
its other checks do not reach the end of its state space in ``make model``.
Run on a copy without the check of the overwrite, it found no other error in
28,407,162 states (300 s on two threads).

Findings
~~~~~~~~

Findings 1 to 3 changed the rules above. Findings 4 and 5 are open.

.. list-table::
   :header-rows: 1

   * - Finding
     - Case
     - Fix
   * - 1. A unit is generated twice
     - Found by the first version of the model, which had no rule for two
       decisions on one flow. The scan decides to generate unit u at its
       deadline. In the next cycle a packet of the same flow completes (unit
       u + 1, or a skip packet of a catch-up burst) and is decided with the
       old ``next``, so unit u is taken as lost and generated again.
     - A candidate is not picked while one of its flow is in the pipeline
       (direction engine section). The model includes it and finds no
       duplicate.
   * - 2. A skew row is overwritten before it is read
     - With the earlier limit ``16 SkewRows - 1,384`` the engine had 360
       samples, plus the channel stage's latency beyond 2 Nmax, from a unit's
       deadline to the overwrite of its first row. At that limit (a deadline
       of 10 cycles) the model found a unit decided at its deadline that
       waited behind the received packets and the job of the other flow, and
       read an overwritten row.
     - The limit became ``min(15,000, 16 SkewRows - 1,800)``, and a larger
       DEADLINE returns PSLVERR. The model runs at that limit (4 cycles) and
       finds no error. The second term is now ``16 SkewRows - 2,740`` (see
       Limits).
   * - 3. A skew row is overwritten before it is read
     - Found when decisions were first made at the arrival, with a scan that
       left a flow alone while any packet of it waited. A unit lost to a CRC
       error fell due, a skip packet of the next unit arrived after that, and
       the scan left the unit to the packet, which waited behind the
       catch-up of the other flow and read the unit's rows too late.
     - The scan leaves a unit alone only while a waiting packet of its flow
       arrived before the unit was due (Direction engine). It takes a unit
       that was due at the packet's arrival, as the packet would.
   * - 4. A skew row is overwritten before it is read after a restart
     - Found by ``ring_lock``. A skip packet of flow 0, unit 0, completes
       while unlocked at cycle 30, and the time base locks at cycle 31 before
       the packet is picked, so the flows restart at once with ``next`` 0.
       A skip packet of flow 1, unit 0, completes at cycle 31, before the
       unit is ready, and the scan leaves flow 1 to it. No candidate is
       picked in the four restart cycles. The unlocked packet then takes the
       five stages (cycles 35 to 40), and the packet of flow 1 waits behind
       it, because the model keeps one received packet in the pipeline. The
       scan generates unit 0 of both flows at cycles 41 and 42, five and six
       cycles after the deadline, and row 0 of flow 1 is read at cycle 51,
       the cycle in which it is overwritten. The same trace fails with the
       rule before the unlocked decisions, which picked nothing from the
       reset until the restart.
     - Open. It is the wait of a unit held for a waiting packet (see
       Limits), which the deadline limit does not cover and which the tag
       check of the RTL blanks. The model has no tag check. Its delay is
       made of fixed latencies in cycles, which stand for 64 samples each
       in the model, where one RTL cycle is about 0.6 samples. The RTL has
       not been run on this case.
   * - 5. A skew row is overwritten before it is read when drops take the
       pipeline
     - Found by ``ring_pipe`` on a copy, not in ``make model``. The model
       drops a packet that arrived locked when it picks it, where the RTL
       drops it in stage 5. With every drop taken through the five stages,
       two early skip packets of unit 0 (flows 0 and 1, cycles 30 and 31)
       delay the scan of unit 0 past the overwrite in the same way as in
       finding 4 (777,604 states, 13 s on one thread).
     - Open, as finding 4. ``ring_pipe`` passes in ``make model`` only with
       the drop made at the pick.

The ring unit test (``make test-ring-unit``) turns the findings into cases.
``ring_deadline_race`` completes packets around the deadline of the unit before
them and sends skip packets back to back, and ``ring_deadline_burst`` generates
every flow of five beams at the largest deadline after four of them caught up.
``ring_late_catch_up`` sends skip packets of four flows right after the
deadline of a lost unit while a full job queue holds the scan, so each
packet's first pass must generate that unit as its deadline requires and
its next pass the first unit of the catch-up. The case fails on the rules
before the arrival count, where the catch-up took the due unit as its first
and skipped the next one.

``ring_pipe`` checks in every state it reaches that the transmit queue holds at
most two packets, which agrees with the bound of 66 flits given above.
