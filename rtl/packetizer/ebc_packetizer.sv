// Output packetizer

module ebc_packetizer #(
    parameter int unsigned NumStreams         = 4,
    parameter int unsigned MaxLog2N           = 13,
    parameter bit          SpectrometerEnable = 1'b1
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  ebc_pkg::timebase_t                           time_i,
    input  logic                 [                 15:0] node_id_i,
    input  logic                 [       NumStreams-1:0] chan_valid_i,
    input  ebc_pkg::chan_t       [       NumStreams-1:0] chan_i,
    input  ebc_pkg::tail_flit_t  [ebc_pkg::NumLinks-1:0] tail_i,
    input  logic                 [       NumStreams-1:0] spec_valid_i,
    input  ebc_pkg::spec_out_t   [       NumStreams-1:0] spec_i,
    output logic                                         m_axis_tvalid_o,
    input  logic                                         m_axis_tready_i,
    output logic                 [                511:0] m_axis_tdata_o,
    output logic                                         m_axis_tlast_o,
    input  ebc_pkg::ecc_inject_t                         inject_i,
    output logic                                         init_done_o,
    output ebc_pkg::ecc_event_t                          ecc_o,
    output logic                 [       NumStreams-1:0] drop_o,
    output logic                 [ebc_pkg::NumLinks-1:0] beam_drop_o,
    output logic                 [       NumStreams-1:0] spec_drop_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned MaxLength = 1 << MaxLog2N;
  localparam int unsigned StreamWidth = NumStreams > 1 ? $clog2(NumStreams) : 1;
  localparam int unsigned SlotWidth = $clog2(OutFifoBeats);
  localparam int unsigned PointerWidth = SlotWidth + 1;
  localparam int unsigned SizeWidth = 4;
  localparam int unsigned QueueDepth = 2 * NumStreams;
  localparam int unsigned QueueIndexWidth = $clog2(QueueDepth);
  localparam int unsigned QueuePointerWidth = QueueIndexWidth + 1;
  localparam int unsigned DescriptorDepth = OutFifoBeats / (AntennaBeatsC4 + 1);
  localparam int unsigned DescriptorWidth = SizeWidth + 1;
  localparam int unsigned StageDepth = 6;
  localparam int unsigned StageWidth = OutWidth + 1;
  localparam int unsigned StageLevelWidth = $clog2(StageDepth + 1);
  localparam int unsigned CountWidth9 = $clog2(ChunkChannels + 1);
  localparam int unsigned AgeWidth = 10;
  localparam int unsigned ChunkShift = $clog2(ChunkSamples);
  localparam int unsigned SpecSlotWidth = $clog2(128 * NumStreams);
  localparam int unsigned ReadSizeWidth = 6;

  // The header timestamp is rebuilt from T just after the chunk's last
  // channel, which arrives about InputLatency + 512 samples after the chunk's
  // count. The reference sits CountMargin above that estimate.
  localparam int unsigned InputLatency = ResamplerLatency + 2 * MaxLength;
  localparam int unsigned CountMargin = 4096;
  localparam count_t RefOffset = count_t'(CountMargin) - count_t'(InputLatency) - count_t'(ChunkSamples);

  localparam logic [SizeWidth-1:0] SizeC8 = SizeWidth'(AntennaBeatsC8 + 1);
  localparam logic [SizeWidth-1:0] SizeC4 = SizeWidth'(AntennaBeatsC4 + 1);
  localparam logic [SizeWidth-1:0] LastBeat = SizeWidth'(1);

  typedef logic [StreamWidth-1:0] stream_id_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [QueueIndexWidth-1:0] queue_index_t;
  typedef logic [QueuePointerWidth-1:0] queue_pointer_t;

  // Header fields of a closed packet
  typedef struct packed {
    logic         void_packet;
    slot_t        addr;
    queue_index_t entry;
    out_fmt_e     fmt;
    log2n_t       log2n;
    logic [15:0]  epoch;
    index_t       chunk_index;
    frame_flags_t flags;
  } closing_t;

  // Open packets, one per stream
  logic           [               NumStreams-1:0] open_q;
  logic           [               NumStreams-1:0] alloc_req_q;
  logic           [               NumStreams-1:0] granted_q;
  slot_t                                          base_q              [NumStreams];
  queue_index_t                                   entry_q             [NumStreams];
  out_fmt_e                                       fmt_q               [NumStreams];
  log2n_t                                         log2n_q             [NumStreams];
  logic           [                         15:0] epoch_q             [NumStreams];
  index_t                                         chunk_q             [NumStreams];
  frame_flags_t                                   flags_q             [NumStreams];
  logic           [              CountWidth9-1:0] count_q             [NumStreams];
  logic           [                          5:0] position_q          [NumStreams];
  logic           [                          3:0] beat_q              [NumStreams];
  logic           [                 AgeWidth-1:0] age_q               [NumStreams];
  logic           [                 OutWidth-1:0] assembly_q          [NumStreams];

  // Finished beats waiting for the write port
  logic           [               NumStreams-1:0] hold_valid_q;
  slot_t                                          hold_addr_q         [NumStreams];
  logic           [                 OutWidth-1:0] hold_data_q         [NumStreams];

  // Closed packets waiting for their header
  logic           [               NumStreams-1:0] closing_valid_q;
  closing_t                                       closing_q           [NumStreams];

  logic           [               NumStreams-1:0] refused;
  logic           [               NumStreams-1:0] void_written;
  logic           [                          2:0] drop_owed_q         [NumStreams];

  // Allocation
  logic                                           ram_init_done;
  pointer_t                                       alloc_ptr_q;
  pointer_t                                       read_ptr_q;
  pointer_t                                       used;
  logic           [                SizeWidth-1:0] alloc_size;
  logic                                           alloc_any;
  stream_id_t                                     alloc_stream;
  logic                                           alloc_fits;
  logic           [               NumStreams-1:0] alloc_grant;

  // Packet order
  logic           [                SizeWidth-1:0] queue_size_q        [QueueDepth];
  logic           [               QueueDepth-1:0] queue_done_q;
  logic           [               QueueDepth-1:0] queue_void_q;
  queue_pointer_t                                 queue_head_q;
  queue_pointer_t                                 queue_tail_q;
  logic                                           queue_full;
  queue_index_t                                   queue_head_index;
  queue_index_t                                   queue_tail_index;
  logic                                           queue_pop;

  // Header pipeline
  count_t                                         ref_q;
  logic                                           header_any;
  stream_id_t                                     header_stream;
  logic                                           header1_valid_q;
  stream_id_t                                     header1_stream_q;
  closing_t                                       header1_q;
  count_t                                         header1_ref_q;
  index_t                                         header1_back_q;
  logic                                           header2_valid_q;
  stream_id_t                                     header2_stream_q;
  closing_t                                       header2_q;
  count_t                                         header2_timestamp_q;
  out_hdr_t                                       header_word;
  logic           [                          3:0] chunk_mask;

  // Write port
  logic                                           hold_any;
  stream_id_t                                     hold_stream;
  logic           [               NumStreams-1:0] hold_grant;
  logic                                           write_valid_q;
  slot_t                                          write_addr_q;
  logic           [                 OutWidth-1:0] write_data_q;
  logic                                           write_header_q;
  logic                                           write_void_q;
  queue_index_t                                   write_entry_q;
  stream_id_t                                     write_stream_q;

  // Read side
  logic                                           descriptor_push;
  logic                                           descriptor_ready;
  logic                                           descriptor_valid;
  logic                                           descriptor_pop;
  logic           [          DescriptorWidth-1:0] descriptor;
  logic                                           read_active_q;
  logic           [            ReadSizeWidth-1:0] read_left_q;
  logic                                           read_issue;
  logic           [                SizeWidth-1:0] skip_size;
  logic                                           read_last;
  logic           [                          1:0] tag_valid_q;
  logic           [                          1:0] tag_last_q;
  logic                                           ram_rd_valid;
  logic           [                 OutWidth-1:0] ram_rd_data;
  logic                                           stage_ready;
  logic           [               StageWidth-1:0] stage_head;
  logic           [          StageLevelWidth-1:0] stage_level;
  logic           [            StageLevelWidth:0] stage_claimed;
  logic                                           stage_write_ready;

  // Beam region
  logic                                           beam_init_done;
  ecc_event_t                                     beam_ecc;
  ecc_event_t                                     antenna_ecc;
  logic                                           beam_read_valid;
  logic           [                 OutWidth-1:0] beam_read_data;
  logic           [                          1:0] tag_beam_q;
  logic                                           beam_desc_valid;
  logic                                           beam_desc_pop;
  logic                                           beam_desc_void;
  logic                                           beam_desc_zero;
  logic           [                SizeWidth-1:0] beam_desc_size;
  logic           [                  SizeWidth:0] beam_free;
  logic                                           read_beam_q;
  logic           [                 OutWidth-1:0] stage_data;
  logic                                           last_beam_q;
  logic                                           pick_beam;
  logic                                           pick_any;
  logic                                           pick_void;
  logic           [            ReadSizeWidth-1:0] pick_size;
  logic                                           other_valid;
  logic                                           pick_window;
  logic                                           pick_spec;
  logic                                           last_spec_q;
  logic                                           read_spec_q;
  logic           [                          1:0] tag_spec_q;
  logic                                           spec_init_done;
  ecc_event_t                                     spec_ecc;
  logic                                           spec_desc_valid;
  logic                                           spec_desc_pop;
  logic                                           spec_desc_void;
  logic           [            ReadSizeWidth-1:0] spec_desc_size;
  logic           [              ReadSizeWidth:0] spec_free;
  logic                                           spec_read_valid;
  logic           [                 OutWidth-1:0] spec_read_data;
  logic                                           read_zero_q;
  logic                                           read_first_q;
  logic                                           read_blank;
  logic           [                          1:0] tag_zero_q;
  logic           [$clog2(DescriptorDepth+1)-1:0] descriptor_level;

  assign used = alloc_ptr_q - read_ptr_q;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    chan_t                   channel;
    out_fmt_e                fmt;
    logic                    start;
    logic                    take;
    logic                    abort;
    logic                    close;
    logic                    beat_done;
    logic     [OutWidth-1:0] shifted;

    assign channel = chan_i[s];
    logic unused_channel;
    assign unused_channel = ^{channel.channel, channel.saturated};
    assign fmt = open_q[s] && !abort ? fmt_q[s] : channel.fmt;

    // Shift the channel in from the top
    assign shifted = fmt == FmtC8 ? {channel.c8, assembly_q[s][OutWidth-1:16]} :
        {channel.c4, assembly_q[s][OutWidth-1:8]};
    assign beat_done = position_q[s] == (fmt == FmtC8 ? 6'd31 : 6'd63);

    // Close a broken packet as void when the next chunk starts, when it
    // overruns or when it outlives two chunk periods
    assign abort = open_q[s] && granted_q[s] &&
        ((chan_valid_i[s] && (channel.chunk_first || 32'(count_q[s]) == ChunkChannels)) ||
         (time_i.slot && &age_q[s]));
    assign take = chan_valid_i[s] && open_q[s] && !abort && !refused[s];
    assign close = take && granted_q[s] && channel.chunk_last;
    assign start = chan_valid_i[s] && channel.chunk_first && ram_init_done && (!open_q[s] || abort);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[s] <= 1'b0;
        alloc_req_q[s] <= 1'b0;
        granted_q[s] <= 1'b0;
        base_q[s] <= '0;
        entry_q[s] <= '0;
        fmt_q[s] <= FmtC8;
        log2n_q[s] <= '0;
        epoch_q[s] <= '0;
        chunk_q[s] <= '0;
        flags_q[s] <= '0;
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
        if (open_q[s] && time_i.slot) begin
          age_q[s] <= age_q[s] + 1'b1;
        end

        // Take the allocation result
        if (alloc_grant[s]) begin
          alloc_req_q[s] <= 1'b0;
          if (alloc_fits) begin
            granted_q[s] <= 1'b1;
            base_q[s] <= alloc_ptr_q[SlotWidth-1:0];
            entry_q[s] <= queue_tail_index;
          end else begin
            open_q[s] <= 1'b0;
          end
        end

        // Append a channel
        if (take) begin
          count_q[s] <= count_q[s] + 1'b1;
          flags_q[s] <= flags_q[s] | channel.flags;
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
          closing_q[s].void_packet <= abort || 32'(count_q[s]) != ChunkChannels - 1;
          closing_q[s].addr <= base_q[s];
          closing_q[s].entry <= entry_q[s];
          closing_q[s].fmt <= fmt_q[s];
          closing_q[s].log2n <= log2n_q[s];
          closing_q[s].epoch <= epoch_q[s];
          closing_q[s].chunk_index <= chunk_q[s];
          closing_q[s].flags <= flags_q[s] | (close ? channel.flags : frame_flags_t'('0));
        end else if (header_any && header_stream == stream_id_t'(s)) begin
          closing_valid_q[s] <= 1'b0;
        end

        // Open a packet and ask for space
        if (start) begin
          open_q[s] <= 1'b1;
          alloc_req_q[s] <= 1'b1;
          granted_q[s] <= 1'b0;
          fmt_q[s] <= channel.fmt;
          log2n_q[s] <= channel.log2n;
          epoch_q[s] <= channel.epoch;
          chunk_q[s] <= channel.chunk_index;
          flags_q[s] <= channel.flags;
          count_q[s] <= CountWidth9'(1);
          position_q[s] <= 6'd1;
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

  assign alloc_size = fmt_q[alloc_stream] == FmtC8 ? SizeC8 : SizeC4;
  assign queue_full = queue_tail_q - queue_head_q == queue_pointer_t'(QueueDepth);
  assign alloc_fits = !queue_full && (pointer_t'(OutFifoBeats) - used) >= pointer_t'(alloc_size);

  always_comb begin
    alloc_grant = '0;
    refused = '0;
    if (alloc_any) begin
      alloc_grant[alloc_stream] = 1'b1;
      refused[alloc_stream] = !alloc_fits;
    end
  end

  assign queue_head_index = queue_head_q[QueueIndexWidth-1:0];
  assign queue_tail_index = queue_tail_q[QueueIndexWidth-1:0];
  assign queue_pop = queue_head_q != queue_tail_q && queue_done_q[queue_head_index] &&
      descriptor_ready;
  assign descriptor_push = queue_pop;

  // Keep packets in the order their space was given
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q  <= '0;
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_done_q <= '0;
      queue_void_q <= '0;
      for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
        queue_size_q[entry] <= '0;
      end
    end else begin
      if (alloc_any && alloc_fits) begin
        alloc_ptr_q <= alloc_ptr_q + pointer_t'(alloc_size);
        queue_tail_q <= queue_tail_q + 1'b1;
        queue_size_q[queue_tail_index] <= alloc_size;
        queue_done_q[queue_tail_index] <= 1'b0;
      end
      if (write_valid_q && write_header_q) begin
        queue_done_q[write_entry_q] <= 1'b1;
        queue_void_q[write_entry_q] <= write_void_q;
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
    end
  end

  // Pick the first closed packet whose last beat is written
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

  // Rebuild the chunk count in two steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= '0;
      header1_valid_q <= 1'b0;
      header1_stream_q <= '0;
      header1_q <= '0;
      header1_ref_q <= '0;
      header1_back_q <= '0;
      header2_valid_q <= 1'b0;
      header2_stream_q <= '0;
      header2_q <= '0;
      header2_timestamp_q <= '0;
    end else begin
      ref_q <= time_i.count + RefOffset;
      header1_valid_q <= header_any;
      header1_stream_q <= header_stream;
      header1_q <= closing_q[header_stream];
      header1_ref_q <= ref_q;
      header1_back_q <= ref_q[IndexWidth-1:0] - closing_q[header_stream].chunk_index;
      header2_valid_q <= header1_valid_q;
      header2_stream_q <= header1_stream_q;
      header2_q <= header1_q;
      header2_timestamp_q <= header1_ref_q - count_t'(header1_back_q);
    end
  end

  // Chunk number within the frame
  always_comb begin
    case (header2_q.log2n)
      4'd13:   chunk_mask = 4'hf;
      4'd12:   chunk_mask = 4'h7;
      4'd11:   chunk_mask = 4'h3;
      4'd10:   chunk_mask = 4'h1;
      default: chunk_mask = 4'h0;
    endcase
  end

  always_comb begin
    header_word = '0;
    header_word.kind = PktAntenna;
    header_word.format = 4'(header2_q.fmt);
    header_word.stream = 8'(header2_stream_q);
    header_word.log2n = 8'(header2_q.log2n);
    header_word.timestamp = header2_timestamp_q;
    header_word.epoch = header2_q.epoch;
    header_word.node = node_id_i;
    header_word.chunk = 8'(header2_q.chunk_index[IndexWidth-1:ChunkShift] & chunk_mask);
    header_word.flags = 8'(header2_q.flags);
    header_word.payload_beats = header2_q.fmt == FmtC8 ? 8'(AntennaBeatsC8) : 8'(AntennaBeatsC4);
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
    if (hold_any && !header2_valid_q) begin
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
      write_valid_q  <= header2_valid_q || hold_any;
      write_header_q <= header2_valid_q;
      write_void_q   <= header2_q.void_packet;
      write_entry_q  <= header2_q.entry;
      write_stream_q <= header2_stream_q;
      write_addr_q   <= header2_valid_q ? header2_q.addr : hold_addr_q[hold_stream];
    end
  end

  always_ff @(posedge clk_i) begin
    write_data_q <= header2_valid_q ? header_word : hold_data_q[hold_stream];
  end

  always_comb begin
    void_written = '0;
    if (write_valid_q && write_header_q && write_void_q) begin
      void_written[write_stream_q] = 1'b1;
    end
  end

  ebc_ram_1r1w #(
      .DataWidth(OutWidth),
      .Depth    (OutFifoBeats),
      .Group    (RamOutFifo)
  ) u_fifo_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inject_i   (inject_i),
      .init_done_o(ram_init_done),
      .wr_en_i    (write_valid_q),
      .wr_addr_i  (write_addr_q),
      .wr_data_i  (write_data_q),
      .rd_en_i    (read_issue && !read_blank && !read_beam_q && !read_spec_q),
      .rd_addr_i  (read_ptr_q[SlotWidth-1:0]),
      .rd_valid_o (ram_rd_valid),
      .rd_data_o  (ram_rd_data),
      .err_o      (antenna_ecc)
  );

  ebc_packetizer_beams #(
      .NumLinks (NumLinks),
      .SlotWidth(SlotWidth),
      .SizeWidth(SizeWidth)
  ) u_beams (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (ram_init_done),
      .node_id_i   (node_id_i),
      .tail_i      (tail_i),
      .inject_i    (inject_i),
      .init_done_o (beam_init_done),
      .ecc_o       (beam_ecc),
      .desc_valid_o(beam_desc_valid),
      .desc_pop_i  (beam_desc_pop),
      .desc_void_o (beam_desc_void),
      .desc_zero_o (beam_desc_zero),
      .desc_size_o (beam_desc_size),
      .read_en_i   (read_issue && !read_blank && read_beam_q),
      .read_free_i (beam_free),
      .read_valid_o(beam_read_valid),
      .read_data_o (beam_read_data),
      .drop_o      (beam_drop_o)
  );

  // Spectrometer dumps, left out of the correlator build
  if (SpectrometerEnable) begin : g_spectrum
    ebc_packetizer_spectrum #(
        .NumStreams(NumStreams),
        .SlotWidth (SpecSlotWidth),
        .SizeWidth (ReadSizeWidth)
    ) u_spectrum (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .enable_i    (ram_init_done),
        .slot_i      (time_i.slot),
        .node_id_i   (node_id_i),
        .spec_valid_i(spec_valid_i),
        .spec_i      (spec_i),
        .inject_i    (inject_i),
        .init_done_o (spec_init_done),
        .ecc_o       (spec_ecc),
        .desc_valid_o(spec_desc_valid),
        .desc_pop_i  (spec_desc_pop),
        .desc_void_o (spec_desc_void),
        .desc_size_o (spec_desc_size),
        .read_en_i   (read_issue && read_spec_q),
        .read_free_i (spec_free),
        .read_valid_o(spec_read_valid),
        .read_data_o (spec_read_data),
        .drop_o      (spec_drop_o)
    );
  end else begin : g_no_spectrum
    assign spec_init_done = 1'b1;
    assign spec_ecc = '0;
    assign spec_desc_valid = 1'b0;
    assign spec_desc_void = 1'b0;
    assign spec_desc_size = '0;
    assign spec_read_valid = 1'b0;
    assign spec_read_data = '0;
    assign spec_drop_o = '0;

    logic unused_spec;
    assign unused_spec = ^{spec_valid_i, spec_i, spec_desc_pop, spec_free};
  end

  // Report the antenna RAM's address first, then the beam and spectrometer RAMs above it
  always_comb begin
    ecc_o = antenna_ecc;
    ecc_o.sec = antenna_ecc.sec || beam_ecc.sec || spec_ecc.sec;
    ecc_o.ded = antenna_ecc.ded || beam_ecc.ded || spec_ecc.ded;
    if (!(antenna_ecc.sec || antenna_ecc.ded)) begin
      if (beam_ecc.sec || beam_ecc.ded) begin
        ecc_o.addr = beam_ecc.addr + 20'(OutFifoBeats);
      end else begin
        ecc_o.addr = spec_ecc.addr + 20'(2 * OutFifoBeats);
      end
    end
  end

  // Finished packets in output order
  ebc_fifo_sync #(
      .Width(DescriptorWidth),
      .Depth(DescriptorDepth)
  ) u_descriptors (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (1'b0),
      .wr_valid_i(descriptor_push),
      .wr_ready_o(descriptor_ready),
      .wr_data_i ({queue_void_q[queue_head_index], queue_size_q[queue_head_index]}),
      .rd_valid_o(descriptor_valid),
      .rd_ready_i(descriptor_pop),
      .rd_data_o (descriptor),
      .level_o   (descriptor_level)
  );

  // Read whole packets from the regions, taking turns, and skip void ones.
  // A spectrometer packet takes every other turn, and the antenna and beam
  // regions alternate among the rest as they do without it.
  assign other_valid = descriptor_valid || beam_desc_valid;
  assign pick_window = !read_active_q || (read_issue && read_last);
  assign pick_any = (other_valid || spec_desc_valid) && pick_window;
  assign pick_spec = spec_desc_valid && (!other_valid || !last_spec_q);
  assign pick_beam = !pick_spec && beam_desc_valid && (!descriptor_valid || !last_beam_q);
  assign descriptor_pop = pick_any && !pick_spec && !pick_beam;
  assign beam_desc_pop = pick_any && pick_beam;
  assign spec_desc_pop = pick_any && pick_spec;
  always_comb begin
    if (pick_spec) begin
      pick_void = spec_desc_void;
      pick_size = spec_desc_size;
    end else if (pick_beam) begin
      pick_void = beam_desc_void;
      pick_size = ReadSizeWidth'(beam_desc_size);
    end else begin
      pick_void = descriptor[SizeWidth];
      pick_size = ReadSizeWidth'(descriptor[SizeWidth-1:0]);
    end
  end
  assign skip_size = descriptor_pop && descriptor[SizeWidth] ? descriptor[SizeWidth-1:0] : '0;
  // Widen the freed count, because a void skip can come with the last read
  // of the packet before it
  assign beam_free = (SizeWidth + 1)'(beam_desc_pop && beam_desc_void ? beam_desc_size : '0) +
      (SizeWidth + 1)'(read_issue && read_beam_q);
  assign spec_free = (ReadSizeWidth + 1)'(spec_desc_pop && spec_desc_void ? spec_desc_size : '0) +
      (ReadSizeWidth + 1)'(read_issue && read_spec_q);

  // A skip unit's payload is sent as zeros without reading its beats
  assign read_blank = read_zero_q && !read_first_q;
  assign stage_claimed = (StageLevelWidth + 1)'(stage_level) + (StageLevelWidth + 1)'(tag_valid_q[0]) +
      (StageLevelWidth + 1)'(tag_valid_q[1]);
  assign read_issue = read_active_q && 32'(stage_claimed) < StageDepth;
  assign read_last = read_left_q == ReadSizeWidth'(LastBeat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      read_active_q <= 1'b0;
      read_left_q <= '0;
      tag_valid_q <= '0;
      tag_last_q <= '0;
      tag_zero_q <= '0;
      tag_beam_q <= '0;
      tag_spec_q <= '0;
      read_beam_q <= 1'b0;
      read_spec_q <= 1'b0;
      last_beam_q <= 1'b0;
      last_spec_q <= 1'b0;
      read_zero_q <= 1'b0;
      read_first_q <= 1'b0;
    end else begin
      read_ptr_q <= read_ptr_q + pointer_t'(read_issue && !read_beam_q && !read_spec_q) +
          pointer_t'(skip_size);
      if (read_issue) begin
        read_left_q  <= read_left_q - 1'b1;
        read_first_q <= 1'b0;
        if (read_last) begin
          read_active_q <= 1'b0;
        end
      end
      if (pick_any && !pick_spec) begin
        last_beam_q <= pick_beam;
      end
      if (pick_any) begin
        last_spec_q <= pick_spec;
      end
      if (pick_any && !pick_void) begin
        read_active_q <= 1'b1;
        read_left_q   <= pick_size;
        read_beam_q   <= pick_beam;
        read_spec_q   <= pick_spec;
        read_zero_q   <= pick_beam && beam_desc_zero;
        read_first_q  <= 1'b1;
      end
      tag_valid_q <= {tag_valid_q[0], read_issue};
      tag_last_q  <= {tag_last_q[0], read_issue && read_last};
      tag_zero_q  <= {tag_zero_q[0], read_issue && read_blank};
      tag_beam_q  <= {tag_beam_q[0], read_issue && read_beam_q};
      tag_spec_q  <= {tag_spec_q[0], read_issue && read_spec_q};
    end
  end

  always_comb begin
    if (tag_zero_q[1]) begin
      stage_data = '0;
    end else if (tag_beam_q[1]) begin
      stage_data = beam_read_data;
    end else if (tag_spec_q[1]) begin
      stage_data = spec_read_data;
    end else begin
      stage_data = ram_rd_data;
    end
  end

  // Absorb the RAM read latency
  ebc_fifo_sync #(
      .Width(StageWidth),
      .Depth(StageDepth)
  ) u_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (1'b0),
      .wr_valid_i(tag_valid_q[1]),
      .wr_ready_o(stage_write_ready),
      .wr_data_i ({tag_last_q[1], stage_data}),
      .rd_valid_o(m_axis_tvalid_o),
      .rd_ready_i(stage_ready),
      .rd_data_o (stage_head),
      .level_o   (stage_level)
  );

  assign stage_ready = m_axis_tvalid_o && m_axis_tready_i;
  assign m_axis_tlast_o = stage_head[OutWidth];
  assign m_axis_tdata_o = stage_head[OutWidth-1:0];

  assign init_done_o = ram_init_done && beam_init_done && spec_init_done;

  // Fields this unit does not read
  logic unused_fields;
  assign unused_fields = ^{time_i.locked, chan_i, descriptor_level};

  `EBC_ASSERT_INIT(queue_depth_pow2_a, (1 << QueueIndexWidth) == QueueDepth)
  `EBC_ASSERT_HANDSHAKE(axis_hold_a, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tlast_o}, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o, clk_i, rst_ni)
  `EBC_ASSERT(occupancy_bound_a, used <= pointer_t'(OutFifoBeats), clk_i, rst_ni)
  `EBC_ASSERT(read_behind_alloc_a,
              read_ptr_q != alloc_ptr_q || !read_issue || read_beam_q || read_spec_q, clk_i, rst_ni)
  `EBC_ASSERT(
      tag_matches_ram_a,
      (tag_valid_q[1] && !tag_zero_q[1] && !tag_beam_q[1] && !tag_spec_q[1]) == ram_rd_valid,
      clk_i, rst_ni)
  `EBC_ASSERT(tag_matches_spec_a, (tag_valid_q[1] && tag_spec_q[1]) == spec_read_valid, clk_i,
              rst_ni)
  `EBC_ASSERT_NEVER(spec_and_beam_a, read_spec_q && read_beam_q, clk_i, rst_ni)
  `EBC_ASSERT(tag_matches_beam_a,
              (tag_valid_q[1] && !tag_zero_q[1] && tag_beam_q[1]) == beam_read_valid, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(
      descriptor_overflow_a,
      queue_head_q != queue_tail_q && queue_done_q[queue_head_index] && !descriptor_ready, clk_i,
      rst_ni)
  `EBC_ASSERT_NEVER(stage_overflow_a, tag_valid_q[1] && !stage_write_ready, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(write_before_init_a, !ram_init_done && write_valid_q, clk_i, rst_ni)

endmodule
