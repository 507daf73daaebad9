// Spectrometer region of the output FIFO

module ebc_packetizer_spectrum #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned SlotWidth  = 9,
    parameter int unsigned SizeWidth  = 6
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  enable_i,
    input  logic                                  slot_i,
    input  logic                 [          15:0] node_id_i,
    input  logic                 [NumStreams-1:0] spec_valid_i,
    input  ebc_pkg::spec_out_t   [NumStreams-1:0] spec_i,
    input  ebc_pkg::ecc_inject_t                  inject_i,
    output logic                                  init_done_o,
    output ebc_pkg::ecc_event_t                   ecc_o,
    output logic                                  desc_valid_o,
    input  logic                                  desc_pop_i,
    output logic                                  desc_void_o,
    output logic                 [ SizeWidth-1:0] desc_size_o,
    input  logic                                  read_en_i,
    input  logic                 [   SizeWidth:0] read_free_i,
    output logic                                  read_valid_o,
    output logic                 [         511:0] read_data_o,
    output logic                 [NumStreams-1:0] drop_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned Beats = 1 << SlotWidth;
  localparam int unsigned PointerWidth = SlotWidth + 1;
  localparam int unsigned StreamWidth = NumStreams > 1 ? $clog2(NumStreams) : 1;
  localparam int unsigned OrderDepth = 2 * NumStreams;
  localparam int unsigned OrderIndexWidth = OrderDepth > 1 ? $clog2(OrderDepth) : 1;
  localparam int unsigned ShortBeats = SpecBeatsFull / 2;
  localparam int unsigned DescriptorDepth = 1 << $clog2(Beats / (ShortBeats + 1) + 1);
  localparam int unsigned DescriptorWidth = SizeWidth + 1;
  localparam int unsigned CountWidth9 = $clog2(ChunkChannels + 1);
  localparam int unsigned PositionWidth = $clog2(SpecWordsPerBeat);
  localparam int unsigned AgeWidth = 10;
  localparam logic [SizeWidth-1:0] SizeFull = SizeWidth'(SpecBeatsFull + 1);
  localparam logic [SizeWidth-1:0] SizeShort = SizeWidth'(ShortBeats + 1);

  typedef logic [StreamWidth-1:0] stream_id_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [OrderIndexWidth-1:0] order_index_t;
  typedef logic [OrderIndexWidth:0] order_pointer_t;

  // A closed packet waiting for its header
  typedef struct packed {
    logic         void_packet;
    slot_t        addr;
    order_index_t entry;
    spec_hdr_t    header;
  } closing_t;

  // Open packets, one per stream
  logic           [               NumStreams-1:0] open_q;
  logic           [               NumStreams-1:0] alloc_req_q;
  logic           [               NumStreams-1:0] granted_q;
  slot_t                                          base_q           [NumStreams];
  order_index_t                                   entry_q          [NumStreams];
  spec_hdr_t                                      header_q         [NumStreams];
  logic           [              CountWidth9-1:0] count_q          [NumStreams];
  logic           [            PositionWidth-1:0] position_q       [NumStreams];
  logic           [                SizeWidth-1:0] beat_q           [NumStreams];
  logic           [                 AgeWidth-1:0] age_q            [NumStreams];
  logic           [                 OutWidth-1:0] assembly_q       [NumStreams];

  logic           [               NumStreams-1:0] hold_valid_q;
  slot_t                                          hold_addr_q      [NumStreams];
  logic           [                 OutWidth-1:0] hold_data_q      [NumStreams];
  logic           [               NumStreams-1:0] closing_valid_q;
  closing_t                                       closing_q        [NumStreams];

  logic           [               NumStreams-1:0] refused;
  logic           [               NumStreams-1:0] void_written;
  logic           [                          2:0] drop_owed_q      [NumStreams];

  // Allocation and packet order
  pointer_t                                       alloc_ptr_q;
  pointer_t                                       read_ptr_q;
  pointer_t                                       used;
  logic                                           alloc_any;
  stream_id_t                                     alloc_stream;
  logic           [                SizeWidth-1:0] alloc_size;
  logic                                           alloc_fits;
  logic           [               NumStreams-1:0] alloc_grant;
  logic           [                SizeWidth-1:0] order_size_q     [OrderDepth];
  logic           [               OrderDepth-1:0] order_done_q;
  logic           [               OrderDepth-1:0] order_void_q;
  order_pointer_t                                 order_head_q;
  order_pointer_t                                 order_tail_q;
  order_index_t                                   order_head_index;
  order_index_t                                   order_tail_index;
  logic                                           order_full;
  logic                                           order_pop;
  logic                                           desc_ready;
  logic           [          DescriptorWidth-1:0] desc_data;
  logic           [$clog2(DescriptorDepth+1)-1:0] desc_level;

  // Write port
  logic                                           header_any;
  stream_id_t                                     header_stream;
  out_hdr_t                                       header_word;
  logic                                           hold_any;
  stream_id_t                                     hold_stream;
  logic           [               NumStreams-1:0] hold_grant;
  logic                                           write_valid_q;
  slot_t                                          write_addr_q;
  logic           [                 OutWidth-1:0] write_data_q;
  logic                                           write_header_q;
  logic                                           write_void_q;
  order_index_t                                   write_entry_q;
  stream_id_t                                     write_stream_q;

  assign used = alloc_ptr_q - read_ptr_q;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    spec_out_t                    value;
    logic                         short_packet;
    logic      [ CountWidth9-1:0] expected;
    logic                         start;
    logic                         take;
    logic                         abort;
    logic                         close;
    logic                         beat_done;
    logic      [SpecWordBits-1:0] bits;
    logic      [    OutWidth-1:0] shifted;

    assign value = spec_i[s];
    assign short_packet = header_q[s].log2n == log2n_t'(Log2NMin);
    assign expected = short_packet ? CountWidth9'(ChunkChannels / 2) : CountWidth9'(ChunkChannels);

    // Shift the word in from the top
    assign bits = SpecWordBits'(value.word);
    assign shifted = {bits, assembly_q[s][OutWidth-1:SpecWordBits]};
    assign beat_done = position_q[s] == PositionWidth'(SpecWordsPerBeat - 1);

    // Close a broken packet as void on the next first word, an overrun or old age
    assign abort = open_q[s] && granted_q[s] &&
        ((spec_valid_i[s] && (value.chunk_first || count_q[s] == expected)) ||
         (slot_i && &age_q[s]));
    assign take = spec_valid_i[s] && open_q[s] && !abort && !refused[s];
    assign close = take && granted_q[s] && value.chunk_last;
    assign start = spec_valid_i[s] && value.chunk_first && enable_i && init_done_o &&
        (!open_q[s] || abort);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[s] <= 1'b0;
        alloc_req_q[s] <= 1'b0;
        granted_q[s] <= 1'b0;
        base_q[s] <= '0;
        entry_q[s] <= '0;
        header_q[s] <= '0;
        count_q[s] <= '0;
        position_q[s] <= '0;
        beat_q[s] <= '0;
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
            base_q[s] <= alloc_ptr_q[SlotWidth-1:0];
            entry_q[s] <= order_tail_index;
          end else begin
            open_q[s] <= 1'b0;
          end
        end

        // Append a word, an incomplete one sets the RAM error flag
        if (take) begin
          count_q[s] <= count_q[s] + 1'b1;
          header_q[s].flags[SpecFlagRamError] <= header_q[s].flags[SpecFlagRamError] ||
              value.word.incomplete;
          if (beat_done) begin
            position_q[s] <= '0;
            beat_q[s] <= beat_q[s] + 1'b1;
          end else begin
            position_q[s] <= position_q[s] + 1'b1;
          end
        end

        // Close the packet
        if (close || abort) begin
          open_q[s] <= 1'b0;
          granted_q[s] <= 1'b0;
          closing_valid_q[s] <= 1'b1;
          closing_q[s].void_packet <= abort || count_q[s] != expected - 1'b1;
          closing_q[s].addr <= base_q[s];
          closing_q[s].entry <= entry_q[s];
          closing_q[s].header <= header_q[s];
          closing_q[s].header.flags[SpecFlagRamError] <= header_q[s].flags[SpecFlagRamError] ||
              (close && value.word.incomplete);
        end else if (header_any && header_stream == stream_id_t'(s)) begin
          closing_valid_q[s] <= 1'b0;
        end

        // Open a packet and ask for space
        if (start) begin
          open_q[s] <= 1'b1;
          alloc_req_q[s] <= 1'b1;
          granted_q[s] <= 1'b0;
          header_q[s] <= value.header;
          header_q[s].flags[SpecFlagRamError] <= value.header.flags[SpecFlagRamError] ||
              value.word.incomplete;
          count_q[s] <= CountWidth9'(1);
          position_q[s] <= PositionWidth'(1);
          beat_q[s] <= '0;
          age_q[s] <= '0;
        end

        // Park a finished beat
        if (take && beat_done) begin
          hold_valid_q[s] <= 1'b1;
          hold_addr_q[s]  <= base_q[s] + slot_t'(1) + slot_t'(beat_q[s]);
        end else if (hold_grant[s]) begin
          hold_valid_q[s] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (take || start) begin
        assembly_q[s] <= shifted;
      end
      if (take && beat_done) begin
        hold_data_q[s] <= shifted;
      end
    end

    // Pay out drops one per cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drop_owed_q[s] <= '0;
        drop_o[s] <= 1'b0;
      end else begin
        drop_owed_q[s] <= drop_owed_q[s] + 3'(refused[s]) + 3'(void_written[s]) -
            3'(drop_owed_q[s] != '0);
        drop_o[s] <= drop_owed_q[s] != '0;
      end
    end

    `EBC_ASSERT_NEVER(hold_overrun_a, take && beat_done && hold_valid_q[s] && !hold_grant[s], clk_i,
                      rst_ni)
    `EBC_ASSERT_NEVER(beat_before_grant_a, take && beat_done && !granted_q[s], clk_i, rst_ni)
    `EBC_ASSERT_NEVER(
        closing_overrun_a,
        (close || abort) && closing_valid_q[s] && !(header_any && header_stream == stream_id_t'(s)),
        clk_i, rst_ni)
    `EBC_ASSERT_NEVER(drop_owed_overflow_a, drop_owed_q[s] == 3'd7, clk_i, rst_ni)
  end

  // Grant space to the first waiting stream
  always_comb begin
    alloc_any = 1'b0;
    alloc_stream = '0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (alloc_req_q[s]) begin
        alloc_any = 1'b1;
        alloc_stream = stream_id_t'(s);
      end
    end
  end

  assign alloc_size = header_q[alloc_stream].log2n == log2n_t'(Log2NMin) ? SizeShort : SizeFull;
  assign order_full = order_tail_q - order_head_q == order_pointer_t'(OrderDepth);
  assign alloc_fits = !order_full && (pointer_t'(Beats) - used) >= pointer_t'(alloc_size);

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
      alloc_ptr_q  <= '0;
      read_ptr_q   <= '0;
      order_head_q <= '0;
      order_tail_q <= '0;
      order_done_q <= '0;
      order_void_q <= '0;
      for (int unsigned entry = 0; entry < OrderDepth; entry++) begin
        order_size_q[entry] <= '0;
      end
    end else begin
      if (alloc_any && alloc_fits) begin
        alloc_ptr_q <= alloc_ptr_q + pointer_t'(alloc_size);
        order_tail_q <= order_tail_q + 1'b1;
        order_size_q[order_tail_index] <= alloc_size;
        order_done_q[order_tail_index] <= 1'b0;
      end
      if (write_valid_q && write_header_q) begin
        order_done_q[write_entry_q] <= 1'b1;
        order_void_q[write_entry_q] <= write_void_q;
      end
      if (order_pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
      read_ptr_q <= read_ptr_q + pointer_t'(read_free_i);
    end
  end

  // Write the header of the first closed packet whose beats are all written
  always_comb begin
    header_any = 1'b0;
    header_stream = '0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (closing_valid_q[s] && !hold_valid_q[s]) begin
        header_any = 1'b1;
        header_stream = stream_id_t'(s);
      end
    end
  end

  // Frames left out go in bits 223:208, above the stream epoch of a beam header
  always_comb begin
    spec_hdr_t fields;
    fields = closing_q[header_stream].header;
    header_word = '0;
    header_word.kind = PktSpectrum;
    header_word.stream = 8'(header_stream);
    header_word.log2n = 8'(fields.log2n);
    header_word.timestamp = fields.timestamp;
    header_word.epoch = fields.epoch;
    header_word.node = node_id_i;
    header_word.chunk = 8'(fields.chunk);
    header_word.flags = fields.flags;
    header_word.payload_beats = fields.log2n == log2n_t'(Log2NMin) ? 8'(ShortBeats) :
        8'(SpecBeatsFull);
    header_word.frames = 32'(fields.frames);
    header_word.reserved[31:16] = fields.left_out;
  end

  // Headers go first, then the first parked beat
  always_comb begin
    hold_any = 1'b0;
    hold_stream = '0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (hold_valid_q[s]) begin
        hold_any = 1'b1;
        hold_stream = stream_id_t'(s);
      end
    end
    hold_grant = '0;
    if (hold_any && !header_any) begin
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
      write_valid_q  <= header_any || hold_any;
      write_header_q <= header_any;
      write_void_q   <= closing_q[header_stream].void_packet;
      write_entry_q  <= closing_q[header_stream].entry;
      write_stream_q <= header_stream;
      write_addr_q   <= header_any ? closing_q[header_stream].addr : hold_addr_q[hold_stream];
    end
  end

  always_ff @(posedge clk_i) begin
    write_data_q <= header_any ? header_word : hold_data_q[hold_stream];
  end

  always_comb begin
    void_written = '0;
    if (write_valid_q && write_header_q && write_void_q) begin
      void_written[write_stream_q] = 1'b1;
    end
  end

  ebc_ram_1r1w #(
      .DataWidth(OutWidth),
      .Depth    (Beats),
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
      .rd_addr_i  (read_ptr_q[SlotWidth-1:0]),
      .rd_valid_o (read_valid_o),
      .rd_data_o  (read_data_o),
      .err_o      (ecc_o)
  );

  // Finished packets in output order
  ebc_fifo_sync #(
      .Width(DescriptorWidth),
      .Depth(DescriptorDepth)
  ) u_descriptors (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (1'b0),
      .wr_valid_i(order_pop),
      .wr_ready_o(desc_ready),
      .wr_data_i ({order_void_q[order_head_index], order_size_q[order_head_index]}),
      .rd_valid_o(desc_valid_o),
      .rd_ready_i(desc_pop_i),
      .rd_data_o (desc_data),
      .level_o   (desc_level)
  );

  assign desc_void_o = desc_data[SizeWidth];
  assign desc_size_o = desc_data[SizeWidth-1:0];

  logic unused_level;
  assign unused_level = ^desc_level;

  `EBC_ASSERT_INIT(order_depth_pow2_a, (1 << OrderIndexWidth) == OrderDepth)
  `EBC_ASSERT_INIT(size_fits_a, SpecBeatsFull + 1 < (1 << SizeWidth))
  `EBC_ASSERT(occupancy_bound_a, used <= pointer_t'(Beats), clk_i, rst_ni)
  `EBC_ASSERT_NEVER(descriptor_overflow_a,
                    order_head_q != order_tail_q && order_done_q[order_head_index] && !desc_ready,
                    clk_i, rst_ni)
  `EBC_ASSERT_NEVER(write_before_init_a, !init_done_o && write_valid_q, clk_i, rst_ni)

endmodule
