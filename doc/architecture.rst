Architecture
============

Eburonia-BC is one node of a beamformer-channelizer ring. It takes one
antenna's two sub-bands in two polarizations as four complex streams of 8+8-bit
samples at 250 MS/s, tracks delay and fringe phase, channelizes every stream at
a length chosen at run time and sends the kept channels to the output stream.
The beams and the ring are described in the ring document.

The core clock is 437.5 MHz, exactly 7/4 of the sample rate. A slot strobe is
asserted in cycles 0, 2, 4 and 6 of every seven core cycles, and every stream
unit takes exactly one sample per slot. After the ingest the datapath has no
stall and no bubble. Missing input becomes flagged zeros, so every slot carries
a sample with a known count, and every latency in the node is a fixed number of
samples.

The numbers in this document are the ones the reference model uses. Where this
document gives an equation, the RTL must match it bit for bit.

Conventions
-----------

All arithmetic is two's complement. The following operators are used.

.. list-table::
   :header-rows: 1

   * - Notation
     - Meaning
   * - ``rnd(x, k)``
     - ``floor((x + 2^(k-1)) / 2^k)`` for k > 0, and x for k = 0 (round half up)
   * - ``sat(x, w)``
     - x limited to ``[-(2^(w-1) - 1), 2^(w-1) - 1]`` (symmetric saturation)
   * - ``x >>> k``
     - ``floor(x / 2^k)``
   * - ``mod``
     - the non-negative remainder

A complex value is stored with its real part in the low half of the word and
its imaginary part in the high half. The ``rnd`` and ``sat`` operators are
applied to the real and imaginary parts separately.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Takes
     - Gives
   * - Ingest and time base
     - ``ebc_ingest``
     - AXI4-Stream beats, 250 MHz domain
     - time base T, slot strobe, four 8+8 samples and a fill flag per slot
   * - Model evaluator
     - ``ebc_model_eval``
     - stream settings, T
     - one step record per stream every 64 samples
   * - Resampler
     - ``ebc_resampler``
     - ingest samples, step records
     - 16+16 samples with sample flags, count T - 144
   * - Phase rotator
     - ``ebc_rotator``
     - resampler samples, step records
     - 16+16 samples
   * - Polyphase front end
     - ``ebc_pfb``
     - rotator samples, prototype table
     - 18+18 samples with frame flags
   * - FFT
     - ``ebc_fft``
     - polyphase output
     - 18+18 bins in natural order with frame flags
   * - Channel stage
     - ``ebc_channel``
     - FFT bins, gain table
     - kept channels in 8+8 and 4+4 with their row and chunk marks
   * - Output packetizer
     - ``ebc_packetizer``
     - kept channels of every stream
     - 512-bit AXI4-Stream packets
   * - Control
     - ``ebc_control``
     - APB4
     - settings of every stream and beam, table access, counters, interrupt

The types that pass between units are defined in ``ebc_pkg``. A sample between
stream units carries the low 13 bits of its count (``index``). A unit that needs
the whole count rebuilds it from the time base with ``expand_count``, which
returns the count with the given low bits at or below a reference. The
reference is T minus the unit's latency plus a margin below 8,192 samples.

Time base and sample counts
---------------------------

The time base is a 64-bit count T in the core domain that advances by one in
every slot. After reset, or on a software relock, it locks to the first
eligible packet: T takes the packet's TUSER count minus the playout delay P
(default 32, at most 48), then runs free. In the slot in which the ingest
presents count T to the streams, it presents the FIFO head if the head's count
equals T, and a zero sample with the fill flag otherwise.

In each slot the ingest compares the count of the FIFO head with T.

* An equal count is taken.
* A count below T is stale. It is dropped and counted, and stale beats are
  drained at one per core cycle so that the head catches up with T.
* A count above T by at most the lock window (64) is a gap. The slot gets a
  flagged zero and the head waits.
* A count above T by more than the lock window is dropped and counted.

A run of stale drops, of out-of-window drops or of filled slots longer than the
loss-of-lock limit raises the loss-of-lock status. The runs are counted in
beats for drops and in slots for fills, and any taken beat ends every run.

A packet whose first beat is presented while TREADY is low is not used for
locking. After the core leaves reset the ingest discards every beat up to and
including the TLAST of a packet that was presented while TREADY was low, and
locks to the first packet after it. Without this a beat held through a long
reset would set T tens of samples behind the live input.

