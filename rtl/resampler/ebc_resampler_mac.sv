// Resampler multiply-add

module ebc_resampler_mac #(
    parameter int unsigned CoefWidth = 16,
    parameter int unsigned Shift     = 6,
    parameter int unsigned SideWidth = 8
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         valid_i,
    input  logic                                                         zero_i,
    input  ebc_pkg::cplx8_t  [ebc_pkg::ResamplerTaps-1:0]                sample_i,
    input  logic             [ebc_pkg::ResamplerTaps-1:0][CoefWidth-1:0] coef_i,
    input  logic             [             SideWidth-1:0]                side_i,
    output logic                                                         valid_o,
    output ebc_pkg::cplx16_t                                             data_o,
    output logic             [             SideWidth-1:0]                side_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  // Multiply and five adder levels ahead of the output register
  localparam int unsigned Depth = 6;
  localparam int unsigned Taps = ResamplerTaps;
  localparam int unsigned ProductWidth = 8 + CoefWidth;
  localparam int unsigned SumWidth = ProductWidth + 5;
  localparam int unsigned RoundedWidth = SumWidth - Shift;
  localparam int unsigned SampleWidth = 16;
  localparam logic signed [RoundedWidth-1:0] Limit = (RoundedWidth'(1) <<< (SampleWidth - 1)) - 1;

  typedef logic signed [SumWidth-1:0] acc_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  logic        [       Depth-1:0]                valid_q;
  logic        [       Depth-1:0][SideWidth-1:0] side_q;
  acc_t        [        Taps-1:0]                product_re_q;
  acc_t        [        Taps-1:0]                product_im_q;
  acc_t        [      Taps/2-1:0]                level1_re_q;
  acc_t        [      Taps/2-1:0]                level1_im_q;
  acc_t        [      Taps/4-1:0]                level2_re_q;
  acc_t        [      Taps/4-1:0]                level2_im_q;
  acc_t        [      Taps/8-1:0]                level3_re_q;
  acc_t        [      Taps/8-1:0]                level3_im_q;
  acc_t        [             1:0]                level4_re_q;
  acc_t        [             1:0]                level4_im_q;
  acc_t                                          total_re_q;
  acc_t                                          total_im_q;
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

  // Add pairs down to three sums
  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < Taps / 2; pair++) begin
      level1_re_q[pair] <= product_re_q[2*pair] + product_re_q[2*pair+1];
      level1_im_q[pair] <= product_im_q[2*pair] + product_im_q[2*pair+1];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < Taps / 4; pair++) begin
      level2_re_q[pair] <= level1_re_q[2*pair] + level1_re_q[2*pair+1];
      level2_im_q[pair] <= level1_im_q[2*pair] + level1_im_q[2*pair+1];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < Taps / 8; pair++) begin
      level3_re_q[pair] <= level2_re_q[2*pair] + level2_re_q[2*pair+1];
      level3_im_q[pair] <= level2_im_q[2*pair] + level2_im_q[2*pair+1];
    end
  end

  // Add the rounding half with the odd sum
  always_ff @(posedge clk_i) begin
    level4_re_q[0] <= level3_re_q[0] + level3_re_q[1];
    level4_im_q[0] <= level3_im_q[0] + level3_im_q[1];
    level4_re_q[1] <= level3_re_q[2] + (acc_t'(1) <<< (Shift - 1));
    level4_im_q[1] <= level3_im_q[2] + (acc_t'(1) <<< (Shift - 1));
  end

  always_ff @(posedge clk_i) begin
    total_re_q <= level4_re_q[0] + level4_re_q[1];
    total_im_q <= level4_im_q[0] + level4_im_q[1];
  end

  // Drop the shift bits and saturate symmetrically
  assign rounded_re = RoundedWidth'(total_re_q >>> Shift);
  assign rounded_im = RoundedWidth'(total_im_q >>> Shift);
  assign sat_re = rounded_re > Limit || rounded_re < -Limit;
  assign sat_im = rounded_im > Limit || rounded_im < -Limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      side_o  <= '0;
    end else begin
      valid_o <= valid_q[Depth-1];
      side_o  <= side_q[Depth-1];
    end
  end

  always_ff @(posedge clk_i) begin
    data_o.re <= sat_re ? (rounded_re > 0 ? SampleWidth'(Limit) : SampleWidth'(-Limit)) : SampleWidth'(rounded_re);
    data_o.im <= sat_im ? (rounded_im > 0 ? SampleWidth'(Limit) : SampleWidth'(-Limit)) : SampleWidth'(rounded_im);
  end

  `EBC_ASSERT_INIT(tree_fits_a, Taps == 24)
  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(zero_known_a, zero_i, clk_i, rst_ni)

endmodule
