// Packetizer reader proof harness

// Descriptor queue of one region or bank, with the beats of its packets
// named by the read pointer that the frees move
module packetizer_reader_queue #(
    parameter  int unsigned SizeWidth   = 4,
    parameter  int unsigned FreeWidth   = SizeWidth + 1,
    parameter  int unsigned MaxSize     = 15,
    parameter  int unsigned Region      = 0,
    localparam int unsigned Depth       = 4,
    localparam int unsigned NumberWidth = 4,
    localparam int unsigned IdentWidth  = 14
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  pop_i,
    input  logic                  read_i,
    input  logic [ FreeWidth-1:0] free_i,
    output logic                  valid_o,
    output logic                  more_o,
    output logic                  next_void_o,
    output logic                  void_o,
    output logic [ SizeWidth-1:0] size_o,
    output logic                  read_valid_o,
    output logic [IdentWidth-1:0] read_ident_o
);

  typedef logic [NumberWidth-1:0] number_t;
  typedef logic [$clog2(Depth)-1:0] index_t;

  logic                                     push;
  logic                                     push_void;
  logic    [           5:0]                 push_wide;
  logic    [ SizeWidth-1:0]                 push_size;
  logic                                     idle_void;
  logic                                     idle_next_void;
  logic    [ SizeWidth-1:0]                 idle_size;
  number_t                                  tail_q;
  number_t                                  head_q;
  number_t                                  free_q;
  logic    [ SizeWidth-1:0]                 offset_q;
  logic    [     Depth-1:0]                 void_q;
  logic    [     Depth-1:0][ SizeWidth-1:0] size_q;
  number_t                                  level;
  number_t                                  held;
  logic                                     at_packet;
  logic                                     at_popped;
  logic                                     at_void;
  logic    [ SizeWidth-1:0]                 at_size;
  logic                                     at_last;
  logic    [IdentWidth-1:0]                 ident;
  number_t                                  read_d;
  logic    [ SizeWidth-1:0]                 read_offset_d;
  logic    [ FreeWidth-1:0]                 skip;
  logic                                     skip_open;
  logic    [           9:0]                 skip_sum;
  number_t                                  skip_entry;
  number_t                                  skip_count;
  logic                                     ahead_valid;
  logic                                     ahead_void;
  number_t                                  free_d;
  logic    [ SizeWidth-1:0]                 offset_d;
  logic    [           1:0]                 read_q;
  logic    [           1:0][IdentWidth-1:0] ident_q;

  // Take the pushes and the idle head from free inputs of the harness
  assign push = packetizer_reader_formal.push[Region];
  assign push_void = packetizer_reader_formal.push_void[Region];
  assign push_wide = packetizer_reader_formal.push_size[Region];
  assign push_size = SizeWidth'(push_wide);
  assign idle_void = packetizer_reader_formal.idle_void[Region];
  assign idle_next_void = packetizer_reader_formal.idle_next_void[Region];
  assign idle_size = SizeWidth'(packetizer_reader_formal.idle_size[Region]);

  assign level = tail_q - head_q;
  assign held = tail_q - free_q;

  // Offer the head and whether a packet waits behind it
  assign valid_o = level != '0;
  assign more_o = level > number_t'(1);
  assign next_void_o = more_o ? void_q[index_t'(head_q+1'b1)] : idle_next_void;
  assign void_o = valid_o ? void_q[index_t'(head_q)] : idle_void;
  assign size_o = valid_o ? size_q[index_t'(head_q)] : idle_size;

  // Name the beat at the read pointer
  assign at_packet = free_q != tail_q;
  assign at_popped = at_packet && free_q != head_q;
  assign at_void = void_q[index_t'(free_q)];
  assign at_size = size_q[index_t'(free_q)];
  assign at_last = offset_q == at_size - 1'b1;
  assign ident = {at_last, 6'(offset_q), free_q, 2'(Region), 1'b1};

  // Step past the beat read, then past a void packet skipped whole
  always_comb begin
    read_d = free_q;
    read_offset_d = offset_q;
    if (read_i) begin
      if (at_last) begin
        read_d = free_q + 1'b1;
        read_offset_d = '0;
      end else begin
        read_offset_d = offset_q + 1'b1;
      end
    end
  end

  // Name the packet behind any head being popped
  assign ahead_valid = level != number_t'(pop_i);
  assign ahead_void = void_q[index_t'(head_q+number_t'(pop_i))];

  // Match the beats freed beyond the read to a run of void packets taken,
  // whole and from the first packet not yet read
  assign skip = free_i - FreeWidth'(read_i);
  always_comb begin
    skip_open  = 1'b1;
    skip_sum   = '0;
    skip_count = '0;
    for (int unsigned step = 0; step < Depth; step++) begin
      skip_entry = read_d + number_t'(step);
      skip_open = skip_open && void_q[index_t'(skip_entry)] &&
          number_t'(skip_entry - free_q) < number_t'(head_q - free_q) + number_t'(pop_i);
      skip_sum = skip_sum + 10'(size_q[index_t'(skip_entry)]);
      if (skip_open && 32'(skip_sum) == 32'(skip)) begin
        skip_count = number_t'(step + 1);
      end
    end
  end
  assign free_d = read_d + skip_count;
  assign offset_d = skip_count != '0 ? '0 : read_offset_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q   <= '0;
      head_q   <= '0;
      free_q   <= '0;
      offset_q <= '0;
      void_q   <= '0;
      size_q   <= '0;
      read_q   <= '0;
    end else begin
      if (push) begin
        void_q[index_t'(tail_q)] <= push_void;
        size_q[index_t'(tail_q)] <= push_size;
        tail_q <= tail_q + 1'b1;
      end
      head_q   <= head_q + number_t'(pop_i);
      free_q   <= free_d;
      offset_q <= offset_d;
      read_q   <= {read_q[0], read_i};
    end
  end

  // Return the beat two cycles after its read, as the region's RAM does
  always_ff @(posedge clk_i) begin
    ident_q[0] <= ident;
    ident_q[1] <= ident_q[0];
  end

  assign read_valid_o = read_q[1];
  assign read_ident_o = ident_q[1];

  always_comb begin
    if (rst_ni) begin
      // Push whole packets of one beat to the region's largest, while there is room
      if (push) begin
        assume (push_wide != '0 && 32'(push_wide) <= MaxSize);
        assume (held < number_t'(Depth));
      end

      // Check the pops, and that only beats of whole packets taken earlier are read
      assert (!pop_i || valid_o);
      assert (!read_i || (at_popped && !at_void));

      // Check that a beat is freed as it is read, and otherwise only void
      // packets taken, whole, once every beat ahead of them is read
      assert (free_i >= FreeWidth'(read_i));
      if (skip != '0) begin
        assert (read_offset_d == '0 && skip_count != '0);
      end

      // Keep the pointers in order and the read pointer inside its packet
      assert (held <= number_t'(Depth) && level <= held);
      assert (at_packet ? offset_q < at_size && (!at_void || offset_q == '0) : offset_q == '0);
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        if (number_t'(entry) < held) begin
          assert (size_q[index_t'(free_q+number_t'(entry))] != '0);
          assert (32'(size_q[index_t'(free_q+number_t'(entry))]) <= MaxSize);
        end
      end
    end
  end

endmodule

// Antenna region with the ports of the real one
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

  logic [ebc_pkg::OutWidth-1:0] idle_data;
  logic                         read_valid;
  logic [                 13:0] read_ident;

  packetizer_reader_queue #(
      .SizeWidth(SizeWidth),
      .FreeWidth(SlotWidth + 1),
      .MaxSize  ((1 << SizeWidth) - 1),
      .Region   (0)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pop_i       (desc_pop_i),
      .read_i      (read_en_i),
      .free_i      (read_free_i),
      .valid_o     (desc_valid_o),
      .more_o      (desc_next_valid_o),
      .next_void_o (desc_next_void_o),
      .void_o      (desc_void_o),
      .size_o      (desc_size_o),
      .read_valid_o(read_valid),
      .read_ident_o(read_ident)
  );

  assign idle_data = packetizer_reader_formal.idle_data[0];
  assign read_valid_o = read_valid;
  assign read_data_o = read_valid ? ebc_pkg::OutWidth'(read_ident) : idle_data;

  // Tie off the assembly side, which the reader does not see
  assign open_o = '0;
  assign granted_o = '0;
  assign count_o = '0;
  assign aged_o = '0;
  assign refused_o = '0;
  assign closing_valid_o = '0;
  assign pick_valid_o = 1'b0;
  assign pick_stream_o = '0;
  assign pick_void_o = 1'b0;
  assign pick_addr_o = '0;
  assign pick_entry_o = '0;
  assign init_done_o = 1'b1;
  assign ecc_o = '0;
  assign drop_o = '0;

endmodule

// Beam region with the ports of the real one, two banks taken in turn
module ebc_packetizer_beams #(
    parameter int unsigned NumLinks  = 2,
    parameter int unsigned Packets   = 64,
    parameter int unsigned SizeWidth = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 enable_i,
    input  logic                 [         15:0] node_id_i,
    input  ebc_pkg::tail_flit_t  [ NumLinks-1:0] tail_i,
    input  ebc_pkg::ecc_inject_t                 inject_i,
    output logic                                 init_done_o,
    output ebc_pkg::ecc_event_t  [ NumLinks-1:0] ecc_o,
    output logic                                 desc_valid_o,
    output logic                                 desc_next_valid_o,
    input  logic                                 desc_pop_i,
    output logic                                 desc_void_o,
    output logic                 [SizeWidth-1:0] desc_size_o,
    input  logic                                 read_en_i,
    output logic                                 read_valid_o,
    output logic                 [        511:0] read_data_o,
    output logic                 [ NumLinks-1:0] drop_o
);

  logic [511:0]                idle_data;

  logic [  1:0]                bank_valid;
  logic [  1:0]                bank_more;
  logic [  1:0]                bank_void;
  logic [  1:0][SizeWidth-1:0] bank_size;
  logic [  1:0]                bank_pop;
  logic [  1:0]                bank_read;
  logic [  1:0][  SizeWidth:0] bank_free;
  logic [  1:0]                bank_read_valid;
  logic [  1:0][         13:0] bank_ident;
  logic                        pick_link;
  logic                        last_link_q;
  logic                        read_link_q;

  packetizer_reader_queue #(
      .SizeWidth(SizeWidth),
      .MaxSize  ((1 << SizeWidth) - 1),
      .Region   (1)
  ) u_bank0 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pop_i       (bank_pop[0]),
      .read_i      (bank_read[0]),
      .free_i      (bank_free[0]),
      .valid_o     (bank_valid[0]),
      .more_o      (bank_more[0]),
      .next_void_o (),
      .void_o      (bank_void[0]),
      .size_o      (bank_size[0]),
      .read_valid_o(bank_read_valid[0]),
      .read_ident_o(bank_ident[0])
  );

  packetizer_reader_queue #(
      .SizeWidth(SizeWidth),
      .MaxSize  ((1 << SizeWidth) - 1),
      .Region   (2)
  ) u_bank1 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pop_i       (bank_pop[1]),
      .read_i      (bank_read[1]),
      .free_i      (bank_free[1]),
      .valid_o     (bank_valid[1]),
      .more_o      (bank_more[1]),
      .next_void_o (),
      .void_o      (bank_void[1]),
      .size_o      (bank_size[1]),
      .read_valid_o(bank_read_valid[1]),
      .read_ident_o(bank_ident[1])
  );

  // Take the banks in turn while both have packets, as the real region does
  assign pick_link = bank_valid[1] && (!bank_valid[0] || !last_link_q);
  assign desc_valid_o = |bank_valid;
  assign desc_next_valid_o = |bank_more || &bank_valid;
  assign desc_void_o = bank_void[pick_link];
  assign desc_size_o = bank_size[pick_link];

  // Free a read beat at once and a void packet at its pop
  for (genvar e = 0; e < 2; e++) begin : g_bank
    assign bank_pop[e] = desc_pop_i && pick_link == 1'(e);
    assign bank_read[e] = read_en_i && read_link_q == 1'(e);
    assign bank_free[e] = (SizeWidth + 1)'(bank_read[e]) +
        (SizeWidth + 1)'(bank_pop[e] && bank_void[e] ? bank_size[e] : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_link_q <= 1'b0;
      read_link_q <= 1'b0;
    end else if (desc_pop_i) begin
      last_link_q <= pick_link;
      if (!desc_void_o) begin
        read_link_q <= pick_link;
      end
    end
  end

  assign idle_data = packetizer_reader_formal.idle_data[1];
  assign read_valid_o = |bank_read_valid;
  assign read_data_o = bank_read_valid[1] ? 512'(bank_ident[1]) :
      bank_read_valid[0] ? 512'(bank_ident[0]) : idle_data;

  assign init_done_o = 1'b1;
  assign ecc_o = '0;
  assign drop_o = '0;

endmodule

// Dump region with the ports of the real one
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

  logic [511:0] idle_data;
  logic         read_valid;
  logic [ 13:0] read_ident;

  // Take dumps of up to 57 beats, a header and 56 payload beats
  packetizer_reader_queue #(
      .SizeWidth(SizeWidth),
      .FreeWidth(SlotWidth + 1),
      .MaxSize  (ebc_pkg::SpecBeatsFull + 1),
      .Region   (3)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pop_i       (desc_pop_i),
      .read_i      (read_en_i),
      .free_i      (read_free_i),
      .valid_o     (desc_valid_o),
      .more_o      (desc_next_valid_o),
      .next_void_o (desc_next_void_o),
      .void_o      (desc_void_o),
      .size_o      (desc_size_o),
      .read_valid_o(read_valid),
      .read_ident_o(read_ident)
  );

  assign idle_data = packetizer_reader_formal.idle_data[2];
  assign read_valid_o = read_valid;
  assign read_data_o = read_valid ? 512'(read_ident) : idle_data;

  assign init_done_o = 1'b1;
  assign ecc_o = '0;
  assign drop_o = '0;

endmodule

module packetizer_reader_formal (
    input logic              clk,
    input logic              tready,
    input logic [3:0]        push,
    input logic [3:0]        push_void,
    input logic [3:0][  5:0] push_size,
    input logic [3:0]        idle_void,
    input logic [3:0]        idle_next_void,
    input logic [3:0][  5:0] idle_size,
    input logic [2:0][511:0] idle_data
);

  import ebc_pkg::*;

  localparam int unsigned NumStreams = 1;
  localparam int unsigned IdentWidth = 14;
  localparam int unsigned Queues = 4;
  localparam int unsigned BoardDepth = 8;
  localparam int unsigned CountWidth = 4;

  typedef logic [CountWidth-1:0] place_t;

  // Fields of a beat's name
  typedef struct packed {
    logic       last;
    logic [5:0] beat;
    logic [3:0] number;
    logic [1:0] region;
    logic       marker;
  } ident_t;

  logic           started_q = 1'b0;
  logic           rst_n;
  logic           tvalid;
  logic   [511:0] tdata;
  logic           tlast;
  ident_t         out_ident;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  ebc_packetizer #(
      .NumStreams        (NumStreams),
      .MaxLog2N          (10),
      .SkewRows          (256),
      .SpectrometerEnable(1'b1)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         ('0),
      .node_id_i      ('0),
      .chan_valid_i   ('0),
      .chan_i         ('0),
      .tail_i         ('0),
      .spec_valid_i   ('0),
      .spec_i         ('0),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .inject_i       ('0),
      .init_done_o    (),
      .ecc_o          (),
      .drop_o         (),
      .beam_drop_o    (),
      .spec_drop_o    ()
  );

  // Queue signals, antenna, beam bank 0, beam bank 1 and dumps
  logic   [Queues-1:0]       q_read;
  logic   [Queues-1:0]       q_pop;
  logic   [Queues-1:0]       q_void;
  logic   [Queues-1:0][13:0] q_ident;
  logic   [Queues-1:0][ 3:0] q_level;
  logic   [Queues-1:0]       q_ahead_valid;
  logic   [Queues-1:0]       q_ahead_void;
  ident_t                    read_ident;
  logic                      read_any;

  assign q_read[0]  = dut.u_region.u_queue.read_i;
  assign q_read[1]  = dut.u_beams.u_bank0.read_i;
  assign q_read[2]  = dut.u_beams.u_bank1.read_i;
  assign q_read[3]  = dut.g_spectrum.u_spectrum.u_queue.read_i;
  assign q_pop[0]   = dut.u_region.u_queue.pop_i;
  assign q_pop[1]   = dut.u_beams.u_bank0.pop_i;
  assign q_pop[2]   = dut.u_beams.u_bank1.pop_i;
  assign q_pop[3]   = dut.g_spectrum.u_spectrum.u_queue.pop_i;
  assign q_void[0]  = dut.u_region.u_queue.void_o;
  assign q_void[1]  = dut.u_beams.u_bank0.void_o;
  assign q_void[2]  = dut.u_beams.u_bank1.void_o;
  assign q_void[3]  = dut.g_spectrum.u_spectrum.u_queue.void_o;
  assign q_ident[0] = dut.u_region.u_queue.ident;
  assign q_ident[1] = dut.u_beams.u_bank0.ident;
  assign q_ident[2] = dut.u_beams.u_bank1.ident;
  assign q_ident[3] = dut.g_spectrum.u_spectrum.u_queue.ident;
  assign q_level[0] = dut.u_region.u_queue.level;
  assign q_level[1] = dut.u_beams.u_bank0.level;
  assign q_level[2] = dut.u_beams.u_bank1.level;
  assign q_level[3] = dut.g_spectrum.u_spectrum.u_queue.level;
  assign q_ahead_valid[0] = dut.u_region.u_queue.ahead_valid;
  assign q_ahead_valid[1] = dut.u_beams.u_bank0.ahead_valid;
  assign q_ahead_valid[2] = dut.u_beams.u_bank1.ahead_valid;
  assign q_ahead_valid[3] = dut.g_spectrum.u_spectrum.u_queue.ahead_valid;
  assign q_ahead_void[0] = dut.u_region.u_queue.ahead_void;
  assign q_ahead_void[1] = dut.u_beams.u_bank0.ahead_void;
  assign q_ahead_void[2] = dut.u_beams.u_bank1.ahead_void;
  assign q_ahead_void[3] = dut.g_spectrum.u_spectrum.u_queue.ahead_void;

  // Name the beat read in this cycle
  always_comb begin
    read_ident = '0;
    for (int q = 0; q < int'(Queues); q++) begin
      if (q_read[q]) begin
        read_ident = q_ident[q];
      end
    end
  end

  assign read_any  = |q_read;
  assign out_ident = tdata[IdentWidth-1:0];

  // Record every beat read, in read order
  ident_t [BoardDepth-1:0] board_q;
  place_t                  read_count_q;
  place_t                  out_count_q;
  place_t                  in_flight;
  logic                    out_taken;
  ident_t                  out_expected;
  logic                    open_q;
  logic   [           1:0] open_region_q;

  assign out_taken = tvalid && tready;
  assign in_flight = read_count_q - out_count_q;
  assign out_expected = board_q[out_count_q[2:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q  <= '0;
      out_count_q   <= '0;
      open_q        <= 1'b0;
      open_region_q <= '0;
    end else begin
      if (read_any) begin
        read_count_q  <= read_count_q + 1'b1;
        open_q        <= !read_ident.last;
        open_region_q <= read_ident.region;
      end
      if (out_taken) begin
        out_count_q <= out_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_any) begin
      board_q[read_count_q[2:0]] <= read_ident;
    end
  end

  // Hold the output of the last cycle for the handshake check
  logic         tvalid_q;
  logic         tready_q;
  logic [511:0] tdata_q;
  logic         tlast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      tready_q <= 1'b0;
      tlast_q  <= 1'b0;
    end else begin
      tvalid_q <= tvalid;
      tready_q <= tready;
      tlast_q  <= tlast;
    end
  end

  ident_t out_ident_q;

  always_ff @(posedge clk) tdata_q <= tdata;

  assign out_ident_q = tdata_q[IdentWidth-1:0];

  // Follow the offers and pops for the rate check
  localparam int unsigned History = 7;

  logic               ready_always_q;
  logic               offered;
  logic               void_pop;
  logic [ Queues-1:0] skip_seen_q;
  logic [History-1:0] offered_q;
  logic [History-1:0] void_pop_q;
  logic [History-1:0] read_q;
  logic [History-1:0] read_last_q;
  logic [ Queues-1:0] pop_last_q;

  // Offer a packet when one waits behind every head being popped, a whole
  // one for the antenna and dump regions, whose void packets take no turn
  assign offered = (q_ahead_valid[0] && !q_ahead_void[0]) ||
      (5'(q_level[1]) + 5'(q_level[2]) - 5'(q_pop[1]) - 5'(q_pop[2])) != '0 ||
      (q_ahead_valid[3] && !q_ahead_void[3]);
  assign void_pop = |(q_pop[2:1] & q_void[2:1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_always_q <= 1'b1;
      offered_q      <= '0;
      void_pop_q     <= '0;
      read_q         <= '0;
      read_last_q    <= '0;
      pop_last_q     <= '0;
      skip_seen_q    <= '0;
    end else begin
      pop_last_q     <= q_pop;
      skip_seen_q    <= q_ahead_valid & q_ahead_void & 4'b1001;
      ready_always_q <= ready_always_q && tready;
      offered_q      <= {offered_q[History-2:0], offered};
      void_pop_q     <= {void_pop_q[History-2:0], void_pop};
      read_q         <= {read_q[History-2:0], read_any};
      read_last_q    <= {read_last_q[History-2:0], read_any && read_ident.last};
    end
  end

  always_comb begin
    if (started_q) begin
      // Read one region at a time, a packet's beats together and from its first
      assert ((q_read & (q_read - 1'b1)) == '0);
      if (read_any) begin
        assert (read_ident.marker);
        assert (open_q ? read_ident.region == open_region_q : read_ident.beat == '0);
      end

      // Check that every beat read leaves once, in read order, framed by TLAST
      assert (in_flight <= place_t'(BoardDepth));
      if (tvalid) begin
        assert (in_flight != '0);
        assert (out_ident == out_expected);
        assert (tlast == out_expected.last);
      end

      // Hold TDATA and TLAST while TVALID waits for TREADY
      if (tvalid_q && !tready_q) begin
        assert (tvalid && tdata == tdata_q && tlast == tlast_q);
      end

      // Pop a void antenna or dump packet in the cycle after it reaches the head
      assert ((skip_seen_q & ~q_pop) == '0);

      // Leave no gap between reads but for a packet's end with no whole
      // packet offered for the pick, or a void beam packet popped
      if (ready_always_q && read_q[0] && !read_any) begin
        assert (read_last_q[0] && (!offered_q[1] || void_pop_q[0]));
      end

      // Send a beat five cycles after its read, and so leave no gap on TVALID
      // after a beat but where the reads had one
      if (ready_always_q) begin
        assert (tvalid == read_q[4]);
      end
      if (ready_always_q && tvalid_q && !tvalid) begin
        assert (tlast_q && (!offered_q[6] || void_pop_q[5]));
      end

      // Check the rate rule of each earlier cycle that the history holds
      for (int step = 0; step < int'(History) - 2; step++) begin
        if (ready_always_q && read_q[step+1] && !read_q[step]) begin
          assert (read_last_q[step+1] && (!offered_q[step+2] || void_pop_q[step+1]));
        end
      end
      if (ready_always_q && tvalid) begin
        assert (tlast == read_last_q[4]);
      end

`ifdef READER_COVER
      // Reach a pop of one region in two cycles in a row
      cover (q_pop[0] && pop_last_q[0]);
      cover ((q_pop[1] || q_pop[2]) && (pop_last_q[1] || pop_last_q[2]));
      cover (q_pop[3] && pop_last_q[3]);

      // Reach the last beat of a packet of every region and bank on TDATA
      for (int q = 0; q < int'(Queues); q++) begin
        cover (tvalid && tready && tlast && out_ident.region == 2'(q));
      end

      // Reach a read two cycles after a void beam packet's pop, a held beat, and
      // two one-beat packets of one region back to back on TDATA
      cover (read_any && void_pop_q[1]);
      cover (tvalid_q && !tready_q && tvalid && tready);
      cover (ready_always_q && tvalid_q && tlast_q && out_ident_q.beat == '0 && tvalid && tlast &&
             out_ident.beat == '0 && out_ident.region == out_ident_q.region);

      // Reach void packets freed with the last read ahead of them, two freed
      // at once, and an antenna packet read right after the packet two places
      // ahead of it, with no cycle for the void packet between
      cover (q_read[0] && dut.u_region.u_queue.skip != '0);
      cover (q_read[3] && dut.g_spectrum.u_spectrum.u_queue.skip != '0);
      cover (dut.u_region.u_queue.skip_count == 4'd2);
      cover (dut.g_spectrum.u_spectrum.u_queue.skip_count == 4'd2);
      cover (ready_always_q && read_any && read_q[0] && read_ident.region == 2'd0 &&
             board_q[3'(read_count_q-1'b1)].region == 2'd0 &&
             read_ident.number == board_q[3'(read_count_q-1'b1)].number + 4'd2);
`endif
    end
  end

  // Tie the reader's state to the queues, so that the induction closes
  logic [       1:0]            reading;
  logic [Queues-1:0]            q_at_popped;
  logic [Queues-1:0]            q_at_void;
  logic [Queues-1:0][5:0]       q_at_size;
  logic [Queues-1:0][5:0]       q_offset;
  logic [Queues-1:0][1:0]       q_read_q;
  logic [Queues-1:0][1:0][13:0] q_ident_q;
  logic [Queues-1:0]            q_owner;
  logic [Queues-1:0][3:0]       q_free_d;
  logic [Queues-1:0][3:0]       q_head;
  logic [Queues-1:0][5:0]       q_offset_d;
  logic [       2:0]            out_held;
  logic [       3:0]            slot_place;
  logic [       1:0][9:0]       skip_held;
  logic [       1:0]            skip_all_void;
  logic [       3:0]            skip_entry;

  // Name the region that the reader reads
  assign reading = dut.read_spec_q ? 2'd3 :
      dut.read_beam_q ? 2'(dut.u_beams.read_link_q) + 2'd1 : 2'd0;

  assign q_at_popped[0] = dut.u_region.u_queue.at_popped;
  assign q_at_popped[1] = dut.u_beams.u_bank0.at_popped;
  assign q_at_popped[2] = dut.u_beams.u_bank1.at_popped;
  assign q_at_popped[3] = dut.g_spectrum.u_spectrum.u_queue.at_popped;
  assign q_at_void[0] = dut.u_region.u_queue.at_void;
  assign q_at_void[1] = dut.u_beams.u_bank0.at_void;
  assign q_at_void[2] = dut.u_beams.u_bank1.at_void;
  assign q_at_void[3] = dut.g_spectrum.u_spectrum.u_queue.at_void;
  assign q_at_size[0] = 6'(dut.u_region.u_queue.at_size);
  assign q_at_size[1] = 6'(dut.u_beams.u_bank0.at_size);
  assign q_at_size[2] = 6'(dut.u_beams.u_bank1.at_size);
  assign q_at_size[3] = 6'(dut.g_spectrum.u_spectrum.u_queue.at_size);
  assign q_free_d[0] = dut.u_region.u_queue.free_d;
  assign q_free_d[1] = dut.u_beams.u_bank0.free_d;
  assign q_free_d[2] = dut.u_beams.u_bank1.free_d;
  assign q_free_d[3] = dut.g_spectrum.u_spectrum.u_queue.free_d;
  assign q_head[0] = dut.u_region.u_queue.head_q;
  assign q_head[1] = dut.u_beams.u_bank0.head_q;
  assign q_head[2] = dut.u_beams.u_bank1.head_q;
  assign q_head[3] = dut.g_spectrum.u_spectrum.u_queue.head_q;
  assign q_offset_d[0] = 6'(dut.u_region.u_queue.offset_d);
  assign q_offset_d[1] = 6'(dut.u_beams.u_bank0.offset_d);
  assign q_offset_d[2] = 6'(dut.u_beams.u_bank1.offset_d);
  assign q_offset_d[3] = 6'(dut.g_spectrum.u_spectrum.u_queue.offset_d);
  assign q_offset[0] = 6'(dut.u_region.u_queue.offset_q);
  assign q_offset[1] = 6'(dut.u_beams.u_bank0.offset_q);
  assign q_offset[2] = 6'(dut.u_beams.u_bank1.offset_q);
  assign q_offset[3] = 6'(dut.g_spectrum.u_spectrum.u_queue.offset_q);
  assign q_read_q[0] = dut.u_region.u_queue.read_q;
  assign q_read_q[1] = dut.u_beams.u_bank0.read_q;
  assign q_read_q[2] = dut.u_beams.u_bank1.read_q;
  assign q_read_q[3] = dut.g_spectrum.u_spectrum.u_queue.read_q;
  assign q_ident_q[0] = {dut.u_region.u_queue.ident_q[1], dut.u_region.u_queue.ident_q[0]};
  assign q_ident_q[1] = {dut.u_beams.u_bank0.ident_q[1], dut.u_beams.u_bank0.ident_q[0]};
  assign q_ident_q[2] = {dut.u_beams.u_bank1.ident_q[1], dut.u_beams.u_bank1.ident_q[0]};
  assign q_ident_q[3] = {
    dut.g_spectrum.u_spectrum.u_queue.ident_q[1], dut.g_spectrum.u_spectrum.u_queue.ident_q[0]
  };

  // Give each packet taken and not yet freed its holder, the read or a void skip
  always_comb begin
    for (int q = 0; q < int'(Queues); q++) begin
      q_owner[q] = dut.read_active_q && reading == 2'(q);
    end
    q_owner[0] = q_owner[0] || dut.skip_antenna_q != '0;
    q_owner[3] = q_owner[3] || dut.skip_spec_q != '0;
  end

  assign out_held = 3'(dut.out_head_valid_q) + 3'(dut.out_spare_valid_q);

  // Add up the void packets taken behind any packet being read, antenna and dumps
  always_comb begin
    skip_held = '0;
    skip_all_void = '1;
    skip_entry = '0;
    for (int entry = 0; entry < 4; entry++) begin
      skip_entry = dut.u_region.u_queue.free_q + 4'(dut.read_active_q && reading == 2'd0) + 4'(entry);
      if (4'(skip_entry - dut.u_region.u_queue.free_q) <
          4'(dut.u_region.u_queue.head_q - dut.u_region.u_queue.free_q)) begin
        skip_held[0] = skip_held[0] + 10'(dut.u_region.u_queue.size_q[2'(skip_entry)]);
        skip_all_void[0] = skip_all_void[0] && dut.u_region.u_queue.void_q[2'(skip_entry)];
      end
      skip_entry = dut.g_spectrum.u_spectrum.u_queue.free_q +
          4'(dut.read_active_q && reading == 2'd3) + 4'(entry);
      if (4'(skip_entry - dut.g_spectrum.u_spectrum.u_queue.free_q) <
          4'(dut.g_spectrum.u_spectrum.u_queue.head_q - dut.g_spectrum.u_spectrum.u_queue.free_q)) begin
        skip_held[1] = skip_held[1] + 10'(dut.g_spectrum.u_spectrum.u_queue.size_q[2'(skip_entry)]);
        skip_all_void[1] = skip_all_void[1] && dut.g_spectrum.u_spectrum.u_queue.void_q[2'(skip_entry)];
      end
    end
  end

  // Match a stage word to a recorded beat
  function automatic logic word_matches(logic [512:0] word, ident_t ident);
    return word[512] == ident.last && word[IdentWidth-1:0] == ident;
  endfunction

  always_comb begin
    slot_place = '0;
    if (started_q) begin
      // Read from one place, and hold each taken packet in exactly one
      assert (!(dut.read_spec_q && dut.read_beam_q));
      assert (32'(dut.descriptor_pick_q) + 32'(dut.beam_desc_pop_q) + 32'(dut.spec_pick_q) <= 1);
      assert (!dut.descriptor_pick_q || dut.descriptor_pop_q);
      assert (!dut.spec_pick_q || dut.spec_desc_pop_q);

      // Pick only whole antenna and dump packets, and skip only void ones
      assert (!(dut.descriptor_pick_q && dut.descriptor_void));
      assert (!(dut.spec_pick_q && dut.spec_desc_void));
      assert (!(dut.descriptor_pop_q && !dut.descriptor_pick_q && !dut.descriptor_void));
      assert (!(dut.spec_desc_pop_q && !dut.spec_pick_q && !dut.spec_desc_void));

      // Free every packet ahead of a whole packet by the end of its pop
      for (int q = 0; q < int'(Queues); q++) begin
        if (q_pop[q] && !q_void[q]) begin
          assert (q_free_d[q] == q_head[q] && q_offset_d[q] == '0);
        end
      end
      assert (4'(q_head[1] - dut.u_beams.u_bank0.free_q) <= 4'd1);
      assert (4'(q_head[2] - dut.u_beams.u_bank1.free_q) <= 4'd1);
      for (int q = 0; q < int'(Queues); q++) begin
        assert (q_at_popped[q] == q_owner[q]);
        if (!(dut.read_active_q && reading == 2'(q))) begin
          assert (q_offset[q] == '0);
        end
      end
      if (dut.read_active_q) begin
        assert (!q_at_void[reading]);
        assert (6'(dut.read_left_q) == q_at_size[reading] - q_offset[reading]);
        assert (open_q == (q_offset[reading] != '0));
        assert (!open_q || open_region_q == reading);
      end else begin
        assert (!open_q);
      end

      // Hold the void packets taken behind the read in the skip counts
      assert (skip_all_void[0] && 32'(skip_held[0]) == 32'(dut.skip_antenna_q));
      assert (skip_all_void[1] && 32'(skip_held[1]) == 32'(dut.skip_spec_q));

      // Pop only in the cycle of the last read of the packet before
      if (dut.picked_any && dut.read_active_q) begin
        assert (dut.read_issue && dut.read_last);
      end

      // Tie the read tags to the queues' reads in flight
      for (int stage = 0; stage < 2; stage++) begin
        assert ((32'(q_read_q[0][stage]) + 32'(q_read_q[1][stage]) + 32'(q_read_q[2][stage]) +
                 32'(q_read_q[3][stage])) <= 1);
        assert (dut.tag_valid_q[stage] == (q_read_q[0][stage] || q_read_q[1][stage] ||
                                            q_read_q[2][stage] || q_read_q[3][stage]));
        assert (dut.tag_beam_q[stage] == (q_read_q[1][stage] || q_read_q[2][stage]));
        assert (dut.tag_spec_q[stage] == q_read_q[3][stage]);
      end

      // Keep the stage counts, pointers and output registers consistent
      assert (32'(dut.stage_claimed_q) == 32'(dut.u_stage.level_q) + 32'(dut.tag_valid_q[0]) +
              32'(dut.tag_valid_q[1]) + 32'(dut.stage_write_q));
      assert (dut.stage_fill_q == dut.u_stage.level_q);
      assert (32'(dut.u_stage.level_q) <= 6);
      assert (32'(dut.u_stage.rd_ptr_q) < 6 && 32'(dut.u_stage.wr_ptr_q) < 6);
      assert (32'(dut.u_stage.wr_ptr_q) ==
              (32'(dut.u_stage.rd_ptr_q) + 32'(dut.u_stage.level_q)) % 6);
      assert (!dut.out_spare_valid_q || dut.out_head_valid_q);

      // Place every beat in flight at its place in read order
      assert (32'(in_flight) == 32'(out_held) + 32'(dut.u_stage.level_q) + 32'(dut.stage_write_q) +
              32'(dut.tag_valid_q[0]) + 32'(dut.tag_valid_q[1]));
      if (dut.out_head_valid_q) begin
        assert (word_matches(dut.out_head_q, board_q[3'(out_count_q)]));
      end
      if (dut.out_spare_valid_q) begin
        assert (word_matches(dut.out_spare_q, board_q[3'(out_count_q+1'b1)]));
      end
      for (int slot = 0; slot < 6; slot++) begin
        slot_place = 4'((slot + 6 - int'(dut.u_stage.rd_ptr_q)) % 6);
        if (32'(slot_place) < 32'(dut.u_stage.level_q)) begin
          assert (word_matches(dut.u_stage.mem_q[slot],
                               board_q[3'(out_count_q+4'(out_held)+slot_place)]));
        end
      end
      if (dut.stage_write_q) begin
        assert (word_matches(dut.stage_word_q,
                             board_q[3'(out_count_q+4'(out_held)+4'(dut.u_stage.level_q))]));
      end
      for (int q = 0; q < int'(Queues); q++) begin
        if (q_read_q[q][1]) begin
          assert (q_ident_q[q][1] == board_q[3'(read_count_q-4'(dut.tag_valid_q[0])-1'b1)]);
          assert (dut.tag_last_q[1] == board_q[3'(read_count_q-4'(dut.tag_valid_q[0])-1'b1)].last);
        end
        if (q_read_q[q][0]) begin
          assert (q_ident_q[q][0] == board_q[3'(read_count_q-1'b1)]);
          assert (dut.tag_last_q[0] == board_q[3'(read_count_q-1'b1)].last);
        end
      end

      // Hold the output path to one beat a cycle while TREADY has stayed high
      if (ready_always_q) begin
        assert (!dut.out_spare_valid_q);
        assert (dut.tag_valid_q[0] == read_q[0] && dut.tag_valid_q[1] == read_q[1]);
        assert (dut.stage_write_q == read_q[2] && 32'(dut.u_stage.level_q) == 32'(read_q[3]));
        assert (dut.out_head_valid_q == read_q[4]);
        assert ((read_last_q & ~read_q) == '0);
        assert (!dut.tag_valid_q[0] || dut.tag_last_q[0] == read_last_q[0]);
        assert (!dut.tag_valid_q[1] || dut.tag_last_q[1] == read_last_q[1]);
        assert (!dut.stage_write_q || dut.stage_word_q[512] == read_last_q[2]);
        assert (dut.u_stage.level_q == '0 ||
                dut.u_stage.mem_q[dut.u_stage.rd_ptr_q][512] == read_last_q[3]);
        assert (!dut.out_head_valid_q || dut.out_head_q[512] == read_last_q[4]);
      end

      // Pop whenever a packet was offered while the window was open
      if (offered_q[0] && (!dut.read_active_q ||
                           (dut.read_left_q == 6'd1 && 32'(dut.stage_claimed_q) < 6))) begin
        assert (dut.picked_any);
      end
    end
  end

endmodule
