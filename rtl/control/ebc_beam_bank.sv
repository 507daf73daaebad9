// Beam settings banks

module ebc_beam_bank #(
    parameter int unsigned NumStreams = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic              [ 7:2] offset_i,
    input  logic                     write_i,
    input  logic              [31:0] wdata_i,
    input  logic                     commit_i,
    output logic                     hit_o,
    output logic              [31:0] rdata_o,
    output ebc_pkg::beam_sw_t        sw_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam logic ActiveBank = 1'b0;

  localparam logic [4:0] WordCtrl = 5'd0;
  localparam logic [4:0] WordEpoch = 5'd1;
  localparam logic [4:0] WordLaunch = 5'd2;
  localparam logic [4:0] WordDeadline = 5'd3;
  localparam logic [4:0] WordPhaseFirst = 5'd4;
  localparam logic [4:0] WordPhaseLast = 5'd11;

  beam_cfg_t       bank_q         [2];
  beam_cfg_t       read_cfg;
  logic            bank_sel;
  logic      [4:0] word;
  logic            is_phase;
  logic      [1:0] phase_stream;
  logic            is_phase_value;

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

  // Write the selected word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q[0] <= '0;
      bank_q[1] <= '0;
    end else if (commit_i && write_i) begin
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

  // Drive the active bank with nothing pending
  always_comb begin
    sw_o.pending = 1'b0;
    sw_o.at = '0;
    sw_o.cur = bank_q[ActiveBank];
    sw_o.next = bank_q[ActiveBank];
  end

  `EBC_ASSERT(WriteHits, commit_i && write_i |-> hit_o, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(SwKnown, sw_o, clk_i, rst_ni)

endmodule
