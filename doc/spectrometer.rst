Spectrometer
============

``ebc_spectrometer`` integrates the power of every kept channel of every stream
and counts how often each channel saturated the requantizer, for downstream
RFI monitoring. It takes the 8+8 channel values at the channel stage output,
so it sees exactly what the output and the beams see. Each stream has its own
accumulator RAM with one word per kept channel, and each channel of a frame
costs one read-modify-write of its word. At the last frame of an integration
every word is read, added, sent to the output packetizer and cleared in the
same pass, so no sample is lost or counted twice between integrations and no
second bank is needed.

The unit is built when ``SpectrometerEnable`` is set (default and reduced
builds). The correlator build leaves it out, together with its region of the
output FIFO, its registers and its counters.

Accumulation
------------

For kept channel c of a frame with the 8+8 value ``c8``, the contribution is

.. code-block:: text

   power       = c8.re^2 + c8.im^2          at most 32,258
   saturations = 1 if the channel's 8+8 requantization saturated, else 0

Word c of the stream's RAM holds the running sums of the current integration:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - power
     - Sum of the power of the frames accumulated so far
   * - 47:32
     - saturations
     - Number of accumulated frames in which the channel saturated
   * - 48
     - incomplete
     - The word misses at least one accumulated frame (see Flags and errors)

Neither sum can overflow, because an integration has at most 65,535 frames
(65,535 x 32,258 is below 2^32).

A frame is accumulated or left out as a whole, by the flags of its first
channel (channel 0). A frame whose first channel carries any frame flag
(``refill``, ``fill``, ``delay``, ``overflow`` or ``ecc``) is left out, and
no word is touched. In an accumulated frame, every channel without a flag is
added to its word. A channel that does carry a flag is not added, and its
word is marked incomplete. This happens when a gain or reorder double-bit
error sets ``ecc`` from a channel in the middle of the frame on.

Integrations
------------

You turn the spectrometer on for a stream with STREAM_SPEC_CFG.enable and set
the integration length in frames in STREAM_SPEC_CFG.frames. Both are banked
settings of the stream like its FFT length, and both are clear after reset,
so the spectrometer is off for every stream until you arm it on. A frame whose
settings have the enable clear touches no word and sends nothing. The length
in force is

.. code-block:: text

   L = max(frames, 8192 / N)

so every integration spans at least 8,192 samples. A shorter setting,
including 0, is raised to the minimum and is not refused, because the length
and the FFT length are written separately and an arm of the FFT length alone
can make a setting short. The register reads back what you wrote.

Integrations consist of whole consecutive frames. An integration starts at
the first frame that the unit sees after a core reset, and at the frame after
the end of the previous integration. It ends at its L-th frame, or earlier at
the last frame before a landing C that changes the stream's enable, its FFT
length, or either field of STREAM_SPEC_CFG. Frame C then starts the next integration with the new
settings. An arm that changes only the epoch, the gain bank, the output format,
the FFT scaling or the model does not end the integration. A stream start
therefore begins an integration at C, and a stop ends the running one at the
last frame before C, and the same holds for the spectrometer enable.

A dump ended by a landing before its L-th frame is short, and its header says
so. Its dump still covers all 7N/8 words of the old length, because the last
frame before C is a frame of the old length. Every word outside the 7N/8
words in use is zero, because the last frame of every integration clears all
the words it used, so the first integration after a length change starts from
zero words.

The settings of a frame are taken by comparing its count fN with the switch
count, as in every other unit, and the settings of the next frame by comparing
fN + N. The frame count is rebuilt from the low 13 bits of the channel's chunk
index and a reference of T + 4,096 - (144 + 2 Nmax), which holds while the
real latency stays within about 4,000 samples of the channel stage estimate.

Dump packets
------------

A dump leaves as one packet of kind 2 per chunk of 448 channels, in channel
order: N/512 packets at N = 512 and above, and one packet of 224 channels at
N = 256. Packet j holds channels 448j to 448j + 447. Each payload beat holds 8
channels of 64 bits, so a packet has 56 payload beats (28 at N = 256). Channel
448j + 8b + i sits in beat b at bits 64i + 63 to 64i, laid out as the word
above with bits 63:49 zero.

The header follows the output header of the interface specification.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value in a dump
   * - 3:0
     - kind
     - 2
   * - 7:4
     - format
     - 0
   * - 15:8
     - stream
     - Stream number
   * - 23:16
     - beam
     - 0
   * - 31:24
     - log2n
     - log2 of the FFT length of the integration
   * - 95:32
     - timestamp
     - Count of the integration's first frame, a multiple of N
   * - 111:96
     - epoch
     - Epoch of the stream settings of the integration's first frame
   * - 127:112
     - node
     - Node identifier register
   * - 135:128
     - chunk
     - Packet number j within the dump
   * - 143:136
     - flags
     - Bits 4:0 are the OR of the first-channel flags of the frames left out.
       Bit 4 is also set when a word of this packet is incomplete. Bit 5 is
       set for a short integration. Bits 7:6 are 0.
   * - 151:144
     - contributors
     - 0
   * - 159:152
     - payload beats
     - 56, or 28 at N = 256
   * - 191:160
     - frames
     - Frames accumulated
   * - 207:192
     - stream epoch
     - 0
   * - 223:208
     - left out
     - Frames left out. Frames and left out add up to the frames of the
       integration.
   * - 511:224
     - reserved
     - 0

Every packet of one dump carries the same header except the chunk and flag
bit 4.

