// Multiply-add tree

module ebc_mac_tree #(
    parameter int unsigned Taps = 8,
    parameter type sample_t = ebc_pkg::cplx16_t,
    parameter int unsigned CoefWidth = 18,
    parameter type result_t = ebc_pkg::cplx18_t,
    parameter int unsigned Shift = 16,
    parameter int unsigned SideWidth = 8
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   valid_i,
    input  logic                                   zero_i,
    input  sample_t [     Taps-1:0]                sample_i,
    input  logic    [     Taps-1:0][CoefWidth-1:0] coef_i,
    input  logic    [SideWidth-1:0]                side_i,
    output logic                                   valid_o,
    output result_t                                data_o,
    output logic                                   saturated_o,
    output logic    [SideWidth-1:0]                side_o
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
  localparam int unsigned Depth = Levels + 1;
  localparam int unsigned SampleWidth = $bits(sample_t) / 2;
  localparam int unsigned ResultWidth = $bits(result_t) / 2;
  localparam int unsigned ProductWidth = SampleWidth + CoefWidth;
  localparam int unsigned SumWidth = ProductWidth + $clog2(Taps);
  localparam int unsigned RoundedWidth = SumWidth - Shift;
  localparam logic signed [RoundedWidth-1:0] Limit = (RoundedWidth'(1) <<< (ResultWidth - 1)) - 1;

  typedef logic signed [SumWidth-1:0] acc_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  localparam acc_t Half = acc_t'(1) <<< (Shift - 1);

  logic        [       Depth-1:0]                valid_q;
  logic        [       Depth-1:0][SideWidth-1:0] side_q;
  acc_t        [        Taps-1:0]                product_re_q;
  acc_t        [        Taps-1:0]                product_im_q;
  acc_t                                          total_re;
  acc_t                                          total_im;
  logic signed [RoundedWidth-1:0]                rounded_re;
  logic signed [RoundedWidth-1:0]                rounded_im;
  logic                                          sat_re;
  logic                                          sat_im;

  // Move valid and sideband along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      side_q  <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], valid_i};
      side_q  <= {side_q[Depth-2:0], side_i};
    end
  end

  // Multiply every tap, or force the sum to zero
  always_ff @(posedge clk_i) begin
    for (int unsigned tap = 0; tap < Taps; tap++) begin
      if (zero_i) begin
        product_re_q[tap] <= '0;
        product_im_q[tap] <= '0;
      end else begin
        product_re_q[tap] <= acc_t'(product_t'($signed(coef_i[tap]) * sample_i[tap].re));
        product_im_q[tap] <= acc_t'(product_t'($signed(coef_i[tap]) * sample_i[tap].im));
      end
    end
  end

  // Add pairs, one level a cycle
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Inputs = level_count(level);
    localparam int unsigned Outputs = level_count(level + 1);
    localparam acc_t Odd = level_pending(level) ? Half : '0;

    acc_t [ Inputs-1:0] in_re;
    acc_t [ Inputs-1:0] in_im;
    acc_t [Outputs-1:0] sum_re_q;
    acc_t [Outputs-1:0] sum_im_q;

    if (level == 0) begin : g_products
      assign in_re = product_re_q;
      assign in_im = product_im_q;
    end else begin : g_sums
      assign in_re = g_level[level-1].sum_re_q;
      assign in_im = g_level[level-1].sum_im_q;
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned pair = 0; 2 * pair + 1 < Inputs; pair++) begin
        sum_re_q[pair] <= in_re[2*pair] + in_re[2*pair+1];
        sum_im_q[pair] <= in_im[2*pair] + in_im[2*pair+1];
      end

      // Add the rounding half to an odd sum while it waits, zero after that
      if (Inputs % 2 == 1) begin
        sum_re_q[Outputs-1] <= in_re[Inputs-1] + Odd;
        sum_im_q[Outputs-1] <= in_im[Inputs-1] + Odd;
      end
    end
  end

  assign total_re = g_level[Levels-1].sum_re_q[0];
  assign total_im = g_level[Levels-1].sum_im_q[0];

  // Drop the shift bits and saturate symmetrically
  assign rounded_re = RoundedWidth'(total_re >>> Shift);
  assign rounded_im = RoundedWidth'(total_im >>> Shift);
  assign sat_re = rounded_re > Limit || rounded_re < -Limit;
  assign sat_im = rounded_im > Limit || rounded_im < -Limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      side_o <= '0;
      saturated_o <= 1'b0;
    end else begin
      valid_o <= valid_q[Depth-1];
      side_o <= side_q[Depth-1];
      saturated_o <= valid_q[Depth-1] && (sat_re || sat_im);
    end
  end

  always_ff @(posedge clk_i) begin
    data_o.re <= sat_re ? (rounded_re > 0 ? ResultWidth'(Limit) : ResultWidth'(-Limit)) :
        ResultWidth'(rounded_re);
    data_o.im <= sat_im ? (rounded_im > 0 ? ResultWidth'(Limit) : ResultWidth'(-Limit)) :
        ResultWidth'(rounded_im);
  end

  `EBC_ASSERT_INIT(half_fits_a, Shift >= 1 && Shift < ProductWidth)
  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(zero_known_a, zero_i, clk_i, rst_ni)

endmodule
