FFT
===

``ebc_fft`` is a radix-2^2 single-path delay-feedback pipeline with one stage
per bit of the largest length, followed by a reorder buffer that returns the
kept channels of every frame. Stage s (1 to 13) has a span of ``2^(13-s)``. A
build with a smaller ``MaxLog2N`` keeps stages ``14 - MaxLog2N`` to 13, so the
spans, the scaling bits and the twiddle indices are the same in every build.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - Core clock and asynchronous active-low reset
   * - ``time_i``, ``sw_i``
     - in
     - Time base and stream settings, used as in the polyphase front end
   * - ``in_valid_i``, ``in_i``
     - in
     - Polyphase output, one branch per slot, frame flags on the last branch
   * - ``inject_i``
     - in
     - Error injection for the ``RamFftDelay`` and ``RamReorder`` groups
   * - ``init_done_o``
     - out
     - Every RAM of the unit has been cleared
   * - ``ecc_o``
     - out
     - RAM error events, [0] delay lines and [1] reorder buffer
   * - ``out_valid_o``, ``out_o``
     - out
     - Kept channel, its frame index (fN modulo 8,192) and the frame flags, on every channel
   * - ``overflow_o``
     - out
     - One-cycle pulse with channel 0 of every frame whose ``overflow`` flag is set

Stages
------

Every stage works on the stream in natural position order and delays it by its
span. In the first half of each block of two spans the stage writes the input
into its delay line and sends out the word that leaves the line. In the second
half it forms the butterfly of the leaving word and the input, sends the sum
and writes the difference back. A stage is active when ``s >= 14 - m`` for a
length ``N = 2^m``. An inactive stage only writes and sends, so the latency of
the pipeline is the same for every length.

.. list-table::
   :header-rows: 1

   * - Stage
     - Butterfly
     - Twiddle after the stage
   * - Even
     - BF2I
     - none
   * - Odd, first active stage of an odd length
     - radix 2
     - ``j * 8192/N`` on the second half
   * - Other odd stages
     - BF2II, with the fourth quarter multiplied by -j
     - 0, 2n, n, 3n by quarter, times ``2^(s-2)``
   * - 13
     - BF2II
     - none

Each butterfly output is ``sat18(rnd(u, scale))`` with bit s - 1 of the
stream's schedule. The rounding carry goes into the adder, so a butterfly takes
one cycle, which the delay line of span 1 needs when two slots are one cycle
apart. A twiddle with index 0, and every twiddle behind an inactive stage, passes
the word unchanged. The other twiddles read the cosine and sine from an
eighth-wave table of 1,025 entries (``ebc_fft_twiddle_rom``, written by
``scripts/gen_twiddle.py``, which checks every index of the 8,192-point circle
against the direct formula). The multiplier takes eight cycles: index, fold,
table, sign, four multiplies, two adds, round and saturate.

Delay lines
-----------

A delay-line word holds 36 data bits and the five frame flag bits. A line of
128 words or more is a one-read one-write RAM (``RamFftDelay``), and a shorter
line is a shift register of flops (64 x 41 = 2,624 bits at most). A RAM line is
read in the sample's slot, and the butterfly meets the read data two cycles
later, when the difference is written back. The same address is read again
one span later, so the write always lands first. In ``make synth`` every RAM
line is built from ASAP7 ``fakeregfile_128x64`` one-read one-write macros (one
tile per 128 words), while the shorter lines stay in flops.

The RAM lines are cleared after reset, but the flop lines have no reset. A
stopped stream is still clocked once the time base locks, so it carries their
power-up words with the enable bit low until the lines are flushed, and a start
lands only after that. The reorder buffer reads only blocks with enable set, so
these words never reach the output, and the stage's input assertion checks only
samples of enabled frames.

.. list-table::
   :header-rows: 1

   * - Span
     - Line
     - Reads and writes per 4 samples
   * - 4,096 to 128
     - one-read one-write RAM
     - 4 and 4, on separate ports
   * - 64 to 1
     - flops
     -

