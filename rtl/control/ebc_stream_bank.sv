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
    input  logic                        commit_i,
    input  logic                        active_i,
    input  logic                        armed_i,
    input  logic                        draining_i,
    input  logic                        locked_i,
    input  logic                        release_i,
    input  ebc_pkg::count_t             at_i,
    output logic                        hit_o,
    output logic                        error_o,
    output logic                 [31:0] rdata_o,
    output ebc_pkg::stream_cfg_t        active_cfg_o,
    output ebc_pkg::stream_cfg_t        shadow_cfg_o,
    output ebc_pkg::stream_sw_t         sw_o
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

  stream_cfg_t       bank_q     [2];
  stream_cfg_t       active_cfg;
  stream_cfg_t       shadow_cfg;
  stream_cfg_t       read_cfg;
  stream_cfg_t       copy_cfg;

  logic              in_bank;
  logic              bank_sel;
  logic        [4:0] word;
  logic              is_status;
  logic              is_ctrl;
  logic              is_spec;
  logic              is_delay;
  logic              is_phase;
  logic        [1:0] diff_index;
  logic              diff_high;
  logic              to_active;
  logic              log2n_bad;
  logic              do_write;
  diff_t             diff_read;
  diff_t             diff_write;

  // Decode the offset
  assign in_bank = offset_i[8];
  assign bank_sel = offset_i[7];
  assign word = offset_i[6:2];
  assign is_status = !in_bank && offset_i[7:2] == '0;
  assign is_ctrl = in_bank && word == WordCtrl;
  assign is_spec = SpectrometerEnable && in_bank && word == WordSpecCfg;
  assign is_delay = in_bank && word >= WordDelayFirst && word <= WordDelayLast;
  assign is_phase = in_bank && word >= WordPhaseFirst && word <= WordPhaseLast;
  assign diff_high = word[0];
  assign diff_index = is_phase ? 2'((word - WordPhaseFirst) >> 1) : 2'((word - WordDelayFirst) >> 1);
  assign to_active = in_bank && bank_sel == active_i;

  assign hit_o = is_status || (in_bank && (word == WordCtrl || word == WordEpoch ||
                                           word == WordFftScale || is_spec || is_delay ||
                                           is_phase));

  // Select the active and shadow banks
  assign active_cfg = bank_q[active_i];
  assign shadow_cfg = bank_q[!active_i];
  assign active_cfg_o = active_cfg;
  assign shadow_cfg_o = shadow_cfg;

  // Read the selected word
  assign read_cfg = bank_q[bank_sel];
  assign diff_read = is_phase ? read_cfg.phase_diff[diff_index] : read_cfg.delay_diff[diff_index];

  always_comb begin
    rdata_o = '0;
    if (is_status) begin
      rdata_o[0] = active_cfg.enable;
      rdata_o[1] = armed_i && shadow_cfg.enable && !active_cfg.enable;
      rdata_o[2] = armed_i && !shadow_cfg.enable && active_cfg.enable;
      rdata_o[3] = active_i;
      rdata_o[4] = armed_i && !draining_i;
      rdata_o[5] = draining_i;
    end else if (is_ctrl) begin
      rdata_o[8:0] = {
        read_cfg.gain_bank,
        read_cfg.model_load,
        read_cfg.dither,
        read_cfg.out_fmt,
        read_cfg.log2n,
        read_cfg.enable
      };
    end else if (in_bank && word == WordEpoch) begin
      rdata_o[15:0] = read_cfg.epoch;
    end else if (in_bank && word == WordFftScale) begin
      rdata_o[12:0] = read_cfg.fft_scale;
    end else if (is_spec) begin
      rdata_o[16:0] = {read_cfg.spec_enable, read_cfg.spec_frames};
    end else if (is_delay || is_phase) begin
      rdata_o = diff_high ? 32'(diff_read[DiffWidth-1:32]) : diff_read[31:0];
    end
  end

  // Refuse the active bank, a locked shadow and a length out of range
  assign log2n_bad = is_ctrl && (wdata_i[4:1] < log2n_t'(Log2NMin) || wdata_i[4:1] > log2n_t'(MaxLog2N));

  always_comb begin
    error_o = 1'b0;
    if (write_i && hit_o && in_bank) begin
      error_o = to_active || locked_i || log2n_bad;
    end
  end

  assign do_write = commit_i && write_i && in_bank;

  // Merge the written half of a difference
  always_comb begin
    diff_write = is_phase ? bank_q[bank_sel].phase_diff[diff_index] : bank_q[bank_sel].delay_diff[diff_index];
    if (diff_high) begin
      diff_write[DiffWidth-1:32] = wdata_i[DiffWidth-33:0];
    end else begin
      diff_write[31:0] = wdata_i;
    end
  end

  // Copy the new active bank into the released one, without the model load
  always_comb begin
    copy_cfg = shadow_cfg;
    copy_cfg.model_load = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < 2; b++) begin
        bank_q[b] <= '0;
        bank_q[b].log2n <= log2n_t'(MaxLog2N);
        bank_q[b].fft_scale <= FftScaleReset;
      end
    end else if (release_i) begin
      bank_q[active_i] <= copy_cfg;
    end else if (do_write) begin
      if (is_ctrl) begin
        bank_q[bank_sel].enable <= wdata_i[0];
        bank_q[bank_sel].log2n <= wdata_i[4:1];
        bank_q[bank_sel].out_fmt <= out_fmt_e'(wdata_i[5]);
        bank_q[bank_sel].dither <= wdata_i[6];
        bank_q[bank_sel].model_load <= wdata_i[7];
        bank_q[bank_sel].gain_bank <= wdata_i[8];
      end
      if (word == WordEpoch) begin
        bank_q[bank_sel].epoch <= wdata_i[15:0];
      end
      if (word == WordFftScale) begin
        bank_q[bank_sel].fft_scale <= wdata_i[12:0];
      end
      if (is_spec) begin
        bank_q[bank_sel].spec_enable <= wdata_i[16];
        bank_q[bank_sel].spec_frames <= wdata_i[15:0];
      end
      if (is_delay) begin
        bank_q[bank_sel].delay_diff[diff_index] <= diff_write;
      end
      if (is_phase) begin
        bank_q[bank_sel].phase_diff[diff_index] <= diff_write;
      end
    end
  end

  // Drive the active and next settings
  assign sw_o.pending = armed_i;
  assign sw_o.at = at_i;
  assign sw_o.cur = active_cfg;
  assign sw_o.next = shadow_cfg;

  `EBC_ASSERT(WriteOnlyShadow, do_write |-> bank_sel != active_i && !locked_i, clk_i, rst_ni)
  `EBC_ASSERT(ReleaseNotWrite, release_i |-> !do_write, clk_i, rst_ni)
  `EBC_ASSERT(ReleaseWhileArmed, release_i |-> armed_i && draining_i, clk_i, rst_ni)
  `EBC_ASSERT(LengthInRange,
              active_cfg.log2n >= log2n_t'(Log2NMin) && active_cfg.log2n <= log2n_t'(MaxLog2N),
              clk_i, rst_ni)
  `EBC_ASSERT(ArmOnChunk, armed_i |-> at_i[8:0] == '0, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(SwKnown, sw_o, clk_i, rst_ni)

endmodule
