// Ring transmit queue proof harness

module ring_tx_formal (
    input logic                            clk,
    input logic                            wr_valid,
    input logic                            wr_sop,
    input logic [                   7:0]   wr_tag,
    input logic [                   1:0]   wr_kind,
    input logic                            wr_flag,
    input logic                            wr_ram_error,
    input logic                            init_end,
    input logic                            ded_read
);

  import ebc_pkg::*;

  localparam int unsigned Depth = TxQueueFlits;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = AddrWidth + 1;
  localparam int unsigned MaxQueued = 2 * RingPacketFlits;
  localparam int unsigned LengthWidth = $clog2(RingPacketFlits + 1);

  // Bits that a flit can hold here: the free bits of a write, the CRC and the
  // RAM error flag set on the way out, and the reserved bits inverted in a
  // packet read with a double-bit error
  function automatic logic [FlitWidth-1:0] free_bits();
    ring_hdr_t header;
    header = '0;
    header.kind[1:0] = '1;
    header.beam = '1;
    header.flags[RingFlagRamError] = 1'b1;
    header.crc = '1;
    return header | (FlitWidth'(1) << (FlitWidth - 33)) | (FlitWidth'(1) << (FlitWidth - 1));
  endfunction

  localparam logic [FlitWidth-1:0] FreeBits = free_bits();

  logic                   started_q = 1'b0;
  logic                   rst_n;
  ring_hdr_t              wr_fields;
  logic [  FlitWidth-1:0] wr_data;
  ring_flit_t             wr_flit;
  ecc_inject_t            inject;
  ring_flit_t             link;
  logic                   init_done;
  logic                   tx_flit;
  ecc_event_t             ecc;
  ring_hdr_t              wr_header;
  logic                   wr_skip;
  logic                   open_q;
  logic [LengthWidth-1:0] left_q;
  logic                   write;
  logic [ CountWidth-1:0] wr_count_q;
  logic [ CountWidth-1:0] out_count_q;
  logic [ CountWidth-1:0] chosen;
  logic                   chosen_sop_q;
  logic [  FlitWidth-1:0] chosen_data_q;
  ring_hdr_t              sent_header;
  ring_hdr_t              chosen_header;
  logic [           15:0] queued_flits;
  logic [           15:0] waiting_flits_q;
  logic [           15:0] head_flits;
  logic                   waiting_skips;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Pick the tracked flit from the free initial state
  always_ff @(posedge clk) chosen <= chosen;

  // Leave free only the bits that the queue decodes and a tag. Every other bit
  // is carried like the tag, so fixing it at zero keeps the solver small.
  always_comb begin
    wr_fields = '0;
    wr_fields.kind[1:0] = wr_kind;
    wr_fields.beam = wr_tag;
    wr_fields.flags[RingFlagRamError] = wr_flag;
  end

  assign wr_data = wr_fields;

  // End the RAM clear at a free cycle, and fail free reads with a double-bit error
  always_comb begin
    inject = '0;
    inject.enable = init_end;
    inject.double_bit = ded_read;
  end

  assign wr_flit = '{valid: wr_valid, sop: wr_sop, data: wr_data};

  ebc_ring_tx dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .inject_i      (inject),
      .init_done_o   (init_done),
      .wr_i          (wr_flit),
      .wr_ram_error_i(wr_ram_error),
      .link_o        (link),
      .tx_flit_o     (tx_flit),
      .ecc_o         (ecc)
  );

  // Follow the packets that the engine writes
  assign wr_header = ring_hdr_t'(wr_data);
  assign wr_skip = wr_header.kind == 8'(RingSkip);
  assign write = wr_valid && init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      left_q <= '0;
    end else if (write) begin
      if (wr_sop) begin
        open_q <= !wr_skip;
        left_q <= LengthWidth'(RingPayloadFlits);
      end else begin
        left_q <= left_q - 1'b1;
        open_q <= left_q != LengthWidth'(1);
      end
    end
  end

  // Write whole packets, one flit a cycle, after the clear
  always_comb begin
    if (started_q) begin
      assume (!wr_valid || init_done);
      assume (!wr_valid || wr_sop != open_q);
      assume (!wr_ram_error || (wr_valid && !wr_sop));
      assume (dut.u_ram.kept_addr == chosen[AddrWidth-1:0]);
      assume ((dut.u_ram.bad_word & ~FreeBits) == '0);
    end
  end

  // Count flits in and out and record the chosen one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count_q <= '0;
      out_count_q <= '0;
      chosen_sop_q <= 1'b0;
      chosen_data_q <= '0;
    end else begin
      wr_count_q <= wr_count_q + CountWidth'(write);
      out_count_q <= out_count_q + CountWidth'(link.valid);
      if (write && wr_count_q == chosen) begin
        chosen_sop_q <= wr_sop;
        chosen_data_q <= wr_data;
      end
    end
  end

  // Compare headers without the CRC and the RAM error flag that are set on the way out
  always_comb begin
    sent_header = ring_hdr_t'(link.data);
    chosen_header = ring_hdr_t'(chosen_data_q);
    sent_header.crc = '0;
    chosen_header.crc = '0;
    sent_header.flags[RingFlagRamError] = 1'b0;
    chosen_header.flags[RingFlagRamError] = 1'b0;
  end

  // Count the flits of the finished packets waiting to be sent
  function automatic logic [15:0] packet_flits(logic skip);
    return skip ? 16'd1 : 16'(RingPacketFlits);
  endfunction

  assign head_flits = packet_flits(dut.u_packets.mem_q[dut.u_packets.rd_ptr_q][33]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_flits_q <= '0;
    end else begin
      waiting_flits_q <= waiting_flits_q +
          (dut.packet_push ? packet_flits(dut.packet_in.skip) : '0) -
          (dut.packet_pop ? packet_flits(dut.packet_head.skip) : '0);
    end
  end

  // Find whether every waiting packet is a lone skip header
  always_comb begin
    waiting_skips = 1'b1;
    for (int entry = 0; entry < int'(MaxQueued); entry++) begin
      int offset;
      offset = entry - int'(dut.u_packets.rd_ptr_q);
      if (offset < 0) begin
        offset += int'(MaxQueued);
      end
      if (offset < int'(dut.u_packets.level_q) && !dut.u_packets.mem_q[entry][33]) begin
        waiting_skips = 1'b0;
      end
    end
  end

  // Add up the flits still held: the rest of the packet being sent, the
  // finished packets waiting and the packet being written
  always_comb begin
    queued_flits = (dut.reading_q ? 16'(dut.read_left_q) : '0) + waiting_flits_q;
    if (open_q) begin
      queued_flits += 16'(RingPacketFlits) - 16'(left_q);
    end
  end

`ifdef TX_ORDER
  localparam int unsigned CrcBits = 32;
  localparam crc_masks_t HeaderMasks = crc_masks(FlitWidth - CrcBits);
  localparam crc_masks_t RowMasks = crc_masks(FlitWidth);

  logic [CountWidth-1:0] chosen_unread;
  logic [CountWidth-1:0] next_start;
  logic                  chosen_waiting;
  logic [           1:0] chosen_stage;
  logic                  chosen_header_place;
  logic                  sent_ded_q;
  logic                  sent_last_q;
  logic [   CrcBits-1:0] link_crc;
  logic [   CrcBits-1:0] link_crc_q;
  logic [   CrcBits-1:0] header_crc;
  logic [   CrcBits-1:0] header_crc_q;
  logic                  link_ded;
  logic                  link_ded_q;
  logic                  broken_q;
  logic                  may_break;
  logic [ FlitWidth-1:0] break_mask;
  ring_hdr_t             unbroken_header;
  logic [CountWidth-1:0] after_start;
  logic                  chosen_skip;

  // Note the flits on the link that were read with a double-bit error or end their packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_ded_q  <= 1'b0;
      sent_last_q <= 1'b0;
    end else begin
      sent_ded_q  <= dut.ram_valid && dut.ram_err.ded;
      sent_last_q <= dut.ram_valid && dut.tag_last_q[2];
    end
  end

  // Follow the CRC of each packet on the link as the next node computes it
  always_comb begin
    link_crc = link.sop ? crc_apply(HeaderMasks, Crc32Init, link.data) :
        crc_apply(RowMasks, link_crc_q, link.data);
    header_crc = link.sop ? link.data[FlitWidth-1-:CrcBits] : header_crc_q;
    link_ded = sent_ded_q || (link_ded_q && !link.sop);
    may_break = sent_last_q && link_ded;
    break_mask = '0;
    break_mask[link.sop ? FlitWidth - CrcBits - 1 : FlitWidth - 1] = 1'b1;
    unbroken_header = ring_hdr_t'(link.data ^ break_mask);
    unbroken_header.crc = '0;
    unbroken_header.flags[RingFlagRamError] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_crc_q <= '0;
      header_crc_q <= '0;
      link_ded_q <= 1'b0;
      broken_q <= 1'b0;
    end else if (link.valid) begin
      link_crc_q <= link_crc;
      header_crc_q <= header_crc;
      link_ded_q <= link_ded && !sent_last_q;
      broken_q <= may_break;
    end
  end

  // Place the chosen flit among the flits still held
  assign chosen_unread = chosen - dut.read_ptr_q;
  assign chosen_waiting = chosen_unread < CountWidth'(dut.used);
  assign next_start = dut.read_ptr_q + (dut.reading_q ? CountWidth'(dut.read_left_q) : '0);

  always_comb begin
    chosen_stage = 2'd0;
    if (dut.tag_valid_q[1] && chosen == dut.read_ptr_q - 1'b1) begin
      chosen_stage = 2'd1;
    end else if (dut.tag_valid_q[2] &&
                 chosen == dut.read_ptr_q - 1'b1 - CountWidth'(dut.tag_valid_q[1])) begin
      chosen_stage = 2'd2;
    end
  end

  assign after_start = chosen - next_start;
  assign chosen_skip = chosen_header.kind == 8'(RingSkip);

  // Find whether a header belongs at the chosen flit's place
  always_comb begin
    logic [CountWidth-1:0] open_start;
    open_start = dut.write_ptr_q - (CountWidth'(RingPacketFlits) - CountWidth'(left_q));
    chosen_header_place = 1'b0;
    if (dut.reading_q && chosen == dut.read_ptr_q) begin
      chosen_header_place = dut.first_q;
    end else if (32'(after_start) < 32'(waiting_flits_q)) begin
      chosen_header_place = dut.u_packets.level_q > 7'd1 || after_start == '0;
    end else if (open_q) begin
      chosen_header_place = chosen == open_start;
    end
  end
`endif

  always_comb begin
    if (started_q) begin
      // Tie the queue state to the packets written
      assert (dut.write_ptr_q == wr_count_q);
      assert (dut.open_q == open_q && (!open_q || dut.left_q == left_q));
      assert (!open_q || (left_q >= LengthWidth'(1) && left_q <= LengthWidth'(RingPayloadFlits)));
      assert (!dut.reading_q || (dut.read_left_q >= LengthWidth'(1) &&
                                 dut.read_left_q <= LengthWidth'(RingPacketFlits)));
      assert (dut.u_packets.rd_ptr_q < 7'(MaxQueued) && dut.u_packets.wr_ptr_q < 7'(MaxQueued));
      assert (dut.u_packets.level_q <= 7'(MaxQueued));
      assert (32'(dut.u_packets.wr_ptr_q) == (32'(dut.u_packets.rd_ptr_q) +
              32'(dut.u_packets.level_q)) % MaxQueued);
      assert (dut.reading_q || dut.u_packets.level_q == '0 ||
              (dut.u_packets.level_q == 7'd1 && !open_q));
      assert ((dut.u_packets.level_q == '0) == (waiting_flits_q == '0));
      if (dut.u_packets.level_q == 7'd1) begin
        assert (waiting_flits_q == head_flits);
      end
      if (dut.u_packets.level_q > 7'd1) begin
        assert (waiting_flits_q == 16'(dut.u_packets.level_q) && waiting_skips);
      end
      assert (16'(dut.used) == queued_flits);
      assert (queued_flits <= 16'(RingPacketFlits + 1));

      // Check the RAM and the packet queue never overflow
      assert (32'(dut.used) <= MaxQueued);
      assert (!dut.packet_push || dut.packet_ready);

`ifdef TX_ORDER
      // Tie the reads in flight to the flits sent
      assert (dut.read_ptr_q == out_count_q + CountWidth'(link.valid) +
              CountWidth'(dut.tag_valid_q[2]) + CountWidth'(dut.tag_valid_q[1]));
      assert (dut.tag_valid_q[1] == dut.u_ram.read_q[0] &&
              dut.tag_valid_q[2] == dut.u_ram.read_q[1]);
      assert (!dut.u_ram.init_q || (wr_count_q == '0 && dut.read_ptr_q == '0 &&
                                    dut.u_ram.kept_q == '0));

      // Keep the chosen flit in the RAM until it is read, and follow its read
      if (chosen_waiting) begin
        assert (dut.u_ram.kept_q == chosen_data_q);
        assert (chosen_sop_q == chosen_header_place);
      end
      if (chosen_stage == 2'd1) begin
        assert (dut.u_ram.hit_q[0] && dut.u_ram.read_data_q[0] == chosen_data_q &&
                dut.tag_first_q[1] == chosen_sop_q);
      end
      if (chosen_stage == 2'd2) begin
        assert (dut.u_ram.hit_q[1] && dut.u_ram.read_data_q[1] == chosen_data_q &&
                dut.tag_first_q[2] == chosen_sop_q);
      end
      assert (!dut.reading_q || dut.read_left_q != LengthWidth'(RingPacketFlits) ||
              dut.first_q);
      assert (!dut.first_q || dut.reading_q);

      // Tie the length of the chosen header's packet to its kind on every step
      if (chosen_waiting && chosen_sop_q) begin
        if (dut.reading_q && chosen == dut.read_ptr_q) begin
          assert ((dut.read_left_q == LengthWidth'(1)) == chosen_skip);
        end else if (32'(after_start) < 32'(waiting_flits_q)) begin
          if (dut.u_packets.level_q > 7'd1) begin
            assert (chosen_skip);
          end else begin
            assert (dut.u_packets.mem_q[dut.u_packets.rd_ptr_q][33] == chosen_skip);
          end
        end else begin
          assert (!chosen_skip);
        end
      end
      if (chosen_stage == 2'd1 && chosen_sop_q) begin
        assert (dut.tag_last_q[1] == chosen_skip);
      end
      if (chosen_stage == 2'd2 && chosen_sop_q) begin
        assert (dut.tag_last_q[2] == chosen_skip);
      end

      // Check the chosen flit leaves in its place, unchanged unless it was
      // read with a double-bit error, when a header still keeps its length.
      // The last flit of a packet with such an error may have its reserved
      // bit flipped.
      if (link.valid && out_count_q == chosen) begin
        assert (CountWidth'(wr_count_q - chosen) != '0 && link.sop == chosen_sop_q);
        if (sent_ded_q) begin
          if (chosen_sop_q) begin
            assert ((sent_header.kind == 8'(RingSkip)) == (chosen_header.kind == 8'(RingSkip)));
          end
        end else if (chosen_sop_q) begin
          assert (sent_header == chosen_header || (may_break && unbroken_header == chosen_header));
        end else begin
          assert (link.data == chosen_data_q ||
                  (may_break && (link.data ^ break_mask) == chosen_data_q));
        end
      end

      // Follow a flit that ends its packet with a header, and any other with
      // the next flit of its packet, at the read, the RAM output and the link
      if (dut.tag_valid_q[1]) begin
        assert (dut.tag_last_q[1] ? !(dut.reading_q && !dut.first_q) :
                                    (dut.reading_q && !dut.first_q));
      end
      if (dut.tag_valid_q[2]) begin
        assert (dut.tag_last_q[2] ? !(dut.tag_valid_q[1] && !dut.tag_first_q[1]) :
                                    (dut.tag_valid_q[1] && !dut.tag_first_q[1]));
      end
      if (link.valid) begin
        assert (sent_last_q ? !(dut.ram_valid && !dut.tag_first_q[2]) :
                              (dut.ram_valid && !dut.tag_first_q[2]));
      end

      // Keep every word within the free bits, so that the CRC depends on few
      assert ((dut.u_ram.kept_q & ~FreeBits) == '0);
      assert (!dut.u_ram.read_q[0] || (dut.u_ram.read_data_q[0] & ~FreeBits) == '0);
      assert (!dut.u_ram.read_q[1] || (dut.u_ram.read_data_q[1] & ~FreeBits) == '0);
      assert ((link.data & ~FreeBits) == '0);

      // Keep the error state of a packet only while the packet is on the link
      assert (!dut.packet_ded_q || (link.valid && !sent_last_q));

      // Tie the CRC and the error state of the packet on the link to the queue's
      if (link.valid) begin
        if (!may_break) begin
          assert (link_crc == dut.sent_crc_q);
        end
        assert ((link_ded && !sent_last_q) == dut.packet_ded_q);
      end else begin
        if (!broken_q) begin
          assert (link_crc_q == dut.sent_crc_q);
        end
        assert (link_ded_q == dut.packet_ded_q);
      end
      if (dut.ram_valid && !dut.tag_first_q[2]) begin
        assert (link.valid && dut.tag_crc_q[2] == header_crc);
      end
      if (dut.tag_valid_q[1] && dut.tag_valid_q[2] && !dut.tag_first_q[1]) begin
        assert (dut.tag_crc_q[1] == dut.tag_crc_q[2]);
      end
      if (dut.reading_q && !dut.first_q && dut.tag_valid_q[1]) begin
        assert (dut.read_crc_q == dut.tag_crc_q[1]);
      end

      // Check that a packet read with a double-bit error fails its CRC at the next node
      if (link.valid && sent_last_q && link_ded) begin
        assert (~link_crc != header_crc);
      end
`endif
    end
  end

endmodule
