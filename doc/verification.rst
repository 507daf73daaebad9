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
   * - ``test-counters``
     - The counter set against a model of the counter rule, with the counter
       list and addresses taken from the register description: every address
       decoded and no other, each event on its own counter only, a clear that
       meets its event, saturation and a clear from saturation, the stream
       ingest counters across landings at counts that carry between the two
       compare halves, and 40,000 random cycles, in the default, correlator and
       a two-stream build.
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
   * - ``test-scrub``
     - Scrubber walker and scrub ports under random traffic with injected
       errors, against a model of every word in the testbench: write-backs,
       reports, dropped write-backs after a user write, the timing bound, and
       reset in traffic. Also the merge of RAM error events of the streams
       by group. The scrubber document lists the phases.
   * - ``test-packetizer``
     - Packet layout, both formats, random and long backpressure with whole
       packets dropped and counted exactly, reset in traffic. Beam packets
       from both tail inputs at once, skip units back to back on both inputs
       while antenna packets are read, a lost row flagged in the header, a
       cut packet and a full FIFO.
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
       while a stream runs, and three random tests on fixed seeds. Three
       spectrometer tests compare every dump packet with the model: minimum
       and longer integrations at three lengths, integrations cut by a length
       change in both directions and by a settings change, and the shortest
       integrations under backpressure with the drops compared with
       CNT_SPEC_DROP. ``dv/tb/README.rst`` lists the tests and the cover points.
   * - ``test-ring``
     - Four nodes in a ring, each with its own node model, joined by link
       models that add latency, flip bits and take a link down. Every packet on
       every link, every beam packet at the tails and the ring counters of
       every node are compared bit for bit with the ring model. The section
       below lists the tests.

Invariants
----------

The top-level scoreboard checks the three invariants of the node:

* every output carries its input's sample count plus a fixed latency, and
  nothing is lost, duplicated or reordered,
* a setting changes only at its armed boundary. The model switches every
  setting at count C, and every header must carry the epoch, format and
  length of the run that covers its timestamp,
* a ring partial sum combines one timestamp and one epoch. The link agent
  of the four-node tests matches every packet sent with the model's packet of
  the same flow and timestamp and compares it bit for bit. It then checks
  that the header's contributor count equals the number of contributions
  the model put into the sum, and that each of them carries the header's
  timestamp, beam epoch and stream epoch. A sum that mixes timestamps or
  epochs therefore fails either the payload or this check. Beam packets at
  the tails are compared bit for bit, but their contributions are not
  checked one by one.

Ring tests
----------

