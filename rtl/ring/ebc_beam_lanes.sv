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

  // Delay the valid bits and the input rows
  logic       [Stages:1] valid_q;
  logic       [Stages:1] local_ok_q;
  local_row_t            local_q    [1:3];
  beam_row_t             up_q       [1:5];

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
    for (int unsigned stage = 2; stage <= 3; stage++) begin
      local_q[stage] <= local_q[stage-1];
    end
    for (int unsigned stage = 2; stage <= 5; stage++) begin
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

  // Stages 4 to 8: one lane per channel of the row
  beam_row_t                 lane_sum;
  logic      [BeamLanes-1:0] lane_over;
  logic                      sat8_q;

  for (genvar lane = 0; lane < BeamLanes; lane++) begin : g_lane
    ebc_beam_lane u_lane (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .local_ok_i(local_ok_q[5]),
        .theta_i   (theta3_q[lane]),
        .local_i   (local_q[3][lane]),
        .up_i      (up_q[5][lane]),
        .sum_o     (lane_sum[lane]),
        .over_o    (lane_over[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat8_q <= 1'b0;
    end else begin
      sat8_q <= valid_q[7] && local_ok_q[7] && (|lane_over);
    end
  end

  assign valid_o = valid_q[Stages];
  assign sum_o   = lane_sum;
  assign sat_o   = sat8_q;

  // Fields the lanes do not read
  logic unused_fields;
  assign unused_fields = ^{in_i.stream, in_i.chunk[7:4], local_ok_q[Stages]};

  `EBC_ASSERT_INIT(latency_matches_a, Stages == 8)
  `EBC_ASSERT_KNOWN(valid_known_a, valid_o, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(sat_without_valid_a, sat_o && !valid_o, clk_i, rst_ni)

endmodule
