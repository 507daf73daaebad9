// One-port RAM array

// Stands for a one-port SRAM. With EBC_MACROS an array over 4,096 bits is tiled
// from one-port PDK macros, so keep the write unmasked and use the read data only
// in the cycle after the read.
module ebc_ram_array_1p #(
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

`ifdef EBC_MACROS
  localparam bit UseMacros = Width * Depth > ebc_ram_macro_pkg::MaxFlopBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Tile large arrays from PDK macros in make synth only
  if (UseMacros) begin : g_macros
`ifdef EBC_MACROS
    ebc_ram_tiles_1p #(
        .Width(Width),
        .Depth(Depth)
    ) u_tiles (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
    end
  end

endmodule
