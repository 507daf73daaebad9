Resampler
=========

``ebc_resampler`` delays one stream by the model delay with a 24-tap,
1,024-phase interpolator. Every ingest sample is written into a 512-sample
circular window in SRAM. A 24-sample tap line is fed from the window through a
small queue, and for output count ``n = T - 144`` it holds the 24 inputs around
``n - dint``. The phase ``dfrac`` selects one word of the coefficient RAM, and
the multiply-add forms ``y(n)`` as the architecture document gives it
(Architecture, Resampler).

The unit is split into four modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ebc_resampler``
     - Count labels, delay accumulation, clamp, slip and jump control, tap line
   * - ``ebc_resampler_window``
     - Window RAM and feed queue
   * - ``ebc_resampler_coef``
     - Coefficient RAM and its table port
   * - ``ebc_mac_tree``
     - Two ``ebc_mac_sum`` trees, one per part of the complex sum, each with
       its operand register, 24 multiplies, adder tree, rounding and
       saturation (shared with the polyphase front end)

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - Core clock and active-low asynchronous reset
   * - ``time_i``
     - in
     - Time base. A cycle with ``slot`` and ``locked`` both high carries one
       sample with count T.
   * - ``sample_i``, ``fill_i``
     - in
     - The stream's 8+8 ingest sample and its fill flag
   * - ``sw_i``
     - in
     - Stream settings. Only ``enable`` of both banks, ``pending`` and ``at``
       are used.
   * - ``step_i``
     - in
     - Step record from the model evaluator. The phase fields are not used.
   * - ``inject_i``
     - in
     - ECC injection, acting on groups ``RamWindow`` and ``RamResCoef``
   * - ``scrub_step_i``
     - in
     - Scrub step for the coefficient RAM, 0 when left open
   * - ``tbl_req_i``, ``tbl_rsp_o``
     - in, out
     - Table requests for table 1 of this stream, and their answers
   * - ``init_done_o``
     - out
     - Both RAMs have cleared themselves, registered one cycle after the later
       of the two. No locked slot may arrive before it.
   * - ``out_valid_o``, ``out_o``
     - out
     - One output per locked slot, exactly 13 cycles after the slot
   * - ``clamp_o``, ``jump_o``
     - out
     - One-cycle event pulses, aligned with the output they belong to
   * - ``ecc_o``
     - out
     - Corrected and detected errors of window reads, with the word address
   * - ``ecc_coef_o``
     - out
     - Corrected and detected errors of coefficient reads, with the phase as
       the address

Window RAM
----------

The window is one ``ebc_ram_1p`` of 256 words. A word holds two samples, each
with its fill flag (34 data bits, 41 stored). Sample count c sits in word
``(c >>> 1) mod 256``, with the even count in the low half.

An even sample waits in a register until its odd partner arrives, and the pair
is written in the cycle after the odd sample's slot. If the even half is
missing (for example after a lock on an odd count), it is stored as a filled
zero. A word can be read as soon as its write has completed.

The port serves writes first. A read goes out in every cycle without a write
in which the feed queue has room, so the port plan over seven cycles (four
slots) is as follows.

.. list-table::
   :header-rows: 1

   * - Access
     - Per 4 samples
     - Samples moved
   * - Pair write
     - 2
     - 4
   * - Word read, steady delay
     - 2
     - 4
   * - Word read, at most
     - 5
     - 10

The tap line needs at most 8 samples per 4 outputs, so the spare read cycles
give the queue room to catch up after a flush.

A word read with a double-bit error is queued as two filled zero samples. A
single-bit error is corrected. Both are reported on ``ecc_o`` with the word
address, including reads that a flush later discards.

Tap line
--------

