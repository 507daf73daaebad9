// Real multiply-add trees at the resampler's and the pfb's sizes

module ebc_mac_sum_view (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic                                  zero_i,
    input  logic [ebc_pkg::ResamplerTaps-1:0][7:0]  resampler_sample_i,
    input  logic [ebc_pkg::ResamplerTaps-1:0][15:0] resampler_coef_i,
    output logic [15:0]                           resampler_data_o,
    output logic                                  resampler_saturated_o,
    input  logic [ebc_pkg::PfbTaps-1:0][15:0]       pfb_sample_i,
    input  logic [ebc_pkg::PfbTaps-1:0][ebc_pkg::CoefWidth-1:0] pfb_coef_i,
    output logic [17:0]                           pfb_data_o,
    output logic                                  pfb_saturated_o
);

  ebc_mac_sum #(
      .Taps            (ebc_pkg::ResamplerTaps),
      .SampleWidth     (8),
      .CoefWidth       (16),
      .ResultWidth     (16),
      .Shift           (6),
      .RoundWithLastAdd(1'b1)
  ) u_resampler (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .zero_i     (zero_i),
      .sample_i   (resampler_sample_i),
      .coef_i     (resampler_coef_i),
      .data_o     (resampler_data_o),
      .saturated_o(resampler_saturated_o)
  );

  ebc_mac_sum #(
      .Taps            (ebc_pkg::PfbTaps),
      .SampleWidth     (16),
      .CoefWidth       (ebc_pkg::CoefWidth),
      .ResultWidth     (18),
      .Shift           (ebc_pkg::PfbShift),
      .RoundWithLastAdd(1'b0)
  ) u_pfb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .zero_i     (zero_i),
      .sample_i   (pfb_sample_i),
      .coef_i     (pfb_coef_i),
      .data_o     (pfb_data_o),
      .saturated_o(pfb_saturated_o)
  );

endmodule
