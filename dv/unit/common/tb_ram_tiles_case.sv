// Tiled against flop RAM array

module tb_ram_tiles_case #(
    parameter bit OnePort = 1'b1,
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 1024,
    parameter int unsigned Cycles = 20000,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic clk_i,
    output logic done_o,
    output logic pass_o
);

  import ebc_ram_macro_pkg::*;

  localparam ram_macro_e Kind = pick_macro(OnePort, Width, Depth);
  localparam int unsigned TileDepth = 32'(macro_shape(Kind).depth);
  localparam int unsigned TileWidth = 32'(macro_shape(Kind).width);
  localparam int unsigned Banks = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;

  logic                        wr_en;
  logic        [AddrWidth-1:0] wr_addr;
  logic        [    Width-1:0] wr_data;
  logic                        rd_en;
  logic        [AddrWidth-1:0] rd_addr;
  logic        [    Width-1:0] flop_rdata;
  logic        [    Width-1:0] tile_rdata;
  logic                        check_q;
  logic        [AddrWidth-1:0] check_addr_q;
  int unsigned                 reads;
  int unsigned                 mismatches;
  int unsigned                 collisions;
  int unsigned                 bank_reads   [Banks];

  // Build the array both ways
  if (OnePort) begin : g_one_port
    logic req;
    logic we;
    logic [AddrWidth-1:0] addr;

    // Drive a write or a read on the single port
    assign req  = wr_en || rd_en;
    assign we   = wr_en;
    assign addr = wr_en ? wr_addr : rd_addr;

    ebc_ram_array_1p #(
        .Width(Width),
        .Depth(Depth)
    ) u_flops (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wr_data),
        .rdata_o(flop_rdata)
    );

    ebc_ram_tiles_1p #(
        .Width(Width),
        .Depth(Depth)
    ) u_tiles (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wr_data),
        .rdata_o(tile_rdata)
    );
  end else begin : g_read_write
    ebc_ram_array_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_flops (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(flop_rdata)
    );

    ebc_ram_tiles_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_tiles (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(tile_rdata)
    );
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    word = '0;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  // Fill every word, then run random traffic
  initial begin
    done_o = 1'b0;
    pass_o = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    reads = 0;
    mismatches = 0;
    collisions = 0;
    foreach (bank_reads[bank]) bank_reads[bank] = 0;

    for (int unsigned address = 0; address < Depth; address++) begin
      @(negedge clk_i);
      wr_en   = 1'b1;
      wr_addr = AddrWidth'(address);
      wr_data = random_word();
    end

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      wr_en   = $urandom_range(1) == 0;
      wr_addr = AddrWidth'($urandom_range(Depth - 1));
      wr_data = random_word();
      rd_en   = $urandom_range(1) == 0;
      rd_addr = AddrWidth'($urandom_range(Depth - 1));
      if (OnePort && wr_en) begin
        rd_en = 1'b0;
      end

      // Read the word being written now and then
      if (!OnePort && $urandom_range(3) == 0) begin
        rd_addr = wr_addr;
      end
    end

    @(negedge clk_i);
    wr_en = 1'b0;
    rd_en = 1'b0;
    @(negedge clk_i);
    @(negedge clk_i);

    pass_o = mismatches == 0 && reads > Cycles / 8;
    foreach (bank_reads[bank]) begin
      if (bank_reads[bank] == 0) begin
        $display("ERROR tiles %0dx%0d: bank %0d never read", Width, Depth, bank);
        pass_o = 1'b0;
      end
    end
    $display(
        "tiles: %s %0d x %0d bits as %s, %0d x %0d tiles, %0d reads (%0d on a written word), %0d mismatches",
        OnePort ? "1p  " : "1r1w", Depth, Width, Kind.name(), Banks, Columns, reads, collisions,
        mismatches);
    done_o = 1'b1;
  end

  // Note each read and compare its data before the next edge
  always @(posedge clk_i) begin
    check_q <= rd_en;
    check_addr_q <= rd_addr;
    if (rd_en && wr_en && rd_addr == wr_addr && !OnePort) begin
      collisions <= collisions + 1;
    end
  end

  always @(negedge clk_i) begin
    if (check_q) begin
      reads++;
      bank_reads[32'(check_addr_q)/TileDepth]++;
      if (tile_rdata !== flop_rdata) begin
        if (mismatches < 5) begin
          $display("ERROR tiles %0dx%0d: read of %0d gave %h, flop array %h", Width, Depth, check_addr_q,
                 tile_rdata, flop_rdata);
        end
        mismatches++;
      end
    end
  end

  initial check_q = 1'b0;

endmodule
