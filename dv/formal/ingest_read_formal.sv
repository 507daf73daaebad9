// Ingest read side proof harness

module ingest_read_formal #(
    parameter int unsigned PtrWidth     = 4,
    parameter int unsigned PlayoutLimit = 48
) (
    input logic                clk,
    input logic                ram_ready,
    input logic [         5:0] playout,
    input logic                data_valid,
    input logic [PtrWidth-1:0] data_level,
    input logic                entry_valid,
    input logic [PtrWidth-1:0] entry_tag,
    input logic [        15:0] entry_count_free,
    input logic                entry_start,
    input logic                relock,
    input logic                overflow_toggle,
    input logic                drop_toggle
);

  import ebc_pkg::*;

  localparam int unsigned SkidDepth = 8;
  localparam int unsigned LeadWidth = 13;

  // Slots a head can stay, and the room each place in the queue adds to the age
  localparam int unsigned StayLimit = LockWindow + 2;
  localparam int unsigned RankRoom = StayLimit + 2;

  // Skid entry as the read side packs it
  typedef struct packed {
    count_t               data;
    logic [LeadWidth-1:0] low;
    logic                 in_range;
    logic                 sign;
    logic                 live;
  } skid_entry_t;

  logic                 started_q = 1'b0;
  logic                 rst_n;
  ingest_cfg_t          cfg;
  count_t               entry_count;
  logic                 data_ready;
  logic                 entry_ready;
  timebase_t            time_base;
  ingest_slot_t         slot;
  ingest_status_t       status;
  logic                 pop;
  count_t               beat_count;
  count_t               last_count_q;
  logic                 last_known_q;
  count_t               slot_count_q;
  logic                 slot_seen_q;

  // Time base that each classified beat was compared with
  count_t               c_base_q;
  count_t               d_base_q;
  count_t               skid_base_q      [SkidDepth];
  count_t               head_base_q;

  // Stay of the head in slots and in cycles, and the recent write-side drops
  logic           [6:0] stay_q;
  logic           [1:0] stay_cycles_q;
  logic           [4:0] toggle_history_q;
  logic                 skid_write;
  logic                 tick;
  logic                 head_live;
  logic                 head_waits;
  logic                 head_early;
  count_t               head_age;

  // Beats popped and beats that left the head
  logic           [7:0] in_flight_q;
  logic                 relock_q;
  logic                 relocked_q;
  logic           [7:0] held;
  skid_entry_t          skid_entry;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Spread 16 free bits over a count: bits 12:0 and 33:32 are free and one
  // bit fills 31:13, so counts differ by small and by large amounts
  function automatic count_t spread(logic [15:0] free);
    return {30'd0, free[15:14], {19{free[13]}}, free[12:0]};
  endfunction

  function automatic logic in_range(count_t distance);
    return (distance[CountWidth-1:11] == '0) || (distance[CountWidth-1:11] == '1);
  endfunction

  // Oldest a queued beat can be, by its place behind the head
  function automatic count_t age_limit(logic [2:0] rank);
    case (rank)
      3'd0: return 64'(RankRoom * 8);
      3'd1: return 64'(RankRoom * 7);
      3'd2: return 64'(RankRoom * 6);
      3'd3: return 64'(RankRoom * 5);
      3'd4: return 64'(RankRoom * 4);
      3'd5: return 64'(RankRoom * 3);
      3'd6: return 64'(RankRoom * 2);
      default: return 64'(RankRoom);
    endcase
  endfunction

  assign entry_count = spread(entry_count_free);
  assign cfg = '{relock: relock, playout: playout, lol_limit: 16'd4};

  ebc_ingest_read #(
      .NumStreams(1),
      .DataWidth (CountWidth),
      .PtrWidth  (PtrWidth)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .rd_rst_ni        (rst_n),
      .ram_ready_i      (ram_ready),
      .cfg_i            (cfg),
      .data_valid_i     (data_valid),
      .data_ready_o     (data_ready),
      .data_i           (beat_count),
      .data_level_i     (data_level),
      .entry_valid_i    (entry_valid),
      .entry_ready_o    (entry_ready),
      .entry_tag_i      (entry_tag),
      .entry_count_i    (entry_count),
      .entry_start_i    (entry_start),
      .overflow_toggle_i(overflow_toggle),
      .drop_toggle_i    (drop_toggle),
      .time_o           (time_base),
      .slot_o           (slot),
      .status_o         (status)
  );

  // Count each popped beat as its entry gives or as one more than the last,
  // and send that count as the beat's data so that a taken beat names itself
  assign pop = data_ready;
  assign beat_count = dut.tag_hit ? entry_count : last_count_q + 1'b1;

  // Give the first beat an entry and keep the playout delay in range. The
  // write side toggles at most once an ingest cycle, which is never three
  // core cycles in a row.
  always_comb begin
    if (started_q) begin
      assume (!pop || last_known_q || dut.tag_hit);
      assume (playout >= 6'd2 && playout <= 6'(PlayoutLimit));
      assume (!data_valid || data_level != '0);
      assume (!((drop_toggle ^ toggle_history_q[0]) && (toggle_history_q[0] ^ toggle_history_q[1]) &&
                (toggle_history_q[1] ^ toggle_history_q[2])));
    end
  end

  assign skid_write = dut.d_valid_q && dut.skid_ready;
  assign tick = dut.locked_q && dut.slot_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_count_q <= '0;
      last_known_q <= 1'b0;
      slot_count_q <= '0;
      slot_seen_q <= 1'b0;
      toggle_history_q <= '0;
      in_flight_q <= '0;
      relock_q <= 1'b0;
      relocked_q <= 1'b0;
    end else begin
      if (time_base.slot && time_base.locked) begin
        slot_count_q <= time_base.count;
        slot_seen_q  <= 1'b1;
      end else if (!time_base.locked) begin
        slot_seen_q <= 1'b0;
      end
      if (pop) begin
        last_count_q <= beat_count;
        last_known_q <= 1'b1;
      end
      toggle_history_q <= {toggle_history_q[3:0], drop_toggle};
      relock_q <= relock;
      relocked_q <= relocked_q || (relock && dut.locked_q);

      // Keep the beats that a relock leaves in stages A to C
      if (relock) begin
        in_flight_q <= 8'(pop) + 8'(dut.a_valid_q) + 8'(dut.b_valid_q) + 8'(dut.c_valid_q);
      end else begin
        in_flight_q <= in_flight_q + 8'(pop) - 8'(dut.head_leaves);
      end
    end
  end

  // Follow the time base of each beat to the head
  always_ff @(posedge clk) begin
    if (dut.b_valid_q) begin
      c_base_q <= dut.lock_now ? dut.lock_time : dut.time_q;
    end
    if (dut.c_valid_q) begin
      d_base_q <= c_base_q;
    end
    if (skid_write) begin
      skid_base_q[dut.u_skid.wr_ptr_q] <= d_base_q;
    end
    if (dut.skid_pop) begin
      head_base_q <= skid_base_q[dut.u_skid.rd_ptr_q];
      stay_q <= '0;
      stay_cycles_q <= '0;
    end else begin
      stay_q <= stay_q + 7'(tick && stay_q != '1);
      stay_cycles_q <= stay_cycles_q + 2'(stay_cycles_q != 2'd3);
    end
  end

  assign held = 8'(dut.a_valid_q) + 8'(dut.b_valid_q) + 8'(dut.c_valid_q) + 8'(dut.d_valid_q) +
      8'(dut.skid_level) + 8'(dut.head_valid_q);

  // Classify the head against T with the full counts
  assign head_live = dut.head_valid_q && dut.head_q.live && dut.locked_q;
  assign head_age = dut.time_q - head_base_q;
  assign head_waits = head_live && dut.head_q.in_range && !dut.lead[LeadWidth-1] &&
      (dut.lead <= LeadWidth'(LockWindow));
  assign head_early = head_live && dut.head_early;

  always_comb begin
    if (started_q) begin
`ifndef INGEST_TIME
      // Check a beat is taken only in the slot of its own count
      if (dut.take) begin
        assert (dut.head_q.data == dut.time_q);
      end

      // Check a live beat at the head in the slot of its count is taken
      if (head_live && dut.slot_now && dut.head_q.data == dut.time_q) begin
        assert (dut.take);
      end

      // Check every popped beat leaves the head once, and a live one with one pulse
      assert (in_flight_q == held);
      if (dut.head_leaves && head_live) begin
        assert (32'(dut.take) + 32'(dut.stale_drop) + 32'(dut.window_drop) == 1);
      end

      // Reach a take and a full skid buffer behind a waiting head
`ifdef INGEST_READ_COVER
      cover (dut.take);
      cover (dut.skid_level == 4'(SkidDepth) && head_waits && dut.lead != '0);
      cover (dut.skid_level == 4'(SkidDepth) && head_waits && stay_q == 7'(PlayoutMax));
      cover (dut.take && relocked_q);
`endif

      // Tie the popped beats to the harness counts
      assert (!dut.a_valid_q || last_known_q);
      if (dut.a_valid_q) begin
        assert (dut.a_data_q == last_count_q);
        assert (dut.a_hit_q ? dut.a_count_q == last_count_q :
                              (dut.seq_known_q && dut.seq_count_q == last_count_q));
      end else begin
        assert (dut.seq_known_q == last_known_q);
        assert (!last_known_q || dut.seq_count_q == last_count_q + 1'b1);
      end
      if (dut.b_valid_q) begin
        assert (dut.b_count_q == dut.b_data_q);
      end

      // Tie each classified beat to the T it was compared with
      assert (32'(dut.credits_used) <= SkidDepth);
      if (dut.c_valid_q) begin
        assert (dut.c_low_q == dut.c_data_q[LeadWidth-1:0]);
        if (dut.c_live_q) begin
          assert (dut.locked_q);
          assert (dut.c_diff_q == dut.c_data_q - c_base_q);
          assert (dut.time_q - c_base_q <= 64'd1);
        end
      end
      if (dut.d_valid_q) begin
        assert (dut.d_low_q == dut.d_data_q[LeadWidth-1:0]);
        if (dut.d_live_q) begin
          assert (dut.locked_q);
          assert (dut.skid_in.in_range == in_range(dut.d_data_q - d_base_q));
          assert (dut.d_sign_q == (dut.d_data_q - d_base_q) >> (CountWidth - 1));
          assert (dut.time_q - d_base_q <= 64'd2);
        end
      end
      assert (dut.u_skid.wr_ptr_q == 3'(dut.u_skid.rd_ptr_q + dut.u_skid.level_q));
      for (int unsigned place = 0; place < SkidDepth; place++) begin
        skid_entry = skid_entry_t'(dut.u_skid.mem_q[place]);
        if (32'(3'(place - dut.u_skid.rd_ptr_q)) < 32'(dut.u_skid.level_q)) begin
          assert (skid_entry.low == skid_entry.data[LeadWidth-1:0]);
          if (skid_entry.live) begin
            assert (dut.locked_q);
            assert (skid_entry.in_range == in_range(skid_entry.data - skid_base_q[place]));
            assert (skid_entry.sign == (skid_entry.data - skid_base_q[place]) >> (CountWidth - 1));
            assert (dut.time_q - skid_base_q[place] <= age_limit(
                3'(place - dut.u_skid.rd_ptr_q)
            ) + (dut.head_valid_q ? 64'(stay_q) : 64'd0));
          end
        end
      end

      // Bound the stay of the head, so that a queued beat is judged in time
      if (dut.head_valid_q) begin
        assert (dut.head_q.low == dut.head_q.data[LeadWidth-1:0]);
        assert (!dut.head_q.live || dut.locked_q);
        if (head_live) begin
          assert (dut.head_q.in_range == in_range(dut.head_q.data - head_base_q));
          assert (dut.head_q.sign == (dut.head_q.data - head_base_q) >> (CountWidth - 1));
          assert (head_age <= 64'(RankRoom * (SkidDepth + 1)) + 64'(stay_q));
        end
        if (!head_live) begin
          assert (stay_cycles_q == '0 && stay_q == '0);
        end
        if (head_waits) begin
          assert (32'(stay_q) + 32'(dut.lead) <= 32'(StayLimit));
        end else if (head_early) begin
          assert (32'(stay_q) <= 32'(stay_cycles_q));
          assert (stay_cycles_q == '0 || (toggle_history_q[2] ^ toggle_history_q[3]));
          assert (stay_cycles_q <= 2'd1 || (toggle_history_q[3] ^ toggle_history_q[4]));
          assert (stay_cycles_q <= 2'd2);
        end else begin
          assert (stay_q == '0);
        end
      end
      assert (dut.u_sync_drop.stage_q[0] == toggle_history_q[0]);
      assert (dut.drop_seen_sync == toggle_history_q[1]);
      assert (dut.drop_seen_q == toggle_history_q[2]);
      assert (!((toggle_history_q[0] ^ toggle_history_q[1]) &&
                (toggle_history_q[1] ^ toggle_history_q[2]) &&
                (toggle_history_q[2] ^ toggle_history_q[3])));
      assert (!((toggle_history_q[1] ^ toggle_history_q[2]) &&
                (toggle_history_q[2] ^ toggle_history_q[3]) &&
                (toggle_history_q[3] ^ toggle_history_q[4])));

`endif

      // Tie the output and the last locked slot to the time base
      if (time_base.locked) begin
        assert (dut.locked_q == !relock_q);
        assert (dut.time_q == time_base.count + CountWidth'(time_base.slot && !relock_q));
        if (slot_seen_q) begin
          assert (dut.time_q == slot_count_q + 1'b1 + CountWidth'(time_base.slot && !relock_q));
        end
      end

      // Check each locked slot's count is the previous one plus one
      if (time_base.slot && time_base.locked && slot_seen_q) begin
        assert (time_base.count == slot_count_q + 1'b1);
      end
    end
  end

endmodule
