Background scrubber
===================

The scrubber keeps the long-lived tables free of accumulated upsets. It reads
every word of the resampler coefficients, the polyphase prototype and the gain
banks in RAM cycles that the datapath and the table window leave free. A word
with a single-bit error is written back corrected, and a word with a
double-bit error is reported. The streaming buffers (resampler window, history,
FFT delay lines, reorder buffer, output FIFOs, skew buffer, transmit queues and
spectrometer) are rewritten every frame or packet, so they are corrected on
read only and are not scrubbed.

The scrubber has two parts. ``ebc_scrub`` in the top level is the walker that
paces the steps. Each scrubbed RAM contains its own scrub port
(``ebc_scrub_port``) inside ``ebc_ram_1p``, which is built when the wrapper's
``Scrub`` parameter is set. The other RAMs are built without it and behave as
before. No one-read one-write RAM holds a long-lived table, so
``ebc_ram_1r1w`` has no scrub port.

Scrubbed RAMs
-------------

.. list-table::
   :header-rows: 1

   * - Table
     - RAM group
     - RAMs per stream
     - Words D
     - Address in ECC_CAPTURE
   * - Resampler coefficients
     - 1
     - 1
     - 1,024
     - phase
   * - Polyphase prototype
     - 3
     - 8, one per tap, scrubbed together
     - Nmax
     - branch + tap x Nmax
   * - Gains
     - 6
     - 1, both banks
     - 2 x 7 Nmax / 8
     - channel + bank x 7 Nmax / 8

Nmax is the build's largest FFT length (8,192 in the default build, 1,024 in
the reduced build).

Operation
---------

You set the pace with SCRUB_CFG.rate. The walker gives one step every
2^rate core cycles, to the streams in turn (0, 1, up to NumStreams - 1, then
0 again). Rate 0 stops the scrubber. The reset value is 10. The walker
starts after every RAM has finished its clear. Its cycle count runs on when
you change the rate, so the first step after a change comes within 2^rate
cycles.

After a core reset no step is given, and no RAM makes a scrub access, until
every RAM has finished its clear. If the rate is not 0 and does not change,
the first step comes at most 2^rate + 1 cycles after the first cycle in which
every RAM is ready (1,025 cycles at the reset rate).

A step makes every scrubbed RAM of its stream check its next word. The RAM
reads the word in the first cycle in which its user has no request. In the
cycle after the read it decodes the word. A word with a single-bit error is
written back, corrected, in the next cycle without a user request. The
address then moves on and wraps from D - 1 to 0. Each RAM keeps its own
address, so the tables of different sizes wrap independently.

The following rules hold for every scrubbed RAM:

* The scrubber uses only cycles in which the user has no request, so it
  never delays a datapath or table access.
* A user write to the word after the scrub read, from the cycle right after
  the read up to the planned write-back, cancels the write-back. The word
  keeps the user's data.
* A word with a double-bit error is never written back. It keeps its error,
  and every pass reports it again until you rewrite it.
* The error injection of ECC_INJECT acts on user writes only, never on a
  write-back.
* A step that arrives while the previous word of the RAM is still in progress
  is held, one deep. A further step is dropped. The address never skips a
  word, so a dropped step only makes the pass longer.

Reports
-------

A scrub read reports through the same path as a datapath read of the RAM.
A single-bit error counts once in the group's SEC counter and sets
STATUS.sec. A double-bit error counts in the group's DED counter, sets
STATUS.ded and is captured in ECC_CAPTURE with its group, stream and address. The
interrupt follows STATUS and IRQ_MASK as the interface specification gives.
Datapath and table reads that meet the same damaged word report it as well,
so a word that the datapath reads often is counted several times before the
scrubber repairs it.

ECC_CAPTURE gives the stream of the error in its instance field. The events of the streams are merged per group by
``ebc_ecc_merge``, which keeps a backlog of up to 15 events of each kind per
group and passes one per cycle, so events that meet in one cycle are all
counted. The walker serves one stream per step, so two scrub reports never
meet in one cycle.
The eight prototype RAMs of a stream are checked in the same cycle, and the
polyphase front end reports only the lowest tap that has an error. A
double-bit error in one tap and a single-bit error in a lower tap of the same
branch are therefore reported as a single-bit error. The single-bit error is
written back, and the double-bit error is reported on the next pass.