The playout delay P must be at least 2, so that the packet that sets T reaches
the head before its own slot. A beat is compared with T when it reaches the
head, so a beat queued behind on-time beats is judged against the T of that
moment. A packet whose first beat is presented while TREADY is low is
discarded up to its TLAST in every case, also when TREADY is low because the
FIFO is full. Loss of lock leaves the time base locked until software relocks.

Model evaluator
---------------

Each stream has a cubic delay polynomial in samples and a cubic phase
polynomial in turns, evaluated by forward differencing at a step of 64 samples.
A segment is four 48-bit forward differences per polynomial. Each difference
has its own binary point, chosen so that the values of a real observation fit.

.. list-table::
   :header-rows: 1

   * - Difference
     - Delay, fraction bits
     - Delay range
     - Phase, fraction bits
     - Phase range
   * - 0 (value)
     - 39
     - +-256 samples
     - 48 (unsigned)
     - one turn
   * - 1 (per step)
     - 55
     - +-2^-8 samples
     - 51
     - +-2^-4 turn
   * - 2 (per step squared)
     - 87
     - +-2^-40 samples
     - 79
     - +-2^-32 turn
   * - 3 (per step cubed)
     - 117
     - +-2^-70 samples
     - 113
     - +-2^-66 turn

The running sums are held exactly as integers in units of 2^-117 samples and
2^-113 turns. When a segment is loaded at count S, with differences D0 to D3 and
P0 to P3:

.. code-block:: text

   A0 = D0 * 2^78     A1 = D1 * 2^62     A2 = D2 * 2^30     A3 = D3
   B0 = P0 * 2^65     B1 = P1 * 2^62     B2 = P2 * 2^34     B3 = P3

A is 144 bits signed and wraps. B0 is 113 bits unsigned and wraps (one turn).
B1 to B3 are 120 bits signed. At the end of every step all sums update together
from their old values:

.. code-block:: text

   A0 += A1    A1 += A2    A2 += A3
   B0 += B1    B1 += B2    B2 += B3   (B0 modulo 2^113)

The step record for step k (first sample count S + 64k) is computed from the
sums after k updates:

.. code-block:: text

   delay     = sat56(A0 >>> 77)           56 bits, 40 fraction bits
   delay_inc = (A1 >>> 83) mod 2^48        48 bits signed, 40 fraction bits
   phase     = B0 >>> 81                   32 bits, turns
   phase_inc = (B1 >>> 87) mod 2^32        32 bits, turns per sample

``sat56`` limits to the 56-bit signed range. The delay of sample n within step k
is ``d(n) = delay + (n - S - 64k) * delay_inc`` and its phase is
``theta(n) = (phase + (n - S - 64k) * phase_inc) mod 2^32``. Both are formed by
adding the increment once per sample.

``sat56`` is ``sat(x, 56)`` from the conventions, so the smallest delay is
-(2^55 - 1).

Each stream's record is published on ``step_o``. The record of the step that
starts at count X is shown while the time base T runs from X + 112 to X + 175,
that is from resampler output count X - 32 to X + 31. A consumer latches it
when its sample's count equals ``start``. The switch count of a pending change
is a multiple of 64.

A segment is loaded when a bank whose load bit is set becomes active, and when
a stream starts. Otherwise the running sums go on, so a change that leaves the
load bit clear keeps the model continuous.

The error for a 10 s segment (K = 3.9 x 10^7 steps) comes only from the
quantization of the loaded differences. With each difference rounded to its
LSB, the delay error is below ``2^-40 + K 2^-56 + K^2/2 2^-88 + K^3/6 2^-118``,
which is 7 x 10^-10 samples, and the phase error is below
``2^-49 + K 2^-52 + K^2/2 2^-80 + K^3/6 2^-114``, which is 1.3 x 10^-8 turn. The
step record adds at most 2^-40 samples and 2^-32 turn of truncation, and the
per-sample increments add at most 64 x 2^-40 samples and 64 x 2^-32 turn within
a step.

Resampler
---------

Each stream writes its ingest samples into a 512-sample circular window at
count T. In the slot in which the ingest presents T, the resampler produces
output n = T - 144. With ``dint = d(n) >>> 40`` and ``dfrac`` the next 10 bits,
output n is the input interpolated at n - d(n):

.. code-block:: text

   y(n) = sat16(rnd(sum_{i=0..23} h[dfrac][i] * x[n - dint - 12 + i], 6))

