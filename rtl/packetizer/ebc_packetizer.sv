// Output packetizer

module ebc_packetizer #(
    parameter int unsigned NumStreams         = 4,
    parameter int unsigned MaxLog2N           = 13,
    parameter int unsigned SkewRows           = 1024,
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
  localparam int unsigned SizeWidth = 4;
  localparam int unsigned QueueIndexWidth = $clog2(2 * NumStreams);
  localparam int unsigned DescriptorDepth = OutFifoBeats / (AntennaBeatsC4 + 1);
  localparam int unsigned StageDepth = 6;
  localparam int unsigned StageWidth = OutWidth + 1;
  localparam int unsigned StageLevelWidth = $clog2(StageDepth + 1);
  localparam int unsigned CountWidth9 = $clog2(ChunkChannels + 1);
  localparam int unsigned ChunkShift = $clog2(ChunkSamples);
  localparam int unsigned SpecSlotWidth = $clog2(128 * NumStreams);
  localparam int unsigned ReadSizeWidth = 6;

  // A tail engine can hand over as many packets at once as its receive queue
  // holds, so each beam bank takes that many packets and twice as many beats
  localparam int unsigned BeamPackets = ebc_ring_pkg::rx_queue_depth(MaxLog2N, SkewRows);
  localparam int unsigned BeamBankBeats = 2 * BeamPackets;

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
  typedef logic [QueueIndexWidth-1:0] queue_index_t;

  // Header fields of a packet
  typedef struct packed {
    out_fmt_e     fmt;
    log2n_t       log2n;
    logic [15:0]  epoch;
    index_t       chunk_index;
    frame_flags_t flags;
  } fields_t;

  // A closed packet on its way to the header write
  typedef struct packed {
    logic         void_packet;
    slot_t        addr;
    queue_index_t entry;
    fields_t      fields;
  } closing_t;

  // Open and closed packets, one per stream
  out_fmt_e                                            fmt_q                 [NumStreams];
  log2n_t                                              log2n_q               [NumStreams];
  logic         [               15:0]                  epoch_q               [NumStreams];
  index_t                                              chunk_q               [NumStreams];
  frame_flags_t                                        flags_q               [NumStreams];
  fields_t                                             closing_q             [NumStreams];

  // Channels and slot strobe one cycle after the port
  logic         [     NumStreams-1:0]                  chan_valid_q;
  chan_t        [     NumStreams-1:0]                  chan_q;
  logic                                                slot_q;

  // Stream packets in the antenna region
  logic         [     NumStreams-1:0]                  start;
  logic         [     NumStreams-1:0]                  take;
  logic         [     NumStreams-1:0]                  close;
  logic         [     NumStreams-1:0]                  abort;
  logic         [     NumStreams-1:0]                  cancel;
  logic         [     NumStreams-1:0]                  region_open;
  logic         [     NumStreams-1:0]                  region_granted;
  logic         [     NumStreams-1:0][CountWidth9-1:0] region_count;
  logic         [     NumStreams-1:0]                  region_aged;
  logic         [     NumStreams-1:0]                  region_refused;
  logic         [     NumStreams-1:0]                  region_closing;
  logic         [     NumStreams-1:0]                  first;
  logic         [     NumStreams-1:0]                  last;
  logic         [     NumStreams-1:0]                  half;
  logic         [     NumStreams-1:0]                  half_open;
  logic         [     NumStreams-1:0][           15:0] words;
  logic         [     NumStreams-1:0][            7:0] half_words;
  logic         [     NumStreams-1:0][CountWidth9-1:0] expected;
  logic         [     NumStreams-1:0][  SizeWidth-1:0] sizes;
  logic                                                ram_init_done;
  logic                                                header_any;
  stream_id_t                                          header_stream;
  logic                                                header_void;
  slot_t                                               header_addr;
  queue_index_t                                        header_entry;

  // Header pipeline
  count_t                                              ref_q;
  logic                                                header1_valid_q;
  stream_id_t                                          header1_stream_q;
  closing_t                                            header1_q;
  count_t                                              header1_ref_q;
  index_t                                              header1_back_q;
  logic                                                header2_valid_q;
  stream_id_t                                          header2_stream_q;
  closing_t                                            header2_q;
  count_t                                              header2_timestamp_q;
  out_hdr_t                                            header_word;
  logic         [                3:0]                  chunk_mask;

  // Read side
  logic                                                descriptor_valid;
  logic                                                descriptor_next_valid;
  logic                                                descriptor_next_void;
  logic                                                descriptor_pop_q;
  logic                                                descriptor_pick_q;
  logic                                                descriptor_void;
  logic         [      SizeWidth-1:0]                  descriptor_size;
  logic         [        SlotWidth:0]                  antenna_free;
  logic         [        SlotWidth:0]                  skip_antenna_q;
  logic                                                antenna_skip_due;
  logic                                                read_active_q;
  logic                                                read_active_d;
  logic         [  ReadSizeWidth-1:0]                  read_left_q;
  logic         [  ReadSizeWidth-1:0]                  read_left_d;
  logic                                                read_issue;
  logic                                                read_last;
  logic                                                read_start;
  logic         [                1:0]                  tag_valid_q;
  logic         [                1:0]                  tag_last_q;
  logic                                                ram_rd_valid;
  logic         [       OutWidth-1:0]                  ram_rd_data;
  logic                                                stage_write_q;
  logic         [     StageWidth-1:0]                  stage_word_q;
  logic                                                stage_pop;
  logic                                                stage_valid;
  logic         [     StageWidth-1:0]                  stage_head;
  logic         [StageLevelWidth-1:0]                  stage_level;
  logic         [StageLevelWidth-1:0]                  stage_fill_q;
  logic         [StageLevelWidth-1:0]                  stage_claimed_q;
  logic         [StageLevelWidth-1:0]                  stage_claimed_d;
  logic                                                stage_write_ready;
  logic                                                out_head_valid_q;
  logic         [     StageWidth-1:0]                  out_head_q;
  logic                                                out_spare_valid_q;
  logic         [     StageWidth-1:0]                  out_spare_q;
  logic                                                out_taken;
  logic                                                init_done_q;

  // Beam region
  logic                                                beam_init_done;
  ecc_event_t   [       NumLinks-1:0]                  beam_ecc;
  ecc_event_t                                          antenna_ecc;
  logic                                                beam_read_valid;
  logic         [       OutWidth-1:0]                  beam_read_data;
  logic         [                1:0]                  tag_beam_q;
  logic                                                beam_desc_valid;
  logic                                                beam_desc_next_valid;
  logic                                                beam_desc_pop_q;
  logic                                                beam_desc_void;
  logic         [      SizeWidth-1:0]                  beam_desc_size;
  logic                                                read_beam_q;
  logic         [       OutWidth-1:0]                  stage_data;
  logic                                                last_beam_q;

  // Pick of the next packet and its pop a cycle later
  logic                                                antenna_head_valid;
  logic                                                antenna_head_void;
  logic                                                antenna_ready;
  logic                                                antenna_skip;
  logic                                                beam_ready;
  logic                                                spec_head_valid;
  logic                                                spec_head_void;
  logic                                                spec_ready;
  logic                                                spec_skip;
  logic                                                other_valid;
  logic                                                pick_window;
  logic                                                pick_any;
  logic                                                pick_antenna;
  logic                                                pick_beam;
  logic                                                pick_spec;
  logic                                                picked_any;
  logic                                                popped_void;
  logic         [  ReadSizeWidth-1:0]                  popped_size;

  // Spectrometer region
  logic                                                last_spec_q;
  logic                                                read_spec_q;
  logic         [                1:0]                  tag_spec_q;
  logic                                                spec_init_done;
  ecc_event_t                                          spec_ecc;
  ecc_event_t   [                3:0]                  region_ecc;
  ecc_event_t                                          merged_ecc;
  logic                                                spec_desc_valid;
  logic                                                spec_desc_next_valid;
  logic                                                spec_desc_next_void;
  logic                                                spec_desc_pop_q;
  logic                                                spec_pick_q;
  logic                                                spec_desc_void;
  logic         [  ReadSizeWidth-1:0]                  spec_desc_size;
  logic         [    SpecSlotWidth:0]                  spec_free;
  logic         [    SpecSlotWidth:0]                  skip_spec_q;
  logic                                                spec_skip_due;
  logic                                                spec_read_valid;
  logic         [       OutWidth-1:0]                  spec_read_data;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    chan_t channel;

    assign channel = chan_q[s];

    // Keep the waiting header's fields when the region closes over them
    logic keep_closing;
    assign keep_closing = region_closing[s] && !(header_any && header_stream == stream_id_t'(s));
    logic unused_channel;
    assign unused_channel = ^{channel.channel, channel.saturated};

    assign first[s] = channel.chunk_first;
    assign last[s] = channel.chunk_last;
    assign half[s] = channel.fmt != FmtC8;
    assign half_open[s] = fmt_q[s] != FmtC8;
    assign words[s] = channel.c8;
    assign half_words[s] = channel.c4;
    assign expected[s] = CountWidth9'(ChunkChannels);
    assign sizes[s] = channel.fmt == FmtC8 ? SizeC8 : SizeC4;

    // Repeat the region's decision from its registered status
    ebc_packetizer_decide #(
        .CountWidth(CountWidth9)
    ) u_decide (
        .valid_i   (chan_valid_q[s]),
        .first_i   (first[s]),
        .last_i    (last[s]),
        .enable_i  (1'b1),
        .ready_i   (ram_init_done),
        .slot_i    (slot_q),
        .open_i    (region_open[s]),
        .granted_i (region_granted[s]),
        .count_i   (region_count[s]),
        .expected_i(expected[s]),
        .aged_i    (region_aged[s]),
        .refused_i (region_refused[s]),
        .start_o   (start[s]),
        .take_o    (take[s]),
        .close_o   (close[s]),
        .abort_o   (abort[s]),
        .cancel_o  (cancel[s])
    );

    // A dropped packet has no header, and start and take already follow it
    logic unused_cancel;
    assign unused_cancel = cancel[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fmt_q[s] <= FmtC8;
        log2n_q[s] <= '0;
        epoch_q[s] <= '0;
        chunk_q[s] <= '0;
        flags_q[s] <= '0;
        closing_q[s] <= '0;
      end else begin
        // Append a channel
        if (take[s]) begin
          flags_q[s] <= flags_q[s] | channel.flags;
        end

        // Close the packet, unless the previous header still waits
        if ((close[s] || abort[s]) && !keep_closing) begin
          closing_q[s].fmt <= fmt_q[s];
          closing_q[s].log2n <= log2n_q[s];
          closing_q[s].epoch <= epoch_q[s];
          closing_q[s].chunk_index <= chunk_q[s];
          closing_q[s].flags <= flags_q[s] | (close[s] ? channel.flags : frame_flags_t'('0));
        end

        // Open a packet
        if (start[s]) begin
          fmt_q[s]   <= channel.fmt;
          log2n_q[s] <= channel.log2n;
          epoch_q[s] <= channel.epoch;
          chunk_q[s] <= channel.chunk_index;
          flags_q[s] <= channel.flags;
        end
      end
    end
  end

  // Register the channels at the port, because the region takes the packet
  // size in the cycle of the first channel. A channel that arrives before the
  // antenna RAM is clear is dropped here, as the region would have dropped it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_valid_q <= '0;
      slot_q <= 1'b0;
    end else begin
      chan_valid_q <= ram_init_done ? chan_valid_i : '0;
      slot_q <= time_i.slot;
    end
  end

  always_ff @(posedge clk_i) begin
    chan_q <= chan_i;
  end

  // Assemble the chunks into beats in the antenna region
  ebc_packetizer_region #(
      .NumStreams     (NumStreams),
      .SlotWidth      (SlotWidth),
      .SizeWidth      (SizeWidth),
      .WordBits       (16),
      .HalfWords      (1'b1),
      .DescriptorDepth(DescriptorDepth)
  ) u_region (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (1'b1),
      .slot_i           (slot_q),
      .valid_i          (chan_valid_q),
      .first_i          (first),
      .last_i           (last),
      .half_i           (half),
      .half_open_i      (half_open),
      .word_i           (words),
      .half_word_i      (half_words),
      .expected_i       (expected),
      .size_i           (sizes),
      .open_o           (region_open),
      .granted_o        (region_granted),
      .count_o          (region_count),
      .aged_o           (region_aged),
      .refused_o        (region_refused),
      .closing_valid_o  (region_closing),
      .pick_valid_o     (header_any),
      .pick_stream_o    (header_stream),
      .pick_void_o      (header_void),
      .pick_addr_o      (header_addr),
      .pick_entry_o     (header_entry),
      .header_valid_i   (header2_valid_q),
      .header_stream_i  (header2_stream_q),
      .header_void_i    (header2_q.void_packet),
      .header_addr_i    (header2_q.addr),
      .header_entry_i   (header2_q.entry),
      .header_word_i    (header_word),
      .inject_i         (inject_i),
      .init_done_o      (ram_init_done),
      .ecc_o            (antenna_ecc),
      .desc_valid_o     (descriptor_valid),
      .desc_next_valid_o(descriptor_next_valid),
      .desc_next_void_o (descriptor_next_void),
      .desc_pop_i       (descriptor_pop_q),
      .desc_void_o      (descriptor_void),
      .desc_size_o      (descriptor_size),
      .read_en_i        (read_issue && !read_beam_q && !read_spec_q),
      .read_free_i      (antenna_free),
      .read_valid_o     (ram_rd_valid),
      .read_data_o      (ram_rd_data),
      .drop_o           (drop_o)
  );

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
      header1_q.void_packet <= header_void;
      header1_q.addr <= header_addr;
      header1_q.entry <= header_entry;
      header1_q.fields <= closing_q[header_stream];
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
    case (header2_q.fields.log2n)
      4'd13:   chunk_mask = 4'hf;
      4'd12:   chunk_mask = 4'h7;
      4'd11:   chunk_mask = 4'h3;
      4'd10:   chunk_mask = 4'h1;
      default: chunk_mask = 4'h0;
    endcase
  end

  always_comb begin
    fields_t fields;
    fields = header2_q.fields;
    header_word = '0;
    header_word.kind = PktAntenna;
    header_word.format = 4'(fields.fmt);
    header_word.stream = 8'(header2_stream_q);
    header_word.log2n = 8'(fields.log2n);
    header_word.timestamp = header2_timestamp_q;
    header_word.epoch = fields.epoch;
    header_word.node = node_id_i;
    header_word.chunk = 8'(fields.chunk_index[IndexWidth-1:ChunkShift] & chunk_mask);
    header_word.flags = 8'(fields.flags);
    header_word.payload_beats = fields.fmt == FmtC8 ? 8'(AntennaBeatsC8) : 8'(AntennaBeatsC4);
  end

  ebc_packetizer_beams #(
      .NumLinks (NumLinks),
      .Packets  (BeamPackets),
      .SizeWidth(SizeWidth)
  ) u_beams (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (ram_init_done),
      .node_id_i        (node_id_i),
      .tail_i           (tail_i),
      .inject_i         (inject_i),
      .init_done_o      (beam_init_done),
      .ecc_o            (beam_ecc),
      .desc_valid_o     (beam_desc_valid),
      .desc_next_valid_o(beam_desc_next_valid),
      .desc_pop_i       (beam_desc_pop_q),
      .desc_void_o      (beam_desc_void),
      .desc_size_o      (beam_desc_size),
      .read_en_i        (read_issue && read_beam_q),
      .read_valid_o     (beam_read_valid),
      .read_data_o      (beam_read_data),
      .drop_o           (beam_drop_o)
  );

  // Spectrometer dumps, left out of the correlator build
  if (SpectrometerEnable) begin : g_spectrum
    ebc_packetizer_spectrum #(
        .NumStreams(NumStreams),
        .SlotWidth (SpecSlotWidth),
        .SizeWidth (ReadSizeWidth)
    ) u_spectrum (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .enable_i         (ram_init_done),
        .slot_i           (time_i.slot),
        .node_id_i        (node_id_i),
        .spec_valid_i     (spec_valid_i),
        .spec_i           (spec_i),
        .inject_i         (inject_i),
        .init_done_o      (spec_init_done),
        .ecc_o            (spec_ecc),
        .desc_valid_o     (spec_desc_valid),
        .desc_next_valid_o(spec_desc_next_valid),
        .desc_next_void_o (spec_desc_next_void),
        .desc_pop_i       (spec_desc_pop_q),
        .desc_void_o      (spec_desc_void),
        .desc_size_o      (spec_desc_size),
        .read_en_i        (read_issue && read_spec_q),
        .read_free_i      (spec_free),
        .read_valid_o     (spec_read_valid),
        .read_data_o      (spec_read_data),
        .drop_o           (spec_drop_o)
    );
  end else begin : g_no_spectrum
    assign spec_init_done = 1'b1;
    assign spec_ecc = '0;
    assign spec_desc_valid = 1'b0;
    assign spec_desc_next_valid = 1'b0;
    assign spec_desc_next_void = 1'b0;
    assign spec_desc_void = 1'b0;
    assign spec_desc_size = '0;
    assign spec_read_valid = 1'b0;
    assign spec_read_data = '0;
    assign spec_drop_o = '0;

    logic unused_spec;
    assign unused_spec = ^{spec_valid_i, spec_i, spec_desc_pop_q, spec_free, spec_pick_q};
  end

  // Place the regions' addresses one above the other
  always_comb begin
    region_ecc[0] = antenna_ecc;
    region_ecc[1] = beam_ecc[0];
    region_ecc[1].addr = beam_ecc[0].addr + 20'(OutFifoBeats);
    region_ecc[2] = beam_ecc[1];
    region_ecc[2].addr = beam_ecc[1].addr + 20'(OutFifoBeats + BeamBankBeats);
    region_ecc[3] = spec_ecc;
    region_ecc[3].addr = spec_ecc.addr + 20'(OutFifoBeats + NumLinks * BeamBankBeats);
  end

  ebc_ecc_merge #(
      .NumSources(4)
  ) u_ecc_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(region_ecc),
      .event_o (merged_ecc)
  );

  // Report the three regions as one RAM instance
  always_comb begin
    ecc_o = merged_ecc;
    ecc_o.source = '0;
  end

  logic unused_region_source;
  assign unused_region_source = ^merged_ecc.source;

  // Read whole packets from the regions, taking turns, and skip void ones.
  // A spectrometer packet takes every other turn, and the antenna and beam
  // regions alternate among the rest as they do without it.
  //
  // Pick from the heads a cycle ahead and pop from registers, so that no
  // region output reaches a region input in the same cycle. A head whose pop
  // is under way has not moved yet, so the pick sees the entry behind it. The
  // window is that of the next cycle, so a pop still falls in or after the
  // last read before it.
  assign antenna_head_valid = descriptor_pop_q ? descriptor_next_valid : descriptor_valid;
  assign antenna_head_void = descriptor_pop_q ? descriptor_next_void : descriptor_void;
  assign spec_head_valid = spec_desc_pop_q ? spec_desc_next_valid : spec_desc_valid;
  assign spec_head_void = spec_desc_pop_q ? spec_desc_next_void : spec_desc_void;
  assign antenna_ready = antenna_head_valid && !antenna_head_void;
  assign beam_ready = beam_desc_pop_q ? beam_desc_next_valid : beam_desc_valid;
  assign spec_ready = spec_head_valid && !spec_head_void;
  assign other_valid = antenna_ready || beam_ready;
  assign pick_any = (other_valid || spec_ready) && pick_window;
  assign pick_spec = spec_ready && (!other_valid || !last_spec_q);
  assign pick_beam = !pick_spec && beam_ready && (!antenna_ready || !last_beam_q);
  assign pick_antenna = pick_any && !pick_spec && !pick_beam;

  // Pop a void antenna or dump packet outside the turns and the window,
  // because it reads nothing. Its beats wait in the skip count until the
  // reads of the packets ahead of it have issued.
  assign antenna_skip = antenna_head_valid && antenna_head_void;
  assign spec_skip = spec_head_valid && spec_head_void;

  // Take the picked descriptor from its source. The beam banks may show the
  // other engine's head after the pick, so every source is read in the pop cycle.
  assign picked_any = descriptor_pick_q || beam_desc_pop_q || spec_pick_q;
  always_comb begin
    if (spec_pick_q) begin
      popped_void = spec_desc_void;
      popped_size = spec_desc_size;
    end else if (beam_desc_pop_q) begin
      popped_void = beam_desc_void;
      popped_size = ReadSizeWidth'(beam_desc_size);
    end else begin
      popped_void = descriptor_void;
      popped_size = ReadSizeWidth'(descriptor_size);
    end
  end
  assign read_start = picked_any && !popped_void;

  assign read_issue = read_active_q && 32'(stage_claimed_q) < StageDepth;
  assign read_last  = read_left_q == ReadSizeWidth'(LastBeat);

  // Step the read of the current packet
  always_comb begin
    read_active_d = read_active_q;
    read_left_d   = read_left_q;
    if (read_issue) begin
      read_left_d = read_left_q - 1'b1;
      if (read_last) begin
        read_active_d = 1'b0;
      end
    end
    if (read_start) begin
      read_active_d = 1'b1;
      read_left_d   = popped_size;
    end
  end

  // Open the window when the next cycle is idle or issues the last read
  assign stage_claimed_d = stage_claimed_q + StageLevelWidth'(read_issue) -
      StageLevelWidth'(stage_pop);
  assign pick_window = !read_active_d ||
      (read_left_d == ReadSizeWidth'(LastBeat) && 32'(stage_claimed_d) < StageDepth);

  // Free the beats of a read, and the skipped beats once no read ahead of them is left
  assign antenna_skip_due = !(read_active_q && !read_beam_q && !read_spec_q) ||
      (read_issue && read_last);
  assign spec_skip_due = !(read_active_q && read_spec_q) || (read_issue && read_last);
  assign antenna_free = (SlotWidth + 1)'(read_issue && !read_beam_q && !read_spec_q) +
      (antenna_skip_due ? skip_antenna_q : '0);
  assign spec_free = (SpecSlotWidth + 1)'(read_issue && read_spec_q) +
      (spec_skip_due ? skip_spec_q : '0);

  // Count claimed stage entries
  // The count stands for the stage level plus the three words in flight. It
  // is kept here so that the read issue and the pops start at flops and not at
  // the stage's level port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_claimed_q <= '0;
      stage_fill_q <= '0;
    end else begin
      stage_claimed_q <= stage_claimed_d;
      stage_fill_q <= stage_fill_q + StageLevelWidth'(stage_write_q) - StageLevelWidth'(stage_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      descriptor_pop_q <= 1'b0;
      descriptor_pick_q <= 1'b0;
      spec_pick_q <= 1'b0;
      beam_desc_pop_q <= 1'b0;
      spec_desc_pop_q <= 1'b0;
      skip_antenna_q <= '0;
      skip_spec_q <= '0;
      read_active_q <= 1'b0;
      read_left_q <= '0;
      tag_valid_q <= '0;
      tag_last_q <= '0;
      tag_beam_q <= '0;
      tag_spec_q <= '0;
      read_beam_q <= 1'b0;
      read_spec_q <= 1'b0;
      last_beam_q <= 1'b0;
      last_spec_q <= 1'b0;
    end else begin
      // Pop the picked head next cycle
      descriptor_pop_q <= pick_antenna || antenna_skip;
      descriptor_pick_q <= pick_antenna;
      beam_desc_pop_q <= pick_any && pick_beam;
      spec_desc_pop_q <= (pick_any && pick_spec) || spec_skip;
      spec_pick_q <= pick_any && pick_spec;

      // Count the beats of skipped packets until they are due
      skip_antenna_q <= (antenna_skip_due ? '0 : skip_antenna_q) +
          (descriptor_pop_q && descriptor_void ? (SlotWidth + 1)'(descriptor_size) : '0);
      skip_spec_q <= (spec_skip_due ? '0 : skip_spec_q) +
          (spec_desc_pop_q && spec_desc_void ? (SpecSlotWidth + 1)'(spec_desc_size) : '0);
      if (pick_any && !pick_spec) begin
        last_beam_q <= pick_beam;
      end
      if (pick_any) begin
        last_spec_q <= pick_spec;
      end

      // Start and step the read
      read_active_q <= read_active_d;
      read_left_q   <= read_left_d;
      if (read_start) begin
        read_beam_q <= beam_desc_pop_q;
        read_spec_q <= spec_pick_q;
      end
      tag_valid_q <= {tag_valid_q[0], read_issue};
      tag_last_q  <= {tag_last_q[0], read_issue && read_last};
      tag_beam_q  <= {tag_beam_q[0], read_issue && read_beam_q};
      tag_spec_q  <= {tag_spec_q[0], read_issue && read_spec_q};
    end
  end

  always_comb begin
    if (tag_beam_q[1]) begin
      stage_data = beam_read_data;
    end else if (tag_spec_q[1]) begin
      stage_data = spec_read_data;
    end else begin
      stage_data = ram_rd_data;
    end
  end

  // Register the read word ahead of the stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_write_q <= 1'b0;
    end else begin
      stage_write_q <= tag_valid_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    stage_word_q <= {tag_last_q[1], stage_data};
  end

  // Absorb the RAM read latency
  ebc_fifo_sync #(
      .Width(StageWidth),
      .Depth(StageDepth)
  ) u_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (1'b0),
      .wr_valid_i(stage_write_q),
      .wr_ready_o(stage_write_ready),
      .wr_data_i (stage_word_q),
      .rd_valid_o(stage_valid),
      .rd_ready_i(stage_pop),
      .rd_data_o (stage_head),
      .level_o   (stage_level)
  );

  // Drive the output from two registers, the head and a spare. The stage is
  // popped from flops alone whenever the spare is free, because TREADY may not
  // reach the stage's read port in the same cycle. With the head taken in every
  // cycle, one register stays full and beats leave back to back.
  assign stage_pop = stage_fill_q != '0 && !out_spare_valid_q;
  assign out_taken = out_head_valid_q && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_head_valid_q  <= 1'b0;
      out_spare_valid_q <= 1'b0;
    end else if (stage_pop) begin
      if (out_head_valid_q && !out_taken) begin
        out_spare_valid_q <= 1'b1;
      end
      out_head_valid_q <= 1'b1;
    end else if (out_taken) begin
      out_head_valid_q  <= out_spare_valid_q;
      out_spare_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_pop) begin
      if (out_head_valid_q && !out_taken) begin
        out_spare_q <= stage_head;
      end else begin
        out_head_q <= stage_head;
      end
    end else if (out_taken && out_spare_valid_q) begin
      out_head_q <= out_spare_q;
    end
  end

  assign m_axis_tvalid_o = out_head_valid_q;
  // Hold TLAST low without a beat, because the output words are not reset
  assign m_axis_tlast_o  = out_head_valid_q && out_head_q[OutWidth];
  assign m_axis_tdata_o  = out_head_q[OutWidth-1:0];

  // Register the done flag, whose parts come from the three regions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= ram_init_done && beam_init_done && spec_init_done;
    end
  end

  assign init_done_o = init_done_q;

  // Fields this unit does not read
  logic unused_fields;
  assign unused_fields = time_i.locked;

  `EBC_ASSERT_HANDSHAKE(axis_hold_a, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tlast_o}, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o, clk_i, rst_ni)
  `EBC_ASSERT(tag_matches_ram_a,
              (tag_valid_q[1] && !tag_beam_q[1] && !tag_spec_q[1]) == ram_rd_valid, clk_i, rst_ni)
  `EBC_ASSERT(tag_matches_spec_a, (tag_valid_q[1] && tag_spec_q[1]) == spec_read_valid, clk_i,
              rst_ni)
  `EBC_ASSERT_NEVER(spec_and_beam_a, read_spec_q && read_beam_q, clk_i, rst_ni)
  `EBC_ASSERT(tag_matches_beam_a, (tag_valid_q[1] && tag_beam_q[1]) == beam_read_valid, clk_i,
              rst_ni)
  `EBC_ASSERT_NEVER(stage_overflow_a, stage_write_q && !stage_write_ready, clk_i, rst_ni)
  `EBC_ASSERT(
      stage_claimed_a,
      32'(stage_claimed_q) == 32'(stage_level) + 32'(tag_valid_q[0]) + 32'(tag_valid_q[1]) + 32'(stage_write_q),
      clk_i, rst_ni)
  `EBC_ASSERT(stage_fill_a, stage_fill_q == stage_level && (stage_fill_q != '0) == stage_valid,
              clk_i, rst_ni)
  `EBC_ASSERT_NEVER(spare_without_head_a, out_spare_valid_q && !out_head_valid_q, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(
      pop_empty_a,
      (descriptor_pop_q && !descriptor_valid) || (beam_desc_pop_q && !beam_desc_valid) || (spec_desc_pop_q && !spec_desc_valid),
      clk_i, rst_ni)
  `EBC_ASSERT_NEVER(pop_outside_window_a,
                    picked_any && read_active_q && !(read_issue && read_last), clk_i, rst_ni)
  `EBC_ASSERT_NEVER(void_picked_a,
                    (descriptor_pick_q && descriptor_void) || (spec_pick_q && spec_desc_void),
                    clk_i, rst_ni)
  `EBC_ASSERT_NEVER(
      whole_skipped_a,
      (descriptor_pop_q && !descriptor_pick_q && !descriptor_void) || (spec_desc_pop_q && !spec_pick_q && !spec_desc_void),
      clk_i, rst_ni)

endmodule
