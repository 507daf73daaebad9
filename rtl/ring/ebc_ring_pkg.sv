// Ring engine types

package ebc_ring_pkg;

  import ebc_pkg::*;

  // Receive header entries. A skip packet takes only an entry, so that a run
  // of them can arrive at the link rate while the data slots are full.
  localparam int unsigned RxHeaderEntries = 16;

  // Receive data slots. Eight absorb a launch of eight head units that meets
  // a steady stream of upstream packets at the five-beam load.
  localparam int unsigned RxDataSlots = 8;

  typedef logic [$clog2(RxDataSlots)-1:0] slot_t;
  typedef logic [$clog2(RxHeaderEntries)-1:0] entry_t;
  typedef logic [$clog2(RingPayloadFlits)-1:0] row_t;
  typedef logic [$clog2(MaxStreams)-1:0] stream_id_t;
  typedef logic [CountWidth-$clog2(ChunkSamples)-1:0] unit_t;

  // Header fields below the reserved bits, laid out as in ring_hdr_t
  typedef struct packed {
    logic [7:0]  hops;
    logic [7:0]  flags;
    logic [7:0]  contributors;
    logic [15:0] stream_epoch;
    logic [15:0] beam_epoch;
    logic [7:0]  chunk;
    logic [7:0]  log2n;
    count_t      timestamp;
    logic [7:0]  stream;
    logic [7:0]  beam;
    logic [7:0]  kind;
  } ring_fields_t;

  // One decision handed from the checks to the row path
  typedef struct packed {
    logic         tail;
    logic         rows;
    logic         local_rows;
    logic         up_rows;
    slot_t        slot;
    stream_id_t   stream;
    log2n_t       log2n;
    out_fmt_e     fmt;
    logic [31:0]  phase;
    logic [31:0]  step;
    ring_fields_t fields;
  } ring_job_t;

  // Build a header flit with a zero CRC and zero reserved bits
  function automatic logic [FlitWidth-1:0] header_flit(ring_fields_t fields);
    return {{(FlitWidth - $bits(ring_fields_t)) {1'b0}}, fields};
  endfunction

endpackage
