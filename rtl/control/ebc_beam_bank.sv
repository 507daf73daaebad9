// Beam settings banks

module ebc_beam_bank #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned MaxLog2N   = 13,
    parameter int unsigned SkewRows   = 1024
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic               [                    7:2] offset_i,
    input  logic                                         write_i,
    input  logic               [                   31:0] wdata_i,
    input  logic                                         active_i,
    input  logic                                         locked_i,
    input  logic                                         armed_i,
    input  logic                                         draining_i,
    input  logic                                         release_i,
    input  logic               [ebc_pkg::Log2NLimit-1:0] at_i,
    output logic               [                   31:0] cur_rdata_o,
    output logic               [                   31:0] next_rdata_o,
    output ebc_pkg::beam_cfg_t                           cur_o,
    output ebc_pkg::beam_cfg_t                           next_o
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

  beam_cfg_t       cur_q;
  beam_cfg_t       next_q;
  logic      [7:2] offset_q;
  logic            bank_sel;
  logic      [4:0] word;
  logic            is_phase;
  logic      [1:0] phase_stream;
  logic            is_phase_value;
  logic            do_write;

  // Hold the bus address, which is stable from the setup phase to PREADY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else begin
      offset_q <= offset_i;
    end
  end

  // Decode the offset
  assign bank_sel = offset_q[7];
  assign word = offset_q[6:2];
  assign phase_stream = 2'((word - WordPhaseFirst) >> 1);
  assign is_phase = word >= WordPhaseFirst && word <= WordPhaseLast && 32'(phase_stream) < NumStreams;
  assign is_phase_value = word[0];

  // Read the addressed word of one register
  function automatic logic [31:0] read_word(beam_cfg_t cfg);
    logic [31:0] rdata;
    rdata = '0;
    unique case (word)
      WordCtrl: rdata[3:0] = {cfg.out_fmt, cfg.dir, cfg.role};
      WordEpoch: rdata[15:0] = cfg.epoch;
      WordLaunch: rdata[15:0] = cfg.launch_delay;
      WordDeadline: rdata[15:0] = cfg.deadline;
      default: begin
        if (is_phase) begin
          rdata = is_phase_value ? cfg.phase[phase_stream] : cfg.phase_step[phase_stream];
        end
      end
    endcase
    return rdata;
  endfunction

  // Drive both words from flops, ebc_control maps the bank address to one of them
  assign cur_rdata_o = read_word(cur_q);
  assign next_rdata_o = read_word(next_q);

  // Write the shadow unless it is the active bank or locked
  assign do_write = write_i && bank_sel != active_i && !locked_i;

  // Land the shadow on release, which then stays as the copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
      cur_q.deadline <= 16'(DeadlineReset);
    end else if (release_i) begin
      cur_q <= next_q;
    end
  end

  // Write the shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      next_q.deadline <= 16'(DeadlineReset);
    end else if (do_write) begin
      unique case (word)
        WordCtrl: begin
          next_q.role <= beam_role_e'(wdata_i[1:0]);
          next_q.dir <= ring_dir_e'(wdata_i[2]);
          next_q.out_fmt <= out_fmt_e'(wdata_i[3]);
        end
        WordEpoch: next_q.epoch <= wdata_i[15:0];
        WordLaunch: next_q.launch_delay <= wdata_i[15:0];
        WordDeadline: next_q.deadline <= wdata_i[15:0];
        default: begin
          if (is_phase && is_phase_value) begin
            next_q.phase[phase_stream] <= wdata_i;
          end else if (is_phase) begin
            next_q.phase_step[phase_stream] <= wdata_i;
          end
        end
      endcase
    end
  end

  assign cur_o  = cur_q;
  assign next_o = next_q;

  `EBC_ASSERT_INIT(DeadlineFits, DelayLimit < 65536)
  `EBC_ASSERT_INIT(RowsCoverDelay, RowSamples * SkewRows > DeadlineRowMargin)
  `EBC_ASSERT_INIT(ReadBeforeOverwrite,
                   RingReadyMargin + DelayLimit + RingWaitSamples < RowSamples * SkewRows)
  `EBC_ASSERT_INIT(
      BankLimitPositive,
      (ReleaseLengths - 2) * (1 << MaxLog2N) > RingReadyMargin - ChunkSamples + RingWaitSamples + 1)
  `EBC_ASSERT_INIT(ReadBeforeRelease, LastRead < Release)
  `EBC_ASSERT(ReleaseNotWrite, release_i |-> !do_write, clk_i, rst_ni)
  `EBC_ASSERT(ReleaseWhileDraining, release_i |-> armed_i && draining_i, clk_i, rst_ni)
  `EBC_ASSERT(DeadlineInRange, 32'(cur_q.deadline) <= DelayLimit, clk_i, rst_ni)
  `EBC_ASSERT(LaunchInRange, 32'(cur_q.launch_delay) <= DelayLimit, clk_i, rst_ni)
  `EBC_ASSERT(BeamOnFrame, armed_i |-> at_i == '0, clk_i, rst_ni)
  `EBC_ASSERT(CopyAfterRelease, $past(release_i) |-> cur_q == next_q, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(CurKnown, cur_q, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(NextKnown, next_q, clk_i, rst_ni)

endmodule
