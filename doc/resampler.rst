Resampler
=========

``ebc_resampler`` delays one stream by the integer part of the model delay.
Every ingest sample is written into a 512-sample circular window in SRAM. A
24-sample tap line is fed from the window through a small queue, and the
output is the centre tap, ``y(n) = x[n - dint] * 2^8``, for output count
``n = T - 144``. The 24-tap interpolator is not built yet. When it is added, it
reads the same tap line and the same flags.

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
     - ECC injection, acting on group ``RamWindow``
   * - ``init_done_o``
     - out
     - The window RAM has cleared itself. No locked slot may arrive before it.
   * - ``out_valid_o``, ``out_o``
     - out
     - One output per locked slot, exactly 7 cycles after the slot
   * - ``clamp_o``, ``jump_o``
     - out
     - One-cycle event pulses, aligned with the output they belong to
   * - ``ecc_o``
     - out
     - Corrected and detected errors of window reads, with the word address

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

The tap line holds ``x[b]`` to ``x[b + 23]``, where ``b = n - dint - 12``. Tap 12
is the centre tap. For every output the newest tap it needs is
``target = n - dint + 11``, and the line takes from the queue as many samples
as it lags that target, at most two. With a steady delay it takes one sample
per output, none when dint grows by one and two when it shrinks by one, so an
integer slip neither drops nor repeats an output.

The queue holds 8 samples in count order, starting at the sample after the
newest tap. It never reads a word ahead of the write, and at the window edge
(dint = -128) the newest tap is ``x[T - 5]``, which is written at least four
slots before it is needed.

An output is flagged ``fill`` when any of its 24 taps came from a filled input
or from a word with a double-bit error. An output is flagged ``delay`` when its
integer delay was clamped or while the line is refilled.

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
``make test-resampler``). A faster rate can leave the line short at n0 + 24. The outputs then stay zero and flagged
``delay`` until the line is full, which differs from the 24 outputs that the
architecture specifies.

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
     - Latch the record or add ``delay_inc``
   * - Clamp
     - 4
     - dint and its clamp, start delay hold
   * - Steer
     - 5
     - Slip or jump, tap target
   * - Tap
     - 6
     - Refill or shift the tap line
   * - Output
     - 7
     - ``out_valid_o`` and ``out_o``

The output count is T - 144, and ``out_valid_o`` is asserted 7 core cycles
after the slot that carried T.

Verification
------------

``make test-resampler`` builds ``dv/unit/resampler`` and runs every case below
against a reference model written from the architecture's equations. Step
records are published every 64 samples, each exactly when the output count
reaches its start minus 32. Each case checks every output's index, data, flags
and events, one output per slot at the fixed cycle latency, and that the case
reached what it was written for.

.. list-table::
   :header-rows: 1

   * - Case
     - What it drives
   * - ``resampler_cross``
     - A delay crossing integers inside a frame in both directions, with the
       count crossing 2^32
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
     - Single-bit and double-bit injection on ten samples
   * - ``resampler_reset``
     - A reset in mid-traffic, a slot in the first cycle after the window
       clears, and a new start
   * - ``resampler_random``
     - Random segments, jumps, clamps and fill bursts on a fixed seed

All 14 cases pass under ``make test-resampler``. Outputs of a stopped stream
are checked for their index and for the absence of events only.