A word also carries the frame flags through the stages. The polyphase flags
enter on the last branch of the frame. A saturation in a butterfly or a twiddle
sets ``overflow`` on the words it produced, and a double-bit error in a delay
line sets ``ecc`` on the word read. Every output word of a frame depends on
every input word, and the reorder buffer ORs the flags of the whole frame.

The stream settings of the word that leaves a stage are those of the input one
span earlier. Settings change only at frame boundaries, and two changes of one
stream are always more than a span apart, so each stage keeps one pending
change with a countdown instead of a delay line (``ebc_fft_cfg_delay``).

Reorder buffer
--------------

The buffer is two one-port banks of Nmax words of 36 bits (``RamReorder``).
Let the tag of a word be its count modulo 8,192 as it leaves the last stage.
Bank ``(tag / Nmax) mod 2`` takes the writes of one stretch of Nmax tags while
the other bank is read, so every bank sees one access per slot.

.. list-table::
   :header-rows: 1

   * - Side
     - Address within the bank
   * - Write of position p of frame f
     - ``(fN mod Nmax) + bitrev_m(p)``
   * - Read in slot u of frame f
     - ``(fN mod Nmax) + ((c - 7N/16) mod N)``, with ``c = u - floor(u/8)``

The read side runs Nmax slots behind the write side, so frame f is read from
tag ``fN + Nmax`` onwards, after all its words have been written. Slots with
``u mod 8 = 7`` read nothing and send nothing. The length, the enable and the
frame flags are recorded per block of 256 tags when they are written and looked
up by the read side, so frames of different lengths can follow one another in
the buffer. A disabled frame is not sent.

A double-bit error on a reorder read sets ``ecc`` on that channel and on every
later channel of the frame, because the earlier channels have already left.

Length change
-------------

A switch count C is a frame boundary at both lengths, and every word carries
the settings of its own frame from the bank select onwards. When frame C enters
stage 1, the stages still hold the last old frames, and each stage keeps
serving them with their own settings.

* A stage that is active for a word pairs it with a word of the same frame,
  because its block of two spans is at most one frame long and C is a
  multiple of the frame length. A stage that is inactive for both lengths
  passes the words through, so a block that straddles C only delays them.
* The settings of the word that leaves a stage come from the one pending
  change of ``ebc_fft_cfg_delay``, which switches exactly one span after the
  word of count C entered.
* The reorder buffer writes a frame into the words ``(fN mod Nmax)`` to
  ``(fN mod Nmax) + N - 1`` of its bank and records the length and enable of
  every block of 256 tags. The read side looks the length up from the block
  it reads, so it reads the old frames at the old length and frame C at the
  new one. When C is not a multiple of Nmax, the last old frame and frame C
  sit in different words of the same bank.

The channels of the last old frame leave in the slots up to polyphase input
count ``C + 2 Nmax - 2``, and channel 0 of frame C leaves in the slot of count
``C + 2 Nmax - 1``. The latency is unchanged, and no slot carries two frames or
none.

Latency
-------

Kept channel c of frame f leaves in slot ``u = c + floor(c/7)`` of the frame's
output period. Counted from the input of the polyphase front end, it leaves a
fixed number of core cycles D after the slot in which ``ebc_pfb`` takes count
``fN + u + 2 Nmax - 1``. The ``2 Nmax - 1`` samples are the delay lines
(``Nmax - 1``) and the reorder buffer (Nmax). D is the register pipeline of the
two units.

.. list-table::
   :header-rows: 1

   * - Build
     - Lengths
     - D (core cycles)
     - Channel stage output (core cycles)
     - Measured by
   * - ``MaxLog2N = 10``
     - 256, 512, 1,024
     - 70
     - D + 12
     - ``make test-channelizer``
   * - ``MaxLog2N = 13``
     - 256 to 8,192
     - 95
     - D + 12
     - ``make test-channelizer``

D does not depend on N, and a case fails when any channel of any frame leaves
at another offset, so the latency is also unchanged across a length change.

