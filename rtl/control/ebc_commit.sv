// Commit engine

module ebc_commit #(
    parameter  int unsigned NumStreams = 4,
    parameter  int unsigned MaxLog2N   = 13,
    parameter  bit          BeamEnable = 1'b1,
    localparam int unsigned NumTargets = ebc_pkg::MaxStreams + ebc_pkg::NumBeams
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  ebc_pkg::timebase_t                  time_i,
    input  logic                                cmd_valid_i,
    input  logic                                cmd_cancel_i,
    input  logic               [NumTargets-1:0] cmd_targets_i,
    input  ebc_pkg::count_t                     cmd_count_i,
    input  logic                                ram_ready_i,
    input  logic                                table_empty_i,
    input  logic                                relock_i,
    input  ebc_pkg::log2n_t    [NumStreams-1:0] log2n_active_i,
    input  ebc_pkg::log2n_t    [NumStreams-1:0] log2n_shadow_i,
    output logic                                busy_o,
    output logic               [           4:0] result_o,
    output logic                                reject_o,
    output logic                                landed_o,
    output logic                                landing_near_o,
    output logic               [NumTargets-1:0] active_o,
    output logic               [NumTargets-1:0] armed_o,
    output logic               [NumTargets-1:0] draining_o,
    output logic               [NumTargets-1:0] locked_o,
    output logic               [NumTargets-1:0] release_o,
    output ebc_pkg::count_t    [NumTargets-1:0] at_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned HalfWidth = CountWidth / 2;
  localparam logic [HalfWidth-1:0] ArmGuard = HalfWidth'(1024);
  localparam logic [HalfWidth-1:0] CancelMargin = HalfWidth'(256);
  localparam logic [HalfWidth-1:0] DrainSamples = HalfWidth'(ReleaseLengths) << MaxLog2N;
  localparam int unsigned ChunkLog2 = 9;
  localparam int unsigned BeamAlignLog2 = Log2NLimit;

  typedef enum logic [3:0] {
    ReasonOk          = 4'd0,
    ReasonUnlocked    = 4'd1,
    ReasonTargets     = 4'd2,
    ReasonPast        = 4'd3,
    ReasonBusy        = 4'd4,
    ReasonDuplicate   = 4'd5,
    ReasonBeamAlign   = 4'd6,
    ReasonStreamAlign = 4'd7,
    ReasonNoArm       = 4'd8,
    ReasonTooLate     = 4'd9,
    ReasonRelock      = 4'd10
  } reason_e;

  typedef struct packed {
    logic                  valid;
    logic                  cancel;
    logic [NumTargets-1:0] targets;
    count_t                count;
    count_t                time_count;
    logic                  locked;
  } check_cmd_t;

  typedef struct packed {
    logic                  valid;
    logic                  cancel;
    logic [NumTargets-1:0] targets;
    logic [HalfWidth-1:0]  count_high;
    logic [HalfWidth-1:0]  count_low;
    logic [HalfWidth-1:0]  time_high;
    logic [HalfWidth-1:0]  limit_low;
    logic                  limit_carry;
    logic [NumTargets-1:0] match_low;
    logic [NumTargets-1:0] match_high;
    logic                  unlocked;
    logic                  targets_bad;
    logic                  beam_align_bad;
    logic                  stream_align_bad;
  } check_one_t;

  typedef struct packed {
    logic                  valid;
    logic                  cancel;
    logic [NumTargets-1:0] targets;
    logic [HalfWidth-1:0]  count_high;
    logic [HalfWidth-1:0]  limit_high;
    logic                  low_later;
    logic [NumTargets-1:0] match;
    logic                  unlocked;
    logic                  targets_bad;
    logic                  beam_align_bad;
    logic                  stream_align_bad;
  } check_two_t;

  typedef struct packed {
    logic                  valid;
    logic                  cancel;
    logic [NumTargets-1:0] targets;
    logic                  later;
    logic [NumTargets-1:0] match;
    logic                  unlocked;
    logic                  targets_bad;
    logic                  beam_align_bad;
    logic                  stream_align_bad;
  } check_three_t;

  // Time base pipeline shared by every target
  typedef struct packed {
    logic [HalfWidth-1:0] now_high;
    logic [HalfWidth-1:0] now_low;
    logic [HalfWidth-1:0] soon_low;
    logic                 soon_carry;
    logic [HalfWidth-1:0] drain_low;
    logic                 drain_borrow;
  } time_one_t;

  typedef struct packed {
    count_t now;
    count_t soon;
    count_t drain;
    logic   drain_negative;
  } time_two_t;

  check_cmd_t                    cmd_q;
  check_one_t                    one_q;
  check_two_t                    two_q;
  check_three_t                  three_q;
  time_one_t                     time_one_q;
  time_two_t                     time_two_q;

  logic         [NumTargets-1:0] armed_q;
  logic         [NumTargets-1:0] landed_q;
  logic         [NumTargets-1:0] soon_q;
  logic         [NumTargets-1:0] active_q;
  count_t       [NumTargets-1:0] at_q;
  logic         [           4:0] result_q;
  logic                          reject_q;
  logic                          landed_event_q;

  logic         [NumTargets-1:0] valid_cmp_q;
  logic         [NumTargets-1:0] now_high_gt_q;
  logic         [NumTargets-1:0] now_high_eq_q;
  logic         [NumTargets-1:0] now_low_ge_q;
  logic         [NumTargets-1:0] soon_high_gt_q;
  logic         [NumTargets-1:0] soon_high_eq_q;
  logic         [NumTargets-1:0] soon_low_ge_q;
  logic         [NumTargets-1:0] drain_high_gt_q;
  logic         [NumTargets-1:0] drain_high_eq_q;
  logic         [NumTargets-1:0] drain_low_ge_q;
  logic                          drain_negative_q;

  logic         [NumTargets-1:0] now_reached;
  logic         [NumTargets-1:0] soon_reached;
  logic         [NumTargets-1:0] drained;
  logic         [NumTargets-1:0] release_now;
  logic         [NumTargets-1:0] target_exists;
  logic         [NumStreams-1:0] stream_align_bad;
  logic         [MaxStreams-1:0] cmd_streams;
  logic         [  NumBeams-1:0] cmd_beams;
  reason_e                       reason;
  logic                          decide;
  logic                          accept_arm;
  logic                          accept_cancel;
  logic         [NumTargets-1:0] cancel_targets;
  logic         [NumTargets-1:0] check_lock;
  logic         [NumTargets-1:0] disarm;
  logic                          cmd_take;
  count_t                        count_one_q;
  count_t                        count_two_q;
  count_t                        count_three_q;

  assign cmd_streams = cmd_q.targets[MaxStreams-1:0];
  assign cmd_beams   = cmd_q.targets[NumTargets-1:MaxStreams];

  // List the targets of this build
  always_comb begin
    target_exists = '0;
    for (int s = 0; s < NumStreams; s++) begin
      target_exists[s] = 1'b1;
    end
    for (int b = 0; b < NumBeams; b++) begin
      target_exists[MaxStreams+b] = BeamEnable;
    end
  end

  // Take the command when the ARM_CMD write ends its wait. The wait is
  // checked here, not in ebc_control, because its inputs arrive late.
  assign cmd_take = cmd_valid_i && ram_ready_i && table_empty_i && !busy_o;

  // Capture the command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else begin
      cmd_q.valid <= cmd_take;
      if (cmd_take) begin
        cmd_q.cancel <= cmd_cancel_i;
        cmd_q.targets <= cmd_targets_i;
        cmd_q.count <= cmd_count_i;
        cmd_q.time_count <= time_i.count;
        cmd_q.locked <= time_i.locked;
      end
    end
  end

  // Check each named stream at both of its lengths
  always_comb begin
    stream_align_bad = '0;
    for (int s = 0; s < NumStreams; s++) begin
      logic [Log2NLimit-1:0] active_mask;
      logic [Log2NLimit-1:0] shadow_mask;
      logic [Log2NLimit-1:0] chunk_mask;
      active_mask = Log2NLimit'((32'd1 << log2n_active_i[s]) - 1);
      shadow_mask = Log2NLimit'((32'd1 << log2n_shadow_i[s]) - 1);
      chunk_mask = Log2NLimit'((32'd1 << ChunkLog2) - 1);
      stream_align_bad[s] = cmd_streams[s] &&
          ((cmd_q.count[Log2NLimit-1:0] & (active_mask | shadow_mask | chunk_mask)) != '0);
    end
  end

  // Stage one: low half of the limit, count matches, target and boundary rules
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      one_q <= '0;
    end else begin
      one_q.valid <= cmd_q.valid;
      if (cmd_q.valid) begin
        one_q.cancel <= cmd_q.cancel;
        one_q.targets <= cmd_q.targets;
        one_q.count_high <= cmd_q.count[CountWidth-1:HalfWidth];
        one_q.count_low <= cmd_q.count[HalfWidth-1:0];
        one_q.time_high <= cmd_q.time_count[CountWidth-1:HalfWidth];
        {one_q.limit_carry, one_q.limit_low} <= {1'b0, cmd_q.time_count[HalfWidth-1:0]} +
            {1'b0, cmd_q.cancel ? CancelMargin : ArmGuard};
        for (int t = 0; t < NumTargets; t++) begin
          one_q.match_low[t] <= cmd_q.count[HalfWidth-1:0] == at_q[t][HalfWidth-1:0];
          one_q.match_high[t] <= cmd_q.count[CountWidth-1:HalfWidth] == at_q[t][CountWidth-1:HalfWidth];
        end
        one_q.unlocked <= !cmd_q.locked;
        one_q.targets_bad <= (cmd_q.targets == '0) || ((cmd_q.targets & ~target_exists) != '0);
        one_q.beam_align_bad <= (cmd_beams != '0) && (cmd_q.count[BeamAlignLog2-1:0] != '0);
        one_q.stream_align_bad <= |stream_align_bad;
      end
    end
  end

  // Stage two: high half of the limit, low compare
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      two_q <= '0;
    end else begin
      two_q.valid <= one_q.valid;
      if (one_q.valid) begin
        two_q.cancel <= one_q.cancel;
        two_q.targets <= one_q.targets;
        two_q.count_high <= one_q.count_high;
        two_q.limit_high <= one_q.time_high + HalfWidth'(one_q.limit_carry);
        two_q.low_later <= one_q.count_low > one_q.limit_low;
        two_q.match <= one_q.match_low & one_q.match_high;
        two_q.unlocked <= one_q.unlocked;
        two_q.targets_bad <= one_q.targets_bad;
        two_q.beam_align_bad <= one_q.beam_align_bad;
        two_q.stream_align_bad <= one_q.stream_align_bad;
      end
    end
  end

  // Stage three: join the halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      three_q <= '0;
    end else begin
      three_q.valid <= two_q.valid;
      if (two_q.valid) begin
        three_q.cancel <= two_q.cancel;
        three_q.targets <= two_q.targets;
        three_q.later <= two_q.count_high > two_q.limit_high ||
            (two_q.count_high == two_q.limit_high && two_q.low_later);
        three_q.match <= two_q.match;
        three_q.unlocked <= two_q.unlocked;
        three_q.targets_bad <= two_q.targets_bad;
        three_q.beam_align_bad <= two_q.beam_align_bad;
        three_q.stream_align_bad <= two_q.stream_align_bad;
      end
    end
  end

  // Decide on the current target state, lowest reason first
  assign decide = three_q.valid;

  always_comb begin
    reason = ReasonOk;
    if (three_q.cancel) begin
      if ((three_q.match & armed_q) == '0) begin
        reason = ReasonNoArm;
      end else if (!three_q.later) begin
        reason = ReasonTooLate;
      end
    end else if (three_q.unlocked) begin
      reason = ReasonUnlocked;
    end else if (three_q.targets_bad) begin
      reason = ReasonTargets;
    end else if (!three_q.later) begin
      reason = ReasonPast;
    end else if ((three_q.targets & armed_q) != '0) begin
      reason = ReasonBusy;
    end else if ((three_q.match & armed_q & ~landed_q) != '0) begin
      reason = ReasonDuplicate;
    end else if (three_q.beam_align_bad) begin
      reason = ReasonBeamAlign;
    end else if (three_q.stream_align_bad) begin
      reason = ReasonStreamAlign;
    end
  end

  assign accept_arm = decide && !three_q.cancel && reason == ReasonOk;
  assign accept_cancel = decide && three_q.cancel && reason == ReasonOk;
  assign cancel_targets = accept_cancel ? (three_q.match & armed_q) : '0;

  // Lock the named targets while their arm is checked
  assign check_lock = (cmd_q.valid && !cmd_q.cancel ? cmd_q.targets : '0) |
      (one_q.valid && !one_q.cancel ? one_q.targets : '0) |
      (two_q.valid && !two_q.cancel ? two_q.targets : '0) |
      (three_q.valid && !three_q.cancel ? three_q.targets : '0);

  // Advance the time base pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_one_q <= '0;
      time_two_q <= '0;
    end else begin
      time_one_q.now_high <= time_i.count[CountWidth-1:HalfWidth];
      time_one_q.now_low <= time_i.count[HalfWidth-1:0];
      {time_one_q.soon_carry, time_one_q.soon_low} <= {1'b0, time_i.count[HalfWidth-1:0]} +
          {1'b0, CancelMargin};
      {time_one_q.drain_borrow, time_one_q.drain_low} <= {1'b0, time_i.count[HalfWidth-1:0]} -
          {1'b0, DrainSamples};
      time_two_q.now <= {time_one_q.now_high, time_one_q.now_low};
      time_two_q.soon <= {
        time_one_q.now_high + HalfWidth'(time_one_q.soon_carry), time_one_q.soon_low
      };
      time_two_q.drain <= {
        time_one_q.now_high - HalfWidth'(time_one_q.drain_borrow), time_one_q.drain_low
      };
      time_two_q.drain_negative <= time_one_q.now_high == '0 && time_one_q.drain_borrow;
    end
  end

  // Compare the time base with every target's count, one half per comparator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_cmp_q <= '0;
      now_high_gt_q <= '0;
      now_high_eq_q <= '0;
      now_low_ge_q <= '0;
      soon_high_gt_q <= '0;
      soon_high_eq_q <= '0;
      soon_low_ge_q <= '0;
      drain_high_gt_q <= '0;
      drain_high_eq_q <= '0;
      drain_low_ge_q <= '0;
      drain_negative_q <= 1'b0;
    end else begin
      valid_cmp_q <= armed_q;
      drain_negative_q <= time_two_q.drain_negative;
      for (int t = 0; t < NumTargets; t++) begin
        now_high_gt_q[t] <= time_two_q.now[CountWidth-1:HalfWidth] > at_q[t][CountWidth-1:HalfWidth];
        now_high_eq_q[t] <= time_two_q.now[CountWidth-1:HalfWidth] == at_q[t][CountWidth-1:HalfWidth];
        now_low_ge_q[t] <= time_two_q.now[HalfWidth-1:0] >= at_q[t][HalfWidth-1:0];
        soon_high_gt_q[t] <= time_two_q.soon[CountWidth-1:HalfWidth] > at_q[t][CountWidth-1:HalfWidth];
        soon_high_eq_q[t] <= time_two_q.soon[CountWidth-1:HalfWidth] == at_q[t][CountWidth-1:HalfWidth];
        soon_low_ge_q[t] <= time_two_q.soon[HalfWidth-1:0] >= at_q[t][HalfWidth-1:0];
        drain_high_gt_q[t] <= time_two_q.drain[CountWidth-1:HalfWidth] > at_q[t][CountWidth-1:HalfWidth];
        drain_high_eq_q[t] <= time_two_q.drain[CountWidth-1:HalfWidth] == at_q[t][CountWidth-1:HalfWidth];
        drain_low_ge_q[t] <= time_two_q.drain[HalfWidth-1:0] >= at_q[t][HalfWidth-1:0];
      end
    end
  end

  // A compare made before the arm was taken is ignored
  assign now_reached = armed_q & valid_cmp_q & (now_high_gt_q | (now_high_eq_q & now_low_ge_q));
  assign soon_reached = armed_q & valid_cmp_q & (soon_high_gt_q | (soon_high_eq_q & soon_low_ge_q));
  assign drained = armed_q & valid_cmp_q & (drain_high_gt_q | (drain_high_eq_q & drain_low_ge_q));
  assign release_now = drain_negative_q ? '0 : (drained & landed_q);

  // Keep the state of every target
  assign disarm = relock_i ? '1 : (release_now | cancel_targets);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q  <= '0;
      landed_q <= '0;
      soon_q   <= '0;
      active_q <= '0;
      at_q     <= '0;
    end else begin
      landed_q <= armed_q & ~disarm & (landed_q | now_reached);
      soon_q   <= armed_q & ~disarm & (soon_q | soon_reached);
      active_q <= active_q ^ release_now;
      for (int t = 0; t < NumTargets; t++) begin
        if (disarm[t]) begin
          armed_q[t] <= 1'b0;
        end else if (accept_arm && three_q.targets[t]) begin
          armed_q[t] <= 1'b1;
          at_q[t] <= count_three_q;
        end
      end
    end
  end

  // Carry the count of the command under check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_one_q   <= '0;
      count_two_q   <= '0;
      count_three_q <= '0;
    end else begin
      if (cmd_q.valid) begin
        count_one_q <= cmd_q.count;
      end
      if (one_q.valid) begin
        count_two_q <= count_one_q;
      end
      if (two_q.valid) begin
        count_three_q <= count_two_q;
      end
    end
  end

  // Report the result of a command or a relock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      reject_q <= 1'b0;
      landed_event_q <= 1'b0;
    end else begin
      reject_q <= 1'b0;
      landed_event_q <= |release_now;
      if (decide) begin
        result_q <= {three_q.cancel, reason};
        reject_q <= reason != ReasonOk;
      end else if (relock_i && armed_q != '0) begin
        result_q <= {1'b1, ReasonRelock};
        reject_q <= 1'b1;
      end
    end
  end

  logic unused_slot;
  assign unused_slot = time_i.slot;

  assign busy_o = cmd_q.valid || one_q.valid || two_q.valid || three_q.valid;
  assign result_o = result_q;
  assign reject_o = reject_q;
  assign landed_o = landed_event_q;
  assign landing_near_o = ((soon_q | landed_q) & armed_q) != '0;
  assign active_o = active_q;
  assign armed_o = armed_q;
  assign draining_o = landed_q;
  assign locked_o = armed_q | check_lock;
  assign release_o = release_now;
  assign at_o = at_q;

  `EBC_ASSERT_INIT(StreamsInRange, NumStreams >= 1 && NumStreams <= MaxStreams)
  // The relock rule is decided in the commit cycle, one cycle ahead of relock_i
  `EBC_ASSERT(NoRelockInCheck, relock_i |-> !busy_o && $past(!busy_o && !landing_near_o), clk_i,
              rst_ni)
  `EBC_ASSERT(LandedIsArmed, (landed_q & ~armed_q) == '0, clk_i, rst_ni)
  `EBC_ASSERT(ArmOnlyIdle, accept_arm |-> (three_q.targets & armed_q) == '0, clk_i, rst_ni)
  `EBC_ASSERT(ReleaseAfterLanding, release_now != '0 |-> (release_now & ~landed_q) == '0, clk_i,
              rst_ni)
  `EBC_ASSERT(ArmsOfBuild, (armed_q & ~target_exists) == '0, clk_i, rst_ni)
  `EBC_ASSERT(ArmOnChunk, accept_arm |-> count_three_q[ChunkLog2-1:0] == '0, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(ArmedKnown, armed_q, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(BusyKnown, busy_o, clk_i, rst_ni)

  // Proved properties, also run in simulation
`ifndef SYNTHESIS
  logic                     record_cancel_q;
  logic    [NumTargets-1:0] record_targets_q;
  count_t                   record_count_q;
  count_t                   record_time_q;
  logic                     record_locked_q;
  log2n_t  [NumStreams-1:0] record_active_q;
  log2n_t  [NumStreams-1:0] record_shadow_q;
  logic    [NumTargets-1:0] record_match;
  logic                     record_align_bad;
  reason_e                  rule_reason;

  // Record each command as committed
  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      record_cancel_q  <= cmd_cancel_i;
      record_targets_q <= cmd_targets_i;
      record_count_q   <= cmd_count_i;
      record_time_q    <= time_i.count;
      record_locked_q  <= time_i.locked;
    end
    if (cmd_q.valid) begin
      record_active_q <= log2n_active_i;
      record_shadow_q <= log2n_shadow_i;
    end
  end

  // Apply the arm rules in full width to the arm state at the decision
  always_comb begin
    for (int t = 0; t < NumTargets; t++) begin
      record_match[t] = armed_q[t] && at_q[t] == record_count_q;
    end
    record_align_bad = 1'b0;
    for (int s = 0; s < NumStreams; s++) begin
      if (record_targets_q[s] && (record_count_q[ChunkLog2-1:0] != '0 ||
          (record_count_q & ((count_t'(1) << record_active_q[s]) - 1)) != '0 ||
          (record_count_q & ((count_t'(1) << record_shadow_q[s]) - 1)) != '0)) begin
        record_align_bad = 1'b1;
      end
    end
    rule_reason = ReasonOk;
    if (record_cancel_q) begin
      if (record_match == '0) begin
        rule_reason = ReasonNoArm;
      end else if ({1'b0, record_count_q} <= {1'b0, record_time_q} + 65'(CancelMargin)) begin
        rule_reason = ReasonTooLate;
      end
    end else if (!record_locked_q) begin
      rule_reason = ReasonUnlocked;
    end else if (record_targets_q == '0 || (record_targets_q & ~target_exists) != '0) begin
      rule_reason = ReasonTargets;
    end else if ({1'b0, record_count_q} <= {1'b0, record_time_q} + 65'(ArmGuard)) begin
      rule_reason = ReasonPast;
    end else if ((record_targets_q & armed_q) != '0) begin
      rule_reason = ReasonBusy;
    end else if ((record_match & ~landed_q) != '0) begin
      rule_reason = ReasonDuplicate;
    end else if (record_targets_q[NumTargets-1:MaxStreams] != '0 &&
                 record_count_q[BeamAlignLog2-1:0] != '0) begin
      rule_reason = ReasonBeamAlign;
    end else if (record_align_bad) begin
      rule_reason = ReasonStreamAlign;
    end
  end
`endif

  `EBC_ASSERT(
      commit_reason_a,
      !decide || reason == rule_reason || record_time_q[CountWidth-1] || record_count_q[CountWidth-1],
      clk_i, rst_ni)
  `EBC_ASSERT(commit_lock_a,
              !busy_o || record_cancel_q || (locked_o & record_targets_q) == record_targets_q,
              clk_i, rst_ni)
  `EBC_ASSERT(commit_unlock_a, busy_o || locked_o == armed_q, clk_i, rst_ni)
  `EBC_ASSERT(commit_count_a, $stable(at_q) || $past(accept_arm), clk_i, rst_ni)
  for (genvar t = 0; t < NumTargets; t++) begin : g_commit_sva
    `EBC_ASSERT(commit_land_a, !now_reached[t] || {1'b0, $past(time_i.count, 3)} >= {1'b0, $past(
                at_q[t])}, clk_i, rst_ni)
    `EBC_ASSERT(commit_release_a, !release_now[t] || (landed_q[t] && {1'b0, $past(time_i.count, 3
                )} >= {1'b0, at_q[t]} + 65'(DrainSamples)), clk_i, rst_ni)
  end

endmodule
