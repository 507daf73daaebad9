// Real multiply-add tree

module ebc_mac_sum #(
    parameter int unsigned Taps             = 8,
    parameter int unsigned SampleWidth      = 16,
    parameter int unsigned CoefWidth        = 18,
    parameter int unsigned ResultWidth      = 18,
    parameter int unsigned Shift            = 16,
    parameter bit          RoundWithLastAdd = 1'b0
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    valid_i,
    input  logic                                    zero_i,
    input  logic [       Taps-1:0][SampleWidth-1:0] sample_i,
    input  logic [       Taps-1:0][  CoefWidth-1:0] coef_i,
    output logic [ResultWidth-1:0]                  data_o,
    output logic                                    saturated_o
);

  `include "ebc_assert.svh"

  // Count the sums left after a number of adder levels
  function automatic int unsigned level_count(int unsigned level);
    int unsigned count = Taps;
    for (int unsigned step = 0; step < level; step++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  // Tell whether the rounding half still waits for an odd level
  function automatic bit level_pending(int unsigned level);
    int unsigned count = Taps;
    bit pending = 1'b1;
    for (int unsigned step = 0; step < level; step++) begin
      pending = pending && count % 2 == 0;
      count   = (count + 1) / 2;
    end
    return pending;
  endfunction

  // The rounding half rides as one more leaf, so the tree has clog2(Taps + 1) levels
  localparam int unsigned Levels = $clog2(Taps + 1);
  localparam int unsigned Latency = Levels + 3 - 32'(RoundWithLastAdd);
  localparam int unsigned ProductWidth = SampleWidth + CoefWidth;
  localparam int unsigned SumWidth = ProductWidth + $clog2(Taps);
  localparam int unsigned RoundedWidth = SumWidth - Shift;
  localparam logic signed [RoundedWidth-1:0] Limit = (RoundedWidth'(1) <<< (ResultWidth - 1)) - 1;

  typedef logic signed [SumWidth-1:0] acc_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  localparam acc_t Half = acc_t'(1) <<< (Shift - 1);

  logic        [     Latency-2:0]                  valid_q;
  logic                                            zero_q;
  logic        [        Taps-1:0][SampleWidth-1:0] sample_q;
  logic        [        Taps-1:0][  CoefWidth-1:0] coef_q;
  acc_t        [        Taps-1:0]                  product_q;
  acc_t                                            total;
  logic signed [RoundedWidth-1:0]                  rounded;
  logic                                            saturated;

  // Move valid along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-3:0], valid_i};
    end
  end

  // Register the operands at the port
  always_ff @(posedge clk_i) begin
    zero_q   <= zero_i;
    sample_q <= sample_i;
    coef_q   <= coef_i;
  end

  // Multiply every tap, or force the sum to zero
  always_ff @(posedge clk_i) begin
    for (int unsigned tap = 0; tap < Taps; tap++) begin
      if (zero_q) begin
        product_q[tap] <= '0;
      end else begin
        product_q[tap] <= acc_t'(product_t'($signed(coef_q[tap]) * $signed(sample_q[tap])));
      end
    end
  end

  // Add pairs, one level a cycle
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Inputs = level_count(level);
    localparam int unsigned Outputs = level_count(level + 1);
    localparam acc_t Odd = level_pending(level) ? Half : '0;

    acc_t [ Inputs-1:0] in;
    acc_t [Outputs-1:0] sum;
    acc_t [Outputs-1:0] out;

    if (level == 0) begin : g_products
      assign in = product_q;
    end else begin : g_sums
      assign in = g_level[level-1].out;
    end

    always_comb begin
      for (int unsigned pair = 0; 2 * pair + 1 < Inputs; pair++) begin
        sum[pair] = in[2*pair] + in[2*pair+1];
      end

      // Add the rounding half to an odd sum while it waits, zero after that
      if (Inputs % 2 == 1) begin
        sum[Outputs-1] = in[Inputs-1] + Odd;
      end
    end

    // Round in the cycle of the last level where the rounding is short enough
    if (RoundWithLastAdd && level == Levels - 1) begin : g_joined
      assign out = sum;
    end else begin : g_registered
      acc_t [Outputs-1:0] sum_q;

      always_ff @(posedge clk_i) begin
        sum_q <= sum;
      end

      assign out = sum_q;
    end
  end

  assign total = g_level[Levels-1].out[0];

  // Drop the shift bits and saturate symmetrically
  assign rounded = RoundedWidth'(total >>> Shift);
  assign saturated = rounded > Limit || rounded < -Limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_o <= 1'b0;
    end else begin
      saturated_o <= valid_q[Latency-2] && saturated;
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= saturated ? (rounded > 0 ? ResultWidth'(Limit) : ResultWidth'(-Limit)) :
        ResultWidth'(rounded);
  end

  `EBC_ASSERT_INIT(half_fits_a, Shift >= 1 && Shift < ProductWidth)
  `EBC_ASSERT_INIT(two_levels_a, Levels >= 2)
  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(zero_known_a, zero_i, clk_i, rst_ni)
  `EBC_ASSERT(saturated_valid_a, saturated_o |-> $past(valid_q[Latency-2]), clk_i, rst_ni)

  // Proved property, also run in simulation
  `EBC_ASSERT(saturated_input_a, !saturated_o || $past(valid_i && rst_ni, Latency), clk_i, rst_ni)

endmodule
