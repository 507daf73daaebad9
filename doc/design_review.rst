Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second review added four cases later. Each row
gives the failing case, its severity, the fix now in the specification, and the
test or run that covers it. A row whose test does not exist yet is marked open.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A beam's channel phase step depends on N, so a stream that changes from
       8,192 to 1,024 points steers every beam with a step eight times too small.
     - serious
     - The step is stored for N = 8,192 and shifted by log2(8,192/N) with the
       unit's own N. Kept channel 0 has the same phase for every N.
     - ``test-ring`` (``ring_five_beams_256``: every beam packet at 256
       points compared with the model, which shifts the step by 13 - log2 N,
       and ``ring_length_membership``: stream 2 of every node goes from 1,024
       to 256 points in the arm that changes the members of beams 0 and 1,
       with every ring and beam packet of every stream compared with the
       model)
   * - 2
     - A spectrometer integration spans a length change and mixes 256-point
       and 8,192-point powers.
     - serious
     - An arm that changes the length or the spectrometer settings ends the
       integration at the last frame before C.
     - ``test-spectrometer`` (``spectrometer_length_change``: one short dump at
       a change from 8,192 to 256 points and one from 256 to 8,192 points, every
       dump checked against the model, and ``spectrometer_settings``: an
       integration length change cuts short, an epoch change does not), and
       ``test-top`` (``top_spectrometer_length_cut``: at the top level stream 0
       changes from 1,024 to 256 points and back inside an integration, stream
       1 changes its integration length, stream 2 only its epoch and stream 3
       turns the spectrometer off, with every dump packet compared with the
       model and CNT_SPEC_DUMP read back). It fails on stream 2 for a reason
       outside the spectrometer, as the known-issues list says.
   * - 3
     - After a long link outage a node sends every skipped unit at once from
       overwritten skew rows, and everything misses the next deadline.
     - serious
     - Only the first skipped unit is generated from local data, the rest go as
       header-only skip packets. Skew rows carry a count tag. The deadline is
       capped at ``min(15,000, 16 SkewRows - 1,800)`` samples (58.3 us in the
       default build).
     - ``test-ring`` (``ring_link_outage``: a 100 us outage of one link, with the
       catch-up flits counted against the bound, one timestamp and epoch per
       sum on every link, and one beam packet per unit at the tail, and
       ``ring_middle_reset``: a core reset of a middle node in traffic, after
       which the next nodes catch up within the same bound and the node
       rejoins its beams at an armed count, with no beam packet dropped at
       the tail's output). Both pass. A skip unit leaves the tail as a header
       alone, so the catch-up costs the output one beat per skipped unit.
       ``ring_middle_reset_midpacket`` asserts that reset inside packets with
       every link running, and fails, as the known-issues list says.
   * - 4
     - A middle node that stops a stream writes no rows, so no unit is ever
       ready and a restart floods the ring from stale rows.
     - serious
     - Readiness and deadlines come from the local time base alone.
     - ``test-ring`` (``ring_stopped_member``: a stream stopped and restarted
       on a middle node and on the tail, with no skip, late or early packet)
   * - 5
     - A 40-sample step of the gateway path makes every beat stale with no
       interrupt, and a relock moves T under running frames.
     - serious
     - Runs of stale drops or fills raise loss of lock. Relock is refused
       while a stream runs.
     - ``test-ingest`` (``ingest_latency_step``, ``ingest_relock``) and ``test-control``
       (``control_default.start_stop``, relock refused while a stream runs)
   * - 6
     - Beam output headers name the beam but not the stream.
     - serious
     - Beam headers carry the stream as well as the beam.
     - The scoreboard of every ``test-ring`` test matches beam packets by
       beam, stream and timestamp, and compares the stream epoch in bits
       207:192.
   * - 7
     - Every stream arm restarts the delay model, and a released shadow bank
       still holds old settings, so a later arm reverts them.
     - serious
     - A segment has a load bit. A released bank is made a copy of the active
       bank.
     - ``test-model_eval`` (``model_eval_switch_continuity``,
       ``model_eval_gain_only_arm``: a gain-only arm mid-segment keeps the
       model continuous, a load arm restarts it), ``test-commit``
       (``commit_default.landings``: the released bank reads back as a copy
       that keeps the segment, and the model evaluator stays continuous
       across a gain-only arm) and ``test-top`` (``top_arm_copy``: after a
       length and gain bank arm, an arm that writes only EPOCH takes the
       released copy as it is and must keep 512 points, gain bank 1 and the
       running model, with every packet compared with the model)
   * - 8
     - A beam arm pending at a multiple of 256 lands mid-frame after a later
       arm lengthens one of its streams.
     - serious
     - Beam arms land on multiples of 8,192 and every arm on a multiple of 512.
     - ``test-commit`` (``commit_default.beam_length``: a stream at 512
       points, a beam arm off 8,192 refused, a beam arm on 8,192, and a
       later length arm to 8,192 points that lands one frame before it,
       with the pending beam count read at the ports and checked on 8,192,
       and ``commit_default.reasons``). No top-level test runs this
       sequence with beams on the ring.
   * - 9
     - At N = 256 a ring link is loaded to 75.9 %. Six beams in one direction
       load it to 88 % and seven overload it.
     - serious
     - A packet always covers 512 samples. Five beams per direction is a
       configuration rule, and overload drops are counted.
     - ``test-ring`` (``ring_five_beams_256``: five beams in one direction at
       256 points, link load read from the counters; ``ring_six_beams_256``:
       six beams, the specification's 88 %, with the load read from the
       counters and no drop; ``ring_seven_beams_256``: seven beams, the
       overload, with the late and receive queue full drops of every node
       bounded from both sides by the units on the wire, and every output
       exact again after two beams leave) and ``make test-throughput`` (every
       link at 8,192 points).
   * - 10
     - A FIFO sized only for the clock crossing overflows at every lock,
       because it must also hold the playout delay.
     - serious
     - The FIFO has 64 entries and the playout delay is at most 48.
     - ``test-ingest`` (``ingest_playout_max``: 20,224 samples at P = 48 with no
       TREADY drop and an occupancy assertion)
   * - 11
     - The throughput target cannot pass from a cold start, because the seven
       refill frames are flagged by design.
     - serious
     - The 200,000 samples are counted from the first valid frame.
     - ``make test-throughput`` (``tb-long-throughput``, outside CI): the run
       feeds the refill frames first and counts 204,800 samples per stream
       from the first valid frame of every stream on every node. Its last
       recorded run passed, with no flagged antenna or beam packet, no fault
       counted and every packet equal to the model, on the RTL before the
       packetizer's beam path sent skip units as headers alone and before the
       receive queue grew to 16 data slots. No later run is recorded.
   * - 12
     - With 48-bit differences at a 64-sample step the phase error after a
       10 s segment reaches 0.17 turn.
     - serious
     - Each difference has its own binary point and the running sums are exact.
       The architecture states the 10 s bound.
     - ``test-model-eval-long`` (``model_eval_long_10s_0`` and ``model_eval_long_10s_1`` against the exact polynomial, outside CI) and ``test-model_eval`` (``model_eval_long_1s``)
   * - 13
     - At N = 256 with one-frame spectrometer integrations the output is 98 %
       loaded.
     - minor
     - The shortest integration is 8,192 samples of frames.
     - ``test-spectrometer`` (``spectrometer_backpressure``: the shortest
       integrations at 256 and 8,192 points with the output held back, drops
       counted exactly). The minimum does not lower the load at 8,192 points,
       where one frame is already 8,192 samples, and this is a known issue.
       ``test-top`` (``top_spectrometer_backpressure``: the shortest integrations
       at 256 and 1,024 points in the ``MaxLog2N`` 10 build under two long
       stalls and random backpressure, every dump packet that arrives compared
       with the model, CNT_SPEC_DROP equal to the packets missing and no packet
       cut). The top level is not run at 8,192 points. The test fails on
       single channels of one stream for a reason outside the spectrometer, as
       the known-issues list says.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A stream arm lands on one node of a beam and is refused on the next.
       Both still carry the same beam epoch, so the second node adds
       old-pointing data to a new-pointing sum.
     - serious
     - The ring header carries the stream's epoch beside the beam's, and a node
       combines only when both match its own settings for the timestamp.
     - ``test-ring`` (``ring_membership``: stream 1 of one node restarts
       with its own epoch, its neighbours drop its packets as mismatched, and
       every link checks that a sum holds one timestamp and one epoch)
   * - S2
     - After a core reset the time base locks to a beat the gateway held while
       TREADY was low, so T trails the live input by the reset time and never
       recovers.
     - serious
     - A packet presented while TREADY is low is discarded up to its TLAST, and
       the time base locks to a later packet.
     - ``test-ingest`` (``ingest_held_beat``) and ``test-top`` (``top_stale_beat``)
   * - S3
     - The bank copy after a landing also copies the load bit, so a later
       gain-only arm restarts an old delay segment.
     - serious
     - The copy clears the load bit.
     - ``test-commit`` (``commit_default.landings``: after an arm with the
       load bit the released bank reads back with model_load clear) and
       ``test-top`` (``top_arm_copy``: stream 1 loads a segment, and a later
       arm that writes only EPOCH takes the copy unchanged, so a copied load
       bit would restart the phase ramp and show in every later packet).
       Every release in the top-level tests reads the released CTRL and
       EPOCH back against the commit model.
   * - S4
     - A shadow bank can still be written after its arm was checked, so a
       length the check never saw lands mid-frame.
     - serious
     - The shadow banks of every named target are locked from the arm check
       until the landing has drained and the copy is done.
     - ``test-commit`` (``commit_default.lock``: writes refused while pending,
       draining and in the copy cycle, accepted after it, and
       ``commit_default.same_cycle``: a write committed during the check)
       and ``test-top`` (``top_arm_duplicate``: every shadow register of
       stream 0 written while its arm is pending must return PSLVERR, and
       the settings that were checked land)
