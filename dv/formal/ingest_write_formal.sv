// Ingest write side proof harness

module ingest_write_formal #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned DataDepth = 64,
    parameter int unsigned EntryDepth = 32,
    localparam int unsigned PtrWidth = $clog2(DataDepth) + 1,
    localparam int unsigned EntryLevelWidth = $clog2(EntryDepth) + 1
) (
    input logic                                  clk,
    input logic                                  rst_ingest_n,
    input logic                                  rst_core_n,
    input logic                                  ram_ready,
    input logic                                  tvalid,
    input logic            [      DataWidth-1:0] tdata,
    input ebc_pkg::count_t                       tuser,
    input logic                                  tlast,
    input logic            [       PtrWidth-1:0] data_freed,
    input logic            [EntryLevelWidth-1:0] entry_freed
);

  import ebc_pkg::*;

  localparam int unsigned StartEntryLimit = EntryDepth / 2;
  localparam int unsigned ReadyEdges = 3;

  logic                         started_q = 1'b0;
  logic                         both_rst_n;
  logic                         write_rst_n;
  logic                         tready;
  logic                         data_valid;
  logic                         data_ready;
  logic   [      DataWidth-1:0] data;
  logic   [       PtrWidth-1:0] data_level;
  logic                         entry_valid;
  logic                         entry_ready;
  logic   [       PtrWidth-1:0] entry_tag;
  count_t                       entry_count;
  logic                         entry_start;
  logic   [EntryLevelWidth-1:0] entry_level;
  logic                         overflow_toggle;
  logic                         drop_toggle;

  // Bus model
  logic                         fire;
  logic                         first_q;
  logic                         held_q;
  logic                         discard_q;
  count_t                       base_q;
  count_t                       index_q;
  count_t                       expected_count;
  logic                         keep;
  logic                         discontinuous;
  logic                         write_expected;
  logic                         drop_expected;
  logic                         entry_expected;
  logic                         last_valid_q;
  count_t                       last_count_q;

  // FIFO views of the write side
  logic   [       PtrWidth-1:0] data_written_q;
  logic   [       PtrWidth-1:0] data_seen_q;
  logic   [EntryLevelWidth-1:0] entries_written_q;
  logic   [EntryLevelWidth-1:0] entries_seen_q;
  logic   [         PtrWidth:0] level_ahead;

  // Outcome of the last accepted beat
  logic                         pending_write_q;
  logic                         pending_drop_q;
  logic   [      DataWidth-1:0] pending_data_q;
  logic                         pending_tagged_q;
  logic   [       PtrWidth-1:0] pending_tag_q;
  logic                         drop_toggle_q;
  count_t                       rebuilt_q;
  logic                         rebuilt_valid_q;
  count_t                       rebuilt;

  // Reset edges
  logic   [                2:0] release_edges_q;
  logic   [                1:0] ready_edges_q;
  logic                         ready_prev_q;
  logic                         room_prev_q;

  // Hold the ingest reset in the first step
  always_ff @(posedge clk) started_q <= 1'b1;

  assign both_rst_n = rst_ingest_n && rst_core_n;

  ebc_sync_reset u_sync_rst_write (
      .clk_i (clk),
      .rst_ni(both_rst_n),
      .rst_no(write_rst_n)
  );

  ebc_ingest_write #(
      .DataWidth      (DataWidth),
      .PtrWidth       (PtrWidth),
      .EntryLevelWidth(EntryLevelWidth),
      .StartEntryLimit(StartEntryLimit)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (write_rst_n),
      .ram_ready_i      (ram_ready),
      .s_axis_tvalid_i  (tvalid),
      .s_axis_tready_o  (tready),
      .s_axis_tdata_i   (tdata),
      .s_axis_tuser_i   (tuser),
      .s_axis_tlast_i   (tlast),
      .data_valid_o     (data_valid),
      .data_ready_i     (data_ready),
      .data_o           (data),
      .data_level_i     (data_level),
      .entry_valid_o    (entry_valid),
      .entry_ready_i    (entry_ready),
      .entry_tag_o      (entry_tag),
      .entry_count_o    (entry_count),
      .entry_start_o    (entry_start),
      .entry_level_i    (entry_level),
      .overflow_toggle_o(overflow_toggle),
      .drop_toggle_o    (drop_toggle)
  );

  // Play both FIFOs as the write side sees them. The read side frees any
  // number of words that were written, which covers every synchronizer delay.
  assign data_level = data_written_q - data_seen_q;
  assign data_ready = data_level != PtrWidth'(DataDepth);
  assign entry_level = entries_written_q - entries_seen_q;
  assign entry_ready = entry_level != EntryLevelWidth'(EntryDepth);

  // Frame packets and number beats from the bus alone
  assign fire = tvalid && tready;
  assign expected_count = first_q ? tuser : base_q + index_q;
  assign keep = first_q ? !held_q : !discard_q;
  assign discontinuous = !last_valid_q || (expected_count != last_count_q + 1'b1);
  assign write_expected = fire && keep && (!discontinuous || entry_ready);
  assign drop_expected = fire && keep && discontinuous && !entry_ready;
  assign entry_expected = write_expected &&
      (discontinuous || (first_q && entry_level < EntryLevelWidth'(StartEntryLimit)));

  // Rebuild the count as the read side does
  assign rebuilt = entry_valid ? entry_count : rebuilt_q + 1'b1;

  assign level_ahead = {1'b0, data_level} + (PtrWidth + 1)'(pending_write_q) +
      (PtrWidth + 1)'(write_expected);

  always_comb begin
    if (!started_q) begin
      assume (!rst_ingest_n);
    end
    assume (data_freed <= data_level);
    assume (entry_freed <= entry_level);

    // Keep the RAM clear finished until a core reset
    assume (rst_core_n || !ram_ready);
    if (started_q && ready_prev_q && !ram_ready) begin
      assume (!rst_core_n);
    end
  end

  always_ff @(posedge clk or negedge write_rst_n) begin
    if (!write_rst_n) begin
      first_q <= 1'b1;
      held_q <= 1'b0;
      discard_q <= 1'b0;
      base_q <= '0;
      index_q <= '0;
      last_valid_q <= 1'b0;
      last_count_q <= '0;
      data_written_q <= '0;
      data_seen_q <= '0;
      entries_written_q <= '0;
      entries_seen_q <= '0;
      pending_write_q <= 1'b0;
      pending_drop_q <= 1'b0;
      pending_tagged_q <= 1'b0;
      pending_tag_q <= '0;
      drop_toggle_q <= 1'b0;
      rebuilt_q <= '0;
      rebuilt_valid_q <= 1'b0;
      room_prev_q <= 1'b1;
    end else begin
      if (fire) begin
        first_q <= tlast;
        if (first_q) begin
          base_q <= tuser;
          index_q <= 64'd1;
          discard_q <= held_q;
        end else begin
          index_q <= index_q + 1'b1;
        end
      end
      if (fire) begin
        held_q <= 1'b0;
      end else if (tvalid && !tready && first_q) begin
        held_q <= 1'b1;
      end
      if (write_expected) begin
        last_valid_q <= 1'b1;
        last_count_q <= expected_count;
        rebuilt_q <= rebuilt;
        rebuilt_valid_q <= 1'b1;
      end

      data_written_q <= data_written_q + PtrWidth'(data_valid && data_ready);
      data_seen_q <= data_seen_q + data_freed;
      entries_written_q <= entries_written_q + PtrWidth'(entry_valid && entry_ready);
      entries_seen_q <= entries_seen_q + entry_freed;

      pending_write_q <= write_expected;
      pending_drop_q <= drop_expected;
      pending_tagged_q <= write_expected && entry_valid;
      pending_tag_q <= entry_tag;
      drop_toggle_q <= drop_toggle;
      room_prev_q <= level_ahead < (PtrWidth + 1)'(DataDepth);
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      pending_data_q <= tdata;
    end
  end

  // Count the edges that see both resets high, then those that see the RAM ready
  always_ff @(posedge clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      release_edges_q <= '0;
      ready_edges_q   <= '0;
    end else begin
      if (release_edges_q != 3'd7) begin
        release_edges_q <= release_edges_q + 1'b1;
      end
      if (release_edges_q >= 3'd2 && ram_ready && ready_edges_q != 2'(ReadyEdges)) begin
        ready_edges_q <= ready_edges_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    ready_prev_q <= ram_ready;
  end

  always_comb begin
    if (started_q) begin
      // Check TREADY is low in reset and rises exactly after the third ready edge
      if (!both_rst_n) begin
        assert (!tready);
      end
      if (tready) begin
        assert (ready_edges_q == 2'(ReadyEdges));
      end
      if (ready_edges_q == 2'(ReadyEdges) && room_prev_q) begin
        assert (tready);
      end

      // Check a beat is written, or dropped and counted, exactly as the rules give
      if (write_rst_n) begin
        assert (data_valid == pending_write_q);
        assert ((drop_toggle != drop_toggle_q) == pending_drop_q);
        if (pending_write_q) begin
          assert (data == pending_data_q);
        end
      end

      // Check the count entries and the rebuilt count of each written beat
      if (write_rst_n) begin
        assert (entry_valid == entry_expected);
        if (entry_valid) begin
          assert (entry_start == first_q);
        end
        if (write_expected) begin
          assert (rebuilt_valid_q || entry_valid);
          assert (rebuilt == expected_count);
        end
        if (pending_tagged_q) begin
          assert (pending_tag_q == data_written_q);
        end
      end

      // Check neither FIFO is written when full
      if (data_valid) begin
        assert (data_ready);
      end
      if (entry_valid) begin
        assert (entry_ready);
      end

      // Reach the rules that matter
`ifdef INGEST_WRITE_COVER
      cover (drop_expected);
      cover (fire && first_q && held_q);
      cover (write_expected && !discontinuous && first_q && entry_level >= EntryLevelWidth'(StartEntryLimit));
      cover (tvalid && !tready && ready_edges_q == 2'(ReadyEdges));
      cover (write_expected && entry_expected && !first_q);
      cover (fire && !keep && !first_q);
`endif

      // Tie the reset and ready synchronizers to the edge counts
      assert (u_sync_rst_write.stage_q[0] == (release_edges_q >= 3'd1));
      assert (write_rst_n == (release_edges_q >= 3'd2));
      assert (ready_edges_q == '0 || release_edges_q >= 3'd3);
      assert (ready_edges_q == '0 || ready_prev_q);
      if (write_rst_n) begin
        assert (dut.u_sync_ram_ready.stage_q[0] == (ready_edges_q >= 2'd1));
        assert (dut.ram_ready_sync == (ready_edges_q >= 2'd2));
        assert (dut.tready_q == (ready_edges_q == 2'(ReadyEdges) && room_prev_q));
      end

      // Tie the logic to the bus model
      if (write_rst_n) begin
        assert (dut.in_packet_q == !first_q);
        assert (dut.held_q == held_q);
        assert (first_q || dut.discard_q == discard_q);
        assert (first_q || dut.next_count_q == base_q + index_q);
        assert (dut.expected_valid_q == last_valid_q);
        assert (!last_valid_q || dut.expected_q == last_count_q + 1'b1);
        assert (!last_valid_q || rebuilt_q == last_count_q);
        assert (rebuilt_valid_q == last_valid_q);
        assert (dut.stage_valid_q == pending_write_q);
        assert (dut.write_pos_q == data_written_q);
        assert (data_level <= PtrWidth'(DataDepth));
        assert (entry_level <= EntryLevelWidth'(EntryDepth));
        assert (!pending_write_q || data_level < PtrWidth'(DataDepth));
      end
    end
  end

endmodule
