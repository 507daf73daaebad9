// Resampler multiply-add tree for synthesis

module ebc_mac_tree_resampler #(
    parameter int unsigned CoefWidth = 16,
    parameter int unsigned Shift     = 6,
    parameter int unsigned SideWidth = 17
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
    output logic                                                         saturated_o,
    output logic             [             SideWidth-1:0]                side_o
);

  // Fix the sample and result types, which the flow cannot pass as parameters
  ebc_mac_tree #(
      .Taps     (ebc_pkg::ResamplerTaps),
      .sample_t (ebc_pkg::cplx8_t),
      .CoefWidth(CoefWidth),
      .result_t (ebc_pkg::cplx16_t),
      .Shift    (Shift),
      .SideWidth(SideWidth)
  ) u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .zero_i     (zero_i),
      .sample_i   (sample_i),
      .coef_i     (coef_i),
      .side_i     (side_i),
      .valid_o    (valid_o),
      .data_o     (data_o),
      .saturated_o(saturated_o),
      .side_o     (side_o)
  );

endmodule
