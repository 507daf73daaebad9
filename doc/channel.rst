Channel stage
=============

``ebc_channel`` takes the kept channels of one stream from the FFT, multiplies
each by its complex gain from the stream's active gain bank and requantizes the
product to 8+8 and 4+4. It also names the chunk that every channel belongs to,
so the output packetizer and the beam units can cut packets without a counter
of their own. The equations are those of the architecture document (Channel
stage). This note covers the implementation.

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
     - Time base. Only ``count`` is used.
   * - ``sw_i``
     - in
     - ``stream_sw_t``
     - Current and next settings of the stream and the count at which the
       next take over
   * - ``in_valid_i``, ``in_i``
     - in
     - logic, ``bin18_t``
     - One kept channel from the FFT, in kept-channel order, with its frame
       index (fN mod 8,192) and frame flags
   * - ``tbl_req_i``, ``tbl_rsp_o``
     - in, out
     - ``tbl_req_t``, ``tbl_rsp_t``
     - Gain table access, held until acknowledged
   * - ``inject_i``
     - in
     - ``ecc_inject_t``
     - Error injection for RAM group ``RamGain``
   * - ``scrub_step_i``
     - in
     - logic
     - Scrub step for the gain RAM, 0 when left open
   * - ``init_done_o``
     - out
     - logic
     - The gain RAM has been cleared after reset
   * - ``ecc_o``
     - out
     - ``ecc_event_t``
     - Corrected or detected error on a gain read, with the RAM address
   * - ``out_valid_o``, ``out_o``
     - out
     - logic, ``chan_t``
     - One channel with its marks, both formats and the saturation bit
   * - ``requant_sat_o``
     - out
     - logic
     - Pulse for each output channel whose 8+8 result saturated

The parameters are ``Stream`` (the bit of ``tbl_req_i.streams`` that this
instance answers) and ``MaxLog2N`` (log2 of Nmax).

Settings of a frame
-------------------

The gain bank, format, length, epoch and enable of a channel are those in force
for the count fN of its frame. The stage rebuilds fN from the 13-bit frame index
and the time base. A channel c of frame f arrives about
``InputLatency + 8c/7`` samples after fN, where ``InputLatency`` is
144 + 2 Nmax. The reference is

.. code-block:: text

   ref = T - InputLatency + 4096 - (c + (c >> 3))
   fN  = ref - ((ref - frame_index) mod 8192)

so the real latency from ingest to this stage may differ from
``InputLatency`` by up to 3,900 samples either way. The FFT must keep its latency in
that window. The shared switch-count compare (``ebc_count_cmp``) then compares
fN with ``sw_i.at`` in two halves of 32 bits, and the next settings apply when
``sw_i.pending`` is set and fN is at or above ``sw_i.at``. A channel whose
settings are not enabled is dropped before the gain read, so a stream starts and
stops on whole frames.

Because the settings follow fN, a length change needs nothing else. The
channels of the last old frame still arrive after frame C has entered the
front end, and they keep the old length, gain bank, format and epoch. The
chunk marks follow the length of the channel's own frame.

Chunk marks
-----------

For N of 512 or more, chunk j of a frame holds channels 448j to 448j + 447.
The stage finds j as ``((c >> 6) * 147) >> 10``, which equals floor(c / 448)
for every kept channel, and sets ``chunk_index`` to fN + 512j modulo 8,192. At
N = 256 the chunk covers frames 2g and 2g + 1. ``chunk_first`` is set on
channel 0 of the even frame and ``chunk_last`` on channel 223 of the odd frame.

Every channel carries the flags of its own frame. At N = 256 the second half of
a chunk therefore carries the second frame's flags, and the packetizer forms the
chunk's header flags as the OR over all 448 channels.

Gain RAM
--------

Both banks sit in one ``ebc_ram_1p`` of group ``RamGain``, with 2 x 7 Nmax / 8
words of 32 bits (14,336 words and 39 stored bits each at Nmax = 8,192). Word
``b * 7Nmax/8 + c`` holds {im, re} of channel c in bank b.

The datapath reads one word per kept channel, which is at most 7 reads in every
14 cycles. A table access waits in a one-entry register for a cycle without a
datapath read, so the datapath never waits. The table request is answered as
follows.

