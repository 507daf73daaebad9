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
     - Open. Needs the beam weighting and run-time lengths.
   * - 2
     - A spectrometer integration spans a length change and mixes 256-point
       and 8,192-point powers.
     - serious
     - An arm that changes the length or the spectrometer settings ends the
       integration at the last frame before C.
     - Open. Needs the spectrometer.
   * - 3
     - After a long link outage a node sends every skipped unit at once from
       overwritten skew rows, and everything misses the next deadline.
     - serious
     - Only the first skipped unit is generated from local data, the rest go as
       header-only skip packets. Skew rows carry a count tag. The deadline is
       capped at 60 us.
     - Open. Needs the ring transport.
   * - 4
     - A middle node that stops a stream writes no rows, so no unit is ever
       ready and a restart floods the ring from stale rows.
     - serious
     - Readiness and deadlines come from the local time base alone.
     - Open. Needs the ring transport.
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
     - Header layout in the interface specification. The scoreboard check is
       open until beam packets exist.
   * - 7
     - Every stream arm restarts the delay model, and a released shadow bank
       still holds old settings, so a later arm reverts them.
     - serious
     - A segment has a load bit. A released bank is made a copy of the active
       bank.
     - ``test-model_eval`` (``model_eval_switch_continuity``,
       ``model_eval_gain_only_arm``: a gain-only arm mid-segment keeps the
       model continuous, a load arm restarts it) and ``test-commit``
       (``commit_default.landings``: the released bank is a copy, and the
       model evaluator stays continuous across a gain-only arm)
   * - 8
     - A beam arm pending at a multiple of 256 lands mid-frame after a later
       arm lengthens one of its streams.
     - serious
     - Beam arms land on multiples of 8,192 and every arm on a multiple of 512.
     - ``test-commit`` (``commit_default.beam_length``: a stream at 256
       points, a beam arm off 8,192 refused, a beam arm on 8,192 and a later
       length arm to 8,192 points of a member stream, and
       ``commit_default.reasons``)
   * - 9
     - At N = 256 a ring link is loaded to 75.9 %, and six beams in one
       direction overload it.
     - serious
     - A packet always covers 512 samples. Five beams per direction is a
       configuration rule, and overload drops are counted.
     - Open. Needs the ring transport.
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
     - Open. Needs the ring and the throughput test.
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
     - Open. Needs the spectrometer.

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
     - Open. The header field is in the interface specification. The test
       needs the ring transport.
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
     - ``test-commit`` (``commit_default.landings``: an arm with the load bit,
       then a gain-only arm whose bank is the copy, with the model
       evaluator's delay checked continuous)
   * - S4
     - A shadow bank can still be written after its arm was checked, so a
       length the check never saw lands mid-frame.
     - serious
     - The shadow banks of every named target are locked from the arm check
       until the landing has drained and the copy is done.
     - ``test-commit`` (``commit_default.lock``: writes refused while pending,
       draining and in the copy cycle, accepted after it, and
       ``commit_default.same_cycle``: a write committed during the check)