The ring tests run in the ``ring`` build (four nodes, four streams, Nmax of
1,024 points) with ``make test-ring``, and one of them with
``make tb-run-<name>``. The control-processor model of each node predicts
the reason of every arm and waits for the release of a beam arm, which comes
when T reaches C + 8 Nmax, before it writes that beam again. It checks the
release against ARM_PENDING, ARM_DRAINING and ACTIVE_BANKS, and reads back
the copy in the shadow bank.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``ring_basic``
     - Five beams each way, every node a head, middle node, tail and outside
       some beam, both output formats.
   * - ``ring_skew_ded_crc``
     - Double-bit errors in the skew buffer of a middle node together with CRC
       errors on the link into it, with blanked rows and CRC drops counted.
   * - ``ring_late``
     - A middle node that gives up on the head, then a link whose latency
       steps past the next node's deadline, with late drops.
   * - ``ring_stopped_member``
     - A stream stopped and restarted on a middle node and on the tail, with
       no skip, late or early packet.
   * - ``ring_link_outage``
     - A 100 us outage of one link, with the catch-up flits counted against
       one packet plus one flit per skipped unit of each flow.
   * - ``ring_nonmember``
     - Nodes outside a beam between members in both directions, and a beam
       without a tail whose packets are dropped at the hop limit.
   * - ``ring_five_beams_256``
     - Five beams in one direction at 256 points, with the link load read from
       the counters and checked below 75 %.
   * - ``ring_six_beams_256``
     - Six beams in one direction at 256 points. Every packet is compared with
       the model, no drop of any cause may be counted, and the load of the
       three loaded links is read from the counters over 16 units. The
       specification's 88 % is 24 x 33 / 896 = 88.39 % rounded to a whole
       percent, so the test accepts 88 % plus or minus 0.5 points, plus the
       miscount of a window whose ends fall anywhere in the 896-cycle period
       (at most 792 x 104 / 896 = 92 flits) and 4 cycles between the two
       counter reads. Over 16 units this is about 1.2 points.
       ``make tb-run-ring_six_beams_256`` measured 88.32 %, 88.36 % and
       88.32 % on the three links.
   * - ``ring_seven_beams_256``
     - Seven beams in one direction at 256 points, which overloads the links.
       All seven launch together, and every node waits only 400 samples longer
       than the one before it. For the 32 units of the overload the model does
       not predict the packets. Instead every packet on a link, and every beam
       packet at the tail, must follow the flow's previous unit and must equal
       the packet that the model builds for the run it claims. On a link the
       run starts as many hops upstream as the header gives, with a generated
       or skip packet there, and every member after it combines its local
       contribution, or forwards without one. A beam packet carries no hop
       count, so the run whose contributor count matches is taken. Beams 5
       and 6 then leave by an arm that also lengthens the deadlines of the
       others, and every output from that count on is compared with the
       model. The test requires
       some drop, no CRC, early, mismatch or hop limit drop, no
       drop or skip counted once the overload has been decided, and on every
       node that received packets, as many arrivals as drops plus packets
       passed on. With a receive queue of 16 data slots a run of this test
       with ``dv/tb/run_tests.sh`` (which ``make
       tb-run-ring_seven_beams_256`` calls) dropped no packet as receive
       queue full. Node 1 dropped 564 packets as late, nodes 2 and 3
       dropped 213 and 7, each within its bounds below, and all 896 claimed
       units of each link and of the tail matched their claims. The excess is
       dropped as late, because a node that falls behind generates units at
       their deadlines and drops the upstream packets that come after.

       The split of the drops into late and receive queue full depends on
       when the engine decides each queued packet, which the ring document
       bounds only from below, so the counters of the overload are bounded
       from both sides instead of predicted. From the headers on the wire the
       test counts, per node and for the claimed units, the packets that
       arrived, the units passed on (hops above 0), and the units made there
       (hops 0, generated or skip). Every unit is handled once, so the
       arrivals must equal the units handled, and the late and queue full
       drops must add up to the units made there. A skip unit's packet and
       that of the unit before the first skip of a catch-up were dropped
       before the catch-up started, which is only possible as queue full, so
       queue full is at least that count and at most the units made there. At
       the tail the skip units it makes and the ones it forwards look alike,
       so its skip counter must lie between the skip beam packets less the
       skip packets that arrived and the skip beam packets, and queue full is
       at least that counter. No sum can saturate, because four weighted
       8-bit channels stay below 4 x 5,793 in each part, so every saturation
       counter must read 0.
   * - ``ring_membership``
     - Membership changes of two beams with new epochs, and one node's stream
       restarted with its own stream epoch, whose packets its neighbours drop
       as mismatched.
   * - ``ring_length_membership``
     - Stream 2 of every node goes from 1,024 to 256 points in the same arm
       that takes a middle node out of beam 0 and puts one into beam 1, both
       with new beam epochs. Every stream of every beam is compared with the
       model, and the tails must combine 256-point units after the change.
   * - ``ring_middle_reset``
     - The core of node 1, a middle node of three beams and outside two, is
       reset for 4,000 cycles in traffic while its input links are down. The
       nodes behind it generate its units at their deadlines and, when it
       forwards again, catch up with one generated unit and skip packets per
       flow within the bound. Node 1 reloads its tables, forwards until its
       streams and beams land again at one armed count, and then sums with
       four contributors per unit at the tails. The counters of every node are
       read over APB and compared with the model, so no beam packet may be
       dropped at a tail's output. The test passes now that a skip unit leaves
       the tail as a header alone.
   * - ``ring_middle_reset_midpacket``
     - As ``ring_middle_reset``, but the core reset of node 1 is asserted in a
       cycle in which node 1 sends inside a data packet and receives inside
       one, and every link keeps running through the reset and the RAM clear.
       The flits of the cut packet must match the model's packet as far as
       they go, and the next node must drop it as a CRC failure when the next
       header from node 1 arrives. Flits that reach node 1 during the clear
       are ignored, so the test times the clear at power-on and releases the
       reset so that the clear ends at least 48 cycles from every header of
       the inputs' 896-cycle pattern. A header within 2 cycles of the end of
       the clear, as LOCK.ram_ready is polled, fails the test, because its
       outcome cannot be called. Every counter of every node, the
       neighbours' drops by cause and skip packets included, is compared with
       the model. It fails, as ``dv/known_failures.txt`` says.
   * - ``ring_tail_ram_error``
     - Beam 0 runs from node 0 to its tail, node 3, while two other beams
       run on nodes 0 to 2 only. Double-bit errors are injected into RAM
       group 9 of node 3 for 300 cycles, from four cycles after the last
       packet of one unit of beam 0 has reached node 3. No flit may cross a
       link of node 3 in that window, so only the staging buffer of its east
       engine is written, which the test checks on the wire. In each of that
       unit's four beam packets every row must be either the model's value
       or zero, the zero rows must be one run, and the packet must equal the
       model's unit with those rows zeroed and, when a row is lost, the RAM
       error flag set. CNT_DED of group 9 must equal the lost rows, every
       other RAM error counter of every node must read 0, and ECC_CAPTURE
       must give group 9, instance 0 and the staging-buffer address of the
       last lost row (bank from the count of data jobs since the reset, and
       row). Every other beam and antenna packet, and every ring counter, is
       compared with the model. In the run of this test with
       ``dv/tb/run_tests.sh`` (which ``make tb-run-ring_tail_ram_error``
       calls) 45 rows were lost, the packets of streams 2 and 3 carried the
       flag, CNT_DED read 45 and ECC_CAPTURE 0x8091005F, and the test passed.
       Every row of those 8+8 beam packets requantizes to zero in the model,
       though, because the sums stay far below 2^10, so a lost row could not
       be told from a kept one. The test therefore does not yet show that a
       lost row is sent as zeros. It needs channel values large enough that
       the beam output is not zero.
   * - ``ring_random_a`` to ``ring_random_c``
     - Constrained-random runs on seeds 51 to 53. Each seed draws ten beams,
       five per direction, each with a random head, one to three hops to its
       tail (longer chains more often), and nodes between them that are
       middle nodes or pass the beam on. The draw is repeated until a head, a
       middle node, a tail, a passing node and a node outside a beam all
       occur. Launch delays, the deadlines and launch delays of the nodes
       that do not use them, phase steps, phases, epochs, both output
       formats, the FFT length of each stream (256 to 1,024 points) and the
       antenna format of every stream are drawn as well. The launches of one
       direction lie 100 samples apart within the unit period. A middle node
       or tail waits 270 samples plus one or two units past the expected
       arrival of its upstream packet, and one unit more than the member
       before it, so that a packet delayed by the queues stays clear of the
       deadline. During the run the seed changes the layout of one or two
       beams with new epochs at an armed count, changes the length of one
       stream in the same arm or one arm earlier, corrupts every packet on
       random links in two to four windows of 600 to 760 cycles, takes one
       link down for 1,500 to 6,000 cycles, and stops and restarts a stream
       at a head or middle node. Every packet is compared with the model as
       in the other ring tests, and every counter at the end. The test prints
       the roles, directions, formats, lengths and events it hit, and fails
       when a role, a direction, a format, a length or an event left no trace
       on the links, at the tails or in the counters. Late, early, mismatch
       and hop-limit drops are not drawn. ``make tb-run-ring_random_a`` and
       ``make tb-run-ring_random_c`` pass. ``ring_random_b`` fails: a middle
       node whose stream stopped generates two earlier units of that stream
       during a link outage without its local contribution
       (``dv/known_failures.txt``). Each seed simulates about 2.1 ms and took
       10 to 14 minutes on the shared 8-core machine, two seeds at a time.
   * - ``throughput``
     - The throughput target at 8,192 points in the ``ring13`` build, outside
       CI (``make test-throughput``).

