// Beam settings banks

module ebc_beam_bank #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned MaxLog2N   = 13,
    parameter int unsigned SkewRows   = 1024
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic              [ 7:2] offset_i,
    input  logic                     write_i,
    input  logic              [31:0] wdata_i,
    input  logic                     commit_i,
    input  logic                     active_i,
    input  logic                     armed_i,
    input  logic                     draining_i,
    input  logic                     locked_i,
    input  logic                     release_i,
    input  ebc_pkg::count_t          at_i,
    output logic                     hit_o,
    output logic                     error_o,
    output logic              [31:0] rdata_o,
    output ebc_pkg::beam_sw_t        sw_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned DelayLimit = ring_delay_limit(MaxLog2N, SkewRows);
  localparam int unsigned DeadlineReset = (DelayLimit < DeadlineDefault) ? DelayLimit : DeadlineDefault;

  // Last settings read of the unit before an arm's count, and the release
  localparam longint unsigned LastRead = 2 * (longint'(1) << MaxLog2N) +
      longint'(RingReadyMargin) - longint'(ChunkSamples) + longint'(DelayLimit) +
      longint'(RingWaitSamples);
  localparam longint unsigned Release = ReleaseLengths * (longint'(1) << MaxLog2N);

  localparam logic [4:0] WordCtrl = 5'd0;
  localparam logic [4:0] WordEpoch = 5'd1;
  localparam logic [4:0] WordLaunch = 5'd2;
  localparam logic [4:0] WordDeadline = 5'd3;
  localparam logic [4:0] WordPhaseFirst = 5'd4;
  localparam logic [4:0] WordPhaseLast = 5'd11;

  beam_cfg_t       bank_q          [2];
  beam_cfg_t       read_cfg;
  logic            bank_sel;
  logic      [4:0] word;
  logic            is_phase;
  logic      [1:0] phase_stream;
  logic            is_phase_value;
  logic            delay_bad;
  logic            do_write;
  logic            unused_draining;

  // Decode the offset
  assign bank_sel = offset_i[7];
  assign word = offset_i[6:2];
  assign phase_stream = 2'((word - WordPhaseFirst) >> 1);
  assign is_phase = word >= WordPhaseFirst && word <= WordPhaseLast && 32'(phase_stream) < NumStreams;
  assign is_phase_value = word[0];
  assign hit_o = word <= WordDeadline || is_phase;

  // Read the selected word
  assign read_cfg = bank_q[bank_sel];

  always_comb begin
    rdata_o = '0;
    unique case (word)
      WordCtrl: rdata_o[3:0] = {read_cfg.out_fmt, read_cfg.dir, read_cfg.role};
      WordEpoch: rdata_o[15:0] = read_cfg.epoch;
      WordLaunch: rdata_o[15:0] = read_cfg.launch_delay;
      WordDeadline: rdata_o[15:0] = read_cfg.deadline;
      default: begin
        if (is_phase) begin
          rdata_o = is_phase_value ? read_cfg.phase[phase_stream] : read_cfg.phase_step[phase_stream];
        end
      end
    endcase
  end

  // Refuse the active bank, a locked shadow and a delay above the limit
  assign delay_bad = (word == WordDeadline || word == WordLaunch) &&
      32'(wdata_i[15:0]) > DelayLimit;
  assign error_o = write_i && hit_o && (bank_sel == active_i || locked_i || delay_bad);
  assign do_write = commit_i && write_i;

  // Copy the new active bank into the released one, or write the shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q[0] <= '0;
      bank_q[1] <= '0;
      bank_q[0].deadline <= 16'(DeadlineReset);
      bank_q[1].deadline <= 16'(DeadlineReset);
    end else if (release_i) begin
      bank_q[active_i] <= bank_q[!active_i];
    end else if (do_write) begin
      unique case (word)
        WordCtrl: begin
          bank_q[bank_sel].role <= beam_role_e'(wdata_i[1:0]);
          bank_q[bank_sel].dir <= ring_dir_e'(wdata_i[2]);
          bank_q[bank_sel].out_fmt <= out_fmt_e'(wdata_i[3]);
        end
        WordEpoch: bank_q[bank_sel].epoch <= wdata_i[15:0];
        WordLaunch: bank_q[bank_sel].launch_delay <= wdata_i[15:0];
        WordDeadline: bank_q[bank_sel].deadline <= wdata_i[15:0];
        default: begin
          if (is_phase && is_phase_value) begin
            bank_q[bank_sel].phase[phase_stream] <= wdata_i;
          end else if (is_phase) begin
            bank_q[bank_sel].phase_step[phase_stream] <= wdata_i;
          end
        end
      endcase
    end
  end

  // Drive the active and next settings
  assign sw_o.pending = armed_i;
  assign sw_o.at = at_i;
  assign sw_o.cur = bank_q[active_i];
  assign sw_o.next = bank_q[!active_i];
  assign unused_draining = draining_i;

  `EBC_ASSERT_INIT(DeadlineFits, DelayLimit < 65536)
  `EBC_ASSERT_INIT(RowsCoverDelay, RowSamples * SkewRows > DeadlineRowMargin)
  `EBC_ASSERT_INIT(ReadBeforeOverwrite,
                   RingReadyMargin + DelayLimit + RingWaitSamples < RowSamples * SkewRows)
  `EBC_ASSERT_INIT(
      BankLimitPositive,
      (ReleaseLengths - 2) * (1 << MaxLog2N) > RingReadyMargin - ChunkSamples + RingWaitSamples + 1)
  `EBC_ASSERT_INIT(ReadBeforeRelease, LastRead < Release)
  `EBC_ASSERT(WriteHits, do_write |-> hit_o, clk_i, rst_ni)
  `EBC_ASSERT(WriteOnlyShadow, do_write |-> bank_sel != active_i && !locked_i && !release_i, clk_i,
              rst_ni)
  `EBC_ASSERT(ReleaseWhileDraining, release_i |-> armed_i && draining_i, clk_i, rst_ni)
  `EBC_ASSERT(DeadlineInRange, 32'(sw_o.cur.deadline) <= DelayLimit, clk_i, rst_ni)
  `EBC_ASSERT(LaunchInRange, 32'(sw_o.cur.launch_delay) <= DelayLimit, clk_i, rst_ni)
  `EBC_ASSERT(BeamOnFrame, armed_i |-> at_i[Log2NLimit-1:0] == '0, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(SwKnown, sw_o, clk_i, rst_ni)

endmodule
