// Stream packets in one region of the output FIFO

module ebc_packetizer_region #(
    parameter  int unsigned NumStreams      = 4,
    parameter  int unsigned SlotWidth       = 8,
    parameter  int unsigned SizeWidth       = 4,
    parameter  int unsigned WordBits        = 16,
    parameter  bit          HalfWords       = 1'b1,
    parameter  int unsigned DescriptorDepth = 32,
    localparam int unsigned StreamWidth     = NumStreams > 1 ? $clog2(NumStreams) : 1,
    localparam int unsigned OrderIndexWidth = $clog2(2 * NumStreams),
    localparam int unsigned CountWidth      = $clog2(ebc_pkg::ChunkChannels + 1)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         enable_i,
    input  logic                                                         slot_i,
    input  logic                 [       NumStreams-1:0]                 valid_i,
    input  logic                 [       NumStreams-1:0]                 first_i,
    input  logic                 [       NumStreams-1:0]                 last_i,
    input  logic                 [       NumStreams-1:0]                 half_i,
    input  logic                 [       NumStreams-1:0]                 half_open_i,
    input  logic                 [       NumStreams-1:0][  WordBits-1:0] word_i,
    input  logic                 [       NumStreams-1:0][WordBits/2-1:0] half_word_i,
    input  logic                 [       NumStreams-1:0][CountWidth-1:0] expected_i,
    input  logic                 [       NumStreams-1:0][ SizeWidth-1:0] size_i,
    output logic                 [       NumStreams-1:0]                 open_o,
    output logic                 [       NumStreams-1:0]                 granted_o,
    output logic                 [       NumStreams-1:0][CountWidth-1:0] count_o,
    output logic                 [       NumStreams-1:0]                 aged_o,
    output logic                 [       NumStreams-1:0]                 refused_o,
    output logic                 [       NumStreams-1:0]                 closing_valid_o,
    output logic                                                         pick_valid_o,
    output logic                 [      StreamWidth-1:0]                 pick_stream_o,
    output logic                                                         pick_void_o,
    output logic                 [        SlotWidth-1:0]                 pick_addr_o,
    output logic                 [  OrderIndexWidth-1:0]                 pick_entry_o,
    input  logic                                                         header_valid_i,
    input  logic                 [      StreamWidth-1:0]                 header_stream_i,
    input  logic                                                         header_void_i,
    input  logic                 [        SlotWidth-1:0]                 header_addr_i,
    input  logic                 [  OrderIndexWidth-1:0]                 header_entry_i,
    input  logic                 [ebc_pkg::OutWidth-1:0]                 header_word_i,
    input  ebc_pkg::ecc_inject_t                                         inject_i,
    output logic                                                         init_done_o,
    output ebc_pkg::ecc_event_t                                          ecc_o,
    output logic                                                         desc_valid_o,
    output logic                                                         desc_next_valid_o,
    output logic                                                         desc_next_void_o,
    input  logic                                                         desc_pop_i,
    output logic                                                         desc_void_o,
    output logic                 [        SizeWidth-1:0]                 desc_size_o,
    input  logic                                                         read_en_i,
    input  logic                 [          SlotWidth:0]                 read_free_i,
    output logic                                                         read_valid_o,
    output logic                 [ebc_pkg::OutWidth-1:0]                 read_data_o,
    output logic                 [       NumStreams-1:0]                 drop_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned OrderDepth = 2 * NumStreams;
  localparam int unsigned DescriptorWidth = SizeWidth + 1;
  localparam int unsigned DescPointerWidth = DescriptorDepth > 1 ? $clog2(DescriptorDepth) : 1;
  localparam int unsigned DescLevelWidth = $clog2(DescriptorDepth + 1);
  localparam int unsigned WordsPerBeat = OutWidth / WordBits;
  localparam int unsigned PositionWidth = $clog2(WordsPerBeat) + HalfWords;
  localparam int unsigned AgeWidth = 10;

  typedef logic [StreamWidth-1:0] stream_id_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [OrderIndexWidth-1:0] order_index_t;
  typedef logic [OrderIndexWidth:0] order_pointer_t;
  typedef logic [DescPointerWidth-1:0] desc_pointer_t;
  typedef logic [DescLevelWidth-1:0] desc_level_t;

  // Where a closed packet's header goes
  typedef struct packed {
    logic         void_packet;
    slot_t        addr;
    order_index_t entry;
  } closing_t;

  // Open packets, one per stream
  logic           [     NumStreams-1:0] open_q;
  logic           [     NumStreams-1:0] alloc_req_q;
  logic           [     NumStreams-1:0] granted_q;
  slot_t                                base_q           [     NumStreams];
  order_index_t                         entry_q          [     NumStreams];
  logic           [     CountWidth-1:0] count_q          [     NumStreams];
  logic           [  PositionWidth-1:0] position_q       [     NumStreams];
  logic           [      SizeWidth-1:0] beat_q           [     NumStreams];
  logic           [      SizeWidth-1:0] size_q           [     NumStreams];
  logic           [       AgeWidth-1:0] age_q            [     NumStreams];
  logic           [       OutWidth-1:0] assembly_q       [     NumStreams];

  // Finished beats waiting for the write port
  logic           [     NumStreams-1:0] hold_valid_q;
  slot_t                                hold_addr_q      [     NumStreams];
  logic           [       OutWidth-1:0] hold_data_q      [     NumStreams];

  // Closed packets waiting for their header
  logic           [     NumStreams-1:0] closing_valid_q;
  closing_t                             closing_q        [     NumStreams];

  logic           [     NumStreams-1:0] start;
  logic           [     NumStreams-1:0] take;
  logic           [     NumStreams-1:0] close;
  logic           [     NumStreams-1:0] abort;
  logic           [     NumStreams-1:0] cancel;
  logic           [     NumStreams-1:0] refused;
  logic           [     NumStreams-1:0] closed_over;
  logic           [     NumStreams-1:0] void_written;
  logic           [                2:0] drop_owed_q      [     NumStreams];

  // Allocation and packet order
  slot_t                                alloc_addr;
  slot_t                                read_addr;
  logic                                 space_empty;
  logic                                 alloc_any;
  stream_id_t                           alloc_stream;
  logic           [      SizeWidth-1:0] alloc_size;
  logic                                 alloc_fits;
  logic           [     NumStreams-1:0] alloc_grant;
  logic           [      SizeWidth-1:0] order_size_q     [     OrderDepth];
  logic           [     OrderDepth-1:0] order_done_q;
  logic           [     OrderDepth-1:0] order_void_q;
  order_pointer_t                       order_head_q;
  order_pointer_t                       order_tail_q;
  order_index_t                         order_head_index;
  order_index_t                         order_tail_index;
  logic                                 order_full;
  logic                                 order_pop;
  logic                                 desc_ready;
  logic           [DescriptorWidth-1:0] desc_data;
  logic           [DescriptorWidth-1:0] desc_next_data;
  logic           [DescriptorWidth-1:0] desc_mem_q       [DescriptorDepth];
  desc_pointer_t                        desc_wr_ptr_q;
  desc_pointer_t                        desc_rd_ptr_q;
  desc_pointer_t                        desc_rd_next;
  desc_level_t                          desc_level_q;

  // Write port
  stream_id_t                           pick_stream;
  logic                                 hold_any;
  stream_id_t                           hold_stream;
  logic           [     NumStreams-1:0] hold_grant;
  logic                                 write_valid_q;
  slot_t                                write_addr_q;
  logic           [       OutWidth-1:0] write_data_q;
  logic                                 write_header_q;
  logic                                 write_void_q;
  order_index_t                         write_entry_q;
  stream_id_t                           write_stream_q;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    logic                half;
    logic                beat_done;
    logic [OutWidth-1:0] shifted;

    // Decide from the stream's registers and this cycle's word. The parent
    // repeats the decision from the status outputs, because a path from an
    // input port to an output port would take both halves of the period.
    ebc_packetizer_decide #(
        .CountWidth(CountWidth)
    ) u_decide (
        .valid_i   (valid_i[s]),
        .first_i   (first_i[s]),
        .last_i    (last_i[s]),
        .enable_i  (enable_i),
        .ready_i   (init_done_o),
        .slot_i    (slot_i),
        .open_i    (open_q[s]),
        .granted_i (granted_q[s]),
        .count_i   (count_q[s]),
        .expected_i(expected_i[s]),
        .aged_i    (&age_q[s]),
        .refused_i (refused[s]),
        .start_o   (start[s]),
        .take_o    (take[s]),
        .close_o   (close[s]),
        .abort_o   (abort[s]),
        .cancel_o  (cancel[s])
    );

    assign open_o[s] = open_q[s];
    assign granted_o[s] = granted_q[s];
    assign count_o[s] = count_q[s];
    assign aged_o[s] = &age_q[s];
    assign refused_o[s] = refused[s];
    assign closing_valid_o[s] = closing_valid_q[s];

    // A packet that ends while the stream's previous header still waits has
    // no closing slot to go to. It is marked done and void in the order queue
    // at once, and the waiting header keeps its slot.
    assign closed_over[s] = (close[s] || abort[s]) && closing_valid_q[s] &&
        !(pick_valid_o && pick_stream == stream_id_t'(s));

    // Shift by the open packet's width, or by the new word's on a start
    assign half = HalfWords && (open_q[s] && !abort[s] && !cancel[s] ? half_open_i[s] : half_i[s]);

    // Shift the word in from the top
    assign shifted = half ? {half_word_i[s], assembly_q[s][OutWidth-1:WordBits/2]} :
        {word_i[s], assembly_q[s][OutWidth-1:WordBits]};
    assign beat_done = position_q[s] ==
        (half ? PositionWidth'(2 * WordsPerBeat - 1) : PositionWidth'(WordsPerBeat - 1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[s] <= 1'b0;
        alloc_req_q[s] <= 1'b0;
        granted_q[s] <= 1'b0;
        base_q[s] <= '0;
        entry_q[s] <= '0;
        count_q[s] <= '0;
        position_q[s] <= '0;
        beat_q[s] <= '0;
        size_q[s] <= '0;
        age_q[s] <= '0;
        hold_valid_q[s] <= 1'b0;
        hold_addr_q[s] <= '0;
        closing_valid_q[s] <= 1'b0;
        closing_q[s] <= '0;
      end else begin
        // Count slots while open
        if (open_q[s] && slot_i) begin
          age_q[s] <= age_q[s] + 1'b1;
        end

        // Take the allocation result
        if (alloc_grant[s]) begin
          alloc_req_q[s] <= 1'b0;
          if (alloc_fits) begin
            granted_q[s] <= 1'b1;
            base_q[s] <= alloc_addr;
            entry_q[s] <= order_tail_index;
          end else begin
            open_q[s] <= 1'b0;
          end
        end

        // Append a word
        if (take[s]) begin
          count_q[s] <= count_q[s] + 1'b1;
          if (beat_done) begin
            position_q[s] <= '0;
            beat_q[s] <= beat_q[s] + 1'b1;
          end else begin
            position_q[s] <= position_q[s] + 1'b1;
          end
        end

        // Close the packet
        if (close[s] || abort[s] || cancel[s]) begin
          open_q[s] <= 1'b0;
          granted_q[s] <= 1'b0;
        end

        // Withdraw the request of a dropped packet
        if (cancel[s]) begin
          alloc_req_q[s] <= 1'b0;
        end
        if ((close[s] || abort[s]) && !closed_over[s]) begin
          closing_valid_q[s] <= 1'b1;
          closing_q[s].void_packet <= abort[s] || count_q[s] != expected_i[s] - 1'b1;
          closing_q[s].addr <= base_q[s];
          closing_q[s].entry <= entry_q[s];
        end else if (pick_valid_o && pick_stream == stream_id_t'(s)) begin
          closing_valid_q[s] <= 1'b0;
        end

        // Open a packet and ask for space
        if (start[s]) begin
          open_q[s] <= 1'b1;
          alloc_req_q[s] <= 1'b1;
          granted_q[s] <= 1'b0;
          count_q[s] <= CountWidth'(1);
          position_q[s] <= PositionWidth'(1);
          beat_q[s] <= '0;
          size_q[s] <= size_i[s];
          age_q[s] <= '0;
        end

        // Park a finished beat
        if (take[s] && beat_done) begin
          hold_valid_q[s] <= 1'b1;
          hold_addr_q[s]  <= base_q[s] + slot_t'(1) + slot_t'(beat_q[s]);
        end else if (hold_grant[s]) begin
          hold_valid_q[s] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (take[s] || start[s]) begin
        assembly_q[s] <= shifted;
      end
      if (take[s] && beat_done) begin
        hold_data_q[s] <= shifted;
      end
    end

    // Pay out drops one per cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drop_owed_q[s] <= '0;
        drop_o[s] <= 1'b0;
      end else begin
        drop_owed_q[s] <= drop_owed_q[s] + 3'(refused[s] || cancel[s]) + 3'(void_written[s]) +
            3'(closed_over[s]) - 3'(drop_owed_q[s] != '0);
        drop_o[s] <= drop_owed_q[s] != '0;
      end
    end

    `EBC_ASSERT_NEVER(hold_overrun_a, take[s] && beat_done && hold_valid_q[s] && !hold_grant[s],
                      clk_i, rst_ni)
    `EBC_ASSERT_NEVER(beat_before_grant_a, take[s] && beat_done && !granted_q[s], clk_i, rst_ni)
    `EBC_ASSERT_NEVER(
        closing_overrun_a,
        closed_over[s] && (entry_q[s] == closing_q[s].entry || order_done_q[entry_q[s]]), clk_i,
        rst_ni)
    `EBC_ASSERT_NEVER(drop_owed_overflow_a, drop_owed_q[s] == 3'd7, clk_i, rst_ni)
    `EBC_ASSERT_NEVER(first_taken_a, take[s] && first_i[s], clk_i, rst_ni)
    `EBC_ASSERT_NEVER(cancel_after_beat_a, cancel[s] && beat_q[s] != '0, clk_i, rst_ni)
    `EBC_ASSERT_NEVER(request_without_packet_a, alloc_req_q[s] && !open_q[s], clk_i, rst_ni)
  end

  // Grant space to the first waiting stream
  ebc_first_set #(
      .Width(NumStreams)
  ) u_alloc_first (
      .bits_i (alloc_req_q),
      .any_o  (alloc_any),
      .index_o(alloc_stream)
  );

  // Take the size latched at the start, so that no input reaches the refusal output
  assign alloc_size = size_q[alloc_stream];
  assign order_full = order_tail_q - order_head_q == order_pointer_t'(OrderDepth);

  ebc_packetizer_space #(
      .SlotWidth(SlotWidth),
      .SizeWidth(SizeWidth),
      .FreeWidth(SlotWidth + 1)
  ) u_space (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .size_i      (alloc_size),
      .full_i      (order_full),
      .alloc_i     (alloc_any && alloc_fits),
      .free_i      (read_free_i),
      .fits_o      (alloc_fits),
      .alloc_addr_o(alloc_addr),
      .read_addr_o (read_addr),
      .empty_o     (space_empty)
  );

  always_comb begin
    alloc_grant = '0;
    refused = '0;
    if (alloc_any) begin
      alloc_grant[alloc_stream] = 1'b1;
      refused[alloc_stream] = !alloc_fits;
    end
  end

  // Keep packets in the order their space was given
  assign order_head_index = order_head_q[OrderIndexWidth-1:0];
  assign order_tail_index = order_tail_q[OrderIndexWidth-1:0];
  assign order_pop = order_head_q != order_tail_q && order_done_q[order_head_index] && desc_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q <= '0;
      order_tail_q <= '0;
      order_done_q <= '0;
      order_void_q <= '0;
      for (int unsigned entry = 0; entry < OrderDepth; entry++) begin
        order_size_q[entry] <= '0;
      end
    end else begin
      if (alloc_any && alloc_fits) begin
        order_tail_q <= order_tail_q + 1'b1;
        order_size_q[order_tail_index] <= alloc_size;
        order_done_q[order_tail_index] <= 1'b0;
      end
      if (write_valid_q && write_header_q) begin
        order_done_q[write_entry_q] <= 1'b1;
        order_void_q[write_entry_q] <= write_void_q;
      end

      // Mark packets closed over a waiting header, on entries apart from the header's
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (closed_over[stream]) begin
          order_done_q[entry_q[stream]] <= 1'b1;
          order_void_q[entry_q[stream]] <= 1'b1;
        end
      end

      // A packet dropped in the cycle of its grant leaves its space as a void entry
      if (alloc_any && alloc_fits && cancel[alloc_stream]) begin
        order_done_q[order_tail_index] <= 1'b1;
        order_void_q[order_tail_index] <= 1'b1;
      end
      if (order_pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  // Offer the first closed packet whose beats are all written for its header
  ebc_first_set #(
      .Width(NumStreams)
  ) u_pick_first (
      .bits_i (closing_valid_q & ~hold_valid_q),
      .any_o  (pick_valid_o),
      .index_o(pick_stream)
  );

  assign pick_stream_o = pick_stream;
  assign pick_void_o   = closing_q[pick_stream].void_packet;
  assign pick_addr_o   = closing_q[pick_stream].addr;
  assign pick_entry_o  = closing_q[pick_stream].entry;

  // Headers go first, then the first parked beat
  ebc_first_set #(
      .Width(NumStreams)
  ) u_hold_first (
      .bits_i (hold_valid_q),
      .any_o  (hold_any),
      .index_o(hold_stream)
  );

  always_comb begin
    hold_grant = '0;
    if (hold_any && !header_valid_i) begin
      hold_grant[hold_stream] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q  <= 1'b0;
      write_addr_q   <= '0;
      write_header_q <= 1'b0;
      write_void_q   <= 1'b0;
      write_entry_q  <= '0;
      write_stream_q <= '0;
    end else begin
      write_valid_q  <= header_valid_i || hold_any;
      write_header_q <= header_valid_i;
      write_void_q   <= header_void_i;
      write_entry_q  <= header_entry_i;
      write_stream_q <= header_stream_i;
      write_addr_q   <= header_valid_i ? header_addr_i : hold_addr_q[hold_stream];
    end
  end

  always_ff @(posedge clk_i) begin
    write_data_q <= header_valid_i ? header_word_i : hold_data_q[hold_stream];
  end

  always_comb begin
    void_written = '0;
    if (write_valid_q && write_header_q && write_void_q) begin
      void_written[write_stream_q] = 1'b1;
    end
  end

  ebc_ram_1r1w #(
      .DataWidth(OutWidth),
      .Depth    (1 << SlotWidth),
      .Group    (RamOutFifo)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inject_i   (inject_i),
      .init_done_o(init_done_o),
      .wr_en_i    (write_valid_q),
      .wr_addr_i  (write_addr_q),
      .wr_data_i  (write_data_q),
      .rd_en_i    (read_en_i),
      .rd_addr_i  (read_addr),
      .rd_valid_o (read_valid_o),
      .rd_data_o  (read_data_o),
      .err_o      (ecc_o)
  );

  // Keep finished packets in output order, with the one behind the head in view
  function automatic desc_pointer_t desc_step(desc_pointer_t pointer);
    return (32'(pointer) == DescriptorDepth - 1) ? '0 : pointer + 1'b1;
  endfunction

  assign desc_ready = desc_level_q != desc_level_t'(DescriptorDepth);
  assign desc_rd_next = desc_step(desc_rd_ptr_q);
  assign desc_data = desc_mem_q[desc_rd_ptr_q];
  assign desc_next_data = desc_mem_q[desc_rd_next];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_wr_ptr_q <= '0;
      desc_rd_ptr_q <= '0;
      desc_level_q  <= '0;
    end else begin
      if (order_pop) begin
        desc_wr_ptr_q <= desc_step(desc_wr_ptr_q);
      end
      if (desc_pop_i) begin
        desc_rd_ptr_q <= desc_rd_next;
      end
      desc_level_q <= desc_level_q + desc_level_t'(order_pop) - desc_level_t'(desc_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_pop) begin
      desc_mem_q[desc_wr_ptr_q] <= {order_void_q[order_head_index], order_size_q[order_head_index]};
    end
  end

  assign desc_valid_o = desc_level_q != '0;
  assign desc_void_o = desc_data[SizeWidth];
  assign desc_size_o = desc_data[SizeWidth-1:0];

  // Offer the entry behind the head, for a pick while the head's pop is under way
  assign desc_next_valid_o = desc_level_q > desc_level_t'(1);
  assign desc_next_void_o = desc_next_data[SizeWidth];

  logic unused_next_size;
  assign unused_next_size = ^desc_next_data[SizeWidth-1:0];

  `EBC_ASSERT_INIT(descriptors_are_flops_a, DescriptorWidth * DescriptorDepth <= 4096)
  `EBC_ASSERT_NEVER(descriptor_pop_empty_a, desc_pop_i && desc_level_q == '0, clk_i, rst_ni)
  `EBC_ASSERT(descriptor_level_bound_a, desc_level_q <= desc_level_t'(DescriptorDepth), clk_i,
              rst_ni)

  `EBC_ASSERT_INIT(order_depth_pow2_a, (1 << OrderIndexWidth) == OrderDepth)
  `EBC_ASSERT_INIT(words_fill_beat_a, WordsPerBeat * WordBits == OutWidth)
  `EBC_ASSERT(read_behind_alloc_a, !space_empty || !read_en_i, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(descriptor_overflow_a,
                    order_head_q != order_tail_q && order_done_q[order_head_index] && !desc_ready,
                    clk_i, rst_ni)
  `EBC_ASSERT_NEVER(write_before_init_a, !init_done_o && write_valid_q, clk_i, rst_ni)

  // Packet order and wholeness of the formal harness, checked in simulation
`ifndef SYNTHESIS
  logic        [OrderDepth-1:0] shadow_closed_q;
  logic        [OrderDepth-1:0] shadow_void_q;
  int unsigned                  shadow_words_q  [NumStreams];

  // Record each packet's end against its place in the order
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_closed_q <= '0;
      shadow_void_q   <= '0;
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        shadow_words_q[stream] <= 0;
      end
    end else begin
      if (alloc_any && alloc_fits) begin
        shadow_closed_q[order_tail_index] <= 1'b0;
      end
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (start[stream]) begin
          shadow_words_q[stream] <= 1;
        end else if (take[stream]) begin
          shadow_words_q[stream] <= shadow_words_q[stream] + 1;
        end
        if (abort[stream] || close[stream]) begin
          shadow_closed_q[entry_q[stream]] <= 1'b1;
          shadow_void_q[entry_q[stream]] <= abort[stream] || closed_over[stream] ||
              shadow_words_q[stream] + 1 != int'(expected_i[stream]);
        end
        if (cancel[stream] && alloc_grant[stream] && alloc_fits) begin
          shadow_closed_q[order_tail_index] <= 1'b1;
          shadow_void_q[order_tail_index]   <= 1'b1;
        end
      end
    end
  end
`endif

  `EBC_ASSERT_NEVER(descriptor_unclosed_a, order_pop && !shadow_closed_q[order_head_index], clk_i,
                    rst_ni)
  `EBC_ASSERT_NEVER(descriptor_void_a,
                    order_pop && order_void_q[order_head_index] != shadow_void_q[order_head_index],
                    clk_i, rst_ni)

endmodule
