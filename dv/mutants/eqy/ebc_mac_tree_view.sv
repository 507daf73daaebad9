// Multiply-add tree at the resampler's sizes

module ebc_mac_tree_view (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                valid_i,
    input  logic                                                zero_i,
    input  ebc_pkg::cplx8_t  [ebc_pkg::ResamplerTaps-1:0]       sample_i,
    input  logic             [ebc_pkg::ResamplerTaps-1:0][15:0] coef_i,
    input  logic                                                side_i,
    output logic                                                valid_o,
    output ebc_pkg::cplx16_t                                    data_o,
    output logic                                                saturated_o,
    output logic                                                side_o
);

  ebc_mac_tree #(
      .Taps     (ebc_pkg::ResamplerTaps),
      .sample_t (ebc_pkg::cplx8_t),
      .CoefWidth(16),
      .result_t (ebc_pkg::cplx16_t),
      .Shift    (6),
      .SideWidth(1)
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
