Verification
============

The node is checked at two levels. Every unit has a self-checking testbench
that compares it with an independent model of the specification, and the top
level runs a class-based testbench whose scoreboard is fed by one bit-exact
transaction-level model of the whole node (``dv/model/ebc_ref_pkg.sv``). The
reference model and the top-level tests were written from this specification
and the ports of ``ebc_top``, without the RTL bodies. Where the two disagree,
the specification decides which one is fixed.

Every simulation runs under Verilator with assertions on and from a random
initial state (``+verilator+rand+reset+2``), with the core and ingest clocks in
the exact 7:4 ratio (periods of 16 and 28 time units). Every testbench has a
cycle watchdog, and every test prints one line ``TEST <name> PASS`` or
``TEST <name> FAIL``.

Test targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``test-common``
     - SECDED RAM wrapper: clear after reset, random data, a single-bit error at
       every stored bit, double-bit errors, injection by group. Asynchronous
       FIFO: order and fullness under random stalls on both sides.
   * - ``test-ingest``
     - Gap mid-frame, late burst, gateway latency step (loss of lock), early
       step, FIFO overflow, relock, largest and smallest playout delay, reset of
       each domain alone in traffic, the held beat after a core reset, a
       transfer in the first cycle after each reset, stale beats queued behind
       waiting ones that must drain at one per core cycle, and one-beat packets
       that fill the count FIFO.
   * - ``test-control``
     - Every register's reset value and access type, every PSLVERR case,
       back-to-back transfers, the first access after reset, start and stop
       timing, relock refused while a stream runs, time latching, table window,
       counters and interrupt, in the default and reduced builds.
   * - ``test-model_eval``
     - Step records against an exact closed-form evaluation, segment loads,
       continuity without the load bit, stopped streams, four streams, and a
       1 s segment. ``test-model-eval-long`` runs two 10 s segments.
   * - ``test-rotator``
     - Bit-exact rotation against an independent model, with and without
       dither, and the spurious level of both.
   * - ``test-resampler``
     - Integer crossings in both directions, a ramp, clamping at both edges,
       jumps, filled inputs, stream starts, SECDED errors and reset.
   * - ``test-channelizer``
     - Polyphase front end, FFT and channel stage against an independent
       NumPy model, bit for bit, at every N from 256 to 8,192, with length
       changes in both directions between the extremes, from odd to even
       log2 N and at counts that are not multiples of Nmax, checking refill
       flags, chunk marks and the fixed latency. Also saturation, RAM errors
       and the accuracy target against a floating-point polyphase filter bank.
   * - ``test-channel``
     - Gains, requantization and saturation, kept-channel order and chunk
       marks, a length change with a gain bank switch in both directions, start
       and stop, table access, an injected gain error.
   * - ``test-packetizer``
     - Packet layout, both formats, random and long backpressure with whole
       packets dropped and counted exactly, reset in traffic. Beam packets
       from both tail inputs at once, skip units, a cut packet and a full FIFO.
       Spectrometer dump packets mixed with both, and a full dump region.
   * - ``test-spectrometer``
     - Spectrometer and output packetizer against a model of the
       integrations: lengths of 256 to 8,192 points, flagged frames and
       channels, integrations cut short by length changes both ways and by an
       integration length change, the shortest integrations under
       backpressure, injected double-bit errors, and reset in mid-integration.
   * - ``test-beam``
     - Beam lanes against an independent model of the weights and sums at
       every length from 256 to 8,192, with saturation and blank rows. Skew
       buffer reads and chunk lookups from both engines, tag misses on
       overwritten rows, injected double-bit errors and a broken chunk.
       Transmit queue CRC against a bit-serial CRC-32, back-to-back and skip
       packets, gaps, and reset in traffic.
   * - ``test-refmodel``
     - The reference model against NumPy, exact closed forms and directed
       cases, so that a fault in the model itself is seen. The interpolator is
       checked against its equation, computed again in Python, on four streams
       whose delays cover all 1,024 phases and cross integers both ways.
   * - ``test-top``
     - The whole node against the reference model: basic traffic, a packet gap
       mid-frame, a delay crossing an integer sample inside a frame through the
       interpolator, output backpressure, the 4+4 format, a reset of each
       domain alone in traffic, the first access after each reset, the held
       beat after a core reset, and a full-size run at 8,192 points. Starts,
       stops and changes go through arms. The reconfiguration target (a change
       lands at its count, the other streams equal a run without it, the first
       valid new-mode frame within nine frames), every length with changes
       between the extremes in both directions, arms in the past, at a
       duplicate count and across a reset of each domain, table writes refused
       while a stream runs, and three random tests on fixed seeds.
       ``dv/tb/README.rst`` lists the tests and the cover points.
   * - ``test-ring``
     - Four nodes in a ring with link models that add latency, flip bits and
       drop packets. The ring links stay idle until the ring transport exists.

Invariants
----------

The top-level scoreboard checks the three invariants of the node:

* every output carries its input's sample count plus a fixed latency, and
  nothing is lost, duplicated or reordered,
* a setting changes only at its armed boundary. The model switches every
  setting at count C, and every header must carry the epoch, format and
  length of the run that covers its timestamp,
* a ring partial sum combines one timestamp and one epoch, which becomes
  testable with the ring transport.

Deliberate test bugs
--------------------

``dv/mutants/table.tsv`` holds one-line faults drawn with ``shuf`` across the
units, half of them in control logic. These are deliberate test bugs. Each is
applied to a copy of the tree and run against the test named in its row, and
``make mutants`` fails if any survives. ``dv/mutants/survivors.rst`` records
what happened to every survivor.

Planned cases
-------------

These cases need units that are not built yet. Each becomes a test when its unit
lands.

.. list-table::
   :header-rows: 1

   * - Case
     - Needs
   * - A resolution change on a stream in the same epoch as a membership change
       of its beam
     - commit engine, run-time lengths, beams
   * - A double-bit error in the skew buffer together with CRC errors on a ring
       link
     - ring transport, skew buffer
   * - A stream arm that lands on one node and is refused on the next: the sum
       is not combined across the two stream epochs
     - ring transport, commit engine
   * - A stream's length change while beams run, beams checked against the
       model and other streams bit-identical
     - run-time lengths, beams
   * - Ring utilization at 8,192 and at 256 points, and the throughput target
       over 200,000 samples per stream on a four-node ring
     - ring transport
   * - A 100 us link outage and a core reset of a middle node
     - ring transport
   * - Spectrometer length change mid-integration, and the shortest
       integration under backpressure
     - spectrometer
