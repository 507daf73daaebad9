// One-read one-write RAM array

// Stands for a one-read one-write SRAM or register file. A read of the address
// written in the same cycle returns the old word. With EBC_MACROS an array over
// 4,096 bits is tiled from register-file macros, so use the read data only in
// the cycle after the read.
module ebc_ram_array_1r1w #(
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

`ifdef EBC_MACROS
  localparam bit UseMacros = Width * Depth > ebc_ram_macro_pkg::MaxFlopBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Tile large arrays from PDK macros in make synth only
  if (UseMacros) begin : g_macros
`ifdef EBC_MACROS
    ebc_ram_tiles_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_tiles (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );
`endif
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem[rd_addr_i];
      end
    end
  end

endmodule
