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
    output logic                                  desc_next_valid_o,
    output logic                                  desc_next_void_o,
    input  logic                                  desc_pop_i,
    output logic                                  desc_void_o,
    output logic                 [ SizeWidth-1:0] desc_size_o,
    input  logic                                  read_en_i,
    input  logic                 [   SlotWidth:0] read_free_i,
    output logic                                  read_valid_o,
    output logic                 [         511:0] read_data_o,
    output logic                 [NumStreams-1:0] drop_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned StreamWidth = NumStreams > 1 ? $clog2(NumStreams) : 1;
  localparam int unsigned OrderIndexWidth = $clog2(2 * NumStreams);
  localparam int unsigned ShortBeats = SpecBeatsFull / 2;
  localparam int unsigned DescriptorDepth = 1 << $clog2((1 << SlotWidth) / (ShortBeats + 1) + 1);
  localparam int unsigned CountWidth9 = $clog2(ChunkChannels + 1);
  localparam logic [SizeWidth-1:0] SizeFull = SizeWidth'(SpecBeatsFull + 1);
  localparam logic [SizeWidth-1:0] SizeShort = SizeWidth'(ShortBeats + 1);

  typedef logic [StreamWidth-1:0] stream_id_t;

  // Header fields of the open and the closed packet of each stream
  spec_hdr_t                                          header_q       [NumStreams];
  spec_hdr_t                                          closing_q      [NumStreams];

  logic       [     NumStreams-1:0]                   start;
  logic       [     NumStreams-1:0]                   take;
  logic       [     NumStreams-1:0]                   close;
  logic       [     NumStreams-1:0]                   abort;
  logic       [     NumStreams-1:0]                   cancel;
  logic       [     NumStreams-1:0]                   region_open;
  logic       [     NumStreams-1:0]                   region_granted;
  logic       [     NumStreams-1:0][ CountWidth9-1:0] region_count;
  logic       [     NumStreams-1:0]                   region_aged;
  logic       [     NumStreams-1:0]                   region_refused;
  logic       [     NumStreams-1:0]                   region_closing;
  logic       [     NumStreams-1:0]                   first;
  logic       [     NumStreams-1:0]                   last;
  logic       [     NumStreams-1:0][SpecWordBits-1:0] words;
  logic       [     NumStreams-1:0][ CountWidth9-1:0] expected;
  logic       [     NumStreams-1:0][   SizeWidth-1:0] sizes;

  // Header write
  logic                                               header_any;
  stream_id_t                                         header_stream;
  logic                                               header_void;
  logic       [      SlotWidth-1:0]                   header_addr;
  logic       [OrderIndexWidth-1:0]                   header_entry;
  out_hdr_t                                           header_word;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    spec_out_t value;
    logic      short_packet;

    assign value = spec_i[s];

    // Keep the waiting header's fields when the region closes over them
    logic keep_closing;
    assign keep_closing = region_closing[s] && !(header_any && header_stream == stream_id_t'(s));
    assign short_packet = header_q[s].log2n == log2n_t'(Log2NMin);
    assign first[s] = value.chunk_first;
    assign last[s] = value.chunk_last;
    assign words[s] = SpecWordBits'(value.word);
    assign expected[s] = short_packet ? CountWidth9'(ChunkChannels / 2) :
        CountWidth9'(ChunkChannels);
    assign sizes[s] = value.header.log2n == log2n_t'(Log2NMin) ? SizeShort : SizeFull;

    // Repeat the region's decision from its registered status
    ebc_packetizer_decide #(
        .CountWidth(CountWidth9)
    ) u_decide (
        .valid_i   (spec_valid_i[s]),
        .first_i   (first[s]),
        .last_i    (last[s]),
        .enable_i  (enable_i),
        .ready_i   (init_done_o),
        .slot_i    (slot_i),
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
        header_q[s]  <= '0;
        closing_q[s] <= '0;
      end else begin
        // Append a word, an incomplete one sets the RAM error flag
        if (take[s]) begin
          header_q[s].flags[SpecFlagRamError] <= header_q[s].flags[SpecFlagRamError] ||
              value.word.incomplete;
        end

        // Close the packet, unless the previous header still waits
        if ((close[s] || abort[s]) && !keep_closing) begin
          closing_q[s] <= header_q[s];
          closing_q[s].flags[SpecFlagRamError] <= header_q[s].flags[SpecFlagRamError] ||
              (close[s] && value.word.incomplete);
        end

        // Open a packet
        if (start[s]) begin
          header_q[s] <= value.header;
          header_q[s].flags[SpecFlagRamError] <= value.header.flags[SpecFlagRamError] ||
              value.word.incomplete;
        end
      end
    end
  end

  // Frames left out go in bits 223:208, above the stream epoch of a beam header
  always_comb begin
    spec_hdr_t fields;
    fields = closing_q[header_stream];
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

  // Write each header as soon as its packet is offered
  ebc_packetizer_region #(
      .NumStreams     (NumStreams),
      .SlotWidth      (SlotWidth),
      .SizeWidth      (SizeWidth),
      .WordBits       (SpecWordBits),
      .HalfWords      (1'b0),
      .DescriptorDepth(DescriptorDepth)
  ) u_region (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable_i),
      .slot_i           (slot_i),
      .valid_i          (spec_valid_i),
      .first_i          (first),
      .last_i           (last),
      .half_i           ('0),
      .half_open_i      ('0),
      .word_i           (words),
      .half_word_i      ('0),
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
      .header_valid_i   (header_any),
      .header_stream_i  (header_stream),
      .header_void_i    (header_void),
      .header_addr_i    (header_addr),
      .header_entry_i   (header_entry),
      .header_word_i    (header_word),
      .inject_i         (inject_i),
      .init_done_o      (init_done_o),
      .ecc_o            (ecc_o),
      .desc_valid_o     (desc_valid_o),
      .desc_next_valid_o(desc_next_valid_o),
      .desc_next_void_o (desc_next_void_o),
      .desc_pop_i       (desc_pop_i),
      .desc_void_o      (desc_void_o),
      .desc_size_o      (desc_size_o),
      .read_en_i        (read_en_i),
      .read_free_i      (read_free_i),
      .read_valid_o     (read_valid_o),
      .read_data_o      (read_data_o),
      .drop_o           (drop_o)
  );

  `EBC_ASSERT_INIT(size_fits_a, SpecBeatsFull + 1 < (1 << SizeWidth))

endmodule
