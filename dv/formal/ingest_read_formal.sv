// Ingest read side proof harness

module ingest_read_formal #(
    parameter int unsigned PtrWidth     = 4,
    parameter int unsigned PlayoutLimit = 4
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
    input logic                overflow_toggle,
    input logic                drop_toggle
);

  import ebc_pkg::*;


  logic                  started_q = 1'b0;
  logic                  rst_n;
  ingest_cfg_t           cfg;
  count_t                entry_count;
  logic                  data_ready;
  logic                  entry_ready;
  timebase_t             time_base;
  ingest_slot_t          slot;
  ingest_status_t        status;
  logic                  pop;
  count_t                beat_count;
  count_t                last_count_q;
  logic                  last_known_q;
  count_t                slot_count_q;
  logic                  slot_seen_q;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Spread 16 free bits over a count: bits 12:0 and 33:32 are free and one
  // bit fills 31:13, so counts differ by small and by large amounts
  function automatic count_t spread(logic [15:0] free);
    return {30'd0, free[15:14], {19{free[13]}}, free[12:0]};
  endfunction

  assign entry_count = spread(entry_count_free);
  assign cfg = '{relock: 1'b0, playout: playout, lol_limit: 16'd4};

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

  // Give the first beat an entry and keep the playout delay in range
  always_comb begin
    if (started_q) begin
      assume (!pop || last_known_q || dut.tag_hit);
      assume (playout <= 6'(PlayoutLimit));
      assume (!data_valid || data_level != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_count_q <= '0;
      last_known_q <= 1'b0;
      slot_count_q <= '0;
      slot_seen_q <= 1'b0;
    end else begin
      if (time_base.slot && time_base.locked) begin
        slot_count_q <= time_base.count;
        slot_seen_q  <= 1'b1;
      end
      if (pop) begin
        last_count_q <= beat_count;
        last_known_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started_q) begin
`ifndef INGEST_TIME
      // Check a beat is taken only in the slot of its own count
      if (dut.take) begin
        assert (dut.head_q.data == dut.time_q);
      end

      // Check a live beat at the head in the slot of its count is taken
      if (dut.head_valid_q && dut.head_q.live && dut.locked_q && dut.slot_now &&
          dut.head_q.data == dut.time_q) begin
        assert (dut.take);
      end

`else
      // Tie the output and the last locked slot to the time base
      assert (!time_base.locked || (dut.locked_q && dut.time_q ==
                                    time_base.count + CountWidth'(time_base.slot)));
      assert (!slot_seen_q || (time_base.locked && dut.time_q == slot_count_q + 1'b1 +
                               CountWidth'(time_base.slot)));
`endif

      // Check each locked slot's count is the previous one plus one
      if (time_base.slot && time_base.locked && slot_seen_q) begin
        assert (time_base.count == slot_count_q + 1'b1);
      end
    end
  end

endmodule
