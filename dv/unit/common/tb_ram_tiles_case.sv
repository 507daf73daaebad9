// Tiled against flop RAM array

module tb_ram_tiles_case #(
    parameter bit OnePort = 1'b1,
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 1024,
    parameter int unsigned Cycles = 20000,
    parameter bit RegisterWrite = 1'b0,
    parameter bit ReadAhead = 1'b0,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic clk_i,
    input  logic rst_ni,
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
  logic        [AddrWidth-1:0] wr_addr_next;
  logic                        rd_en;
  logic        [AddrWidth-1:0] rd_addr;
  logic                        ref_rd_en;
  logic        [AddrWidth-1:0] ref_rd_addr;
  logic                        ahead_en_q;
  logic        [AddrWidth-1:0] ahead_addr_q;
  logic                        prev_wr_en_q;
  logic        [AddrWidth-1:0] prev_wr_addr_q;
  logic        [    Width-1:0] flop_rdata;
  logic        [    Width-1:0] tile_rdata;
  logic                        check_q;
  logic        [AddrWidth-1:0] check_addr_q;
  int unsigned                 reads;
  int unsigned                 mismatches;
  int unsigned                 collisions;
  int unsigned                 forwards;
  int unsigned                 bank_reads     [Banks];

  // The flop array gets a read given ahead in the cycle in which it is made
  assign ref_rd_en   = ReadAhead ? ahead_en_q : rd_en;
  assign ref_rd_addr = ReadAhead ? ahead_addr_q : rd_addr;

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
        .rst_ni   (rst_ni),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (ref_rd_en),
        .rd_addr_i(ref_rd_addr),
        .rd_data_o(flop_rdata)
    );

    ebc_ram_tiles_1r1w #(
        .Width        (Width),
        .Depth        (Depth),
        .RegisterWrite(RegisterWrite),
        .ReadAhead    (ReadAhead)
    ) u_tiles (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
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
    string       options;
    int unsigned target;
    done_o = 1'b0;
    pass_o = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_addr_next = '0;
    wr_data = '0;
    reads = 0;
    mismatches = 0;
    collisions = 0;
    forwards = 0;
    foreach (bank_reads[bank]) bank_reads[bank] = 0;
    @(posedge rst_ni);

    for (int unsigned address = 0; address < Depth; address++) begin
      @(negedge clk_i);
      wr_en   = 1'b1;
      wr_addr = AddrWidth'(address);
      wr_data = random_word();
    end

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      wr_en = $urandom_range(1) == 0;
      wr_addr = OnePort ? AddrWidth'($urandom_range(Depth - 1)) : wr_addr_next;
      wr_addr_next = AddrWidth'($urandom_range(Depth - 1));
      wr_data = random_word();
      rd_en = $urandom_range(1) == 0;
      rd_addr = AddrWidth'($urandom_range(Depth - 1));
      if (OnePort && wr_en) begin
        rd_en = 1'b0;
      end

      // Now and then read the word written in the cycle of the read or in the
      // cycle before, counted from the cycle in which the read is made
      target = $urandom_range(3);
      if (!OnePort && target == 0) begin
        rd_addr = ReadAhead ? wr_addr_next : wr_addr;
      end else if (!OnePort && target == 1) begin
        rd_addr = ReadAhead ? wr_addr : prev_wr_addr_q;
      end
    end

    @(negedge clk_i);
    wr_en = 1'b0;
    rd_en = 1'b0;
    @(negedge clk_i);
    @(negedge clk_i);

    pass_o = mismatches == 0 && reads > Cycles / 8;
    if (!OnePort && (collisions == 0 || forwards == 0)) begin
      $display(
          "ERROR tiles %0dx%0d: %0d reads of a word written in their cycle, %0d in the cycle before",
          Width, Depth, collisions, forwards);
      pass_o = 1'b0;
    end
    foreach (bank_reads[bank]) begin
      if (bank_reads[bank] == 0) begin
        $display("ERROR tiles %0dx%0d: bank %0d never read", Width, Depth, bank);
        pass_o = 1'b0;
      end
    end
    options = "";
    if (RegisterWrite) options = {options, ", write registered"};
    if (ReadAhead) options = {options, ", read ahead"};
    if (OnePort) begin
      $display("tiles: 1p   %0d x %0d bits as %s, %0d x %0d tiles, %0d reads, %0d mismatches",
               Depth, Width, Kind.name(), Banks, Columns, reads, mismatches);
    end else begin
      $display(
          "tiles: 1r1w %0d x %0d bits as %s, %0d x %0d tiles%s, %0d reads (%0d of the word written then, %0d of the word written before), %0d mismatches",
          Depth, Width, Kind.name(), Banks, Columns, options, reads, collisions, forwards,
          mismatches);
    end
    done_o = 1'b1;
  end

  // Note each read and compare its data before the next edge
  always @(posedge clk_i) begin
    ahead_en_q <= rd_en;
    ahead_addr_q <= rd_addr;
    prev_wr_en_q <= wr_en;
    prev_wr_addr_q <= wr_addr;
    check_q <= ref_rd_en;
    check_addr_q <= ref_rd_addr;
    if (ref_rd_en && wr_en && ref_rd_addr == wr_addr && !OnePort) begin
      collisions <= collisions + 1;
    end
    if (ref_rd_en && prev_wr_en_q && ref_rd_addr == prev_wr_addr_q && !OnePort) begin
      forwards <= forwards + 1;
    end
  end

  always @(negedge clk_i) begin
    if (check_q) begin
      reads++;
      bank_reads[32'(check_addr_q)/TileDepth]++;
      if (tile_rdata !== flop_rdata) begin
        if (mismatches < 5) begin
          $display("ERROR tiles %0dx%0d: read of %0d gave %h, flop array %h", Width, Depth,
                   check_addr_q, tile_rdata, flop_rdata);
        end
        mismatches++;
      end
    end
  end

  initial begin
    check_q = 1'b0;
    ahead_en_q = 1'b0;
    prev_wr_en_q = 1'b0;
    prev_wr_addr_q = '0;
  end

endmodule
