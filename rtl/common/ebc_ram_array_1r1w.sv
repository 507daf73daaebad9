// One-read one-write RAM array

// Stands for a one-read one-write SRAM or register file. A read of the address
// written in the same cycle returns the old word. With EBC_MACROS an array over
// 4,096 bits is tiled from register-file macros, so use the read data only in
// the cycle after the read. With ReadAhead the read is given one cycle before
// it is made, so its data comes two cycles after rd_en_i.
module ebc_ram_array_1r1w #(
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

`ifdef EBC_MACROS
  localparam bit UseMacros = Width * Depth > ebc_ram_macro_pkg::MaxFlopBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Tile large arrays from PDK macros in make synth only
  if (UseMacros) begin : g_macros
`ifdef EBC_MACROS
    ebc_ram_tiles_1r1w #(
        .Width        (Width),
        .Depth        (Depth),
        .RegisterWrite(RegisterWrite),
        .ReadAhead    (ReadAhead)
    ) u_tiles (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );
`endif
  end else begin : g_flops
    logic [    Width-1:0] mem       [Depth];
    logic                 read;
    logic [AddrWidth-1:0] read_addr;

    // Hold a read given ahead until its cycle
    if (ReadAhead) begin : g_read_ahead
      logic                 rd_en_q;
      logic [AddrWidth-1:0] rd_addr_q;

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
      assign read = rd_en_i;
      assign read_addr = rd_addr_i;
    end

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        rd_data_o <= mem[read_addr];
      end
    end

    // The write needs no register in flops
    logic unused_options;
    assign unused_options = ^{RegisterWrite, rst_ni};
  end

endmodule
