Ingest and time base
====================

``ebc_ingest`` takes the gateway's AXI4-Stream on the 250 MHz ingest clock and
hands one beat, or a flagged zero, to the core in every slot. The write side
(``ebc_ingest_write``) frames packets, gives every beat its sample count and
writes the beats into a 64-entry asynchronous FIFO. Counts cross in a second,
smaller FIFO only at packet starts and where they cannot be derived from the
previous beat. The read
side (``ebc_ingest_read``) pops the beats, rebuilds their counts, classifies
them against the time base T and makes the per-slot decision. Both FIFOs are
instances of ``ebc_fifo_async``.

The slot strobe is asserted in core cycles 0, 2, 4 and 6 of a free-running
mod-7 phase counter that starts at 0 in the first cycle after the core reset
is released. Once locked, T advances by one at the end of every slot cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Clock
     - Description
   * - ``clk_ingest_i``, ``rst_ingest_ni``
     - in
     -
     - Ingest clock and its reset, released synchronously by the top
   * - ``clk_core_i``, ``rst_core_ni``
     - in
     -
     - Core clock and its reset, released synchronously by the top
   * - ``ram_ready_i``
     - in
     - core
     - Every RAM has finished its clear. No lock and no TREADY before it.
   * - ``s_axis_*``
     - in, out
     - ingest
     - TVALID, TREADY, TDATA (64), TUSER (64), TLAST
   * - ``cfg_i``
     - in
     - core
     - ``playout`` (P), ``lol_limit`` and the one-cycle ``relock`` pulse
   * - ``time_o``
     - out
     - core
     - ``locked``, ``slot`` and ``count`` (T)
   * - ``slot_o``
     - out
     - core
     - Four 8+8 samples and ``fill``, valid when ``time_o.slot`` and
       ``time_o.locked`` are both high
   * - ``status_o``
     - out
     - core
     - ``locked`` level and one-cycle event pulses

Every output is registered. In a cycle with ``time_o.slot`` and
``time_o.locked`` high, ``slot_o`` belongs to count ``time_o.count``.
``time_o.count`` has no meaning while ``time_o.locked`` is low.

Write side
----------

The first beat after a reset of the write side, and the first beat after a
TLAST beat, start a packet. The count of a first beat is its TUSER, and each
further beat has the previous count plus one. TUSER is ignored on other beats.

A first beat that is seen with TVALID high and TREADY low marks its packet as
held. A held packet is accepted when TREADY rises, but all of its beats up to
and including TLAST are discarded on the write side, so it can never be locked
to or taken. This covers the gateway that holds a beat through a reset. Note
that the rule also applies to a packet that waits on a full FIFO while the node
runs.

The write side keeps the count that the next written beat would have. A beat
whose count differs from it (a gap, a jump or the first beat after reset) is
discontinuous and needs a count entry. A first beat also gets an entry, marked
as a start, when the count FIFO holds fewer than 16 entries. Starts are only
needed for locking, so a continuous start that finds the count FIFO half full
is written without one.

The count entry is written in the cycle the beat is accepted and the data one
ingest cycle later from a staging register. The entry's write pointer
therefore moves a full ingest cycle before the data pointer, so the read side
never sees a beat before its count entry, whatever the synchronizers resolve
to. This holds while the entry pointer's path into its synchronizer is at
most 1,714 ps slower than the data pointer's (4,000 ps between the writes,
less one core cycle of late resolution). The constraints bound every pointer
path of both FIFOs, in both directions, to 1,500 ps, and the layout must meet
that bound (``syn/README.rst``, Constraints).

TREADY is registered. It is high when the core side is out of reset,
``ram_ready_i`` has been seen through a two-flop synchronizer, and the FIFO has
room for the staged beat and the beat that may be accepted in the current
cycle. The FIFO level used for this is the write side's own, which lags the
reads, so TREADY can only be pessimistic.

Crossing FIFOs
--------------

