// One-port RAM array from macro tiles

module ebc_ram_tiles_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 1024,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  import ebc_ram_macro_pkg::*;

  `include "ebc_assert.svh"

  localparam ram_macro_e Kind = pick_macro(1'b1, Width, Depth);
  localparam int unsigned TileWidth = 32'(macro_shape(Kind).width);
  localparam int unsigned TileDepth = 32'(macro_shape(Kind).depth);
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned Banks = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned BankWidth = Banks > 1 ? $clog2(Banks) : 1;
  localparam int unsigned RowWidth = Columns * TileWidth;

  logic [TileAddrWidth-1:0] tile_addr;
  logic [    BankWidth-1:0] bank;
  logic [    BankWidth-1:0] read_bank_q;
  logic [     RowWidth-1:0] row_wdata;
  logic [     RowWidth-1:0] row_rdata   [Banks];

  // Split the address into bank and word
  if (AddrWidth > TileAddrWidth) begin : g_banked
    assign tile_addr = addr_i[TileAddrWidth-1:0];
    assign bank = BankWidth'(addr_i[AddrWidth-1:TileAddrWidth]);
  end else begin : g_single
    assign tile_addr = TileAddrWidth'(addr_i);
    assign bank = '0;
  end

  assign row_wdata = RowWidth'(wdata_i);

  // Place the tiles
  for (genvar row = 0; row < Banks; row++) begin : g_bank
    for (genvar column = 0; column < Columns; column++) begin : g_column
      ebc_ram_macro_1p #(
          .Kind(Kind)
      ) u_tile (
          .clk_i  (clk_i),
          .ce_i   (req_i && 32'(bank) == row),
          .we_i   (we_i),
          .addr_i (tile_addr),
          .wdata_i(row_wdata[column*TileWidth+:TileWidth]),
          .rdata_o(row_rdata[row][column*TileWidth+:TileWidth])
      );
    end
  end

  // Register the bank of each read
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      read_bank_q <= bank;
    end
  end

  // Read data is valid only in the cycle after a read, unlike the flop array,
  // which holds it. The RAM wrappers sample it in exactly that cycle.
  assign rdata_o = row_rdata[read_bank_q][Width-1:0];

  `EBC_ASSERT_INIT(macro_tiles_a, Width * Depth > MaxFlopBits)

endmodule
