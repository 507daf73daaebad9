// Polyphase multiply-add

module ebc_pfb_mac #(
    parameter int unsigned SideWidth = 8
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          valid_i,
    input  ebc_pkg::cplx16_t [ebc_pkg::PfbTaps-1:0]       sample_i,
    input  logic signed      [ebc_pkg::PfbTaps-1:0][17:0] coef_i,
    input  logic             [       SideWidth-1:0]       side_i,
    output logic                                          valid_o,
    output ebc_pkg::cplx18_t                              data_o,
    output logic                                          saturated_o,
    output logic             [       SideWidth-1:0]       side_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned Depth = 5;
  localparam int unsigned ProductWidth = 16 + CoefWidth;
  localparam int unsigned SumWidth = ProductWidth + 3;
  localparam int unsigned RoundedWidth = SumWidth - PfbShift;
  localparam logic signed [RoundedWidth-1:0] Limit = (RoundedWidth'(1) <<< (FftWidth - 1)) - 1;

  typedef logic signed [SumWidth-1:0] acc_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  logic        [       Depth-1:0]                valid_q;
  logic        [       Depth-1:0][SideWidth-1:0] side_q;
  acc_t        [     PfbTaps-1:0]                product_re_q;
  acc_t        [     PfbTaps-1:0]                product_im_q;
  acc_t        [   PfbTaps/2-1:0]                pair_re_q;
  acc_t        [   PfbTaps/2-1:0]                pair_im_q;
  acc_t        [             1:0]                quad_re_q;
  acc_t        [             1:0]                quad_im_q;
  acc_t                                          total_re_q;
  acc_t                                          total_im_q;
  logic signed [RoundedWidth-1:0]                rounded_re_q;
  logic signed [RoundedWidth-1:0]                rounded_im_q;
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

  // Multiply every tap
  always_ff @(posedge clk_i) begin
    for (int unsigned tap = 0; tap < PfbTaps; tap++) begin
      product_re_q[tap] <= acc_t'(product_t'($signed(coef_i[tap]) * sample_i[tap].re));
      product_im_q[tap] <= acc_t'(product_t'($signed(coef_i[tap]) * sample_i[tap].im));
    end
  end

  // Add the products in a tree
  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < PfbTaps / 2; pair++) begin
      pair_re_q[pair] <= product_re_q[2*pair] + product_re_q[2*pair+1];
      pair_im_q[pair] <= product_im_q[2*pair] + product_im_q[2*pair+1];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned quad = 0; quad < 2; quad++) begin
      quad_re_q[quad] <= pair_re_q[2*quad] + pair_re_q[2*quad+1];
      quad_im_q[quad] <= pair_im_q[2*quad] + pair_im_q[2*quad+1];
    end
  end

  always_ff @(posedge clk_i) begin
    total_re_q <= quad_re_q[0] + quad_re_q[1];
    total_im_q <= quad_im_q[0] + quad_im_q[1];
  end

  // Round half up
  always_ff @(posedge clk_i) begin
    rounded_re_q <= RoundedWidth'((total_re_q + (acc_t'(1) <<< (PfbShift - 1))) >>> PfbShift);
    rounded_im_q <= RoundedWidth'((total_im_q + (acc_t'(1) <<< (PfbShift - 1))) >>> PfbShift);
  end

  // Saturate symmetrically
  assign sat_re = rounded_re_q > Limit || rounded_re_q < -Limit;
  assign sat_im = rounded_im_q > Limit || rounded_im_q < -Limit;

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
    data_o.re <= sat_re ? (rounded_re_q > 0 ? FftWidth'(Limit) : FftWidth'(-Limit)) : FftWidth'(rounded_re_q);
    data_o.im <= sat_im ? (rounded_im_q > 0 ? FftWidth'(Limit) : FftWidth'(-Limit)) : FftWidth'(rounded_im_q);
  end

  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)

endmodule
