// Delay and phase model evaluator

module ebc_model_eval #(
    parameter int unsigned NumStreams = 4
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  ebc_pkg::timebase_t                    time_i,
    input  ebc_pkg::stream_sw_t  [NumStreams-1:0] sw_i,
    output ebc_pkg::model_step_t [NumStreams-1:0] step_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  // Running sum layout
  localparam int unsigned DelaySumWidth = 144;
  localparam int unsigned PhaseSumWidth = 120;
  localparam int unsigned PhaseWrapBits = 113;
  localparam int unsigned Chunks = 4;
  localparam int unsigned DelayChunk = DelaySumWidth / Chunks;
  localparam int unsigned PhaseChunk = PhaseSumWidth / Chunks;
  localparam int unsigned DelayLoadShift0 = 78;
  localparam int unsigned DelayLoadShift1 = 62;
  localparam int unsigned DelayLoadShift2 = 30;
  localparam int unsigned PhaseLoadShift0 = 65;
  localparam int unsigned PhaseLoadShift1 = 62;
  localparam int unsigned PhaseLoadShift2 = 34;

  // Step record slices
  localparam int unsigned DelayShift = 77;
  localparam int unsigned DelayIncShift = 83;
  localparam int unsigned PhaseShift = 81;
  localparam int unsigned PhaseIncShift = 87;
  localparam int unsigned DelayTopWidth = DelaySumWidth - DelayShift;

  // Schedule
  localparam int unsigned StepSamples = 1 << ModelStepLog2;
  localparam int unsigned PublishLead = ResamplerLatency - StepSamples / 2;
  localparam int unsigned StepCycles = StepSamples * SlotCycles / SlotsPerPeriod;
  localparam int unsigned CyclesPerStream = 8;
  localparam int unsigned StartupCycles = 3;
  localparam int unsigned EngineCycles = NumStreams * CyclesPerStream;
  localparam int unsigned CounterWidth = $clog2(EngineCycles);
  localparam int unsigned StreamWidth = (NumStreams > 1) ? $clog2(NumStreams) : 1;

  localparam logic [2:0] SubCompare = 3'd0;
  localparam logic [2:0] SubDecide = 3'd1;
  localparam logic [2:0] SubLoad = 3'd2;
  localparam logic [2:0] SubCapture = 3'd3;
  localparam logic [2:0] SubFirstChunk = 3'd4;

  typedef logic [DelaySumWidth-1:0] delay_sum_t;
  typedef logic [PhaseSumWidth-1:0] phase_sum_t;
  typedef logic [DelayChunk-1:0] delay_chunk_t;
  typedef logic [PhaseChunk-1:0] phase_chunk_t;

  // Running sums per stream, the third differences kept at load width
  delay_sum_t   [   NumStreams-1:0]                 delay0_q;
  delay_sum_t   [   NumStreams-1:0]                 delay1_q;
  delay_sum_t   [   NumStreams-1:0]                 delay2_q;
  diff_t        [   NumStreams-1:0]                 delay3_q;
  phase_sum_t   [   NumStreams-1:0]                 phase0_q;
  phase_sum_t   [   NumStreams-1:0]                 phase1_q;
  phase_sum_t   [   NumStreams-1:0]                 phase2_q;
  diff_t        [   NumStreams-1:0]                 phase3_q;

  // Published records, indexed by bit 6 of their start count
  model_step_t  [              1:0][NumStreams-1:0] record_q;

  logic                                             shown_parity;
  logic                                             parity_q;
  logic         [              1:0]                 flip_q;
  logic         [             32:0]                 next_low_q;
  logic         [             31:0]                 count_high_q;
  count_t                                           next_start_q;
  count_t                                           step_start_q;
  logic                                             busy_q;
  logic         [ CounterWidth-1:0]                 counter_q;
  logic         [  StreamWidth-1:0]                 stream;
  logic         [              2:0]                 sub;
  logic         [              1:0]                 chunk;
  logic                                             rotate;
  stream_sw_t                                       sw;
  logic                                             low_ge_q;
  logic                                             low_eq_q;
  logic                                             high_gt_q;
  logic                                             high_eq_q;
  logic                                             pending_q;
  logic                                             cur_enable_q;
  logic                                             next_enable_q;
  logic                                             next_load_q;
  logic                                             active_q;
  logic                                             load_q;
  logic         [DelayTopWidth-1:0]                 delay_top_q;
  logic         [    DiffWidth-1:0]                 delay_inc_q;
  logic         [   PhaseWidth-1:0]                 phase_q;
  logic         [   PhaseWidth-1:0]                 phase_inc_q;
  logic                                             record_active_q;
  logic signed  [   DelayWidth-1:0]                 delay_sat;
  delay_chunk_t                                     delay3_chunk;
  phase_chunk_t                                     phase3_chunk;
  logic         [     DelayChunk:0]                 delay0_sum;
  logic         [     DelayChunk:0]                 delay1_sum;
  logic         [     DelayChunk:0]                 delay2_sum;
  logic         [     PhaseChunk:0]                 phase0_sum;
  logic         [     PhaseChunk:0]                 phase1_sum;
  logic         [     PhaseChunk:0]                 phase2_sum;
  logic         [              5:0]                 carry_q;
  logic         [              5:0]                 carry_in;
  logic                                             unused_inputs;

  // Select the shown record from the time base
  //
  // Show the record of the registered parity, so that no path runs from time_i to step_o.
  // The record then flips one cycle after the time base, far inside the half step that
  // separates the flip from the first sample that uses the record.
  logic         [              6:0]                 lagged_low;
  assign lagged_low   = time_i.count[6:0] - 7'(PublishLead);
  assign shown_parity = lagged_low[6];

  for (genvar s = 0; s < NumStreams; s++) begin : g_output
    assign step_o[s] = record_q[parity_q][s];
  end

  // Start the engine two cycles after the shown record flips
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= 1'b0;
      flip_q <= '0;
      next_low_q <= '0;
      count_high_q <= '0;
      next_start_q <= '0;
    end else begin
      parity_q <= shown_parity;
      flip_q <= {flip_q[0], parity_q != shown_parity};
      next_low_q <= {1'b0, time_i.count[31:0]} - 33'(PublishLead - StepSamples);
      count_high_q <= time_i.count[63:32];
      next_start_q <= {
        count_high_q - 32'(next_low_q[32]), next_low_q[31:ModelStepLog2], ModelStepLog2'(0)
      };
    end
  end

  // Walk the streams, eight cycles each
  assign stream = StreamWidth'(counter_q >> $clog2(CyclesPerStream));
  assign sub = counter_q[2:0];
  assign chunk = counter_q[1:0];
  assign sw = sw_i[stream];
  assign rotate = busy_q && active_q && (sub >= SubFirstChunk);

  // Restart on every flip, so that a jump of the time base only costs the records in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      counter_q <= '0;
      step_start_q <= '0;
    end else if (flip_q[1]) begin
      busy_q <= 1'b1;
      counter_q <= '0;
      step_start_q <= next_start_q;
    end else if (busy_q) begin
      counter_q <= counter_q + 1'b1;
      if (32'(counter_q) == EngineCycles - 1) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Compare the step start with the switch count, one half per stage
  //
  // The pending bit and the enables are taken in the cycle of the count. An arm accepted
  // one cycle later would otherwise meet the previous arm's count, which is past, and
  // zero the record of a step before its own count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_ge_q <= 1'b0;
      low_eq_q <= 1'b0;
      high_gt_q <= 1'b0;
      high_eq_q <= 1'b0;
      pending_q <= 1'b0;
      cur_enable_q <= 1'b0;
      next_enable_q <= 1'b0;
      next_load_q <= 1'b0;
      active_q <= 1'b0;
      load_q <= 1'b0;
    end else if (busy_q) begin
      if (sub == SubCompare) begin
        low_ge_q <= step_start_q[31:0] >= sw.at[31:0];
        low_eq_q <= step_start_q[31:0] == sw.at[31:0];
        high_gt_q <= step_start_q[63:32] > sw.at[63:32];
        high_eq_q <= step_start_q[63:32] == sw.at[63:32];
        pending_q <= sw.pending;
        cur_enable_q <= sw.cur.enable;
        next_enable_q <= sw.next.enable;
        next_load_q <= sw.next.model_load;
      end
      if (sub == SubDecide) begin
        if (pending_q && (high_gt_q || (high_eq_q && low_ge_q))) begin
          active_q <= next_enable_q;
        end else begin
          active_q <= cur_enable_q;
        end
        load_q <= pending_q && high_eq_q && low_eq_q && next_enable_q &&
            (!cur_enable_q || next_load_q);
      end
    end
  end

  // Extend the third differences chunk by chunk
  logic delay3_sign;
  logic phase3_sign;
  assign delay3_sign = delay3_q[stream][DiffWidth-1];
  assign phase3_sign = phase3_q[stream][DiffWidth-1];

  always_comb begin
    unique case (chunk)
      2'd0: begin
        delay3_chunk = delay3_q[stream][DelayChunk-1:0];
        phase3_chunk = phase3_q[stream][PhaseChunk-1:0];
      end
      2'd1: begin
        delay3_chunk = {
          {(2 * DelayChunk - DiffWidth) {delay3_sign}}, delay3_q[stream][DiffWidth-1:DelayChunk]
        };
        phase3_chunk = {
          {(2 * PhaseChunk - DiffWidth) {phase3_sign}}, phase3_q[stream][DiffWidth-1:PhaseChunk]
        };
      end
      default: begin
        delay3_chunk = {DelayChunk{delay3_sign}};
        phase3_chunk = {PhaseChunk{phase3_sign}};
      end
    endcase
  end

  // Add the low chunks, all sums from their old values
  assign carry_in = (sub == SubFirstChunk) ? '0 : carry_q;
  assign delay0_sum = {1'b0, delay0_q[stream][DelayChunk-1:0]} +
      {1'b0, delay1_q[stream][DelayChunk-1:0]} + (DelayChunk + 1)'(carry_in[0]);
  assign delay1_sum = {1'b0, delay1_q[stream][DelayChunk-1:0]} +
      {1'b0, delay2_q[stream][DelayChunk-1:0]} + (DelayChunk + 1)'(carry_in[1]);
  assign delay2_sum = {1'b0, delay2_q[stream][DelayChunk-1:0]} + {1'b0, delay3_chunk} +
      (DelayChunk + 1)'(carry_in[2]);
  assign phase0_sum = {1'b0, phase0_q[stream][PhaseChunk-1:0]} +
      {1'b0, phase1_q[stream][PhaseChunk-1:0]} + (PhaseChunk + 1)'(carry_in[3]);
  assign phase1_sum = {1'b0, phase1_q[stream][PhaseChunk-1:0]} +
      {1'b0, phase2_q[stream][PhaseChunk-1:0]} + (PhaseChunk + 1)'(carry_in[4]);
  assign phase2_sum = {1'b0, phase2_q[stream][PhaseChunk-1:0]} + {1'b0, phase3_chunk} +
      (PhaseChunk + 1)'(carry_in[5]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= '0;
    end else if (rotate) begin
      carry_q <= {
        phase2_sum[PhaseChunk],
        phase1_sum[PhaseChunk],
        phase0_sum[PhaseChunk],
        delay2_sum[DelayChunk],
        delay1_sum[DelayChunk],
        delay0_sum[DelayChunk]
      };
    end
  end

  // Load or rotate the selected stream's sums
  for (genvar s = 0; s < NumStreams; s++) begin : g_sums
    logic selected;
    assign selected = busy_q && (stream == StreamWidth'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        delay0_q[s] <= '0;
        delay1_q[s] <= '0;
        delay2_q[s] <= '0;
        delay3_q[s] <= '0;
        phase0_q[s] <= '0;
        phase1_q[s] <= '0;
        phase2_q[s] <= '0;
        phase3_q[s] <= '0;
      end else if (selected && (sub == SubLoad) && load_q) begin
        delay0_q[s] <= delay_sum_t'($signed(sw_i[s].next.delay_diff[0])) << DelayLoadShift0;
        delay1_q[s] <= delay_sum_t'($signed(sw_i[s].next.delay_diff[1])) << DelayLoadShift1;
        delay2_q[s] <= delay_sum_t'($signed(sw_i[s].next.delay_diff[2])) << DelayLoadShift2;
        delay3_q[s] <= sw_i[s].next.delay_diff[3];
        phase0_q[s] <= phase_sum_t'($unsigned(sw_i[s].next.phase_diff[0])) << PhaseLoadShift0;
        phase1_q[s] <= phase_sum_t'($signed(sw_i[s].next.phase_diff[1])) << PhaseLoadShift1;
        phase2_q[s] <= phase_sum_t'($signed(sw_i[s].next.phase_diff[2])) << PhaseLoadShift2;
        phase3_q[s] <= sw_i[s].next.phase_diff[3];
      end else if (selected && rotate) begin
        delay0_q[s] <= {delay0_sum[DelayChunk-1:0], delay0_q[s][DelaySumWidth-1:DelayChunk]};
        delay1_q[s] <= {delay1_sum[DelayChunk-1:0], delay1_q[s][DelaySumWidth-1:DelayChunk]};
        delay2_q[s] <= {delay2_sum[DelayChunk-1:0], delay2_q[s][DelaySumWidth-1:DelayChunk]};
        phase0_q[s] <= {phase0_sum[PhaseChunk-1:0], phase0_q[s][PhaseSumWidth-1:PhaseChunk]};
        phase1_q[s] <= {phase1_sum[PhaseChunk-1:0], phase1_q[s][PhaseSumWidth-1:PhaseChunk]};
        phase2_q[s] <= {phase2_sum[PhaseChunk-1:0], phase2_q[s][PhaseSumWidth-1:PhaseChunk]};
      end
    end
  end

  // Capture the record fields before the sums move
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_top_q <= '0;
      delay_inc_q <= '0;
      phase_q <= '0;
      phase_inc_q <= '0;
      record_active_q <= 1'b0;
    end else if (busy_q && (sub == SubCapture)) begin
      delay_top_q <= delay0_q[stream][DelaySumWidth-1:DelayShift];
      delay_inc_q <= delay1_q[stream][DelayIncShift+DiffWidth-1:DelayIncShift];
      phase_q <= phase0_q[stream][PhaseShift+PhaseWidth-1:PhaseShift];
      phase_inc_q <= phase1_q[stream][PhaseIncShift+PhaseWidth-1:PhaseIncShift];
      record_active_q <= active_q;
    end
  end

  // Saturate the delay symmetrically to 56 bits
  logic delay_over;
  logic delay_under;
  assign delay_over = !delay_top_q[DelayTopWidth-1] &&
      (delay_top_q[DelayTopWidth-2:DelayWidth-1] != '0);
  assign delay_under = delay_top_q[DelayTopWidth-1] &&
      ((delay_top_q[DelayTopWidth-2:DelayWidth-1] != '1) ||
       (delay_top_q[DelayWidth-2:0] == '0));

  always_comb begin
    if (delay_over) begin
      delay_sat = {1'b0, {(DelayWidth - 1) {1'b1}}};
    end else if (delay_under) begin
      delay_sat = {1'b1, {(DelayWidth - 2) {1'b0}}, 1'b1};
    end else begin
      delay_sat = delay_top_q[DelayWidth-1:0];
    end
  end

  // Write the record of the coming step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
    end else if (busy_q && (sub == SubFirstChunk)) begin
      record_q[step_start_q[ModelStepLog2]][stream].start <= step_start_q;
      if (record_active_q) begin
        record_q[step_start_q[ModelStepLog2]][stream].delay <= delay_sat;
        record_q[step_start_q[ModelStepLog2]][stream].delay_inc <= delay_inc_q;
        record_q[step_start_q[ModelStepLog2]][stream].phase <= phase_q;
        record_q[step_start_q[ModelStepLog2]][stream].phase_inc <= phase_inc_q;
      end else begin
        record_q[step_start_q[ModelStepLog2]][stream].delay <= '0;
        record_q[step_start_q[ModelStepLog2]][stream].delay_inc <= '0;
        record_q[step_start_q[ModelStepLog2]][stream].phase <= '0;
        record_q[step_start_q[ModelStepLog2]][stream].phase_inc <= '0;
      end
    end
  end

  // Slot strobe, lock and most bank fields are not needed here
  assign unused_inputs = ^{time_i.locked, time_i.slot, sw_i, lagged_low[5:0], next_low_q[5:0]};

  `EBC_ASSERT_INIT(step_budget_a, StartupCycles + EngineCycles <= StepCycles)
  `EBC_ASSERT_INIT(
      chunk_split_a,
      (DelayChunk * Chunks == DelaySumWidth) && (PhaseChunk * Chunks == PhaseSumWidth) && (PhaseWrapBits <= PhaseSumWidth))
  `EBC_ASSERT_INIT(
      third_in_two_chunks_a,
      (DiffWidth > DelayChunk) && (DiffWidth <= 2 * DelayChunk) && (DiffWidth > PhaseChunk) && (DiffWidth <= 2 * PhaseChunk))
  `EBC_ASSERT_NEVER(
      write_to_shown_a,
      busy_q && (sub == SubFirstChunk) && (flip_q == '0) && (parity_q == shown_parity) && (step_start_q[ModelStepLog2] == shown_parity),
      clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(step_known_a, step_o, clk_i, rst_ni)

  for (genvar s = 0; s < NumStreams; s++) begin : g_checks
    `EBC_ASSERT(switch_on_step_a, !sw_i[s].pending || (sw_i[s].at[ModelStepLog2-1:0] == '0), clk_i,
                rst_ni)
  end

endmodule
