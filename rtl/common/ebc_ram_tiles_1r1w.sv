// One-read one-write RAM array from macro tiles

module ebc_ram_tiles_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 1024,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o
);

  import ebc_ram_macro_pkg::*;

  `include "ebc_assert.svh"

  localparam ram_macro_e Kind = pick_macro(1'b0, Width, Depth);
  localparam int unsigned TileWidth = 32'(macro_shape(Kind).width);
  localparam int unsigned TileDepth = 32'(macro_shape(Kind).depth);
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned Banks = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned BankWidth = Banks > 1 ? $clog2(Banks) : 1;
  localparam int unsigned RowWidth = Columns * TileWidth;

  logic [TileAddrWidth-1:0] wr_tile_addr;
  logic [TileAddrWidth-1:0] rd_tile_addr;
  logic [    BankWidth-1:0] wr_bank;
  logic [    BankWidth-1:0] rd_bank;
  logic [    BankWidth-1:0] rd_bank_q;
  logic [     RowWidth-1:0] row_wdata;
  logic [     RowWidth-1:0] row_rdata    [Banks];

  // Split the addresses into bank and word
  if (AddrWidth > TileAddrWidth) begin : g_banked
    assign wr_tile_addr = wr_addr_i[TileAddrWidth-1:0];
    assign rd_tile_addr = rd_addr_i[TileAddrWidth-1:0];
    assign wr_bank = BankWidth'(wr_addr_i[AddrWidth-1:TileAddrWidth]);
    assign rd_bank = BankWidth'(rd_addr_i[AddrWidth-1:TileAddrWidth]);
  end else begin : g_single
    assign wr_tile_addr = TileAddrWidth'(wr_addr_i);
    assign rd_tile_addr = TileAddrWidth'(rd_addr_i);
    assign wr_bank = '0;
    assign rd_bank = '0;
  end

  assign row_wdata = RowWidth'(wr_data_i);

  // Place the tiles
  for (genvar row = 0; row < Banks; row++) begin : g_bank
    for (genvar column = 0; column < Columns; column++) begin : g_column
      ebc_ram_macro_1r1w #(
          .Kind(Kind)
      ) u_tile (
          .wr_clk_i (clk_i),
          .wr_en_i  (wr_en_i && 32'(wr_bank) == row),
          .wr_addr_i(wr_tile_addr),
          .wr_data_i(row_wdata[column*TileWidth+:TileWidth]),
          .rd_clk_i (clk_i),
          .rd_en_i  (rd_en_i && 32'(rd_bank) == row),
          .rd_addr_i(rd_tile_addr),
          .rd_data_o(row_rdata[row][column*TileWidth+:TileWidth])
      );
    end
  end

  // Register the bank of each read
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_bank_q <= rd_bank;
    end
  end

  // Read data is valid only in the cycle after a read, unlike the flop array,
  // which holds it. The RAM wrappers sample it in exactly that cycle.
  assign rd_data_o = row_rdata[rd_bank_q][Width-1:0];

  `EBC_ASSERT_INIT(macro_tiles_a, Width * Depth > MaxFlopBits)

endmodule
