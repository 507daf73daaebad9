// RAM read decode and register

module ebc_ram_ecc_read #(
    parameter  int unsigned DataWidth = 32,
    parameter  int unsigned AddrWidth = 10,
    localparam int unsigned CodeWidth = ebc_secded_pkg::code_width(DataWidth)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                read_i,
    input  logic                [AddrWidth-1:0] addr_i,
    input  logic                [CodeWidth-1:0] code_i,
    input  logic                                check_i,
    input  logic                [AddrWidth-1:0] check_addr_i,
    output logic                [DataWidth-1:0] decoded_o,
    output logic                                sec_o,
    output logic                                ded_o,
    output logic                                rvalid_o,
    output logic                [DataWidth-1:0] rdata_o,
    output ebc_pkg::ecc_event_t                 err_o
);

  `include "ebc_assert.svh"

  logic                 read_q;
  logic [AddrWidth-1:0] read_addr_q;

  // Track the read in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_addr_q <= '0;
    end else begin
      read_q <= read_i;
      read_addr_q <= addr_i;
    end
  end

  ebc_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code_i(code_i),
      .data_o(decoded_o),
      .sec_o (sec_o),
      .ded_o (ded_o)
  );

  // Register the decoded word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_o <= 1'b0;
      err_o <= '0;
    end else begin
      rvalid_o   <= read_q;
      err_o.sec  <= (read_q || check_i) && sec_o;
      err_o.ded  <= (read_q || check_i) && ded_o;
      err_o.addr <= 20'(check_i ? check_addr_i : read_addr_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      rdata_o <= decoded_o;
    end
  end

  `EBC_ASSERT_NEVER(read_with_check_a, read_q && check_i, clk_i, rst_ni)

endmodule
