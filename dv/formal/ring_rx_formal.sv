// Ring receive queue proof harness

module ring_rx_formal (
    input logic                        clk,
    input logic        node_ready,
    input logic        link_valid,
    input logic        link_sop,
    input logic        link_skip,
    input logic [ 3:0] link_tag,
    input logic [31:0] link_crc,
    input logic        init_end,
    input ebc_ring_pkg::pick_state_t pick_state,
    input ebc_ring_pkg::pick_space_t job_space,
    input logic        rewind,
    input logic        pop,
    input logic        release_head,
    input ebc_ring_pkg::slot_t release_slot,
    input logic        rows_release,
    input ebc_ring_pkg::slot_t rows_release_slot,
    input logic [63:0] count
);

  import ebc_pkg::*;
  import ebc_ring_pkg::*;

  // Prove a queue of 8 data slots and 16 header entries. Every rule the
  // proof checks is the same at the shipped size, and the induction of the
  // shipped size would take hours.
  localparam int unsigned NumStreams = 4;
  localparam int unsigned Slots = 8;
  localparam int unsigned Entries = 16;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned PointerWidth = EntryWidth + 1;

  // Owner of a data slot
  typedef enum logic [2:0] {
    SlotFree,
    SlotReceiving,
    SlotChecking,
    SlotQueued,
    SlotEngine
  } owner_e;

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [SlotBits-1:0] slot_index_t;
  typedef logic [EntryWidth-1:0] entry_index_t;

  logic                    started_q = 1'b0;
  logic                    rst_n;
  ring_hdr_t               link_fields;
  ring_flit_t              link;
  ecc_inject_t             inject;
  logic                    init_done;
  logic                    pick;
  logic                    head_valid;
  ring_hdr_t               head;
  slot_t                   head_slot;
  unit_t                   head_unit_next;
  entry_t                  head_entry;
  entry_t                  oldest_entry;
  logic                    rd_valid;
  beam_row_t               rd_row;
  logic                    rd_ded;
  logic                    drop_crc;
  logic                    drop_full;
  ecc_event_t              ecc;

  logic       [       3:0] flit_tag_q;
  logic                    flit_skip_q;
  logic       [       3:0] packet_tag_q;
  logic                    packet_skip_q;
  logic       [       3:0] check_tag_q;
  logic                    check_skip_q;
  owner_e                  owner_q           [Slots];
  entry_index_t            owner_entry_q     [Slots];
  pointer_t                accepted_q;
  pointer_t                popped_q;
  pointer_t                peek_q;
  pointer_t                chosen;
  logic       [       3:0] chosen_tag_q;
  logic                    chosen_skip_q;
  slot_index_t             chosen_slot_q;
  logic       [Slots-1:0] engine_may_free;
  logic       [Slots-1:0] owned;
  pointer_t                queued;
  logic       [RxPieceBits-1:0] stored_piece[RxEntryPieces][Entries];
  rx_entry_t               stored            [Entries];
  slot_index_t             stored_slot       [Entries];

  // Gather each entry from the slices that the entry stores keep
  for (genvar piece = 0; piece < RxEntryPieces; piece++) begin : g_stored
    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      assign stored_piece[piece][entry] = dut.g_piece[piece].u_entries.entries_q[entry];
    end
  end

  always_comb begin
    for (int entry = 0; entry < int'(Entries); entry++) begin
      logic [RxEntryPieces*RxPieceBits-1:0] bits;
      for (int piece = 0; piece < int'(RxEntryPieces); piece++) begin
        bits[piece*RxPieceBits+:RxPieceBits] = stored_piece[piece][entry];
      end
      stored[entry] = bits[$bits(rx_entry_t)-1:0];
      stored_slot[entry] = dut.u_arrival.u_entries.entries_q[entry][SlotBits-1:0];
    end
  end

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Pick the tracked packet from the free initial state
  always_ff @(posedge clk) chosen <= chosen;

  // Leave free only the kind, a tag and the CRC word, so that the CRC check
  // can pass or fail. The payload rows are zero.
  always_comb begin
    link_fields = '0;
    link_fields.kind = link_skip ? 8'(RingSkip) : 8'(RingData);
    link_fields.beam = 8'(link_tag);
    link_fields.crc = link_crc;
  end

  assign link = '{valid: link_valid, sop: link_sop, data: link_sop ? link_fields : '0};

  // End the RAM clear at a free cycle
  always_comb begin
    inject = '0;
    inject.enable = init_end;
  end

  ebc_ring_rx #(
      .NumStreams(NumStreams),
      .Slots     (Slots),
      .Entries   (Entries)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .inject_i           (inject),
      .count_i            (count),
      .locked_i           (1'b1),
      .relock_i           (1'b0),
      .init_done_o        (init_done),
      .node_ready_i       (node_ready),
      .link_i             (link),
      .arrive_o           (),
      .arrive_fields_o    (),
      .head_valid_o       (head_valid),
      .head_o             (head),
      .head_slot_o        (head_slot),
      .head_unit_next_o   (head_unit_next),
      .head_arrival_o     (),
      .head_locked_o      (),
      .head_entry_o       (head_entry),
      .oldest_entry_o     (oldest_entry),
      .pick_state_i       (pick_state),
      .job_space_i        (job_space),
      .rewind_i           (rewind),
      .pop_i              (pop),
      .release_i          (release_head),
      .release_slot_i     (release_slot),
      .rows_release_i     (rows_release),
      .rows_release_slot_i(rows_release_slot),
      .rd_en_i            (1'b0),
      .rd_slot_i          ('0),
      .rd_row_i           ('0),
      .rd_valid_o         (rd_valid),
      .rd_row_o           (rd_row),
      .rd_ded_o           (rd_ded),
      .drop_crc_o         (drop_crc),
      .drop_full_o        (drop_full),
      .ecc_o              (ecc)
  );

  // Pick as the engine does from its free state and the head at the port
  assign pick = ring_pick(
      head_valid,
      pick_flow(head.kind, head.beam, head.stream, head.timestamp[$clog2(ChunkSamples)-1:0],
                NumStreams),
      pick_state,
      job_space,
      1'b1,
      rewind
  );

  // Find the slots the engine holds, the popped one included
  always_comb begin
    for (int slot = 0; slot < int'(Slots); slot++) begin
      engine_may_free[slot] = owner_q[slot] == SlotEngine ||
          (pop && owner_q[slot] == SlotQueued && owner_entry_q[slot] == popped_q[EntryWidth-1:0]);
      owned[slot] = owner_q[slot] != SlotFree;
    end
  end

  assign queued = accepted_q - popped_q;

  // Find how far an entry lies behind the oldest, around the ring
  function automatic entry_index_t entry_distance(entry_index_t entry);
    return entry - popped_q[EntryWidth-1:0];
  endfunction

  // Pick, pop and free as the engine may
  always_comb begin
    if (started_q) begin
      assume (!pick || peek_q != accepted_q);
      assume (!pop || (queued != '0 && (peek_q != popped_q || rewind)));
      assume (!release_head || (32'(release_slot) < Slots && engine_may_free[release_slot]));
      assume (!rows_release || (32'(rows_release_slot) < Slots &&
                                engine_may_free[rows_release_slot]));
      assume (!(release_head && rows_release && release_slot == rows_release_slot));
      assume (dut.u_ram.kept_addr == '0);
    end
  end

  // Follow the tag of the flit the queue registers, of the packet being
  // received and of the packet being checked
  always_ff @(posedge clk) begin
    flit_tag_q  <= link_tag;
    flit_skip_q <= link_skip;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_tag_q <= '0;
      packet_skip_q <= 1'b0;
      check_tag_q <= '0;
      check_skip_q <= 1'b0;
    end else begin
      if (dut.u_front.take) begin
        packet_tag_q  <= flit_tag_q;
        packet_skip_q <= flit_skip_q;
      end
      if (dut.u_front.is_last) begin
        check_tag_q  <= dut.u_front.take ? flit_tag_q : packet_tag_q;
        check_skip_q <= dut.u_front.take ? flit_skip_q : packet_skip_q;
      end
    end
  end

  // Move each slot between its owners
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < int'(Slots); slot++) begin
        owner_q[slot] <= SlotFree;
        owner_entry_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < int'(Slots); slot++) begin
        if (dut.u_front.is_row && dut.u_front.is_last && dut.u_front.slot_q == slot_index_t'(slot)) begin
          owner_q[slot] <= SlotChecking;
        end
        if (dut.u_front.check_q && dut.u_front.check_data_q && dut.u_front.check_slot_q == slot_index_t'(slot)) begin
          owner_q[slot] <= dut.u_front.check_good ? SlotQueued : SlotFree;
          owner_entry_q[slot] <= accepted_q[EntryWidth-1:0];
        end
        if (pop && owner_q[slot] == SlotQueued &&
            owner_entry_q[slot] == popped_q[EntryWidth-1:0]) begin
          owner_q[slot] <= SlotEngine;
        end
        if ((release_head && 32'(release_slot) == slot) ||
            (rows_release && 32'(rows_release_slot) == slot) ||
            (dut.u_front.cut && dut.u_front.slot_q == slot_index_t'(slot))) begin
          owner_q[slot] <= SlotFree;
        end
        if (dut.u_front.take && !dut.u_front.is_skip && dut.u_front.free_slot == slot_index_t'(slot)) begin
          owner_q[slot] <= SlotReceiving;
        end
      end
    end
  end

  // Count the accepted, popped and picked packets and record the chosen one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      popped_q <= '0;
      peek_q <= '0;
      chosen_tag_q <= '0;
      chosen_skip_q <= 1'b0;
      chosen_slot_q <= '0;
    end else begin
      if (dut.u_front.check_good) begin
        accepted_q <= accepted_q + 1'b1;
        if (accepted_q == chosen) begin
          chosen_tag_q  <= check_tag_q;
          chosen_skip_q <= check_skip_q;
          chosen_slot_q <= dut.u_front.check_slot_q;
        end
      end
      if (pop) begin
        popped_q <= popped_q + 1'b1;
      end
      if (rewind) begin
        peek_q <= popped_q + pointer_t'(pop);
      end else if (pick) begin
        peek_q <= peek_q + 1'b1;
      end
    end
  end

  // Check the slice stores move their pointers with the arrival store
  for (genvar piece = 0; piece < RxEntryPieces; piece++) begin : g_pointers
    always_comb begin
      if (started_q) begin
        assert (dut.g_piece[piece].u_entries.wr_q == accepted_q &&
                dut.g_piece[piece].u_entries.rd_q == popped_q &&
                dut.g_piece[piece].u_entries.peek_q == peek_q);
      end
    end
  end

  always_comb begin
    if (started_q) begin
      // Tie the queue to the packets accepted, popped and picked
      assert (dut.u_arrival.u_entries.wr_q == accepted_q && dut.u_arrival.u_entries.rd_q == popped_q && dut.u_arrival.u_entries.peek_q == peek_q);
      assert (queued <= pointer_t'(Entries));
      assert (peek_q - popped_q <= queued);
      assert (32'(dut.u_front.fill_q) == 32'(queued) + 32'(dut.u_front.busy_q) + 32'(dut.u_front.check_q));
      assert (32'(dut.u_front.fill_q) <= Entries);
      assert (!dut.u_front.busy_q || !packet_skip_q);
      assert (!dut.u_front.check_q || dut.u_front.check_data_q == !check_skip_q);
      assert (!(dut.u_front.busy_q && dut.u_front.check_q && dut.u_front.check_data_q && dut.u_front.slot_q == dut.u_front.check_slot_q));

      // Check the ports show the queue in arrival order
      assert (head_valid == (peek_q != accepted_q));
      assert (head_entry == entry_t'(peek_q[EntryWidth-1:0]) &&
              oldest_entry == entry_t'(popped_q[EntryWidth-1:0]));
      if (head_valid && peek_q == chosen) begin
        assert (head.beam == 8'(chosen_tag_q));
        assert ((head.kind == 8'(RingSkip)) == chosen_skip_q);
        assert (chosen_skip_q || head_slot == slot_t'(chosen_slot_q));
      end

      // Check a drop is one packet and each entry goes to one packet
      assert (!(dut.u_front.cut && dut.u_front.check_bad));
      assert (!dut.u_front.check_good || queued < pointer_t'(Entries));

      // Check a slot is given only when free, and freed only by its owner
      if (dut.u_front.take && !dut.u_front.is_skip) begin
        assert (owner_q[dut.u_front.free_slot] == SlotFree ||
                (dut.u_front.cut && dut.u_front.slot_q == dut.u_front.free_slot));
      end
      if (dut.u_front.cut) begin
        assert (packet_skip_q || owner_q[dut.u_front.slot_q] == SlotReceiving);
      end
      if (dut.u_front.check_q && dut.u_front.check_data_q) begin
        assert (owner_q[dut.u_front.check_slot_q] == SlotChecking);
      end
      assert (dut.u_front.used_q == owned);

      // Tie every owner to the packet state that holds it
      for (int slot = 0; slot < int'(Slots); slot++) begin
        if (owner_q[slot] == SlotReceiving) begin
          assert (dut.u_front.busy_q && dut.u_front.slot_q == slot_index_t'(slot));
        end
        if (owner_q[slot] == SlotChecking) begin
          assert (dut.u_front.check_q && dut.u_front.check_data_q && dut.u_front.check_slot_q == slot_index_t'(slot));
        end
        if (owner_q[slot] == SlotQueued) begin
          assert (pointer_t'(entry_distance(owner_entry_q[slot])) < queued);
        end
        for (int other = slot + 1; other < int'(Slots); other++) begin
          if (owner_q[slot] == SlotQueued && owner_q[other] == SlotQueued) begin
            assert (owner_entry_q[slot] != owner_entry_q[other]);
          end
        end
        assert (owner_q[slot] <= SlotEngine);
      end
      if (dut.u_front.busy_q) begin
        assert (owner_q[dut.u_front.slot_q] == SlotReceiving);
      end
      if (dut.u_front.check_q && dut.u_front.check_data_q) begin
        assert (owner_q[dut.u_front.check_slot_q] == SlotChecking);
      end
      for (int entry = 0; entry < int'(Entries); entry++) begin
        if (pointer_t'(entry_distance(entry_index_t'(entry))) < queued) begin
          assert (stored[entry].beam[7:4] == '0);
          if (!stored[entry].skip) begin
            assert (owner_q[stored_slot[entry]] == SlotQueued &&
                    owner_entry_q[stored_slot[entry]] == entry_index_t'(entry));
          end
        end
      end
      if (pointer_t'(chosen - popped_q) < queued) begin
        assert (stored[chosen[EntryWidth-1:0]].beam == 8'(chosen_tag_q));
        assert (stored[chosen[EntryWidth-1:0]].skip == chosen_skip_q);
        assert (chosen_skip_q || stored_slot[chosen[EntryWidth-1:0]] == chosen_slot_q);
      end
      if (dut.u_front.check_q) begin
        assert (dut.u_front.check_fields_q.beam == 8'(check_tag_q) &&
                dut.u_front.check_fields_q.kind == (check_skip_q ? 8'(RingSkip) : 8'(RingData)));
        assert (dut.u_front.check_fields_q.stream == '0 && dut.u_front.check_fields_q.timestamp == '0);
      end
      if (dut.u_front.busy_q) begin
        assert (dut.u_front.fields_q.beam == 8'(packet_tag_q) && dut.u_front.fields_q.kind == 8'(RingData));
        assert (dut.u_front.fields_q.stream == '0 && dut.u_front.fields_q.timestamp == '0);
      end
      if (dut.u_front.flit_q.sop) begin
        assert (dut.u_front.flit_q.data[7:0] == (flit_skip_q ? 8'(RingSkip) : 8'(RingData)) &&
                dut.u_front.flit_q.data[15:8] == 8'(flit_tag_q));
        assert (dut.u_front.flit_q.data[FlitWidth-33:16] == '0);
      end else begin
        assert (dut.u_front.flit_q.data == '0);
      end
    end
  end

endmodule