The tap line holds ``x[b]`` to ``x[b + 23]``, where ``b = n - dint - 12``, so
tap i is the input that coefficient ``h[dfrac][i]`` multiplies. For every
output the newest tap it needs is ``target = n - dint + 11``, and the line
takes from the queue as many samples as it lags that target, at most two,
and no more than the queue holds. The resampler asks the window for that
count and both sides take the same decision from the queue level
(``ebc_pkg::feed_pop``), so no path runs through the resampler from the
window's level to its pop.
With a steady delay it takes one sample per output, none when dint grows by
one and two when it shrinks by one, so an integer slip neither drops nor
repeats an output.

The queue holds 8 samples in count order, starting at the sample after the
newest tap. It never reads a word ahead of the write, and at the window edge
(dint = -128) the newest tap is ``x[T - 5]``, which is written at least four
slots before it is needed.

An output is flagged ``fill`` when any of its 24 taps came from a filled input
or from a window word with a double-bit error, or when its coefficient word
had a double-bit error. An output is flagged ``delay`` when its integer delay
was clamped or while the line is refilled.

Coefficient RAM
---------------

The coefficients sit in one ``ebc_ram_1p`` of 1,024 words in RAM group
``RamResCoef``, one word per phase. Tap i of a phase is held in bits
``16i + 15`` to ``16i`` as a 16-bit signed value with 14 fraction bits, so a
word has 384 data bits and 394 stored bits. A running output requests the
word of its phase in the third cycle after its slot, ``ebc_resampler_coef``
registers the request and reads the RAM in the fourth cycle, and the word
arrives with the taps two cycles later. The request register keeps the table
port's choice of a free cycle off the request input. Outputs of a stopped
stream do not read the RAM.

The datapath reads in four of every seven cycles while the stream runs, and
the table port uses the cycles it leaves free. The port takes one request at a
time and answers it with a one-cycle ``ack``, as the other table units do. It
splits ``TBL_INDEX = 24 p + i`` into the phase p and the tap i by a multiply
with the reciprocal of 3, because the unit has no divider.

.. list-table::
   :header-rows: 1

   * - Request
     - What the unit does
     - Cycle of ``ack`` with the RAM idle, the request's first cycle being 1
   * - Read
     - Reads the word and returns tap i, sign-extended, with ``ded`` set on a
       double-bit error
     - 5
   * - Write
     - Reads the word, replaces tap i with ``wdata[15:0]`` and writes the word
       back
     - 6
   * - Index at or above 24,576
     - Answers with zero and writes nothing
     - 3

Each datapath read in the way adds one cycle, and a read or a write waits at
most two cycles for a free one, so every request is answered well inside the
control block's 64-cycle limit. The unit answers only requests with table 1
and this stream's bit set, and only after the coefficient RAM has cleared.

A datapath read with a double-bit error makes the output zero and flags it
``fill``. ``ebc_resampler_coef`` hands such a word on as zeros, so every
product of the output is zero. The error stays until software rewrites the word, so every output at
that phase is flagged. A write into a word with a double-bit error stores the
merged word with a fresh code, and the other 23 taps keep the values that the
decoder returned. Rewrite all 24 taps of that phase to repair it. The error is
reported on ``ecc_coef_o`` at every read, including the one inside a write.

The RAM is cleared at reset, and a cleared table makes every output zero. You
must load the table before you start the stream.

Multiply-add
------------

The multiply-add is an instance of ``ebc_mac_tree``, the module that also
forms the polyphase sums. It holds one ``ebc_mac_sum`` for the real part and
one for the imaginary part, and both take the same coefficients. Each
registers its 24 samples and coefficients as they arrive and forms 24 products
of 16 x 8 bits in the next stage. Four adder stages follow, each with one add
per value: 24 to 12, 12 to 6, 6 to 3, then the rounding half (32) is added to
the third sum while the first two are added. The last stage adds the remaining
two, drops 6 bits and saturates to +-32,767 in the same cycle
(``RoundWithLastAdd``), so the operand register does not add to the unit's
latency. A refilled output and one whose coefficient word was lost are forced
to zero at the multiply, so they come out as exactly 0.

Refill
------

