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
