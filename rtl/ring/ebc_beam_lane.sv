// Beam weighting lane

module ebc_beam_lane (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    local_ok_i,
    input  logic             [31:0] theta_i,
    input  ebc_pkg::cplx8_t         local_i,
    input  ebc_pkg::cplx18_t        up_i,
    output ebc_pkg::cplx18_t        sum_o,
    output logic                    over_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned TableAddressWidth = 10;
  localparam int unsigned TableWidth = 17;
  localparam int unsigned ProductWidth = 26;
  localparam int unsigned PairWidth = ProductWidth + 1;
  localparam int unsigned PreWidth = 32;
  localparam int unsigned ShiftedWidth = PreWidth - BeamShift;
  localparam logic signed [PreWidth-1:0] RoundHalf = PreWidth'(1) <<< (BeamShift - 1);

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [PreWidth-1:0] pre_t;

  // Register the samples and the local flag at the input, because the lane is
  // laid out as a block of its own and keeps only part of the period on each
  // port
  cplx8_t  local4_q;
  cplx18_t up6_q;
  logic    local_ok6_q;
  logic    local_ok7_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_ok6_q <= 1'b0;
      local_ok7_q <= 1'b0;
    end else begin
      local_ok6_q <= local_ok_i;
      local_ok7_q <= local_ok6_q;
    end
  end

  always_ff @(posedge clk_i) begin
    local4_q <= local_i;
    up6_q <= up_i;
  end

  // Stage 4: quarter-wave lookups
  logic [TableAddressWidth-1:0] forward_address;
  logic [TableAddressWidth-1:0] mirror_address;
  logic [       TableWidth-1:0] forward_value;
  logic [       TableWidth-1:0] mirror_value;
  logic [       TableWidth-1:0] forward4_q;
  logic [       TableWidth-1:0] mirror4_q;
  logic [                  1:0] quadrant4_q;

  assign forward_address = theta_i[29:20];
  assign mirror_address  = ~theta_i[29:20];

  ebc_sincos_rom u_forward_rom (
      .addr_i (forward_address),
      .value_o(forward_value)
  );

  ebc_sincos_rom u_mirror_rom (
      .addr_i (mirror_address),
      .value_o(mirror_value)
  );

  always_ff @(posedge clk_i) begin
    forward4_q  <= forward_value;
    mirror4_q   <= mirror_value;
    quadrant4_q <= theta_i[31:30];
  end

  // Stage 5: four products
  product_t       re_forward5_q;
  product_t       re_mirror5_q;
  product_t       im_forward5_q;
  product_t       im_mirror5_q;
  logic     [1:0] quadrant5_q;

  always_ff @(posedge clk_i) begin
    re_forward5_q <= local4_q.re * $signed({1'b0, forward4_q});
    re_mirror5_q  <= local4_q.re * $signed({1'b0, mirror4_q});
    im_forward5_q <= local4_q.im * $signed({1'b0, forward4_q});
    im_mirror5_q  <= local4_q.im * $signed({1'b0, mirror4_q});
    quadrant5_q   <= quadrant4_q;
  end

  // Stage 6: first quadrant real and imaginary parts
  pair_t       cross6_q;
  pair_t       direct6_q;
  logic  [1:0] quadrant6_q;

  always_ff @(posedge clk_i) begin
    cross6_q <= PairWidth'(re_mirror5_q) - PairWidth'(im_forward5_q);
    direct6_q <= PairWidth'(re_forward5_q) + PairWidth'(im_mirror5_q);
    quadrant6_q <= quadrant5_q;
  end

  // Stage 7: add the upstream sum and round
  // A negated part is added as its complement plus one more than the rounding
  // constant, so the quadrant sign costs no extra adder.
  function automatic pre_t merge(pair_t part, logic negate, logic signed [BeamWidth-1:0] up);
    pre_t operand;
    operand = negate ? ~PreWidth'(part) : PreWidth'(part);
    return (PreWidth'(up) <<< BeamShift) + operand + RoundHalf + PreWidth'(negate);
  endfunction

  pre_t pre_re7_q;
  pre_t pre_im7_q;

  always_ff @(posedge clk_i) begin
    if (!local_ok6_q) begin
      pre_re7_q <= PreWidth'(up6_q.re) <<< BeamShift;
      pre_im7_q <= PreWidth'(up6_q.im) <<< BeamShift;
    end else begin
      unique case (quadrant6_q)
        2'd0: begin
          pre_re7_q <= merge(cross6_q, 1'b0, up6_q.re);
          pre_im7_q <= merge(direct6_q, 1'b0, up6_q.im);
        end
        2'd1: begin
          pre_re7_q <= merge(direct6_q, 1'b1, up6_q.re);
          pre_im7_q <= merge(cross6_q, 1'b0, up6_q.im);
        end
        2'd2: begin
          pre_re7_q <= merge(cross6_q, 1'b1, up6_q.re);
          pre_im7_q <= merge(direct6_q, 1'b1, up6_q.im);
        end
        default: begin
          pre_re7_q <= merge(direct6_q, 1'b0, up6_q.re);
          pre_im7_q <= merge(cross6_q, 1'b1, up6_q.im);
        end
      endcase
    end
  end

  // Stage 8: saturate symmetrically
  localparam logic signed [ShiftedWidth-1:0] SumLimit = ShiftedWidth'((1 << (BeamWidth - 1)) - 1);

  function automatic logic signed [BeamWidth-1:0] clamp(logic signed [ShiftedWidth-1:0] value);
    if (value > SumLimit) begin
      return BeamWidth'(SumLimit);
    end
    if (value < -SumLimit) begin
      return -BeamWidth'(SumLimit);
    end
    return BeamWidth'(value);
  endfunction

  function automatic logic over(logic signed [ShiftedWidth-1:0] value);
    return value > SumLimit || value < -SumLimit;
  endfunction

  cplx18_t                        sum8_q;
  logic signed [ShiftedWidth-1:0] shifted_re;
  logic signed [ShiftedWidth-1:0] shifted_im;

  assign shifted_re = ShiftedWidth'(pre_re7_q >>> BeamShift);
  assign shifted_im = ShiftedWidth'(pre_im7_q >>> BeamShift);

  always_ff @(posedge clk_i) begin
    if (local_ok7_q) begin
      sum8_q.re <= clamp(shifted_re);
      sum8_q.im <= clamp(shifted_im);
    end else begin
      sum8_q.re <= BeamWidth'(shifted_re);
      sum8_q.im <= BeamWidth'(shifted_im);
    end
  end

  // Flag the stage 7 sum that stage 8 clamps, for the saturation flag of the row
  assign over_o = over(shifted_re) || over(shifted_im);
  assign sum_o  = sum8_q;

  logic unused_theta;
  assign unused_theta = ^theta_i[19:0];

  `EBC_ASSERT_KNOWN(local_ok_known_a, {local_ok6_q, local_ok7_q}, clk_i, rst_ni)

endmodule
