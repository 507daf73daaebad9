// One-port RAM macro tile

module ebc_ram_macro_1p #(
    parameter ebc_ram_macro_pkg::ram_macro_e Kind = ebc_ram_macro_pkg::Fakeram7_256x32,
    localparam int unsigned Width = 32'(ebc_ram_macro_pkg::macro_shape(Kind).width),
    localparam int unsigned Depth = 32'(ebc_ram_macro_pkg::macro_shape(Kind).depth),
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  import ebc_ram_macro_pkg::*;

  `include "ebc_assert.svh"

  case (Kind)
    Fakeram7_128x64: begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_2048x39: begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_256x256: begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_256x32: begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_256x34: begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_64x21: begin : g_fakeram7_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_64x25: begin : g_fakeram7_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_64x256: begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram7_64x28: begin : g_fakeram7_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_256x128: begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_256x64: begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_32x46: begin : g_fakeram_32x46
      fakeram_32x46 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_512x8: begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_64x20: begin : g_fakeram_64x20
      fakeram_64x20 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    Fakeram_64x22: begin : g_fakeram_64x22
      fakeram_64x22 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_unknown
      `EBC_ASSERT_INIT(one_port_kind_a, 1'b0)
    end
  endcase

endmodule
