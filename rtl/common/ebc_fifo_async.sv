// Asynchronous FIFO

// Gray pointers. Both sides must be reset together, so a reset of either
// domain has to reach the other through its synchronizer. With EBC_MACROS the
// words are kept in two-clock register-file macros, otherwise in flops.
module ebc_fifo_async #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    localparam int unsigned PtrWidth = $clog2(Depth) + 1
) (
    input  logic                wr_clk_i,
    input  logic                wr_rst_ni,
    input  logic                wr_valid_i,
    output logic                wr_ready_o,
    input  logic [   Width-1:0] wr_data_i,
    output logic [PtrWidth-1:0] wr_level_o,

    input  logic                rd_clk_i,
    input  logic                rd_rst_ni,
    output logic                rd_valid_o,
    input  logic                rd_ready_i,
    output logic [   Width-1:0] rd_data_o,
    output logic [PtrWidth-1:0] rd_level_o
);

  `include "ebc_assert.svh"

  logic [PtrWidth-1:0] wr_bin_q;
  logic [PtrWidth-1:0] wr_gray_q;
  logic [PtrWidth-1:0] rd_bin_q;
  logic [PtrWidth-1:0] rd_gray_q;
  logic [PtrWidth-1:0] rd_gray_sync;
  logic [PtrWidth-1:0] wr_gray_sync;
  logic [PtrWidth-1:0] rd_bin_sync;
  logic [PtrWidth-1:0] wr_bin_sync;
  logic [PtrWidth-1:0] wr_bin_d;
  logic [PtrWidth-1:0] rd_bin_d;
  logic                wr_fire;
  logic                rd_fire;

  function automatic logic [PtrWidth-1:0] to_gray(logic [PtrWidth-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [PtrWidth-1:0] from_gray(logic [PtrWidth-1:0] value);
    logic [PtrWidth-1:0] result;
    result[PtrWidth-1] = value[PtrWidth-1];
    for (int index = PtrWidth - 2; index >= 0; index--) begin
      result[index] = result[index+1] ^ value[index];
    end
    return result;
  endfunction

  // Write side
  assign rd_bin_sync = from_gray(rd_gray_sync);
  assign wr_level_o = wr_bin_q - rd_bin_sync;
  assign wr_ready_o = wr_level_o != PtrWidth'(Depth);
  assign wr_fire = wr_valid_i && wr_ready_o;
  assign wr_bin_d = wr_bin_q + PtrWidth'(wr_fire);

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= to_gray(wr_bin_d);
    end
  end


  ebc_sync_bit #(
      .Width(PtrWidth)
  ) u_sync_rd_ptr (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_sync)
  );

  // Read side
  assign wr_bin_sync = from_gray(wr_gray_sync);
  assign rd_level_o = wr_bin_sync - rd_bin_q;
  assign rd_valid_o = rd_level_o != '0;
  assign rd_fire = rd_valid_o && rd_ready_i;
  assign rd_bin_d = rd_bin_q + PtrWidth'(rd_fire);

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= to_gray(rd_bin_d);
    end
  end

  ebc_sync_bit #(
      .Width(PtrWidth)
  ) u_sync_wr_ptr (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_sync)
  );

`ifdef EBC_MACROS
  localparam bit UseMacros = 1'b1;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Store the words
  if (UseMacros) begin : g_macros