To repair a double-bit error, you rewrite the word. For the resampler
coefficients you rewrite all 24 taps of the phase. The coefficients and the
prototype can only be written while their stream is stopped, and a gain bank
only while it is not active or locked.

Timing
------

Each scrubbed RAM checks one word every NumStreams x 2^rate cycles, so it
checks every word once in D x NumStreams x 2^rate cycles. A single-bit error
is written back, and a double-bit error reported, at most
(D + 1) x NumStreams x 2^rate + 16 core cycles after the word was written.
This bound holds when NumStreams x 2^rate is at least 16, and when the user
leaves the RAM a free cycle at least once in every 4 cycles. The datapath of
every scrubbed RAM uses at most 4 of every 7 cycles. At a smaller interval a
step can find the RAM still busy and be dropped, which stretches the pass.

.. list-table::
   :header-rows: 1

   * - Build, rate 10
     - Coefficients
     - Prototype
     - Gains
   * - Default, 4 streams, Nmax 8,192
     - 4,198,416 cycles (9.6 ms)
     - 33,558,544 cycles (76.7 ms)
     - 58,724,368 cycles (134.2 ms)
   * - Reduced, 2 streams, Nmax 1,024
     - 2,099,216 cycles (4.8 ms)
     - 2,099,216 cycles (4.8 ms)
     - 3,672,080 cycles (8.4 ms)

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Make target
     - What it checks
   * - ``tb_scrub``
     - ``test-scrub``
     - The walker's interval and stream order, and two scrubbed RAMs and one
       unscrubbed RAM of two streams under random traffic with injected
       single and double-bit errors. A model in the testbench keeps every
       word's data and its number of flipped bits, and checks every user read,
       every scrub report, every write-back (data and address) and the bound
       above. Phases cover rates 0, 1, 2, 3, 4 and 6, writes aimed at the word in
       flight (hazard), the injection held on across write-backs, a load of
       90 %, a reset in traffic and an idle RAM. After each of four resets
       (at rates 0, 3, 10 and 2) it checks the start rule above, with the
       walker's ready input following the RAMs' clear as in the top level.
       The event merge gets random events from four sources, and every event
       in must come out.
   * - ``top_scrub``
     - ``test-top``
     - In the node at 1,024 points with rate 2, single-bit errors injected
       through the table window into all three tables, in words that the
       datapath reads and in words it does not read. Each must be gone within
       the bound: the word reads back as written, and the group's SEC counter
       stops. Double-bit errors, one per table and one at a time, must be
       captured with their group and address within the bound, with the DED
       counter, STATUS.ded and the interrupt. Three streams run throughout
       and the fourth starts after the repairs, and the outputs of all four
       are compared with the reference model.

The unit test's model was written from the rules above and does not use the
scrub port's state. It watches the wrapper's array port to tell scrub
accesses from user accesses.

The unit test does not check the bound at rate 1 or at a load of 90 %,
because those phases break its conditions. The top-level test checks the
bound at one rate. The polyphase front end reads every prototype word in
every frame, so the report of the prototype word with a double-bit error can
come from the datapath rather than the scrubber.

Results
-------

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``test-scrub``
     - Passes on seed 11 (every phase and the merge). Seven deliberate
       test bugs, each applied to a copy of the tree and not kept, were run
       against it. It caught a missing drop after a user write (in either
       state), a write-back of a double-bit error, a read in a busy cycle, a
       skipped word and an injected write-back. Removing the held step was
       not caught, because the bound is only checked at rates where a step
       never finds the previous word still in progress. Row M54 of
       ``dv/mutants/table.tsv``, which resets the walker's enable to 1, is
       caught by ``scrub.start1``.
   * - ``top_scrub``, run once outside ``test-top`` on the RTL before
       ``ebc_ecc_merge`` was added
     - Fails, and is listed in the known failures. The double-bit errors
       were captured with their group and address after 807, 3 and 3,420
       cycles (bounds 16,416, 16,416 and 28,704), with the DED counter,
       STATUS.ded and the interrupt, and no single-bit error was left after
       the bound. The table window reads that the test uses to learn each
       word before rewriting it returned wrong values, so the rewrite
       changed the tables, the outputs of streams 1 and 2 differ from the
       model and the read-back check fails. This is not yet triaged between
       the testbench and the table window.
