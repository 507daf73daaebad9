// Beam weighting lanes

module ebc_beam_lanes (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic               first_i,
    input  ebc_pkg::lane_in_t  in_i,
    output logic               valid_o,
    output ebc_pkg::beam_row_t sum_o,
    output logic               sat_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned Stages = BeamLaneLatency;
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

  // Delay the valid bits and the input rows
  logic       [Stages:1] valid_q;
  logic       [Stages:1] local_ok_q;
  local_row_t            local_q    [1:4];
  beam_row_t             up_q       [1:6];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      local_ok_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
      local_ok_q <= {local_ok_q[Stages-1:1], in_i.local_ok};
    end
  end

  always_ff @(posedge clk_i) begin
    local_q[1] <= in_i.local_row;
    up_q[1] <= in_i.up_valid ? in_i.up_row : '0;
    for (int unsigned stage = 2; stage <= 4; stage++) begin
      local_q[stage] <= local_q[stage-1];
    end
    for (int unsigned stage = 2; stage <= 6; stage++) begin
      up_q[stage] <= up_q[stage-1];
    end
  end

  // Stage 1: shift the step to the unit's length
  logic [31:0] step1_q;
  logic [31:0] phase1_q;
  logic [12:0] chunk_first1_q;
  logic        restart1_q;
  logic [31:0] step_shifted;
  logic [ 3:0] chunk_mask;
  logic [ 3:0] chunk_in_frame;

  always_comb begin
    unique case (in_i.log2n)
      4'd13: begin
        step_shifted = in_i.step;
        chunk_mask   = 4'hf;
      end
      4'd12: begin
        step_shifted = in_i.step << 1;
        chunk_mask   = 4'h7;
      end
      4'd11: begin
        step_shifted = in_i.step << 2;
        chunk_mask   = 4'h3;
      end
      4'd10: begin
        step_shifted = in_i.step << 3;
        chunk_mask   = 4'h1;
      end
      4'd9: begin
        step_shifted = in_i.step << 4;
        chunk_mask   = 4'h0;
      end
      default: begin
        step_shifted = in_i.step << 5;
        chunk_mask   = 4'h0;
      end
    endcase
  end

  assign chunk_in_frame = in_i.chunk[3:0] & chunk_mask;

  always_ff @(posedge clk_i) begin
    step1_q <= step_shifted;
    phase1_q <= in_i.phase;
    chunk_first1_q <= 13'(32'(chunk_in_frame) * RowChannels * ChunkRows);
    restart1_q <= first_i || (in_i.log2n == 4'(Log2NMin) && in_i.row == 5'(ChunkRows / 2));
  end

  // Stage 2: multiples of the step
  logic [31:0] base2_q;
  logic [31:0] row_step2_q;
  logic [31:0] lane_offset2_q[BeamLanes];
  logic [31:0] phase2_q;
  logic        restart2_q;

  always_ff @(posedge clk_i) begin
    base2_q <= 32'(step1_q * {19'd0, chunk_first1_q});
    row_step2_q <= 32'(step1_q * 32'(RowChannels));
    for (int unsigned lane = 0; lane < BeamLanes; lane++) begin
      lane_offset2_q[lane] <= 32'(step1_q * 32'(lane));
    end
    phase2_q   <= phase1_q;
    restart2_q <= restart1_q;
  end

  // Stage 3: step the phase of every lane
  logic [31:0] theta3_q[BeamLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned lane = 0; lane < BeamLanes; lane++) begin
        theta3_q[lane] <= '0;
      end
    end else if (valid_q[2]) begin
      for (int unsigned lane = 0; lane < BeamLanes; lane++) begin
        if (restart2_q) begin
          theta3_q[lane] <= phase2_q + base2_q + lane_offset2_q[lane];
        end else begin
          theta3_q[lane] <= theta3_q[lane] + row_step2_q;
        end
      end
    end
  end

  // Stage 4: quarter-wave lookups
  logic [TableWidth-1:0] forward4_q [BeamLanes];
  logic [TableWidth-1:0] mirror4_q  [BeamLanes];
  logic [           1:0] quadrant4_q[BeamLanes];

  for (genvar lane = 0; lane < BeamLanes; lane++) begin : g_table
    logic [TableAddressWidth-1:0] forward_address;
    logic [TableAddressWidth-1:0] mirror_address;
    logic [       TableWidth-1:0] forward_value;
    logic [       TableWidth-1:0] mirror_value;

    assign forward_address = theta3_q[lane][29:20];
    assign mirror_address  = ~theta3_q[lane][29:20];

    ebc_sincos_rom u_forward_rom (
        .addr_i (forward_address),
        .value_o(forward_value)
    );

    ebc_sincos_rom u_mirror_rom (
        .addr_i (mirror_address),
        .value_o(mirror_value)
    );

    always_ff @(posedge clk_i) begin
      forward4_q[lane]  <= forward_value;
      mirror4_q[lane]   <= mirror_value;
      quadrant4_q[lane] <= theta3_q[lane][31:30];
    end

    logic unused_theta;
    assign unused_theta = ^theta3_q[lane][19:0];
  end

  // Stage 5: four products per lane
  product_t       re_forward5_q[BeamLanes];
  product_t       re_mirror5_q [BeamLanes];
  product_t       im_forward5_q[BeamLanes];
  product_t       im_mirror5_q [BeamLanes];
  logic     [1:0] quadrant5_q  [BeamLanes];

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < BeamLanes; lane++) begin
      re_forward5_q[lane] <= local_q[4][lane].re * $signed({1'b0, forward4_q[lane]});
      re_mirror5_q[lane]  <= local_q[4][lane].re * $signed({1'b0, mirror4_q[lane]});
      im_forward5_q[lane] <= local_q[4][lane].im * $signed({1'b0, forward4_q[lane]});
      im_mirror5_q[lane]  <= local_q[4][lane].im * $signed({1'b0, mirror4_q[lane]});
      quadrant5_q[lane]   <= quadrant4_q[lane];
    end
  end

  // Stage 6: first quadrant real and imaginary parts
  pair_t       cross6_q   [BeamLanes];
  pair_t       direct6_q  [BeamLanes];
  logic  [1:0] quadrant6_q[BeamLanes];

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < BeamLanes; lane++) begin
      cross6_q[lane] <= PairWidth'(re_mirror5_q[lane]) - PairWidth'(im_forward5_q[lane]);
      direct6_q[lane] <= PairWidth'(re_forward5_q[lane]) + PairWidth'(im_mirror5_q[lane]);
      quadrant6_q[lane] <= quadrant5_q[lane];
    end
  end

  // Stage 7: add the upstream sum and round
  // A negated part is added as its complement plus one more than the rounding
  // constant, so the quadrant sign costs no extra adder.
  function automatic pre_t merge(pair_t part, logic negate, logic signed [BeamWidth-1:0] up);
    pre_t operand;
    operand = negate ? ~PreWidth'(part) : PreWidth'(part);
    return (PreWidth'(up) <<< BeamShift) + operand + RoundHalf + PreWidth'(negate);
  endfunction

  pre_t pre_re7_q[BeamLanes];
  pre_t pre_im7_q[BeamLanes];

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < BeamLanes; lane++) begin
      if (!local_ok_q[6]) begin
        pre_re7_q[lane] <= PreWidth'(up_q[6][lane].re) <<< BeamShift;
        pre_im7_q[lane] <= PreWidth'(up_q[6][lane].im) <<< BeamShift;
      end else begin
        unique case (quadrant6_q[lane])
          2'd0: begin
            pre_re7_q[lane] <= merge(cross6_q[lane], 1'b0, up_q[6][lane].re);
            pre_im7_q[lane] <= merge(direct6_q[lane], 1'b0, up_q[6][lane].im);
          end
          2'd1: begin
            pre_re7_q[lane] <= merge(direct6_q[lane], 1'b1, up_q[6][lane].re);
            pre_im7_q[lane] <= merge(cross6_q[lane], 1'b0, up_q[6][lane].im);
          end
          2'd2: begin
            pre_re7_q[lane] <= merge(cross6_q[lane], 1'b1, up_q[6][lane].re);
            pre_im7_q[lane] <= merge(direct6_q[lane], 1'b1, up_q[6][lane].im);
          end
          default: begin
            pre_re7_q[lane] <= merge(direct6_q[lane], 1'b0, up_q[6][lane].re);
            pre_im7_q[lane] <= merge(cross6_q[lane], 1'b1, up_q[6][lane].im);
          end
        endcase
      end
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

  beam_row_t                      sum8_q;
  logic                           sat8_q;
  logic signed [ShiftedWidth-1:0] shifted_re[BeamLanes];
  logic signed [ShiftedWidth-1:0] shifted_im[BeamLanes];
  logic        [   BeamLanes-1:0] lane_over;

  always_comb begin
    for (int unsigned lane = 0; lane < BeamLanes; lane++) begin
      shifted_re[lane] = ShiftedWidth'(pre_re7_q[lane] >>> BeamShift);
      shifted_im[lane] = ShiftedWidth'(pre_im7_q[lane] >>> BeamShift);
      lane_over[lane]  = over(shifted_re[lane]) || over(shifted_im[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < BeamLanes; lane++) begin
      if (local_ok_q[7]) begin
        sum8_q[lane].re <= clamp(shifted_re[lane]);
        sum8_q[lane].im <= clamp(shifted_im[lane]);
      end else begin
        sum8_q[lane].re <= BeamWidth'(shifted_re[lane]);
        sum8_q[lane].im <= BeamWidth'(shifted_im[lane]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat8_q <= 1'b0;
    end else begin
      sat8_q <= valid_q[7] && local_ok_q[7] && (|lane_over);
    end
  end

  assign valid_o = valid_q[Stages];
  assign sum_o   = sum8_q;
  assign sat_o   = sat8_q;

  // Fields the lanes do not read
  logic unused_fields;
  assign unused_fields = ^{in_i.stream, in_i.chunk[7:4], local_ok_q[Stages]};

  `EBC_ASSERT_INIT(latency_matches_a, Stages == 8)
  `EBC_ASSERT_KNOWN(valid_known_a, valid_o, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(sat_without_valid_a, sat_o && !valid_o, clk_i, rst_ni)

endmodule
