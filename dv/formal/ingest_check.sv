// Ingest proof properties for simulation

module ebc_ingest_write_check #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned PtrWidth = 7,
    parameter int unsigned EntryLevelWidth = 6,
    parameter int unsigned StartEntryLimit = 16
) (
    input logic                                  clk_i,
    input logic                                  rst_ingest_ni,
    input logic                                  rst_core_ni,
    input logic                                  write_rst_ni,
    input logic                                  ram_ready_i,
    input logic                                  tvalid_i,
    input logic                                  tready_i,
    input logic            [      DataWidth-1:0] tdata_i,
    input ebc_pkg::count_t                       tuser_i,
    input logic                                  tlast_i,
    input logic                                  data_valid_i,
    input logic                                  data_ready_i,
    input logic            [      DataWidth-1:0] data_i,
    input logic            [       PtrWidth-1:0] data_level_i,
    input logic                                  entry_valid_i,
    input logic                                  entry_ready_i,
    input logic            [       PtrWidth-1:0] entry_tag_i,
    input ebc_pkg::count_t                       entry_count_i,
    input logic                                  entry_start_i,
    input logic            [EntryLevelWidth-1:0] entry_level_i,
    input logic                                  drop_toggle_i
);

  localparam int unsigned Depth = 1 << (PtrWidth - 1);
  localparam int unsigned ReadyEdges = 3;

  logic                            fire;
  logic                            first_q;
  logic                            held_q;
  logic                            discard_q;
  ebc_pkg::count_t                 base_q;
  ebc_pkg::count_t                 index_q;
  ebc_pkg::count_t                 expected_count;
  logic                            keep;
  logic                            discontinuous;
  logic                            write_expected;
  logic                            drop_expected;
  logic                            entry_expected;
  logic                            last_valid_q;
  ebc_pkg::count_t                 last_count_q;
  logic            [ PtrWidth-1:0] data_written_q;
  logic                            pending_write_q;
  logic                            pending_drop_q;
  logic            [DataWidth-1:0] pending_data_q;
  logic                            pending_tagged_q;
  logic            [ PtrWidth-1:0] pending_tag_q;
  logic                            drop_toggle_q;
  ebc_pkg::count_t                 rebuilt_q;
  logic                            rebuilt_valid_q;
  ebc_pkg::count_t                 rebuilt;
  logic            [   PtrWidth:0] level_ahead;
  logic                            room_prev_q;
  logic            [          2:0] release_edges_q;
  logic            [          1:0] ready_edges_q;
  logic                            clocked_q = 1'b0;

  // Frame packets and number beats from the bus alone
  assign fire = tvalid_i && tready_i;
  assign expected_count = first_q ? tuser_i : base_q + index_q;
  assign keep = first_q ? !held_q : !discard_q;
  assign discontinuous = !last_valid_q || (expected_count != last_count_q + 1'b1);
  assign write_expected = fire && keep && (!discontinuous || entry_ready_i);
  assign drop_expected = fire && keep && discontinuous && !entry_ready_i;
  assign entry_expected = write_expected &&
      (discontinuous || (first_q && entry_level_i < EntryLevelWidth'(StartEntryLimit)));
  assign rebuilt = entry_valid_i ? entry_count_i : rebuilt_q + 1'b1;
  assign level_ahead = {1'b0, data_level_i} + (PtrWidth + 1)'(pending_write_q) +
      (PtrWidth + 1)'(write_expected);

  always_ff @(posedge clk_i or negedge write_rst_ni) begin
    if (!write_rst_ni) begin
      first_q <= 1'b1;
      held_q <= 1'b0;
      discard_q <= 1'b0;
      base_q <= '0;
      index_q <= '0;
      last_valid_q <= 1'b0;
      last_count_q <= '0;
      data_written_q <= '0;
      pending_write_q <= 1'b0;
      pending_drop_q <= 1'b0;
      pending_data_q <= '0;
      pending_tagged_q <= 1'b0;
      pending_tag_q <= '0;
      drop_toggle_q <= 1'b0;
      rebuilt_q <= '0;
      rebuilt_valid_q <= 1'b0;
      room_prev_q <= 1'b1;
    end else begin
      if (fire) begin
        first_q <= tlast_i;
        if (first_q) begin
          base_q <= tuser_i;
          index_q <= 64'd1;
          discard_q <= held_q;
        end else begin
          index_q <= index_q + 1'b1;
        end
      end
      if (fire) begin
        held_q <= 1'b0;
      end else if (tvalid_i && !tready_i && first_q) begin
        held_q <= 1'b1;
      end
      if (write_expected) begin
        last_valid_q <= 1'b1;
        last_count_q <= expected_count;
        rebuilt_q <= rebuilt;
        rebuilt_valid_q <= 1'b1;
      end
      data_written_q <= data_written_q + PtrWidth'(data_valid_i && data_ready_i);
      pending_write_q <= write_expected;
      pending_drop_q <= drop_expected;
      pending_data_q <= tdata_i;
      pending_tagged_q <= write_expected && entry_valid_i;
      pending_tag_q <= entry_tag_i;
      drop_toggle_q <= drop_toggle_i;
      room_prev_q <= level_ahead < (PtrWidth + 1)'(Depth);
    end
  end

  // Count the edges that see both resets high, then those that see the RAM ready
  always_ff @(posedge clk_i or negedge rst_ingest_ni or negedge rst_core_ni) begin
    if (!rst_ingest_ni || !rst_core_ni) begin
      release_edges_q <= '0;
      ready_edges_q   <= '0;
    end else begin
      if (release_edges_q != 3'd7) begin
        release_edges_q <= release_edges_q + 1'b1;
      end
      if (!ram_ready_i) begin
        ready_edges_q <= '0;
      end else if (release_edges_q >= 3'd2 && ready_edges_q != 2'(ReadyEdges)) begin
        ready_edges_q <= ready_edges_q + 1'b1;
      end
    end
  end

  // Wait for the first edge, because a flop whose reset is low from time 0 keeps its
  // random initial value until then
  always_ff @(posedge clk_i) begin
    clocked_q <= 1'b1;
  end

  // TREADY in and after reset
  ingest_ready_reset_a :
  assert property (@(posedge clk_i) disable iff (!clocked_q)
      !(rst_ingest_ni && rst_core_ni) |-> !tready_i)
  else $error("%m: TREADY high in reset");
  ingest_ready_early_a :
  assert property (@(posedge clk_i) disable iff (!clocked_q)
      tready_i |-> ready_edges_q == 2'(ReadyEdges))
  else $error("%m: TREADY high before the third ready edge");
  ingest_ready_first_a :
  assert property (@(posedge clk_i) disable iff (!write_rst_ni)
      (ready_edges_q == 2'(ReadyEdges) && room_prev_q) |-> tready_i)
  else $error("%m: TREADY low with the RAM ready and room");

  // Each accepted beat written or dropped once
  ingest_write_once_a :
  assert property (@(posedge clk_i) disable iff (!write_rst_ni) data_valid_i == pending_write_q)
  else $error("%m: beat not written exactly once");
  ingest_write_data_a :
  assert property (@(posedge clk_i) disable iff (!write_rst_ni)
      pending_write_q |-> data_i == pending_data_q)
  else $error("%m: beat written with other data");
  ingest_drop_once_a :
  assert property (@(posedge clk_i) disable iff (!write_rst_ni)
      (drop_toggle_i != drop_toggle_q) == pending_drop_q)
  else $error("%m: write-side drop not counted exactly once");
  ingest_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!write_rst_ni)
      (!data_valid_i || data_ready_i) && (!entry_valid_i || entry_ready_i))
  else $error("%m: crossing FIFO written when full");

  // Count entries and the count the read side rebuilds
  ingest_entry_a :
  assert property (@(posedge clk_i) disable iff (!write_rst_ni)
      entry_valid_i == entry_expected && (!entry_valid_i || entry_start_i == first_q))
  else $error("%m: count entry not as the rules give");
  ingest_count_a :
  assert property (@(posedge clk_i) disable iff (!write_rst_ni)
      write_expected |-> (rebuilt_valid_q || entry_valid_i) && rebuilt == expected_count)
  else $error("%m: beat count is not its packet's TUSER plus its index");
  ingest_tag_a :
  assert property (@(posedge clk_i) disable iff (!write_rst_ni)
      pending_tagged_q |-> pending_tag_q == data_written_q)
  else $error("%m: count entry tagged with another data place");

endmodule

module ebc_ingest_read_check #(
    parameter int unsigned SkidLevelWidth = 4
) (
    input logic                                 clk_i,
    input logic                                 rd_rst_ni,
    input logic                                 relock_i,
    input logic                                 pop_i,
    input logic                                 a_valid_i,
    input logic                                 b_valid_i,
    input logic                                 c_valid_i,
    input logic                                 d_valid_i,
    input logic            [SkidLevelWidth-1:0] skid_level_i,
    input logic                                 head_valid_i,
    input logic                                 head_live_i,
    input logic                                 locked_i,
    input logic                                 slot_i,
    input ebc_pkg::count_t                      head_count_i,
    input ebc_pkg::count_t                      time_i,
    input logic                                 head_leaves_i,
    input logic                                 take_i,
    input logic                                 stale_drop_i,
    input logic                                 window_drop_i
);

  logic [7:0] in_flight_q;
  logic [7:0] held;

  assign held = 8'(a_valid_i) + 8'(b_valid_i) + 8'(c_valid_i) + 8'(d_valid_i) + 8'(skid_level_i) +
      8'(head_valid_i);

  // Follow the beats in flight, of which a relock keeps those in stages A to C
  always_ff @(posedge clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      in_flight_q <= '0;
    end else if (relock_i) begin
      in_flight_q <= 8'(pop_i) + 8'(a_valid_i) + 8'(b_valid_i) + 8'(c_valid_i);
    end else begin
      in_flight_q <= in_flight_q + 8'(pop_i) - 8'(head_leaves_i);
    end
  end

  ingest_held_a :
  assert property (@(posedge clk_i) disable iff (!rd_rst_ni) held == in_flight_q)
  else $error("%m: popped beat lost or repeated");
  ingest_leave_once_a :
  assert property (@(posedge clk_i) disable iff (!rd_rst_ni)
      (head_leaves_i && head_live_i && locked_i) |-> $onehot(
      {take_i, stale_drop_i, window_drop_i}
  ))
  else $error("%m: live beat left the head without exactly one outcome");
  ingest_take_due_a :
  assert property (@(posedge clk_i) disable iff (!rd_rst_ni)
      (head_valid_i && head_live_i && locked_i && slot_i && head_count_i == time_i) |-> take_i)
  else $error("%m: live beat at the head in its slot not taken");

endmodule

bind ebc_ingest ebc_ingest_write_check u_write_check (
    .clk_i        (clk_ingest_i),
    .rst_ingest_ni(rst_ingest_ni),
    .rst_core_ni  (rst_core_ni),
    .write_rst_ni (write_rst_n),
    .ram_ready_i  (ram_ready_i),
    .tvalid_i     (s_axis_tvalid_i),
    .tready_i     (s_axis_tready_o),
    .tdata_i      (s_axis_tdata_i),
    .tuser_i      (s_axis_tuser_i),
    .tlast_i      (s_axis_tlast_i),
    .data_valid_i (data_wr_valid),
    .data_ready_i (data_wr_ready),
    .data_i       (data_wr),
    .data_level_i (data_wr_level),
    .entry_valid_i(entry_wr_valid),
    .entry_ready_i(entry_wr_ready),
    .entry_tag_i  (entry_wr.tag),
    .entry_count_i(entry_wr.count),
    .entry_start_i(entry_wr.start),
    .entry_level_i(entry_wr_level),
    .drop_toggle_i(drop_toggle)
);

bind ebc_ingest_read ebc_ingest_read_check u_read_check (
    .clk_i        (clk_i),
    .rd_rst_ni    (rd_rst_ni),
    .relock_i     (relock),
    .pop_i        (pop),
    .a_valid_i    (a_valid_q),
    .b_valid_i    (b_valid_q),
    .c_valid_i    (c_valid_q),
    .d_valid_i    (d_valid_q),
    .skid_level_i (skid_level),
    .head_valid_i (head_valid_q),
    .head_live_i  (head_q.live),
    .locked_i     (locked_q),
    .slot_i       (slot_now),
    .head_count_i (head_count_shadow_q),
    .time_i       (time_q),
    .head_leaves_i(head_leaves),
    .take_i       (take),
    .stale_drop_i (stale_drop),
    .window_drop_i(window_drop)
);