.. list-table::
   :header-rows: 1

   * - FIFO
     - Entries
     - Entry
     - Bits
   * - Data
     - 64
     - TDATA of one beat
     - 64 (4,096 in all)
   * - Count
     - 32
     - ``start`` (1), ``tag`` (7), ``count`` (64)
     - 72 (2,304 in all)

The tag is the data FIFO write pointer, including its wrap bit, that the beat
will take. On the read side a beat whose read pointer equals the tag at the
count FIFO head takes the entry's count, and every other beat takes the
previous beat's count plus one.

Read side
---------

The read side pops beats into a pipeline that runs at one beat per core cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - Pop the data FIFO, match the count tag, mark beats popped during a
       flush as dead
   * - B
     - Select the tagged or the running count
   * - C
     - Subtract T from the count (64 bits). Lock here on a live start.
   * - D
     - Reduce bits 63 to 11 of the difference in two halves
   * - Skid
     - Eight-entry buffer with the beat, its 13 low count bits and whether
       the difference lies in [-2,048, 2,047]
   * - Head
     - Per-cycle decision against T

A beat is popped only when the skid buffer has a free place for it and for
every beat still in stages A to D, so nothing in the pipeline needs to stall.
The head decision uses the 13 low bits of the count and of T. This is exact
for a beat that was within [-2,048, 2,047] of T at stage C, because a beat
waits at most about 850 slots behind the heads ahead of it (13 beats each
waiting at most 65 slots).

.. list-table::
   :header-rows: 1

   * - Head count minus T
     - Action
     - Pulse
   * - below 0
     - Dropped in any cycle, so stale beats drain at one per core cycle
     - ``stale``
   * - 0
     - Taken in the next slot cycle
     -
   * - 1 to 64
     - Waits. Every slot until then gets a flagged zero.
     - ``filled`` per slot
   * - above 64
     - Dropped in any cycle
     - ``out_of_window``

A slot with no head, a waiting head or a head that is dropped in that cycle
gets a zero sample with ``fill`` set. Note that the comparison is made when a
beat reaches the head, so beats queued behind on-time beats are judged against
the T of that moment. A gateway that jumps early by less than the lock window
therefore fills the FIFO instead of causing out-of-window drops (see Special
cases).

Lock, relock and loss of lock
-----------------------------

While unlocked, the read side locks on the first live start that reaches stage
C with ``ram_ready_i`` high. T is loaded with the start's count minus P, so
the start itself is taken P slots later. Beats ahead of it in the pipeline were
popped before the lock and are dropped without a pulse. P must be at least 2,
because the start needs up to two slots to travel from stage C to the head.
The smallest value that has been run is 4 (``playout_small``).
``cfg_i.playout`` above 48 is outside the specification and trips an assertion.

A ``cfg_i.relock`` pulse clears ``locked``, empties stages A to D, the skid
buffer and the head, and marks as dead the beats that are visible in the data
FIFO at that cycle. They are popped at one per cycle without a pulse. The
first live start after them locks again. A start that was accepted in the few
ingest cycles before the pulse but not yet visible to the read side can be the
one that locks.

Three run counters count stale drops, out-of-window drops (including write-side
drops) and filled slots. A taken beat clears all three, as do a relock and the
core reset. ``loss_of_lock`` pulses in the cycle in which a counter goes from
``lol_limit`` to ``lol_limit`` + 1, so each run pulses once, and two runs that
cross in the same cycle give one pulse. Loss of lock does not clear
``locked``. The time base keeps running until software relocks.

Status pulses
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``locked``
     - Level, equal to ``time_o.locked``
   * - ``loss_of_lock``
     - A run exceeded ``lol_limit``
   * - ``filled``
     - One slot got a flagged zero while locked
   * - ``stale``
     - One beat was dropped as stale
   * - ``out_of_window``
     - One beat was dropped as out of window, on the read side or on the write
       side
   * - ``overflow``
     - One ingest cycle had TVALID high and TREADY low because the FIFO was
       full

Write-side events (overflow and count-FIFO drops) cross as toggles through
``ebc_sync_bit``. The ingest clock is slower than the core clock, so every
toggle is seen. When a write-side drop and a read-side out-of-window drop meet
in one cycle, the read side holds its drop for a cycle so that both are
counted.

