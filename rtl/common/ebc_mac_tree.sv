// Complex multiply-add tree

module ebc_mac_tree #(
    parameter int unsigned Taps             = 8,
    parameter type         sample_t         = ebc_pkg::cplx16_t,
    parameter int unsigned CoefWidth        = 18,
    parameter type         result_t         = ebc_pkg::cplx18_t,
    parameter int unsigned Shift            = 16,
    parameter int unsigned SideWidth        = 8,
    parameter bit          RoundWithLastAdd = 1'b0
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

  localparam int unsigned Latency = $clog2(Taps + 1) + 3 - 32'(RoundWithLastAdd);
  localparam int unsigned SampleWidth = $bits(sample_t) / 2;
  localparam int unsigned ResultWidth = $bits(result_t) / 2;

  typedef logic [Taps-1:0][SampleWidth-1:0] part_t;

  logic  [Latency-1:0]                valid_q;
  logic  [Latency-1:0][SideWidth-1:0] side_q;
  part_t                              sample_re;
  part_t                              sample_im;
  logic                               saturated_re;
  logic                               saturated_im;

  // Move valid and sideband along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      side_q  <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
      side_q  <= {side_q[Latency-2:0], side_i};
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign side_o  = side_q[Latency-1];

  // Split the samples into their real and imaginary parts
  always_comb begin
    for (int unsigned tap = 0; tap < Taps; tap++) begin
      sample_re[tap] = sample_i[tap].re;
      sample_im[tap] = sample_i[tap].im;
    end
  end

  // Sum each part in a tree of its own, which is also a layout partition
  ebc_mac_sum #(
      .Taps            (Taps),
      .SampleWidth     (SampleWidth),
      .CoefWidth       (CoefWidth),
      .ResultWidth     (ResultWidth),
      .Shift           (Shift),
      .RoundWithLastAdd(RoundWithLastAdd)
  ) u_re (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .zero_i     (zero_i),
      .sample_i   (sample_re),
      .coef_i     (coef_i),
      .data_o     (data_o.re),
      .saturated_o(saturated_re)
  );

  ebc_mac_sum #(
      .Taps            (Taps),
      .SampleWidth     (SampleWidth),
      .CoefWidth       (CoefWidth),
      .ResultWidth     (ResultWidth),
      .Shift           (Shift),
      .RoundWithLastAdd(RoundWithLastAdd)
  ) u_im (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .zero_i     (zero_i),
      .sample_i   (sample_im),
      .coef_i     (coef_i),
      .data_o     (data_o.im),
      .saturated_o(saturated_im)
  );

  assign saturated_o = saturated_re || saturated_im;

  `EBC_ASSERT_INIT(split_result_a, $bits(result_t) == 2 * ResultWidth)
  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)
  `EBC_ASSERT(saturated_valid_a, saturated_o |-> valid_o, clk_i, rst_ni)

endmodule