`ifdef EBC_MACROS
    import ebc_ram_macro_pkg::*;

    localparam ram_macro_e Kind = pick_macro(1'b0, Width, Depth);
    localparam int unsigned TileWidth = 32'(macro_shape(Kind).width);
    localparam int unsigned TileDepth = 32'(macro_shape(Kind).depth);
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = Columns * TileWidth;

    logic [RowWidth-1:0] row_wdata;
    logic [RowWidth-1:0] row_rdata;

    assign row_wdata = RowWidth'(wr_data_i);

    // Read the word of the next read pointer on every read edge. The macro's
    // registered output is then the head word, as the flop array gives it. A
    // word is written at least one read period before the synchronized write
    // pointer shows it, so the read that first returns it sees it.
    for (genvar column = 0; column < Columns; column++) begin : g_column
      ebc_ram_macro_1r1w #(
          .Kind(Kind)
      ) u_tile (
          .wr_clk_i (wr_clk_i),
          .wr_en_i  (wr_fire),
          .wr_addr_i(TileAddrWidth'(wr_bin_q[PtrWidth-2:0])),
          .wr_data_i(row_wdata[column*TileWidth+:TileWidth]),
          .rd_clk_i (rd_clk_i),
          .rd_en_i  (1'b1),
          .rd_addr_i(TileAddrWidth'(rd_bin_d[PtrWidth-2:0])),
          .rd_data_o(row_rdata[column*TileWidth+:TileWidth])
      );
    end

    assign rd_data_o = row_rdata[Width-1:0];

    `EBC_ASSERT_INIT(one_bank_a, TileDepth >= Depth)
`endif
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge wr_clk_i) begin
      if (wr_fire) begin
        mem_q[wr_bin_q[PtrWidth-2:0]] <= wr_data_i;
      end
    end

    assign rd_data_o = mem_q[rd_bin_q[PtrWidth-2:0]];

    `EBC_ASSERT_INIT(storage_is_flops_a, Width * Depth <= 4096)
  end

  `EBC_ASSERT_INIT(depth_pow2_a, (1 << (PtrWidth - 1)) == Depth)
  `EBC_ASSERT(wr_level_bound_a, wr_level_o <= PtrWidth'(Depth), wr_clk_i, wr_rst_ni)
  `EBC_ASSERT(rd_level_bound_a, rd_level_o <= PtrWidth'(Depth), rd_clk_i, rd_rst_ni)
  `EBC_ASSERT_HANDSHAKE(wr_hold_a, wr_valid_i, wr_ready_o, wr_data_i, wr_clk_i, wr_rst_ni)

  // Proved properties, also run in simulation
`ifndef SYNTHESIS
  logic [Width-1:0] shadow_q     [$];
  logic [Width-1:0] shadow_head;
  logic             shadow_empty;

  // Mirror every word in a queue, emptied by a reset of either side
  always @(posedge wr_clk_i or negedge wr_rst_ni or negedge rd_rst_ni) begin
    if (!wr_rst_ni || !rd_rst_ni) begin
      shadow_q.delete();
    end else if (wr_fire) begin
      shadow_q.push_back(wr_data_i);
    end
  end

  always @(posedge rd_clk_i) begin
    if (rd_rst_ni && wr_rst_ni && rd_fire && shadow_q.size() != 0) begin
      void'(shadow_q.pop_front());
    end
  end

  always_comb begin
    shadow_empty = shadow_q.size() == 0;
    shadow_head  = shadow_empty ? '0 : shadow_q[0];
  end
`endif

  `EBC_ASSERT(fifo_no_overflow_a, PtrWidth'(wr_bin_q - rd_bin_q) <= PtrWidth'(Depth), wr_clk_i,
              wr_rst_ni)
  `EBC_ASSERT(fifo_no_underflow_a, !rd_valid_o || wr_bin_q != rd_bin_q, rd_clk_i, rd_rst_ni)
  `EBC_ASSERT(fifo_full_exact_a, wr_level_o == PtrWidth'(wr_bin_q - $past(rd_bin_q, 2)), wr_clk_i,
              wr_rst_ni)
  `EBC_ASSERT(fifo_empty_exact_a, rd_level_o == PtrWidth'($past(wr_bin_q, 2) - rd_bin_q), rd_clk_i,
              rd_rst_ni)
  `EBC_ASSERT(fifo_order_a, !rd_valid_o || (!shadow_empty && rd_data_o == shadow_head), rd_clk_i,
              rd_rst_ni)

endmodule