The coefficients ``h[p][i]`` (1,024 phases p of 24 taps i) are 16-bit signed
values with 14 fraction bits, loaded per stream as table 1. A coefficient of
16,384 at tap 12 and zeros elsewhere passes ``x[n - dint] * 2^8``, so an 8-bit
input sample becomes a 16-bit sample with 8 fraction bits. dfrac is taken from
d(n) also when dint is clamped.

Delay window
   The integer delay covers -128 to +127. An integer delay outside that range
   is clamped to it, the output is flagged ``delay`` and the clamp is counted.

Tap line
   Between consecutive outputs the tap line advances by one sample, by none
   when dint grows by one and by two when it shrinks by one. One output is
   produced per input, so an integer slip never drops or repeats an output.

Jump
   When dint (after clamping) changes by more than one between consecutive
   outputs, the tap line is refilled. Outputs n0 to n0 + 23, where n0 is the
   first output at the new delay, are zero, flagged ``delay`` and not flagged
   ``fill``. The jump is counted when the stream runs at both n0 - 1 and n0.
   If the delay moves by more than 10 samples during these outputs, further
   outputs stay zero and flagged ``delay`` until the tap line is full. A model
   never moves that fast, because 10 samples in 24 is 0.4 samples per sample.

Stopped stream
   Outputs of a stopped stream keep their count but carry no defined data or
   flags, and no clamp or jump is counted for them. The polyphase front end
   takes no term from before the start, so they never reach the output.

Stream start
   At the start count S of a stream the tap line is already filled for the
   first output, so outputs are exact from S and no jump is flagged.

Filled input
   An output is flagged ``fill`` when any of the 24 inputs
   ``x[n - dint - 12]`` to ``x[n - dint + 11]`` was a filled zero.

RAM errors
   A window word read with a double-bit error gives two filled zero inputs.
   An output whose coefficient word is read with a double-bit error is zero
   and flagged ``fill``.

Counts that the ingest never presented (before the lock) read as filled
zeros. A clamp is counted once per clamped output. A jump during the 24
zeroed outputs is counted again and restarts the 24 outputs. An output zeroed
by a refill never carries the ``fill`` flag. ``d(n)`` is formed in
64 bits. Requantizer saturations are counted in every frame, refill frames
included.

Phase rotator
-------------

The rotator keeps a 32-bit phase ``theta(n)`` per stream as the model
evaluator section gives. A 32-bit Fibonacci LFSR per stream,
``next = {state[30:0], state[31] ^ state[21] ^ state[1] ^ state[0]}``, is set to
``32'hACE1_0000 | s`` for stream s at the stream's start count and advances
once per sample. The state used for sample n is the state after n - S
advances. With dither enabled, ``r = state[19:0]``, otherwise r = 0.

.. code-block:: text

   a = ((theta(n) + r) mod 2^32) >>> 20          12-bit address
   q = a[11:10]                                    quadrant
   i = a[9:0]
   Q[i] = round((2^17 - 1) * sin(2 pi (i + 0.5) / 4096)),  i = 0..1023

.. list-table::
   :header-rows: 1

   * - q
     - sin
     - cos
   * - 0
     - Q[i]
     - Q[1023 - i]
   * - 1
     - Q[1023 - i]
     - -Q[i]
   * - 2
     - -Q[i]
     - -Q[1023 - i]
   * - 3
     - -Q[1023 - i]
     - Q[i]

``round`` here is to the nearest integer, half away from zero, as the table
generator computes it. The output is ``x * exp(j 2 pi theta)``:

.. code-block:: text

   y.re = sat16(rnd(x.re * cos - x.im * sin, 17))
   y.im = sat16(rnd(x.re * sin + x.im * cos, 17))

The sample flags pass through unchanged.

Polyphase front end
-------------------

A stream of length N = 2^m (m = 8 to 13) is cut into frames that start at
counts that are multiples of N. Frame f holds the rotator outputs
``x[fN]`` to ``x[fN + N - 1]``. With Nmax the largest length of the build
(8,192 in the default build), the prototype table holds ``P[k][j]``,
k = 0..7, j = 0..Nmax-1, as 18-bit signed values. For branch b of frame f:

.. code-block:: text

   v_f[b] = sat18(rnd(sum_{k=0..7} P[k][b * Nmax/N] * x[(f - 7 + k) N + b], 16))