The line is refilled when the clamped dint changes by more than one between
consecutive outputs. The queue is flushed, the reader restarts 10 samples
behind the new target, and the line then takes up to two samples per output
until it reaches the target. The output at the new delay (n0) and the 23 after
it are zero and flagged ``delay``, and their ``fill`` flag is clear. ``jump_o``
pulses once with n0 when the stream is running at both n0 - 1 and n0.

The 10-sample lead lets the line finish full by n0 + 24 even when the delay
keeps moving. With rates from -0.5 to +0.42 samples per sample after a jump,
every output from n0 + 24 on is exact (``resampler_jump_fast`` in
``make test-resampler``). A faster rate can leave the line short at n0 + 24.
The outputs then stay zero and flagged ``delay`` until the line is full, which
differs from the 24 outputs that the architecture specifies.

A line that lags its target by more than 64 samples, or runs ahead of it, has
lost the time base (after reset or a relock). It is refilled in the same way
without a jump pulse.

Stream start and stop
---------------------

A stream starts at count S when ``sw_i`` is pending with the next bank enabled
and the current bank disabled, and ``sw_i.at`` is S. At output S - 30 the
resampler takes the integer delay of the step record for S, which the model
evaluator publishes by S - 32, and refills the line for it. Outputs S - 30 to
S - 1 use that delay, and output S latches the same record, so outputs are
exact from S and no jump is flagged.

Outputs of a stopped stream are produced in every slot, with the correct
``index``, but their data and flags carry no meaning and no events are
pulsed. When a stop moves the delay to 0, the line is refilled without a jump
pulse.

Delay
-----

The step record is latched when the output count equals ``step_i.start``, and
``delay_inc`` is added once per output after that, wrapping at 56 bits. The
64-bit compares of the output count with ``step_i.start`` and ``sw_i.at`` are
split into 32-bit halves over two stages.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle after the slot
     - Work
   * - Count
     - 1
     - n = T - 144 and n + 30
   * - Compare
     - 2
     - 32-bit compares with ``step_i.start`` and ``sw_i.at``
   * - Accumulate
     - 3
     - Latch the record or add ``delay_inc``, coefficient request
   * - Clamp
     - 4
     - dint and its clamp, start delay hold, coefficient read
   * - Steer
     - 5
     - Slip or jump, tap target
   * - Tap
     - 6
     - Refill or shift the tap line, coefficients arrive
   * - Operands
     - 7
     - Taps and coefficients registered in each ``ebc_mac_sum``
   * - Multiply
     - 8
     - 48 products
   * - Add
     - 9 to 12
     - First four adder levels with the rounding half
   * - Output
     - 13
     - Last add, shift, saturate, ``out_valid_o`` and ``out_o``

The output count is T - 144, and ``out_valid_o`` is asserted 13 core cycles
after the slot that carried T. The units after the resampler label samples by
their count, so the cycle latency does not enter any sample latency.

Default coefficients
--------------------

``dv/tests/cases/resampler_coef.memh`` holds a default table, one 16-bit word
per line in ``TBL_INDEX`` order, written by ``scripts/gen_resampler_coef.py``.
Each phase is a minimax fit over the useful band (+-0.4375 cycles per sample)
to the delay of its fraction, found by reweighted least squares. Phase 0 is
the unit impulse at tap 12, so integer delays pass the input unchanged, and
phase 1,024 - p is phase p reversed in time. A Kaiser-windowed sinc of 24 taps
is not used, because its error near the band edge stays above -40 dB for
window parameters (beta) from 3 to 7. Regenerate the table with:

.. code-block:: text

   python3 scripts/gen_resampler_coef.py

It needs NumPy and takes under a minute.

Verification
------------

``make test-resampler`` builds ``dv/unit/resampler`` and runs every case below
against a reference model written from the architecture's equations. The model
forms each output from the 24 inputs and the coefficients that the testbench
loaded, and it does not read the RTL. Step records are published every 64
samples, each exactly when the output count reaches its start minus 32. Each
case loads its coefficients through the table port before the stream starts,
checks every output's index, data, flags and events, one output per slot at the
fixed cycle latency, and checks that the case reached what it was written for.

