// Ring link receive queue

module ebc_ring_rx #(
    parameter int unsigned Slots   = ebc_ring_pkg::RxDataSlots,
    parameter int unsigned Entries = ebc_ring_pkg::RxHeaderEntries
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  ebc_pkg::ecc_inject_t inject_i,
    output logic                 init_done_o,
    input  logic                 node_ready_i,
    input  ebc_pkg::count_t      count_i,
    input  logic                 locked_i,
    input  logic                 relock_i,
    input  ebc_pkg::ring_flit_t  link_i,
    output logic                 arrive_o,
    output ebc_pkg::ring_hdr_t   arrive_fields_o,
    output logic                 head_valid_o,
    output ebc_pkg::ring_hdr_t   head_o,
    output ebc_pkg::count_t      head_arrival_o,
    output logic                 head_locked_o,
    output ebc_ring_pkg::slot_t  head_slot_o,
    output ebc_ring_pkg::unit_t  head_unit_next_o,
    output ebc_ring_pkg::entry_t head_entry_o,
    output ebc_ring_pkg::entry_t oldest_entry_o,
    input  logic                 pick_i,
    input  logic                 rewind_i,
    input  logic                 pop_i,
    input  logic                 release_i,
    input  ebc_ring_pkg::slot_t  release_slot_i,
    input  logic                 rows_release_i,
    input  ebc_ring_pkg::slot_t  rows_release_slot_i,
    input  logic                 rd_en_i,
    input  ebc_ring_pkg::slot_t  rd_slot_i,
    input  ebc_ring_pkg::row_t   rd_row_i,
    output logic                 rd_valid_o,
    output ebc_pkg::beam_row_t   rd_row_o,
    output logic                 rd_ded_o,
    output logic                 drop_crc_o,
    output logic                 drop_full_o,
    output ebc_pkg::ecc_event_t  ecc_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;
  import ebc_ring_pkg::*;

  localparam int unsigned RowWidth = $bits(row_t);
  localparam int unsigned RowBits = $bits(beam_row_t);
  localparam int unsigned UnitShift = $clog2(ChunkSamples);
  localparam int unsigned UnitWidth = $bits(unit_t);
  localparam int unsigned LowUnitBits = 28;
  localparam int unsigned HighUnitBits = UnitWidth - LowUnitBits;

  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned EntryBits = $clog2(Entries);
  localparam int unsigned Depth = Slots * RingPayloadFlits;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned HeaderBits = FlitWidth - 32;
  localparam int unsigned FillWidth = $clog2(Entries + 1);
  localparam int unsigned BeamBits = $clog2(NumBeams);
  localparam int unsigned StreamBits = $bits(stream_id_t);
  localparam crc_masks_t HeaderMasks = crc_masks(HeaderBits);
  localparam crc_masks_t RowMasks = crc_masks(FlitWidth);
  localparam int unsigned HighCountBits = CountWidth - ArrivalBits;
  localparam int unsigned GroupSlots = Slots > 16 ? 16 : Slots;
  localparam int unsigned GroupBits = $clog2(GroupSlots);
  localparam int unsigned Groups = Slots / GroupSlots;

  typedef logic [SlotBits-1:0] slot_index_t;
  typedef logic [EntryBits:0] pointer_t;
  typedef logic [FillWidth-1:0] fill_t;

  // One checked packet waiting for its decision, with only the header bits
  // that the engine reads. A kind, beam, stream or timestamp offset that no
  // build accepts is kept as the bad bit alone.
  typedef struct packed {
    logic                  bad;
    logic                  skip;
    logic [BeamBits-1:0]   beam;
    logic [StreamBits-1:0] stream;
    unit_t                 unit;
    logic [7:0]            log2n;
    logic [7:0]            chunk;
    logic [15:0]           beam_epoch;
    logic [15:0]           stream_epoch;
    logic [7:0]            contributors;
    logic [7:0]            flags;
    logic [7:0]            hops;
    slot_index_t           slot;
    unit_t                 unit_next;
    arrival_t              arrival;
  } entry_data_t;

  // Keep the header bits of one entry
  function automatic entry_data_t entry_of(ring_hdr_t fields, slot_index_t slot, unit_t unit_next,
                                           arrival_t arrival);
    entry_data_t entry;
    logic        unused_bits;
    unused_bits = ^{fields.crc, fields.reserved};
    entry.bad = fields.kind > 8'(RingSkip) || fields.beam[7:BeamBits] != '0 ||
        fields.stream[7:StreamBits] != '0 || fields.timestamp[UnitShift-1:0] != '0;
    entry.skip = fields.kind == 8'(RingSkip);
    entry.beam = fields.beam[BeamBits-1:0];
    entry.stream = fields.stream[StreamBits-1:0];
    entry.unit = fields.timestamp[CountWidth-1:UnitShift];
    entry.log2n = fields.log2n;
    entry.chunk = fields.chunk;
    entry.beam_epoch = fields.beam_epoch;
    entry.stream_epoch = fields.stream_epoch;
    entry.contributors = fields.contributors;
    entry.flags = fields.flags;
    entry.hops = fields.hops;
    entry.slot = slot;
    entry.unit_next = unit_next;
    entry.arrival = arrival;
    return entry;
  endfunction

  // Rebuild the header of an entry. A bad entry gets a beam that no build
  // has, so the engine drops it as before, and its kind still tells whether
  // it holds a data slot.
  function automatic ring_hdr_t fields_of(entry_data_t entry);
    ring_hdr_t fields;
    logic      unused_bits;
    unused_bits = ^{entry.slot, entry.unit_next, entry.arrival};
    fields = '0;
    fields.kind = entry.skip ? 8'(RingSkip) : 8'(RingData);
    fields.beam = entry.bad ? 8'hFF : 8'(entry.beam);
    fields.stream = 8'(entry.stream);
    fields.timestamp = {entry.unit, UnitShift'(0)};
    fields.log2n = entry.log2n;
    fields.chunk = entry.chunk;
    fields.beam_epoch = entry.beam_epoch;
    fields.stream_epoch = entry.stream_epoch;
    fields.contributors = entry.contributors;
    fields.flags = entry.flags;
    fields.hops = entry.hops;
    return fields;
  endfunction

  ring_flit_t                      flit_q;
  logic                            ram_ready;

  // Packet in progress
  logic                            busy_q;
  slot_index_t                     slot_q;
  logic        [     RowWidth-1:0] row_q;
  logic        [             31:0] crc_q;
  logic        [             31:0] crc_expect_q;
  logic        [             31:0] crc_next;
  ring_hdr_t                       fields_q;
  logic        [    LowUnitBits:0] low_next_q;

  // Check stage
  logic                            check_q;
  logic                            check_data_q;
  slot_index_t                     check_slot_q;
  logic        [             31:0] check_crc_q;
  logic        [             31:0] check_expect_q;
  ring_hdr_t                       check_fields_q;
  logic        [    LowUnitBits:0] check_low_q;
  logic                            check_good;
  logic                            check_bad;

  // Data slots and header entries
  logic        [        Slots-1:0] used_q;
  logic        [        Slots-1:0] used_d;
  logic        [        Slots-1:0] avail;
  logic                            free_any;
  logic        [       Groups-1:0] group_any;
  logic        [    GroupBits-1:0] group_index       [ Groups];
  slot_index_t                     free_slot;
  fill_t                           fill_q;
  logic                            entry_room;
  entry_data_t                     entries_q         [Entries];
  entry_data_t                     head_entry;
  logic                            locked_q          [Entries];
  pointer_t                        wr_q;
  pointer_t                        rd_q;
  pointer_t                        peek_q;
  count_t                          count_q;
  logic        [HighCountBits-1:0] count_high_less_q;
  arrival_t                        oldest_arrival;
  logic                            jumped_q;

  // Flit classes
  logic                            is_header;
  logic                            is_skip;
  logic                            is_row;
  logic                            is_last;
  logic                            cut;
  logic                            take;
  ring_hdr_t                       in_fields;
  logic        [    LowUnitBits:0] in_low_next;
  slot_index_t                     release_slot;
  slot_index_t                     rows_release_slot;
  slot_index_t                     rd_slot;

  logic                            ram_wr;
  logic        [    AddrWidth-1:0] ram_wr_addr;
  logic        [    AddrWidth-1:0] ram_rd_addr;
  logic        [      RowBits-1:0] ram_rd_data;
  ecc_event_t                      ram_err;

  // Register the link. Flits are ignored until every RAM of the node has been
  // cleared, so that the first flit taken is the one after LOCK.ram_ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q <= '0;
    end else begin
      flit_q.valid <= link_i.valid && ram_ready && node_ready_i;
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

  // Queue the checked headers in arrival order. The entries stay in flops,
  // because the engine reads the entry at the pick pointer in the cycle
  // after it moves the pointer, and a rewind sends it back to the oldest
  // entry, so a RAM read could not be started early enough.
  always_ff @(posedge clk_i) begin
    if (check_good) begin
      entries_q[wr_q[EntryBits-1:0]] <= entry_of(
          check_fields_q,
          check_slot_q,
          {
            check_fields_q.timestamp[CountWidth-1-:HighUnitBits] +
                HighUnitBits'(check_low_q[LowUnitBits]),
            check_low_q[LowUnitBits-1:0]
          },
          count_i[ArrivalBits-1:0]
      );
      locked_q[wr_q[EntryBits-1:0]] <= locked_i && !relock_i;
    end
  end

  // Tell the engine which flow has one more packet waiting
  assign arrive_o = check_good;
  assign arrive_fields_o = check_fields_q;

  // Keep T and its upper bits less one, to restore an arrival count from its
  // low bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      count_high_less_q <= '0;
    end else begin
      count_q <= count_i;
      count_high_less_q <= count_i[CountWidth-1:ArrivalBits] - 1'b1;
    end
  end

  function automatic count_t restore(arrival_t arrival);
    return {
      arrival > count_q[ArrivalBits-1:0] ? count_high_less_q : count_q[CountWidth-1:ArrivalBits],
      arrival
    };
  endfunction

  // Note a jump of T while packets wait, which voids the age check until the
  // queue has emptied
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jumped_q <= 1'b0;
    end else if (!locked_i || relock_i) begin
      jumped_q <= 1'b1;
    end else if (rd_q == wr_q) begin
      jumped_q <= 1'b0;
    end
  end

  // Pop the oldest, and pick ahead of it until the engine rewinds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q   <= '0;
      rd_q   <= '0;
      peek_q <= '0;
    end else begin
      if (check_good) begin
        wr_q <= wr_q + 1'b1;
      end
      if (pop_i) begin
        rd_q <= rd_q + 1'b1;
      end
      if (rewind_i) begin
        peek_q <= rd_q + pointer_t'(pop_i);
      end else if (pick_i) begin
        peek_q <= peek_q + 1'b1;
      end
    end
  end

  assign head_entry = entries_q[peek_q[EntryBits-1:0]];
  assign head_valid_o = peek_q != wr_q;
  assign head_o = fields_of(head_entry);
  assign head_slot_o = slot_t'(head_entry.slot);
  assign head_unit_next_o = head_entry.unit_next;
  assign head_arrival_o = restore(head_entry.arrival);
  assign head_locked_o = locked_q[peek_q[EntryBits-1:0]];
  assign oldest_arrival = entries_q[rd_q[EntryBits-1:0]].arrival;
  assign head_entry_o = entry_t'(peek_q[EntryBits-1:0]);
  assign oldest_entry_o = entry_t'(rd_q[EntryBits-1:0]);

  assign drop_crc_o = cut || check_bad;
  assign drop_full_o = is_header && !take;

  // Store the payload rows. The row path gives each read one cycle ahead,
  // and the RAM registers both ports per bank, because its 16 or 32 banks
  // are too many tiles for one register to drive.
  assign rd_slot = slot_index_t'(rd_slot_i);
  assign ram_wr = is_row;
  assign ram_wr_addr = {slot_q, row_q};
  assign ram_rd_addr = {rd_slot, rd_row_i};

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
      .wr_data_i  (flit_q.data[RowBits-1:0]),
      .rd_en_i    (rd_en_i),
      .rd_addr_i  (ram_rd_addr),
      .rd_valid_o (rd_valid_o),
      .rd_data_o  (ram_rd_data),
      .err_o      (ram_err)
  );

  assign rd_row_o = ram_rd_data;
  assign rd_ded_o = ram_err.ded;
  assign ecc_o = ram_err;
  assign init_done_o = ram_ready;

  `EBC_ASSERT_INIT(
      sizes_a,
      Slots == (1 << SlotBits) && Entries == (1 << EntryBits) && Slots <= RxDataSlots && Entries <= RxHeaderEntries)
  `EBC_ASSERT_NEVER(pop_empty_a, pop_i && rd_q == wr_q, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(
      arrival_age_a,
      rd_q != wr_q && !jumped_q && count_i[ArrivalBits-1:0] - oldest_arrival >= arrival_t'(1 << (ArrivalBits - 1)),
      clk_i, rst_ni)
  `EBC_ASSERT_NEVER(pick_empty_a, pick_i && !head_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(pop_past_pick_a, pop_i && rd_q == peek_q && !rewind_i, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(fill_overflow_a, 32'(fill_q) > Entries, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(queue_overflow_a, check_good && (wr_q - rd_q) == pointer_t'(Entries), clk_i,
                    rst_ni)
  `EBC_ASSERT_NEVER(
      slot_range_a,
      (release_i && 32'(release_slot_i) >= Slots) || (rows_release_i && 32'(rows_release_slot_i) >= Slots) || (rd_en_i && 32'(rd_slot_i) >= Slots),
      clk_i, rst_ni)
  `EBC_ASSERT_NEVER(release_free_a, release_i && !used_q[release_slot], clk_i, rst_ni)
  `EBC_ASSERT_NEVER(rows_release_free_a, rows_release_i && !used_q[rows_release_slot], clk_i,
                    rst_ni)
  `EBC_ASSERT_NEVER(release_twice_a,
                    release_i && rows_release_i && release_slot == rows_release_slot, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(read_too_early_a, rd_en_i && !ram_ready, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(pop_known_a, pop_i, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(pick_known_a, {pick_i, rewind_i}, clk_i, rst_ni)

  // Slot ownership and queue order of the formal harness, checked in simulation
`ifndef SYNTHESIS
  entry_data_t accepted_q  [$];
  logic        order_match;

  // Mirror every accepted packet and drop it when it is popped
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q.delete();
    end else begin
      if (pop_i && accepted_q.size() != 0) begin
        void'(accepted_q.pop_front());
      end
      if (check_good) begin
        accepted_q.push_back(entry_of(check_fields_q, check_slot_q, '0, '0));
      end
    end
  end

  always_comb begin
    int unsigned ahead;
    entry_data_t seen;
    entry_data_t want;
    ahead = int'(EntryBits'(peek_q - rd_q));
    order_match = 1'b0;
    seen = head_entry;
    want = '0;
    if (ahead < accepted_q.size()) begin
      want = accepted_q[ahead];
      seen.unit_next = '0;
      seen.arrival = '0;
      if (seen.skip) begin
        seen.slot = '0;
        want.slot = '0;
      end
      order_match = seen == want;
    end
  end
`endif

  `EBC_ASSERT_NEVER(slot_taken_twice_a,
                    take && !is_skip && used_q[free_slot] && !(busy_q && free_slot == slot_q),
                    clk_i, rst_ni)
  `EBC_ASSERT_NEVER(cut_free_slot_a, cut && !used_q[slot_q], clk_i, rst_ni)
  `EBC_ASSERT_NEVER(check_free_slot_a, check_bad && check_data_q && !used_q[check_slot_q], clk_i,
                    rst_ni)
  `EBC_ASSERT_NEVER(drop_twice_a, cut && check_bad, clk_i, rst_ni)
  `EBC_ASSERT(head_order_a, !head_valid_o || order_match, clk_i, rst_ni)

endmodule
