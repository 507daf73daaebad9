// Asynchronous FIFO proof harness

module fifo_async_formal #(
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 8
) (
    input logic             wr_clk,
    input logic             rd_clk,
    input logic             wr_valid,
    input logic [Width-1:0] wr_data,
    input logic             rd_ready,
    input logic             wr_ptr_late,
    input logic             rd_ptr_late
);

  localparam int unsigned PtrWidth = $clog2(Depth) + 1;
  localparam int unsigned CountWidth = PtrWidth + 1;

  (* gclk *) logic gclk;

  logic                  started_q = 1'b0;
  logic                  rst_n;
  logic                  wr_ready;
  logic [  PtrWidth-1:0] wr_level;
  logic                  rd_valid;
  logic [     Width-1:0] rd_data;
  logic [  PtrWidth-1:0] rd_level;
  logic                  wr_fire;
  logic                  rd_fire;
  logic [CountWidth-1:0] wr_count_q;
  logic [CountWidth-1:0] rd_count_q;
  logic [CountWidth-1:0] occupancy;
  logic [CountWidth-1:0] rd_seen_q        [2];
  logic [CountWidth-1:0] wr_seen_q        [2];
  logic [CountWidth-1:0] rd_held_q;
  logic [CountWidth-1:0] wr_held_q;
  logic [CountWidth-1:0] wr_view;
  logic [CountWidth-1:0] rd_view;
  logic                  tracked_q;
  logic [CountWidth+2:0] chain_sum;
  logic [     Width-1:0] tracked_data_q;

  logic [CountWidth-1:0] chosen;

  // Hold both resets for the first step only
  always_ff @(posedge gclk) started_q <= 1'b1;

  // Pick the tracked word from the free initial state
  always_ff @(posedge gclk) chosen <= chosen;
  assign rst_n = started_q;

  ebc_fifo_async #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .wr_clk_i  (wr_clk),
      .wr_rst_ni (rst_n),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data),
      .wr_level_o(wr_level),
      .rd_clk_i  (rd_clk),
      .rd_rst_ni (rst_n),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready),
      .rd_data_o (rd_data),
      .rd_level_o(rd_level)
  );

  // Let each pointer crossing resolve an edge late
  assign dut.u_sync_rd_ptr.late = rd_ptr_late;
  assign dut.u_sync_wr_ptr.late = wr_ptr_late;

  assign wr_fire = wr_valid && wr_ready;
  assign rd_fire = rd_valid && rd_ready;

  // Count writes and record the chosen word
  always_ff @(posedge wr_clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count_q <= '0;
      tracked_data_q <= '0;
      rd_held_q <= '0;
      rd_seen_q[0] <= '0;
      rd_seen_q[1] <= '0;
    end else begin
      wr_count_q <= wr_count_q + CountWidth'(wr_fire);
      if (wr_fire && wr_count_q == chosen) begin
        tracked_data_q <= wr_data;
      end
      rd_held_q <= rd_count_q;
      rd_seen_q[0] <= rd_ptr_late ? rd_held_q : rd_count_q;
      rd_seen_q[1] <= rd_seen_q[0];
    end
  end

  // Count reads
  always_ff @(posedge rd_clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q <= '0;
      wr_held_q <= '0;
      wr_seen_q[0] <= '0;
      wr_seen_q[1] <= '0;
    end else begin
      rd_count_q <= rd_count_q + CountWidth'(rd_fire);
      wr_held_q <= wr_count_q;
      wr_seen_q[0] <= wr_ptr_late ? wr_held_q : wr_count_q;
      wr_seen_q[1] <= wr_seen_q[0];
    end
  end

  // The chosen word is in the FIFO between its write and its read
  assign occupancy = wr_count_q - rd_count_q;
  assign tracked_q = CountWidth'(chosen - rd_count_q) < occupancy;

  // Each side sees the other's count through two flops
  assign wr_view   = wr_count_q - rd_seen_q[1];
  assign rd_view   = wr_seen_q[1] - rd_count_q;

  function automatic logic [PtrWidth-1:0] gray(logic [CountWidth-1:0] count);
    return count[PtrWidth-1:0] ^ (count[PtrWidth-1:0] >> 1);
  endfunction

  function automatic logic [CountWidth+2:0] gap(logic [CountWidth-1:0] ahead,
                                                logic [CountWidth-1:0] behind);
    logic [CountWidth-1:0] difference;
    difference = ahead - behind;
    return (CountWidth + 3)'(difference);
  endfunction

  // Order the counts around the two synchronizers
  assign chain_sum = gap(
      wr_count_q, wr_held_q
  ) + gap(
      wr_held_q, wr_seen_q[0]
  ) + gap(
      wr_seen_q[0], wr_seen_q[1]
  ) + gap(
      wr_seen_q[1], rd_count_q
  ) + gap(
      rd_count_q, rd_held_q
  ) + gap(
      rd_held_q, rd_seen_q[0]
  ) + gap(
      rd_seen_q[0], rd_seen_q[1]
  );

  always_comb begin
    if (started_q) begin
      // Tie the pointers and synchronizer stages to the counts
      assert (dut.wr_bin_q == wr_count_q[PtrWidth-1:0]);
      assert (dut.rd_bin_q == rd_count_q[PtrWidth-1:0]);
      assert (dut.wr_gray_q == gray(wr_count_q));
      assert (dut.rd_gray_q == gray(rd_count_q));
      assert (dut.u_sync_wr_ptr.stage_q[0] == gray(wr_seen_q[0]));
      assert (dut.u_sync_wr_ptr.stage_q[1] == gray(wr_seen_q[1]));
      assert (dut.u_sync_rd_ptr.stage_q[0] == gray(rd_seen_q[0]));
      assert (dut.u_sync_rd_ptr.stage_q[1] == gray(rd_seen_q[1]));
      assert (dut.u_sync_wr_ptr.held_q == gray(wr_held_q));
      assert (dut.u_sync_rd_ptr.held_q == gray(rd_held_q));
      assert (chain_sum <= (CountWidth + 3)'(Depth));
      if (tracked_q) begin
        assert (dut.g_flops.mem_q[chosen[PtrWidth-2:0]] == tracked_data_q);
      end

      // Check no overflow and no underflow
      assert (occupancy <= CountWidth'(Depth));
      assert (!rd_valid || occupancy != '0);

      // Check full and empty against the delayed counts
      assert (CountWidth'(wr_level) == wr_view);
      assert (CountWidth'(rd_level) == rd_view);
      assert (wr_ready == (wr_view != CountWidth'(Depth)));
      assert (rd_valid == (rd_view != '0));

      // Check the chosen word leaves in its place and unchanged
      if (rd_valid && rd_count_q == chosen) begin
        assert (tracked_q && rd_data == tracked_data_q);
      end
    end
  end

endmodule
