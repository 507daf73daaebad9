// FFT twiddle multiplier

module ebc_fft_twiddle #(
    parameter int unsigned Stage = 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  ebc_pkg::cplx18_t             data_i,
    input  ebc_pkg::frame_flags_t        flags_i,
    input  ebc_pkg::index_t              tag_i,
    input  logic                         enable_i,
    input  ebc_pkg::log2n_t              log2n_i,
    input  logic                  [12:0] scale_i,
    output logic                         valid_o,
    output ebc_pkg::cplx18_t             data_o,
    output ebc_pkg::frame_flags_t        flags_o,
    output ebc_pkg::index_t              tag_o,
    output logic                         enable_o,
    output ebc_pkg::log2n_t              log2n_o,
    output logic                  [12:0] scale_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned SpanBit = Log2NLimit - Stage;
  localparam int unsigned Depth = 7;
  localparam int unsigned ProductWidth = 2 * FftWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned TwiddleShift = FftWidth - 1;
  localparam int unsigned RoundedWidth = SumWidth - TwiddleShift;
  localparam int unsigned OctantSize = 1024;

  // Angles after stage s are multiples of 2^(s-2) on the 8,192-point circle
  localparam int unsigned StepBits = (Stage > 1) ? Stage - 2 : 0;
  localparam logic [10:0] StepMask = 11'((1 << StepBits) - 1);

  typedef logic signed [FftWidth-1:0] part_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [RoundedWidth-1:0] rounded_t;
  typedef logic [Log2NLimit-1:0] angle_t;

  localparam rounded_t Limit = rounded_t'((1 << (FftWidth - 1)) - 1);

  // Sample and settings carried past the multiplier
  typedef struct packed {
    logic         valid;
    logic         identity;
    logic         enable;
    log2n_t       log2n;
    logic [12:0]  scale;
    index_t       tag;
    frame_flags_t flags;
    cplx18_t      data;
  } lane_t;

  lane_t    [Depth-1:0] lane_q;
  lane_t                lane_in;
  logic                 active;
  logic                 radix2;
  angle_t               angle;
  angle_t               angle_q;
  logic     [      1:0] quadrant_q;
  logic     [     10:0] rom_index_q;
  logic                 swap_q;
  logic     [      1:0] quadrant2_q;
  logic     [     16:0] rom_cos;
  logic     [     16:0] rom_sin;
  logic     [     16:0] cos_mag_q;
  logic     [     16:0] sin_mag_q;
  part_t                cos_q;
  part_t                sin_q;
  product_t             re_cos_q;
  product_t             im_sin_q;
  product_t             im_cos_q;
  product_t             re_sin_q;
  sum_t                 sum_re_q;
  sum_t                 sum_im_q;
  rounded_t             rounded_re_q;
  rounded_t             rounded_im_q;
  logic                 sat_re;
  logic                 sat_im;
  lane_t                last;

  // Find the twiddle index of the sample
  assign active = 32'(Stage) + 32'(log2n_i) >= Log2NLimit + 1;
  assign radix2 = log2n_i[0] && 32'(Stage) + 32'(log2n_i) == Log2NLimit + 1;

  if (Stage == 1) begin : gen_first
    logic unused_radix2;

    assign unused_radix2 = radix2;

    always_comb begin
      angle = '0;
      if (tag_i[SpanBit]) begin
        angle = angle_t'(tag_i[SpanBit-1:0]);
      end
    end
  end else begin : gen_pair
    logic   [SpanBit-1:0] position;
    angle_t               single;
    angle_t               double;

    assign position = tag_i[SpanBit-1:0];
    assign single   = angle_t'(position);
    assign double   = angle_t'(position) << 1;

    always_comb begin
      angle = '0;
      if (radix2) begin
        if (tag_i[SpanBit]) begin
          angle = single << (Stage - 1);
        end
      end else begin
        unique case (tag_i[SpanBit+1:SpanBit])
          2'd1: angle = double << (Stage - 2);
          2'd2: angle = single << (Stage - 2);
          2'd3: angle = (single + double) << (Stage - 2);
          default: angle = '0;
        endcase
      end
    end
  end

  always_comb begin
    lane_in.valid = valid_i;
    lane_in.identity = !active || angle == '0;
    lane_in.enable = enable_i;
    lane_in.log2n = log2n_i;
    lane_in.scale = scale_i;
    lane_in.tag = tag_i;
    lane_in.flags = flags_i;
    lane_in.data = data_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
    end else begin
      lane_q <= {lane_q[Depth-2:0], lane_in};
    end
  end

  always_ff @(posedge clk_i) begin
    angle_q <= angle;
  end

  // Fold the angle into the first octant
  always_ff @(posedge clk_i) begin
    quadrant_q <= angle_q[12:11];
    if (32'(angle_q[10:0]) <= OctantSize) begin
      rom_index_q <= angle_q[10:0];
      swap_q <= 1'b0;
    end else begin
      rom_index_q <= 11'(2 * OctantSize) - angle_q[10:0];
      swap_q <= 1'b1;
    end
  end

  ebc_fft_twiddle_rom #(
      .StepBits(StepBits)
  ) u_rom (
      .index_i(rom_index_q),
      .cos_o  (rom_cos),
      .sin_o  (rom_sin)
  );

  always_ff @(posedge clk_i) begin
    cos_mag_q   <= swap_q ? rom_sin : rom_cos;
    sin_mag_q   <= swap_q ? rom_cos : rom_sin;
    quadrant2_q <= quadrant_q;
  end

  // Rotate the octant values into the quadrant
  always_ff @(posedge clk_i) begin
    unique case (quadrant2_q)
      2'd0: begin
        cos_q <= part_t'(cos_mag_q);
        sin_q <= part_t'(sin_mag_q);
      end
      2'd1: begin
        cos_q <= -part_t'(sin_mag_q);
        sin_q <= part_t'(cos_mag_q);
      end
      2'd2: begin
        cos_q <= -part_t'(cos_mag_q);
        sin_q <= -part_t'(sin_mag_q);
      end
      default: begin
        cos_q <= part_t'(sin_mag_q);
        sin_q <= -part_t'(cos_mag_q);
      end
    endcase
  end

  // Multiply by exp(-j angle)
  always_ff @(posedge clk_i) begin
    re_cos_q <= product_t'(lane_q[3].data.re * cos_q);
    im_sin_q <= product_t'(lane_q[3].data.im * sin_q);
    im_cos_q <= product_t'(lane_q[3].data.im * cos_q);
    re_sin_q <= product_t'(lane_q[3].data.re * sin_q);
  end

  always_ff @(posedge clk_i) begin
    sum_re_q <= sum_t'(re_cos_q) + sum_t'(im_sin_q);
    sum_im_q <= sum_t'(im_cos_q) - sum_t'(re_sin_q);
  end

  always_ff @(posedge clk_i) begin
    rounded_re_q <= rounded_t'((sum_re_q + (sum_t'(1) <<< (TwiddleShift - 1))) >>> TwiddleShift);
    rounded_im_q <= rounded_t'((sum_im_q + (sum_t'(1) <<< (TwiddleShift - 1))) >>> TwiddleShift);
  end

  // Saturate, or pass the sample for a unit twiddle
  assign last   = lane_q[Depth-1];
  assign sat_re = rounded_re_q > Limit || rounded_re_q < -Limit;
  assign sat_im = rounded_im_q > Limit || rounded_im_q < -Limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      flags_o <= '0;
      tag_o <= '0;
      enable_o <= 1'b0;
      log2n_o <= '0;
      scale_o <= '0;
    end else begin
      valid_o <= last.valid;
      if (last.valid) begin
        flags_o <= last.flags;
        flags_o.overflow <= last.flags.overflow || (!last.identity && (sat_re || sat_im));
        tag_o <= last.tag;
        enable_o <= last.enable;
        log2n_o <= last.log2n;
        scale_o <= last.scale;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (last.valid) begin
      if (last.identity) begin
        data_o <= last.data;
      end else begin
        data_o.re <= sat_re ? (rounded_re_q > 0 ? part_t'(Limit) : -part_t'(Limit)) : part_t'(rounded_re_q);
        data_o.im <= sat_im ? (rounded_im_q > 0 ? part_t'(Limit) : -part_t'(Limit)) : part_t'(rounded_im_q);
      end
    end
  end

  `EBC_ASSERT_INIT(stage_range_a, Stage >= 1 && Stage <= Log2NLimit - 2 && (Stage % 2) == 1)
  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)
  `EBC_ASSERT(rom_step_a, !lane_q[1].valid || (rom_index_q & StepMask) == '0, clk_i, rst_ni)

endmodule
