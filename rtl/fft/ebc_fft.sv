// Run-time-length FFT

module ebc_fft #(
    parameter int unsigned Stream   = 0,
    parameter int unsigned MaxLog2N = 13
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ebc_pkg::timebase_t         time_i,
    input  ebc_pkg::stream_sw_t        sw_i,
    input  logic                       in_valid_i,
    input  ebc_pkg::smp18_t            in_i,
    input  ebc_pkg::ecc_inject_t       inject_i,
    output logic                       init_done_o,
    output ebc_pkg::ecc_event_t  [1:0] ecc_o,
    output logic                       out_valid_o,
    output ebc_pkg::bin18_t            out_o,
    output logic                       overflow_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned FirstStage = Log2NLimit + 1 - MaxLog2N;
  localparam int unsigned Links = MaxLog2N + 1;

  logic                              cfg_valid;
  smp18_t                            cfg_smp;
  logic                              cfg_enable;
  log2n_t                            cfg_log2n;
  logic         [        12:0]       cfg_scale;
  logic                              sel_valid_q;
  smp18_t                            sel_smp_q;
  logic                              sel_enable_q;
  log2n_t                            sel_log2n_q;
  logic         [        12:0]       sel_scale_q;
  index_t                            len_mask;
  logic         [   Links-1:0]       link_valid;
  cplx18_t      [   Links-1:0]       link_data;
  frame_flags_t [   Links-1:0]       link_flags;
  index_t       [   Links-1:0]       link_tag;
  logic         [   Links-1:0]       link_enable;
  log2n_t       [   Links-1:0]       link_log2n;
  logic         [   Links-1:0][12:0] link_scale;
  logic         [MaxLog2N-1:0]       stage_init_done;
  ecc_event_t   [MaxLog2N-1:0]       stage_err;
  logic                              reorder_init_done;
  ecc_event_t                        reorder_err;
  logic                              init_done_q;
  logic                              unused_link;

  // Pick the settings bank for each sample
  ebc_chan_cfg #(
      .PayloadWidth($bits(smp18_t))
  ) u_cfg (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .time_i   (time_i),
      .sw_i     (sw_i),
      .valid_i  (in_valid_i),
      .index_i  (in_i.index),
      .payload_i(in_i),
      .valid_o  (cfg_valid),
      .payload_o(cfg_smp),
      .enable_o (cfg_enable),
      .log2n_o  (cfg_log2n),
      .scale_o  (cfg_scale)
  );

  // Register the chosen bank, the last stage of the select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q  <= 1'b0;
      sel_enable_q <= 1'b0;
      sel_log2n_q  <= '0;
      sel_scale_q  <= '0;
    end else begin
      sel_valid_q <= cfg_valid;
      if (cfg_valid) begin
        sel_enable_q <= cfg_enable;
        sel_log2n_q  <= cfg_log2n;
        sel_scale_q  <= cfg_scale;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_valid) begin
      sel_smp_q <= cfg_smp;
    end
  end

  // Frame flags arrive on the last sample and ride with it through the stages
  assign len_mask = index_t'((32'd1 << sel_log2n_q) - 32'd1);
  assign link_valid[0] = sel_valid_q;
  assign link_data[0] = sel_smp_q.data;
  assign link_flags[0] = ((sel_smp_q.index & len_mask) == len_mask) ? sel_smp_q.flags : '0;
  assign link_tag[0] = sel_smp_q.index;
  assign link_enable[0] = sel_enable_q;
  assign link_log2n[0] = sel_log2n_q;
  assign link_scale[0] = sel_scale_q;

  // Delay-feedback stages, each odd one up to stage 11 followed by a twiddle
  for (genvar link = 0; link < MaxLog2N; link++) begin : gen_stage
    localparam int unsigned Stage = FirstStage + link;

    logic                stage_valid;
    cplx18_t             stage_data;
    frame_flags_t        stage_flags;
    index_t              stage_tag;
    logic                stage_enable;
    log2n_t              stage_log2n;
    logic         [12:0] stage_scale;

    ebc_fft_stage #(
        .Stage(Stage)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .inject_i   (inject_i),
        .init_done_o(stage_init_done[link]),
        .err_o      (stage_err[link]),
        .valid_i    (link_valid[link]),
        .data_i     (link_data[link]),
        .flags_i    (link_flags[link]),
        .tag_i      (link_tag[link]),
        .enable_i   (link_enable[link]),
        .log2n_i    (link_log2n[link]),
        .scale_i    (link_scale[link]),
        .valid_o    (stage_valid),
        .data_o     (stage_data),
        .flags_o    (stage_flags),
        .tag_o      (stage_tag),
        .enable_o   (stage_enable),
        .log2n_o    (stage_log2n),
        .scale_o    (stage_scale)
    );

    if ((Stage % 2) == 1 && Stage <= Log2NLimit - 2) begin : gen_twiddle
      ebc_fft_twiddle #(
          .Stage(Stage)
      ) u_twiddle (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .valid_i (stage_valid),
          .data_i  (stage_data),
          .flags_i (stage_flags),
          .tag_i   (stage_tag),
          .enable_i(stage_enable),
          .log2n_i (stage_log2n),
          .scale_i (stage_scale),
          .valid_o (link_valid[link+1]),
          .data_o  (link_data[link+1]),
          .flags_o (link_flags[link+1]),
          .tag_o   (link_tag[link+1]),
          .enable_o(link_enable[link+1]),
          .log2n_o (link_log2n[link+1]),
          .scale_o (link_scale[link+1])
      );
    end else begin : gen_direct
      assign link_valid[link+1] = stage_valid;
      assign link_data[link+1] = stage_data;
      assign link_flags[link+1] = stage_flags;
      assign link_tag[link+1] = stage_tag;
      assign link_enable[link+1] = stage_enable;
      assign link_log2n[link+1] = stage_log2n;
      assign link_scale[link+1] = stage_scale;
    end
  end

  assign unused_link = ^link_scale[MaxLog2N];

  // Natural order in, kept channels out
  ebc_fft_reorder #(
      .MaxLog2N(MaxLog2N)
  ) u_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inject_i   (inject_i),
      .init_done_o(reorder_init_done),
      .err_o      (reorder_err),
      .valid_i    (link_valid[MaxLog2N]),
      .data_i     (link_data[MaxLog2N]),
      .flags_i    (link_flags[MaxLog2N]),
      .tag_i      (link_tag[MaxLog2N]),
      .enable_i   (link_enable[MaxLog2N]),
      .log2n_i    (link_log2n[MaxLog2N]),
      .locked_i   (time_i.locked),
      .out_valid_o(out_valid_o),
      .out_o      (out_o),
      .overflow_o (overflow_o)
  );

  // Report delay-line errors with the stage in the upper address bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_o <= '0;
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &stage_init_done && reorder_init_done;
      ecc_o[0] <= '0;
      for (int link = MaxLog2N - 1; link >= 0; link--) begin
        if (stage_err[link].sec || stage_err[link].ded) begin
          ecc_o[0].sec  <= stage_err[link].sec;
          ecc_o[0].ded  <= stage_err[link].ded;
          ecc_o[0].addr <= 20'(stage_err[link].addr) | (20'(FirstStage + link) << 16);
        end
      end
      ecc_o[1] <= reorder_err;
    end
  end

  assign init_done_o = init_done_q;

  `EBC_ASSERT_INIT(max_log2n_range_a, MaxLog2N >= Log2NMin && MaxLog2N <= Log2NLimit)
  `EBC_ASSERT_INIT(stream_range_a, Stream < MaxStreams)
  `EBC_ASSERT_KNOWN(in_valid_known_a, in_valid_i, clk_i, rst_ni)
  `EBC_ASSERT(
      log2n_build_a,
      !(sel_valid_q && sel_enable_q) || (sel_log2n_q >= log2n_t'(Log2NMin) && sel_log2n_q <= log2n_t'(MaxLog2N)),
      clk_i, rst_ni)

endmodule
