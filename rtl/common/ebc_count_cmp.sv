// Switch count compare

module ebc_count_cmp #(
    parameter int unsigned PayloadWidth = 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               valid_i,
    input  ebc_pkg::count_t                    count_i,
    input  logic                               pending_i,
    input  ebc_pkg::count_t                    at_i,
    input  logic            [PayloadWidth-1:0] payload_i,
    output logic                               valid_o,
    output logic                               use_next_o,
    output logic            [PayloadWidth-1:0] payload_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned HalfWidth = CountWidth / 2;

  logic                    valid_q;
  logic                    high_greater_q;
  logic                    high_equal_q;
  logic                    low_at_least_q;
  logic                    pending_q;
  logic [PayloadWidth-1:0] payload_q;

  // Compare each half in the first stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      high_greater_q <= 1'b0;
      high_equal_q <= 1'b0;
      low_at_least_q <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        high_greater_q <= count_i[CountWidth-1:HalfWidth] > at_i[CountWidth-1:HalfWidth];
        high_equal_q <= count_i[CountWidth-1:HalfWidth] == at_i[CountWidth-1:HalfWidth];
        low_at_least_q <= count_i[HalfWidth-1:0] >= at_i[HalfWidth-1:0];
        pending_q <= pending_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      payload_q <= payload_i;
    end
  end

  // Join the halves in the second stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      use_next_o <= 1'b0;
    end else begin
      valid_o <= valid_q;
      if (valid_q) begin
        use_next_o <= pending_q && (high_greater_q || (high_equal_q && low_at_least_q));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      payload_o <= payload_q;
    end
  end

  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)

endmodule