Resets
------

Each reset is crossed into the other domain. ``rst_ingest_ni`` and
``rst_core_ni`` are combined and released through an ``ebc_sync_reset`` in
each domain, so both sides of both FIFOs are reset by either reset and flushed
together. The time base, the phase counter, the run counters and the outputs
use ``rst_core_ni`` alone.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - Core
     - TREADY goes low at once. Both FIFOs, the read pipeline and the time
       base are cleared. After ``ram_ready_i`` the read side locks on the
       first start that was not held.
   * - Ingest
     - TREADY goes low at once and both FIFOs and the read pipeline are
       cleared. T and ``locked`` are kept, and every slot is filled until
       beats arrive again. Beats then count as usual against T. A beat that
       the gateway holds through the reset is the first beat after it, so
       its packet is held and discarded up to TLAST even when the beat was
       in the middle of a packet and on time.

TREADY first rises at an exact ingest edge. Number the rising edges of
``clk_ingest_i`` that sample both resets high as R1, R2 and so on. The write
side leaves reset after R2. Number the edges after R2 that sample
``ram_ready_i`` high as E1, E2 and E3. TREADY is high after E3, and a beat
presented in that cycle is transferred at the next edge.

.. list-table::
   :header-rows: 1

   * - Case
     - First transfer
   * - Ingest reset alone (``ram_ready_i`` stays high)
     - R6, the sixth edge that samples ``rst_ingest_ni`` high
   * - Core reset
     - E4, the fourth edge after R2 that samples ``ram_ready_i`` high

Both rows are measured by ``make test-ingest`` (``first_cycle_ingest`` prints
R+5 and ``first_cycle_core`` prints E+3, counted from R1 and E1).

Latency
-------

A beat passes the write stage, the pointer synchronizer of the data FIFO and
stages A to D before it reaches the skid buffer. ``make test-ingest`` reports
the lock latency, from the transfer of the first beat of the lock packet to
``time_o.locked`` high, and the highest data FIFO level.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Test
   * - Lock latency
     - 8 core cycles in every case
     - all
   * - Highest data FIFO level at P = 48 over 20,224 samples
     - 44
     - ``playout_max``
   * - TREADY low cycles at P = 48 over 20,224 samples
     - 0
     - ``playout_max``

Special cases
-------------

If a discontinuous beat arrives while the count FIFO is full, the beat is
dropped on the write side and counted as out of window. TREADY does not drop
for this. The next beat is then discontinuous too and needs an entry, so drops
go on until an entry frees. This needs 32 count entries inside 64 beats of
data, which only packets of one or two beats with gaps can produce.
``count_fifo_full_drained`` runs this case.

A gateway that jumps early by E samples without skipping more than a packet
can fill the FIFO, because its beats reach the head within the lock window and
wait there. TREADY then
drops and ``overflow`` pulses, the gateway falls behind and skips packets, and
the node sees gaps. The ``overflow`` test runs this with P = 48 and E = 30.
A gateway that skips more than one packet's worth of counts leaves a head more
than 64 above T, and those beats are dropped as out of window
(``early_step``).

Verification
------------

``make test-ingest`` builds ``dv/unit/ingest/tb_ingest.sv`` once and runs each
case from random initial state on its own fixed seed, with assertions on. The
testbench gateway is a real-time source: count c is due at ingest cycle
c minus a base plus an offset and a per-test delay, a packet starts no earlier
than its due cycle, and a packet that would start more than four cycles late
is skipped. The testbench mirrors the packet and held-beat rules from the bus
alone and predicts the first TREADY cycle after every reset.

Six cases (``relock``, ``ingest_reset``, ``core_reset``, ``held_beat`` and
both ``first_cycle`` cases) run a second time with the ingest clock shifted by
9 time units against the core clock, and report with the suffix ``_phase9``.

