Model evaluator
===============

``ebc_model_eval`` turns each stream's delay and phase segment into one step
record every 64 samples. One engine serves every stream. It keeps the running
sums of the forward differences exactly, in the widths that the architecture
document gives, and adds them in 36-bit chunks (delay) and 30-bit chunks
(phase), one chunk per cycle, so no add is wider than 37 bits.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Core clock
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous reset, active low
   * - ``time_i``
     - in
     - ``timebase_t``
     - Time base. Only ``count`` is used.
   * - ``sw_i``
     - in
     - ``stream_sw_t [NumStreams]``
     - Active bank, next bank, switch count and pending bit of every stream
   * - ``step_o``
     - out
     - ``model_step_t [NumStreams]``
     - Step record shown to the resampler and the rotator of each stream

Publishing a record
-------------------

Each stream has two record registers. The record of the step that starts at
count X sits in register ``X[6]``. The output shows register ``(T - 112)[6]``,
where T is ``time_i.count``, so the record of step X is shown while T runs
from X + 112 to X + 175. The resampler produces output T - 144 in that slot,
so you see the record from output count X - 32 to X + 31. This covers the tap
line prefill at a stream start, and the rotator, which runs a few cycles
behind the resampler. The select is combinational from the count, so
``step_o`` changes in the same cycle as the count. Latch the record when your
sample's count equals ``start``. The low 13 bits are enough.

The record fields are the ones in the architecture document. The ``delay``
field is saturated symmetrically, as ``sat`` is defined in its conventions, so
the most negative value is -(2^55 - 1).

Schedule
--------

When the shown register flips, the engine starts on the record of the step
after the shown one, which goes into the register that was just released. It
waits two cycles for the step start, a 64-bit subtract split over two stages,
and then handles the streams in order, eight cycles each.

.. list-table::
   :header-rows: 1

   * - Cycle of a stream
     - Work
   * - 0
     - Compare the step start with ``sw_i.at``, one 32-bit half per comparator,
       and take ``pending`` and the enable and load bits in the same cycle
   * - 1
     - Pick the bank and decide whether the segment loads
   * - 2
     - Load the sums from the next bank, if the segment loads
   * - 3
     - Capture the record fields from the sums
   * - 4
     - Write the record, and add chunk 0 of every sum
   * - 5 to 7
     - Add chunks 1 to 3

Every sum is rotated right by one chunk per cycle, with the adder output
entering at the top, so after four cycles each sum holds its new value in its
own place. All three adds of a polynomial read the old chunks, so the sums
update together as the specification requires. The carries pass between
cycles in registers. With four streams the engine is busy for 35 of the 112
cycles of a step. An elaboration check fails if ``NumStreams`` would need more.

For each stream and step start X the engine applies these rules.

* The bank is ``next`` when ``pending`` is set and X is at or after ``at``,
  and ``cur`` otherwise.
* The segment loads at X when ``pending`` is set, X equals ``at``,
  ``next.enable`` is set, and either ``cur.enable`` is clear (a start) or
  ``next.model_load`` is set.
* When the bank's ``enable`` is clear, the record has zero delay, phase and
  increments, its ``start`` still advances, and the sums are left as they
  are.

The engine takes ``at``, ``pending`` and the bits of ``cur`` and ``next`` that
it needs from ``sw_i`` in cycle 0 of a stream, and the segment of ``next`` in
cycle 2. These cycles fall between T = X + 48 and T = X + 70. An arm can be
accepted in any cycle, and ``pending`` and ``at`` change together. If the
pending bit were read one cycle after the count, an arm accepted between the
two reads would meet the count of the previous arm, which is past, and the
record of a step before the new count would be zeroed or taken from the wrong
bank. The segment read in cycle 2 is safe, because a load happens only at X =
``at``, and the bank is locked from before the arm is accepted, which is more
than 1,024 samples before ``at``.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Sum
     - Bits kept
     - Note
   * - A0, A1, A2
     - 144
     - Wrap as the specification states
   * - A3, B3
     - 48
     - Constant during a segment, sign-extended one chunk at a time
   * - B0
     - 120
     - Only the low 113 bits matter. The top 7 bits collect the wrap.
   * - B1, B2
     - 120
     -

