// One-read one-write RAM array from macro tiles

module ebc_ram_tiles_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 1024,
    parameter bit RegisterWrite = 1'b0,
    parameter bit ReadAhead = 1'b0,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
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

  typedef logic [TileAddrWidth-1:0] tile_addr_t;
  typedef logic [BankWidth-1:0] bank_t;

  // Address and bank of a request
  function automatic tile_addr_t tile_addr_of(logic [AddrWidth-1:0] addr);
    return TileAddrWidth'(addr);
  endfunction

  function automatic bank_t bank_of(logic [AddrWidth-1:0] addr);
    if (AddrWidth > TileAddrWidth) begin
      return BankWidth'(addr >> TileAddrWidth);
    end
    return '0;
  endfunction

  logic                       read;
  logic       [AddrWidth-1:0] read_addr;
  bank_t                      rd_bank_q;
  logic       [ RowWidth-1:0] row_rdata  [Banks];
  logic       [    Width-1:0] tile_rdata;

  // Tile pins of each bank
  logic       [    Banks-1:0] tile_we;
  tile_addr_t                 tile_waddr [Banks];
  logic       [ RowWidth-1:0] tile_wdata;
  logic       [    Banks-1:0] tile_re;
  tile_addr_t                 tile_raddr [Banks];

  // Drive the write pins from the port, or from registers per bank
  if (RegisterWrite) begin : g_write_register
    logic                 wr_en_q;
    logic [AddrWidth-1:0] wr_addr_q;
    logic [    Width-1:0] wr_data_q;
    logic                 forward_q;
    logic [    Width-1:0] forward_data_q;

    // Each bank loads its own copy of the write, so that no register drives
    // the address pins of every tile and synthesis cannot merge the copies
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic       select;
      logic       we_q;
      tile_addr_t waddr_q;

      assign select = wr_en_i && 32'(bank_of(wr_addr_i)) == bank;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          we_q <= 1'b0;
        end else begin
          we_q <= select;
        end
      end

      always_ff @(posedge clk_i) begin
        if (select) begin
          waddr_q <= tile_addr_of(wr_addr_i);
        end
      end

      assign tile_we[bank]    = we_q;
      assign tile_waddr[bank] = waddr_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_en_q   <= 1'b0;
        forward_q <= 1'b0;
      end else begin
        wr_en_q   <= wr_en_i;
        forward_q <= read && wr_en_q && read_addr == wr_addr_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        wr_addr_q <= wr_addr_i;
        wr_data_q <= wr_data_i;
      end
    end

    // The tiles take the write one cycle late, so a read of the word written
    // in the cycle before gets it from this register instead
    always_ff @(posedge clk_i) begin
      if (read && wr_en_q && read_addr == wr_addr_q) begin
        forward_data_q <= wr_data_q;
      end
    end

    assign tile_wdata = RowWidth'(wr_data_q);
    assign rd_data_o  = forward_q ? forward_data_q : tile_rdata;
  end else begin : g_write_port
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      assign tile_we[bank]    = wr_en_i && 32'(bank_of(wr_addr_i)) == bank;
      assign tile_waddr[bank] = tile_addr_of(wr_addr_i);
    end

    assign tile_wdata = RowWidth'(wr_data_i);
    assign rd_data_o  = tile_rdata;
  end

  // Drive the read pins from the port, or from registers per bank loaded
  // one cycle ahead
  if (ReadAhead) begin : g_read_ahead
    logic                 rd_en_q;
    logic [AddrWidth-1:0] rd_addr_q;

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic       select;
      logic       re_q;
      tile_addr_t raddr_q;

      assign select = rd_en_i && 32'(bank_of(rd_addr_i)) == bank;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          re_q <= 1'b0;
        end else begin
          re_q <= select;
        end
      end

      always_ff @(posedge clk_i) begin
        if (select) begin
          raddr_q <= tile_addr_of(rd_addr_i);
        end
      end

      assign tile_re[bank]    = re_q;
      assign tile_raddr[bank] = raddr_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_en_q <= 1'b0;
      end else begin
        rd_en_q <= rd_en_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_addr_q <= rd_addr_i;
      end
    end

    assign read = rd_en_q;
    assign read_addr = rd_addr_q;
  end else begin : g_read_port
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      assign tile_re[bank]    = rd_en_i && 32'(bank_of(rd_addr_i)) == bank;
      assign tile_raddr[bank] = tile_addr_of(rd_addr_i);
    end

    assign read = rd_en_i;
    assign read_addr = rd_addr_i;
  end

  // Place the tiles
  for (genvar row = 0; row < Banks; row++) begin : g_bank
    for (genvar column = 0; column < Columns; column++) begin : g_column
      ebc_ram_macro_1r1w #(
          .Kind(Kind)
      ) u_tile (
          .wr_clk_i (clk_i),
          .wr_en_i  (tile_we[row]),
          .wr_addr_i(tile_waddr[row]),
          .wr_data_i(tile_wdata[column*TileWidth+:TileWidth]),
          .rd_clk_i (clk_i),
          .rd_en_i  (tile_re[row]),
          .rd_addr_i(tile_raddr[row]),
          .rd_data_o(row_rdata[row][column*TileWidth+:TileWidth])
      );
    end
  end

  // Register the bank of each read
  always_ff @(posedge clk_i) begin
    if (read) begin
      rd_bank_q <= bank_of(read_addr);
    end
  end

  // Read data is valid only in the cycle after a read, unlike the flop array,
  // which holds it. The RAM wrappers sample it in exactly that cycle.
  assign tile_rdata = row_rdata[rd_bank_q][Width-1:0];

  logic unused_reset;
  assign unused_reset = rst_ni;

  `EBC_ASSERT_INIT(macro_tiles_a, Width * Depth > MaxFlopBits)

endmodule
