// One-port RAM with SECDED

module ebc_ram_1p #(
    parameter int unsigned DataWidth = 32,
    parameter int unsigned Depth = 1024,
    parameter ebc_pkg::ram_group_e Group = ebc_pkg::RamWindow,
    parameter bit Scrub = 1'b0,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned CodeWidth = ebc_secded_pkg::code_width(DataWidth)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  ebc_pkg::ecc_inject_t                 inject_i,
    output logic                                 init_done_o,
    input  logic                                 req_i,
    input  logic                                 we_i,
    input  logic                 [AddrWidth-1:0] addr_i,
    input  logic                 [DataWidth-1:0] wdata_i,
    output logic                                 rvalid_o,
    output logic                 [DataWidth-1:0] rdata_o,
    output ebc_pkg::ecc_event_t                  err_o,
    input  logic                                 scrub_step_i = 1'b0
);

  `include "ebc_assert.svh"

  logic                 init_q;
  logic [AddrWidth-1:0] init_addr_q;
  logic                 array_req;
  logic                 array_we;
  logic [AddrWidth-1:0] array_addr;
  logic [DataWidth-1:0] array_data;
  logic [CodeWidth-1:0] code_write;
  logic [CodeWidth-1:0] code_flip;
  logic [CodeWidth-1:0] code_read;
  logic [DataWidth-1:0] data_dec;
  logic                 sec_dec;
  logic                 ded_dec;
  logic                 scrub_read;
  logic                 scrub_write;
  logic                 scrub_check;
  logic [AddrWidth-1:0] scrub_addr;
  logic [DataWidth-1:0] scrub_wdata;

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

  // Scrub in the cycles the user port leaves free
  if (Scrub) begin : g_scrub
    ebc_scrub_port #(
        .DataWidth(DataWidth),
        .Depth    (Depth)
    ) u_scrub (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .step_i     (scrub_step_i),
        .ready_i    (!init_q),
        .user_req_i (req_i),
        .user_we_i  (we_i),
        .user_addr_i(addr_i),
        .read_o     (scrub_read),
        .write_o    (scrub_write),
        .addr_o     (scrub_addr),
        .wdata_o    (scrub_wdata),
        .check_o    (scrub_check),
        .rdata_i    (data_dec),
        .sec_i      (sec_dec),
        .ded_i      (ded_dec)
    );
  end else begin : g_no_scrub
    assign scrub_read  = 1'b0;
    assign scrub_write = 1'b0;
    assign scrub_check = 1'b0;
    assign scrub_addr  = '0;
    assign scrub_wdata = '0;

    logic unused_scrub;
    assign unused_scrub = ^{scrub_step_i, data_dec, sec_dec, ded_dec};
  end

  // Select the clear, the user port or the scrub
  assign array_req  = init_q || req_i || scrub_read || scrub_write;
  assign array_we   = init_q || (req_i && we_i) || scrub_write;
  assign array_addr = init_q ? init_addr_q : (scrub_read || scrub_write) ? scrub_addr : addr_i;
  assign array_data = init_q ? '0 : scrub_write ? scrub_wdata : wdata_i;

  ebc_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(array_data),
      .code_o(code_write)
  );

  // Invert injected bits on user writes of the selected group
  always_comb begin
    code_flip = '0;
    if (inject_i.enable && inject_i.group == Group && !init_q && !scrub_write) begin
      for (int unsigned position = 0; position < CodeWidth; position++) begin
        code_flip[position] = (32'(inject_i.bit_a) == position) ||
            (inject_i.double_bit && 32'(inject_i.bit_b) == position);
      end
    end
  end

  ebc_ram_array_1p #(
      .Width(CodeWidth),
      .Depth(Depth)
  ) u_array (
      .clk_i  (clk_i),
      .req_i  (array_req),
      .we_i   (array_we),
      .addr_i (array_addr),
      .wdata_i(code_write ^ code_flip),
      .rdata_o(code_read)
  );

  // Decode and register the read, or check the scrub read
  ebc_ram_ecc_read #(
      .DataWidth(DataWidth),
      .AddrWidth(AddrWidth)
  ) u_read (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (req_i && !we_i && !init_q),
      .addr_i      (addr_i),
      .code_i      (code_read),
      .check_i     (scrub_check),
      .check_addr_i(scrub_addr),
      .decoded_o   (data_dec),
      .sec_o       (sec_dec),
      .ded_o       (ded_dec),
      .rvalid_o    (rvalid_o),
      .rdata_o     (rdata_o),
      .err_o       (err_o)
  );

  `EBC_ASSERT(no_req_during_init_a, !(init_q && req_i), clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(req_known_a, req_i, clk_i, rst_ni)

endmodule