Most cases load random coefficients (mostly within +-2,400, one in 256 at any
16-bit value), so the adder tree and saturation see full-width values. To keep
the run short, a case loads only the phases its delay profile reads, and the
others stay cleared in the RAM and in the model.

.. list-table::
   :header-rows: 1

   * - Case
     - What it drives
   * - ``resampler_cross``
     - A delay crossing integers inside a frame in both directions, with the
       count crossing 2^32, on the default coefficients
   * - ``resampler_ramp``
     - A ramp from -6.5 across 15 integers
   * - ``resampler_fast_slip``
     - Rates of +-0.9 samples per sample, slipping on most outputs
   * - ``resampler_clamp_high``, ``resampler_clamp_low``
     - Delays beyond +127 and below -128
   * - ``resampler_jump``
     - Three jumps, the last one into a rate of 0.2
   * - ``resampler_jump_fast``
     - Jumps into rates of -0.5 and +0.42 samples per sample
   * - ``resampler_fill``
     - Single and burst filled inputs
   * - ``resampler_start_positive``, ``resampler_start_negative``
     - Starts at delays 100.4 and -110.7
   * - ``resampler_ecc_single``, ``resampler_ecc_double``
     - Single-bit and double-bit injection on ten window samples
   * - ``resampler_reset``
     - A reset in mid-traffic, a table read issued in the first cycle after
       the reset and answered once the RAMs clear, a slot in the first cycle
       after they clear, a reload of the whole table while slots run, and a
       new start
   * - ``resampler_random``
     - Random segments, jumps, clamps and fill bursts on a fixed seed
   * - ``resampler_table``
     - A whole-table load, 676 read-backs before and during the run, indices
       past the table, and requests for other streams and tables that must
       stay unanswered
   * - ``resampler_coef_ded``
     - A double-bit error left in phase 300, one repaired in phase 700 by
       rewriting its taps, and a single-bit error in phase 900, each visited
       by a constant delay
   * - ``resampler_saturate``
     - Coefficients up to +-12,000, which saturate the output both ways

All 17 cases pass under ``make test-resampler``. Outputs of a stopped stream
are checked for their index and for the absence of events only.

Accuracy
--------

``make test-resampler-accuracy`` runs the same testbench on a stimulus file and
the default coefficients, so the RTL output is also checked bit for bit against
the model, and then measures the interpolation error in the useful band. The
input is one 1,024-sample period of band-limited noise with a flat spectrum
across +-0.4375 cycles per sample, quantized to 8 bits with an rms of 24 per
part. The
reference is the exact delay of that quantized input, by trigonometric
interpolation with ``numpy.fft``.

The delay takes 64 constant values, one in each 64th of the phase range, each
for 1,088 outputs. The last 1,024 outputs of each are compared with the
reference bin by bin, which is exact because input and error are periodic.
A ramp then moves the delay from 37.6 across 38 and back at 1/8,192 sample per
sample. Its error is measured with ``scipy.signal.welch`` (Blackman-Harris
window of 1,024) up to 0.4336 cycles per sample, which leaves out the four
bins at each band edge into which the window spreads the error outside the
band. The figure is the worst bin of either part, and the test passes when it
is at or below -40 dB.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Interpolation error, worst bin, constant delays
     - at or below -40 dB
     - -46.40 dB
     - ``make test-resampler-accuracy``
   * - Interpolation error, worst band average, constant delays
     - (none stated)
     - -50.44 dB
     - ``make test-resampler-accuracy``
   * - Interpolation error, worst bin up to 0.4336, moving delay across an
       integer
     - at or below -40 dB
     - -50.47 dB
     - ``make test-resampler-accuracy``

The moving-delay part does not measure the last four bins below the band edge,
where the constant-delay part finds its worst bin.
