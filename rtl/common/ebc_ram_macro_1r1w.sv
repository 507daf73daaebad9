// One-read one-write RAM macro tile

module ebc_ram_macro_1r1w #(
    parameter ebc_ram_macro_pkg::ram_macro_e Kind = ebc_ram_macro_pkg::Fakeregfile_128x64,
    localparam int unsigned Width = 32'(ebc_ram_macro_pkg::macro_shape(Kind).width),
    localparam int unsigned Depth = 32'(ebc_ram_macro_pkg::macro_shape(Kind).depth),
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 wr_clk_i,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    input  logic                 rd_clk_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o
);

  import ebc_ram_macro_pkg::*;

  `include "ebc_assert.svh"

  // Every bit of a word is written
  case (Kind)
    Fakeregfile_128x64: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (wr_clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ({Width{1'b1}}),
          .rclk     (rd_clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
    Fakeregfile_32x46: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (wr_clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ({Width{1'b1}}),
          .rclk     (rd_clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
    Fakeregfile_64x64: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (wr_clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ({Width{1'b1}}),
          .rclk     (rd_clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
    default:
    begin : g_unknown
      `EBC_ASSERT_INIT(read_write_kind_a, 1'b0)
    end
  endcase

endmodule
