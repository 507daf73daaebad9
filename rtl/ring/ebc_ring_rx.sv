// Ring link receive queue

module ebc_ring_rx #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned Slots      = ebc_ring_pkg::RxDataSlots,
    parameter int unsigned Entries    = ebc_ring_pkg::RxHeaderEntries
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  ebc_pkg::ecc_inject_t      inject_i,
    output logic                      init_done_o,
    input  logic                      node_ready_i,
    input  ebc_pkg::count_t           count_i,
    input  logic                      locked_i,
    input  logic                      relock_i,
    input  ebc_pkg::ring_flit_t       link_i,
    output logic                      arrive_o,
    output ebc_pkg::ring_hdr_t        arrive_fields_o,
    output logic                      head_valid_o,
    output ebc_pkg::ring_hdr_t        head_o,
    output ebc_pkg::count_t           head_arrival_o,
    output logic                      head_locked_o,
    output ebc_ring_pkg::slot_t       head_slot_o,
    output ebc_ring_pkg::unit_t       head_unit_next_o,
    output ebc_ring_pkg::entry_t      head_entry_o,
    output ebc_ring_pkg::entry_t      oldest_entry_o,
    input  ebc_ring_pkg::pick_state_t pick_state_i,
    input  ebc_ring_pkg::pick_space_t job_space_i,
    input  logic                      rewind_i,
    input  logic                      pop_i,
    input  logic                      release_i,
    input  ebc_ring_pkg::slot_t       release_slot_i,
    input  logic                      rows_release_i,
    input  ebc_ring_pkg::slot_t       rows_release_slot_i,
    input  logic                      rd_en_i,
    input  ebc_ring_pkg::slot_t       rd_slot_i,
    input  ebc_ring_pkg::row_t        rd_row_i,
    output logic                      rd_valid_o,
    output ebc_pkg::beam_row_t        rd_row_o,
    output logic                      rd_ded_o,
    output logic                      drop_crc_o,
    output logic                      drop_full_o,
    output ebc_pkg::ecc_event_t       ecc_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;
  import ebc_ring_pkg::*;

  localparam int unsigned RowBits = $bits(beam_row_t);
  localparam int unsigned UnitShift = $clog2(ChunkSamples);
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned Depth = Slots * RingPayloadFlits;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned EntryWidth = $bits(rx_entry_t);
  localparam int unsigned PieceBits = RxEntryPieces * RxPieceBits;

  logic                                            ram_ready;
  logic                                            write;
  rx_entry_t                                       entry;
  logic       [    PieceBits-1:0]                  entry_bits;
  logic       [     SlotBits-1:0]                  write_slot;
  logic       [RxEntryPieces-1:0][RxPieceBits-1:0] piece_head;
  logic       [RxEntryPieces-1:0]                  piece_valid;
  entry_t     [RxEntryPieces-1:0]                  piece_entry;
  entry_t     [RxEntryPieces-1:0]                  piece_oldest;
  logic       [    PieceBits-1:0]                  head_bits;
  rx_entry_t                                       head_entry;
  rx_flow_t                                        head_flow;
  logic                                            unused_pieces;

  logic                                            ram_wr;
  logic       [    AddrWidth-1:0]                  ram_wr_addr;
  logic       [      RowBits-1:0]                  ram_wr_data;
  logic       [    AddrWidth-1:0]                  ram_rd_addr;
  ecc_event_t                                      ram_err;

  // Take the link, reserve slots and entries, and check the CRC
  ebc_ring_rx_front #(
      .Slots  (Slots),
      .Entries(Entries)
  ) u_front (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .node_ready_i       (node_ready_i),
      .ram_ready_i        (ram_ready),
      .link_i             (link_i),
      .pop_i              (pop_i),
      .release_i          (release_i),
      .release_slot_i     (release_slot_i),
      .rows_release_i     (rows_release_i),
      .rows_release_slot_i(rows_release_slot_i),
      .write_o            (write),
      .fields_o           (arrive_fields_o),
      .entry_o            (entry),
      .slot_o             (write_slot),
      .ram_wr_o           (ram_wr),
      .ram_wr_addr_o      (ram_wr_addr),
      .ram_wr_data_o      (ram_wr_data),
      .drop_crc_o         (drop_crc_o),
      .drop_full_o        (drop_full_o)
  );

  // Tell the engine which flow has one more packet waiting
  assign arrive_o   = write;

  // Queue the checked headers in arrival order, a slice of every entry in
  // each store
  assign entry_bits = PieceBits'(entry);

  for (genvar piece = 0; piece < RxEntryPieces; piece++) begin : g_piece
    ebc_ring_rx_entries #(
        .NumStreams(NumStreams),
        .Entries   (Entries)
    ) u_entries (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .write_i       (write),
        .data_i        (entry_bits[piece*RxPieceBits+:RxPieceBits]),
        .head_flow_i   (head_flow),
        .pick_state_i  (pick_state_i),
        .job_space_i   (job_space_i),
        .locked_i      (locked_i),
        .rewind_i      (rewind_i),
        .pop_i         (pop_i),
        .head_valid_o  (piece_valid[piece]),
        .head_o        (piece_head[piece]),
        .head_entry_o  (piece_entry[piece]),
        .oldest_entry_o(piece_oldest[piece])
    );
  end

  // Keep the arrival count, lock state and data slot of each entry
  ebc_ring_rx_arrival #(
      .NumStreams(NumStreams),
      .Slots     (Slots),
      .Entries   (Entries)
  ) u_arrival (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .count_i       (count_i),
      .locked_i      (locked_i),
      .relock_i      (relock_i),
      .write_i       (write),
      .slot_i        (write_slot),
      .head_flow_i   (head_flow),
      .pick_state_i  (pick_state_i),
      .job_space_i   (job_space_i),
      .rewind_i      (rewind_i),
      .pop_i         (pop_i),
      .head_valid_o  (head_valid_o),
      .head_arrival_o(head_arrival_o),
      .head_locked_o (head_locked_o),
      .head_slot_o   (head_slot_o),
      .head_entry_o  (head_entry_o),
      .oldest_entry_o(oldest_entry_o)
  );

  // Rebuild the header of the entry at the pick pointer
  assign head_bits  = piece_head;
  assign head_entry = head_bits[EntryWidth-1:0];

  // Give the kind as the skip bit alone, because RingData is 0 and RingSkip
  // is 1, so that the header leaves the stores through wires only
  always_comb begin
    head_o = '0;
    head_o.kind = 8'(head_entry.skip);
    head_o.beam = head_entry.beam;
    head_o.stream = 8'(head_entry.stream);
    head_o.timestamp = {head_entry.unit, UnitShift'(0)};
    head_o.log2n = head_entry.log2n;
    head_o.chunk = head_entry.chunk;
    head_o.beam_epoch = head_entry.beam_epoch;
    head_o.stream_epoch = head_entry.stream_epoch;
    head_o.contributors = head_entry.contributors;
    head_o.flags = head_entry.flags;
    head_o.hops = head_entry.hops;
  end

  assign head_unit_next_o = head_entry.unit_next;

  // Hand the head's flow back to every store, which picks from it. These are
  // wires only, so that no gate stands between two stores.
  assign head_flow = '{beam: head_entry.beam, stream: head_entry.stream, skip: head_entry.skip};

  // The stores move their pointers together, so the arrival store alone
  // gives the queue state
  assign unused_pieces = ^{piece_valid, piece_entry, piece_oldest, head_bits[PieceBits-1:EntryWidth]};

  // Store the payload rows. The row path gives each read one cycle ahead,
  // and the RAM registers both ports per bank, because its 16 or 32 banks
  // are too many tiles for one register to drive.
  assign ram_rd_addr = {rd_slot_i[SlotBits-1:0], rd_row_i};

  ebc_ram_1r1w #(
      .DataWidth    (RowBits),
      .Depth        (Depth),
      .Group        (RamTxQueue),
      .RegisterWrite(1'b1),
      .ReadAhead    (1'b1)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inject_i   (inject_i),
      .init_done_o(ram_ready),
      .wr_en_i    (ram_wr),
      .wr_addr_i  (ram_wr_addr),
      .wr_data_i  (ram_wr_data),
      .rd_en_i    (rd_en_i),
      .rd_addr_i  (ram_rd_addr),
      .rd_valid_o (rd_valid_o),
      .rd_data_o  (rd_row_o),
      .err_o      (ram_err)
  );

  assign rd_ded_o = ram_err.ded;
  assign ecc_o = ram_err;
  assign init_done_o = ram_ready;

  `EBC_ASSERT_INIT(pieces_a, PieceBits >= EntryWidth && RingData == 0 && RingSkip == 1)
  `EBC_ASSERT_NEVER(rd_slot_range_a, rd_en_i && 32'(rd_slot_i) >= Slots, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(read_too_early_a, rd_en_i && !ram_ready, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(pieces_apart_a, piece_valid != {RxEntryPieces{head_valid_o}}, clk_i, rst_ni)

endmodule
