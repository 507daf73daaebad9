// Beam region of the output FIFO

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

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned LinkWidth = NumLinks > 1 ? $clog2(NumLinks) : 1;
  localparam int unsigned BankSlotWidth = $clog2(2 * Packets);
  localparam int unsigned EntryDepth = 6;
  localparam int unsigned AdmitLevel = 3;
  localparam int unsigned DescriptorDepth = Packets;
  localparam int unsigned DescriptorWidth = SizeWidth + 2;
  localparam int unsigned PacketCountWidth = $clog2(DescriptorDepth + 1);
  localparam logic [SizeWidth-1:0] SizeC8 = SizeWidth'(AntennaBeatsC8 + 1);
  localparam logic [SizeWidth-1:0] SizeC4 = SizeWidth'(AntennaBeatsC4 + 1);
  localparam logic [SizeWidth-1:0] SizeSkip = SizeWidth'(1);

  typedef logic [BankSlotWidth-1:0] slot_t;
  typedef logic [LinkWidth-1:0] link_t;

  // A finished packet of one engine
  typedef struct packed {
    logic                 ram_error;
    logic                 void_packet;
    logic [SizeWidth-1:0] size;
  } descriptor_t;

  // Entries at the head of each engine queue
  logic        [NumLinks-1:0] head_valid;
  logic        [NumLinks-1:0] head_header;
  logic        [NumLinks-1:0] head_close;
  logic        [NumLinks-1:0] head_last;
  logic        [NumLinks-1:0] head_ram_error;
  out_fmt_e                   head_fmt        [NumLinks];
  logic        [         3:0] head_beat       [NumLinks];
  logic        [       511:0] head_data       [NumLinks];
  logic        [NumLinks-1:0] refused;

  // Bank of each engine
  logic        [NumLinks-1:0] bank_init_done;
  logic        [NumLinks-1:0] bank_read_valid;
  logic        [OutWidth-1:0] bank_read_data  [NumLinks];
  logic        [NumLinks-1:0] bank_desc_valid;
  logic        [NumLinks-1:0] bank_desc_more;
  descriptor_t                bank_desc       [NumLinks];
  logic        [NumLinks-1:0] bank_desc_pop;

  // Read side
  link_t                      pick_link;
  link_t                      last_link_q;
  link_t                      read_link_q;
  descriptor_t                desc;
  logic                       error_header_q;
  logic        [         2:1] error_read_q;
  out_hdr_t                   error_flag;
  logic        [OutWidth-1:0] ram_read_data;

  for (genvar e = 0; e < NumLinks; e++) begin : g_engine
    logic                                        header;
    logic                                        alloc;
    logic                                        fits;
    logic                                        packets_full;
    logic                                        alloc_refused;
    logic                                        write_beat;
    logic                                        close_now;
    logic                                        discard;
    logic                                        done;
    logic        [                SizeWidth-1:0] alloc_size;
    logic        [                  SizeWidth:0] free;
    slot_t                                       alloc_addr;
    slot_t                                       read_addr;
    logic                                        space_empty;
    logic                                        reserved_q;
    logic                                        dropping_q;
    slot_t                                       base_q;
    logic        [                SizeWidth-1:0] size_q;
    logic        [                          2:0] drop_owed_q;
    logic        [         PacketCountWidth-1:0] packets_q;
    logic                                        write_en_q;
    slot_t                                       write_addr_q;
    logic        [                 OutWidth-1:0] write_data_q;
    logic                                        mark_q;
    logic                                        desc_ready;
    descriptor_t                                 mark_desc_q;
    logic        [$clog2(DescriptorDepth+1)-1:0] desc_level;

    ebc_packetizer_beam #(
        .QueueDepth(EntryDepth),
        .AdmitLevel(AdmitLevel)
    ) u_engine (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .enable_i         (enable_i),
        .ready_i          (init_done_o),
        .node_id_i        (node_id_i),
        .flit_i           (tail_i[e]),
        .entry_valid_o    (head_valid[e]),
        .entry_header_o   (head_header[e]),
        .entry_close_o    (head_close[e]),
        .entry_last_o     (head_last[e]),
        .entry_ram_error_o(head_ram_error[e]),
        .entry_fmt_o      (head_fmt[e]),
        .entry_beat_o     (head_beat[e]),
        .entry_data_o     (head_data[e]),
        .entry_pop_i      (head_valid[e]),
        .refused_o        (refused[e])
    );

    // Every entry leaves its queue in the cycle it reaches the head, because
    // the bank's write port belongs to this engine alone. A header takes its
    // space and is written at once, a skip header being the whole packet.
    assign header = head_valid[e] && head_header[e];
    assign alloc = header && fits;
    assign alloc_refused = header && !fits;
    assign write_beat = head_valid[e] && !head_header[e] && !head_close[e] && reserved_q;
    assign close_now = head_valid[e] && head_close[e] && reserved_q;
    assign discard = head_valid[e] && !head_header[e] && dropping_q;
    assign done = (alloc || write_beat) && head_last[e];

    // Check the space of the header
    assign alloc_size = head_last[e] ? SizeSkip : head_fmt[e] == FmtC8 ? SizeC8 : SizeC4;
    assign packets_full = packets_q == PacketCountWidth'(DescriptorDepth);

    // Give back the beats of a read, or of a void packet as it is skipped
    assign free = (SizeWidth + 1)'(read_en_i && read_link_q == link_t'(e)) +
        (SizeWidth + 1)'(bank_desc_pop[e] && bank_desc[e].void_packet ? bank_desc[e].size : '0);

    ebc_packetizer_space #(
        .SlotWidth(BankSlotWidth),
        .SizeWidth(SizeWidth)
    ) u_space (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .size_i      (alloc_size),
        .full_i      (packets_full),
        .alloc_i     (alloc),
        .free_i      (free),
        .fits_o      (fits),
        .alloc_addr_o(alloc_addr),
        .read_addr_o (read_addr),
        .empty_o     (space_empty)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserved_q <= 1'b0;
        dropping_q <= 1'b0;
        base_q <= '0;
        size_q <= '0;
        packets_q <= '0;
      end else begin
        // Open a packet, or drop it whole
        if (header) begin
          dropping_q <= !fits && !head_last[e];
          reserved_q <= fits && !head_last[e];
          base_q <= alloc_addr;
          size_q <= alloc_size;
        end
        if ((write_beat || close_now) && head_last[e]) begin
          reserved_q <= 1'b0;
        end
        if (discard && head_last[e]) begin
          dropping_q <= 1'b0;
        end

        // Count the packets that hold space or a descriptor
        packets_q <= packets_q + PacketCountWidth'(alloc) - PacketCountWidth'(bank_desc_pop[e]);
      end
    end

    // Register the write, a header at the new space
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_en_q   <= 1'b0;
        write_addr_q <= '0;
      end else begin
        write_en_q <= alloc || write_beat;
        if (header) begin
          write_addr_q <= alloc_addr;
        end else begin
          write_addr_q <= base_q + slot_t'(1) + slot_t'(head_beat[e]);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      write_data_q <= head_data[e];
    end

    ebc_ram_1r1w #(
        .DataWidth(OutWidth),
        .Depth    (1 << BankSlotWidth),
        .Group    (RamOutFifo)
    ) u_ram (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .inject_i   (inject_i),
        .init_done_o(bank_init_done[e]),
        .wr_en_i    (write_en_q),
        .wr_addr_i  (write_addr_q),
        .wr_data_i  (write_data_q),
        .rd_en_i    (read_en_i && read_link_q == link_t'(e)),
        .rd_addr_i  (read_addr),
        .rd_valid_o (bank_read_valid[e]),
        .rd_data_o  (bank_read_data[e]),
        .err_o      (ecc_o[e])
    );

    // Finish a packet once its last beat is in the RAM, a void one at once
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mark_q <= 1'b0;
        mark_desc_q <= '0;
      end else begin
        mark_q <= done || close_now;
        mark_desc_q.ram_error <= write_beat && head_ram_error[e];
        mark_desc_q.void_packet <= close_now;
        mark_desc_q.size <= header ? alloc_size : size_q;
      end
    end

    ebc_fifo_sync #(
        .Width(DescriptorWidth),
        .Depth(DescriptorDepth)
    ) u_descriptors (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (1'b0),
        .wr_valid_i(mark_q),
        .wr_ready_o(desc_ready),
        .wr_data_i (mark_desc_q),
        .rd_valid_o(bank_desc_valid[e]),
        .rd_ready_i(bank_desc_pop[e]),
        .rd_data_o (bank_desc[e]),
        .level_o   (desc_level)
    );

    // Pay out drops one per cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drop_owed_q <= '0;
        drop_o[e]   <= 1'b0;
      end else begin
        drop_owed_q <= drop_owed_q + 3'(refused[e]) + 3'(alloc_refused) + 3'(close_now) -
            3'(drop_owed_q != '0);
        drop_o[e] <= drop_owed_q != '0;
      end
    end

    assign bank_desc_more[e] = desc_level > ($clog2(DescriptorDepth + 1))'(1);

    `EBC_ASSERT_NEVER(entry_unowned_a,
                      head_valid[e] && !head_header[e] && !reserved_q && !dropping_q, clk_i, rst_ni)
    `EBC_ASSERT_NEVER(header_while_open_a, header && (reserved_q || dropping_q), clk_i, rst_ni)
    `EBC_ASSERT_NEVER(close_without_last_a, close_now && !head_last[e], clk_i, rst_ni)
    `EBC_ASSERT_NEVER(descriptor_overflow_a, mark_q && !desc_ready, clk_i, rst_ni)
    `EBC_ASSERT_NEVER(read_empty_a, read_en_i && read_link_q == link_t'(e) && space_empty, clk_i,
                      rst_ni)
    `EBC_ASSERT_NEVER(drop_owed_overflow_a, drop_owed_q == 3'd7, clk_i, rst_ni)
  end

  // Take the engines in turn while both have packets
  assign pick_link = bank_desc_valid[1] && (!bank_desc_valid[0] || last_link_q == 1'b0);
  assign desc = bank_desc[pick_link];
  assign desc_valid_o = |bank_desc_valid;

  // Offer a second packet of either bank behind the one that is popped
  assign desc_next_valid_o = |bank_desc_more || &bank_desc_valid;
  assign desc_void_o = desc.void_packet;
  assign desc_size_o = desc.size;

  always_comb begin
    bank_desc_pop = '0;
    bank_desc_pop[pick_link] = desc_pop_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_link_q <= '0;
      read_link_q <= '0;
    end else if (desc_pop_i) begin
      last_link_q <= pick_link;
      if (!desc.void_packet) begin
        read_link_q <= pick_link;
      end
    end
  end

  // Set the RAM error flag in the header of a packet that lost a row, as the
  // header is read. The header was written before the row was lost, and the
  // first read after a descriptor is taken is always its header.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_header_q <= 1'b0;
      error_read_q   <= '0;
    end else begin
      if (desc_pop_i) begin
        error_header_q <= !desc.void_packet && desc.ram_error;
      end else if (read_en_i) begin
        error_header_q <= 1'b0;
      end
      error_read_q <= {error_read_q[1], read_en_i && error_header_q};
    end
  end

  always_comb begin
    error_flag = '0;
    error_flag.flags[RingFlagRamError] = 1'b1;
  end

  assign ram_read_data = bank_read_valid[1] ? bank_read_data[1] : bank_read_data[0];
  assign read_valid_o  = |bank_read_valid;
  assign read_data_o   = ram_read_data | (error_read_q[2] ? OutWidth'(error_flag) : '0);
  assign init_done_o   = &bank_init_done;

  `EBC_ASSERT_INIT(two_engines_a, NumLinks == 2)
  `EBC_ASSERT_INIT(bank_beats_a, (1 << BankSlotWidth) == 2 * Packets)
  `EBC_ASSERT_INIT(bank_holds_packet_a, (1 << BankSlotWidth) >= 32'(SizeC8))
  `EBC_ASSERT_NEVER(pop_empty_a, desc_pop_i && !desc_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(error_header_unread_a, desc_pop_i && error_header_q, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(error_header_lost_a, error_read_q[2] && !read_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(both_banks_read_a, &bank_read_valid, clk_i, rst_ni)

endmodule
