// Stream settings banks

module ebc_stream_bank #(
    parameter int unsigned MaxLog2N = 13
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                [ 8:2] offset_i,
    input  logic                       write_i,
    input  logic                [31:0] wdata_i,
    input  logic                       commit_i,
    input  ebc_pkg::timebase_t         time_i,
    output logic                       hit_o,
    output logic                       error_o,
    output logic                       ram_wait_o,
    output logic                [31:0] rdata_o,
    output logic                       busy_o,
    output logic                       active_bank_o,
    output ebc_pkg::stream_sw_t        sw_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam logic ActiveBank = 1'b0;
  localparam count_t FrameAlign = count_t'(1) << Log2NLimit;
  localparam count_t SwitchLead = count_t'(1024);
  localparam count_t DrainSamples = count_t'(8) << MaxLog2N;
  localparam count_t AlignMask = ~(FrameAlign - 1);
  localparam count_t AtOffset = SwitchLead + FrameAlign - 1;
  localparam count_t DoneOffset = AtOffset + DrainSamples;
  localparam logic [12:0] FftScaleReset = 13'h1fff;

  localparam logic [4:0] WordCtrl = 5'd0;
  localparam logic [4:0] WordEpoch = 5'd1;
  localparam logic [4:0] WordFftScale = 5'd2;
  localparam logic [4:0] WordDelayFirst = 5'd4;
  localparam logic [4:0] WordDelayLast = 5'd11;
  localparam logic [4:0] WordPhaseFirst = 5'd12;
  localparam logic [4:0] WordPhaseLast = 5'd19;

  stream_cfg_t       bank_q       [2];
  stream_cfg_t       active_cfg;
  stream_cfg_t       read_cfg;
  logic              cur_enable_q;
  logic              pending_q;
  count_t            at_q;
  count_t            done_q;
  logic              cmp_valid_q;
  logic              cmp_hi_gt_q;
  logic              cmp_hi_eq_q;
  logic              cmp_lo_ge_q;
  logic              drained;

  logic              in_bank;
  logic              bank_sel;
  logic        [4:0] word;
  logic              is_status;
  logic              is_ctrl;
  logic              is_delay;
  logic              is_phase;
  logic        [1:0] diff_index;
  logic              diff_high;
  logic              is_active;
  logic              busy;
  logic        [7:1] ctrl_fields;
  logic              unused_bits;
  logic              ctrl_same;
  logic              log2n_bad;
  logic              is_start;
  logic              is_stop;
  logic              do_switch;
  count_t            switch_at;
  count_t            switch_done;
  diff_t             diff_read;
  diff_t             diff_write;

  // Decode the offset
  assign in_bank = offset_i[8];
  assign bank_sel = offset_i[7];
  assign word = offset_i[6:2];
  assign is_status = !in_bank && offset_i[7:2] == '0;
  assign is_ctrl = in_bank && word == WordCtrl;
  assign is_delay = in_bank && word >= WordDelayFirst && word <= WordDelayLast;
  assign is_phase = in_bank && word >= WordPhaseFirst && word <= WordPhaseLast;
  assign diff_high = word[0];
  assign diff_index = is_phase ? 2'((word - WordPhaseFirst) >> 1) : 2'((word - WordDelayFirst) >> 1);
  assign is_active = in_bank && bank_sel == ActiveBank;

  always_comb begin
    hit_o = is_status || (in_bank && (word == WordCtrl || word == WordEpoch || word == WordFftScale
                                      || is_delay || is_phase));
  end

  // Stream state
  assign active_cfg = bank_q[ActiveBank];
  assign busy = active_cfg.enable || cur_enable_q || pending_q;
  assign busy_o = busy;
  assign active_bank_o = ActiveBank;

  // Read the selected word
  assign read_cfg = bank_q[bank_sel];
  assign diff_read = is_phase ? read_cfg.phase_diff[diff_index] : read_cfg.delay_diff[diff_index];

  always_comb begin
    rdata_o = '0;
    if (is_status) begin
      rdata_o[0] = cur_enable_q;
      rdata_o[1] = pending_q && active_cfg.enable;
      rdata_o[2] = pending_q && !active_cfg.enable;
      rdata_o[3] = ActiveBank;
    end else if (is_ctrl) begin
      rdata_o[7:0] = {
        read_cfg.model_load, read_cfg.dither, read_cfg.out_fmt, read_cfg.log2n, read_cfg.enable
      };
    end else if (in_bank && word == WordEpoch) begin
      rdata_o[15:0] = read_cfg.epoch;
    end else if (in_bank && word == WordFftScale) begin
      rdata_o[12:0] = read_cfg.fft_scale;
    end else if (is_delay || is_phase) begin
      rdata_o = diff_high ? 32'(diff_read[DiffWidth-1:32]) : diff_read[31:0];
    end
  end

  // Check a write against the bank rules
  assign ctrl_fields = {
    active_cfg.model_load, active_cfg.dither, active_cfg.out_fmt, active_cfg.log2n
  };
  assign ctrl_same = wdata_i[7:1] == ctrl_fields;
  assign log2n_bad = is_ctrl && wdata_i[4:1] != log2n_t'(MaxLog2N);
  assign is_start = is_ctrl && is_active && !busy && wdata_i[0];
  assign is_stop = is_ctrl && is_active && cur_enable_q && !pending_q && active_cfg.enable
                   && !wdata_i[0] && ctrl_same;

  always_comb begin
    error_o = 1'b0;
    if (write_i && hit_o && !is_status) begin
      if (log2n_bad) begin
        error_o = 1'b1;
      end else if (is_active && busy && !is_stop) begin
        error_o = 1'b1;
      end else if ((is_start || is_stop) && !time_i.locked) begin
        error_o = 1'b1;
      end
    end
  end

  assign ram_wait_o  = write_i && is_ctrl;
  assign unused_bits = time_i.slot ^ read_cfg.gain_bank;

  // Round T + 1,024 up to a frame of 8,192
  assign switch_at   = (time_i.count + AtOffset) & AlignMask;
  assign switch_done = (time_i.count + DoneOffset) & AlignMask;
  assign do_switch   = commit_i && write_i && (is_start || is_stop);

  // Write the selected word
  always_comb begin
    diff_write = is_phase ? bank_q[bank_sel].phase_diff[diff_index] : bank_q[bank_sel].delay_diff[diff_index];
    if (diff_high) begin
      diff_write[DiffWidth-1:32] = wdata_i[DiffWidth-33:0];
    end else begin
      diff_write[31:0] = wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < 2; b++) begin
        bank_q[b] <= '0;
        bank_q[b].log2n <= log2n_t'(MaxLog2N);
        bank_q[b].fft_scale <= FftScaleReset;
      end
    end else if (commit_i && write_i) begin
      if (is_ctrl) begin
        bank_q[bank_sel].enable <= wdata_i[0];
        bank_q[bank_sel].log2n <= wdata_i[4:1];
        bank_q[bank_sel].out_fmt <= out_fmt_e'(wdata_i[5]);
        bank_q[bank_sel].dither <= wdata_i[6];
        bank_q[bank_sel].model_load <= wdata_i[7];
      end
      if (in_bank && word == WordEpoch) begin
        bank_q[bank_sel].epoch <= wdata_i[15:0];
      end
      if (in_bank && word == WordFftScale) begin
        bank_q[bank_sel].fft_scale <= wdata_i[12:0];
      end
      if (is_delay) begin
        bank_q[bank_sel].delay_diff[diff_index] <= diff_write;
      end
      if (is_phase) begin
        bank_q[bank_sel].phase_diff[diff_index] <= diff_write;
      end
    end
  end

  // Compare T with the drain count over two stages
  // The compare still holds the old drain count in the first cycle after an arm, so it is ignored there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      cmp_hi_gt_q <= 1'b0;
      cmp_hi_eq_q <= 1'b0;
      cmp_lo_ge_q <= 1'b0;
    end else begin
      cmp_valid_q <= pending_q;
      cmp_hi_gt_q <= time_i.count[63:32] > done_q[63:32];
      cmp_hi_eq_q <= time_i.count[63:32] == done_q[63:32];
      cmp_lo_ge_q <= time_i.count[31:0] >= done_q[31:0];
    end
  end

  assign drained = cmp_valid_q && (cmp_hi_gt_q || (cmp_hi_eq_q && cmp_lo_ge_q));

  // Arm a start or stop, and land it once drained
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_enable_q <= 1'b0;
      pending_q <= 1'b0;
      at_q <= '0;
      done_q <= '0;
    end else if (do_switch) begin
      pending_q <= 1'b1;
      at_q <= switch_at;
      done_q <= switch_done;
    end else if (pending_q && drained) begin
      pending_q <= 1'b0;
      cur_enable_q <= active_cfg.enable;
    end
  end

  // Drive the active and next settings
  always_comb begin
    sw_o.pending = pending_q;
    sw_o.at = at_q;
    sw_o.next = active_cfg;
    sw_o.next.gain_bank = ActiveBank;
    sw_o.cur = sw_o.next;
    sw_o.cur.enable = cur_enable_q;
  end

  `EBC_ASSERT(AtAligned, pending_q |-> at_q[Log2NLimit-1:0] == '0, clk_i, rst_ni)
  `EBC_ASSERT(DoneAfterAt, pending_q |-> done_q == at_q + DrainSamples, clk_i, rst_ni)
  `EBC_ASSERT(EnableSettled, !pending_q |-> cur_enable_q == active_cfg.enable, clk_i, rst_ni)
  `EBC_ASSERT(PendingFlipsEnable, pending_q |-> cur_enable_q != active_cfg.enable, clk_i, rst_ni)
  `EBC_ASSERT(SwitchOnlyIdle, do_switch |-> !pending_q, clk_i, rst_ni)
  `EBC_ASSERT(ActiveLength, active_cfg.log2n == log2n_t'(MaxLog2N), clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(SwKnown, sw_o, clk_i, rst_ni)

endmodule