Scaling schedule
----------------

Use the schedule ``13'h1555``, which scales stages 1, 3, 5, 7, 9, 11 and 13.
Inactive stages ignore their bits, so the same value serves every length and
scales about half of the active stages. The noise power of a frame doubles in
every unscaled stage and halves in every scaled one, so the level stays near
the polyphase output level. With 8-bit Gaussian input of a standard deviation of
32 LSB and a Hann-windowed sinc prototype scaled to 18 bits, no stage
saturates.

Measured results
----------------

Every case below is one line of ``make test-channelizer``. The output is
compared bit for bit with a reference model written from the numeric
specification, with random prototypes, random scaling schedules, frames of
changing level and sparse flagged samples. The testbench also runs the channel
stage behind the FFT with random gains, and every case checks its outputs, its
chunk marks and its latency against the same model. In the cases with length
changes, every length has its own schedule, gain bank, format and epoch, and a
flagged sample is placed just before every change. The testbench loads the
prototype and gain tables before the stream starts, and every other table
request starts in the cycle after the previous ``ack``, so the unit test does
not make a table access wait for the datapath. The top-level tests load the
tables while the datapath runs.

.. list-table::
   :header-rows: 1

   * - Case
     - Build
     - Result
   * - N = 1,024, 512 and 256, random schedules
     - ``MaxLog2N = 10``
     - exact, flags and overflow pulses as predicted
   * - N = 1,024 without scaling, every frame saturates
     - ``MaxLog2N = 10``
     - exact, every frame flagged and counted
   * - Double-bit errors injected into one quarter frame of history
     - ``MaxLog2N = 10``
     - the seven frames that read it are flagged ``ecc``
   * - Single-bit errors injected into the delay-line RAMs for a quarter
       frame (``ecc_delay_n1024``)
     - ``MaxLog2N = 10``
     - exact, corrections reported by the FFT, no frame flagged ``ecc``
   * - Single-bit errors injected into the reorder buffer for a quarter frame
       (``ecc_reorder_n1024``)
     - ``MaxLog2N = 10``
     - exact, corrections reported by the FFT, no frame flagged ``ecc``
   * - Length change from 1,024 to 512 points at an armed count
     - ``MaxLog2N = 10``
     - exact, seven refill frames, latency unchanged
   * - Length changes 1,024 to 256 to 1,024 (``resize_n1024_n256_n1024``)
     - ``MaxLog2N = 10``
     - exact, seven refill frames after every change, latency unchanged
   * - Length changes 512 to 256 at a count of 512 modulo Nmax, then 1,024
       (``resize_n512_n256_n1024``)
     - ``MaxLog2N = 10``
     - exact, seven refill frames after every change, latency unchanged
   * - N = 1,024 with every word of the flop delay lines powered up at
       -131,072 (``powerup_lines_n1024``)
     - ``MaxLog2N = 10``
     - exact, no assertion fires while the stopped stream flushes the lines
   * - N = 8,192, random schedule
     - ``MaxLog2N = 13``
     - exact
   * - Length changes 8,192, 256, 8,192, 512, 2,048 (at 2,048 modulo Nmax),
       4,096, 256 (at 4,096 modulo Nmax), 1,024 (``lengths_max8192``)
     - ``MaxLog2N = 13``
     - exact, seven refill frames after every change, latency unchanged
   * - Arithmetic noise below the input quantization noise, N = 8,192, schedule ``13'h1555``
     - ``MaxLog2N = 13``
     - 36.8 dB (target at least 20 dB)

The accuracy case feeds 8-bit Gaussian samples with a standard deviation of 32
LSB, scaled by 2^8, and compares three valid frames with a floating-point
polyphase filter and ``numpy.fft`` on the same input and coefficients. The
input quantization noise is the response of that filter to 1/12 LSB^2 per part
and sample, computed from the coefficients.

The testbench does not yet cover a stream stop, double-bit errors in the FFT
delay lines or the reorder buffer, table access while the stream runs, or a
reset in mid-traffic.