.. list-table::
   :header-rows: 1

   * - Request
     - Action
     - ``tbl_rsp_o.ack`` after the request is first seen
   * - Write, index below 7 Nmax / 8
     - Word written
     - 2 cycles, up to 2 more when the datapath holds the port
   * - Read, index below 7 Nmax / 8
     - ``rdata`` = {im, re}, ``ded`` from the decoder
     - 4 cycles, up to 2 more when the datapath holds the port
   * - Index at or above 7 Nmax / 8
     - No access, ``rdata`` = 0
     - 2 cycles, up to 2 more when the datapath holds the port

The stage answers only requests with ``table_id = TblGain`` and its own bit in
``streams``. ``tbl_rsp_o`` is all zero outside the acknowledge cycle, so the
responses of several units can be ORed. A new request is taken from the cycle
after the acknowledge.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 1
     - Register the channel, T plus the reference offset, and c + (c >> 3)
   * - 2
     - Subtract the slot offset from the reference (64 bits). Chunk number.
   * - 3
     - Frame count: the reference with its low 13 bits replaced by the frame
       index, minus 8,192 when the index is above them. First channel of the
       chunk.
   * - 4
     - Compare with ``sw_i.at``, upper and lower halves. Chunk marks. Both bank
       addresses.
   * - 5
     - Join the halves of the compare
   * - 6
     - Select the settings and the bank. Gain RAM read request.
   * - 7, 8
     - RAM read and SECDED decode
   * - 9
     - Four 18 x 16 products
   * - 10
     - Complex sums (35 bits)
   * - 11
     - Add the rounding constants for 8+8 and 4+4
   * - 12
     - Shift, saturate, register the output

The latency from ``in_valid_i`` to ``out_valid_o`` is 12 cycles, which is
6.9 samples. The output keeps the input's cycle spacing.

Errors
------

A single-bit error in a gain word is corrected and reported on ``ecc_o``. A
double-bit error is reported on ``ecc_o`` and sets the ``ecc`` flag on the
channel that read the word and on every later channel of the same frame. The
earlier chunks of that frame have already left, so only the chunk with the
error and the chunks after it carry the flag. The product of the failing
channel uses the decoder's output and must be treated as unknown.

Reset
-----

A core reset clears every pipeline register and starts the clear of the gain
RAM (one word per cycle, 14,336 cycles at full size). During the clear,
channels are dropped and table requests are not taken. The gains are zero
after reset, so software must load both banks again.

Verification
------------

``make test-channel`` runs ``dv/unit/channel`` with Nmax = 1,024. A model class
in the testbench computes every expected output from the equations, and every
output field is compared. The FFT is modelled with a latency 61 samples above
the stage's own estimate, except in ``latency_edges``. ``make test-channelizer`` also runs the stage behind
the real FFT at Nmax = 1,024 and 8,192, over every length and across length
changes, and compares every output field with its Python model.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``table``
     - Write and read back both banks, out-of-range read, no answer to other
       tables or streams
   * - ``random_c8``, ``random_c4``, ``random_short``
     - Random bins and gains at N = 1,024 and 256, both formats and both
       banks, with table reads of the other bank during traffic
   * - ``saturation_c8``, ``saturation_c4``
     - Products on and next to the rounding and clipping points, and the
       saturation pulses
   * - ``lengths``
     - N = 1,024 changing to 256 at a count, then N = 512. Order and chunk
       marks.
   * - ``length_banks``
     - N = 1,024 to 256 with a switch from gain bank 0 and 8+8 to bank 1 and
       4+4, then back, with different random gains in the two banks. Every
       channel of the 256-point frames is counted.
   * - ``start_stop``
     - Start and stop at counts set in ``sw_i``, exactly eight frames out
   * - ``ecc``
     - Double-bit error flags the frame from the failing channel, single-bit
       error corrected, ``ded`` on the table read
   * - ``reset``
     - Reset in mid-traffic, no output during reset, RAM cleared, access right
       after the clear
   * - ``latency_edges``
     - Bins 3,900 samples before and after ``InputLatency``, with a switch of
       gain bank, format and epoch at a count. Four frames on each side of the
       switch must carry the settings of their own fN.
