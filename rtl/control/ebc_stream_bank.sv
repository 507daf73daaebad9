// Stream settings banks

module ebc_stream_bank #(
    parameter int unsigned MaxLog2N           = 13,
    parameter bit          SpectrometerEnable = 1'b1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                 [ 8:2] offset_i,
    input  logic                        select_i,
    input  logic                        write_i,
    input  logic                 [31:0] wdata_i,
    input  logic                        commit_i,
    input  logic                        active_i,
    input  logic                        armed_i,
    input  logic                        draining_i,
    input  logic                        release_i,
    output logic                 [31:0] rdata_o,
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

  stream_cfg_t        cur_q;
  stream_cfg_t        next_q;
  stream_cfg_t        read_cfg;
  logic        [31:0] rdata_d;
  logic        [31:0] rdata_q;

  logic               in_bank;
  logic               bank_sel;
  logic        [ 4:0] word;
  logic               is_status;
  logic               is_delay;
  logic               is_phase;
  logic        [ 1:0] diff_index;
  logic               diff_high;
  logic               do_write;
  diff_t              diff_read;

  // Decode the offset
  assign in_bank = offset_i[8];
  assign bank_sel = offset_i[7];
  assign word = offset_i[6:2];
  assign is_status = !in_bank && offset_i[7:2] == '0;
  assign is_delay = in_bank && word >= WordDelayFirst && word <= WordDelayLast;
  assign is_phase = in_bank && word >= WordPhaseFirst && word <= WordPhaseLast;
  assign diff_high = word[0];
  assign diff_index = is_phase ? 2'((word - WordPhaseFirst) >> 1) : 2'((word - WordDelayFirst) >> 1);

  // Read the addressed bank word into the read register
  assign read_cfg = (bank_sel == active_i) ? cur_q : next_q;
  assign diff_read = is_phase ? read_cfg.phase_diff[diff_index] : read_cfg.delay_diff[diff_index];

  always_comb begin
    rdata_d = '0;
    if (is_status) begin
      rdata_d[0] = cur_q.enable;
      rdata_d[1] = armed_i && next_q.enable && !cur_q.enable;
      rdata_d[2] = armed_i && !next_q.enable && cur_q.enable;
      rdata_d[3] = active_i;
      rdata_d[4] = armed_i && !draining_i;
      rdata_d[5] = draining_i;
    end else if (in_bank && word == WordCtrl) begin
      rdata_d[8:0] = {
        read_cfg.gain_bank,
        read_cfg.model_load,
        read_cfg.dither,
        read_cfg.out_fmt,
        read_cfg.log2n,
        read_cfg.enable
      };
    end else if (in_bank && word == WordEpoch) begin
      rdata_d[15:0] = read_cfg.epoch;
    end else if (in_bank && word == WordFftScale) begin
      rdata_d[12:0] = read_cfg.fft_scale;
    end else if (SpectrometerEnable && in_bank && word == WordSpecCfg) begin
      rdata_d[16:0] = {read_cfg.spec_enable, read_cfg.spec_frames};
    end else if (is_delay || is_phase) begin
      rdata_d = diff_high ? 32'(diff_read[DiffWidth-1:32]) : diff_read[31:0];
    end
  end

  // The word is taken in every cycle, so it holds the commit cycle's value when PREADY rises
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else begin
      rdata_q <= select_i ? rdata_d : '0;
    end
  end

  // Land the shadow on release and keep it as the copy, without the model load
  assign do_write = commit_i && write_i && in_bank;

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

  assign rdata_o = rdata_q;
  assign cur_o   = cur_q;
  assign next_o  = next_q;

  `EBC_ASSERT(WriteOnlyShadow, do_write |-> bank_sel != active_i, clk_i, rst_ni)
  `EBC_ASSERT(ReleaseNotWrite, release_i |-> !do_write, clk_i, rst_ni)
  `EBC_ASSERT(ReleaseWhileArmed, release_i |-> armed_i && draining_i, clk_i, rst_ni)
  `EBC_ASSERT(LengthInRange, cur_q.log2n >= log2n_t'(Log2NMin) && cur_q.log2n <= log2n_t'(MaxLog2N),
              clk_i, rst_ni)
  `EBC_ASSERT(CopyAfterRelease, $past(release_i) |-> cur_q == next_q || $past(next_q.model_load),
              clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(CurKnown, cur_q, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(NextKnown, next_q, clk_i, rst_ni)

endmodule
