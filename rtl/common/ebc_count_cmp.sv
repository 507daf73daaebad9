// Switch count compare

module ebc_count_cmp #(
    parameter int unsigned PayloadWidth   = 1,
    parameter bit          RegisterResult = 1'b1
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

  // Split the compare into quarters, because the switch count comes straight
  // from a port and a 32-bit compare after the input delay missed the clock
  localparam int unsigned Parts = 4;
  localparam int unsigned PartWidth = CountWidth / Parts;

  logic                    valid_q;
  logic [       Parts-1:0] above_q;
  logic [       Parts-1:1] equal_q;
  logic                    pending_q;
  logic [PayloadWidth-1:0] payload_q;
  logic                    reached;

  // Compare each quarter in the first stage, the lowest one inclusive
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      above_q   <= '0;
      equal_q   <= '0;
      pending_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        above_q[0] <= count_i[PartWidth-1:0] >= at_i[PartWidth-1:0];
        for (int unsigned part = 1; part < Parts; part++) begin
          above_q[part] <= count_i[part*PartWidth+:PartWidth] > at_i[part*PartWidth+:PartWidth];
          equal_q[part] <= count_i[part*PartWidth+:PartWidth] == at_i[part*PartWidth+:PartWidth];
        end
        pending_q <= pending_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      payload_q <= payload_i;
    end
  end

  // Join the quarters in the second stage, from the lowest up
  always_comb begin
    reached = above_q[0];
    for (int unsigned part = 1; part < Parts; part++) begin
      reached = above_q[part] || (equal_q[part] && reached);
    end
  end

  if (RegisterResult) begin : g_result_q
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_o <= 1'b0;
        use_next_o <= 1'b0;
      end else begin
        valid_o <= valid_q;
        if (valid_q) begin
          use_next_o <= pending_q && reached;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q) begin
        payload_o <= payload_q;
      end
    end
  end else begin : g_result_direct
    // Leave the join to the parent's register, which sits at the port of its
    // own layout partition
    assign valid_o = valid_q;
    assign use_next_o = pending_q && reached;
    assign payload_o = payload_q;
  end

  `EBC_ASSERT_INIT(parts_even_a, CountWidth % Parts == 0)
  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)

endmodule
