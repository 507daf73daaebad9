// Multiply-add saturation proof harness

module mac_sum_formal (
    input logic                                          clk,
    input logic                                          rst_n_free,
    input logic [1:0]                                    valid,
    input logic [1:0]                                    zero,
    input logic [ebc_pkg::ResamplerTaps-1:0][7:0]        resampler_sample,
    input logic [ebc_pkg::ResamplerTaps-1:0][15:0]       resampler_coef,
    input logic [ebc_pkg::PfbTaps-1:0][15:0]             pfb_sample,
    input logic [ebc_pkg::PfbTaps-1:0][ebc_pkg::CoefWidth-1:0] pfb_coef
);

  import ebc_pkg::*;

  // Both units take a sum 7 cycles after its operands
  localparam int unsigned SumLatency = 7;

  logic                        started_q = 1'b0;
  logic                        rst_n;
  logic [1:0]                  saturated;
  logic [1:0][SumLatency-1:0] valid_seen_q;
  logic [15:0]                 resampler_data;
  logic [17:0]                 pfb_data;

  // Reset in the first cycle, then in any cycle
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q && rst_n_free;

  ebc_mac_sum #(
      .Taps            (ResamplerTaps),
      .SampleWidth     (8),
      .CoefWidth       (16),
      .ResultWidth     (16),
      .Shift           (6),
      .RoundWithLastAdd(1'b1)
  ) u_resampler (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (valid[0]),
      .zero_i     (zero[0]),
      .sample_i   (resampler_sample),
      .coef_i     (resampler_coef),
      .data_o     (resampler_data),
      .saturated_o(saturated[0])
  );

  ebc_mac_sum #(
      .Taps            (PfbTaps),
      .SampleWidth     (16),
      .CoefWidth       (CoefWidth),
      .ResultWidth     (18),
      .Shift           (PfbShift),
      .RoundWithLastAdd(1'b0)
  ) u_pfb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (valid[1]),
      .zero_i     (zero[1]),
      .sample_i   (pfb_sample),
      .coef_i     (pfb_coef),
      .data_o     (pfb_data),
      .saturated_o(saturated[1])
  );

  // Record which cycles since the last reset carried a valid sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_seen_q <= '0;
    end else begin
      for (int size = 0; size < 2; size++) begin
        valid_seen_q[size] <= {valid_seen_q[size][SumLatency-2:0], valid[size]};
      end
    end
  end

  // Check saturation is raised only for a valid sum
  always_comb begin
    if (started_q) begin
      for (int size = 0; size < 2; size++) begin
        assert (!saturated[size] || valid_seen_q[size][SumLatency-1]);
      end
    end
  end

  logic unused_data;
  assign unused_data = ^{resampler_data, pfb_data};

endmodule