Flags and errors
----------------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
     - Seen as
   * - Frame whose first channel is flagged
     - Left out
     - Left out count, flag bits 4:0
   * - Flagged channel in an accumulated frame
     - Not added, word marked incomplete
     - Word bit 48, flag bit 4
   * - Single-bit error on a word read
     - Corrected
     - RAM group 10 (spectrometer) counters
   * - Double-bit error on a word read
     - The word restarts from this frame's contribution and is marked
       incomplete
     - Word bit 48, flag bit 4, RAM group 10 counters and ECC_CAPTURE
   * - No room in the output FIFO for a packet
     - That packet is dropped whole. The rest of the dump goes on.
     - CNT_SPEC_DROP, STATUS.out_drop

A word that was hit by a double-bit error holds the sums of the frames from
the failing read on, so it is a correct sum over fewer frames. The RAM is a
streaming buffer and is not scrubbed. A word that stays unused while the
stream runs at a shorter length keeps its stored zero, and a bit that flips in
it shows up after the next length change as a corrected word or as an
incomplete one.

A core reset clears the accumulator RAMs (one word per cycle, 7,168 cycles in
the default build) and every integration state. The unit ignores channels
until the clear ends, and starts the first integration at the next frame
start. The integration in progress and the dumps waiting in the output FIFO
are lost.

Registers and counters
----------------------

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - STREAM_SPEC_CFG.enable
     - Integrate and dump this stream, banked, clear after reset
   * - STREAM_SPEC_CFG.frames
     - Integration length in frames, banked, raised to 8,192 / N
   * - CNT_SPEC_DUMP
     - Integrations ended, counted when the first channel of the last frame
       is decided
   * - CNT_SPEC_DROP
     - Dump packets dropped at the output. A drop also sets STATUS.out_drop.

The register map is given in the interface specification.

Output load
-----------

A dump sends 64 bits per channel where an antenna packet sends 16, at the
channel rate of its last frame. The figures below follow from the format. At
the shortest integration of 256 points, one stream adds 29 beats per 8,192
samples (0.2 % of the output). At 8,192 points
the shortest integration is one frame, so every frame is dumped and the dumps
of four streams take 228 beats per 896 cycles (25 % of the output) next to the
antenna and beam packets. The 8,192-sample minimum bounds the dump load only
below 8,192 points. With ten tail beams in 8+8 the output is then nearly full,
and backpressure drops dump packets, which are counted. Set at least 32 frames
at 8,192 points if the dumps must survive backpressure.

Implementation
--------------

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
     - Time base, for the frame count reference
   * - ``sw_i``
     - in
     - one per stream, ``stream_sw_t``
     - Active and next stream settings with the switch count
   * - ``chan_valid_i``, ``chan_i``
     - in
     - one per stream, ``chan_t``
     - Channels from the channel stages
   * - ``inject_i``
     - in
     - ``ecc_inject_t``
     - Error injection for RAM group ``RamSpectrum``
   * - ``init_done_o``
     - out
     - logic
     - Every accumulator RAM is cleared
   * - ``ecc_o``
     - out
     - ``ecc_event_t``
     - Corrected or detected error, the lowest stream's address first
   * - ``out_valid_o``, ``out_o``
     - out
     - one per stream, ``spec_out_t``
     - Dumped words with chunk marks and header fields
   * - ``dump_o``
     - out
     - one per stream
     - Pulse for each integration that ends

Each stream has an ``ebc_ram_1r1w`` of 7 Nmax / 8 words of 49 bits (56 bits
stored with SECDED), which is 7,168 words and 401 kbit stored per stream in
the default build. A one-read one-write RAM is used because a channel needs a
read and a write and a stream delivers 7 channels per 8 slots, which is
exactly the limit of a one-port RAM. The channel waits 8 cycles while its
frame is decided, the word is read in the next cycle, the sum is formed two
cycles later when the read returns, and the word is written back in the cycle
after. Each word is accessed once per frame and the next access to it comes at least 256 samples
later, so the read-modify-write needs no forwarding.

The output packetizer keeps dump packets in a region of its own, described in
the packetizer document.

Verification
------------

``make test-spectrometer`` runs ``dv/unit/spectrometer`` with four streams in
the default build. The testbench drives the channel stream and the stream
settings, and connects the spectrometer to the output packetizer. A model
class in the testbench, written from this document, takes the channels that
the spectrometer samples and predicts every dump packet. Every packet on the
output must match its expected packet. An expected packet that never appears
must be matched by one CNT_SPEC_DROP event of its stream, and the dump pulses
must match the model's dumps. Channel values and saturations are random, and
frames and channels are flagged at random.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``lengths``
     - N = 256, 1,024 and 8,192 at once, integrations of 40, 9 and 2 frames,
       and 3 frames raised to 8 at 1,024 points
   * - ``flagged``
     - 45 % flagged frames and 25 % of frames flagged from a random channel on
   * - ``length_change``
     - An integration cut short by a change from 8,192 to 256 points and
       another by a change from 256 to 8,192 points, exactly one short dump each
   * - ``settings``
     - An integration length change cuts an integration short, an epoch-only
       change does not, and turning the spectrometer off ends the integration
       with one short dump and no dump after it
   * - ``backpressure``
     - The shortest integrations at 256 and 8,192 points with TREADY high 35 %
       of cycles and three stalls of 7,000 to 10,000 cycles, drops counted
       exactly
   * - ``double_bit``
     - Double-bit errors injected into the accumulator RAMs for 1,500 cycles.
       An incomplete word must equal the sum of the frames from some frame of
       its integration on.
   * - ``reset``
     - A core reset in mid-integration, TVALID low after it and whole dumps
       from the first integration after the RAM clear
   * - ``stop``
     - Every stream stopped by an arm, which ends every integration, and the
       final drop and dump counts

``make test-packetizer`` checks the dump packets of the output packetizer on
their own (cases ``spec_mixed`` and ``spec_full``).
