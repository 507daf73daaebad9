// Stream settings banks

module ebc_stream_bank #(
    parameter int unsigned MaxLog2N           = 13,
    parameter bit          SpectrometerEnable = 1'b1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                 [ 8:2] offset_i,
    input  logic                        write_i,
    input  logic                 [31:0] wdata_i,
    input  logic                        active_i,
    input  logic                        locked_i,
    input  logic                        armed_i,
    input  logic                        draining_i,
    input  logic                        release_i,
    output logic                 [31:0] cur_rdata_o,
    output logic                 [31:0] next_rdata_o,
    output ebc_pkg::stream_cfg_t        cur_o,
    output ebc_pkg::stream_cfg_t        next_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam logic [12:0] FftScaleReset = 13'h1fff;

  localparam logic [4:0] WordCtrl = 5'd0;
  localparam logic [4:0] WordEpoch = 5'd1;
  localparam logic [4:0] WordFftScale = 5'd2;
  localparam logic [4:0] WordSpecCfg = 5'd3;
  localparam logic [4:0] WordDelayFirst = 5'd4;
  localparam logic [4:0] WordDelayLast = 5'd11;
  localparam logic [4:0] WordPhaseFirst = 5'd12;
  localparam logic [4:0] WordPhaseLast = 5'd19;

  stream_cfg_t       cur_q;
  stream_cfg_t       next_q;
  logic        [8:2] offset_q;

  logic              in_bank;
  logic              bank_sel;
  logic        [4:0] word;
  logic              is_delay;
  logic              is_phase;
  logic        [1:0] diff_index;
  logic              diff_high;
  logic              do_write;

  // Hold the bus address, which is stable from the setup phase to PREADY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else begin
      offset_q <= offset_i;
    end
  end

  // Decode the offset
  assign in_bank = offset_q[8];
  assign bank_sel = offset_q[7];
  assign word = offset_q[6:2];
  assign is_delay = in_bank && word >= WordDelayFirst && word <= WordDelayLast;
  assign is_phase = in_bank && word >= WordPhaseFirst && word <= WordPhaseLast;
  assign diff_high = word[0];
  assign diff_index = is_phase ? 2'((word - WordPhaseFirst) >> 1) : 2'((word - WordDelayFirst) >> 1);

  // Read the addressed word of one register
  function automatic logic [31:0] read_word(stream_cfg_t cfg);
    logic  [31:0] rdata;
    diff_t        diff;
    rdata = '0;
    diff  = is_phase ? cfg.phase_diff[diff_index] : cfg.delay_diff[diff_index];
    if (in_bank && word == WordCtrl) begin
      rdata[8:0] = {cfg.gain_bank, cfg.model_load, cfg.dither, cfg.out_fmt, cfg.log2n, cfg.enable};
    end else if (in_bank && word == WordEpoch) begin
      rdata[15:0] = cfg.epoch;
    end else if (in_bank && word == WordFftScale) begin
      rdata[12:0] = cfg.fft_scale;
    end else if (SpectrometerEnable && in_bank && word == WordSpecCfg) begin
      rdata[16:0] = {cfg.spec_enable, cfg.spec_frames};
    end else if (is_delay || is_phase) begin
      rdata = diff_high ? 32'(diff[DiffWidth-1:32]) : diff[31:0];
    end
    return rdata;
  endfunction

  // Drive both words from flops, ebc_control maps the bank address to one of them
  assign cur_rdata_o = read_word(cur_q);
  assign next_rdata_o = read_word(next_q);

  // Write the shadow unless it is the active bank or locked
  assign do_write = write_i && in_bank && bank_sel != active_i && !locked_i;

  // Land the shadow on release and keep it as the copy, without the model load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
      cur_q.log2n <= log2n_t'(MaxLog2N);
      cur_q.fft_scale <= FftScaleReset;
    end else if (release_i) begin
      cur_q <= next_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      next_q.log2n <= log2n_t'(MaxLog2N);
      next_q.fft_scale <= FftScaleReset;
    end else if (release_i) begin
      next_q.model_load <= 1'b0;
    end else if (do_write) begin
      if (word == WordCtrl) begin
        next_q.enable <= wdata_i[0];
        next_q.log2n <= wdata_i[4:1];
        next_q.out_fmt <= out_fmt_e'(wdata_i[5]);
        next_q.dither <= wdata_i[6];
        next_q.model_load <= wdata_i[7];
        next_q.gain_bank <= wdata_i[8];
      end
      if (word == WordEpoch) begin
        next_q.epoch <= wdata_i[15:0];
      end
      if (word == WordFftScale) begin
        next_q.fft_scale <= wdata_i[12:0];
      end
      if (SpectrometerEnable && word == WordSpecCfg) begin
        next_q.spec_enable <= wdata_i[16];
        next_q.spec_frames <= wdata_i[15:0];
      end
      if (is_delay && diff_high) begin
        next_q.delay_diff[diff_index][DiffWidth-1:32] <= wdata_i[DiffWidth-33:0];
      end
      if (is_delay && !diff_high) begin
        next_q.delay_diff[diff_index][31:0] <= wdata_i;
      end
      if (is_phase && diff_high) begin
        next_q.phase_diff[diff_index][DiffWidth-1:32] <= wdata_i[DiffWidth-33:0];
      end
      if (is_phase && !diff_high) begin
        next_q.phase_diff[diff_index][31:0] <= wdata_i;
      end
    end
  end

  assign cur_o  = cur_q;
  assign next_o = next_q;

  `EBC_ASSERT(ReleaseNotWrite, release_i |-> !do_write, clk_i, rst_ni)
  `EBC_ASSERT(ReleaseWhileArmed, release_i |-> armed_i && draining_i, clk_i, rst_ni)
  `EBC_ASSERT(LengthInRange, cur_q.log2n >= log2n_t'(Log2NMin) && cur_q.log2n <= log2n_t'(MaxLog2N),
              clk_i, rst_ni)
  `EBC_ASSERT(CopyAfterRelease, $past(release_i) |-> cur_q == next_q || $past(next_q.model_load),
              clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(CurKnown, cur_q, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(NextKnown, next_q, clk_i, rst_ni)

endmodule
