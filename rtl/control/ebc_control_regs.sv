// Global registers and status

module ebc_control_regs #(
    parameter  int unsigned NumStreams         = 4,
    parameter  int unsigned MaxLog2N           = 13,
    parameter  bit          BeamEnable         = 1'b1,
    parameter  bit          SpectrometerEnable = 1'b1,
    localparam int unsigned NumTargets         = ebc_pkg::MaxStreams + ebc_pkg::NumBeams
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                select_i,
    input  logic                    [                      5:0] word_i,
    input  logic                                                write_i,
    input  logic                    [                     31:0] wdata_i,
    input  logic                                                commit_i,
    input  ebc_pkg::timebase_t                                  time_i,
    input  logic                                                ram_ready_i,
    input  logic                                                relock_ok_i,
    input  logic                    [                      4:0] arm_result_i,
    input  logic                    [           NumTargets-1:0] armed_i,
    input  logic                    [           NumTargets-1:0] draining_i,
    input  logic                    [           NumTargets-1:0] active_i,
    input  logic                                                arm_reject_i,
    input  logic                                                arm_landed_i,
    input  logic                                                table_timeout_i,
    input  ebc_pkg::ingest_status_t                             ingest_status_i,
    input  ebc_pkg::stream_events_t [           NumStreams-1:0] stream_events_i,
    input  ebc_pkg::ecc_event_t     [ebc_pkg::NumRamGroups-1:0] ecc_i,
    input  logic                    [    ebc_pkg::NumLinks-1:0] beam_drop_i,
    output logic                                                hit_o,
    output logic                                                error_o,
    output logic                                                arm_cmd_o,
    output logic                                                arm_wait_o,
    output logic                                                relock_request_o,
    output logic                    [                     31:0] rdata_o,
    output logic                                                irq_o,
    output ebc_pkg::ingest_cfg_t                                ingest_cfg_o,
    output logic                    [                     15:0] node_id_o,
    output ebc_pkg::ecc_inject_t                                inject_o,
    output logic                    [                      3:0] scrub_rate_o,
    output ebc_pkg::ring_cfg_t                                  ring_cfg_o,
    output logic                    [           NumTargets-1:0] arm_targets_o,
    output ebc_pkg::count_t                                     arm_count_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned StatusBits = 12;
  localparam logic [31:0] IdValue = 32'hebc0_0100;
  localparam logic [5:0] PlayoutLow = 6'd2;
  localparam logic [5:0] PlayoutLimit = 6'(PlayoutMax);

  // Register words
  localparam logic [5:0] WordId = 6'd0;
  localparam logic [5:0] WordNodeId = 6'd1;
  localparam logic [5:0] WordConfig = 6'd2;
  localparam logic [5:0] WordIngestCfg = 6'd3;
  localparam logic [5:0] WordRelock = 6'd4;
  localparam logic [5:0] WordStatus = 6'd5;
  localparam logic [5:0] WordIrqMask = 6'd6;
  localparam logic [5:0] WordLock = 6'd7;
  localparam logic [5:0] WordTimeLo = 6'd8;
  localparam logic [5:0] WordTimeHi = 6'd9;
  localparam logic [5:0] WordEccInject = 6'd10;
  localparam logic [5:0] WordEccCapture = 6'd11;
  localparam logic [5:0] WordRingCfg = 6'd12;
  localparam logic [5:0] WordScrubCfg = 6'd13;
  localparam logic [5:0] WordArmTargets = 6'd16;
  localparam logic [5:0] WordArmCountLo = 6'd17;
  localparam logic [5:0] WordArmCountHi = 6'd18;
  localparam logic [5:0] WordArmCmd = 6'd19;
  localparam logic [5:0] WordArmResult = 6'd20;
  localparam logic [5:0] WordArmPending = 6'd21;
  localparam logic [5:0] WordArmDraining = 6'd22;
  localparam logic [5:0] WordActiveBanks = 6'd23;

  typedef struct packed {
    logic                      valid;
    logic [EccSourceWidth-1:0] source;
    logic [3:0]                group;
    logic [19:0]               addr;
  } ecc_capture_t;

  logic         [          15:0] node_id_q;
  logic         [           5:0] playout_q;
  logic         [          15:0] lol_limit_q;
  logic                          relock_q;
  logic         [StatusBits-1:0] status_q;
  logic         [StatusBits-1:0] irq_mask_q;
  logic                          irq_q;
  logic         [          31:0] time_hi_q;
  ecc_inject_t                   inject_q;
  ecc_capture_t                  capture_q;
  logic         [           7:0] hop_limit_q;
  logic         [           3:0] scrub_rate_q;
  logic         [NumTargets-1:0] arm_targets_q;
  count_t                        arm_count_q;

  logic                          commit_write;
  logic         [StatusBits-1:0] status_events;
  logic         [StatusBits-1:0] status_clear;
  logic                          ded_any;
  ecc_capture_t                  ded_capture;
  logic                          unused_inputs;

  assign commit_write = commit_i && select_i && write_i;

  // Decode the register word
  assign hit_o = select_i && (word_i <= WordScrubCfg ||
                              (word_i >= WordArmTargets && word_i <= WordActiveBanks));
  assign arm_cmd_o = select_i && write_i && word_i == WordArmCmd;
  assign arm_wait_o = select_i && ((write_i && word_i == WordArmCmd) ||
                                   (!write_i && word_i == WordArmResult) ||
                                   (write_i && word_i == WordRelock));
  assign relock_request_o = select_i && write_i && word_i == WordRelock && wdata_i[0];

  // Check the written value. A relock request also needs relock_ok_i, which
  // arrives late, so ebc_control refuses it outside this check.
  always_comb begin
    error_o = 1'b0;
    if (select_i && write_i) begin
      if (word_i == WordIngestCfg && (wdata_i[5:0] < PlayoutLow || wdata_i[5:0] > PlayoutLimit)) begin
        error_o = 1'b1;
      end
      if (word_i == WordArmCmd && wdata_i[1:0] == 2'b11) begin
        error_o = 1'b1;
      end
    end
  end

  // Read the registers
  function automatic logic [31:0] target_word(logic [NumTargets-1:0] targets);
    return {6'd0, targets[NumTargets-1:MaxStreams], 12'd0, targets[MaxStreams-1:0]};
  endfunction

  always_comb begin
    rdata_o = '0;
    unique case (word_i)
      WordId: rdata_o = IdValue;
      WordNodeId: rdata_o[15:0] = node_id_q;
      WordConfig: begin
        rdata_o[2:0] = 3'(NumStreams);
        rdata_o[7:4] = 4'(MaxLog2N);
        rdata_o[8]   = BeamEnable;
        rdata_o[9]   = SpectrometerEnable;
      end
      WordIngestCfg: rdata_o = {lol_limit_q, 10'd0, playout_q};
      WordStatus: rdata_o[StatusBits-1:0] = status_q;
      WordIrqMask: rdata_o[StatusBits-1:0] = irq_mask_q;
      WordLock: rdata_o[1:0] = {ram_ready_i, time_i.locked};
      WordTimeLo: rdata_o = time_i.count[31:0];
      WordTimeHi: rdata_o = time_hi_q;
      WordEccInject: begin
        rdata_o[0] = inject_q.enable;
        rdata_o[4:1] = inject_q.group;
        rdata_o[5] = inject_q.double_bit;
        rdata_o[15:6] = inject_q.bit_a;
        rdata_o[25:16] = inject_q.bit_b;
      end
      WordEccCapture: begin
        rdata_o[31] = capture_q.valid;
        rdata_o[24+:EccSourceWidth] = capture_q.source;
        rdata_o[23:20] = capture_q.group;
        rdata_o[19:0] = capture_q.addr;
      end
      WordRingCfg: rdata_o[7:0] = hop_limit_q;
      WordScrubCfg: rdata_o[3:0] = scrub_rate_q;
      WordArmTargets: rdata_o = target_word(arm_targets_q);
      WordArmCountLo: rdata_o = arm_count_q[31:0];
      WordArmCountHi: rdata_o = arm_count_q[63:32];
      WordArmResult: rdata_o[4:0] = arm_result_i;
      WordArmPending: rdata_o = target_word(armed_i & ~draining_i);
      WordArmDraining: rdata_o = target_word(draining_i);
      WordActiveBanks: rdata_o = target_word(active_i);
      default: rdata_o = '0;
    endcase
  end

  // Write the registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_id_q <= '0;
      playout_q <= 6'(PlayoutDefault);
      lol_limit_q <= 16'(LossOfLockDefault);
      relock_q <= 1'b0;
      irq_mask_q <= '0;
      time_hi_q <= '0;
      inject_q <= '0;
      hop_limit_q <= 8'(HopLimitDefault);
      scrub_rate_q <= 4'(ScrubRateDefault);
      arm_targets_q <= '0;
      arm_count_q <= '0;
    end else begin
      relock_q <= 1'b0;
      if (commit_i && select_i && !write_i && word_i == WordTimeLo) begin
        time_hi_q <= time_i.count[63:32];
      end
      if (commit_write) begin
        unique case (word_i)
          WordNodeId: node_id_q <= wdata_i[15:0];
          WordIngestCfg: begin
            playout_q   <= wdata_i[5:0];
            lol_limit_q <= wdata_i[31:16];
          end
          WordRelock: relock_q <= wdata_i[0];
          WordIrqMask: irq_mask_q <= wdata_i[StatusBits-1:0];
          WordEccInject: begin
            inject_q.enable <= wdata_i[0];
            inject_q.group <= ram_group_e'(wdata_i[4:1]);
            inject_q.double_bit <= wdata_i[5];
            inject_q.bit_a <= wdata_i[15:6];
            inject_q.bit_b <= wdata_i[25:16];
          end
          WordRingCfg: hop_limit_q <= wdata_i[7:0];
          WordScrubCfg: scrub_rate_q <= wdata_i[3:0];
          WordArmTargets: arm_targets_q <= {wdata_i[25:16], wdata_i[3:0]};
          WordArmCountLo: arm_count_q[31:0] <= wdata_i;
          WordArmCountHi: arm_count_q[63:32] <= wdata_i;
          default: begin
          end
        endcase
      end
    end
  end

  // Collect the sticky status, an event in the clearing cycle stays set
  always_comb begin
    status_events = '0;
    status_events[0] = ingest_status_i.loss_of_lock;
    for (int g = 0; g < NumRamGroups; g++) begin
      status_events[1] = status_events[1] | ecc_i[g].sec;
      status_events[2] = status_events[2] | ecc_i[g].ded;
    end
    for (int s = 0; s < NumStreams; s++) begin
      status_events[3] = status_events[3] | stream_events_i[s].fft_overflow;
      status_events[4] = status_events[4] | stream_events_i[s].requant_sat;
      status_events[5] = status_events[5] | stream_events_i[s].out_drop |
          stream_events_i[s].spec_drop;
      status_events[6] = status_events[6] | stream_events_i[s].clamp;
      status_events[7] = status_events[7] | stream_events_i[s].jump;
    end

    // Add the tail beam drops of both links
    status_events[5]  = status_events[5] | (|beam_drop_i);

    status_events[8]  = ingest_status_i.overflow;
    status_events[9]  = arm_reject_i;
    status_events[10] = arm_landed_i;
    status_events[11] = table_timeout_i;
  end

  assign status_clear = (commit_write && word_i == WordStatus) ? wdata_i[StatusBits-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_events;
      irq_q <= |(status_q & irq_mask_q);
    end
  end

  // Capture the last double-bit error, the lowest group first
  always_comb begin
    ded_any = 1'b0;
    ded_capture = '0;
    for (int g = NumRamGroups - 1; g >= 0; g--) begin
      if (ecc_i[g].ded) begin
        ded_any = 1'b1;
        ded_capture.valid = 1'b1;
        ded_capture.source = ecc_i[g].source;
        ded_capture.group = 4'(g);
        ded_capture.addr = ecc_i[g].addr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
    end else if (ded_any) begin
      capture_q <= ded_capture;
    end else if (commit_write && word_i == WordEccCapture) begin
      capture_q <= '0;
    end
  end

  // Drive the settings
  assign unused_inputs = ^{time_i.slot, ingest_status_i};
  assign irq_o = irq_q;
  assign ingest_cfg_o.relock = relock_q;
  assign ingest_cfg_o.playout = playout_q;
  assign ingest_cfg_o.lol_limit = lol_limit_q;
  assign node_id_o = node_id_q;
  assign inject_o = inject_q;
  assign scrub_rate_o = scrub_rate_q;
  assign ring_cfg_o.hop_limit = hop_limit_q;
  assign arm_targets_o = arm_targets_q;
  assign arm_count_o = arm_count_q;

  `EBC_ASSERT(RelockAllowed, ingest_cfg_o.relock |-> $past(relock_ok_i), clk_i, rst_ni)
  `EBC_ASSERT(PlayoutInRange,
              ingest_cfg_o.playout >= PlayoutLow && ingest_cfg_o.playout <= PlayoutLimit, clk_i,
              rst_ni)
  `EBC_ASSERT(IrqFollowsStatus, irq_o == $past(|(status_q & irq_mask_q)), clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(IrqKnown, irq_o, clk_i, rst_ni)

endmodule