A stream holds 881 bits of sums and 464 bits of records in flops. Every array
is below 4,096 bits, so none needs a RAM wrapper.

Special cases
-------------

Every flip restarts the engine, even when it is still busy. In normal
operation that never happens, because the engine finishes within 35 cycles.
After a jump of the time base (lock or relock) the records in flight are
dropped, and up to two records can carry a ``start`` that does not match the
count. Relock is allowed only while every stream is stopped, so these records
are zero. The ``relock_jump`` case drives such a jump.

The engine asserts that it never writes the shown register outside a flip, and
that a pending switch count is a multiple of 64.

Verification
------------

``make test-model-eval`` (also ``test-model_eval``) builds the testbench for four streams and drives it
with a real-time time base, four slots in seven cycles. A Python model computes
every expected record in closed form, from the binomial sums
``D0 C(k,0) + D1 C(k,1) + D2 C(k,2) + D3 C(k,3)`` in exact integers, and not
by repeating the forward differences. The testbench also checks that a record
never changes inside its window.

.. list-table::
   :header-rows: 1

   * - Case
     - What it covers
     - Records compared
   * - ``random_segments``
     - Starts of all four streams with random in-range segments and load bits
     - 1,600, 0 mismatches
   * - ``segment_load``
     - Two switches with the load bit set on a running stream
     - 1,600, 0 mismatches
   * - ``switch_continuity``
     - Two switches without the load bit, with different segments in the bank
     - 1,600, 0 mismatches
   * - ``stopped_zeros``
     - Zero records before a start, after a stop, and a restart that loads
     - 1,600, 0 mismatches
   * - ``all_streams``
     - Load, continue, stop and start of the four streams at one count
     - 1,600, 0 mismatches
   * - ``gain_only_arm``
     - An arm mid-segment whose bank is the released copy with only a setting
       outside the model changed, then a load arm with a new segment
     - 1,600, 0 mismatches
   * - ``arm_race``
     - On each of the four streams, a stop or a restart is accepted at every
       one of the 64 counts of a step, while ``at`` still holds the past count
       of the previous arm
     - 8,512, 0 mismatches
   * - ``relock_jump``
     - A stream runs and stops, the time base jumps forward by 1,000,037
       samples, and two streams start after the jump. The two records after
       the jump may keep an old ``start`` and must be zero.
     - 1,600, 0 mismatches
   * - ``long_1s``
     - One second of a geometric delay and fringe phase
     - 126 sampled steps, 0 mismatches

The long cases drive the time base faster than real time. The count jumps by
64 every ten cycles, which is all that one stream needs, so they use a build
with ``NumStreams`` set to 1. A C++ loop toggles the clock for these builds,
because the timing scheduler roughly halves the simulation speed. The arithmetic of a stream is the same in every
build. Their segments come from the Taylor cubic of ``A sin(w t + p)`` at the
Earth rotation rate, with the phase being the delay times the sky frequency.
The differences are rounded to their LSBs, and every sampled record is compared
exactly with the closed form and against the ideal cubic, an exact rational.
The bound used at step k is the specification's bound with K = k, plus the
record truncation (2^-40 samples, 2^-32 turn).

``make test-model-eval-long`` runs the full 10 s segments and the delay limit.
It takes about 10 minutes, so it is not part of ``make test``.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
     - Worst error
   * - ``long_1s`` (test-model_eval)
     - 7 x 10^-10 samples, 1.3 x 10^-8 turn, plus truncation
     - 4.9 x 10^-11 samples, 6.0 x 10^-10 turn
   * - ``long_10s_0`` (test-model-eval-long)
     - as above
     - 4.9 x 10^-10 samples, 6.4 x 10^-9 turn
   * - ``long_10s_1`` (test-model-eval-long)
     - as above
     - 1.3 x 10^-10 samples, 2.7 x 10^-9 turn
   * - ``long_sat_pos``, ``long_sat_neg`` (test-model-eval-long)
     - ``delay`` reaches +(2^55 - 1) and -(2^55 - 1) and stays there
     - Exact at 126 sampled steps each, 3 of them at the limit

The delay limit needs about 8.3 million steps at the largest first difference,
so ``make test-model_eval`` does not reach it.
