Polyphase front end
===================

``ebc_pfb`` forms the eight-tap polyphase sum of every branch as the numeric
specification gives it, one branch per slot, and hands the 18+18 result to the
FFT in the order the samples arrived. You can build it for any largest length
from 256 to 8,192 points (``MaxLog2N``), and every length up to that one runs
on the same structure.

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
   * - ``time_i``
     - in
     - Time base, used to rebuild the full count of each sample
   * - ``sw_i``
     - in
     - Active bank, next bank and switch count of the stream
   * - ``in_valid_i``, ``in_i``
     - in
     - One rotator sample per slot, with its count modulo 8,192 and its sample flags
   * - ``tbl_req_i``, ``tbl_rsp_o``
     - in, out
     - Prototype table access
   * - ``inject_i``
     - in
     - Error injection for the ``RamHistory`` and ``RamPrototype`` groups
   * - ``scrub_step_i``
     - in
     - Scrub step for the eight prototype RAMs, 0 when left open
   * - ``init_done_o``
     - out
     - Every RAM of the unit has been cleared
   * - ``ecc_o``
     - out
     - RAM error events, [0] history and [1] prototype
   * - ``out_valid_o``, ``out_o``
     - out
     - Branch output with the count of its newest sample. The frame flags are valid on the last branch of a frame.

Bank selection
--------------

Each sample goes through a three-stage select. The first two stages are
``ebc_chan_cfg``, shared with the FFT. The first stage rebuilds the 64-bit
count from ``time_i`` with ``expand_count``, and in the second the shared
switch-count compare (``ebc_count_cmp``) compares the quarters of the count
with those of ``sw_i.at``. Both banks ride through the compare with the
sample. In the third stage the quarters are joined, the next bank is taken
when ``pending`` is set and the count is at or above ``at``, and the chosen
bank and the sample are registered in ``ebc_pfb``. That register is the port
of the ``pfb_own`` layout partition, so the frame logic of cycle 4 starts at
flops. Every later decision in the unit uses the bank picked for that sample,
so a start, a stop or a length change takes effect exactly at its count.

History and prototype RAMs
--------------------------

History is held in seven one-port banks of Nmax/2 words. A word holds a pair of
samples (branches 2a and 2a + 1) in 64 data bits. The bank that holds frame g
is g modulo 7, kept as a counter that steps on every frame start, so the bank
that holds frame f - 7 is the one that receives frame f.

The prototype table is eight one-port RAMs, one per tap, of Nmax words of 18
bits. Branch b of a length N reads word ``b * Nmax/N`` of every tap RAM, which
is a shift by ``MaxLog2N - log2 N``.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Accesses per 4 samples
   * - History bank holding frame f - 7
     - Nmax/2 x 64
     - 2 reads, 2 writes
   * - Other history banks
     - Nmax/2 x 64
     - 2 reads
   * - Prototype tap RAM
     - Nmax x 18
     - 4 reads, and up to 3 table accesses

The pair of an even branch is read in the even sample's slot. The same read
serves the odd branch, and the odd sample writes the new pair into the bank
of frame f - 7 in its own slot, after that bank has been read. No bank ever
sees more than one access in a cycle.

Table access
------------

A request is answered when ``req`` is set, ``table_id`` is ``TblPrototype``
and the stream's bit is set in ``streams``. ``index`` is ``k * Nmax + j`` for
tap k and column j. The unit registers the request in the cycle in which it
first sees it, so no input port reaches a prototype RAM in the same cycle. It
issues the access in the first later cycle in which the datapath does not read
the prototype RAMs and returns ``ack`` for one cycle three cycles after the
issue, with a read sign-extended into ``rdata`` and ``ded`` set on a
double-bit error. ``tbl_rsp_o`` is all zero outside the acknowledge cycle.

You must hold the request stable until ``ack``. A new request can start in
the cycle after ``ack``. The registered copy is cleared in the acknowledge
cycle, so an answered request is never issued again. An index at or above
``8 * Nmax`` is acknowledged without a write, and its read returns zero.
Requests wait until ``init_done_o`` is set.

.. list-table::
   :header-rows: 1

   * - Request first seen in cycle r
     - ``ack``
   * - The datapath leaves the prototype RAMs free in cycle r + 1
     - cycle r + 4
   * - The datapath reads in cycles r + 1 and r + 2 (the most in a row)
     - cycle r + 6

The datapath reads the prototype in four of every seven cycles and never in
more than two cycles in a row, so an access waits at most two cycles to be
issued. Software should still write the table only while the stream is
stopped, because frames in flight would mix old and new coefficients.

Pipeline
--------

The terms and coefficients of cycle 6 are registered inside the shared
multiply-add (``ebc_mac_tree``), which takes cycles 7 to 12 and holds one
``ebc_mac_sum`` for the real part and one for the imaginary part. The
resampler uses the same tree with its own widths.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 1 to 3
     - Count rebuild, split compare with the switch count, bank select
   * - 4
     - Branch, frame state, RAM reads, and the history write of an odd branch
   * - 5
     - RAM read in flight
   * - 6
     - Rotate the history words into tap order, zero the terms before the start
   * - 7
     - 16 multiplies of 18 x 16 bits
   * - 8 to 11
     - Adder tree, one level per cycle, with the rounding half added in the
       last level
   * - 12
     - Drop 16 bits and saturate to 18 bits
   * - 13
     - Output register

Frame state
-----------

The unit counts the frames since the stream started or last changed length,
saturating at seven. A history term k (0 is the oldest frame) is used only when
that count is at least 7 - k, so terms from before the start or the length
change are zero. The ``refill`` flag is set while the count is below seven.

The ``fill`` and ``delay`` flags of frame f are the OR of the sample flags of
frames f - 7 to f. The unit keeps one OR per finished frame in a seven-frame
shift register and clears it at a start or a length change, together with the
history terms. ``ecc`` is set when any history or prototype read of the frame's
branches reports a double-bit error. ``overflow`` is set when any polyphase sum
of the frame saturated.

When the stream is disabled the unit still runs and sends zeros, so the FFT
pipeline keeps moving and flushes the last frame of a stopped stream.

Length change
-------------

A frame whose length differs from the one before it restarts the frame count,
exactly as a start does. The last frame of the old length has left the unit's
RAM reads by then, and it finishes the pipeline with its own terms and flags.
The history banks keep rotating on every frame start whatever the length, so
the bank that receives frame f always holds frame f - 7. A frame of length N
reads and writes words 0 to N/2 - 1 of each bank, and a word written at the old
length is never used, because its term is zeroed until the frame count shows
that the bank has been rewritten at the new length. The eighth frame at the
new length is the first one without ``refill``.

Errors
------

An error event carries the bank (history) or tap (prototype) in the address
bits above the word address. Reads with a single-bit error are corrected. A
double-bit error flags the frame and the data is used as read.
