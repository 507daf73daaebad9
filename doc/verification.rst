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
       FIFO: order and fullness under random stalls on both sides. Macro
       tiling: every tiled array, and the ring's arrays with the write
       registered per bank and the read given ahead, against the flop array
       under random reads and writes, including reads of the word written in
       the cycle of the read and in the cycle before.
   * - ``test-ingest``
     - Gap mid-frame, late burst, gateway latency step (loss of lock), early
       step, FIFO overflow, relock, largest and smallest playout delay, reset of
       each domain alone in traffic, the held beat after a core reset, a
       transfer in the first cycle after each reset, stale beats queued behind
       waiting ones that must drain at one per core cycle, and one-beat packets
       that fill the count FIFO.
   * - ``test-control``
     - Every register's reset value and access type, every PSLVERR case
       (ARM_CMD with arm and cancel set both after the RAM clear and while it
       runs, when the write must wait for it), back-to-back transfers, the first access after reset, start and stop
       timing, relock refused while a stream runs, time latching, table window,
       counters and interrupt. It runs once for each shipped build, with the
       parameters of its file list and its own register table: default,
       reduced (``rtl/ebc_reduced.f``) and correlator
       (``rtl/ebc_correlator.f``). A beam DEADLINE must reset to the delay
       limit of the build where that is below 12,000. The register table
       gives that reset, because ``scripts/gen_regs.py --tb-table`` takes the
       build's skew rows (``--skew-rows``) with its other parameters. Every word
       of every beam bank, mapped or not, is written with values that no
       other word holds, read back and landed twice by a beam arm, or refused
       without beams. In the reduced and correlator builds the
       ``absent_registers`` case writes and reads every register of the
       default build's table that the build does not have (the windows of
       streams 2 and 3, or the beam banks, SPEC_CFG and the ring, link and
       spectrometer counters). Each transfer must return PSLVERR, a read must
       return 0, and no register may change. An arm that names a stream at or
       above NumStreams, alone or with stream 0, or in the correlator build
       stream 0 with a beam, must be refused with reason 2 and leave stream 0
       unlocked. The default build has every register, so the case prints
       that it has nothing to check and no ``TEST`` line. The testbench does
       not model the spectrometer fields of the stream settings outputs, so
       SPEC_CFG is checked only through reads of both banks. An ARM_CMD write waits behind posted table writes, a
       table write waits for room in a full buffer, and a table read waits
       behind posted broadcast writes. The ``relock_edge`` case steps T in four
       of every seven cycles and commits a RELOCK write with T at C - 257 four
       cycles before the commit and C - 256 three cycles before it, at each of
       the four step phases, for a stream arm and (with beams) a beam arm. The
       relock must be accepted and cancel the arm, and a write with T at
       C - 256 four cycles before the commit must be refused.
       A beam packet dropped on either link
       sets STATUS.out_drop, raises the interrupt only with its IRQ_MASK bit
       set, and is kept when it arrives in the cycle of the W1C. So does an
       antenna or a dump packet dropped on any stream alone (case
       ``status_stream_drop``), which also counts one in that stream's
       CNT_OUT_DROP or CNT_SPEC_DROP and in no other drop counter. A posted
       table write that times out sets STATUS.table_timeout, and a read that
       times out or a write that is answered does not.
       The race cases hold T and time each transfer to its cycle. In
       ``lock_window`` a bank write, a bank read, a gain table write, a write
       to another target and a write to the active bank commit 3 to 6 cycles
       after an ARM_CMD that a stream or beam target accepts or refuses. A
       write in the four cycles after the ARM_CMD, or at any time under an
       accepted arm, must be refused and change nothing, and every other
       write must take effect. In ``arm_sees_write`` the check must use a
       length written in the transfer before ARM_CMD and never one written in
       the transfer after it. ``release_window`` commits one access per arm
       in cycles k + 1 to k + 6 of a landing and of a release, for a stream
       and a beam: writes and reads of both banks, ARM_PENDING, ARM_DRAINING,
       ACTIVE_BANKS and STREAM_STATUS. A write to the released bank from
       k + 4 must survive the copy. ``release_status`` reads STATUS.arm_landed
       and watches the interrupt there. ``relock_release`` writes RELOCK in
       k + 2 to k + 5 of the release of a stop, a start and an arm of a
       stopped stream. ``bank_refusals`` writes every word of the active bank
       and of a locked shadow of every target, lengths 0, 1, 7, MaxLog2N + 1
       and 15, and delays over the limit, in both bank states, and the limits
       themselves with the reserved bits set. ``check_waits`` checks that
       ARM_RESULT reads and ARM_CMD and RELOCK writes 0 to 3 idle cycles after
       an ARM_CMD commit in the fifth cycle after it or later, with the
       decided arm seen (an arm right behind the cancel of the same arm is
       accepted and locks its target), and that register, bank and table
       transfers do not wait. ``counter_clear_edge`` clears three counters with their event 2
       cycles before to 2 cycles after the commit, and clears CNT_ARM_REJECT
       and STATUS.arm_reject before and after a refused arm's check. In
       ``table_wait_release`` a gain table write waits for room in a full
       buffer while the arm of its stream is released, and it must be taken
       or refused by the rules that hold in its commit cycle.
       ``cancel_window`` writes the shadow and reads ARM_PENDING 3 to 6
       cycles after a cancel of a stream and a beam arm (the arm holds
       through the fourth cycle), and writes the shadow in the transfer right
       after a relock that cancels the arm.
   * - ``test-commit``
     - The control block with its commit engine, driving the model
       evaluator, against a model of every target that predicts the reason of
       each command and is compared with the settings outputs cycle by cycle.
       It runs once for
       each shipped build with the parameters of its file list, and every
       case runs in every build. The cases and what each build leaves out
       are listed in the commit engine document.
   * - ``test-counters``
     - The counter set against a model of the counter rule, with the counter
       list and addresses taken from the register description. The set holds
       its own copy of the bus address, so the testbench checks the decode and
       the read word one cycle after the address, and a zero word at every
       address that is not a counter. It checks
       every address decoded and no other, each event on its own counter only, a clear that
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
       All of them at once under random backpressure and under TREADY
       patterns (single low cycles, one ready cycle in N, the header or the
       last beat held), with the order and drop rules checked. A backlog
       sent back to back after a stall, dump packets dropped alone with each
       drop pulse placed, and RAM errors in each output RAM checked for
       their address.
   * - ``test-packetizer-reduced``
     - The packetizer testbench with the reduced build's parameters, so
       that the beam banks hold P = 64 packets.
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
       whose delays cover all 1,024 phases and cross integers both ways. The
       case ``refmodel_ring_checks`` hands the ring model one packet at a time
       with each field of the receive table of the ring document wrong, and
       with two wrong at once where the order of the checks decides, and
       checks the cause counted against that table.
   * - ``test-tb-link``
     - The ring link model of the top-level testbench against the ring model:
       a header rewrite must leave the packet the model seals with the new
       fields, CRC included, only the data packet of the named beam at or
       after the first named unit takes it, and a cut packet must stop after
       its flit. A run of injected skip headers must leave back to back,
       each with its start-of-packet bit.
   * - ``test-top``
     - The whole node against the reference model: basic traffic, a packet gap
       mid-frame, a delay crossing an integer sample inside a frame through the
       interpolator, output backpressure, skip headers of ten tail beams that
       must leave back to back after a stall, the 4+4 format, a reset of each
       domain alone in traffic, the first access after each reset, the held
       beat after a core reset, and a full-size run at 8,192 points. Starts,
       stops and changes go through arms. The reconfiguration target (a change
       lands at its count, the other streams equal a run without it, the first
       valid new-mode frame within nine frames), every length with changes
       between the extremes in both directions, arms in the past, at a
       duplicate count and across a reset of each domain, an ARM_CMD write
       with both arm and cancel set, table writes refused
       while a stream runs, relocks refused while a stream runs and accepted
       with every stream stopped and arms pending, which it cancels, and
       random tests on fixed seeds. Two of them load the whole resampler
       table into one stream and move its delay over every phase at up to
       the largest first difference. Three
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
     - An outage of one link (8,750 core cycles, 20 us, in the CI form and
       100 us with ``+LONG=1``), with the flits of the catch-up counted
       against the window bound of the ring document's receive rules.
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
       passed on. In a run of ``make tb-run-ring_seven_beams_256``, made
       when every receive queue had 16 data slots, no packet was dropped as
       receive queue full. Node 1 dropped 564 packets as late, nodes 2 and 3
       dropped 213 and 7, each within its bounds below, and all 896 claimed
       units of each link and of the tail matched their claims. The queue
       is now sized per build (``rx_queue_depth`` in ``ebc_ring_pkg``, see
       the ring document's receive queue of each build), and these counts
       have not been taken again at that size. The excess is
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
   * - ``ring_output_ready``
     - TREADY patterns and a long stall at the output of node 3, the tail of
       four beams from both sides and a middle node of a fifth, with antenna
       packets of both formats and dumps at the shortest integration
       (``dv/tb/README.rst``).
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
       compared with the model. Every node loads the gains of all kept
       channels at 16 times the usual level (re 3,072 to 5,120), the input
       noise is raised to 40 LSB and the FFT runs with the schedule
       ``13'h1555``. At unity gain every row of the held units was zero in
       the model. The test fails when a row of a held unit is zero in the
       model, because a lost row there would look kept. ``+RING_SIGMA=<n>``,
       ``+RING_SCALE=<hex>`` and ``+RING_GAIN=<n>`` set the noise, the
       schedule and the gain factor for a run that looks for other values.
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
       before it, so that most packets arrive well before the deadline. The
       model decides every packet at its exact arrival count, as in every
       four-node test (``dv/tb/README.rst``, Arrival counts). During the run the seed changes the layout of one or two
       beams with new epochs at an armed count, changes the length of one
       stream in the same arm or one arm earlier, corrupts every packet on
       random links in two to four windows of 600 to 760 cycles, takes one
       link down for 1,500 to 6,000 cycles, and stops and restarts a stream
       at a head or middle node. Every packet is compared with the model as
       in the other ring tests, and every counter at the end. The test prints
       the roles, directions, formats, lengths and events it hit, and fails
       when a role, a direction, a format, a length or an event left no trace
       on the links, at the tails or in the counters. Late, early, mismatch
       and hop-limit drops are not drawn. The three seeds pass in CI, in 591
       to 639 s each beside the other tests on six cores.
   * - ``ring_faults_a`` to ``ring_faults_c``
     - Constrained-random runs on seeds 56 to 58 with the beams, roles,
       directions, lengths and formats drawn as in ``ring_random_a``. On every
       link that carries beams, all links at once, the link model puts in a
       window of bit flips, cuts one data packet after a random flit, and
       rewrites one header field of one data packet each, with the CRC made
       good again. The rewrites give every drop cause except receive queue
       full. They set the hop count above the hop limit, the kind to 2, the
       beam to one outside the build, the stream to one outside the build,
       the timestamp 16 samples off the unit grid, the beam to one that the
       receiver heads or runs the other way, the timestamp one unit back
       (late) or 30 units ahead (early), and change the beam epoch, the stream
       epoch, the log2n or the chunk of a beam whose middle or tail node is
       the receiver. Rewrites apply only to units at least two units after the
       beams land, so that every unit they name has settings. Launches and
       waits are drawn smaller where needed so that every deadline of a middle
       or tail node stays below 6 Nmax - 512 (5,632 samples), the bound of
       the ring document's Limits section, and no unit is decided after the
       release of an old bank. One link is
       then taken down for 1,500 to 6,000 cycles. Single-bit errors are
       injected into RAM group 8 of one node for 2,000 cycles and into group
       9 of one node for 1,000 cycles, and CNT_SEC of the group must rise
       while CNT_DED stays. Because a RAM group keeps at most 15 events of a
       kind, the corrected count is only bounded from below. ``ring_faults_a``
       then resets the ingest domain of one node in traffic for 20 to 200
       ingest cycles, the range of the single-node random tests.
       ``ring_faults_b`` instead injects double-bit errors into the skew
       buffer of a middle or tail node between two gaps, as
       ``ring_skew_ded_crc`` does, with 40 % of the packets on one of its
       input links corrupted meanwhile, and that link takes no other fault.
       ``ring_faults_c`` resets the core of one node drawn by the seed for
       4,000 cycles between packets, with its input links down until its RAMs
       are clear and its time base has been read again after the lock, so
       that every arrival count stays exact (``dv/tb/README.rst``, Arrival
       counts). The node then
       loads its tables and its streams and beams land again at one count,
       and its own books may miss the chunks from the reset to 8 frames
       after that count. The tail's in-order check of that node starts again
       at its first unit after the landing, and its drop counts for the hit
       check include those it counted before the reset cleared them. All three then change the membership of one or two beams in the arm that
       changes the length of one stream. Every packet is compared with the
       model, and every ring counter of every node at the end, drops by
       cause included, and the test fails when a link did not count CRC,
       hop limit and mismatch drops at its receiver, or late and early drops
       where the receiver is a middle or tail node of a beam on it.
       ``+ROUNDS=N`` repeats the link faults N times, and the long forms with
       four rounds are listed in ``dv/tests/cases/long_tests.txt``.
   * - ``ring_random_d``
     - A constrained-random run on seed 59 with the beams, roles, directions,
       lengths and formats drawn as in ``ring_faults_a``, which resets every
       node in both domains in traffic. First the ingest domain of each of the
       four nodes is reset for 20 to 200 ingest cycles, at times drawn within
       1,800 cycles of each other, each with a beat on the bus. Once the units
       that the fill flags of the resets reach have passed (eight frames of
       Nmax after the last reset), single-bit errors are injected into RAM
       group 8 of one member node for 2,000 cycles and into group 9 of
       another for 1,000 cycles, as in
       ``ring_faults_a``. The cores are then reset in two rounds, nodes 0 and 2
       together and nodes 1 and 3 together, in an order the seed draws. In
       each round one node of the pair is reset inside a data packet on one
       of its outputs and the other between packets. Each reset is held for
       4,000 cycles with the node's input links down until its RAMs are clear
       and its time base has been read again, as in ``ring_faults_c``. The packets that the reset cuts are checked up
       to the cut, and their receivers must drop them as CRC failures. Each
       node then loads its tables, and its streams and beams land again at one
       count, and its own books may miss the chunks from its reset to that
       count. Last, the membership of one or two beams changes in the arm
       that changes the length of one stream. Every packet is compared with
       the model, and every ring counter of every node at the end. The test
       fails when a node missed a reset, when a reset inside a packet cut no
       packet, when a tail of a reset node sent no unit of its beams 4 units
       after its landing, or when no changed beam combined the stream at its
       new length. Its long form (``+LONG=1``) keeps the full waits.
   * - ``ring_random_e``
     - Receive queue overflow on every link, on seed 60. Five beams run each
       way at 256 points, each over all four nodes, the east beams from one
       head and the west beams from another, so that the three nodes after
       each head are members of every beam of that direction. A member waits
       3,000 samples past the launch, and 150 more at each node after the
       first. On each of the three links of each direction whose receiver is
       such a member, the link model drops every packet for about eight unit
       periods. It holds the packets of the next unit of every flow until 50
       samples past the ready count of the third unit after it, and then sends
       them back to back, followed at one per cycle by skip packets of those
       three units of every flow that it puts on the line itself, with the
       chunk index of the flow's length. Each held packet starts a catch-up
       that adds a generated unit to the row path while the skip packets fill
       the header entries, which is how the ring document's Limits section
       says the queue overflows. The log gives the queue full drops of each
       burst. The links of the two directions take their bursts side by side.
       The beams then move two nodes on in both directions by one arm, and the
       bursts repeat, which covers all eight links. The heads of the first
       layout are drawn by the seed. The old tail of a direction sends that
       direction's units to its output packetizer, so its output link carries
       a flow only from the switch unit of the move on, and the in-order check
       of such a link starts there. With these deadlines a held packet can
       arrive within a few samples of the deadline of a lost unit, which the
       model decides at its exact arrival count (``dv/tb/README.rst``,
       Arrival counts).
       Because the model does not predict which queued packets are dropped,
       every unit from the landing of the beams on is checked against the
       contributors it claims, as in ``ring_seven_beams_256``, on every link
       and at every tail. At the end every link must have counted at least one
       receive queue full drop at its receiver, queue full and late drops
       together at most the packets that arrived on the link, and no CRC,
       early, mismatch or hop limit drop. On a node that ends no beam in a
       direction, the generated and skip counters of that direction must
       equal the packets on its output link. No beam packet may be dropped
       at an output, because the sinks hold TREADY high and the ring
       document's Limits section drops them only under backpressure. The test
       has no long form, because its bursts already reach every link. It
       fails, as ``dv/known_failures.txt`` says.
   * - ``ring_random_f``
     - RAM errors in group 9 on seed 69, with the beams, roles, directions,
       lengths and formats drawn as in ``ring_faults_a``. The seed picks a node
       that passes some beam on (middle or passing node) and ends none, so
       that every error it makes leaves it on a link. Two units after the
       beams land, single-bit errors are injected into every word written to
       group 9 of that node for 1,000 cycles, which covers the receive
       queues, staging buffers and transmit queues of both engines. They are
       corrected, so every packet must match the model and CNT_DED must stay.
       CNT_SEC is bounded from below by the flits sent from 80 cycles into the
       window to its end, up to 15, and from above by the flits received in
       the window and twice the flits sent in it and for 200 cycles after it,
       with 320 more for its first 80 cycles. Then double-bit errors (code
       word bits 300 and 420) are injected for 240 cycles. The ring document
       fixes the outcome in each RAM, apart from the sum of a row read with a
       receive-queue error, and the test accepts a packet that differs from
       the model only in these ways. A packet with a transmit-queue error
       leaves whole with a failing CRC, and the next node must
       drop it as a CRC failure and catch up as the model predicts. A packet
       with a good CRC must carry the RAM error flag and otherwise the model's
       header, and every row that differs must be zero (a staging-buffer
       error), unless the unit's upstream packet reached the node's receive
       queue in the window. Such a row was read with a receive-queue error and
       its sum is unknown, and the saturated flag and the stream's beam
       saturation count may then differ too. Every packet that left goes on
       to the next node's model as it left, so every later packet and beam
       packet is predicted. The RAM group keeps at most 15 events of a kind
       (interface specification, Counted events), so CNT_DED of group 9 is
       bounded from below by the words that differ on the links, up to 15,
       and from above by the flits received in the window plus 32 rows and
       the flits of each packet that left with an error. CNT_SEC must stay,
       ECC_CAPTURE must name group 9, an engine and one of its three RAMs,
       and every RAM must have shown an error on a link. Every other counter
       of every node is compared with the model at the end. The specification does not give
       the layout of the code word, so the test requires the kind, beam,
       stream and timestamp of a packet with a failing CRC to be the model's,
       which holds while bits 300 and 420 fall in the reserved bits of a
       header.
   * - ``ring_lock_loss``
     - Loss of lock and relock of a middle node on seed 70, with the beams,
       roles, directions, lengths and formats drawn as in ``ring_faults_a``.
       The node that is a middle node of the most beams loses lock while
       every beam runs: its gateway leaves out 400 samples, so the run of
       filled slots passes the loss-of-lock limit of 256 once and T runs on.
       The fill of count G + 256, where G is the first count of the gap,
       raises it. CNT_LOSS_OF_LOCK must read 1 and LOCK must stay locked.
       The node's flows go on without a restart. The test reads the model's
       flow state 64 samples before count G + 256 and lists the member units
       of the node that are undecided then, ready at G + 256 and not yet due.
       Each must match the model on the node's ring link, or in a beam
       packet where the node is the tail, and the list must not be empty.
       A copy of the model that restarted the flows at G + 257 failed this
       check on every listed unit. The node's streams are then stopped by
       an arm, its counters of the stream datapath cleared, its four links
       taken down between its packets, and RELOCK written in the middle of
       a gateway packet while its gateway falls 100 samples behind, so that
       T moves back at the new lock. The node model starts over with the same tables, the ring model
       restarts the node's flows at the lock count that the tracker
       predicts, and the links come back once T has been read again. The
       streams restart by an arm 8 Nmax + 512 samples after the lock. Every
       packet on every link, every beam packet, every antenna packet and
       every ring counter is compared with the model. The node must combine
       units again after the restart, CNT_LOSS_OF_LOCK must read 1 on the
       node and 0 on the others, and every tail must send every flow at
       least 4 units past the restart. Its inputs are down while the node
       is unlocked, and ``ring_relock_unlocked`` and ``ring_relock_catch_up``
       cover the relock with the links up, and ``ring_first_lock_unlocked``
       the wait for the first lock after a core reset.
   * - ``ring_relock_unlocked``
     - Packets that reach a node while its time base is unlocked, on seed 71,
       with the draw, the loss of lock and the stop of ``ring_lock_loss``.
       RELOCK is written while the node's gateway leaves out 6,144 samples
       from its next packet on and falls 100 samples behind, so the node
       stays unlocked through the gap and T moves back at the lock. Its
       inputs are taken down between packets around the relock and again
       from 400 samples before the gateway comes back until T has been read
       after the lock. In between they are up, so every arrival falls at
       least 4 counts before the lock, which the test checks. On each input
       the link model also puts four skip packets: a unit long past the
       delay limit of a beam that the node is off for and of a member beam
       of that direction, a member unit at the hop limit, and a unit of a
       beam that the node heads. The test classes every packet that arrived
       unlocked by the receive rules from its own plan. It is forwarded when
       the node is off for its beam, because the first late check passes
       while unlocked, and dropped as mismatch where the node heads the beam
       or is a member the other way, as hop limit at the limit, and as early
       otherwise. The node's drop counters by cause and the forwards on its
       outputs must match these classes 300 cycles after the last arrival,
       before the lock, because a decision waits only behind other decisions
       (ring specification, Row path), and again 3,000 cycles after T has
       been read after the lock.
       No unit may be generated or skipped while the node is unlocked. After
       the lock the node must send no unit of a flow of its own below the
       first unit that is not ready at the lock count, and a flow that it
       ends must leave its output unit by unit from that unit on. The rest
       is checked as in ``ring_lock_loss``. The test passes
       (``make tb-run-ring_relock_unlocked``).
   * - ``ring_relock_catch_up``
     - The flows through and from a middle node across a relock with its
       links up, on seed 72. The steps are those of
       ``ring_relock_unlocked``, with a gap of 1,536 samples, a gateway that
       moves 120 samples ahead so that T moves forward, and no packets of the
       link model's own. The packets that arrive unlocked are checked by
       cause after the lock only. While the node is unlocked it sends no unit
       of its own flows, so the next node generates those units at its
       deadlines and catches up when the node's first unit after the lock
       arrives. Every packet on every link and every beam packet is
       compared with the model, so a catch-up must send one generated unit
       and skip packets for the others, a skip unit must leave a tail as a
       header alone, and every unit must sum contributions of one timestamp
       and one pair of epochs. The tail check takes every unit of a flow
       once and in order, and a flow that the node ends goes on from the
       first unit that is not ready at the lock count. At least one skip
       packet or header-only beam packet must match after the relock, and
       every ring counter of every node is compared at the end. A copy of
       the test made outside the repository, which expected the first unit
       after the lock one unit later, failed both the check of the node's own
       units and the tail check. The test passes
       (``make tb-run-ring_relock_catch_up``), with 27 packets dropped as
       early while unlocked, and 8 skip packets, 16 generated first units of
       catch-ups and 22 header-only beam packets after the relock.
   * - ``ring_first_lock_unlocked``
     - Packets that reach a node before its first lock after a core reset,
       on seed 73, with the draw of ``ring_faults_a``. The node of
       ``ring_lock_loss`` is reset for 4,000 cycles between its output
       packets with its inputs down, and its gateway is held off from its
       next packet on. After the RAM clear every beam of the node is off,
       and its inputs are up for 10,752 cycles (6,144 samples) while it is
       unlocked. On each input the link model also puts a skip packet of a
       unit long past the delay limit, which the node must forward because
       the first late check passes while unlocked, and one at the hop
       limit. The gateway is let go 300 cycles after the inputs are down
       again, and the packets that arrived unlocked are checked by cause
       before and after the lock as in ``ring_relock_unlocked``. The node
       then loads its tables, its streams and beams land again at one count,
       and every packet, beam packet and counter is compared with the model.
       The test passes (``make tb-run-ring_first_lock_unlocked``).
   * - ``ring_late_across_arm``
     - A beam arm takes node 2 out of beam 0. Node 1's packet of the last unit
       before C is held on link 1E until node 2 has released the old bank, and
       node 2 must drop it as late, because lateness is decided from the unit
       and T before any bank is read.
   * - ``ring_arrival_instant``
     - Node 1 loses three units of a flow that it ends with a long deadline,
       and the next packet of that flow is held on link 0E together with the
       packet of another flow. Both are released so that the second packet's
       last flit arrives while node 1 catches up on the first, once with an
       arrival count one below its unit's deadline (combined) and once one
       above it (generated at the deadline, and the packet dropped as late).
       The arrival counts are exact, as in every four-node test. Each arrival
       is placed in a cycle whose neighbour on the far side of the deadline has
       the same T, so that an arrival count taken one cycle off still gives
       the same outcome.
   * - ``ring_hold_dropped``
     - Six units of one flow are lost on link 0E, and node 1 waits only 400
       samples past the launch, so each falls due before the next packet of
       its flow could arrive. Skip packets of that flow with the hop count at
       the hop limit arrive at node 1 every 3 cycles (``+HOLD_GAP`` sets
       another gap), from 200 samples before the first deadline until 300
       samples past the bound of the last. Every one is dropped at the hop
       limit, and each lost unit must leave node 1 within 1,715 samples of its
       deadline, plus 65 samples for the row path and one packet ahead in the
       transmit queue.
   * - ``ring_outage_longest_deadline``
     - Three beams end at node 1 with the largest deadline of the build
       (3,916 samples), and link 0E is down for 8,750 cycles, so every flow
       comes back with one generated unit and about six skips. No row may be
       blanked or counted as a tag miss, as the model predicts.
   * - ``ring_tx_ded``
     - Double-bit errors are injected into group 9 of node 0, which only heads
       beam 0 and receives nothing, from 20 cycles after stream 2's packet of a
       unit leaves until 300 cycles later, so that only the transmit-queue
       writes of stream 3's packet are hit. That packet must leave with a bad
       CRC, node 1 must drop it as a CRC failure and catch up, CNT_DED of group
       9 at node 0 must equal the flits that differ from the model on the
       link, and ECC_CAPTURE must name the transmit queue and the last of them.
   * - ``ring_unit_carry``
     - The beams of ``ring_basic`` from a count base just below 2^37 samples
       (``+COUNT_BASE=137438913472``), so that the unit count of every flow,
       the timestamp divided by 512, crosses a multiple of 2^28. The beams land
       16 units before count 2^37 and run 48 units past it. Every packet is
       compared with the model, every counter at the end, and every tail must
       send every flow's units at least 16 units past the crossing. The test
       fails when the lock leaves no room for the 16 units before it.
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
     - ``top_relock``
   * - ``arm_cg.kind``, arm and cancel
     - 2
     - ``top_arm_past``
   * - ``change_cg.from_256`` to ``from_8k``, the changes of a running
       stream from each length to each other length
     - 30
     - ``top_lengths``, ``top_lengths_b`` and ``top_lengths_c``.
       ``top_lengths_c`` takes the pairs that need a second arm of a stream
       after the first has been released, among them the changes from
       8,192 points to 512, 1,024, 2,048 and 4,096 points. The pairs from
       1,024 to 256 and 512 points and from 512 to 1,024 points come from
       ``top_reconfig`` and ``top_arm_duplicate``. A start or a stop gives
       no pair.
   * - ``change_cg.enable``, start, stop and change
     - 3
     - ``top_fmt4`` for start and stop, ``top_reconfig`` for change
   * - ``change_cg.segment``, a change of a running stream that keeps the
       delay and phase model running, and one that loads a new segment
     - 2
     - ``top_reconfig`` for the first, ``top_counters`` (the segment arm of
       stream 3) for the second
   * - ``packet_cg.length`` and ``format_length``
     - 6 and 12
     - ``top_lengths_c`` for all but 8+8 at 512 points, which ``top_lengths``
       runs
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
       ``top_stale_beat`` for the held beat and ``top_backpressure`` for
       random backpressure and the long stall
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
     - ``top_backpressure``, which fails when its stalls drop no chunk, and
       ``top_random_d``, whose first backpressure step stalls for at least
       20,000 cycles. It samples the point when the chunks missing at the
       sink grow during the step.
   * - ``ingest_cg.playout_delay``, 8 (the smallest that the tracker can
       decide)
     - 1
     - ``top_random_f``
   * - ``ingest_cg.playout_delay``, 9 to 15
     - 1
     - ``top_random_g`` (14), and ``top_relock``, which relocks with 10
   * - ``ingest_cg.playout_delay``, 16 to 31
     - 1
     - ``top_random_c`` (16)
   * - ``ingest_cg.playout_delay``, 32 (the reset value)
     - 1
     - ``top_basic``
   * - ``ingest_cg.playout_delay``, 33 to 47
     - 1
     - ``top_random_a`` (47)
   * - ``ingest_cg.playout_delay``, 48 (the largest)
     - 1
     - ``top_random_b``
   * - ``lock_cg.loss_of_lock``, a loss of lock from a run of filled slots
     - 1
     - ``top_counters`` (a gap of 300 counts)

``top_arm_command`` has no point of its own. It checks one transfer, which
must return PSLVERR within 2,000 cycles and change nothing, and it fails
otherwise.

The change points are sampled when the testbench's estimate of the time base
passes the landing count by 16 samples, with the arm still in the control
processor model's mirror. An arm that a cancel, a relock or a core reset
removes before that is not counted. The playout point is sampled at every lock
that the tracker predicts. Playout delays of 2 to 7 have no bin, because the
tracker decides a beat only 8 samples or more inside the playout
(``dv/tb/README.rst``, Random tests).

Ring cover points
-----------------

``ebc_tb_ring_coverage`` (``ring.coverage`` of the four-node harness) holds
the ring's cover points. At the end of every ring test it samples each drop
cause that the model counted on each input link, because those counts are
compared with the RTL's counters, and each role and direction of a beam
setting together with each length of a stream setting that held at one count
with it. The model counts no receive queue full drop, so ``ring_random_e`` and
``ring_seven_beams_256`` sample that cause from the receivers' counters, which
they bound against the packets on the links. The tests sample the other
points when their case happens. As with
``ebc_tb_coverage``, Verilator writes them to its coverage data file, and no
test reads them back. The test named for a point is one that hits it.

.. list-table::
   :header-rows: 1

   * - Group and point
     - Bins
     - Test that hits it
   * - ``drop_cg.link_cause``, CRC, hop limit and mismatch
     - Each of the 8 input links
     - ``ring_faults_a``, ``ring_faults_b`` (every link that the seed's beams use),
       ``ring_random_f`` (CRC on the two links out of its node)
   * - ``drop_cg.link_cause``, late and early
     - Each of the 8 input links
     - ``ring_faults_a``, ``ring_faults_b`` (links whose receiver is a middle or tail node of a beam on them)
   * - ``drop_cg.link_cause``, receive queue full
     - Each of the 8 input links
     - ``ring_random_e``
   * - ``layout_cg.role_dir_length``
     - Head, middle and tail, east and west, 256, 512 and 1,024 points
     - ``ring_random_a`` to ``_c``, ``ring_random_f``, ``ring_faults_a``,
       ``ring_faults_b`` (drawn per seed), ``ring_unit_carry`` (1,024 points)
   * - ``rewrite_cg.header_field``
     - Each of the 12 header rewrites of the link model
     - ``ring_faults_a``, ``ring_faults_b``
   * - ``reset_cg.node_domain``, core
     - Nodes 0 to 3
     - ``ring_random_d``
   * - ``reset_cg.node_domain``, ingest
     - Nodes 0 to 3
     - ``ring_random_d``
   * - ``corner_cg.length_with_membership``
     - A length change in the arm that changes the membership of a beam
     - ``ring_faults_a``, ``ring_faults_b``
   * - ``corner_cg.skew_ded_with_crc``
     - Double-bit skew-buffer errors and CRC drops on a link into the same node
     - ``ring_skew_ded_crc``, ``ring_faults_b``
   * - ``ram_cg.group_kind``, group 8
     - Single-bit and double-bit errors
     - ``ring_faults_a`` (single), ``ring_skew_ded_crc`` (double)
   * - ``ram_cg.group_kind``, group 9
     - Single-bit and double-bit errors
     - ``ring_faults_a`` (single), ``ring_tail_ram_error`` (double),
       ``ring_random_f`` (both)

The links that a seed's beams use, and the lengths that its streams run,
are drawn, so which bins of ``link_cause`` and ``role_dir_length`` a seed
hits is known only from its log, where every sampled drop is printed as a
``cover:`` line. The table gives the test that is built to hit each point.
The data file of ``ring_random_e`` (``make tb-run-ring_random_e``) holds a
sample of the receive queue full bin of every link, but ``make coverage`` has
not been run over the CI tests with it. The data file of the first run of ``ring_random_d`` holds a
sample of every ``reset_cg`` bin, but the test fails (see
``dv/known_failures.txt``), and ``make coverage`` has not been run over the
CI tests with it.

Coverage
--------

Every Verilator build of ``make test`` is compiled with the flags in
``COV_VFLAGS`` (``--coverage-line --coverage-user``, set in
``dv/coverage/coverage.mk``), and every simulation writes its own data file
``build/cov/<test>.dat``. The same simulators therefore serve the tests and
the coverage. After the tests, ``make coverage`` merges the data files with
``verilator_coverage``, prints the figures of every unit and of the whole
default build, and lists the points not hit in ``build/cov_report/missed.txt``.
``build/cov_report/merged.info`` holds the merged data in lcov format for
``genhtml``. You can run the report over any subset of the tests, but the
targets apply to the data of all CI tests.

The counts follow Verilator's own coverage types:

.. list-table::
   :header-rows: 1

   * - Figure
     - What is counted
   * - Line
     - Verilator's line points, one for each block of statements (a process
       body, a case item, the branch of an if chain that has no else)
   * - Branch
     - Verilator's branch points, the taken and not taken arm of every
       ``if`` and both arms of every conditional operator
   * - Cover point
     - Every bin of every covergroup declared in ``dv/``, counted from the
       samples in the data file, because ``get_coverage()`` returns 0 in
       Verilator

Points are counted per module and not per instance. A point is hit when any
instance hit it in any test, and the same source position seen by a unit
testbench and by the top-level testbench is one point. A unit is a folder of
``rtl/`` that contributes files to ``rtl/ebc_default.f``, and only the files
of that list are counted. The points of a unit build with other parameters
(for example the reduced and correlator configurations of ``test-control``) add to the same
points, so logic that only another build uses must be excluded. Note that a
package function called by the testbench counts as hit, and that most line
points of the rotator unit are the 1,024 entries of the quarter-wave table,
one case item each.

``make coverage`` fails when:

* line or branch coverage of a unit or of the total is below 90 %,
* a unit has no line or branch points in the data,
* a covergroup declared in ``dv/`` has no bins in the data, or a bin has no
  sample,
* a line of a data file cannot be parsed, or ``verilator_coverage`` fails,
* an exclusion matches no point.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds every exclusion on one line, with the
files it applies to (a pattern), a piece of source text, the kind of point
(line, branch or all) and the reason. A point is excluded when its file
matches and the source line that Verilator gives for it contains the text.
Text is used instead of line numbers so that an exclusion follows its code
when the file changes.

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from one ``make coverage`` over the data of a part of
the CI tests only: ``test-channel``, ``test-common``, ``test-ingest``,
``test-packetizer``, ``test-spectrometer``, ``test-scrub``, ``test-beam``,
``test-ring-unit``, and ``top_basic`` and ``top_random_a`` of the ``tb10``
build. The other unit tests, the other top-level tests and the four-node
tests did not contribute, and the target failed on this data. All 855 FFT
lines not hit are entries of the twiddle table (``ebc_fft_twiddle_rom.sv``).
No test at more than 1,024 points contributed, and whether those tests reach
the missing entries has not been checked.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines hit
     - Line %
     - Branches hit
     - Branch %
   * - channel
     - 23 / 23
     - 100.0
     - 60 / 60
     - 100.0
   * - common
     - 91 / 95
     - 95.8
     - 156 / 156
     - 100.0
   * - control
     - 159 / 178
     - 89.3
     - 159 / 192
     - 82.8
   * - fft
     - 241 / 1,096
     - 22.0
     - 100 / 104
     - 96.2
   * - ingest
     - 33 / 33
     - 100.0
     - 62 / 62
     - 100.0
   * - model
     - 28 / 29
     - 96.6
     - 26 / 26
     - 100.0
   * - packetizer
     - 80 / 80
     - 100.0
     - 161 / 164
     - 98.2
   * - pfb
     - 37 / 38
     - 97.4
     - 65 / 68
     - 95.6
   * - resampler
     - 62 / 64
     - 96.9
     - 80 / 84
     - 95.2
   * - ring
     - 180 / 181
     - 99.4
     - 250 / 257
     - 97.3
   * - rotator
     - 1,044 / 1,044
     - 100.0
     - 20 / 22
     - 90.9
   * - spectrometer
     - 23 / 23
     - 100.0
     - 42 / 42
     - 100.0
   * - top
     - 10 / 10
     - 100.0
     - none
     -
   * - total
     - 2,011 / 2,894
     - 69.5
     - 1,181 / 1,237
     - 95.5

Of the covergroup bins, 5 of 13 in ``arm_cg``, 14 of 51 in ``change_cg``, 2
of 5 in ``impairment_cg``, 16 of 28 in ``packet_cg`` and 1 of 2 in
``reset_cg`` were hit, and none in ``crossing_cg`` or ``table_cg``. Most of
the missing bins belong to the tests that did not run (``top_arm_past``,
``top_arm_duplicate``, ``top_lengths``, ``top_ingest_reset``,
``top_interp_cross``, ``top_table_refused`` and the others named in
``dv/tb/README.rst``).

Coverage slows the simulators. The ``tb10`` build took 35.5 minutes of CPU
time with ``COV_VFLAGS`` against 19.7 minutes without, with 160 MB of
generated C++ against 69 MB, and ``top_basic`` took 256 s of CPU time against
203 s. For ``test-channel`` the build took the same CPU time, and the run
3.4 s against 2.9 s. All of these were measured on the shared 8-core machine
under heavy load.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal/``, one make target
per proof (``make formal-<name>``), so ``make -j`` runs them side by side. Each
prints ``TEST formal_<name> PASS`` or ``TEST formal_<name> FAIL``. A proof
that ends undecided, finds a counterexample, or runs past its time limit
fails its target. The limit is the processor time of each process of the
proof, 540 s (``FORMAL_CPU``), and 900 s for the receive queue's proof
(``FORMAL_RING_RX_CPU``), which starts first. A wall-clock limit of 3,600 s
(``FORMAL_TIMEOUT``) stands behind it. Each proof prints its wall-clock and
processor time. The log of each proof is ``build/formal/<name>.log``.

Each proof reads the RTL with ``read_slang -D SYNTHESIS``, so the concurrent
assertions of the RTL are left out. A harness module instantiates the unit at
a small size, drives its inputs freely, constrains them to the legal protocol
with ``assume``, keeps a small model of what the unit must do, and checks it
with immediate assertions. Order and loss are checked with one tracked item:
the harness picks an arbitrary index from the free initial state, records the
item written with that index and checks that the read with the same index
returns it. Because the index is arbitrary, this holds for every item. The
same properties are written as concurrent assertions at the end of the unit's
module, and they run in every Verilator simulation of the unit.

An induction proof holds for every reachable state. A bounded proof holds only
for the first cycles after reset, and the text below the table gives what its
depth reaches. The times in the table were measured by ``make -j2 formal`` on
a shared machine with a load average of about 20, and the whole target took
374 s when it did not yet include the receive queue's proof. The whole
target with that proof has not been timed.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit, size
     - Proof, depth
     - Time
     - Assertion in the RTL
   * - Words leave in the order written, none lost or repeated. Never more
       than Depth words held, no read when empty. Full and empty exact: each
       side's level is its own count less the other side's count of two of
       its clock edges earlier, or three when the crossing resolves late
     - ``ebc_fifo_async``, 8 words of 4 bits, with late synchronizers
       (``fifo_async``)
     - Induction, 12
     - 5 s (6 s of processor time)
     - ``fifo_order_a``, ``fifo_no_overflow_a``, ``fifo_no_underflow_a``,
       ``fifo_full_exact_a``, ``fifo_empty_exact_a``
   * - Each locked slot's count is the previous one plus one
     - ``ebc_ingest_read``, one stream, playout delay 2 to 48, relock in
       any cycle (``ingest_time``)
     - Induction, 3
     - 2 s (1 s of processor time)
     - ``time_step_a``, ``slot_count_step_a``
   * - A beat is taken only in the slot of its own count, and a live beat at
       the head in that slot is taken, so a slot without its beat is filled.
       Every popped beat leaves the head exactly once, and a live one with
       exactly one of a take, a stale drop and an out-of-window drop
     - ``ebc_ingest_read``, as above (``ingest_read``)
     - Induction, 1
     - 106 s (102 s of processor time)
     - ``take_own_slot_a``, ``ingest_take_due_a``, ``ingest_held_a``,
       ``ingest_leave_once_a``
   * - Every accepted beat is written to the data FIFO once with its data,
       dropped and counted once, or discarded with its held packet, as the
       write-side rules give. A count entry is written where the rules ask
       for one and tagged with the place that its beat takes, and the count
       that the read side rebuilds is the packet's TUSER plus the beat index.
       Neither FIFO is written when full. TREADY is low while either reset is
       asserted and is never high before the third ready edge (E3). From the
       cycle after E3 it is high whenever the data FIFO had room for two more
       beats at the last edge, which after a reset it always has
     - ``ebc_ingest_write`` at its build size, 64 data and 32 count entries
       (``ingest_write``)
     - Induction, 2
     - 8 s (6 s of processor time)
     - ``ingest_ready_reset_a``, ``ingest_ready_early_a``,
       ``ingest_ready_first_a``, ``ingest_write_once_a``,
       ``ingest_write_data_a``, ``ingest_drop_once_a``,
       ``ingest_no_overflow_a``, ``ingest_entry_a``, ``ingest_count_a``,
       ``ingest_tag_a``
   * - Reason of every arm and cancel by the rules of the interface
       specification, lowest code first. An accepted arm takes its count, a
       refused one changes nothing. A target is locked from the cycle after
       the commit of its arm to its copy, and only then. A target lands only
       when T has reached C, and is copied only after it landed and T has
       reached C + 8 Nmax
     - ``ebc_commit``, 2 streams, 10 beams, Nmax 256 (``commit``)
     - Induction, 2
     - 40 s (19 s of processor time) by ``make formal-commit``
     - ``commit_reason_a``, ``commit_count_a``, ``commit_lock_a``,
       ``commit_unlock_a``, ``commit_land_a``, ``commit_release_a``
   * - A data slot is given only when free and freed only by its owner, once.
       A header entry holds one packet at a time, and a drop is one packet.
       Accepted packets are offered at the head and popped in arrival order,
       none lost or repeated
     - ``ebc_ring_rx`` at 8 data slots and 16 header entries (``ring_rx``)
     - Induction, 1
     - 19 s (16 s of processor time) by ``make formal-ring_rx`` at a load
       average of about 15
     - ``slot_taken_twice_a``, ``cut_free_slot_a``, ``check_free_slot_a``,
       ``drop_twice_a``, ``head_order_a``, ``release_free_a``,
       ``queue_overflow_a``
   * - Neither transmit queue overflows: at most 66 flits (2 packets) in
       the RAM, and the packet queue never refuses a finished packet
     - ``ebc_ring_tx`` at its build size (``ring_tx``)
     - Induction, 3
     - 85 s (18 s of processor time) at a load average of 25
     - ``queue_bound_a``, ``packet_overflow_a``
   * - Flits leave in the order written, none lost or repeated, each header
       at its place. A flit read with a double-bit error keeps its place, and
       its packet leaves with a CRC that fails
     - ``ebc_ring_tx`` at its build size (``ring_tx_order``)
     - Induction, 3
     - 466 s (259 s of processor time) at a load average of 25
     - ``link_order_a``, ``link_crc_a``
   * - Descriptors leave in the order that space was given. A packet leaves
       whole only if it closed with all its words, and otherwise its
       descriptor is void, so the reader skips its space whole
     - ``ebc_packetizer_region``, 2 streams, 8 beats of space, packets of 4
       words (``packetizer_region``)
     - Induction, 3
     - 4 s (4 s of processor time) by ``make formal-packetizer_region``
     - ``descriptor_unclosed_a``, ``descriptor_void_a``
   * - Every beat read of a packet is its own header or its own words, in
       their places
     - ``ebc_packetizer_region``, as above (``packetizer_region_data``)
     - Bounded, 19
     - 1,043 s (623 s of processor time) by
       ``make formal-packetizer_region_data``, beside the CI run
     - none, the packetizer tests compare every packet
   * - A stream never closes a packet while the header of its previous packet
       still waits to be offered
     - ``ebc_packetizer_region``, as above (``packetizer_region_overrun``)
     - Bounded, 12
     - Fails in step 8, a known failure (below)
     - ``closing_overrun_a``
   * - A region is popped only when it offers a packet, and only beats of
       whole packets popped in an earlier cycle are read, each once and in
       order. A beat is freed in the cycle of its read. A void packet is
       never read and is freed whole, after or with the last read of the
       packets ahead of it and before the first read of any later packet of
       its region. Every beat read leaves on TDATA once, in read order, with
       TLAST on exactly the last beat of its packet, and TDATA and TLAST hold
       while TVALID waits for TREADY. A void antenna or dump packet is popped
       in the cycle after it reaches the head. With TREADY high in every
       cycle since reset, a beat leaves five cycles after its read, and after
       a beat TVALID falls only if that beat was the last of its packet and,
       seven cycles before, no whole antenna or dump packet and no beam
       packet waited behind the heads being popped or, six cycles before, the
       beam packet popped was void
     - ``ebc_packetizer`` with one stream and its three regions replaced by
       descriptor queues of four packets, of 1 to 15 beats (antenna, beams)
       and 1 to 57 beats (dumps) (``packetizer_reader``)
     - Induction, 3
     - 66 s (65 s of processor time) by ``make formal-packetizer_reader``
       at a load average of about 16
     - ``pop_empty_a``, ``pop_outside_window_a``, ``void_picked_a``,
       ``whole_skipped_a``, ``axis_hold_a``, ``tag_matches_ram_a``,
       ``tag_matches_beam_a`` and ``tag_matches_spec_a``. The read and free
       rules of each region, the order and framing on TDATA and the rate rule
       have none
   * - Saturation is flagged only for a sum whose operands came with
       ``valid_i`` seven cycles earlier, and never for a cycle before the last
       reset
     - ``ebc_mac_sum`` at the resampler's and the polyphase front end's
       sizes (``mac_sum``)
     - Induction, 8
     - 1 s (2 s of processor time) by ``make formal-mac_sum``
     - ``saturated_input_a``

The asynchronous FIFO is proved with ``multiclock on``: both clocks are free
inputs, so every order of the two clocks' edges is covered, and one proof step
is one change of the inputs. Both resets are held in the first step only. The
induction is strengthened by assertions that tie the binary and Gray pointers
and both synchronizer stages to the harness counts, bound the sum of the gaps
between the counts around the two synchronizers by Depth, and keep the tracked
word in its memory slot.

Metastability is modelled by the usual abstraction of a flop that resolves
late. The proof reads ``dv/formal/fifo_async_sync_late.sv`` in place of
``ebc_sync_bit``. Its first stage takes, at each edge, either the pointer at
its input or, when a free input of the harness chooses, the pointer that it
saw at the previous edge, so every crossing takes two or three edges of the
reading clock. The whole pointer is delayed together, which is exact for a
Gray pointer that moves once between two edges and stands for a pointer
that moved more than once by its older value. The harness keeps the count
each synchronizer saw at its previous edge and follows the same choice, so
the exact full and empty checks compare each level with the other side's
count as the synchronizer delivered it. With the choice left out of the
harness model, the bounded check fails in step 3, which shows that the late
resolution is reached.

The ingest read harness plays the count FIFO of one stream and sends each
beat's own 64-bit count as its data, so the beat at the head names its count
and the check compares it with T when the beat is taken. Counts have 16 free
bits: bits 12:0 and 33:32 are free and one bit fills bits 31:13, so counts
differ by small and by large amounts and gaps of either size occur. The
playout delay is free from 2 to 48, which is the whole range that the
specification allows. ``cfg_i.relock`` is free, so a relock can come in any
cycle, locked or not. The harness assumes that the write-side drop toggle
changes in no three core cycles in a row, which the 7:4 clock ratio
guarantees. The skid buffer (8 entries), the low-bit head comparison and the
pipeline are at their build size. Only the data FIFO level is narrower (4
bits). The read side uses it only to count the beats that a relock flushes,
and a flushed beat is dead, so the level bounds only how many beats go dead.

The take check closes by induction (``smtbmc bitwuzla``, one step) because the
harness records the T that each beat was compared with at stage C and carries
it beside the beat through stage D, the skid buffer and the head. Every live
beat's range flag and sign must match its count less that T, its low bits must
match its count, and its age (T now less that T) is bounded by its place in
the queue. A head stays at most 66 slots (64 in the window and up to two
cycles behind write-side drops), so a beat gains at most 68 slots of age for
each place ahead of it and is at most 678 slots old at the head, well inside
the 2,048 on either side in which the low-bit comparison is exact. The count
of beats popped less the count of beats that left the head must equal the
beats held in stages A to D, the skid buffer and the head, and a relock
restarts that count from the beats that it leaves in stages A to C. Because the proof holds in every reachable state, it
covers a full skid buffer and a head that waits its whole window. With
``yices`` the same induction did not finish in 5 minutes.

``make formal-ingest_read_cover`` shows that these states are reached from
reset. Its cover check of 100 steps (``-D INGEST_READ_COVER``, 145 s of
processor time) finds a take in step 8, a take after a relock of a locked time
base in step 12, a full skid buffer behind a waiting head in step 14, and a
full skid buffer behind a head that has waited 48 slots, the largest playout
delay, in step 93. It fails if a cover is not reached.

The write-side harness instantiates ``ebc_ingest_write`` at its build size
with the reset synchronizer of ``ebc_ingest`` in front of it, and drives both
resets, ``ram_ready_i`` and the bus freely. It keeps its own model of the
packet and held-beat rules from the bus alone, and plays both FIFOs as the
write side sees them: the read side may free any number of the words that
were written, which covers every synchronizer delay. The ready signal is
assumed to fall only with the core reset, as the core drives it. The
induction is strengthened by tying the framing, held and discard flags, the
next and expected counts, the staged beat, the write position and the reset
and ready synchronizer stages to the harness model. Because the proof is an
induction at the build size, it holds for every FIFO level and every count.
``make formal-ingest_write_cover`` runs the harness at 4 data and 4 count
entries (``-D INGEST_WRITE_COVER``), so that the full FIFOs are near, and
reaches a write-side drop, a held packet, a start written without an entry,
TREADY low for a full FIFO and an entry in mid-packet within 11 steps.

The simulation forms of the ingest properties are in
``dv/formal/ingest_check.sv``, which binds one checker into ``ebc_ingest``
and one into ``ebc_ingest_read``. The ingest unit testbench compiles it, so
every case of ``make test-ingest`` runs them. The write-side checker counts
the ready edges only while ``ram_ready_i`` stays high, and it ignores the
first ingest edge, before which a flop whose reset has been low since time 0
still holds its random initial value. The times of the ingest and FIFO rows
were measured by their own make targets, run two at a time at a load average
of about 25.

The commit engine proof is an induction of two steps (``smtbmc yices``). The
harness commits a command in every cycle that the engine takes one, and T is a
free input, so a landing or a copy can fall in any cycle. A relock pulse is
allowed where the relock rule held in its own cycle or in the cycle before,
because the control block decides the rule in the cycle that commits the
RELOCK write and the pulse reaches the engine a cycle later. The induction is
strengthened by assertions that the harness proves with the rest:

* every count that the engine holds (the recorded command and time, each
  target's C, the harness delay line of T) stays in the spread form below;
* each check stage holds its part of the recorded command: the count halves,
  the limit (T of the commit plus the arm guard or the cancel margin) with
  its carry, the low and the joined compare, the per-target count matches
  against the present C, and the unlocked, target and alignment flags;
* the two time base stages equal T one and two cycles back, with the drain
  offset and its borrow, and each target's compare bits equal T three cycles
  back against that target's C of the cycle before;
* a compare is valid only for a target that was armed in the cycle before, and
  a target armed in both cycles kept its C;
* landed and soon are set only on armed targets;
* in the first cycles after reset the time stages and the compares hold the
  values that the reset leaves, no check is past its first stage and no
  target is armed.

``make formal-commit`` passes in 40 s (19 s of processor time) at a load
average of about 15. Earlier attempts with fewer of these assertions, deeper
steps or ``abc pdr`` did not finish in 8 to 15 minutes.

A cover run of the same harness to 22 cycles (``dv/formal/commit_cover.sby``)
shows that these states are reached from reset, each in the cycle given. It is
not part of ``make formal``, and you run it with ``sby -f -d
build/formal/commit_cover dv/formal/commit_cover.sby``, which took 19 s.

.. list-table::
   :header-rows: 1

   * - State
     - Cycle
   * - A third arm checked while two arms are pending
     - 15
   * - A cancel accepted while two arms are pending
     - 15
   * - A duplicate of the newer of two pending arms
     - 15
   * - A third command decided after a landing and a copy
     - 15
   * - A fourth command checked while two arms are pending, after a copy
     - 20

To show that the harness finds a fault that needs two pending arms, the
duplicate rule of a copy of ``ebc_commit.sv`` was changed to look only at the
lowest-numbered pending target::

  end else if ((three_q.match & armed_q & ~landed_q & ~((armed_q & ~landed_q) - 1'b1)) != '0) begin

A bounded check of 22 cycles of this harness failed on that copy in cycle 16,
at the result of the third command, which duplicated the newer of two pending
arms, and the induction failed on the result as well. This check was run by
hand with ``sby`` and is not a row of ``dv/formal/faults.tsv``.

The harness spreads 16 free bits over each count in the same way as the
ingest harness. Counts then fall on both sides of the 8,192 boundary of a beam
arm and of the carry between the two 32-bit compare halves, and C + 8 Nmax
(2,048 with Nmax of 256) stays within the free low bits. The harness follows
the control block's rules as assumptions: one check at a time, a relock only
while no check runs and ``relock_ok_o`` is set, and bank lengths in the
build's range that hold while a check runs. Beyond those rules it starts a
check in every cycle that none runs. The reason is checked against the
harness's own model of the arm state, which is checked in turn against
``armed_o`` every cycle.

The receive queue is proved at 8 data slots and 16 header entries, which the
harness passes to ``ebc_ring_rx`` as parameters. Every rule that it checks is
the same at the sizes of the builds (64 or 128 of each), and the induction at
the former size of 16 and 32 already took 290 to 400 s of processor time. The
RAM wrapper is replaced by the abstract RAM, and only
the kind, an 8-bit tag and the CRC word of a header are free, so the CRC check
can pass or fail while the payload rows are zero. The harness plays the engine:
it drives the engine state that the queue's pick reads (``pick_state_i`` and
the job space) freely, follows the pick that ``ring_pick`` gives on the head
at the queue's port, rewinds, pops only the oldest entry after it was
picked, and releases only a slot whose packet was popped, once. It keeps an
owner for every data slot (free, receiving, checking, queued at an entry, held
by the engine) and its own counts of the packets accepted, popped and picked.
The induction (``smtbmc bitwuzla``, one step) is strengthened by tying every
queued data entry to the owner of its slot, keeping the entries of queued slots
distinct, tying the entry count to the packets held, tying the pointers of
the four entry stores and of the arrival store to the harness's counts, and
tying the header in progress and in the check stage to the harness's tag.
Deeper induction with ``smtbmc yices`` did not finish in 5 minutes. At 8
slots and 16 entries ``make formal-ring_rx`` passed in 19 s with 16 s of
processor time, at a load average of about 15. At the former size of 16
slots and 32 entries the proof passed in 288 s when it was run alone and in 474 s with ``make
formal-ring_rx`` beside another proof, but in ``make -j2 formal`` it ran past
540 s. At a load average of 19 ``make formal-ring_rx`` passed after 1,564 s
with 397 s of processor time, and ``packetizer_region_data`` passed after
535 s with 137 s, just inside the former wall-clock limit of 540 s. A
wall-clock limit therefore cannot tell a slow
machine from a proof that does not close, so the proofs are limited by
processor time. The harness
reads the header entries inside the module, so it must follow them if they move
behind a RAM wrapper.

The transmit queue is proved at its build size, because its sizes come from
package constants (512-bit
flits, 33-flit packets, a RAM of 128 flits). Its RAM wrapper is replaced by an
abstract RAM (``ram_1r1w_abstract.sv``) with the same read timing, which keeps
the word of one free address and whose clear after reset may end in any
cycle. The engine's writes are assumed legal: whole packets, one flit a cycle,
a header only between packets, the RAM error flag only on payload flits, and
no write before the clear ends. Only the header kind, the RAM error flag and an
8-bit tag of each flit are free, because the queue decodes no other bit. The
induction is strengthened by a ghost count of the flits of the waiting
packets: the flits held equal the rest of the packet being sent, the waiting
packets and the open packet, and they never exceed 34. With the reader idle at
most one packet waits and no packet is open, and two or more waiting packets
are all lone skip headers. For the order the harness keeps the address of the
tracked flit in the abstract RAM, ties the reads in flight to the flits sent,
and places every header from the packet being sent and the waiting packets.
The abstract RAM reports a double-bit error on any read that the harness
chooses and then returns a free word, which is free in the same bits as a
written flit. The harness checks that every word in the RAM and on the link
stays within those bits and the bits that the queue sets on the way out, so
that the CRC depends on few free bits. A first form with a fully free word
ran past 10 minutes in its induction step and was stopped. A flit read that way must still leave in
its place, a header with the length of its packet, and the harness follows the
CRC of each packet on the link as the next node computes it. At the last flit
of a packet with such an error that CRC must fail. The harness ties its CRC and
error state to the queue's own, and it takes the last flit of a packet from
the queue's read counters, so the framing on the link rests on the order
proof. ``link_crc_a`` checks the same rule in simulation with its own framing
from the link.

The packetizer region is checked with two streams of packets of four words,
of 256 bits or of 128 bits (two or four words to a beat, so packets of three
or two beats of space), 8 beats of space, an order queue of 4 and a
descriptor FIFO of 2. The harness writes each header two cycles after its
pick, as the packetizer does, and reads packets as the output does, skipping
a void packet's space whole. Each word carries its stream, packet number and
place. A beat is assumed not to finish before its packet has space, or while
the stream's previous beat still waits for the write port, which at full size
(32 words a beat) is always so.

The descriptor proof is an induction of three steps (``smtbmc yices``). The
harness follows each order entry with the allocation number of its packet and,
once the packet closed, the void flag that the words taken give it. Then it
asserts that:

* the order queue holds at most 4 entries and the descriptor FIFO at most 2,
  with its pointers set by its level, and the packets given space are those
  popped from the FIFO, those in the FIFO and those in the order queue, in
  that order;
* every entry in flight has one holder, which is a stream's open packet with
  space, a closed packet waiting for its pick, a header in one of the two
  cycles before its write, or the header write itself. No two holders name
  the same entry, no holder names a finished entry, and a closed holder
  carries the entry's void flag;
* a finished entry and a descriptor of the chosen packet carry its size and
  void flag, and the chosen packet, once it has space, is marked so;
* a stream's open packet has the size of its width, its word count equals the
  harness count and stays at most 4, its place in the beat follows from the
  count, and before its space is given it holds less than one beat.

The chosen packet's record restarts when its allocation number comes round
again. ``make formal-packetizer_region`` passes in 4 s (4 s of processor
time). A cover run of the same harness to 22 cycles, run by hand, reaches the
chosen descriptor void in step 10, whole with half-width words in step 12, and
whole with full-width words in step 14. An earlier run of ``abc pdr`` on the
descriptor check without these assertions stopped after 9 minutes without a
result.

The second proof (``-D REGION_DATA``) checks every beat that is read against
the words written, which brings the 512-bit data path into the proof, so it
stops at 19 cycles. That depth reaches the reads of the first one or two
packets. It does not reach the age limit (1,023 slots) or a full descriptor
FIFO behind a stalled reader for long. Its induction did not close. It was
tried with the descriptor assertions and further ones that laid the space of
every packet end to end from the read pointer, kept every address in flight
inside its own packet's space, tied each parked beat, write and header to its
packet and stream, and kept the chosen packet's words in the assembly
register, the parked beat, the write stage, the kept RAM word and the reads in
flight. A one-step induction still found states that these allow and reset
cannot reach (the last one a checked read in flight after more descriptors
were popped than the reader allows), and with the assertion that excludes it
the solver ran past 7 minutes. Those further assertions are not kept.

The third proof (``-D REGION_OVERRUN``) checks the rule of
``closing_overrun_a``: a stream never closes or aborts a packet while its
previous packet still waits to be offered for its header, unless that packet
is offered in the same cycle. It fails in step 8. Both streams start
full-width packets, and stream 1 closes a packet of two words with ``last``
in the cycle in which both streams finish a beat, so both beats wait for the
write port. Stream 1 then starts a new packet, stream 0's packet is aborted by
a new first word, and the next cycle stream 1's new packet is aborted by
another first word. Stream 1's beat has just been written, but the offer of
that cycle goes to stream 0, so stream 1's waiting packet is overwritten and
its header is never written. Its order entry never completes, and the region
stops releasing packets until reset. The inputs are broken chunks, which the
specification allows only after a fault upstream, and the case was found at
the harness size (beats of two words, packets of four) and has not been
shown at full size.

The packetizer reader is proved on ``ebc_packetizer`` with its three regions
replaced by stubs in ``dv/formal/packetizer_reader_formal.sv``. The stubs have
the module names and ports of ``ebc_packetizer_region``,
``ebc_packetizer_beams`` and ``ebc_packetizer_spectrum`` (with
``desc_next_void_o`` and a free port as wide as a region), so ``read_slang``
takes them in place of the real modules, and the proof reads only the
parent's own RTL beside them. Each stub is a descriptor queue of up to four
packets. The beam stub has two, one per bank, with the real region's pick of
the banks in turn, its offer of a packet behind the popped head, its read
bank and its free of a void packet in the cycle of the pop. The harness
pushes packets from free inputs, each with a free void flag and a size from
one beat to the region's largest, 15 beats for antenna and beam packets and
57 for dumps, which covers more sizes than the regions give. The void flag and
size of an empty queue's head are free, as are the void flag behind a head
with no packet behind it and the read data of a cycle without a read. Each stub keeps a read pointer that moves by the beats that
the parent frees, as the region's RAM address does, and a read returns, two
cycles later as the RAM does, a word that names the region or bank, the
packet number, the beat and whether it is the packet's last. The assembly
side of the antenna region is tied off, and the stubs report no RAM error.

Each stub checks the pops, reads and frees of its own region. The beats
freed in a cycle beyond the one read must be exactly the sizes of a run of
void packets already popped that starts at the first packet not yet read, so
a void packet is freed neither before every beat ahead of it is read nor
after a read of a later packet, which the stub refuses while a void packet
stands at its read pointer. The harness
records the last eight beats read and checks every beat on TDATA against the
record, and checks that reads of one packet are not interleaved with another.
The rate rule is checked on the reads and, through the five-cycle latency, on
TVALID. After a read, the next cycle has no read only at the end of a packet,
and only if two cycles before no whole antenna or dump packet and no beam
packet waited behind the heads being popped, or the beam packet popped in
the cycle before was void. A void antenna or dump packet in that place is
not counted, because it is popped in the next cycle without a turn, so a
packet behind it is offered a cycle later. A void antenna or dump packet
that reaches the head two cycles or more before the last read ahead of it
therefore costs no cycle, and one that reaches it later delays the next
packet by one cycle, which the rule allows. The induction (``smtbmc
yices``, three steps) is strengthened by ties between the parent and the stubs:

* each packet popped and not yet freed has a holder, the read or the skip
  count of the antenna or dump region. Behind the packet being read, if any,
  those packets are void and their sizes add up to the skip count, a beam
  bank holds at most the packet being read, and the read pointer of every
  other region stands at a packet's first beat;
* the parent picks at most one packet a cycle, picks only whole antenna and
  dump packets and pops without a pick only void ones, and by the end of the
  pop of a whole packet every packet ahead of it in its region is freed;
* the beats left of the read are the packet's size less the read pointer's
  place, and the tags match the stubs' reads in flight;
* the stage's claimed count, fill count and pointers agree with its level,
  and every beat in the tags, in the register ahead of the stage, in the
  stage and in both output registers is the recorded beat of its place;
* while TREADY has stayed high, the spare register is empty, the stage holds
  at most the beat read three cycles before, and the history of offers, reads
  and pops repeats the rate rule for the earlier cycles;
* a pop follows every cycle in which a packet was offered and the window
  was open.

``make formal-packetizer_reader`` passes in 66 s (65 s of processor time) at
a load average of about 16. The reader sees of each queue only its head and
the packet behind it, but its skip counts grow with the void packets that a
region holds. With queues of four packets a count holds at most four void
packets (228 beats of dumps), while a real region can hold more, and longer
runs of void packets are not proved. The TVALID rule above is the bound that the design gives. A
rule that TVALID stays high whenever a complete packet waits or a beat is in
flight does not hold. A packet that reaches an idle reader is picked, popped
and read in three cycles and leaves five cycles after its read, and a void
beam packet takes a pop cycle without a read. A cover run of the harness by hand
found TVALID low in step 10 after a beat, with beats in flight, a packet
waiting and no void packet popped, because the second of two dump packets
became complete after the pick of the first, which had one beat.

``make formal-packetizer_reader_cover`` runs the same harness as a cover
check of 16 steps (``-D READER_COVER``) and fails if a cover is not reached.
It reaches a pop of the antenna region, of the beam region and of the dump
region in two cycles in a row in step 4, a read two cycles after a void beam
packet's pop in step 5, void antenna and dump packets freed with the last
read ahead of them in step 5, two void packets of each of those regions freed
at once in step 6, an antenna packet read in the cycle after the last read
of the packet two places ahead of it, with a void packet between, in step 6,
the last beat of a packet of every region and bank on TDATA in step 9, a beat
held by TREADY in step 10, and two one-beat packets of one region back to
back on TDATA with TREADY high since reset in step 10. It took 7 s of
processor time.

The multiply-add proof instantiates ``ebc_mac_sum`` at the resampler's size
(24 taps of 8 x 16 bits, rounded with the last add) and at the polyphase front
end's size (8 taps of 16 x 18 bits), which ``syn/config.mk`` gives as
``EBC_PARAMS_resampler_mac`` and ``EBC_PARAMS_pfb_mac``. Both take a sum 7
cycles after its operands. Only the valid pipeline and the flag are reset, so
the operand, product and adder registers start from free values and may hold a
sum that saturates. The reset is held in the first cycle and is free after
that. The harness keeps its own record of ``valid_i`` for the last 7 cycles,
cleared by the reset, and the flag may be set only when the record shows a
valid input 7 cycles earlier. The induction closes without further
assertions. The front end reads the flag only together with the tree's own
valid, and the resampler does not use it, so the unit tests cannot tell a flag
raised for a cycle without a valid input. ``saturated_input_a`` checks the same
rule in simulation, but it looks at the reset only in the cycle of the input,
so it misses a reset that comes and goes inside the 7 cycles.

Proofs not done
~~~~~~~~~~~~~~~

* The packetizer region can lose the header of a closed packet after broken
  chunks (``packetizer_region_overrun`` above), which the descriptor proof
  does not see, because a lost header only stops the order queue.
* The beats read from the packetizer region are proved only for the first
  packets after reset, and they have no assertion in the RTL.
* The two sides of the ingest are proved apart, each against its own model of
  the crossing FIFOs, and ``ebc_ingest`` as a whole has no proof.
* The read and free rules of each packetizer region, the order and framing
  on TDATA and the rate rule are proved only with region stubs
  (``packetizer_reader``) and have no concurrent assertion in the RTL, so no
  simulation checks them. The stubs report no RAM error, so the RAM error
  flag that the beam region sets in a header is not part of that proof.
* The reader proof's queues hold four packets, so its skip counts hold at
  most four void packets. Longer runs of void antenna or dump packets behind
  one read are not proved.

Deliberate test bugs for the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/faults.tsv`` holds at least one deliberate test bug per proof,
and a further row of a proof is named ``proof:label``. ``make formal-faults``
applies each to a copy of the tree under ``build/formal/faults/`` and runs the
proof's harness there as a bounded check from reset to the depth of its row.
The row passes only when the check finds a counterexample, so a failed
induction step is never taken as a kill. You run some rows alone by naming
their proof or row in ``FAULTS``, for example ``make formal-faults
FAULTS=ring_tx_order:crc``.

.. list-table::
   :header-rows: 1

   * - Proof
     - Deliberate test bug
     - Depth
     - Result
   * - ``fifo_async``
     - The write side takes the synchronized Gray read pointer as binary
     - 40
     - Caught in step 12 by the exact full level
   * - ``ingest_time``
     - T advances by two in each slot
     - 12
     - Caught in step 6 by the tie of T to the output count
   * - ``ingest_read``
     - A head is due one slot before its count
     - 12
     - Caught in step 7 by the take in the slot of its own count
   * - ``ingest_write``
     - Every later beat of a packet counts on from its own TUSER
     - 12
     - Caught in step 8 by the tie of the next count to the bus model
   * - ``commit``
     - The arm guard (1,024) and the cancel margin (256) swapped
     - 12
     - Caught in step 3 by the limit of the first check stage
   * - ``ring_rx``
     - A packet cut by the next header keeps its data slot
     - 10
     - Caught in step 5 by the slots in use
   * - ``ring_tx``
     - The read pointer advances by two flits a read
     - 20
     - Caught in step 5 by the count of flits held
   * - ``ring_tx_order``
     - The RAM is read one address ahead of the read pointer
     - 12
     - Caught in step 5 by the chosen flit's read in flight
   * - ``ring_tx_order:crc``
     - The CRC of a packet read with a double-bit error is broken only when
       the running CRC, without its final inversion, equals the header's
     - 12
     - Caught in step 7 by the failing CRC at the next node
   * - ``packetizer_region``
     - A packet that closes short of its words is not made void
     - 22
     - Caught in step 5 by the void flag of the closed packet waiting for its
       pick
   * - ``packetizer_region_data``
     - A finished beat is written one place lower, over its header's place
     - 19
     - Caught in step 16 by a beat read of the chosen packet
   * - ``packetizer_reader``
     - The beam region is not picked while its head is being popped
       (``beam_ready = beam_desc_valid && !beam_desc_pop_q``), so the packet
       behind the head waits a cycle
     - 12
     - Caught in step 4 by the pop that must follow an offer in an open
       window
   * - ``packetizer_reader:skip``
     - The antenna skip count is always due, so skipped beats are freed while
       the read of the packet ahead of them is still under way
     - 12
     - Caught in step 5 by the antenna stub's check of the beats freed
   * - ``packetizer_reader:late``
     - The dump skip count is not due with the last read ahead of it, only
       once no dump read is under way
     - 12
     - Caught in step 5 by the tie that every packet ahead of a whole packet
       is freed by the end of its pop. With that tie left out, run by hand,
       the dump stub's check of a read at a void packet fails in step 6
   * - ``packetizer_reader:head``
     - The antenna packet behind a head being popped is taken as whole, so a
       void packet there is not popped at once and can be picked
     - 12
     - Caught in step 4 by the pop that must follow a void packet at the
       head
   * - ``packetizer_reader:spare``
     - The stage is popped while the spare output register is full, so the
       spare beat is overwritten
     - 12
     - Caught in step 11 by the order check on TDATA
   * - ``packetizer_reader:stage``
     - A read is issued with all six stage entries claimed
     - 14
     - Caught in step 13 by the bound of beats in flight
   * - ``mac_sum``
     - The valid pipeline is set to all ones by the reset
     - 8
     - Caught in step 2 by the flag of the resampler's tree

A bounded check with ``abc bmc3`` writes its trace through ``yosys-witness``,
which stops with an error on an initial value that has no name in the witness
map. Yosys names none of the flops that it makes from an unpacked array
without a reset, so a harness keeps such arrays packed. The commit harness
once held its delay line of T unpacked, and the ``commit`` row then failed
under ``abc bmc3`` with no trace, although the engine had found the
counterexample in step 6. The row runs with ``smtbmc yices``, the engine of
``commit.sby``, and with the packed delay line both engines give a trace.

Two more deliberate test bugs were applied by hand to copies of the tree and
run as bounded checks from reset, outside ``make formal-faults``. TREADY
registered without ``ram_ready`` (``tready_q <= room``) fails
``ingest_write`` in step 4 on TREADY before the third ready edge. A pop
allowed when the skid buffer and the stages hold eight beats already
(``credits_used <= SkidDepth``) fails ``ingest_read`` in step 11 on the
bound of the beats in flight. With that bound removed from the harness, the
bounded check (``smtbmc bitwuzla``) reached step 14 in 900 s of processor time
without a result, so the loss itself is caught only through the bound. With the tie of the next count removed from
the harness, the row of ``ingest_write`` above still fails in step 8, on the
count entry and on the rebuilt count.

Deliberate test bugs
--------------------

``dv/mutants/table.tsv`` holds one-line faults drawn with ``shuf`` across the
units, half of them in control logic. These are deliberate test bugs, and
rows are only ever added. Each is applied to its own copy of the tree, where
only the simulator that the row needs is built, without coverage, and only
the row's named case from ``dv/mutants/cases.tsv`` is run. A unit testbench
runs one case when you give ``CASE=<name>`` to its make target, and a name
that matches no case fails. Units with several builds also take
``CONTROL_CONFIGS``, ``COMMIT_CONFIGS`` or ``COUNTERS_CONFIGS``. The
scrubber's testbench checks its activity across all of its phases, so it runs
whole for its rows. A row that its named case does not catch survives, and no
other test is tried.

The copies share the compiler cache of the tree (``CCACHE_BASEDIR`` is the
tree), so a copy compiles only the C++ files that its fault changes. The
first row of each simulator runs before the other rows of that simulator, so
that the unchanged files are compiled once. A top-level row waits for
``make test`` to finish the same harness when that build has started in the
tree. ccache passes the compiles that use Verilator's precompiled header to
the compiler uncached unless its sloppiness allows them, which made every
top-level copy of a CI run compile almost its whole harness, so the Makefile
sets ``CCACHE_SLOPPINESS``. After that, with the unchanged ``tb10`` harness
built in the same cache, the copies of H3 and H4 compiled one of the 70
compile units and the copy of H1 two. Each
row's log, ``build/mutants/<row>.log``, ends with the number of C++ files the
copy compiled. Each unit copy builds with one make job, and ``MUTANT_JOBS``
rows run at once. A top-level row builds with two jobs, and only one
top-level row runs at a time.

``make mutants`` fails if a row that is not killed is missing from
``dv/known_failures.txt``, where each such row is listed with its reason. It
prints one count line for the drawn rows and one for the hand-placed rows of
``dv/mutants/hand.tsv``, which are faults placed against the top-level
invariants and never counted with the drawn ones. A kill needs a failed check
(a ``TEST ... FAIL`` line or an assertion, and for a top-level test the
testbench's own verdict, where the cycle watchdog counts). An error of the
runner, a build error, a crash or a wall-clock time-out is never taken as a
kill, and neither is the failure of a case listed in
``dv/known_failures.txt``. ``make mutants-cases`` checks that every named case
passes on the unchanged tree. ``dv/mutants/survivors.rst`` records what
happened to every survivor, which rows were placed again after their lines
moved, and the equivalence proofs.
