// Ring transmit queue

module ebc_ring_tx #(
    parameter int unsigned Depth = ebc_pkg::TxQueueFlits
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  ebc_pkg::ecc_inject_t inject_i,
    output logic                 init_done_o,
    input  ebc_pkg::ring_flit_t  wr_i,
    input  logic                 wr_ram_error_i = 1'b0,
    output ebc_pkg::ring_flit_t  link_o,
    output logic                 tx_flit_o,
    output ebc_pkg::ecc_event_t  ecc_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned PointerWidth = AddrWidth + 1;
  localparam int unsigned CrcBits = 32;
  localparam int unsigned HeaderBits = FlitWidth - CrcBits;
  localparam int unsigned LengthWidth = $clog2(RingPacketFlits + 1);
  localparam int unsigned RamLatency = 2;
  localparam int unsigned MaxQueued = 2 * RingPacketFlits;
  localparam crc_masks_t HeaderMasks = crc_masks(HeaderBits);
  localparam crc_masks_t RowMasks = crc_masks(FlitWidth);

  // Find how setting the RAM error flag changes a data packet's CRC. The CRC
  // is linear, so the change depends only on the bit and the packet length.
  function automatic logic [CrcBits-1:0] ram_error_crc_change();
    ring_hdr_t               header;
    logic      [CrcBits-1:0] state;
    header = '0;
    header.flags[RingFlagRamError] = 1'b1;
    state = crc32_update('0, header, HeaderBits);
    for (int row = 0; row < int'(RingPayloadFlits); row++) begin
      state = crc32_update(state, '0, FlitWidth);
    end
    return state;
  endfunction

  localparam logic [CrcBits-1:0] RamErrorCrc = ram_error_crc_change();

  // Skip packets can queue up one per flit behind a packet that is being sent
  localparam int unsigned PacketQueueDepth = MaxQueued;

  // Reserved bit inverted in the last flit of a packet read with a
  // double-bit error, in a skip header or in the last payload flit
  localparam int unsigned HeaderBreakBit = HeaderBits - 1;
  localparam int unsigned PayloadBreakBit = FlitWidth - 1;

  function automatic logic [FlitWidth-1:0] break_mask(logic header);
    logic [FlitWidth-1:0] mask;
    mask = '0;
    mask[header?HeaderBreakBit : PayloadBreakBit] = 1'b1;
    return mask;
  endfunction

  typedef logic [PointerWidth-1:0] pointer_t;

  // Finished packet, its CRC, whether it is a lone header and whether its
  // header still needs the RAM error flag
  typedef struct packed {
    logic               skip;
    logic               ram_error;
    logic [CrcBits-1:0] crc;
  } packet_t;

  logic                                        ram_ready;
  pointer_t                                    write_ptr_q;
  pointer_t                                    start_ptr_q;
  pointer_t                                    read_ptr_q;
  pointer_t                                    used;
  logic                                        open_q;
  logic       [               LengthWidth-1:0] left_q;
  logic       [                   CrcBits-1:0] crc_q;
  logic                                        flagged_q;
  logic                                        ram_error_q;
  logic                                        ram_error;
  logic                                        header_skip;
  ring_hdr_t                                   header_fields;
  logic       [                   CrcBits-1:0] crc_header;
  logic       [                   CrcBits-1:0] crc_payload;
  logic                                        write_en;
  pointer_t                                    write_at;
  logic                                        packet_push;
  packet_t                                     packet_in;
  logic                                        packet_valid;
  logic                                        packet_pop;
  logic                                        packet_ready;
  logic       [$clog2(PacketQueueDepth+1)-1:0] packet_level;
  packet_t                                     packet_head;
  logic                                        reading_q;
  logic                                        first_q;
  logic       [               LengthWidth-1:0] read_left_q;
  logic       [                   CrcBits-1:0] read_crc_q;
  logic                                        read_issue;
  logic       [                  RamLatency:1] tag_valid_q;
  logic       [                  RamLatency:1] tag_first_q;
  logic       [                  RamLatency:1] tag_last_q;
  logic       [                  RamLatency:1] tag_error_q;
  logic                                        read_error_q;
  ring_hdr_t                                   out_header;
  logic       [                   CrcBits-1:0] tag_crc_q     [1:RamLatency];
  logic                                        ram_valid;
  logic       [                 FlitWidth-1:0] ram_data;
  ecc_event_t                                  ram_err;
  logic       [                 FlitWidth-1:0] send_data;
  logic       [                   CrcBits-1:0] sent_crc;
  logic       [                   CrcBits-1:0] sent_crc_q;
  logic                                        packet_ded;
  logic                                        packet_ded_q;
  logic                                        break_crc;
  ring_flit_t                                  link_q;

  assign used = write_ptr_q - read_ptr_q;
  assign header_fields = ring_hdr_t'(wr_i.data);
  assign header_skip = header_fields.kind == 8'(RingSkip);

  // Advance the CRC over the header's low bits or a whole payload flit
  assign crc_header = crc_apply(HeaderMasks, Crc32Init, wr_i.data);
  assign crc_payload = crc_apply(RowMasks, crc_q, wr_i.data);

  // Collect the staging errors of the packet's rows
  assign ram_error = ram_error_q || wr_ram_error_i;

  // A header that cuts a packet short takes the cut packet's place
  assign write_en = wr_i.valid && (wr_i.sop || open_q);
  assign write_at = wr_i.sop && open_q ? start_ptr_q : write_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      start_ptr_q <= '0;
      open_q <= 1'b0;
      left_q <= '0;
      crc_q <= '0;
      flagged_q <= 1'b0;
      ram_error_q <= 1'b0;
    end else if (write_en) begin
      write_ptr_q <= write_at + 1'b1;
      if (wr_i.sop) begin
        start_ptr_q <= write_at;
        open_q <= !header_skip;
        left_q <= LengthWidth'(RingPayloadFlits);
        crc_q <= crc_header;
        flagged_q <= header_fields.flags[RingFlagRamError];
        ram_error_q <= 1'b0;
      end else begin
        left_q <= left_q - 1'b1;
        crc_q <= crc_payload;
        ram_error_q <= ram_error;
        if (left_q == LengthWidth'(1)) begin
          open_q <= 1'b0;
        end
      end
    end
  end

  assign packet_push = write_en && (wr_i.sop ? header_skip : left_q == LengthWidth'(1));

  // Flip the CRC as the flag set on the way out will, which is a constant
  // change for a packet of fixed length
  always_comb begin
    packet_in = '{skip: wr_i.sop, ram_error: 1'b0, crc: ~crc_header};
    if (!wr_i.sop) begin
      packet_in.ram_error = ram_error && !flagged_q;
      packet_in.crc = ~crc_payload ^ (packet_in.ram_error ? RamErrorCrc : '0);
    end
  end

  // Complete packets in the order they were written
  ebc_fifo_sync #(
      .Width($bits(packet_t)),
      .Depth(PacketQueueDepth)
  ) u_packets (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (1'b0),
      .wr_valid_i(packet_push),
      .wr_ready_o(packet_ready),
      .wr_data_i (packet_in),
      .rd_valid_o(packet_valid),
      .rd_ready_i(packet_pop),
      .rd_data_o (packet_head),
      .level_o   (packet_level)
  );

  // Send each complete packet flit after flit
  assign read_issue = reading_q;
  assign packet_pop = packet_valid && (!reading_q || read_left_q == LengthWidth'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q   <= '0;
      reading_q    <= 1'b0;
      first_q      <= 1'b0;
      read_left_q  <= '0;
      read_crc_q   <= '0;
      read_error_q <= 1'b0;
    end else begin
      if (read_issue) begin
        read_ptr_q  <= read_ptr_q + 1'b1;
        read_left_q <= read_left_q - 1'b1;
        first_q     <= 1'b0;
        if (read_left_q == LengthWidth'(1)) begin
          reading_q <= 1'b0;
        end
      end
      if (packet_pop) begin
        reading_q    <= 1'b1;
        first_q      <= 1'b1;
        read_left_q  <= packet_head.skip ? LengthWidth'(1) : LengthWidth'(RingPacketFlits);
        read_crc_q   <= packet_head.crc;
        read_error_q <= packet_head.ram_error;
      end
    end
  end

  ebc_ram_1r1w #(
      .DataWidth(FlitWidth),
      .Depth    (Depth),
      .Group    (RamTxQueue)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inject_i   (inject_i),
      .init_done_o(ram_ready),
      .wr_en_i    (write_en),
      .wr_addr_i  (write_at[AddrWidth-1:0]),
      .wr_data_i  (wr_i.data),
      .rd_en_i    (read_issue),
      .rd_addr_i  (read_ptr_q[AddrWidth-1:0]),
      .rd_valid_o (ram_valid),
      .rd_data_o  (ram_data),
      .err_o      (ram_err)
  );

  assign ecc_o = ram_err;

  // Follow each read to the RAM output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_first_q <= '0;
      tag_last_q  <= '0;
      tag_error_q <= '0;
      for (int unsigned stage = 1; stage <= RamLatency; stage++) begin
        tag_crc_q[stage] <= '0;
      end
    end else begin
      tag_valid_q  <= {tag_valid_q[RamLatency-1:1], read_issue};
      tag_first_q  <= {tag_first_q[RamLatency-1:1], read_issue && first_q};
      tag_last_q   <= {tag_last_q[RamLatency-1:1], read_issue && read_left_q == LengthWidth'(1)};
      tag_error_q  <= {tag_error_q[RamLatency-1:1], read_error_q};
      tag_crc_q[1] <= read_crc_q;
      for (int unsigned stage = 2; stage <= RamLatency; stage++) begin
        tag_crc_q[stage] <= tag_crc_q[stage-1];
      end
    end
  end

  // Put the CRC and the RAM error flag into the header on its way out. A
  // header read with a double-bit error takes its kind from the read
  // counters, so that the packet keeps its length on the link.
  always_comb begin
    out_header = ring_hdr_t'(ram_data);
    out_header.crc = tag_crc_q[RamLatency];
    out_header.flags[RingFlagRamError] = out_header.flags[RingFlagRamError] ||
        tag_error_q[RamLatency];
    if (ram_err.ded) begin
      out_header.kind = tag_last_q[RamLatency] ? 8'(RingSkip) : 8'(RingData);
    end
  end

  assign send_data = tag_first_q[RamLatency] ? out_header : ram_data;

  // Follow the CRC of the flits as they are sent
  always_comb begin
    if (tag_first_q[RamLatency]) begin
      sent_crc = crc_apply(HeaderMasks, Crc32Init, send_data);
    end else begin
      sent_crc = crc_apply(RowMasks, sent_crc_q, send_data);
    end
  end
  assign packet_ded = packet_ded_q || ram_err.ded;

  // Break the CRC of a packet that was read with a double-bit error. The
  // error can lie in check bits alone and leave the CRC intact, and such a
  // packet gets the top reserved bit of its last flit inverted.
  assign break_crc = ram_valid && tag_last_q[RamLatency] && packet_ded &&
      ~sent_crc == tag_crc_q[RamLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_crc_q   <= '0;
      packet_ded_q <= 1'b0;
    end else if (ram_valid) begin
      sent_crc_q   <= sent_crc;
      packet_ded_q <= packet_ded && !tag_last_q[RamLatency];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q <= '0;
    end else begin
      link_q.valid <= ram_valid;
      link_q.sop   <= ram_valid && tag_first_q[RamLatency];
      if (!ram_valid) begin
        link_q.data <= '0;
      end else begin
        link_q.data <= send_data ^ (break_crc ? break_mask(tag_first_q[RamLatency]) : '0);
      end
    end
  end

  assign link_o = link_q;
  assign tx_flit_o = link_q.valid;
  assign init_done_o = ram_ready;

  // Header fields other than the kind and the RAM error flag
  logic unused_packets;
  assign unused_packets = ^{packet_ready, packet_level, header_fields};

  `EBC_ASSERT_INIT(depth_pow2_a, (1 << AddrWidth) == Depth && Depth >= MaxQueued)
  `EBC_ASSERT(queue_bound_a, 32'(used) <= MaxQueued, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(write_before_init_a, wr_i.valid && !ram_ready, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(payload_without_header_a, wr_i.valid && !wr_i.sop && !open_q, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(cut_packet_a, wr_i.valid && wr_i.sop && open_q, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(header_ram_error_a, wr_ram_error_i && !(write_en && !wr_i.sop), clk_i, rst_ni)
  `EBC_ASSERT(read_in_step_a, tag_valid_q[RamLatency] == ram_valid, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(link_valid_known_a, link_o.valid, clk_i, rst_ni)

  // Queue properties of the formal harness, checked in simulation
`ifndef SYNTHESIS
  logic      [    FlitWidth:0] shadow_q           [$];
  logic                        shadow_sop;
  logic      [  FlitWidth-1:0] shadow_data;
  logic      [  FlitWidth-1:0] sent_data;
  ring_hdr_t                   sent_header;
  ring_hdr_t                   shadow_header;
  logic                        shadow_match;
  logic                        sent_ded_q;
  logic                        sent_break_q;
  logic      [    CrcBits-1:0] check_crc;
  logic      [    CrcBits-1:0] check_crc_q;
  logic      [    CrcBits-1:0] check_packet_crc_q;
  logic      [    CrcBits-1:0] check_packet_crc;
  logic      [LengthWidth-1:0] check_left_q;
  logic                        check_ded_q;
  logic                        check_last;
  logic                        check_ded;

  // Mirror every written flit and drop it when it leaves
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q.delete();
    end else begin
      if (link_o.valid && shadow_q.size() != 0) begin
        void'(shadow_q.pop_front());
      end
      if (write_en) begin
        shadow_q.push_back({wr_i.sop, wr_i.data});
      end
    end
  end

  // Note the flits sent that were read with a double-bit error, and the broken CRCs
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_ded_q   <= 1'b0;
      sent_break_q <= 1'b0;
    end else begin
      sent_ded_q   <= ram_valid && ram_err.ded;
      sent_break_q <= break_crc;
    end
  end

  // Compare headers without the CRC and the RAM error flag set on the way out.
  // A flit read with a double-bit error only keeps its place, and a header
  // also its length.
  always_comb begin
    {shadow_sop, shadow_data} = shadow_q.size() != 0 ? shadow_q[0] : '0;
    sent_data = link_o.data ^ (sent_break_q ? break_mask(link_o.sop) : '0);
    sent_header = ring_hdr_t'(sent_data);
    shadow_header = ring_hdr_t'(shadow_data);
    sent_header.crc = '0;
    shadow_header.crc = '0;
    sent_header.flags[RingFlagRamError] = 1'b0;
    shadow_header.flags[RingFlagRamError] = 1'b0;
    shadow_match = shadow_q.size() != 0 && link_o.sop == shadow_sop;
    if (sent_ded_q) begin
      shadow_match = shadow_match && (!link_o.sop ||
          (sent_header.kind == 8'(RingSkip)) == (shadow_header.kind == 8'(RingSkip)));
    end else begin
      shadow_match = shadow_match &&
          (link_o.sop ? sent_header == shadow_header : sent_data == shadow_data);
    end
  end

  // Check the CRC of every packet on the link as the next node will
  always_comb begin
    check_crc = link_o.sop ? crc_apply(HeaderMasks, Crc32Init, link_o.data) :
        crc_apply(RowMasks, check_crc_q, link_o.data);
    check_packet_crc = link_o.sop ? link_o.data[FlitWidth-1-:CrcBits] : check_packet_crc_q;
    check_last = link_o.valid &&
        (link_o.sop ? sent_header.kind == 8'(RingSkip) : check_left_q == LengthWidth'(1));
    check_ded = sent_ded_q || (check_ded_q && !link_o.sop);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_crc_q <= '0;
      check_packet_crc_q <= '0;
      check_left_q <= '0;
      check_ded_q <= 1'b0;
    end else if (link_o.valid) begin
      check_crc_q <= check_crc;
      check_packet_crc_q <= check_packet_crc;
      check_left_q <= link_o.sop ? LengthWidth'(RingPayloadFlits) : check_left_q - 1'b1;
      check_ded_q <= check_ded;
    end
  end
`endif

  `EBC_ASSERT_NEVER(packet_overflow_a, packet_push && !packet_ready, clk_i, rst_ni)
  `EBC_ASSERT(link_order_a, !link_o.valid || shadow_match, clk_i, rst_ni)
  `EBC_ASSERT(link_crc_a, !check_last || ((~check_crc != check_packet_crc) == check_ded), clk_i,
              rst_ni)

endmodule
