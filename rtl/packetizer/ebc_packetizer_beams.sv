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
    output logic                                 desc_zero_o,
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
  localparam int unsigned OrderDepth = 2 * NumLinks;
  localparam int unsigned OrderIndexWidth = $clog2(OrderDepth);
  localparam int unsigned DescriptorDepth = Beats / (AntennaBeatsC4 + 1);
  localparam int unsigned DescriptorWidth = SizeWidth + 2;
  localparam int unsigned LinkWidth = NumLinks > 1 ? $clog2(NumLinks) : 1;
  localparam logic [SizeWidth-1:0] SizeC8 = SizeWidth'(AntennaBeatsC8 + 1);
  localparam logic [SizeWidth-1:0] SizeC4 = SizeWidth'(AntennaBeatsC4 + 1);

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
  logic           [                SizeWidth-1:0] order_size_q     [OrderDepth];
  logic           [               OrderDepth-1:0] order_done_q;
  logic           [               OrderDepth-1:0] order_void_q;
  logic           [               OrderDepth-1:0] order_zero_q;
  order_pointer_t                                 order_head_q;
  order_pointer_t                                 order_tail_q;
  order_index_t                                   order_head_index;
  order_index_t                                   order_tail_index;
  logic                                           order_full;
  logic                                           order_pop;
  logic                                           mark_q;
  order_index_t                                   mark_entry_q;
  logic                                           desc_ready;
  logic           [          DescriptorWidth-1:0] desc_data;
  logic           [$clog2(DescriptorDepth+1)-1:0] desc_level;
  link_t                                          turn_q;
  link_t                                          write_link;
  logic                                           write_any;
  logic                                           write_en_q;
  slot_t                                          write_addr_q;
  logic           [                 OutWidth-1:0] write_data_q;

  assign used = alloc_ptr_q - read_ptr_q;

  for (genvar e = 0; e < NumLinks; e++) begin : g_engine
    ebc_packetizer_beam #(
        .QueueDepth(EntryDepth),
        .AdmitLevel(AdmitLevel)
    ) u_engine (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .enable_i      (enable_i && init_done_o),
        .node_id_i     (node_id_i),
        .flit_i        (tail_i[e]),
        .entry_valid_o (head_valid[e]),
        .entry_header_o(head_header[e]),
        .entry_close_o (head_close[e]),
        .entry_last_o  (head_last[e]),
        .entry_fmt_o   (head_fmt[e]),
        .entry_beat_o  (head_beat[e]),
        .entry_data_o  (head_data[e]),
        .entry_pop_i   (head_pop[e]),
        .refused_o     (refused[e])
    );

    // A header asks for space, the entries of a refused packet are dropped,
    // and a void close needs no RAM write
    assign alloc_req[e] = head_valid[e] && head_header[e] && !reserved_q[e];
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
          if (alloc_fits) begin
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

  // Grant space to one engine per cycle, the lowest first
  always_comb begin
    alloc_any  = 1'b0;
    alloc_link = '0;
    for (int e = NumLinks - 1; e >= 0; e--) begin
      if (alloc_req[e]) begin
        alloc_any  = 1'b1;
        alloc_link = link_t'(e);
      end
    end
  end

  assign alloc_size = head_fmt[alloc_link] == FmtC8 ? SizeC8 : SizeC4;
  assign order_full = order_tail_q - order_head_q == (OrderIndexWidth + 1)'(OrderDepth);
  assign alloc_fits = !order_full && (pointer_t'(Beats) - used) >= pointer_t'(alloc_size);

  always_comb begin
    alloc_grant   = '0;
    alloc_refused = '0;
    if (alloc_any) begin
      alloc_grant[alloc_link]   = 1'b1;
      alloc_refused[alloc_link] = !alloc_fits;
    end
  end

  // Take turns between the engines at the write port
  always_comb begin
    logic  found;
    link_t chosen;
    found  = 1'b0;
    chosen = '0;
    for (int unsigned offset = 0; offset < NumLinks; offset++) begin
      link_t candidate;
      candidate = link_t'((32'(turn_q) + offset) % NumLinks);
      if (!found && write_req[candidate]) begin
        found  = 1'b1;
        chosen = candidate;
      end
    end
    write_any  = found;
    write_link = chosen;
  end

  always_comb begin
    write_grant = '0;
    write_grant[write_link] = write_any;
  end

  // Register the write of the chosen entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_en_q   <= 1'b0;
      write_addr_q <= '0;
    end else begin
      write_en_q <= write_any;
      write_addr_q <= head_header[write_link] ? base_q[write_link] :
          base_q[write_link] + slot_t'(1) + slot_t'(head_beat[write_link]);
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
      .rd_data_o  (read_data_o),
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
      order_head_q <= '0;
      order_tail_q <= '0;
      order_done_q <= '0;
      order_void_q <= '0;
      order_zero_q <= '0;
      mark_q <= 1'b0;
      mark_entry_q <= '0;
      for (int unsigned entry = 0; entry < OrderDepth; entry++) begin
        order_size_q[entry] <= '0;
      end
    end else begin
      if (write_any) begin
        turn_q <= link_t'((32'(write_link) + 1) % NumLinks);
      end
      if (alloc_any && alloc_fits) begin
        alloc_ptr_q <= alloc_ptr_q + pointer_t'(alloc_size);
        order_tail_q <= order_tail_q + 1'b1;
        order_size_q[order_tail_index] <= alloc_size;
        order_done_q[order_tail_index] <= 1'b0;
        order_zero_q[order_tail_index] <= head_last[alloc_link];
      end
      read_ptr_q <= read_ptr_q + pointer_t'(read_free_i);

      // Mark a written packet done once its last beat is in the RAM, a void one at once
      mark_q <= write_any && head_last[write_link];
      mark_entry_q <= entry_q[write_link];
      if (mark_q) begin
        order_done_q[mark_entry_q] <= 1'b1;
        order_void_q[mark_entry_q] <= 1'b0;
      end
      for (int e = 0; e < NumLinks; e++) begin
        if (close_now[e]) begin
          order_done_q[entry_q[e]] <= 1'b1;
          order_void_q[entry_q[e]] <= 1'b1;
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
        order_zero_q[order_head_index],
        order_void_q[order_head_index],
        order_size_q[order_head_index]
      }),
      .rd_valid_o(desc_valid_o),
      .rd_ready_i(desc_pop_i),
      .rd_data_o(desc_data),
      .level_o(desc_level)
  );

  assign desc_zero_o = desc_data[SizeWidth+1];
  assign desc_void_o = desc_data[SizeWidth];
  assign desc_size_o = desc_data[SizeWidth-1:0];

  logic unused_level;
  assign unused_level = ^desc_level;

  `EBC_ASSERT_INIT(order_depth_pow2_a, (1 << OrderIndexWidth) == OrderDepth)
  `EBC_ASSERT(occupancy_bound_a, used <= pointer_t'(Beats), clk_i, rst_ni)
  `EBC_ASSERT_NEVER(close_without_last_a, |(close_now & ~head_last), clk_i, rst_ni)
  `EBC_ASSERT_NEVER(descriptor_overflow_a,
                    order_head_q != order_tail_q && order_done_q[order_head_index] && !desc_ready,
                    clk_i, rst_ni)

endmodule