Every locked slot is checked against the gateway log. A taken slot must carry
the gateway's sample for its count, and a count may be taken once. A filled
slot is an error when its beat was written at least 20 core cycles before the
slot, no reset or relock came near it, and the beat was within the window when
it was accepted. Each lock must fall on the first packet accepted after the
reset or relock that was not held. Where no beat is flushed, every written beat
must be taken, stale or out of window, with the pulses summing to the number
of written beats. A model of the three run counters, fed by the status pulses
and the taken slots, must predict every ``loss_of_lock`` pulse to the cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result
   * - ``gap``
     - Packets of 48 beats, one and then two packets skipped mid-stream
     - pass
   * - ``late_burst``
     - Two packets 100 samples late, 128 stale drops expected exactly
     - pass
   * - ``latency_step``
     - Gateway latency grows by 40 samples, loss of lock, then relock
     - pass
   * - ``early_step``
     - Gateway 100 samples early, out-of-window drops, loss of lock, relock
     - pass
   * - ``overflow``
     - Gateway 30 samples early at P = 48, overflow pulses equal the
       testbench count
     - pass
   * - ``relock``
     - Relock in steady traffic and a clean restart
     - pass
   * - ``playout_max``
     - P = 48 for 20,000 samples, no TREADY drop, FIFO never full
     - pass
   * - ``playout_small``
     - P = 4, exactly four fills and every beat taken
     - pass
   * - ``ingest_reset``
     - Ingest reset for 40 samples mid-packet, lock and T kept
     - pass
   * - ``core_reset``
     - Core reset for 40 samples mid-packet, relock to a live packet
     - pass
   * - ``held_beat``
     - Core reset for 40 samples while the gateway holds a first beat, no fill
       after the P fills of the new lock
     - pass
   * - ``first_cycle_core``
     - Beat presented in the first TREADY cycle after a core reset, and locked
       to
     - pass
   * - ``first_cycle_ingest``
     - Beat presented in the first TREADY cycle after an ingest reset, and
       taken
     - pass
   * - ``far_stale``
     - One packet with counts 2^20 samples behind T, all 64 beats stale
     - pass
   * - ``relock_gap``
     - Two relocks in a gap between packets, the second while the flush pops,
       lock on the first packet after the gap
     - pass
   * - ``stale_drain``
     - 56 stale beats queued behind a waiting packet, then a packet 92 ahead
       of T that is taken only if the stale beats drain at one per core cycle
     - pass
   * - ``count_fifo_full``
     - A 12-beat packet 60 ahead of T holds the head while 36 one-beat
       packets three counts apart (one stale, one 500 ahead) and a two-beat
       packet fill the count FIFO. The testbench predicts the fate of every
       beat from the write-side rules (32 entries, a start entry only below
       16) and the head rule: 42 taken, 1 stale, 1 out of window and 6
       dropped by the write side.
     - pass
   * - ``count_fifo_full_drained``
     - 90 one-beat packets three counts apart from T + 24 after the FIFO has
       drained. Every beat is taken or dropped as out of window, none is stale
       and TREADY stays high.
     - pass
   * - ``count_fifo_full_queued``
     - The same 90 packets at P = 48 while gateway beats up to about T + 50
       are still queued, so the first of them repeat queued counts and go
       stale at the head. Every written beat is taken, stale or out of window,
       every untaken count has a drop, and TREADY stays high.
     - pass

The checks that relock is refused while streams run belong to the control
block and are not made here. The exact limits (-2,048 and 2,047) of the
low-bit head comparison are not exercised by any test.

In simulation each synchronizer of the ingest (``ebc_sync_bit`` for the FIFO
pointers, ``ram_ready_i`` and the two event toggles, ``ebc_sync_reset`` for the
resets) is a plain chain of two flops, so no test makes a crossing resolve
late. The pointer crossings of both FIFOs are checked with a synchronizer that
may resolve one edge late in the ``fifo_async`` proof, and the ingest write
harness lets the read side free FIFO words after any delay (see the
verification guide). The crossings of ``ram_ready_i`` and of the event
toggles, and the reset synchronizers, have no such check.
