// One-read one-write RAM with SECDED

module ebc_ram_1r1w #(
    parameter int unsigned DataWidth = 32,
    parameter int unsigned Depth = 1024,
    parameter ebc_pkg::ram_group_e Group = ebc_pkg::RamWindow,
    parameter bit RegisterWrite = 1'b0,
    parameter bit ReadAhead = 1'b0,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned CodeWidth = ebc_secded_pkg::code_width(DataWidth)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  ebc_pkg::ecc_inject_t                 inject_i,
    output logic                                 init_done_o,
    input  logic                                 wr_en_i,
    input  logic                 [AddrWidth-1:0] wr_addr_i,
    input  logic                 [DataWidth-1:0] wr_data_i,
    input  logic                                 rd_en_i,
    input  logic                 [AddrWidth-1:0] rd_addr_i,
    output logic                                 rd_valid_o,
    output logic                 [DataWidth-1:0] rd_data_o,
    output ebc_pkg::ecc_event_t                  err_o
);

  `include "ebc_assert.svh"

  logic                 init_q;
  logic [AddrWidth-1:0] init_addr_q;
  logic                 array_we;
  logic [AddrWidth-1:0] array_waddr;
  logic [DataWidth-1:0] array_wdata;
  logic [CodeWidth-1:0] code_write;
  logic [CodeWidth-1:0] code_flip;
  logic [CodeWidth-1:0] code_read;
  logic [DataWidth-1:0] data_dec;
  logic                 sec_dec;
  logic                 ded_dec;
  logic                 read_request;
  logic                 read;
  logic [AddrWidth-1:0] read_addr;

  // Clear every word after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (32'(init_addr_q) == Depth - 1) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  assign array_we = init_q || wr_en_i;
  assign array_waddr = init_q ? init_addr_q : wr_addr_i;
  assign array_wdata = init_q ? '0 : wr_data_i;

  ebc_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(array_wdata),
      .code_o(code_write)
  );

  // Invert injected bits on writes of the selected group
  always_comb begin
    code_flip = '0;
    if (inject_i.enable && inject_i.group == Group && !init_q) begin
      for (int unsigned position = 0; position < CodeWidth; position++) begin
        code_flip[position] = (32'(inject_i.bit_a) == position) ||
            (inject_i.double_bit && 32'(inject_i.bit_b) == position);
      end
    end
  end

  // Follow a read given ahead into its cycle. The array reads during the
  // clear as well, but nothing samples that data.
  if (ReadAhead) begin : g_read_ahead
    logic                 rd_en_q;
    logic [AddrWidth-1:0] rd_addr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_en_q   <= 1'b0;
        rd_addr_q <= '0;
      end else begin
        rd_en_q   <= rd_en_i;
        rd_addr_q <= rd_addr_i;
      end
    end

    assign read_request = rd_en_q;
    assign read_addr = rd_addr_q;
  end else begin : g_read_port
    assign read_request = rd_en_i;
    assign read_addr = rd_addr_i;
  end

  assign read = read_request && !init_q;

  ebc_ram_array_1r1w #(
      .Width        (CodeWidth),
      .Depth        (Depth),
      .RegisterWrite(RegisterWrite),
      .ReadAhead    (ReadAhead)
  ) u_array (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (array_we),
      .wr_addr_i(array_waddr),
      .wr_data_i(code_write ^ code_flip),
      .rd_en_i  (ReadAhead ? rd_en_i : read),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(code_read)
  );

  // Decode and register the read
  ebc_ram_ecc_read #(
      .DataWidth(DataWidth),
      .AddrWidth(AddrWidth)
  ) u_read (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .addr_i      (read_addr),
      .code_i      (code_read),
      .check_i     (1'b0),
      .check_addr_i('0),
      .decoded_o   (data_dec),
      .sec_o       (sec_dec),
      .ded_o       (ded_dec),
      .rvalid_o    (rd_valid_o),
      .rdata_o     (rd_data_o),
      .err_o       (err_o)
  );

  // Only the scrub port of the one-port wrapper reads the decoder directly
  logic unused_decode;
  assign unused_decode = ^{data_dec, sec_dec, ded_dec};

  `EBC_ASSERT(no_read_during_init_a, !(init_q && read_request), clk_i, rst_ni)
  `EBC_ASSERT(no_write_during_init_a, !(init_q && wr_en_i), clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(wr_en_known_a, wr_en_i, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(rd_en_known_a, rd_en_i, clk_i, rst_ni)

endmodule
