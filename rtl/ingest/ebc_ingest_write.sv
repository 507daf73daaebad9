// Ingest write side

module ebc_ingest_write #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned PtrWidth = 7,
    parameter int unsigned EntryLevelWidth = 6,
    parameter int unsigned StartEntryLimit = 16
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  ram_ready_i,
    input  logic                                  s_axis_tvalid_i,
    output logic                                  s_axis_tready_o,
    input  logic            [      DataWidth-1:0] s_axis_tdata_i,
    input  ebc_pkg::count_t                       s_axis_tuser_i,
    input  logic                                  s_axis_tlast_i,
    output logic                                  data_valid_o,
    input  logic                                  data_ready_i,
    output logic            [      DataWidth-1:0] data_o,
    input  logic            [       PtrWidth-1:0] data_level_i,
    output logic                                  entry_valid_o,
    input  logic                                  entry_ready_i,
    output logic            [       PtrWidth-1:0] entry_tag_o,
    output ebc_pkg::count_t                       entry_count_o,
    output logic                                  entry_start_o,
    input  logic            [EntryLevelWidth-1:0] entry_level_i,
    output logic                                  overflow_toggle_o,
    output logic                                  drop_toggle_o
);

  `include "ebc_assert.svh"

  localparam int unsigned Depth = 1 << (PtrWidth - 1);

  logic                            ram_ready_sync;
  logic                            tready_q;
  logic                            full_q;
  logic                            in_packet_q;
  logic                            held_q;
  logic                            discard_q;
  ebc_pkg::count_t                 next_count_q;
  ebc_pkg::count_t                 expected_q;
  logic                            expected_valid_q;
  logic                            stage_valid_q;
  logic            [DataWidth-1:0] stage_data_q;
  logic            [ PtrWidth-1:0] write_pos_q;
  logic                            overflow_toggle_q;
  logic                            drop_toggle_q;

  logic                            fire;
  logic                            first;
  logic                            keep;
  logic                            continuous;
  logic                            start_entry;
  logic                            write_beat;
  logic                            drop_beat;
  ebc_pkg::count_t                 beat_count;
  logic            [   PtrWidth:0] level_ahead;
  logic                            room;

  ebc_sync_bit #(
      .Width(1)
  ) u_sync_ram_ready (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ram_ready_i),
      .q_o   (ram_ready_sync)
  );

  // Classify the beat on the bus
  assign fire = s_axis_tvalid_i && tready_q;
  assign first = !in_packet_q;
  assign beat_count = first ? s_axis_tuser_i : next_count_q;
  assign keep = first ? !held_q : !discard_q;
  assign continuous = expected_valid_q && (beat_count == expected_q);
  assign start_entry = first && (entry_level_i < EntryLevelWidth'(StartEntryLimit));

  // A discontinuous beat without a free count entry cannot be placed, so it is dropped
  assign write_beat = fire && keep && (continuous || entry_ready_i);
  assign drop_beat = fire && keep && !continuous && !entry_ready_i;

  // Tag the count with the data position the beat will take
  assign entry_valid_o = write_beat && (!continuous || start_entry);
  assign entry_tag_o = write_pos_q + PtrWidth'(stage_valid_q);
  assign entry_count_o = beat_count;
  assign entry_start_o = first;

  // Write the data an ingest cycle after its count entry, so that the read side never
  // sees a beat before its count
  assign data_valid_o = stage_valid_q;
  assign data_o = stage_data_q;

  // Leave room for the staged beat and the one accepted now
  assign level_ahead = {1'b0, data_level_i} + (PtrWidth + 1)'(stage_valid_q) +
      (PtrWidth + 1)'(write_beat);
  assign room = level_ahead < (PtrWidth + 1)'(Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q <= 1'b0;
      full_q <= 1'b0;
      in_packet_q <= 1'b0;
      held_q <= 1'b0;
      discard_q <= 1'b0;
      next_count_q <= '0;
      expected_q <= '0;
      expected_valid_q <= 1'b0;
      stage_valid_q <= 1'b0;
      write_pos_q <= '0;
      overflow_toggle_q <= 1'b0;
      drop_toggle_q <= 1'b0;
    end else begin
      tready_q <= ram_ready_sync && room;
      full_q   <= ram_ready_sync && !room;

      // Track packet framing and counts
      if (fire) begin
        in_packet_q  <= !s_axis_tlast_i;
        next_count_q <= beat_count + 1'b1;
        if (first) begin
          discard_q <= held_q;
        end
      end

      // Mark a first beat that waits with TREADY low
      if (fire) begin
        held_q <= 1'b0;
      end else if (s_axis_tvalid_i && !tready_q && first) begin
        held_q <= 1'b1;
      end

      if (write_beat) begin
        expected_q <= beat_count + 1'b1;
        expected_valid_q <= 1'b1;
      end

      stage_valid_q <= write_beat;
      write_pos_q <= write_pos_q + PtrWidth'(stage_valid_q);

      // Report events to the core domain
      overflow_toggle_q <= overflow_toggle_q ^ (s_axis_tvalid_i && full_q);
      drop_toggle_q <= drop_toggle_q ^ drop_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_beat) begin
      stage_data_q <= s_axis_tdata_i;
    end
  end

  assign s_axis_tready_o = tready_q;
  assign overflow_toggle_o = overflow_toggle_q;
  assign drop_toggle_o = drop_toggle_q;

  `EBC_ASSERT_HANDSHAKE(axis_hold_a, s_axis_tvalid_i, s_axis_tready_o, {
                        s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i}, clk_i, rst_ni)
  `EBC_ASSERT(stage_room_a, !stage_valid_q || data_ready_i, clk_i, rst_ni)
  `EBC_ASSERT(start_entry_room_a, !start_entry || entry_ready_i, clk_i, rst_ni)
  `EBC_ASSERT(ready_after_ram_a, !tready_q || $past(ram_ready_sync), clk_i, rst_ni)
  `EBC_ASSERT(first_write_tagged_a, !write_beat || expected_valid_q || entry_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(tready_known_a, s_axis_tready_o, clk_i, rst_ni)

endmodule