k = 7 is the newest frame. A term whose sample lies before the stream's start
count, or before the count of its last length change, is zero. History is kept
in seven delay-line banks of Nmax words, and a shorter N reads the table with a
stride of Nmax/N, so one table serves every length.

Frame flags
   ``refill`` is set on the first seven frames after a start or a length
   change. ``fill`` and ``delay`` are set on frame f when any sample in
   ``x[(f-7)N]`` to ``x[fN + N - 1]`` that is not before the start carries
   that sample flag.

After a length change, ``fill`` and ``delay`` count only samples at or after
the change, as after a start.

Length change
   A length change lands at a switch count C that is a multiple of 512 and a
   frame boundary at both lengths, so no frame straddles C. Every unit takes the
   settings of a sample from the count of the frame it belongs to, not from the
   time it is processed. Frames before C are therefore finished at the old
   length, frames from C on are computed at the new length, and both kinds are
   in flight together for up to 2 Nmax samples. In the polyphase front end the
   last old frame ends with count C - 1, and frame C is the first of the seven
   refill frames at the new length.

FFT
---

The FFT is a radix-2^2 single-path delay-feedback pipeline of thirteen stages
for 8,192 points (log2 Nmax stages in a smaller build, which keeps the last
ones). Stage s (1 to 13) has a span of 2^(13-s). A length N = 2^m
bypasses the first 13 - m stages, which pass their data through their delay
lines, so the latency is the same for every length. Even stages are butterflies
(BF2I). Odd stages are BF2II butterflies, except that for odd m the first
active stage (s = 14 - m) is a plain radix-2 butterfly followed by a full
twiddle. A twiddle multiplier follows every odd stage up to 11.

The same result is written here as an in-place computation on an array ``a`` of
N values in natural order. Each butterfly output is scaled and saturated. A butterfly of span L belongs
to stage s = 13 - log2(L) and uses bit s - 1 of the stream's 13-bit scaling
schedule as ``scale(L)`` (0 or 1):

.. code-block:: text

   bf(u) = sat18(rnd(u, scale(L)))

For odd m, the first stage (span L = N/2) is a radix-2 stage:

.. code-block:: text

   for j in 0..L-1:
     u = a[j]; v = a[j+L]
     a[j]   = bf(u + v)
     a[j+L] = tw(bf(u - v), j, N)

Then every pair of stages handles sub-blocks of size M, from M = 2^(2 floor(m/2))
down to M = 4. For each block base B and each n in 0..M/4-1:

