// Ring engine types

package ebc_ring_pkg;

  import ebc_pkg::*;

  // Largest receive queue of any build, which sets the width of a data slot
  // and a header entry index
  localparam int unsigned RxHeaderEntries = 128;
  localparam int unsigned RxDataSlots = 128;

  // Cycles that a catch-up pass holds the head of the receive queue, flows
  // of five beams in one direction, and cycles of one unit period
  localparam int unsigned CatchUpPassCycles = 6;
  localparam int unsigned CatchUpFlows = 5 * MaxStreams;
  localparam int unsigned UnitCycles = ChunkSamples * SlotCycles / SlotsPerPeriod;

  // Data slots and header entries of the receive queue of a build. After an
  // outage every flow of five beams in a direction catches up at most
  // limit / 512 + 2 units at 6 cycles each, while the data packets of the
  // 20 flows arrive at 20 per unit period and wait behind the catch-ups. The
  // peak is about 20 + 2.7 units packets, which is rounded up with a margin
  // of four to a power of two.
  function automatic int unsigned rx_queue_depth(int unsigned max_log2n, int unsigned skew_rows);
    int unsigned units;
    int unsigned packets;
    units = ring_delay_limit(max_log2n, skew_rows) / ChunkSamples + 2;
    packets = CatchUpFlows + 4 +
        (units * CatchUpPassCycles * CatchUpFlows * CatchUpFlows + UnitCycles - 1) / UnitCycles;
    return 1 << $clog2(packets);
  endfunction

  // Low bits of the arrival count kept with each received packet. The receive
  // queue restores the upper bits from T, which holds while a packet waits
  // less than 2^16 samples.
  localparam int unsigned ArrivalBits = 16;

  // RAMs of one engine in RAM group 9. The RAM is given in the upper bits of
  // the error address, so that the error capture names it.
  localparam int unsigned QueueReceive = 0;
  localparam int unsigned QueueStaging = 1;
  localparam int unsigned QueueTransmit = 2;

  localparam int unsigned QueueRams = 3;
  localparam int unsigned QueueWordBits = 16;

  typedef logic [$clog2(RxDataSlots)-1:0] slot_t;
  typedef logic [$clog2(RxHeaderEntries)-1:0] entry_t;
  typedef logic [$clog2(RingPayloadFlits)-1:0] row_t;
  typedef logic [$clog2(MaxStreams)-1:0] stream_id_t;
  typedef logic [CountWidth-$clog2(ChunkSamples)-1:0] unit_t;
  typedef logic [ArrivalBits-1:0] arrival_t;

  // One decision handed from the checks to the row path
  typedef struct packed {
    logic        tail;
    logic        rows;
    logic        local_rows;
    logic        up_rows;
    slot_t       slot;
    stream_id_t  stream;
    log2n_t      log2n;
    out_fmt_e    fmt;
    logic [31:0] phase;
    logic [31:0] step;
    ring_hdr_t   fields;
  } ring_job_t;

  // Settings of a candidate's unit p and of its flow's next unit n
  typedef struct packed {
    beam_role_e  role_p;
    ring_dir_e   dir_p;
    logic [15:0] beam_epoch_p;
    logic [15:0] stream_epoch_p;
    log2n_t      log2n_p;
    logic [7:0]  chunk_p;
    beam_role_e  role_n;
    logic        member_n;
    out_fmt_e    fmt_n;
    logic [15:0] beam_epoch_n;
    logic [15:0] stream_epoch_n;
    log2n_t      log2n_n;
    logic [7:0]  chunk_n;
    logic [31:0] phase_n;
    logic [31:0] step_n;
    logic        present_n;
    logic [17:0] threshold_n;
  } unit_cfg_t;

  // Header entry of a receive queue, as its entry stores keep it. A packet
  // whose kind, beam, stream or timestamp offset no build accepts keeps beam
  // 8'hFF, so that the engine drops it.
  typedef struct packed {
    unit_t       unit_next;
    logic [7:0]  hops;
    logic [7:0]  flags;
    logic [7:0]  contributors;
    logic [15:0] stream_epoch;
    logic [15:0] beam_epoch;
    logic [7:0]  chunk;
    logic [7:0]  log2n;
    unit_t       unit;
    stream_id_t  stream;
    logic [7:0]  beam;
    logic        skip;
  } rx_entry_t;

  // Entry stores of a receive queue, each with a slice of every entry
  localparam int unsigned RxEntryPieces = 4;
  localparam int unsigned RxPieceBits = ($bits(rx_entry_t) + RxEntryPieces - 1) / RxEntryPieces;

  // Candidate stages of an engine, which the pick compares with the head of
  // its receive queue
  localparam int unsigned PickStages = 5;
  localparam int unsigned BeamIdBits = $clog2(NumBeams);

  typedef logic [BeamIdBits-1:0] beam_id_t;
  typedef logic [7:0] pick_space_t;

  // Flow of a candidate or of the head packet, as the pick compares it
  typedef struct packed {
    logic       bad;
    beam_id_t   beam;
    stream_id_t stream;
  } pick_flow_t;

  // Candidates in the stages of an engine, stage 1 in bit 0
  typedef struct packed {
    logic [PickStages-1:0]       valid;
    logic [PickStages-1:0]       rx;
    pick_flow_t [PickStages-1:0] flow;
  } pick_stages_t;

  // Flow restart state of an engine
  typedef struct packed {
    logic       arm;
    logic [2:0] init;
    logic       tracking;
  } pick_restart_t;

  // Engine flops that the pick reads. The receive queue takes them straight
  // from the engine and decides the pick itself, so that no path runs from
  // the queue's head to the engine and back in one cycle.
  typedef struct packed {
    pick_stages_t  stages;
    pick_restart_t restart;
    logic          scan_turn;
  } pick_state_t;

  // Flow fields of the entry at the pick pointer, as every entry store
  // receives them
  typedef struct packed {
    logic [7:0] beam;
    stream_id_t stream;
    logic       skip;
  } rx_flow_t;

  // Find a header that no flow of the build takes
  function automatic logic fields_bad(logic [7:0] kind, logic [7:0] beam, logic [7:0] stream,
                                      logic [$clog2(ChunkSamples)-1:0] offset,
                                      int unsigned num_streams);
    return 32'(beam) >= NumBeams || 32'(stream) >= num_streams || kind > 8'(RingSkip) ||
        offset != '0;
  endfunction

  // Name the flow of a header, flow 0 for a bad one
  function automatic pick_flow_t pick_flow(logic [7:0] kind, logic [7:0] beam, logic [7:0] stream,
                                           logic [$clog2(ChunkSamples)-1:0] offset,
                                           int unsigned num_streams);
    pick_flow_t flow;
    flow.bad = fields_bad(kind, beam, stream, offset, num_streams);
    flow.beam = flow.bad ? '0 : beam_id_t'(beam);
    flow.stream = flow.bad ? '0 : stream_id_t'(stream);
    return flow;
  endfunction

  // Find the youngest candidate of the head's flow in the pipeline
  function automatic logic [PickStages-1:0] pick_first(pick_flow_t head, pick_stages_t stages);
    logic [PickStages-1:0] first;
    logic found;
    first = '0;
    found = 1'b0;
    for (int stage = 0; stage < PickStages; stage++) begin
      if (stages.valid[stage] && !found && !head.bad &&
          !(stages.rx[stage] && stages.flow[stage].bad) &&
          stages.flow[stage].beam == head.beam && stages.flow[stage].stream == head.stream) begin
        found = 1'b1;
        first[stage] = 1'b1;
      end
    end
    return first;
  endfunction

  // Check the staging queue has room for every candidate in flight and one more
  function automatic logic pick_space(logic [PickStages-1:0] valid, pick_space_t job_space);
    return job_space > pick_space_t'($countones(valid));
  endfunction

  // Ask for a scan step
  function automatic logic pick_scan_want(pick_restart_t restart, logic [PickStages-1:0] valid,
                                          pick_space_t job_space);
    return restart.tracking && pick_space(valid, job_space) && !restart.arm && restart.init == '0;
  endfunction

  // Pick the head of the receive queue. Received packets are decided while
  // the time base is unlocked too, and held only from the lock to the restart
  // of the flows, so that the pipeline empties for the restart. Received
  // packets and scan steps alternate while both wait.
  function automatic logic ring_pick(logic head_valid, pick_flow_t head, pick_state_t state,
                                     pick_space_t job_space, logic locked, logic squash);
    logic busy;
    logic scan_want;
    busy = (pick_first(head, state.stages) & ~state.stages.rx) != '0;
    scan_want = pick_scan_want(state.restart, state.stages.valid, job_space);
    return head_valid && !busy && pick_space(state.stages.valid, job_space) &&
        !(state.restart.arm && locked) && state.restart.init == '0 && !squash &&
        !(state.scan_turn && scan_want);
  endfunction

  // Clear the CRC and the reserved bits of a header. The engines keep neither,
  // so that synthesis removes their flops.
  function automatic ring_hdr_t header_fields(ring_hdr_t header);
    ring_hdr_t fields;
    fields = header;
    fields.crc = '0;
    fields.reserved = '0;
    return fields;
  endfunction

endpackage
