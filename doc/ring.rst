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

Both the launch delay and the deadline are counted in samples of the time base.
The deadline resets to 12,000 samples (48 us) and is limited to
``min(15,000, 16 SkewRows - 1,384)`` samples, which is 15,000 (60 us) in the
default build and 2,712 in the reduced build. A write above the limit returns
PSLVERR.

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

Because ``next`` follows the time base whatever the local data, a stopped
stream at a member node neither stalls its flows nor floods the ring when it
restarts.

Receive
-------

A packet is a header flit and 32 payload flits, or a header flit alone for a
skip packet (kind 1). The link format and the CRC are given in the interface
specification. Every link input is received store-and-forward into a queue of
four packets. A packet is only acted on once its last flit has arrived and its
CRC has been checked. A packet that finds the queue full at its header flit is
dropped whole. A header flit that arrives before the packet in progress is
complete cuts that packet short, and the cut packet is dropped as a CRC
failure.

A complete packet of flow (b, s) with timestamp p is checked in this order.
The first check that fails decides.

.. list-table::
   :header-rows: 1

   * - Check
     - Outcome when it fails
   * - CRC good
     - dropped, cause CRC
   * - hops below the hop limit (RING_CFG, default 15)
     - dropped, cause hop limit
   * - beam b has a role other than off at p
     - forwarded on the output of the same direction, hops plus one
   * - role is middle or tail and dir is this engine's direction
     - dropped, cause mismatch
   * - p at or after ``next``
     - dropped, cause late
   * - T at or after ``ready(p)``
     - dropped, cause early
   * - beam epoch, stream epoch, log2n and chunk equal the local settings for p
     - dropped, cause mismatch

A packet that passes every check is accepted. If p is above ``next``, the
units from ``next`` to p - 512 were lost upstream. Of those in which the node
is a member in this direction, the first is generated from local data and each
of the others is sent as a skip packet. Then the accepted packet is combined
with the local contribution, or forwarded if the local contribution is
missing, and ``next`` becomes p + 512. A skip packet that is accepted is
forwarded as it is, with hops plus one.

This bounds the burst after an outage to one packet plus one flit for each
skipped unit of each flow, and lets a single packet lost to a CRC error cost
only that packet's upstream contributions.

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

Each link output has one transmit queue of 128 flits, written only by the
engine of its direction in decision order. The CRC is computed while a packet
is written, and a packet is sent, flit after flit with no gap, once it is
complete. Because the engine writes at most one flit per cycle and the link
sends one flit per cycle, the queue holds at most the packet being written and
the packet being sent, 66 flits, so it cannot overflow. An assertion checks
this.

Skew buffer
-----------

Each stream's 8+8 channels wait in a circular buffer of SkewRows rows (1,024 in
the default build, 256 in the reduced build), one row of 14 channels per 16
samples of time. The row of count n is at address ``(n / 16) mod SkewRows`` and
stores ``n / (16 SkewRows)`` as its tag together with the OR of its frame
flags. The channel stage writes a row every 28 cycles per stream. Each
direction engine reads its own copy at up to one row per cycle. Both copies sit
behind the SECDED RAM wrapper in RAM group 8. A read whose tag differs from the
one expected for the unit is treated as a blank row.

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

A skip unit gives a beam packet with a zero payload, 0 contributors and the skip
flag. A beam packet that finds the output FIFO full is dropped whole and
counted.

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
to five beams per direction. An overloaded engine fills its receive queue, and
the packets that do not fit are dropped and counted.
