// Ring link receive queue

module ebc_ring_rx (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ebc_pkg::ecc_inject_t       inject_i,
    output logic                       init_done_o,
    input  ebc_pkg::ring_flit_t        link_i,
    output logic                       head_valid_o,
    output ebc_ring_pkg::ring_fields_t head_o,
    output ebc_ring_pkg::slot_t        head_slot_o,
    input  logic                       pop_i,
    input  logic                       release_i,
    input  ebc_ring_pkg::slot_t        release_slot_i,
    input  logic                       rows_release_i,
    input  ebc_ring_pkg::slot_t        rows_release_slot_i,
    input  logic                       rd_en_i,
    input  ebc_ring_pkg::slot_t        rd_slot_i,
    input  ebc_ring_pkg::row_t         rd_row_i,
    output logic                       rd_valid_o,
    output ebc_pkg::beam_row_t         rd_row_o,
    output logic                       rd_ded_o,
    output logic                       drop_crc_o,
    output logic                       drop_full_o,
    output ebc_pkg::ecc_event_t        ecc_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;
  import ebc_ring_pkg::*;

  localparam int unsigned SlotWidth = $bits(slot_t);
  localparam int unsigned RowWidth = $bits(row_t);
  localparam int unsigned RowBits = $bits(beam_row_t);
  localparam int unsigned FieldBits = $bits(ring_fields_t);

  localparam int unsigned Slots = RxQueuePackets;
  localparam int unsigned Depth = Slots * RingPayloadFlits;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned HeaderBits = FlitWidth - 32;
  localparam int unsigned OrderWidth = SlotWidth + 1;

  typedef logic [OrderWidth-1:0] order_t;

  ring_flit_t                   flit_q;
  logic                         ram_ready;
  logic                         busy_q;
  slot_t                        slot_q;
  logic         [ RowWidth-1:0] row_q;
  logic         [         31:0] crc_q;
  logic         [         31:0] crc_expect_q;
  logic         [         31:0] crc_next;
  logic         [    Slots-1:0] used_q;
  logic         [    Slots-1:0] used_d;
  ring_fields_t [    Slots-1:0] fields_q;
  slot_t        [    Slots-1:0] order_q;
  order_t                       order_wr_q;
  order_t                       order_rd_q;
  logic                         check_q;
  slot_t                        check_slot_q;
  logic         [         31:0] check_crc_q;
  logic         [         31:0] check_expect_q;
  logic                         check_good;
  logic         [    Slots-1:0] avail;
  logic                         free_any;
  slot_t                        free_slot;
  logic                         is_header;
  logic                         is_row;
  logic                         is_last;
  logic                         cut;
  logic                         take;
  logic                         full;
  ring_fields_t                 in_fields;
  logic                         ram_wr;
  logic         [AddrWidth-1:0] ram_wr_addr;
  logic         [AddrWidth-1:0] ram_rd_addr;
  logic         [  RowBits-1:0] ram_rd_data;
  ecc_event_t                   ram_err;

  // Register the link
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q <= '0;
    end else begin
      flit_q.valid <= link_i.valid && ram_ready;
      flit_q.sop   <= link_i.sop;
      flit_q.data  <= link_i.data;
    end
  end

  // Pick the lowest free slot, counting the one a new header cuts
  always_comb begin
    avail = ~used_q;
    if (busy_q) begin
      avail[slot_q] = 1'b1;
    end
    free_any  = 1'b0;
    free_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (avail[slot]) begin
        free_any  = 1'b1;
        free_slot = slot_t'(slot);
      end
    end
  end

  // Classify the flit
  assign in_fields = flit_q.data[FieldBits-1:0];
  assign is_header = flit_q.valid && flit_q.sop;
  assign is_row = flit_q.valid && !flit_q.sop && busy_q;
  assign cut = is_header && busy_q;
  assign full = is_header && !free_any;
  assign take = is_header && free_any;
  assign is_last = (take && in_fields.kind == 8'(RingSkip)) ||
      (is_row && row_q == RowWidth'(RingPayloadFlits - 1));

  always_comb begin
    crc_next = crc_q;
    if (is_header) begin
      crc_next = crc32_update(Crc32Init, flit_q.data, HeaderBits);
    end else if (is_row) begin
      crc_next = crc32_update(crc_q, flit_q.data, FlitWidth);
    end
  end

  // Track the packet in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      slot_q <= '0;
      row_q <= '0;
      crc_q <= '0;
      crc_expect_q <= '0;
    end else begin
      if (is_header) begin
        busy_q <= take && !is_last;
        slot_q <= free_slot;
        row_q <= '0;
        crc_q <= crc_next;
        crc_expect_q <= flit_q.data[FlitWidth-1-:32];
      end else if (is_row) begin
        busy_q <= !is_last;
        row_q  <= row_q + 1'b1;
        crc_q  <= crc_next;
      end
    end
  end

  // Keep the header of every slot
  always_ff @(posedge clk_i) begin
    if (take) begin
      fields_q[free_slot] <= in_fields;
    end
  end

  // Check the CRC one cycle after the last flit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
      check_slot_q <= '0;
      check_crc_q <= '0;
      check_expect_q <= '0;
    end else begin
      check_q <= is_last;
      check_slot_q <= is_header ? free_slot : slot_q;
      check_crc_q <= crc_next;
      check_expect_q <= is_header ? flit_q.data[FlitWidth-1-:32] : crc_expect_q;
    end
  end

  assign check_good = check_q && ~check_crc_q == check_expect_q;

  // Reserve at the header and free on a drop or a release
  always_comb begin
    used_d = used_q;
    if (cut) begin
      used_d[slot_q] = 1'b0;
    end
    if (check_q && !check_good) begin
      used_d[check_slot_q] = 1'b0;
    end
    if (release_i) begin
      used_d[release_slot_i] = 1'b0;
    end
    if (rows_release_i) begin
      used_d[rows_release_slot_i] = 1'b0;
    end
    if (take) begin
      used_d[free_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_d;
    end
  end

  // Keep the arrival order of checked packets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else begin
      if (check_good) begin
        order_q[order_wr_q[SlotWidth-1:0]] <= check_slot_q;
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (pop_i) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
    end
  end

  assign head_valid_o = order_wr_q != order_rd_q;
  assign head_slot_o = order_q[order_rd_q[SlotWidth-1:0]];
  assign head_o = fields_q[head_slot_o];

  assign drop_crc_o = cut || (check_q && !check_good);
  assign drop_full_o = full;

  // Store the payload rows
  assign ram_wr = is_row;
  assign ram_wr_addr = {slot_q, row_q};
  assign ram_rd_addr = {rd_slot_i, rd_row_i};

  ebc_ram_1r1w #(
      .DataWidth(RowBits),
      .Depth    (Depth),
      .Group    (RamTxQueue)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inject_i   (inject_i),
      .init_done_o(ram_ready),
      .wr_en_i    (ram_wr),
      .wr_addr_i  (ram_wr_addr),
      .wr_data_i  (flit_q.data[RowBits-1:0]),
      .rd_en_i    (rd_en_i),
      .rd_addr_i  (ram_rd_addr),
      .rd_valid_o (rd_valid_o),
      .rd_data_o  (ram_rd_data),
      .err_o      (ram_err)
  );

  assign rd_row_o = ram_rd_data;
  assign rd_ded_o = ram_err.ded;
  assign ecc_o = ram_err;
  assign init_done_o = ram_ready;

  `EBC_ASSERT_NEVER(pop_empty_a, pop_i && !head_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(order_overflow_a, check_good && (order_wr_q - order_rd_q) == order_t'(Slots),
                    clk_i, rst_ni)
  `EBC_ASSERT_NEVER(release_free_a, release_i && !used_q[release_slot_i], clk_i, rst_ni)
  `EBC_ASSERT_NEVER(rows_release_free_a, rows_release_i && !used_q[rows_release_slot_i], clk_i,
                    rst_ni)
  `EBC_ASSERT_NEVER(release_twice_a,
                    release_i && rows_release_i && release_slot_i == rows_release_slot_i, clk_i,
                    rst_ni)
  `EBC_ASSERT_NEVER(read_too_early_a, rd_en_i && !ram_ready, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(pop_known_a, pop_i, clk_i, rst_ni)

endmodule