``dv/known_failures.txt`` lists the ring tests that fail and what was seen.

Single-node cover points
------------------------

The class ``ebc_tb_coverage`` holds plain covergroups with plain coverpoints
and crosses, one instance per node. Verilator samples them when the testbench
is built with ``--coverage-user`` and writes them to its coverage data file,
which ``make coverage`` reads. The tests cannot read them back, because
``get_coverage()`` returns 0 in Verilator. The table gives every point once,
with the test that is meant to hit it. Whether it was hit is read from the
coverage data, not from the test.

.. list-table::
   :header-rows: 1

   * - Group and point
     - Bins
     - Test
   * - ``arm_cg.result``, reason 0 (accepted)
     - 1
     - ``top_random_d``
   * - ``arm_cg.result``, reason 1 (``UNLOCKED``)
     - 1
     - ``top_random_d``, in its core reset step
   * - ``arm_cg.result``, reasons 2, 3, 6, 7, 8 and 9 (no target, past, beam
       off 8,192, off the grid, no arm to cancel, cancel too late)
     - 6
     - ``top_arm_past``
   * - ``arm_cg.result``, reasons 4 and 5 (busy target, duplicate count)
     - 2
     - ``top_arm_duplicate``
   * - ``arm_cg.result``, reason 10 (``RELOCK``)
     - 1
     - None at the top level. Relock is tested in ``test-ingest`` and
       ``test-control``.
   * - ``arm_cg.kind``, arm and cancel
     - 2
     - ``top_arm_past``
   * - ``change_cg.from_length``, ``to_length`` and their cross
     - 6, 6 and 36
     - ``top_lengths`` and ``top_random_d`` and ``_e``. The CI seeds hit a
       part of the 36 pairs, and the long forms more.
   * - ``change_cg.enable``, start, stop and change
     - 3
     - ``top_fmt4`` for start and stop, ``top_reconfig`` for change
   * - ``packet_cg.length`` and ``format_length``
     - 6 and 12
     - ``top_lengths`` for every length in 8+8, ``top_random_d`` and ``_e``
       for 4+4 at the lengths that their seeds draw
   * - ``packet_cg`` flags refill, fill, delay and overflow, each set and clear
     - 8
     - ``top_counters``
   * - ``reset_cg.domain``, core and ingest reset in traffic
     - 2
     - ``top_random_d``
   * - ``impairment_cg.kind``, gap, latency step, held beat, random
       backpressure, long stall
     - 5
     - ``top_random_d`` for the gap, the latency step and the long stall,
       ``top_random_a`` to ``_c`` for the held beat and random backpressure
       where their seeds draw them
   * - ``table_cg.refused``, gain, resampler and prototype
     - 3
     - ``top_table_refused``
   * - ``crossing_cg.direction``, up and down
     - 2
     - ``top_interp_cross``
   * - ``corner_cg.kind``, a delay crossing an integer sample inside a frame,
       upward and downward
     - 2
     - ``top_interp_cross`` in CI, and the long forms of ``top_random_d`` and
       ``_e`` from the model's count of slips away from a frame boundary
   * - ``corner_cg.kind``, a packet gap inside a frame
     - 1
     - ``top_random_d``
   * - ``corner_cg.kind``, an arm in the past
     - 1
     - ``top_random_e``
   * - ``corner_cg.kind``, drops under output backpressure
     - 1
     - ``top_random_d``, whose first backpressure step stalls for at least
       20,000 cycles. It samples the point when the chunks missing at the
       sink grow during the step.

Deliberate test bugs
--------------------

``dv/mutants/table.tsv`` holds one-line faults drawn with ``shuf`` across the
units, half of them in control logic. These are deliberate test bugs. Each is
applied to a copy of the tree and run against the test named in its row, and
``make mutants`` fails if any survives. The runner keeps each row's log as
``build/mutants/<row>.log`` and deletes the row's copy after its run, so that
the copies do not fill the disk; an error of the runner itself fails the row.
A case listed in ``dv/known_failures.txt`` fails without any fault, so its
failure is not taken as a kill.
``dv/mutants/survivors.rst`` records
what happened to every survivor.
