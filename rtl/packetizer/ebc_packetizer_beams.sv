// Beam region of the output FIFO

module ebc_packetizer_beams #(
    parameter int unsigned NumLinks  = 2,
    parameter int unsigned SlotWidth = 8,
    parameter int unsigned SizeWidth = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 enable_i,
    input  logic                 [         15:0] node_id_i,
    input  ebc_pkg::tail_flit_t  [ NumLinks-1:0] tail_i,
    input  ebc_pkg::ecc_inject_t                 inject_i,
    output logic                                 init_done_o,
    output ebc_pkg::ecc_event_t                  ecc_o,
    output logic                                 desc_valid_o,
    input  logic                                 desc_pop_i,
    output logic                                 desc_void_o,
    output logic                 [SizeWidth-1:0] desc_size_o,
    input  logic                                 read_en_i,
    input  logic                 [  SizeWidth:0] read_free_i,
    output logic                                 read_valid_o,
    output logic                 [        511:0] read_data_o,
    output logic                 [ NumLinks-1:0] drop_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned Beats = 1 << SlotWidth;
  localparam int unsigned PointerWidth = SlotWidth + 1;
  localparam int unsigned EntryDepth = 6;
  localparam int unsigned AdmitLevel = 3;
  localparam int unsigned DescriptorDepth = Beats / (AntennaBeatsC4 + 1);
  localparam int unsigned DescriptorWidth = SizeWidth + 2;
  localparam int unsigned OrderDepth = DescriptorDepth;
  localparam int unsigned OrderIndexWidth = $clog2(OrderDepth);
  localparam int unsigned PacketCountWidth = $clog2(DescriptorDepth + 1);
  localparam int unsigned LinkWidth = NumLinks > 1 ? $clog2(NumLinks) : 1;
  localparam logic [SizeWidth-1:0] SizeC8 = SizeWidth'(AntennaBeatsC8 + 1);
  localparam logic [SizeWidth-1:0] SizeC4 = SizeWidth'(AntennaBeatsC4 + 1);
  localparam logic [SizeWidth-1:0] SizeSkip = SizeWidth'(1);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [OrderIndexWidth-1:0] order_index_t;
  typedef logic [OrderIndexWidth:0] order_pointer_t;
  typedef logic [LinkWidth-1:0] link_t;

  // Entries at the head of each engine queue
  logic           [                 NumLinks-1:0] head_valid;
  logic           [                 NumLinks-1:0] head_header;
  logic           [                 NumLinks-1:0] head_close;
  logic           [                 NumLinks-1:0] head_last;
  logic           [                 NumLinks-1:0] head_ram_error;
  out_fmt_e                                       head_fmt         [  NumLinks];
  logic           [                          3:0] head_beat        [  NumLinks];
  logic           [                        511:0] head_data        [  NumLinks];
  logic           [                 NumLinks-1:0] head_pop;
  logic           [                 NumLinks-1:0] refused;

  // Packet state of each engine
  logic           [                 NumLinks-1:0] reserved_q;
  logic           [                 NumLinks-1:0] dropping_q;
  slot_t                                          base_q           [  NumLinks];
  order_index_t                                   entry_q          [  NumLinks];
  logic           [                 NumLinks-1:0] alloc_req;
  logic           [                 NumLinks-1:0] skip_req;
  logic           [                 NumLinks-1:0] alloc_grant;
  logic           [                 NumLinks-1:0] alloc_refused;
  logic           [                 NumLinks-1:0] discard;
  logic           [                 NumLinks-1:0] close_now;
  logic           [                 NumLinks-1:0] write_req;
  logic           [                 NumLinks-1:0] write_grant;
  logic           [                          2:0] drop_owed_q      [  NumLinks];

  // Region pointers and packet order
  pointer_t                                       alloc_ptr_q;
  pointer_t                                       read_ptr_q;
  pointer_t                                       used;
  logic                                           alloc_any;
  link_t                                          alloc_link;
  logic           [                SizeWidth-1:0] alloc_size;
  logic                                           alloc_fits;
  logic                                           alloc_skip;
  pointer_t                                       free_beats;
  logic           [         PacketCountWidth-1:0] packets_q;
  logic           [                SizeWidth-1:0] order_size_q     [OrderDepth];
  logic           [               OrderDepth-1:0] order_done_q;
  logic           [               OrderDepth-1:0] order_void_q;
  logic           [               OrderDepth-1:0] order_error_q;
  order_pointer_t                                 order_head_q;
  order_pointer_t                                 order_tail_q;
  order_index_t                                   order_head_index;
  order_index_t                                   order_tail_index;
  logic                                           packets_full;
  logic                                           order_pop;
  logic                                           mark_q;
  order_index_t                                   mark_entry_q;
  logic                                           mark_error_q;
  logic                                           desc_ready;
  logic           [          DescriptorWidth-1:0] desc_data;
  logic           [$clog2(DescriptorDepth+1)-1:0] desc_level;
  logic                                           desc_error;
  logic                                           error_header_q;
  logic           [                          2:1] error_read_q;
  out_hdr_t                                       error_flag;
  logic           [                 OutWidth-1:0] ram_read_data;
  link_t                                          turn_q;
  link_t                                          write_link;
  logic                                           write_any;
  logic                                           write_skip;
  link_t                                          first_link;
  logic                                           first_any;
  logic                                           write_en_q;
  slot_t                                          write_addr_q;
  logic           [                 OutWidth-1:0] write_data_q;

  assign used = alloc_ptr_q - read_ptr_q;

  for (genvar e = 0; e < NumLinks; e++) begin : g_engine
    ebc_packetizer_beam #(
        .QueueDepth(EntryDepth),
        .AdmitLevel(AdmitLevel)
    ) u_engine (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .enable_i         (enable_i && init_done_o),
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
        .entry_pop_i      (head_pop[e]),
        .refused_o        (refused[e])
    );

    // A header asks for space, a skip header for the write port as well, the
    // entries of a refused packet are dropped, and a void close needs no RAM write
    assign alloc_req[e] = head_valid[e] && head_header[e] && !reserved_q[e];
    assign skip_req[e]  = alloc_req[e] && head_last[e];
    assign discard[e]   = head_valid[e] && !head_header[e] && dropping_q[e];
    assign close_now[e] = head_valid[e] && head_close[e] && reserved_q[e];
    assign write_req[e] = head_valid[e] && reserved_q[e] && !head_close[e];
    assign head_pop[e]  = discard[e] || close_now[e] || write_grant[e] || alloc_refused[e];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserved_q[e] <= 1'b0;
        dropping_q[e] <= 1'b0;
        base_q[e] <= '0;
        entry_q[e] <= '0;
      end else begin
        if (alloc_grant[e]) begin
          dropping_q[e] <= !alloc_fits && !head_last[e];
          if (alloc_fits && !head_last[e]) begin
            reserved_q[e] <= 1'b1;
            base_q[e] <= alloc_ptr_q[SlotWidth-1:0];
            entry_q[e] <= order_tail_index;
          end
        end
        if ((write_grant[e] || close_now[e]) && head_last[e]) begin
          reserved_q[e] <= 1'b0;
        end
        if (discard[e] && head_last[e]) begin
          dropping_q[e] <= 1'b0;
        end
      end
    end

    // Pay out drops one per cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drop_owed_q[e] <= '0;
        drop_o[e] <= 1'b0;
      end else begin
        drop_owed_q[e] <= drop_owed_q[e] + 3'(refused[e]) + 3'(alloc_refused[e]) +
            3'(close_now[e]) - 3'(drop_owed_q[e] != '0);
        drop_o[e] <= drop_owed_q[e] != '0;
      end
    end

    `EBC_ASSERT_NEVER(entry_unowned_a,
                      head_valid[e] && !head_header[e] && !reserved_q[e] && !dropping_q[e], clk_i,
                      rst_ni)
    `EBC_ASSERT_NEVER(drop_owed_overflow_a, drop_owed_q[e] == 3'd7, clk_i, rst_ni)
  end

  // Share the space and write ports, the engine whose turn it is first. A
  // skip header takes both ports in one cycle, so a run of skips on one
  // engine goes in at one per cycle.
  always_comb begin
    logic alloc_taken;
    logic write_taken;
    alloc_taken = 1'b0;
    write_taken = 1'b0;
    alloc_grant = '0;
    write_grant = '0;
    alloc_link  = '0;
    write_link  = '0;
    first_any   = 1'b0;
    first_link  = '0;
    for (int unsigned offset = 0; offset < NumLinks; offset++) begin
      link_t candidate;
      candidate = link_t'((32'(turn_q) + offset) % NumLinks);
      if (alloc_req[candidate] && !alloc_taken && !(skip_req[candidate] && write_taken)) begin
        alloc_grant[candidate] = 1'b1;
        alloc_taken = 1'b1;
        alloc_link = candidate;
        if (skip_req[candidate]) begin
          write_grant[candidate] = 1'b1;
          write_taken = 1'b1;
          write_link = candidate;
        end
      end else if (write_req[candidate] && !write_taken) begin
        write_grant[candidate] = 1'b1;
        write_taken = 1'b1;
        write_link = candidate;
      end
      if (!first_any && (alloc_grant[candidate] || write_grant[candidate])) begin
        first_any  = 1'b1;
        first_link = candidate;
      end
    end
    alloc_any = alloc_taken;
    write_any = write_taken;
  end

  // Check the space of the granted header
  assign alloc_skip   = head_last[alloc_link];
  assign alloc_size   = alloc_skip ? SizeSkip : head_fmt[alloc_link] == FmtC8 ? SizeC8 : SizeC4;
  assign free_beats   = pointer_t'(Beats) - used;
  assign packets_full = packets_q == PacketCountWidth'(DescriptorDepth);
  assign alloc_fits   = !packets_full && free_beats >= pointer_t'(alloc_size);

  always_comb begin
    alloc_refused = '0;
    alloc_refused[alloc_link] = alloc_any && !alloc_fits;
  end

  // Register the write of the chosen entry, a skip header at the new space
  assign write_skip = write_any && !reserved_q[write_link];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_en_q   <= 1'b0;
      write_addr_q <= '0;
    end else begin
      write_en_q <= write_any && (!write_skip || alloc_fits);
      if (write_skip) begin
        write_addr_q <= alloc_ptr_q[SlotWidth-1:0];
      end else if (head_header[write_link]) begin
        write_addr_q <= base_q[write_link];
      end else begin
        write_addr_q <= base_q[write_link] + slot_t'(1) + slot_t'(head_beat[write_link]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_data_q <= head_data[write_link];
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
      .wr_en_i    (write_en_q),
      .wr_addr_i  (write_addr_q),
      .wr_data_i  (write_data_q),
      .rd_en_i    (read_en_i),
      .rd_addr_i  (read_ptr_q[SlotWidth-1:0]),
      .rd_valid_o (read_valid_o),
      .rd_data_o  (ram_read_data),
      .err_o      (ecc_o)
  );

  // Keep beam packets in the order their space was given
  assign order_head_index = order_head_q[OrderIndexWidth-1:0];
  assign order_tail_index = order_tail_q[OrderIndexWidth-1:0];
  assign order_pop = order_head_q != order_tail_q && order_done_q[order_head_index] && desc_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
      alloc_ptr_q <= '0;
      read_ptr_q <= '0;
      packets_q <= '0;
      order_head_q <= '0;
      order_tail_q <= '0;
      order_done_q <= '0;
      order_void_q <= '0;
      order_error_q <= '0;
      mark_q <= 1'b0;
      mark_entry_q <= '0;
      mark_error_q <= 1'b0;
      for (int unsigned entry = 0; entry < OrderDepth; entry++) begin
        order_size_q[entry] <= '0;
      end
    end else begin
      if (first_any) begin
        turn_q <= link_t'((32'(first_link) + 1) % NumLinks);
      end
      if (alloc_any && alloc_fits) begin
        alloc_ptr_q <= alloc_ptr_q + pointer_t'(alloc_size);
        order_tail_q <= order_tail_q + 1'b1;
        order_size_q[order_tail_index] <= alloc_size;
        order_done_q[order_tail_index] <= 1'b0;
      end
      read_ptr_q <= read_ptr_q + pointer_t'(read_free_i);

      // Count the packets that hold an order entry or a descriptor
      packets_q <= packets_q + PacketCountWidth'(alloc_any && alloc_fits) -
          PacketCountWidth'(desc_pop_i);

      // Mark a written packet done once its last beat is in the RAM, a void one at once
      mark_q <= write_any && head_last[write_link] && (!write_skip || alloc_fits);
      mark_entry_q <= write_skip ? order_tail_index : entry_q[write_link];
      mark_error_q <= head_ram_error[write_link];
      if (mark_q) begin
        order_done_q[mark_entry_q]  <= 1'b1;
        order_void_q[mark_entry_q]  <= 1'b0;
        order_error_q[mark_entry_q] <= mark_error_q;
      end
      for (int e = 0; e < NumLinks; e++) begin
        if (close_now[e]) begin
          order_done_q[entry_q[e]]  <= 1'b1;
          order_void_q[entry_q[e]]  <= 1'b1;
          order_error_q[entry_q[e]] <= 1'b0;
        end
      end
      if (order_pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  // Finished beam packets in output order
  ebc_fifo_sync #(
      .Width(DescriptorWidth),
      .Depth(DescriptorDepth)
  ) u_descriptors (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .wr_valid_i(order_pop),
      .wr_ready_o(desc_ready),
      .wr_data_i({
        order_error_q[order_head_index],
        order_void_q[order_head_index],
        order_size_q[order_head_index]
      }),
      .rd_valid_o(desc_valid_o),
      .rd_ready_i(desc_pop_i),
      .rd_data_o(desc_data),
      .level_o(desc_level)
  );

  assign desc_error  = desc_data[SizeWidth+1];
  assign desc_void_o = desc_data[SizeWidth];
  assign desc_size_o = desc_data[SizeWidth-1:0];

  // Set the RAM error flag in the header of a packet that lost a row, as the
  // header is read. The header was written before the row was lost, and the
  // first read after a descriptor is taken is always its header.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_header_q <= 1'b0;
      error_read_q   <= '0;
    end else begin
      if (desc_pop_i) begin
        error_header_q <= !desc_void_o && desc_error;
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

  assign read_data_o = ram_read_data | (error_read_q[2] ? OutWidth'(error_flag) : '0);

  logic unused_level;
  assign unused_level = ^desc_level;

  `EBC_ASSERT_INIT(order_depth_pow2_a, (1 << OrderIndexWidth) == OrderDepth)
  `EBC_ASSERT(occupancy_bound_a, used <= pointer_t'(Beats), clk_i, rst_ni)
  `EBC_ASSERT(order_bound_a, order_tail_q - order_head_q <= (OrderIndexWidth + 1)'(OrderDepth),
              clk_i, rst_ni)
  `EBC_ASSERT(packet_bound_a, packets_q <= PacketCountWidth'(DescriptorDepth), clk_i, rst_ni)
  `EBC_ASSERT_NEVER(skip_write_unreserved_a,
                    write_skip && !(alloc_any && alloc_link == write_link), clk_i, rst_ni)
  `EBC_ASSERT_NEVER(close_without_last_a, |(close_now & ~head_last), clk_i, rst_ni)
  `EBC_ASSERT_NEVER(error_header_unread_a, desc_pop_i && error_header_q, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(error_header_lost_a, error_read_q[2] && !read_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(descriptor_overflow_a,
                    order_head_q != order_tail_q && order_done_q[order_head_index] && !desc_ready,
                    clk_i, rst_ni)

endmodule
