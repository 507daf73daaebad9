// Receive queue link input, slots and CRC check

module ebc_ring_rx_front #(
    parameter int unsigned Slots = ebc_ring_pkg::RxDataSlots,
    parameter int unsigned Entries = ebc_ring_pkg::RxHeaderEntries,
    localparam int unsigned SlotBits = $clog2(Slots),
    localparam int unsigned AddrWidth = $clog2(Slots * ebc_pkg::RingPayloadFlits),
    localparam int unsigned RowBits = $bits(ebc_pkg::beam_row_t)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    node_ready_i,
    input  logic                                    ram_ready_i,
    input  ebc_pkg::ring_flit_t                     link_i,
    input  logic                                    pop_i,
    input  logic                                    release_i,
    input  ebc_ring_pkg::slot_t                     release_slot_i,
    input  logic                                    rows_release_i,
    input  ebc_ring_pkg::slot_t                     rows_release_slot_i,
    output logic                                    write_o,
    output ebc_pkg::ring_hdr_t                      fields_o,
    output ebc_ring_pkg::rx_entry_t                 entry_o,
    output logic                    [ SlotBits-1:0] slot_o,
    output logic                                    ram_wr_o,
    output logic                    [AddrWidth-1:0] ram_wr_addr_o,
    output logic                    [  RowBits-1:0] ram_wr_data_o,
    output logic                                    drop_crc_o,
    output logic                                    drop_full_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;
  import ebc_ring_pkg::*;

  localparam int unsigned RowWidth = $bits(row_t);
  localparam int unsigned UnitShift = $clog2(ChunkSamples);
  localparam int unsigned UnitWidth = $bits(unit_t);
  localparam int unsigned LowUnitBits = 28;
  localparam int unsigned HighUnitBits = UnitWidth - LowUnitBits;

  localparam int unsigned HeaderBits = FlitWidth - 32;
  localparam int unsigned FillWidth = $clog2(Entries + 1);
  localparam int unsigned BeamBits = $clog2(NumBeams);
  localparam int unsigned StreamBits = $bits(stream_id_t);
  localparam crc_masks_t HeaderMasks = crc_masks(HeaderBits);
  localparam crc_masks_t RowMasks = crc_masks(FlitWidth);
  localparam int unsigned GroupSlots = Slots > 16 ? 16 : Slots;
  localparam int unsigned GroupBits = $clog2(GroupSlots);
  localparam int unsigned Groups = Slots / GroupSlots;

  typedef logic [SlotBits-1:0] slot_index_t;
  typedef logic [FillWidth-1:0] fill_t;

  ring_flit_t                  flit_q;

  // Packet in progress
  logic                        busy_q;
  slot_index_t                 slot_q;
  logic        [ RowWidth-1:0] row_q;
  logic        [         31:0] crc_q;
  logic        [         31:0] crc_expect_q;
  logic        [         31:0] crc_next;
  ring_hdr_t                   fields_q;
  logic        [LowUnitBits:0] low_next_q;

  // Check stage
  logic                        check_q;
  logic                        check_data_q;
  slot_index_t                 check_slot_q;
  logic        [         31:0] check_crc_q;
  logic        [         31:0] check_expect_q;
  ring_hdr_t                   check_fields_q;
  logic        [LowUnitBits:0] check_low_q;
  logic                        check_good;
  logic                        check_bad;

  // Data slots and header entries
  logic        [    Slots-1:0] used_q;
  logic        [    Slots-1:0] used_d;
  logic        [    Slots-1:0] avail;
  logic                        free_any;
  logic        [   Groups-1:0] group_any;
  logic        [GroupBits-1:0] group_index       [Groups];
  slot_index_t                 free_slot;
  fill_t                       fill_q;
  logic                        entry_room;

  // Flit classes
  logic                        is_header;
  logic                        is_skip;
  logic                        is_row;
  logic                        is_last;
  logic                        cut;
  logic                        take;
  ring_hdr_t                   in_fields;
  logic        [LowUnitBits:0] in_low_next;
  slot_index_t                 release_slot;
  slot_index_t                 rows_release_slot;

  // Register the link. Flits are ignored until every RAM of the node has been
  // cleared, so that the first flit taken is the one after LOCK.ram_ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q <= '0;
    end else begin
      flit_q.valid <= link_i.valid && ram_ready_i && node_ready_i;
      flit_q.sop   <= link_i.sop;
      flit_q.data  <= link_i.data;
    end
  end

  // Pick the lowest free slot, counting the one a new header cuts
  always_comb begin
    avail = ~used_q;
    if (busy_q) begin
      avail[slot_q] = 1'b1;
    end
  end

  // Search groups of 16 slots side by side, to keep the priority chain short
  for (genvar group = 0; group < Groups; group++) begin : g_free_group
    ebc_first_set #(
        .Width(GroupSlots)
    ) u_free_pick (
        .bits_i (avail[group*GroupSlots+:GroupSlots]),
        .any_o  (group_any[group]),
        .index_o(group_index[group])
    );
  end

  if (Groups > 1) begin : g_free_groups
    logic [$clog2(Groups)-1:0] first_group;

    ebc_first_set #(
        .Width(Groups)
    ) u_group_pick (
        .bits_i (group_any),
        .any_o  (free_any),
        .index_o(first_group)
    );

    assign free_slot = {first_group, group_index[first_group]};
  end else begin : g_free_one
    assign free_any  = group_any[0];
    assign free_slot = group_index[0];
  end

  // Count the entries that a cut or a failed check gives back this cycle
  always_comb begin
    fill_t returned;
    returned   = fill_t'(cut) + fill_t'(check_bad);
    entry_room = fill_q - returned < fill_t'(Entries);
  end

  // Classify the flit
  assign in_fields = header_fields(ring_hdr_t'(flit_q.data));
  assign in_low_next = {1'b0, in_fields.timestamp[UnitShift+:LowUnitBits]} + 1'b1;
  assign is_header = flit_q.valid && flit_q.sop;
  assign is_skip = in_fields.kind == 8'(RingSkip);
  assign is_row = flit_q.valid && !flit_q.sop && busy_q;
  assign cut = is_header && busy_q;
  assign take = is_header && entry_room && (is_skip || free_any);
  assign is_last = (take && is_skip) || (is_row && row_q == RowWidth'(RingPayloadFlits - 1));

  always_comb begin
    crc_next = crc_q;
    if (is_header) begin
      crc_next = crc_apply(HeaderMasks, Crc32Init, flit_q.data);
    end else if (is_row) begin
      crc_next = crc_apply(RowMasks, crc_q, flit_q.data);
    end
  end

  // Track the packet in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      slot_q <= '0;
      row_q <= '0;
      crc_q <= '0;
      crc_expect_q <= '0;
    end else begin
      if (is_header) begin
        busy_q <= take && !is_last;
        slot_q <= free_slot;
        row_q <= '0;
        crc_q <= crc_next;
        crc_expect_q <= flit_q.data[FlitWidth-1-:32];
      end else if (is_row) begin
        busy_q <= !is_last;
        row_q  <= row_q + 1'b1;
        crc_q  <= crc_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      fields_q   <= in_fields;
      low_next_q <= in_low_next;
    end
  end

  // Check the CRC one cycle after the last flit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
      check_data_q <= 1'b0;
      check_slot_q <= '0;
      check_crc_q <= '0;
      check_expect_q <= '0;
    end else begin
      check_q <= is_last;
      check_data_q <= !is_header;
      check_slot_q <= slot_q;
      check_crc_q <= crc_next;
      check_expect_q <= is_header ? flit_q.data[FlitWidth-1-:32] : crc_expect_q;
    end
  end

  always_ff @(posedge clk_i) begin
    check_fields_q <= is_header ? in_fields : fields_q;
    check_low_q    <= is_header ? in_low_next : low_next_q;
  end

  assign check_good = check_q && ~check_crc_q == check_expect_q;
  assign check_bad = check_q && !check_good;

  // Reserve a slot at the header and free it on a drop or a release
  assign release_slot = slot_index_t'(release_slot_i);
  assign rows_release_slot = slot_index_t'(rows_release_slot_i);

  always_comb begin
    used_d = used_q;
    if (cut) begin
      used_d[slot_q] = 1'b0;
    end
    if (check_bad && check_data_q) begin
      used_d[check_slot_q] = 1'b0;
    end
    if (release_i) begin
      used_d[release_slot] = 1'b0;
    end
    if (rows_release_i) begin
      used_d[rows_release_slot] = 1'b0;
    end
    if (take && !is_skip) begin
      used_d[free_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      fill_q <= '0;
    end else begin
      used_q <= used_d;
      fill_q <= fill_q + fill_t'(take) - fill_t'(cut) - fill_t'(check_bad) - fill_t'(pop_i);
    end
  end

  // Keep the header bits that the engine reads. A kind, beam, stream or
  // timestamp offset that no build accepts is kept as beam 8'hFF alone.
  always_comb begin
    logic bad;
    bad = check_fields_q.kind > 8'(RingSkip) || check_fields_q.beam[7:BeamBits] != '0 ||
        check_fields_q.stream[7:StreamBits] != '0 ||
        check_fields_q.timestamp[UnitShift-1:0] != '0;
    entry_o = '0;
    entry_o.skip = check_fields_q.kind == 8'(RingSkip);
    entry_o.beam = bad ? 8'hFF : 8'(check_fields_q.beam[BeamBits-1:0]);
    entry_o.stream = check_fields_q.stream[StreamBits-1:0];
    entry_o.unit = check_fields_q.timestamp[CountWidth-1:UnitShift];
    entry_o.log2n = check_fields_q.log2n;
    entry_o.chunk = check_fields_q.chunk;
    entry_o.beam_epoch = check_fields_q.beam_epoch;
    entry_o.stream_epoch = check_fields_q.stream_epoch;
    entry_o.contributors = check_fields_q.contributors;
    entry_o.flags = check_fields_q.flags;
    entry_o.hops = check_fields_q.hops;
    entry_o.unit_next = {
      check_fields_q.timestamp[CountWidth-1-:HighUnitBits] +
          HighUnitBits'(check_low_q[LowUnitBits]),
      check_low_q[LowUnitBits-1:0]
    };
  end

  assign write_o = check_good;
  assign fields_o = check_fields_q;
  assign slot_o = check_slot_q;

  assign drop_crc_o = cut || check_bad;
  assign drop_full_o = is_header && !take;

  // Store the payload rows
  assign ram_wr_o = is_row;
  assign ram_wr_addr_o = {slot_q, row_q};
  assign ram_wr_data_o = flit_q.data[RowBits-1:0];

  `EBC_ASSERT_INIT(sizes_a,
                   Slots == (1 << SlotBits) && Slots <= RxDataSlots && Entries == (1 << $clog2
                   (Entries)) && Entries <= RxHeaderEntries)
  `EBC_ASSERT_NEVER(fill_overflow_a, 32'(fill_q) > Entries, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(
      slot_range_a,
      (release_i && 32'(release_slot_i) >= Slots) || (rows_release_i && 32'(rows_release_slot_i) >= Slots),
      clk_i, rst_ni)
  `EBC_ASSERT_NEVER(release_free_a, release_i && !used_q[release_slot], clk_i, rst_ni)
  `EBC_ASSERT_NEVER(rows_release_free_a, rows_release_i && !used_q[rows_release_slot], clk_i,
                    rst_ni)
  `EBC_ASSERT_NEVER(release_twice_a,
                    release_i && rows_release_i && release_slot == rows_release_slot, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(slot_taken_twice_a,
                    take && !is_skip && used_q[free_slot] && !(busy_q && free_slot == slot_q),
                    clk_i, rst_ni)
  `EBC_ASSERT_NEVER(cut_free_slot_a, cut && !used_q[slot_q], clk_i, rst_ni)
  `EBC_ASSERT_NEVER(check_free_slot_a, check_bad && check_data_q && !used_q[check_slot_q], clk_i,
                    rst_ni)
  `EBC_ASSERT_NEVER(drop_twice_a, cut && check_bad, clk_i, rst_ni)

endmodule