.. code-block:: text

   x0 = a[B+n]; x1 = a[B+n+M/4]; x2 = a[B+n+M/2]; x3 = a[B+n+3M/4]
   t0 = bf(x0 + x2); t2 = bf(x0 - x2)          BF2I, span M/2
   t1 = bf(x1 + x3); t3 = bf(x1 - x3)
   t3' = -j * t3                                exact
   a[B+n]        = tw(bf(t0 + t1), 0*n, M)     BF2II, span M/4
   a[B+n+M/4]    = tw(bf(t0 - t1), 2*n, M)
   a[B+n+M/2]    = tw(bf(t2 + t3'), 1*n, M)
   a[B+n+3M/4]   = tw(bf(t2 - t3'), 3*n, M)

A twiddle with index 0 is the identity, so the M = 4 pair has none. Otherwise

.. code-block:: text

   e  = e_in * 8192 / M   (an index into the 8,192-point table)
   C  = sat18(round(2^17 cos(2 pi e / 8192)))
   S  = sat18(round(2^17 sin(2 pi e / 8192)))
   tw(u).re = sat18(rnd(u.re * C + u.im * S, 17))
   tw(u).im = sat18(rnd(u.im * C - u.re * S, 17))

which multiplies by ``exp(-j 2 pi e / 8192)``. ``round`` is to the nearest
integer, half away from zero. After the last stage,
``a[bitrev_m(k)]`` holds bin k, where bitrev_m reverses the low m bits. Bin k
is ``sum_b v[b] exp(-j 2 pi b k / N)`` up to scaling and rounding.

Any saturation in the polyphase sum, ``bf`` or ``tw`` while computing a frame sets that frame's
``overflow`` flag and is counted once per frame. The reorder buffer holds
2 Nmax words (16,384) and returns every frame in kept-channel order with a fixed
latency of Nmax samples (8,192) for every length. The kept channels of a frame
leave in seven of every eight slots, so a row of 14 channels takes 16 slots.

When the length changes at C, the last old frames are still in the FFT delay
lines and in the reorder buffer while frame C enters. Each stage, twiddle and
reorder access uses the length, enable and scaling schedule of the frame that
the word belongs to, so the old frames leave complete with their old settings
and the new frames follow them. The delay lines and the reorder buffer have the
same latency at every length, so the output periods of consecutive frames
abut across C. No frame is dropped, shortened or merged. An old frame and a new
one share a reorder bank when C is not a multiple of Nmax, and they occupy
different words of it.

A double-bit error read from an FFT delay line sets ``ecc`` on the frame that
the word belongs to. A double-bit error on a reorder read sets ``ecc`` on that
channel and on every later channel of the frame.

Channel stage
-------------

The channel stage keeps the 7N/8 channels of the useful band and drops the
oversampled eighth at the band edges. Kept channel c (0 to 7N/8 - 1) runs from
the lowest frequency to the highest and is FFT bin
``k = (c - 7N/16) mod N``, so kept channel 0 sits at -7/16 of the sample rate
for every N. With G[c] the complex gain from the stream's active gain bank
(16+16 bits, unity is 256):

.. code-block:: text

   z  = X[k] * G[c]                    (complex product, exact)
   c8 = sat8(rnd(z, 18))               always, to the skew buffer and spectrometer
   c4 = sat4(rnd(z, 22))
   output copy = c8 or c4 by the stream's format

A channel whose 8+8 result saturated in either part is counted once as a
requantizer saturation.

Kept channels are grouped in rows of 14, which is 16 samples of time for every
N. A chunk is 32 rows (448 channels, 512 samples of time). A frame of N = 512
or more has N/512 chunks, and chunk j of frame f holds kept channels 448j to
448j + 447 and has the timestamp fN + 512j. At N = 256 one chunk holds two
frames, channels 0 to 223 of frame 2g and then those of frame 2g + 1, and its
timestamp is 512g. A chunk's flags are the OR of its frames' flags.

The settings of a channel (length, gain bank, format, epoch and enable) are
those in force at the count fN of its frame. The last old frames reach the
stage long after frame C has entered the polyphase front end, and they still
use the old gain bank and the old chunk layout. A switch count is a multiple of
512, so at N = 256 it always falls between two chunks and a chunk never mixes
lengths.

Output packetizer
-----------------

The output is a 512-bit AXI4-Stream on the core clock. Each packet is one
header beat followed by its payload, and packets are never interleaved. An
antenna packet carries one chunk of one stream. Its payload is 14 beats of 32
channels in 8+8 (channel i of a beat in bits 16i+15 to 16i) or 7 beats of 64
channels in 4+4 (bits 8i+7 to 8i), in kept-channel order. The header layout
is given in the interface specification.

The packetizer has an output FIFO of 256 beats in SRAM. A packet is written to
it only when the whole packet fits. A packet that does not fit is dropped whole
and counted, so a packet is never cut. With TREADY high, a packet's header
leaves a fixed number of cycles after its chunk's last channel, plus at most
(NumStreams - 1) x 15 cycles while packets of other streams leave first.

The channel stage picks each bin's settings by its frame count. A double-bit
error in a gain read sets ``ecc`` on that channel and on the later channels of
its frame. Every channel carries its own frame's flags, and a packet header
holds their OR.

Space for an antenna packet is reserved when its chunk's first channel
arrives. If the packet does not fit then, the chunk is dropped whole and
counted. Packets of one stream leave in chunk order, and the order between
streams is free. A chunk that breaks off or overruns is dropped and counted.

Settings and banks
------------------

Every run-time setting belongs to a target, which is one of the four streams
or one of the ten beams. Each target has two banks. One is active and the other
is the shadow that software writes. The control block hands every unit, per
target, the active bank (``cur``), the shadow bank (``next``), the count C at
which the shadow takes over (``at``) and whether an arm is outstanding
(``pending``), in ``stream_sw_t`` and ``beam_sw_t``. Each unit picks the bank
by comparing the count of the data in hand with ``at``, so a setting changes
exactly when count C reaches the unit. A stream bank selects its gain table
bank with ``gain_bank``, so the gain tables need no bank select of their own.

Stream enable is a banked setting like any other, so a stream starts and stops
by an arm, at a frame boundary. The active bank can never be written.

Arms and landings
-----------------

``ebc_commit`` keeps, per target, whether an arm is pending or draining, its
count C and the active bank. An arm names a set of targets and C. It is
checked in a fixed pipeline of four stages against the rules of the interface
specification (guard of 1,024 samples, one arm per count, one arm per target,
chunk and frame boundaries at both lengths, 8,192 for beams, a known target
set and a locked time base). An accepted arm sets ``pending`` for its targets,
so every unit switches banks for data with counts at or above C.

Once T reaches C + 8 Nmax, count C has left every unit of every target, the
ring's deadline included, and the arm is released. The shadow bank becomes
active, and the released bank is overwritten in the same cycle with a copy of
the new active bank whose model load bit is clear. Registers copy in one
cycle. No table is copied, because the copy keeps ``gain_bank``. Only a
segment written since the last release can restart the delay and phase model,
so an arm that changes only a gain leaves the model continuous, and a later
arm never reverts a setting.

The shadow banks of the named targets are locked from the arm command until
the copy, and a write to them returns PSLVERR. The gain table banks selected
by the active and the shadow bank of a locked stream are locked as well.
Without the lock a write made after the check could land a length that the
check never saw, or reach two units that meet count C about 16,000 samples
apart with different values.

The 64-bit compares of the engine are split into 32-bit halves over two
stages. The time base passes a shared two-stage pipeline that forms T,
T + 256 and T - 8 Nmax once for every target, and each target compares its C
with them, so an arm shows as draining, and is released, in the fourth cycle
after T reaches its count.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Samples
   * - ingest slot T
     - resampler output
     - 144
   * - polyphase input of count fN + u + 2 Nmax - 1
     - kept channel in slot u = c + floor(c/7) of frame f
     - 0, plus a fixed pipeline of 95 core cycles (70 in a 1,024-point build)
   * - kept channel leaving the FFT
     - the same channel leaving the channel stage
     - 12 core cycles

Both figures hold for every N of the build and across a length change.

The latencies of the later units are given in their implementation notes.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
     - Counted
   * - Gap in the input counts
     - Flagged zeros until the next packet's count
     - per node and per running stream
   * - Stale or out-of-window beat
     - Dropped
     - per node and per running stream
   * - Refused arm or cancel
     - Not armed, reason code
     - per node
   * - Delay outside the window
     - Clamped, outputs flagged
     - per stream
   * - Delay jump
     - Tap line refilled, 24 outputs zeroed and flagged
     - per stream
   * - FFT stage overflow
     - Saturated, frame flagged
     - per stream, once per frame
   * - Stream start or length change
     - Seven refill frames flagged
     - no
   * - Requantizer saturation
     - Saturated
     - per stream
   * - Output FIFO full
     - Packet dropped
     - per stream
   * - Single or double-bit RAM error
     - Corrected, or flagged and captured
     - per RAM group

RAMs and error protection
-------------------------

Every array over 4,096 bits sits behind ``ebc_ram_1p`` or ``ebc_ram_1r1w``.
Both store each word with an extended Hamming code (SECDED), read with a fixed
latency of two cycles, and report a corrected single-bit error or a detected
double-bit error with the address. Both use the same read stage
(``ebc_ram_ecc_read``), which decodes the word, reports the error and
registers the result. After reset every word is cleared to zero, one word per
cycle, and the RAM takes no request until ``init_done_o`` is set.

``ebc_ram_1r1w`` has two options for a RAM that is tiled from many macros.
Both are off unless the instance sets them, and neither changes what the
ports return. With ``RegisterWrite`` every bank of tiles keeps its own copy of
the write enable and word address, loaded only by a write to that bank, and the
write data is registered once. The tiles therefore take each write one cycle
late, and a read of the word written in the cycle before is answered from a
forwarding register. With ``ReadAhead`` you give each read one cycle before it
is made, and every bank registers its own copy of the read address, so the
data arrives three cycles after ``rd_en_i``. A read of the word written in the
same cycle still returns the old word. The receive queues and the skew buffer
of the ring use both options.
A one-port RAM serves at most 7 accesses per 4 samples. A background
scrubber walks the long-lived tables (resampler coefficients, prototype and
gains) in free RAM cycles, writes back corrected words and reports double-bit
errors. It drops a write-back when software or the datapath wrote the word
after the scrubber read it. The scrubber document gives its rate and timing.
For testing, the injection input inverts one or two stored bits of every word
that a user writes to a RAM of the selected group while it is enabled. Scrub
write-backs are not inverted.
