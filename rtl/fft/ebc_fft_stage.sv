// FFT delay-feedback stage

module ebc_fft_stage #(
    parameter int unsigned Stage = 13
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  ebc_pkg::ecc_inject_t         inject_i,
    output logic                         init_done_o,
    output ebc_pkg::ecc_event_t          err_o,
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
  localparam int unsigned Span = 1 << SpanBit;
  localparam bit OddStage = (Stage % 2) == 1;
  localparam int unsigned PtrWidth = (SpanBit > 0) ? SpanBit : 1;

  typedef logic signed [FftWidth-1:0] part_t;
  typedef logic signed [FftWidth:0] wide_t;

  // One word of the delay line
  typedef struct packed {
    frame_flags_t flags;
    cplx18_t      data;
  } word_t;

  localparam int unsigned WordWidth = $bits(word_t);
  localparam bit UseRam = Span * WordWidth > 4096;

  typedef struct packed {
    logic        enable;
    log2n_t      log2n;
    logic [12:0] scale;
  } cfg_t;

  // One sample at the butterfly
  typedef struct packed {
    logic                valid;
    cfg_t                cfg;
    index_t              tag;
    logic [PtrWidth-1:0] ptr;
    word_t               word;
  } lane_t;

  localparam part_t Limit = part_t'((1 << (FftWidth - 1)) - 1);

  lane_t lane_in;
  lane_t lane;
  word_t held;
  word_t write_word;
  word_t out_word;
  cfg_t cfg_out;
  logic active;
  logic radix2;
  logic butterfly;
  logic rotate;
  logic scale;
  cplx18_t operand;
  part_t sum_re;
  part_t sum_im;
  part_t diff_re;
  part_t diff_im;
  logic sum_sat;
  logic diff_sat;
  logic [PtrWidth-1:0] ptr_q;

  // Scale, round half up and saturate one butterfly output
  function automatic part_t bf(wide_t value, logic shift, output logic saturated);
    wide_t rounded;
    rounded   = shift ? (value + wide_t'(1)) >>> 1 : value;
    saturated = rounded > wide_t'(Limit) || rounded < -wide_t'(Limit);
    if (rounded > wide_t'(Limit)) begin
      return Limit;
    end
    if (rounded < -wide_t'(Limit)) begin
      return -Limit;
    end
    return part_t'(rounded);
  endfunction

  // Count samples around the delay line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (valid_i) begin
      ptr_q <= ptr_q + 1'b1;
    end
  end

  always_comb begin
    lane_in.valid = valid_i;
    lane_in.cfg   = '{enable: enable_i, log2n: log2n_i, scale: scale_i};
    lane_in.tag   = tag_i;
    lane_in.ptr   = ptr_q;
    lane_in.word  = '{flags: flags_i, data: data_i};
  end

  if (UseRam) begin : gen_ram
    localparam int unsigned RamAddrWidth = $clog2(Span);

    lane_t lane1_q;
    lane_t lane2_q;
    logic ram_init_done;
    logic ram_rd_valid_unused;
    word_t ram_rdata;
    ecc_event_t ram_err;

    // Read ahead and meet the data two cycles later
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane1_q <= '0;
        lane2_q <= '0;
      end else begin
        lane1_q <= lane_in;
        lane2_q <= lane1_q;
      end
    end

    ebc_ram_1r1w #(
        .DataWidth(WordWidth),
        .Depth    (Span),
        .Group    (RamFftDelay)
    ) u_delay (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .inject_i   (inject_i),
        .init_done_o(ram_init_done),
        .wr_en_i    (lane2_q.valid && ram_init_done),
        .wr_addr_i  (RamAddrWidth'(lane.ptr)),
        .wr_data_i  (write_word),
        .rd_en_i    (valid_i && ram_init_done),
        .rd_addr_i  (RamAddrWidth'(ptr_q)),
        .rd_valid_o (ram_rd_valid_unused),
        .rd_data_o  (ram_rdata),
        .err_o      (ram_err)
    );

    assign lane = lane2_q;
    assign init_done_o = ram_init_done;
    assign err_o = ram_err;

    // Mark a word read with a double-bit error
    always_comb begin
      held = ram_rdata;
      held.flags.ecc = ram_rdata.flags.ecc || ram_err.ded;
    end
  end else begin : gen_flop
    word_t line_q[Span];

    // Shift the line on every sample
    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        for (int unsigned position = Span - 1; position > 0; position--) begin
          line_q[position] <= line_q[position-1];
        end
        line_q[0] <= write_word;
      end
    end

    logic unused_inject;
    logic unused_ptr;

    assign unused_inject = ^inject_i;
    assign unused_ptr = ^lane.ptr;
    assign lane = lane_in;
    assign held = line_q[Span-1];
    assign init_done_o = 1'b1;
    assign err_o = '0;
  end

  // Decide what this stage does for the sample
  assign active = 32'(Stage) + 32'(lane.cfg.log2n) >= Log2NLimit + 1;
  assign radix2 = lane.cfg.log2n[0] && 32'(Stage) + 32'(lane.cfg.log2n) == Log2NLimit + 1;
  assign butterfly = active && lane.tag[SpanBit];
  assign scale = lane.cfg.scale[Stage-1];

  if (OddStage && Stage > 1) begin : gen_rotate
    assign rotate = !radix2 && lane.tag[SpanBit] && lane.tag[SpanBit+1];
  end else begin : gen_no_rotate
    logic unused_radix2;

    assign unused_radix2 = radix2;
    assign rotate = 1'b0;
  end

  // Multiply the fourth quarter by -j
  always_comb begin
    operand = lane.word.data;
    if (rotate) begin
      operand.re = lane.word.data.im;
      operand.im = -lane.word.data.re;
    end
  end

  // Butterfly on the held word and the new sample
  always_comb begin
    logic sat_re;
    logic sat_im;
    sum_re   = bf(wide_t'(held.data.re) + wide_t'(operand.re), scale, sat_re);
    sum_im   = bf(wide_t'(held.data.im) + wide_t'(operand.im), scale, sat_im);
    sum_sat  = sat_re || sat_im;
    diff_re  = bf(wide_t'(held.data.re) - wide_t'(operand.re), scale, sat_re);
    diff_im  = bf(wide_t'(held.data.im) - wide_t'(operand.im), scale, sat_im);
    diff_sat = sat_re || sat_im;
  end

  // Pass the line through, or keep the difference and send the sum
  always_comb begin
    out_word   = held;
    write_word = lane.word;
    if (butterfly) begin
      out_word.data = '{im: sum_im, re: sum_re};
      out_word.flags = held.flags | lane.word.flags;
      out_word.flags.overflow = held.flags.overflow || lane.word.flags.overflow || sum_sat;
      write_word.data = '{im: diff_im, re: diff_re};
      write_word.flags = held.flags | lane.word.flags;
      write_word.flags.overflow = held.flags.overflow || lane.word.flags.overflow || diff_sat;
    end
  end

  // Settings of the word that leaves
  ebc_fft_cfg_delay #(
      .Width($bits(cfg_t)),
      .Delay(Span)
  ) u_cfg_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lane.valid),
      .cfg_i  (lane.cfg),
      .cfg_o  (cfg_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      tag_o <= '0;
      flags_o <= '0;
      enable_o <= 1'b0;
      log2n_o <= '0;
      scale_o <= '0;
    end else begin
      valid_o <= lane.valid;
      if (lane.valid) begin
        tag_o <= lane.tag - index_t'(Span);
        flags_o <= out_word.flags;
        enable_o <= cfg_out.enable;
        log2n_o <= cfg_out.log2n;
        scale_o <= cfg_out.scale;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane.valid) begin
      data_o <= out_word.data;
    end
  end

  `EBC_ASSERT_INIT(stage_range_a, Stage >= 1 && Stage <= Log2NLimit)
  `EBC_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)

  // Check samples of enabled frames only. A stopped stream carries the
  // power-up words of the unreset flop lines until they are flushed.
  `EBC_ASSERT(
      symmetric_input_a,
      !(valid_i && enable_i) || (data_i.re != -part_t'(1 << (FftWidth - 1)) && data_i.im != -part_t'(1 << (FftWidth - 1))),
      clk_i, rst_ni)

endmodule
