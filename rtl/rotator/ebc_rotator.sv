// Phase rotator

module ebc_rotator #(
    parameter int unsigned Stream = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  ebc_pkg::timebase_t   time_i,
    input  ebc_pkg::stream_sw_t  sw_i,
    input  ebc_pkg::model_step_t step_i,
    input  logic                 in_valid_i,
    input  ebc_pkg::smp16_t      in_i,
    output logic                 out_valid_o,
    output ebc_pkg::smp16_t      out_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned Stages = 8;
  localparam int unsigned SampleWidth = 16;
  localparam int unsigned AddressWidth = 12;
  localparam int unsigned TableAddressWidth = 10;
  localparam int unsigned TableWidth = 17;
  localparam int unsigned TrigWidth = 18;
  localparam int unsigned DitherBits = 20;
  localparam int unsigned ProductWidth = SampleWidth + TrigWidth;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam int unsigned RoundShift = 17;
  localparam int unsigned ShiftedWidth = SumWidth - RoundShift;
  localparam int unsigned CountMargin = 16;
  localparam int unsigned ReferenceLag = ResamplerLatency - CountMargin;
  localparam logic [31:0] LfsrSeed = 32'hACE1_0000 | 32'(Stream);

  typedef struct packed {
    logic pending;
    logic cur_enable;
    logic next_enable;
    logic cur_dither;
    logic next_dither;
  } switch_ctx_t;

  // Switch count relative to the newest count the input can carry
  typedef struct packed {
    logic        early;
    logic        passed;
    index_t      distance;
    switch_ctx_t sw;
  } count_ctx_t;

  typedef struct packed {
    index_t     index;
    smp_flags_t flags;
  } meta_t;

  logic signed [SumWidth-1:0] round_half;
  assign round_half = SumWidth'(1) <<< (RoundShift - 1);

  // Distance of the switch below the newest count, and the settings around it
  typedef struct packed {
    index_t      distance;
    switch_ctx_t sw;
  } window_t;

  // Offset the switch count by the lag, and by the lag plus the index range
  localparam count_t NearOffset = count_t'(ReferenceLag);
  localparam count_t FarOffset = count_t'(ReferenceLag) + (count_t'(1) << IndexWidth);

  logic        [32:0] near_low_q;
  logic        [32:0] far_low_q;
  logic        [31:0] at_high_q;
  count_t             count1_q;
  index_t             distance1_q;
  index_t             newest1_q;
  switch_ctx_t        sw1_q;
  count_t             near_q;
  count_t             far_q;
  count_t             count2_q;
  index_t             distance2_q;
  index_t             newest2_q;
  switch_ctx_t        sw2_q;
  index_t             newest3_q;
  index_t             newest_q;
  logic               near_valid_unused;
  logic               far_valid_unused;
  logic               far_payload_unused;
  logic               near_reached;
  logic               far_reached;
  window_t            window_out;
  count_ctx_t         ctx;
  switch_ctx_t        sw_now;
  window_t            window;

  assign sw_now = '{
          pending: sw_i.pending,
          cur_enable: sw_i.cur.enable,
          next_enable: sw_i.next.enable,
          cur_dither: sw_i.cur.dither,
          next_dither: sw_i.next.dither
      };

  // Add the offsets to the switch count, low half first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_low_q <= '0;
      far_low_q <= '0;
      at_high_q <= '0;
      count1_q <= '0;
      distance1_q <= '0;
      newest1_q <= '0;
      sw1_q <= '0;
      near_q <= '0;
      far_q <= '0;
      count2_q <= '0;
      distance2_q <= '0;
      newest2_q <= '0;
      sw2_q <= '0;
      newest3_q <= '0;
      newest_q <= '0;
    end else begin
      near_low_q <= {1'b0, sw_i.at[31:0]} + {1'b0, NearOffset[31:0]};
      far_low_q <= {1'b0, sw_i.at[31:0]} + {1'b0, FarOffset[31:0]};
      at_high_q <= sw_i.at[63:32];
      count1_q <= time_i.count;
      distance1_q <= time_i.count[IndexWidth-1:0] - sw_i.at[IndexWidth-1:0] - IndexWidth'(ReferenceLag);
      newest1_q <= time_i.count[IndexWidth-1:0] - IndexWidth'(ReferenceLag);
      sw1_q <= sw_now;

      near_q <= {at_high_q + 32'(near_low_q[32]), near_low_q[31:0]};
      far_q <= {at_high_q + 32'(far_low_q[32]), far_low_q[31:0]};
      count2_q <= count1_q;
      distance2_q <= distance1_q;
      newest2_q <= newest1_q;
      sw2_q <= sw1_q;

      newest3_q <= newest2_q;
      newest_q <= newest3_q;
    end
  end

  // Compare the time base with both offset switch counts
  assign window = '{distance: distance2_q, sw: sw2_q};

  ebc_count_cmp #(
      .PayloadWidth($bits(window_t))
  ) u_near_cmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (1'b1),
      .count_i   (count2_q),
      .pending_i (1'b1),
      .at_i      (near_q),
      .payload_i (window),
      .valid_o   (near_valid_unused),
      .use_next_o(near_reached),
      .payload_o (window_out)
  );

  ebc_count_cmp #(
      .PayloadWidth(1)
  ) u_far_cmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (1'b1),
      .count_i   (count2_q),
      .pending_i (1'b1),
      .at_i      (far_q),
      .payload_i (1'b0),
      .valid_o   (far_valid_unused),
      .use_next_o(far_reached),
      .payload_o (far_payload_unused)
  );

  // Before the near count every sample is ahead of the switch, past the far one none is
  assign ctx = '{
          early: !near_reached,
          passed: far_reached,
          distance: window_out.distance,
          sw: window_out.sw
      };

  // Stage 1: register the input and its distance below the newest count
  logic       [  Stages:1] valid_q;
  meta_t      [Stages-1:1] meta_q;
  cplx16_t    [       5:1] data_q;
  index_t                  back1_q;
  logic                    hit1_q;
  logic       [      31:0] step_phase1_q;
  logic       [      31:0] step_inc1_q;
  count_ctx_t              ctx1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[1] <= '{index: in_i.index, flags: in_i.flags};
    data_q[1] <= in_i.data;
    back1_q <= newest_q - in_i.index;
    hit1_q <= in_i.index == step_i.start[IndexWidth-1:0];
    step_phase1_q <= step_i.phase;
    step_inc1_q <= step_i.phase_inc;
    ctx1_q <= ctx;
    for (int stage = 2; stage < Stages; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
    for (int stage = 2; stage <= 5; stage++) begin
      data_q[stage] <= data_q[stage-1];
    end
  end

  // Stage 2: bank, phase accumulator and dither
  logic                  at_or_after;
  logic                  at_switch;
  logic                  starting;
  logic                  dither_on;
  logic                  enabled;
  logic [          31:0] theta;
  logic [          31:0] increment;
  logic [          31:0] lfsr_now;
  logic [          31:0] acc_q;
  logic [          31:0] inc_q;
  logic [          31:0] lfsr_q;
  logic [          31:0] theta2_q;
  logic [DitherBits-1:0] dither2_q;

  assign at_or_after = !ctx1_q.early && (ctx1_q.passed || (ctx1_q.distance >= back1_q));
  assign at_switch = !ctx1_q.early && !ctx1_q.passed && (ctx1_q.distance == back1_q);
  assign starting = ctx1_q.sw.pending && at_switch && !ctx1_q.sw.cur_enable &&
      ctx1_q.sw.next_enable;
  assign dither_on = (ctx1_q.sw.pending && at_or_after) ? ctx1_q.sw.next_dither :
      ctx1_q.sw.cur_dither;
  assign enabled = (ctx1_q.sw.pending && at_or_after) ? ctx1_q.sw.next_enable :
      ctx1_q.sw.cur_enable;
  assign theta = hit1_q ? step_phase1_q : acc_q;
  assign increment = hit1_q ? step_inc1_q : inc_q;
  assign lfsr_now = starting ? LfsrSeed : lfsr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      inc_q  <= '0;
      lfsr_q <= LfsrSeed;
    end else if (valid_q[1]) begin
      acc_q  <= theta + increment;
      inc_q  <= increment;
      lfsr_q <= {lfsr_now[30:0], lfsr_now[31] ^ lfsr_now[21] ^ lfsr_now[1] ^ lfsr_now[0]};
    end
  end

  always_ff @(posedge clk_i) begin
    theta2_q  <= theta;
    dither2_q <= dither_on ? lfsr_now[DitherBits-1:0] : '0;
  end

  // Stage 3: dithered table address
  logic [            31:0] dithered;
  logic [AddressWidth-1:0] address3_q;

  assign dithered = theta2_q + 32'(dither2_q);

  always_ff @(posedge clk_i) begin
    address3_q <= dithered[31:32-AddressWidth];
  end

  // Stage 4: quarter-wave lookups
  logic [TableAddressWidth-1:0] forward_address;
  logic [TableAddressWidth-1:0] mirror_address;
  logic [       TableWidth-1:0] forward_value;
  logic [       TableWidth-1:0] mirror_value;
  logic [       TableWidth-1:0] forward4_q;
  logic [       TableWidth-1:0] mirror4_q;
  logic [                  1:0] quadrant4_q;

  assign forward_address = address3_q[TableAddressWidth-1:0];
  assign mirror_address  = ~address3_q[TableAddressWidth-1:0];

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
    quadrant4_q <= address3_q[AddressWidth-1:TableAddressWidth];
  end

  // Stage 5: fold the quadrant into sine and cosine
  logic signed [TrigWidth-1:0] forward_pos;
  logic signed [TrigWidth-1:0] mirror_pos;
  logic signed [TrigWidth-1:0] sine5_q;
  logic signed [TrigWidth-1:0] cosine5_q;

  assign forward_pos = $signed({1'b0, forward4_q});
  assign mirror_pos  = $signed({1'b0, mirror4_q});

  always_ff @(posedge clk_i) begin
    unique case (quadrant4_q)
      2'd0: begin
        sine5_q   <= forward_pos;
        cosine5_q <= mirror_pos;
      end
      2'd1: begin
        sine5_q   <= mirror_pos;
        cosine5_q <= -forward_pos;
      end
      2'd2: begin
        sine5_q   <= -forward_pos;
        cosine5_q <= -mirror_pos;
      end
      default: begin
        sine5_q   <= -mirror_pos;
        cosine5_q <= forward_pos;
      end
    endcase
  end

  // Stage 6: four products
  logic signed [ProductWidth-1:0] re_cos6_q;
  logic signed [ProductWidth-1:0] im_sin6_q;
  logic signed [ProductWidth-1:0] re_sin6_q;
  logic signed [ProductWidth-1:0] im_cos6_q;

  always_ff @(posedge clk_i) begin
    re_cos6_q <= data_q[5].re * cosine5_q;
    im_sin6_q <= data_q[5].im * sine5_q;
    re_sin6_q <= data_q[5].re * sine5_q;
    im_cos6_q <= data_q[5].im * cosine5_q;
  end

  // Stage 7: sums, rounded half up
  logic signed [ShiftedWidth-1:0] re7_q;
  logic signed [ShiftedWidth-1:0] im7_q;

  always_ff @(posedge clk_i) begin
    re7_q <= ShiftedWidth'((SumWidth'(re_cos6_q) - SumWidth'(im_sin6_q) + round_half) >>> RoundShift);
    im7_q <= ShiftedWidth'((SumWidth'(re_sin6_q) + SumWidth'(im_cos6_q) + round_half) >>> RoundShift);
  end

  // Stage 8: saturate symmetrically
  function automatic logic signed [SampleWidth-1:0] saturate(logic signed [ShiftedWidth-1:0] value);
    logic over;
    logic under;
    over = !value[ShiftedWidth-1] && (value[ShiftedWidth-2:SampleWidth-1] != '0);
    under = value[ShiftedWidth-1] &&
        ((value[ShiftedWidth-2:SampleWidth-1] != '1) || (value[SampleWidth-2:0] == '0));
    if (over) begin
      return {1'b0, {(SampleWidth - 1) {1'b1}}};
    end
    if (under) begin
      return {1'b1, {(SampleWidth - 2) {1'b0}}, 1'b1};
    end
    return value[SampleWidth-1:0];
  endfunction

  smp16_t out_q;

  always_ff @(posedge clk_i) begin
    out_q.index   <= meta_q[Stages-1].index;
    out_q.flags   <= meta_q[Stages-1].flags;
    out_q.data.re <= saturate(re7_q);
    out_q.data.im <= saturate(im7_q);
  end

  assign out_valid_o = valid_q[Stages];
  assign out_o = out_q;

  // Only the count, the record phase and a few bank fields are used
  logic unused_inputs;
  assign unused_inputs = ^{
    time_i.locked,
    time_i.slot,
    sw_i,
    step_i,
    dithered[31-AddressWidth:0],
    near_valid_unused,
    far_valid_unused,
    far_payload_unused
  };

  `EBC_ASSERT_NEVER(record_missing_a,
                    valid_q[1] && enabled && (meta_q[1].index[ModelStepLog2-1:0] == '0) && !hit1_q,
                    clk_i, rst_ni)
  `EBC_ASSERT(switch_on_step_a, !sw_i.pending || (sw_i.at[ModelStepLog2-1:0] == '0), clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(valid_known_a, out_valid_o, clk_i, rst_ni)

endmodule
